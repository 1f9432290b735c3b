// AXI read side: splits client requests at 4 KB, checks and issues bursts, steers R beats.
module ovf_axi_rd
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic         [Cfg.Clients-1:0] rd_req_valid_i,
  input  ovf_rd_req_t                    rd_req_i        [Cfg.Clients],
  output logic         [Cfg.Clients-1:0] rd_req_ready_o,
  output logic         [Cfg.Clients-1:0] rd_beat_valid_o,
  output ovf_rd_beat_t                   rd_beat_o,
  output logic         [Cfg.Clients-1:0] rd_outstanding_o,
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
  output logic                           ar_valid_o,
  output logic         [ClientWidth-1:0] ar_client_o,
  output logic         [  AddrWidth-1:0] ar_addr_o,
  output logic         [            7:0] ar_len_o,
  input  logic                           ar_ready_i,
  input  logic                           r_valid_i,
  input  logic         [ClientWidth-1:0] r_client_i,
  input  logic         [           63:0] r_data_i,
  input  logic                           r_error_i,
  input  logic                           r_last_i
);

  localparam int unsigned Clients = Cfg.Clients;
  localparam int unsigned IndexWidth = (Clients > 1) ? $clog2(Clients) : 1;
  localparam int unsigned CountWidth = $clog2(AxiMaxOutstanding + 1);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned OffsetBits = PageBits - BeatBits;  // beat index in a page

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [OffsetBits-1:0] offset_t;

  typedef struct packed {
    logic       req_last;  // last burst of the client request
    logic       refused;   // answered locally with error beats
    logic [4:0] beats;
  } burst_t;

  // Out-of-range indices never occur, so the client index is only narrowed
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t narrow(logic [ClientWidth-1:0] client);
    return index_t'(client);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SPLIT AT 4 KB
  // A request that crosses a page goes out as the part up to the page end,
  // then the rest from the start of the next page.
  logic [  Clients-1:0] second_q;
  logic [  Clients-1:0] eligible;
  logic [AddrWidth-1:0] part_addr     [Clients];
  logic [AddrWidth-1:0] part_last     [Clients];
  logic [          4:0] part_beats    [Clients];
  logic [  Clients-1:0] part_req_last;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    logic    [         AddrWidth-1:0] addr;
    logic    [AddrWidth-PageBits-1:0] page;
    logic    [AddrWidth-PageBits-1:0] next_page;
    offset_t                          offset;
    logic    [          OffsetBits:0] room;  // beats left in the page
    logic                             crosses;
    logic    [                   4:0] first_beats;
    offset_t                          end_offset;

    assign addr = rd_req_i[c].addr;
    assign page = addr[AddrWidth-1:PageBits];
    assign next_page = page + 1'b1;
    assign offset = addr[PageBits-1:BeatBits];
    assign room = (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes) - (OffsetBits + 1)'(offset);
    assign crosses = (OffsetBits + 1)'(rd_req_i[c].beats) > room;
    assign first_beats = crosses ? 5'(room) : rd_req_i[c].beats;

    always_comb begin
      if (!second_q[c]) begin
        part_beats[c]    = first_beats;
        part_req_last[c] = !crosses;
        end_offset       = offset + offset_t'(first_beats) - 1'b1;
        part_addr[c]     = addr;
        part_last[c]     = {page, end_offset, {BeatBits{1'b1}}};
      end else begin
        part_beats[c]    = rd_req_i[c].beats - 5'(room);
        part_req_last[c] = 1'b1;
        end_offset       = offset_t'(part_beats[c]) - 1'b1;
        part_addr[c]     = {next_page, {PageBits{1'b0}}};
        part_last[c]     = {next_page, end_offset, {BeatBits{1'b1}}};
      end
    end
  end

  // ARBITRATION INTO THE CHECK SLOT
  logic                    slot_valid_q;
  index_t                  slot_client_q;
  logic   [ AddrWidth-1:0] slot_addr_q;
  logic   [ AddrWidth-1:0] slot_last_q;
  burst_t                  slot_burst_q;
  logic                    slot_free;
  logic                    slot_issue;
  logic                    slot_refuse;
  logic                    arb_valid;
  index_t                  arb_index;
  logic   [   Clients-1:0] arb_grant;
  logic                    take;

  logic   [CountWidth-1:0] count_q                                           [Clients];
  logic   [   Clients-1:0] blocked_q;  // a refused burst is not yet answered
  logic                    ar_valid_q;

  // A client in the slot waits, so a refused burst is queued before any
  // later burst of that client reaches the bus.
  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      eligible[c] = rd_req_valid_i[c]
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

  // The slot moves on whenever the AR register has room, also for a refused
  // burst, so the guard result stays off the path to rd_req_ready_o.
  logic slot_advance;

  assign slot_advance = slot_valid_q && (!ar_valid_q || ar_ready_i);
  assign slot_issue   = slot_advance && chk_ok_i;
  assign slot_refuse  = slot_advance && !chk_ok_i;
  assign slot_free    = !slot_valid_q || slot_advance;
  assign take         = arb_valid && slot_free;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      rd_req_ready_o[c] = take && arb_grant[c] && part_req_last[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if (take && arb_grant[c]) begin
          second_q[c] <= !part_req_last[c];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_client_q <= '0;
      slot_addr_q   <= '0;
      slot_last_q   <= '0;
      slot_burst_q  <= '0;
    end else if (slot_free) begin
      slot_valid_q <= take;
      if (take) begin
        slot_client_q         <= arb_index;
        slot_addr_q           <= part_addr[arb_index];
        slot_last_q           <= part_last[arb_index];
        slot_burst_q.req_last <= part_req_last[arb_index];
        slot_burst_q.refused  <= 1'b0;
        slot_burst_q.beats    <= part_beats[arb_index];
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
  assign chk_next_addr_o   = part_addr[arb_index];
  assign chk_next_last_o   = part_last[arb_index];

  // AR REGISTER
  index_t                 ar_client_q;
  logic   [AddrWidth-1:0] ar_addr_q;
  logic   [          7:0] ar_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q  <= 1'b0;
      ar_client_q <= '0;
      ar_addr_q   <= '0;
      ar_len_q    <= '0;
    end else if (!ar_valid_q || ar_ready_i) begin
      ar_valid_q <= slot_issue;
      if (slot_issue) begin
        ar_client_q <= slot_client_q;
        ar_addr_q   <= slot_addr_q;
        ar_len_q    <= 8'(slot_burst_q.beats - 1'b1);
      end
    end
  end

  assign ar_valid_o  = ar_valid_q;
  assign ar_client_o = ClientWidth'(ar_client_q);
  assign ar_addr_o   = ar_addr_q;
  assign ar_len_o    = ar_len_q;

  // BURST QUEUES
  // One entry per burst of a client, in issue order, steers its R beats.
  logic   [Clients-1:0] queue_push;
  logic   [Clients-1:0] queue_pop;
  logic   [Clients-1:0] queue_empty;
  burst_t               queue_head  [Clients];
  burst_t               queue_entry;

  always_comb begin
    queue_entry         = slot_burst_q;
    queue_entry.refused = !chk_ok_i;
  end

  for (genvar c = 0; c < Clients; c++) begin : g_queue
    logic unused_full;
    logic [CountWidth-1:0] unused_level;

    assign queue_push[c] = (slot_issue || slot_refuse) && slot_client_q == index_t'(c);

    ovf_fifo #(
      .T    (burst_t),
      .Depth(AxiMaxOutstanding)
    ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (queue_push[c]),
      .data_i (queue_entry),
      .pop_i  (queue_pop[c]),
      .data_o (queue_head[c]),
      .full_o (unused_full),
      .empty_o(queue_empty[c]),
      .level_o(unused_level)
    );
  end

  // BEAT STEERING
  // Bus beats take priority because RREADY stays high. Error beats of a
  // refused burst fill the cycles without a bus beat.
  logic   [Clients-1:0] local_ready;
  logic                 local_valid;
  index_t               local_index;
  logic   [        4:0] local_count_q   [Clients];
  logic                 local_take;
  logic                 local_burst_end;
  index_t               bus_index;
  logic                 bus_burst_end;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      local_ready[c] = !queue_empty[c] && queue_head[c].refused;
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

  assign bus_index = narrow(r_client_i);
  assign bus_burst_end = r_valid_i && r_last_i;
  assign local_take = local_valid && !r_valid_i;
  assign local_burst_end = local_take
                        && (local_count_q[local_index] == queue_head[local_index].beats - 1'b1);

  always_comb begin
    queue_pop = '0;
    if (bus_burst_end) begin
      queue_pop[bus_index] = 1'b1;
    end else if (local_burst_end) begin
      queue_pop[local_index] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        local_count_q[c] <= '0;
      end
    end else if (local_take) begin
      local_count_q[local_index] <= local_burst_end ? '0 : local_count_q[local_index] + 1'b1;
    end
  end

  logic         beat_valid_q;
  index_t       beat_client_q;
  ovf_rd_beat_t beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q  <= 1'b0;
      beat_client_q <= '0;
      beat_q        <= '0;
    end else begin
      beat_valid_q <= r_valid_i || local_take;
      if (r_valid_i) begin
        beat_client_q <= bus_index;
        beat_q.data   <= r_data_i;
        beat_q.error  <= r_error_i;
        beat_q.last   <= r_last_i && queue_head[bus_index].req_last;
      end else if (local_take) begin
        beat_client_q <= local_index;
        beat_q.data   <= '0;
        beat_q.error  <= 1'b1;
        beat_q.last   <= local_burst_end && queue_head[local_index].req_last;
      end
    end
  end

  always_comb begin
    rd_beat_valid_o = '0;
    rd_beat_valid_o[beat_client_q] = beat_valid_q;
  end

  assign rd_beat_o = beat_q;

  // OUTSTANDING BURSTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < Clients; c++) begin
        count_q[c] <= '0;
      end
      blocked_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if ((take && arb_grant[c]) && !queue_pop[c]) begin
          count_q[c] <= count_q[c] + 1'b1;
        end else if (!(take && arb_grant[c]) && queue_pop[c]) begin
          count_q[c] <= count_q[c] - 1'b1;
        end
        if (slot_refuse && slot_client_q == index_t'(c)) begin
          blocked_q[c] <= 1'b1;
        end else if (local_burst_end && local_index == index_t'(c)) begin
          blocked_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      rd_outstanding_o[c] = (count_q[c] != '0);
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
  ovf_rd_req_t               req_past_q[Clients];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= rd_req_valid_i & ~rd_req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    req_past_q <= rd_req_i;
  end

  for (genvar c = 0; c < Clients; c++) begin : g_client_check
    ovf_rd_req_t req;
    ovf_rd_req_t req_past;

    assign req      = rd_req_i[c];
    assign req_past = req_past_q[c];

    a_req_held :
    assert property (waiting_q[c] |-> rd_req_valid_i[c] && req == req_past);
    a_req_beats :
    assert property (rd_req_valid_i[c] |-> rd_req_i[c].beats >= 5'd1 && rd_req_i[c].beats <= 5'd16);
    a_count_bound :
    assert property (count_q[c] <= CountWidth'(AxiMaxOutstanding));
    a_second_held :
    assert property (second_q[c] |-> rd_req_valid_i[c]);
  end

  a_bus_beat_expected :
  assert property (r_valid_i |->
    32'(r_client_i) < Clients && !queue_empty[bus_index] && !queue_head[bus_index].refused);
  a_ar_held :
  assert property (ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
    {ar_client_o, ar_addr_o, ar_len_o}
  ));
  a_ar_no_page_cross :
  assert property (ar_valid_o |->
    (OffsetBits + 1)'(ar_addr_o[PageBits-1:BeatBits]) + (OffsetBits + 1)'(ar_len_o)
    < (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
  a_ar_len :
  assert property (ar_valid_o |-> ar_len_o < 8'(AxiMaxBurstBeats));
  a_issue_checked :
  assert property (slot_issue |-> chk_valid_o && chk_ok_i);
`endif

endmodule
