// Descriptor and completion queues of one client with its interrupt status.
module ovf_client_queue
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                               clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                               enable_i,
  input  logic                               soft_reset_busy_i,
  input  logic                               push_valid_i,
  input  ovf_desc_entry_t                    push_entry_i,
  output logic                               push_ok_o,
  output logic                               desc_valid_o,
  output ovf_desc_entry_t                    desc_entry_o,
  input  logic                               desc_pop_i,
  input  logic                               compl_push_i,
  input  ovf_compl_t                         compl_entry_i,
  output logic                               compl_valid_o,
  output ovf_compl_t                         compl_head_o,
  input  logic                               compl_pop_i,
  input  logic                               irq_enable_i,
  input  logic                               irq_clear_i,
  output logic                               irq_status_o,
  output logic                               irq_o,
  output logic            [             2:0] desc_level_o,
  output logic            [             2:0] compl_level_o,
  output logic            [CounterWidth-1:0] frames_o
);

  localparam int unsigned DescDepth = Cfg.DescQueueDepth;
  localparam int unsigned ComplDepth = Cfg.ComplQueueDepth;
  localparam int unsigned DescLevelWidth = $clog2(DescDepth + 1);
  localparam int unsigned ComplLevelWidth = $clog2(ComplDepth + 1);
  localparam int unsigned SumWidth = $clog2(DescDepth + ComplDepth + 1);  // queued, in flight, held

  // DESCRIPTOR QUEUE
  logic                      desc_full;
  logic                      desc_empty;
  logic [DescLevelWidth-1:0] desc_level;
  logic                      push;

  assign push = push_valid_i && push_ok_o;

  ovf_fifo #(
    .T    (ovf_desc_entry_t),
    .Depth(DescDepth)
  ) u_desc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (push),
    .data_i (push_entry_i),
    .pop_i  (desc_pop_i),
    .data_o (desc_entry_o),
    .full_o (desc_full),
    .empty_o(desc_empty),
    .level_o(desc_level)
  );

  assign desc_valid_o = !desc_empty;
  assign desc_level_o = 3'(desc_level);

  // COMPLETION QUEUE
  logic                       compl_full;
  logic                       compl_empty;
  logic [ComplLevelWidth-1:0] compl_level;

  ovf_fifo #(
    .T    (ovf_compl_t),
    .Depth(ComplDepth)
  ) u_compl (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (compl_push_i),
    .data_i (compl_entry_i),
    .pop_i  (compl_pop_i && !compl_empty),
    .data_o (compl_head_o),
    .full_o (compl_full),
    .empty_o(compl_empty),
    .level_o(compl_level)
  );

  assign compl_valid_o = !compl_empty;
  assign compl_level_o = 3'(compl_level);

  // RESERVATION
  // Every queued descriptor and every frame taken from the queue holds a
  // completion entry, so a completion never waits for software.
  logic [SumWidth-1:0] in_flight_q;
  logic [SumWidth-1:0] reserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else if (desc_pop_i && !compl_push_i) begin
      in_flight_q <= in_flight_q + 1'b1;
    end else if (!desc_pop_i && compl_push_i) begin
      in_flight_q <= in_flight_q - 1'b1;
    end
  end

  assign reserved = SumWidth'(desc_level) + in_flight_q + SumWidth'(compl_level);
  assign push_ok_o = enable_i
                  && !soft_reset_busy_i
                  && !desc_full
                  && (reserved < SumWidth'(ComplDepth));

  // INTERRUPT
  logic irq_status_q;

  // A completion in the cycle of a clear leaves the status set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= 1'b0;
    end else if (compl_push_i) begin
      irq_status_q <= 1'b1;
    end else if (irq_clear_i) begin
      irq_status_q <= 1'b0;
    end
  end

  assign irq_status_o = irq_status_q;
  assign irq_o        = irq_status_q && irq_enable_i;

  // FRAME COUNTER
  logic [CounterWidth-1:0] frames_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
    end else if (compl_push_i) begin
      frames_q <= frames_q + 1'b1;
    end
  end

  assign frames_o = frames_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pop_nonempty :
  assert property (desc_pop_i |-> desc_valid_o);
  a_compl_room :
  assert property (compl_push_i |-> !compl_full || (compl_pop_i && !compl_empty));
  a_compl_for_frame :
  assert property (compl_push_i |-> in_flight_q != '0 || desc_pop_i);
  a_reservation :
  assert property (reserved <= SumWidth'(ComplDepth));
  a_push_refused_idle :
  assert property (!enable_i || soft_reset_busy_i |-> !push_ok_o);
`endif

endmodule
