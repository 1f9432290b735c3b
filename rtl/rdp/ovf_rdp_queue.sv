// Descriptor and completion queues of the range-Doppler engine with completion reservation.
module ovf_rdp_queue
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg,
  localparam int unsigned LevelWidth = 4
) (
  input  logic                  clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                  push_i,
  input  logic [AddrWidth-1:0]  push_addr_i,
  output logic                  push_ready_o,
  output logic                  desc_valid_o,
  output logic [AddrWidth-1:0]  desc_addr_o,
  input  logic                  desc_pop_i,
  input  logic                  post_i,
  input  rdp_compl_t            post_data_i,
  output logic                  compl_valid_o,
  output rdp_compl_t            compl_head_o,
  input  logic                  compl_pop_i,
  output logic [LevelWidth-1:0] desc_level_o,
  output logic [LevelWidth-1:0] compl_level_o,
  output logic                  busy_o
);

  localparam int unsigned DescDepth = Cfg.DescQueueDepth;
  localparam int unsigned ComplDepth = Cfg.ComplQueueDepth;
  localparam int unsigned DescLevelWidth = $clog2(DescDepth + 1);
  localparam int unsigned ComplLevelWidth = $clog2(ComplDepth + 1);
  localparam int unsigned SumWidth = $clog2(DescDepth + ComplDepth + 2);

  // DESCRIPTORS
  logic                      desc_full;
  logic                      desc_empty;
  logic [DescLevelWidth-1:0] desc_level;

  ovf_fifo #(
    .T    (logic [AddrWidth-1:0]),
    .Depth(DescDepth)
  ) u_desc (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (push_i && push_ready_o),
    .data_i (push_addr_i),
    .pop_i  (desc_pop_i),
    .data_o (desc_addr_o),
    .full_o (desc_full),
    .empty_o(desc_empty),
    .level_o(desc_level)
  );

  assign desc_valid_o = !desc_empty;
  assign desc_level_o = LevelWidth'(desc_level);

  // COMPLETIONS
  logic                       compl_full;
  logic                       compl_empty;
  logic [ComplLevelWidth-1:0] compl_level;

  ovf_fifo #(
    .T    (rdp_compl_t),
    .Depth(ComplDepth)
  ) u_compl (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (post_i),
    .data_i (post_data_i),
    .pop_i  (compl_pop_i && !compl_empty),
    .data_o (compl_head_o),
    .full_o (compl_full),
    .empty_o(compl_empty),
    .level_o(compl_level)
  );

  assign compl_valid_o = !compl_empty;
  assign compl_level_o = LevelWidth'(compl_level);

  // RESERVATION
  // A frame holds its completion entry from the push until the post, so a
  // post always finds room.
  logic                running_q;
  logic [SumWidth-1:0] reserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (desc_pop_i) begin
      running_q <= 1'b1;
    end else if (post_i) begin
      running_q <= 1'b0;
    end
  end

  assign reserved = SumWidth'(desc_level) + SumWidth'(running_q) + SumWidth'(compl_level);
  assign push_ready_o = !desc_full && (reserved < SumWidth'(ComplDepth));
  assign busy_o = !desc_empty || running_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  a_pop_queued :
  assert property (desc_pop_i |-> desc_valid_o && !running_q);
  a_post_running :
  assert property (post_i |-> running_q && !desc_pop_i);
  a_post_room :
  assert property (post_i |-> !compl_full);
  a_reservation :
  assert property (reserved <= SumWidth'(ComplDepth));
  a_push_ready :
  assert property (push_ready_o |-> !desc_full);
`endif

endmodule
