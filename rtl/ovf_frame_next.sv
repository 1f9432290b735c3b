// Fetch and check of the next frame descriptor of one client.
module ovf_frame_next
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic [AddrWidth-1:0] base_i,  // committed AXI window
  input logic [AddrWidth-1:0] limit_i,

  // Control
  input logic            take_i,      // the head entry leaves the queue
  input ovf_desc_entry_t entry_i,
  input logic            fetch_en_i,
  input logic            drop_i,      // drop a fetch not yet issued
  input logic            release_i,   // aborted by a soft reset
  input logic            promote_i,
  input logic            post_i,

  // Descriptor read
  output logic        desc_fetch_o,
  input  logic        desc_taken_i,
  input  logic        desc_beat_valid_i,
  input  logic [ 2:0] desc_beat_index_i,
  input  logic [63:0] desc_beat_i,
  input  logic        desc_beat_error_i,

  // State
  output logic                   empty_o,
  output logic                   ok_o,
  output logic                   error_o,
  output ovf_desc_entry_t        entry_o,
  output ovf_desc_t              desc_o,
  output ovf_status_e            status_o,
  output logic            [31:0] tag_o
);

  localparam int unsigned DescWords = DescBytes / 4;

  typedef enum logic [2:0] {
    NextEmpty,
    NextAddr,
    NextFetch,
    NextRead,
    NextCheck,
    NextOk,
    NextErr
  } next_state_e;

  next_state_e                   state_q;
  ovf_desc_entry_t               entry_q;
  logic            [AddrWidth:0] last_q;
  logic            [       31:0] words_q       [DescWords];
  logic                          read_error_q;
  ovf_status_e                   status_q;
  logic            [       31:0] tag_q;
  ovf_desc_t                     desc_q;

  logic                          check_start_q;
  logic                          check_done;
  ovf_status_e                   check_status;
  ovf_desc_t                     check_desc;
  logic            [AddrWidth:0] entry_last;
  logic                          last_beat;

  ovf_frame_check #(
    .Cfg(Cfg)
  ) u_check (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .start_i (check_start_q),
    .words_i (words_q),
    .params_i(entry_q.params),
    .base_i  (base_i),
    .limit_i (limit_i),
    .done_o  (check_done),
    .status_o(check_status),
    .desc_o  (check_desc)
  );

  assign entry_last = (AddrWidth + 1)'(entry_i.addr) + (AddrWidth + 1)'(DescBytes - 1);
  assign desc_fetch_o = (state_q == NextFetch) && fetch_en_i;
  assign last_beat = (state_q == NextRead) && desc_beat_valid_i
                  && desc_beat_index_i == 3'(DescBeats - 1);

  // STATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= NextEmpty;
      entry_q      <= '0;
      last_q       <= '0;
      read_error_q <= 1'b0;
      status_q     <= StatusOk;
      tag_q        <= '0;
      desc_q       <= '0;
    end else begin
      unique case (state_q)
        NextEmpty: begin
          if (take_i) begin
            entry_q      <= entry_i;
            last_q       <= entry_last;
            read_error_q <= 1'b0;
            tag_q        <= '0;
            state_q      <= NextAddr;
          end
        end
        NextAddr: begin
          if (entry_q.addr[$clog2(
                  DescBytes
              )-1:0] != '0 || entry_q.addr < base_i || last_q > (AddrWidth + 1)'(limit_i)) begin
            status_q <= StatusDescError;
            state_q  <= NextErr;
          end else begin
            state_q <= NextFetch;
          end
        end
        NextFetch: begin
          if (desc_taken_i) begin
            state_q <= NextRead;
          end
        end
        NextRead: begin
          if (desc_beat_valid_i) begin
            if (desc_beat_error_i) begin
              read_error_q <= 1'b1;
            end
            if (last_beat) begin
              if (read_error_q || desc_beat_error_i) begin
                status_q <= StatusDescError;
                state_q  <= NextErr;
              end else begin
                state_q <= NextCheck;
              end
            end
          end
        end
        NextCheck: begin
          if (check_done) begin
            tag_q    <= check_desc.tag;
            desc_q   <= check_desc;
            status_q <= check_status;
            state_q  <= (check_status == StatusOk) ? NextOk : NextErr;
          end
        end
        NextOk: begin
          if (promote_i) begin
            state_q <= NextEmpty;
          end
        end
        NextErr: begin
          if (post_i) begin
            state_q <= NextEmpty;
          end
        end
        default: state_q <= NextEmpty;
      endcase

      if (drop_i && state_q inside {NextAddr, NextFetch}) begin
        state_q <= NextErr;
      end
      if (release_i) begin
        state_q <= NextEmpty;
      end
    end
  end

  // The check starts once the last word is in its register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_start_q <= 1'b0;
    end else begin
      check_start_q <= last_beat && !read_error_q && !desc_beat_error_i;
    end
  end

  // Descriptor words, beat b carrying words 2b and 2b + 1
  for (genvar w = 0; w < DescWords; w++) begin : g_word
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        words_q[w] <= '0;
      end else if (state_q == NextRead && desc_beat_valid_i && desc_beat_index_i == 3'(w / 2)) begin
        words_q[w] <= desc_beat_i[32*(w%2)+:32];
      end
    end
  end

  assign empty_o  = state_q == NextEmpty;
  assign ok_o     = state_q == NextOk;
  assign error_o  = state_q == NextErr;
  assign entry_o  = entry_q;
  assign desc_o   = desc_q;
  assign status_o = status_q;
  assign tag_o    = tag_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  take_when_empty_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> state_q == NextEmpty)
  else $error("descriptor taken while another one is held");

  promote_when_ok_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) promote_i |-> state_q == NextOk)
  else $error("promote without a checked descriptor");

  post_when_error_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) post_i |-> state_q == NextErr)
  else $error("error posted without a failed descriptor");
`endif

endmodule
