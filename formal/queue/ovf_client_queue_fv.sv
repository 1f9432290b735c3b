// Formal harness of one client's queues at small depths.
module ovf_client_queue_fv
  import ovf_pkg::*;
#(
  parameter int unsigned DescDepth  = 2,
  parameter int unsigned ComplDepth = 3
) (
  input logic clk_i,
  input logic rst_ni,
  input logic watch_i,
  input logic enable_i,
  input logic soft_reset_busy_i,
  input logic push_valid_i,
  input logic push_mark_i,
  input logic desc_pop_i,
  input logic compl_push_i,
  input logic compl_mark_i,
  input logic compl_pop_i,
  input logic irq_enable_i,
  input logic irq_clear_i
);

  localparam ovf_cfg_t Cfg = '{
    Clients: 1,
    Tracks: 64,
    Detections: 256,
    Lanes: 8,
    DescQueueDepth: DescDepth,
    ComplQueueDepth: ComplDepth,
    AxiAddrWidth: 40,
    AxiIdWidth: 4
  };

  // Entries differ in one bit. An entry can only be mistaken for another if
  // the watched one carries a mark that no other entry carries, and every
  // such choice of marks is among the traces.
  ovf_desc_entry_t                    push_entry;
  ovf_compl_t                         compl_entry;
  logic                               push_ok;
  logic                               desc_valid;
  ovf_desc_entry_t                    desc_entry;
  logic                               compl_valid;
  ovf_compl_t                         compl_head;
  logic                               irq_status;
  logic                               irq;
  logic            [             2:0] desc_level;
  logic            [             2:0] compl_level;
  logic            [CounterWidth-1:0] frames;

  always_comb begin
    push_entry      = '0;
    push_entry.addr = AddrWidth'(push_mark_i);
    compl_entry     = '0;
    compl_entry.tag = 32'(compl_mark_i);
  end

  ovf_client_queue #(
    .Cfg(Cfg)
  ) u_queue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .enable_i         (enable_i),
    .soft_reset_busy_i(soft_reset_busy_i),
    .push_valid_i     (push_valid_i),
    .push_entry_i     (push_entry),
    .push_ok_o        (push_ok),
    .desc_valid_o     (desc_valid),
    .desc_entry_o     (desc_entry),
    .desc_pop_i       (desc_pop_i),
    .compl_push_i     (compl_push_i),
    .compl_entry_i    (compl_entry),
    .compl_valid_o    (compl_valid),
    .compl_head_o     (compl_head),
    .compl_pop_i      (compl_pop_i),
    .irq_enable_i     (irq_enable_i),
    .irq_clear_i      (irq_clear_i),
    .irq_status_o     (irq_status),
    .irq_o            (irq),
    .desc_level_o     (desc_level),
    .compl_level_o    (compl_level),
    .frames_o         (frames)
  );

  ovf_client_queue_check #(
    .Cfg(Cfg)
  ) u_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .watch_i      (watch_i),
    .push_valid_i (push_valid_i),
    .push_entry_i (push_entry),
    .push_ok_o    (push_ok),
    .desc_valid_o (desc_valid),
    .desc_entry_o (desc_entry),
    .desc_pop_i   (desc_pop_i),
    .compl_push_i (compl_push_i),
    .compl_entry_i(compl_entry),
    .compl_valid_o(compl_valid),
    .compl_head_o (compl_head),
    .compl_pop_i  (compl_pop_i),
    .desc_level_o (desc_level),
    .compl_level_o(compl_level)
  );

  // FRAME CONTROL
  // A frame is taken only from a non-empty queue, and a completion is posted
  // only for a frame taken earlier or in the same cycle.
  logic start_q = 1'b1;
  logic [3:0] frames_q;

  always_ff @(posedge clk_i) start_q <= 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frames_q <= '0;
    end else begin
      frames_q <= frames_q + 4'(desc_pop_i) - 4'(compl_push_i);
    end
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end
    assume (!desc_pop_i || desc_valid);
    assume (!compl_push_i || frames_q != '0 || desc_pop_i);
  end

endmodule
