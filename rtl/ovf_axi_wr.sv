// AXI write side: checks and issues bursts, orders W data, steers B responses.
module ovf_axi_wr
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic         [Cfg.Clients-1:0] wr_req_valid_i,
  input  ovf_wr_req_t                    wr_req_i         [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_req_ready_o,
  input  logic         [Cfg.Clients-1:0] wr_beat_valid_i,
  input  ovf_wr_beat_t                   wr_beat_i        [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_beat_ready_o,
  output logic         [Cfg.Clients-1:0] wr_resp_valid_o,
  output logic                           wr_resp_error_o,
  output logic         [Cfg.Clients-1:0] wr_outstanding_o,
  output logic                           chk_valid_o,
  output logic         [ClientWidth-1:0] chk_client_o,
  output logic         [  AddrWidth-1:0] chk_addr_o,
  output logic         [  AddrWidth-1:0] chk_last_o,
  output logic                           chk_load_o,
  output logic                           chk_next_valid_o,
  output logic         [ClientWidth-1:0] chk_next_client_o,
  output logic         [  AddrWidth-1:0] chk_next_addr_o,
  output logic         [  AddrWidth-1:0] chk_next_last_o,
  input  logic                           chk_ok_i,
  output logic                           aw_valid_o,
  output logic         [ClientWidth-1:0] aw_client_o,
  output logic         [  AddrWidth-1:0] aw_addr_o,
  output logic         [            7:0] aw_len_o,
  input  logic                           aw_ready_i,
  output logic                           w_valid_o,
  output logic         [           63:0] w_data_o,
  output logic                           w_last_o,
  input  logic                           w_ready_i,
  input  logic                           b_valid_i,
  input  logic         [ClientWidth-1:0] b_client_i,
  input  logic                           b_error_i
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned IndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned CountWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned OffsetBits = PageBits - BeatBits;
  localparam int unsigned OrderDepth = 4;

  typedef logic [IndexWidth-1:0] index_t;

  typedef struct packed {
    index_t     client;
    logic       refused;  // data is consumed and not sent
    logic [4:0] beats;
  } order_t;

  // LAST BYTE OF EACH REQUEST
  // A request that would cross a page wraps its last byte below its first,
  // so the guard refuses it.
  logic [ AddrWidth-1:0] req_addr [Clients];
  logic [OffsetBits-1:0] req_end  [Clients];
  logic [           4:0] req_beats[Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_last
    assign req_addr[c] = wr_req_i[c].addr;
    assign req_end[c]   = wr_req_i[c].addr[PageBits-1:BeatBits]
                        + OffsetBits'(wr_req_i[c].beats) - 1'b1;
    assign req_beats[c] = wr_req_i[c].beats;
  end

  // ISSUE
  logic   [Clients-1:0] unused_req_take;
  logic                 slot_done;
  index_t               slot_client;
  logic   [        4:0] slot_beats;
  logic                 order_full;
  logic   [Clients-1:0] resp_pop;
  logic   [Clients-1:0] answered;

  ovf_axi_issue #(
    .Clients   (Clients),
    .IndexWidth(IndexWidth)
  ) u_issue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (wr_req_valid_i),
    .req_addr_i       (req_addr),
    .req_end_i        (req_end),
    .req_beats_i      (req_beats),
    .req_last_i       ('1),
    .req_take_o       (unused_req_take),
    .req_ready_o      (wr_req_ready_o),
    .room_i           (!order_full),
    .chk_valid_o      (chk_valid_o),
    .chk_client_o     (chk_client_o),
    .chk_addr_o       (chk_addr_o),
    .chk_last_o       (chk_last_o),
    .chk_load_o       (chk_load_o),
    .chk_next_valid_o (chk_next_valid_o),
    .chk_next_client_o(chk_next_client_o),
    .chk_next_addr_o  (chk_next_addr_o),
    .chk_next_last_o  (chk_next_last_o),
    .chk_ok_i         (chk_ok_i),
    .slot_done_o      (slot_done),
    .slot_client_o    (slot_client),
    .slot_beats_o     (slot_beats),
    .ax_valid_o       (aw_valid_o),
    .ax_client_o      (aw_client_o),
    .ax_addr_o        (aw_addr_o),
    .ax_len_o         (aw_len_o),
    .ax_ready_i       (aw_ready_i),
    .burst_done_i     (resp_pop),
    .answered_i       (answered),
    .outstanding_o    (wr_outstanding_o)
  );

  // WRITE DATA ORDER
  // Data of every checked burst, sent or refused, is taken in AW order.
  order_t                            order_entry;
  order_t                            order_head;
  logic                              order_empty;
  logic                              order_pop;
  logic   [$clog2(OrderDepth+1)-1:0] unused_order_level;

  assign order_entry.client  = slot_client;
  assign order_entry.refused = !chk_ok_i;
  assign order_entry.beats   = slot_beats;

  ovf_fifo #(
    .T    (order_t),
    .Depth(OrderDepth)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (slot_done),
    .data_i (order_entry),
    .pop_i  (order_pop),
    .data_o (order_head),
    .full_o (order_full),
    .empty_o(order_empty),
    .level_o(unused_order_level)
  );

  logic [        4:0] w_count_q;
  logic               w_valid_q;
  logic [       63:0] w_data_q;
  logic               w_last_q;
  logic               w_space;
  logic               beat_take;
  logic               beat_end;
  logic [Clients-1:0] data_done;  // data of a refused burst was consumed

  assign w_space   = order_head.refused || !w_valid_q || w_ready_i;
  assign beat_take = !order_empty && wr_beat_valid_i[order_head.client] && w_space;
  assign beat_end  = beat_take && (w_count_q == order_head.beats - 1'b1);
  assign order_pop = beat_end;

  always_comb begin
    wr_beat_ready_o = '0;
    wr_beat_ready_o[order_head.client] = !order_empty && w_space;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (beat_take) begin
      w_count_q <= beat_end ? '0 : w_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_data_q  <= '0;
      w_last_q  <= 1'b0;
    end else if (!w_valid_q || w_ready_i) begin
      w_valid_q <= beat_take && !order_head.refused;
      if (beat_take && !order_head.refused) begin
        w_data_q <= wr_beat_i[order_head.client].data;
        w_last_q <= beat_end;
      end
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_data_o  = w_data_q;
  assign w_last_o  = w_last_q;

  // RESPONSE QUEUES
  logic [Clients-1:0] resp_push;
  logic [Clients-1:0] resp_empty;
  logic [Clients-1:0] resp_head_refused;

  for (genvar c = 0; c < Clients; c++) begin : g_resp
    logic                  unused_full;
    logic [CountWidth-1:0] unused_level;

    assign resp_push[c] = slot_done && slot_client == index_t'(c);

    ovf_fifo #(
      .T    (logic),
      .Depth(AxiMaxOutstanding)
    ) u_resp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (resp_push[c]),
      .data_i (!chk_ok_i),
      .pop_i  (resp_pop[c]),
      .data_o (resp_head_refused[c]),
      .full_o (unused_full),
      .empty_o(resp_empty[c]),
      .level_o(unused_level)
    );
  end

  // A refused burst is answered once its data has been consumed
  logic   [Clients-1:0] local_ready;
  logic   [        4:0] local_beats        [Clients];
  index_t               unused_local_index;
  logic                 unused_local_end;
  index_t               bus_index;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      local_ready[c] = !resp_empty[c] && resp_head_refused[c] && data_done[c];
      local_beats[c] = 5'd1;
    end
  end

  ovf_axi_resp #(
    .Clients   (Clients),
    .IndexWidth(IndexWidth),
    .T         (logic),
    .Bursts    (1'b0)
  ) u_resp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .local_ready_i (local_ready),
    .local_beats_i (local_beats),
    .local_data_i  (1'b1),
    .local_client_o(unused_local_index),
    .local_end_o   (unused_local_end),
    .bus_valid_i   (b_valid_i),
    .bus_client_i  (b_client_i),
    .bus_end_i     (1'b1),
    .bus_data_i    (b_error_i),
    .bus_client_o  (bus_index),
    .burst_done_o  (resp_pop),
    .answered_o    (answered),
    .valid_o       (wr_resp_valid_o),
    .data_o        (wr_resp_error_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_done <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if (beat_end && order_head.refused && order_head.client == index_t'(c)) begin
          data_done[c] <= 1'b1;
        end else if (answered[c]) begin
          data_done[c] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // $past is shared between generate iterations in Verilator 5.052, so the
  // previous request is kept in explicit registers.
  logic        [Clients-1:0] waiting_q;
  ovf_wr_req_t               req_past_q[Clients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= wr_req_valid_i & ~wr_req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    req_past_q <= wr_req_i;
  end

  for (genvar c = 0; c < Clients; c++) begin : g_client_check
    ovf_wr_req_t req;
    ovf_wr_req_t req_past;

    assign req      = wr_req_i[c];
    assign req_past = req_past_q[c];

    // A client may withdraw a request that was not taken when its frame ends
    a_req_held :
    assert property (waiting_q[c] && wr_req_valid_i[c] |-> req == req_past);
    a_req_beats :
    assert property (wr_req_valid_i[c] |-> req.beats >= 5'd1 && req.beats <= 5'd16);
    a_req_in_page :
    assert property (wr_req_valid_i[c] |->
      (OffsetBits + 1)'(req.addr[PageBits-1:BeatBits]) + (OffsetBits + 1)'(req.beats)
      <= (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
  end

  a_beat_last :
  assert property (beat_take |-> wr_beat_i[order_head.client].last == beat_end);
  a_bus_resp_expected :
  assert property (b_valid_i |->
    32'(b_client_i) < Clients && !resp_empty[bus_index] && !resp_head_refused[bus_index]);
  a_w_held :
  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable({w_data_o, w_last_o}));
`endif

endmodule
