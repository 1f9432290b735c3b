// AXI read side: splits client requests at 4 KB, checks and issues bursts, steers R beats.
module ovf_axi_rd
  import ovf_pkg::*, ovf_bus_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                           clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                           rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic         [Cfg.Clients-1:0] rd_req_valid_i,
  input  ovf_rd_req_t                    rd_req_i         [Cfg.Clients],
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

  // SPLIT AT 4 KB
  // A request that crosses a page goes out as the part up to the page end,
  // then the rest from the start of the next page.
  logic    [  Clients-1:0] second_q;
  logic    [AddrWidth-1:0] part_addr     [Clients];
  offset_t                 part_end      [Clients];
  logic    [          4:0] part_beats    [Clients];
  logic    [  Clients-1:0] part_req_last;

  for (genvar c = 0; c < Clients; c++) begin : g_split
    logic    [         AddrWidth-1:0] addr;
    logic    [AddrWidth-PageBits-1:0] page;
    logic    [AddrWidth-PageBits-1:0] next_page;
    offset_t                          offset;
    logic    [          OffsetBits:0] room;  // beats left in the page
    logic                             crosses;
    logic    [                   4:0] first_beats;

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
        part_addr[c]     = addr;
        part_end[c]      = offset + offset_t'(first_beats) - 1'b1;
      end else begin
        part_beats[c]    = rd_req_i[c].beats - 5'(room);
        part_req_last[c] = 1'b1;
        part_addr[c]     = {next_page, {PageBits{1'b0}}};
        part_end[c]      = offset_t'(part_beats[c]) - 1'b1;
      end
    end
  end

  // ISSUE
  logic   [Clients-1:0] req_take;
  logic                 slot_done;
  index_t               slot_client;
  logic   [        4:0] slot_beats;
  logic   [Clients-1:0] queue_pop;
  logic   [Clients-1:0] answered;

  ovf_axi_issue #(
    .Clients   (Clients),
    .IndexWidth(IndexWidth)
  ) u_issue (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .req_valid_i      (rd_req_valid_i),
    .req_addr_i       (part_addr),
    .req_end_i        (part_end),
    .req_beats_i      (part_beats),
    .req_last_i       (part_req_last),
    .req_take_o       (req_take),
    .req_ready_o      (rd_req_ready_o),
    .room_i           (1'b1),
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
    .ax_valid_o       (ar_valid_o),
    .ax_client_o      (ar_client_o),
    .ax_addr_o        (ar_addr_o),
    .ax_len_o         (ar_len_o),
    .ax_ready_i       (ar_ready_i),
    .burst_done_i     (queue_pop),
    .answered_i       (answered),
    .outstanding_o    (rd_outstanding_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_q <= '0;
    end else begin
      for (int unsigned c = 0; c < Clients; c++) begin
        if (req_take[c]) begin
          second_q[c] <= !rd_req_ready_o[c];
        end
      end
    end
  end

  // BURST QUEUES
  // One entry per burst of a client, in issue order, steers its R beats.
  logic   [Clients-1:0] queue_push;
  logic   [Clients-1:0] queue_empty;
  burst_t               queue_head  [Clients];
  burst_t               queue_entry;

  // The client in the slot is not granted again before the slot moves on,
  // so its second_q still tells whether the slot's burst ends the request.
  assign queue_entry.req_last = !second_q[slot_client];
  assign queue_entry.refused  = !chk_ok_i;
  assign queue_entry.beats    = slot_beats;

  for (genvar c = 0; c < Clients; c++) begin : g_queue
    logic unused_full;
    logic [CountWidth-1:0] unused_level;

    assign queue_push[c] = slot_done && slot_client == index_t'(c);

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
  // Error beats of a refused burst fill the cycles without a bus beat.
  logic         [Clients-1:0] local_ready;
  logic         [        4:0] local_beats [Clients];
  index_t                     local_index;
  logic                       local_end;
  index_t                     bus_index;
  ovf_rd_beat_t               bus_beat;
  ovf_rd_beat_t               local_beat;

  always_comb begin
    for (int unsigned c = 0; c < Clients; c++) begin
      local_ready[c] = !queue_empty[c] && queue_head[c].refused;
      local_beats[c] = queue_head[c].beats;
    end
  end

  assign bus_beat.data    = r_data_i;
  assign bus_beat.error   = r_error_i;
  assign bus_beat.last    = r_last_i && queue_head[bus_index].req_last;
  assign local_beat.data  = '0;
  assign local_beat.error = 1'b1;
  assign local_beat.last  = local_end && queue_head[local_index].req_last;

  ovf_axi_resp #(
    .Clients   (Clients),
    .IndexWidth(IndexWidth),
    .T         (ovf_rd_beat_t),
    .Bursts    (1'b1)
  ) u_resp (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .local_ready_i (local_ready),
    .local_beats_i (local_beats),
    .local_data_i  (local_beat),
    .local_client_o(local_index),
    .local_end_o   (local_end),
    .bus_valid_i   (r_valid_i),
    .bus_client_i  (r_client_i),
    .bus_end_i     (r_last_i),
    .bus_data_i    (bus_beat),
    .bus_client_o  (bus_index),
    .burst_done_o  (queue_pop),
    .answered_o    (answered),
    .valid_o       (rd_beat_valid_o),
    .data_o        (rd_beat_o)
  );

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

    // A client may withdraw a request that was not taken when its frame ends
    a_req_held :
    assert property (waiting_q[c] && rd_req_valid_i[c] |-> req == req_past);
    a_req_beats :
    assert property (rd_req_valid_i[c] |-> rd_req_i[c].beats >= 5'd1 && rd_req_i[c].beats <= 5'd16);
    a_second_held :
    assert property (second_q[c] |-> rd_req_valid_i[c]);
  end

  a_bus_beat_expected :
  assert property (r_valid_i |->
    32'(r_client_i) < Clients && !queue_empty[bus_index] && !queue_head[bus_index].refused);
  a_ar_no_page_cross :
  assert property (ar_valid_o |->
    (OffsetBits + 1)'(ar_addr_o[PageBits-1:BeatBits]) + (OffsetBits + 1)'(ar_len_o)
    < (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
`endif

endmodule
