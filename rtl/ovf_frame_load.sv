// Detection list load sequencing of one client's running frame.
module ovf_frame_load
  import ovf_pkg::*;
(
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic                     start_i,
  input  logic                     stop_i,          // the frame has ended early
  input  logic [DetCountWidth-1:0] det_count_i,
  input  logic                     load_error_i,
  input  logic                     load_busy_i,
  input  logic                     load_done_i,
  input  logic [DetCountWidth-1:0] det_rejected_i,
  output logic                     load_go_o,
  output logic                     load_start_o,
  output logic                     load_kill_o,
  output logic                     done_o,
  output logic                     det_error_o,
  output logic [DetCountWidth-1:0] rejected_o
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
  logic                            done_q;
  logic                            det_error_q;
  logic        [DetCountWidth-1:0] rejected_q;
  logic        [  SettleWidth-1:0] settle_q;

  assign load_go_o    = state_q == LoadStart && det_count_i != '0;
  assign load_start_o = state_q == LoadStart;
  assign load_kill_o  = state_q != LoadIdle && stop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LoadIdle;
      done_q      <= 1'b0;
      det_error_q <= 1'b0;
      rejected_q  <= '0;
      settle_q    <= '0;
    end else begin
      unique case (state_q)
        LoadIdle: begin
          if (start_i) begin
            state_q     <= LoadStart;
            done_q      <= 1'b0;
            det_error_q <= 1'b0;
            rejected_q  <= '0;
          end
        end
        LoadStart: begin
          state_q  <= LoadRun;
          settle_q <= SettleWidth'(SettleCycles - 1);
        end
        LoadRun: begin
          if (load_error_i) begin
            det_error_q <= 1'b1;
          end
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
            state_q    <= LoadIdle;
            done_q     <= 1'b1;
            rejected_q <= det_error_q ? det_count_i : det_rejected_i;
          end
        end
        default: state_q <= LoadIdle;
      endcase
      if (stop_i && state_q != LoadIdle) begin
        state_q <= LoadIdle;
      end
    end
  end

  assign done_o      = done_q;
  assign det_error_o = det_error_q;
  assign rejected_o  = rejected_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == LoadIdle)
  else $error("list load started twice");
`endif

endmodule
