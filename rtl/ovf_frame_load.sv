// Detection list load sequencing of one client, with the results of each buffer.
module ovf_frame_load
  import ovf_pkg::*;
(
  input  logic                     clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                     rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                     start_i,
  input  ovf_buffer_t              buffer_i,
  input  logic [DetCountWidth-1:0] det_count_i,
  input  ovf_buffer_mask_t         kill_i,          // frames that have ended
  input  logic                     load_error_i,
  input  ovf_buffer_t              error_buffer_i,
  input  logic                     refused_i,       // a burst of this load was refused
  input  logic                     load_busy_i,
  input  logic                     load_done_i,
  input  logic [DetCountWidth-1:0] det_rejected_i,
  output logic                     load_go_o,
  output logic                     load_start_o,
  output logic                     idle_o,
  output ovf_buffer_t              buffer_o,
  output ovf_buffer_mask_t         done_o,
  output ovf_buffer_mask_t         det_error_o,
  output ovf_buffer_mask_t         fault_o,
  output logic [DetCountWidth-1:0] rejected_o      [DetBuffers]
);

  // The busy flag of the read side and the done flag of the store lag a
  // start or a last beat, so they are sampled after this many cycles.
  localparam int unsigned SettleCycles = 3;
  localparam int unsigned SettleWidth = 2;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadStart,
    LoadRun,
    LoadFinish
  } load_state_e;

  load_state_e                     state_q;
  ovf_buffer_t                     buffer_q;
  logic        [DetCountWidth-1:0] count_q;
  logic        [  SettleWidth-1:0] settle_q;
  ovf_buffer_mask_t                done_q;
  ovf_buffer_mask_t                det_error_q;
  ovf_buffer_mask_t                fault_q;
  logic        [DetCountWidth-1:0] rejected_q [DetBuffers];

  logic                            killed;

  assign killed       = state_q != LoadIdle && kill_i[buffer_q];
  assign load_go_o    = state_q == LoadStart && count_q != '0 && !killed;
  assign load_start_o = start_i;

  // SEQUENCE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= LoadIdle;
      buffer_q <= '0;
      count_q  <= '0;
      settle_q <= '0;
    end else begin
      unique case (state_q)
        LoadIdle: begin
          if (start_i) begin
            state_q  <= LoadStart;
            buffer_q <= buffer_i;
            count_q  <= det_count_i;
          end
        end
        LoadStart: begin
          state_q  <= LoadRun;
          settle_q <= SettleWidth'(SettleCycles - 1);
        end
        LoadRun: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (!load_busy_i) begin
            state_q  <= LoadFinish;
            settle_q <= SettleWidth'(SettleCycles - 1);
          end
        end
        LoadFinish: begin
          if (settle_q != '0) begin
            settle_q <= settle_q - 1'b1;
          end else if (load_done_i) begin
            state_q <= LoadIdle;
          end
        end
        default: state_q <= LoadIdle;
      endcase
      if (killed) begin
        state_q <= LoadIdle;
      end
    end
  end

  // RESULTS PER BUFFER
  // They stay with the buffer, so a frame promoted in mid-load or later finds
  // its own flags and counts.
  for (genvar b = 0; b < DetBuffers; b++) begin : g_result
    logic here;

    assign here = buffer_q == ovf_buffer_t'(b);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        done_q[b]      <= 1'b0;
        det_error_q[b] <= 1'b0;
        fault_q[b]     <= 1'b0;
        rejected_q[b]  <= '0;
      end else if (start_i && buffer_i == ovf_buffer_t'(b)) begin
        done_q[b]      <= 1'b0;
        det_error_q[b] <= 1'b0;
        fault_q[b]     <= 1'b0;
        rejected_q[b]  <= '0;
      end else begin
        if (load_error_i && error_buffer_i == ovf_buffer_t'(b)) begin
          det_error_q[b] <= 1'b1;
        end
        if (refused_i && here && state_q != LoadIdle) begin
          fault_q[b] <= 1'b1;
        end
        if (here && state_q == LoadFinish && settle_q == '0 && load_done_i && !killed) begin
          done_q[b]     <= 1'b1;
          rejected_q[b] <= det_error_q[b] ? count_q : det_rejected_i;
        end
      end
    end
  end

  assign idle_o      = state_q == LoadIdle;
  assign buffer_o    = buffer_q;
  assign done_o      = done_q;
  assign det_error_o = det_error_q;
  assign fault_o     = fault_q;
  assign rejected_o  = rejected_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == LoadIdle)
  else $error("list load started twice");

  error_of_this_load_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   load_error_i |-> state_q != LoadIdle && error_buffer_i == buffer_q)
  else $error("list read error outside the load of its buffer");
`endif

endmodule
