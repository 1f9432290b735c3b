// AXI write side: checks and issues bursts, orders W data, steers B responses.
module ovf_axi_wr
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic         [Cfg.Clients-1:0] wr_req_valid_i,
  input  ovf_wr_req_t                    wr_req_i        [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] wr_req_ready_o,
  input  logic         [Cfg.Clients-1:0] wr_beat_valid_i,
  input  ovf_wr_beat_t                   wr_beat_i       [Cfg.Clients],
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

  // Out-of-range indices never occur, so the client index is only narrowed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t narrow(logic [ClientWidth-1:0] client);
    return index_t'(client);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // LAST BYTE OF EACH REQUEST
  // A request that would cross a page wraps its last byte below its first,
  // so the guard refuses it.
  logic [AddrWidth-1:0] req_last[Clients];

  for (genvar c = 0; c < Clients; c++) begin : g_last
    logic [OffsetBits-1:0] end_offset;

    assign end_offset = wr_req_i[c].addr[PageBits-1:BeatBits]
                      + OffsetBits'(wr_req_i[c].beats) - 1'b1;
    assign req_last[c] = {wr_req_i[c].addr[AddrWidth-1:PageBits], end_offset, {BeatBits{1'b1}}};
  end

  // ARBITRATION INTO THE CHECK SLOT
  logic   [   Clients-1:0] eligible;
  logic                    slot_valid_q;
  index_t                  slot_client_q;
  logic   [ AddrWidth-1:0] slot_addr_q;
  logic   [ AddrWidth-1:0] slot_last_q;
  logic   [           4:0] slot_beats_q;
  logic                    slot_issue;
  logic                    slot_refuse;
  logic                    slot_free;
  logic                    arb_valid;
  index_t                  arb_index;
  logic   [   Clients-1:0] arb_grant;
  logic                    take;
  logic   [CountWidth-1:0] count_q                                           [Clients];
  logic   [   Clients-1:0] blocked_q;  // a refused burst is not yet answered
  logic                    aw_valid_q;
  logic                    order_full;

  // A client in the slot waits, so a refused burst is queued before any
  // later burst of that client reaches the bus.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      eligible[c] = wr_req_valid_i[c]
                 && (count_q[c] < CountWidth'(AxiMaxOutstanding))
                 && !blocked_q[c]
                 && !(slot_valid_q && slot_client_q == index_t'(c));
    end
  end

  ovf_rr_arb #(
    .Count     (Clients),
    .IndexWidth(IndexWidth)
  ) u_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (eligible),
    .accept_i(take),
    .valid_o (arb_valid),
    .index_o (arb_index),
    .grant_o (arb_grant)
  );

  // The slot moves on whenever the AW register and the order queue have
  // room, also for a refused burst, so the guard result stays off the path
  // to wr_req_ready_o.
  logic slot_advance;

  assign slot_advance   = slot_valid_q && (!aw_valid_q || aw_ready_i) && !order_full;
  assign slot_issue     = slot_advance && chk_ok_i;
  assign slot_refuse    = slot_advance && !chk_ok_i;
  assign slot_free      = !slot_valid_q || slot_advance;
  assign take           = arb_valid && slot_free;

  assign wr_req_ready_o = take ? arb_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_client_q <= '0;
      slot_addr_q   <= '0;
      slot_last_q   <= '0;
      slot_beats_q  <= '0;
    end else if (slot_free) begin
      slot_valid_q <= take;
      if (take) begin
        slot_client_q <= arb_index;
        slot_addr_q   <= wr_req_i[arb_index].addr;
        slot_last_q   <= req_last[arb_index];
        slot_beats_q  <= wr_req_i[arb_index].beats;
      end
    end
  end

  assign chk_valid_o  = slot_valid_q;
  assign chk_client_o = ClientWidth'(slot_client_q);
  assign chk_addr_o   = slot_addr_q;
  assign chk_last_o   = slot_last_q;

  // The guard keeps its own copy of the slot, loaded from these, so that
  // its answer leaves from flops and not from our slot outputs.
  assign chk_load_o        = slot_free;
  assign chk_next_valid_o  = take;
  assign chk_next_client_o = ClientWidth'(arb_index);
  assign chk_next_addr_o   = wr_req_i[arb_index].addr;
  assign chk_next_last_o   = req_last[arb_index];

  // AW REGISTER
  index_t                 aw_client_q;
  logic   [AddrWidth-1:0] aw_addr_q;
  logic   [          7:0] aw_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      aw_client_q <= '0;
      aw_addr_q   <= '0;
      aw_len_q    <= '0;
    end else if (!aw_valid_q || aw_ready_i) begin
      aw_valid_q <= slot_issue;
      if (slot_issue) begin
        aw_client_q <= slot_client_q;
        aw_addr_q   <= slot_addr_q;
        aw_len_q    <= 8'(slot_beats_q - 1'b1);
      end
    end
  end

  assign aw_valid_o  = aw_valid_q;
  assign aw_client_o = ClientWidth'(aw_client_q);
  assign aw_addr_o   = aw_addr_q;
  assign aw_len_o    = aw_len_q;

  // WRITE DATA ORDER
  // Data of every checked burst, sent or refused, is taken in AW order.
  order_t                            order_entry;
  order_t                            order_head;
  logic                              order_empty;
  logic                              order_pop;
  logic   [$clog2(OrderDepth+1)-1:0] unused_order_level;

  assign order_entry.client  = slot_client_q;
  assign order_entry.refused = !chk_ok_i;
  assign order_entry.beats   = slot_beats_q;

  ovf_fifo #(
    .T    (order_t),
    .Depth(OrderDepth)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (slot_issue || slot_refuse),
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
  logic [Clients-1:0] resp_pop;
  logic [Clients-1:0] resp_empty;
  logic [Clients-1:0] resp_head_refused;

  for (genvar c = 0; c < Clients; c++) begin : g_resp
    logic                  unused_full;
    logic [CountWidth-1:0] unused_level;

    assign resp_push[c] = (slot_issue || slot_refuse) && slot_client_q == index_t'(c);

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

  // Bus responses take priority because BREADY stays high. A refused burst
  // is answered once its data has been consumed.
  logic   [Clients-1:0] local_ready;
  logic                 local_valid;
  index_t               local_index;
  logic                 local_take;
  index_t               bus_index;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      local_ready[c] = !resp_empty[c] && resp_head_refused[c] && data_done[c];
    end
  end

  ovf_prio_enc #(
    .Width     (Clients),
    .IndexWidth(IndexWidth)
  ) u_local_pick (
    .bits_i (local_ready),
    .mask_i ({Clients{1'b1}}),
    .valid_o(local_valid),
    .index_o(local_index)
  );

  assign bus_index  = narrow(b_client_i);
  assign local_take = local_valid && !b_valid_i;

  always_comb begin
    resp_pop = '0;
    if (b_valid_i) begin
      resp_pop[bus_index] = 1'b1;
    end else if (local_take) begin
      resp_pop[local_index] = 1'b1;
    end
  end

  logic   resp_valid_q;
  index_t resp_client_q;
  logic   resp_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q  <= 1'b0;
      resp_client_q <= '0;
      resp_error_q  <= 1'b0;
    end else begin
      resp_valid_q <= b_valid_i || local_take;
      if (b_valid_i) begin
        resp_client_q <= bus_index;
        resp_error_q  <= b_error_i;
      end else if (local_take) begin
        resp_client_q <= local_index;
        resp_error_q  <= 1'b1;
      end
    end
  end

  always_comb begin
    wr_resp_valid_o = '0;
    wr_resp_valid_o[resp_client_q] = resp_valid_q;
  end

  assign wr_resp_error_o = resp_error_q;

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        count_q[c] <= '0;
      end
      blocked_q <= '0;
      data_done <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if ((take && arb_grant[c]) && !resp_pop[c]) begin
          count_q[c] <= count_q[c] + 1'b1;
        end else if (!(take && arb_grant[c]) && resp_pop[c]) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
        if (slot_refuse && slot_client_q == index_t'(c)) begin
          blocked_q[c] <= 1'b1;
        end else if (local_take && local_index == index_t'(c)) begin
          blocked_q[c] <= 1'b0;
        end
        if (beat_end && order_head.refused && order_head.client == index_t'(c)) begin
          data_done[c] <= 1'b1;
        end else if (local_take && local_index == index_t'(c)) begin
          data_done[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      wr_outstanding_o[c] = (count_q[c] != '0);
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

    a_req_held :
    assert property (waiting_q[c] |-> wr_req_valid_i[c] && req == req_past);
    a_req_beats :
    assert property (wr_req_valid_i[c] |-> req.beats >= 5'd1 && req.beats <= 5'd16);
    a_req_in_page :
    assert property (wr_req_valid_i[c] |->
      (OffsetBits + 1)'(req.addr[PageBits-1:BeatBits]) + (OffsetBits + 1)'(req.beats)
      <= (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
    a_count_bound :
    assert property (count_q[c] <= CountWidth'(AxiMaxOutstanding));
  end

  a_beat_last :
  assert property (beat_take |-> wr_beat_i[order_head.client].last == beat_end);
  a_bus_resp_expected :
  assert property (b_valid_i |->
    32'(b_client_i) < Clients && !resp_empty[bus_index] && !resp_head_refused[bus_index]);
  a_aw_held :
  assert property (aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
    {aw_client_o, aw_addr_o, aw_len_o}
  ));
  a_w_held :
  assert property (w_valid_o && !w_ready_i |=> w_valid_o && $stable({w_data_o, w_last_o}));
  a_issue_checked :
  assert property (slot_issue |-> chk_valid_o && chk_ok_i);
`endif

endmodule
