// AXI write side: holds each stream's beats and issues a burst only once all its beats are held.
module ovf_rdp_axi_wr
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned StreamBeats = 32,
  parameter int unsigned MaxBursts   = 16
) (
  input logic clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input logic clear_i,
  input logic abort_i,  // drop segments and unsent beats
  input logic refuse_ok_i,
  input logic issue_ok_i,
  input logic zero_strobe_i,
  input rdp_window_t window_i,
  input logic [NumStreams-1:0] wr_seg_valid_i,
  input rdp_segment_t wr_seg_i[NumStreams],
  output logic [NumStreams-1:0] wr_seg_ready_o,
  input logic [NumStreams-1:0] wr_beat_valid_i,
  input logic [63:0] wr_beat_i[NumStreams],
  output logic [NumStreams-1:0] wr_beat_ready_o,
  output logic aw_valid_o,
  output logic [AddrWidth-1:0] aw_addr_o,
  output logic [7:0] aw_len_o,
  input logic aw_ready_i,
  output logic w_valid_o,
  output logic [63:0] w_data_o,
  output logic [7:0] w_strb_o,
  output logic w_last_o,
  input logic w_ready_i,
  input logic b_valid_i,
  input logic [1:0] b_resp_i,
  output logic refuse_o,
  output logic resp_error_o,
  output logic [1:0] resp_o,
  output logic idle_o
);

  localparam int unsigned BurstWidth = $clog2(AxiMaxBurstBeats + 1);
  localparam int unsigned LevelWidth = $clog2(StreamBeats + 1);
  localparam int unsigned BurstCountWidth = $clog2(MaxBursts + 1);
  localparam int unsigned StreamWidth = $clog2(NumStreams);
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned OffsetBits = PageBits - BeatBits;

  typedef logic [StreamWidth-1:0] stream_t;

  typedef struct packed {
    stream_t               stream;
    logic [BurstWidth-1:0] beats;
  } order_t;

  // STREAMS
  logic [NumStreams-1:0] slot_valid;
  logic [ AddrWidth-1:0] slot_addr  [NumStreams];
  logic [BurstWidth-1:0] slot_beats [NumStreams];
  logic [NumStreams-1:0] slot_ready;
  logic [NumStreams-1:0] split_busy;
  logic [NumStreams-1:0] eligible;
  logic [NumStreams-1:0] refuse;
  logic [NumStreams-1:0] grant;
  logic [NumStreams-1:0] beat_pop;
  logic [NumStreams-1:0] beat_empty;
  logic [          63:0] beat_head  [NumStreams];
  logic [LevelWidth-1:0] beat_level [NumStreams];
  logic [LevelWidth-1:0] committed_q[NumStreams];  // beats of loaded AWs not yet sent
  logic                  aw_load;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream
    logic [ AddrWidth-1:0] slot_last;
    logic [           1:0] unused_slot_kind;
    logic                  beat_full;
    logic                  beat_push;
    logic                  beat_flush;
    logic [LevelWidth-1:0] available;
    logic                  in_window;

    ovf_rdp_axi_split #(
      .BurstWidth(BurstWidth)
    ) u_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .drop_i       (abort_i),
      .seg_valid_i  (wr_seg_valid_i[s]),
      .seg_i        (wr_seg_i[s]),
      .seg_ready_o  (wr_seg_ready_o[s]),
      .burst_valid_o(slot_valid[s]),
      .burst_addr_o (slot_addr[s]),
      .burst_last_o (slot_last),
      .burst_beats_o(slot_beats[s]),
      .burst_kind_o (unused_slot_kind),
      .burst_ready_i(slot_ready[s]),
      .busy_o       (split_busy[s])
    );

    // Beats that arrive during an abort are taken and dropped. Once the
    // beats owed to loaded AWs have left, the rest of the FIFO is dropped.
    assign beat_push = wr_beat_valid_i[s] && !beat_full && !abort_i;
    assign beat_flush = clear_i || (abort_i && committed_q[s] == '0);
    assign wr_beat_ready_o[s] = !clear_i && (abort_i || !beat_full);

    ovf_fifo #(
      .T    (logic [63:0]),
      .Depth(StreamBeats)
    ) u_beats (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(beat_flush),
      .push_i (beat_push),
      .data_i (wr_beat_i[s]),
      .pop_i  (beat_pop[s]),
      .data_o (beat_head[s]),
      .full_o (beat_full),
      .empty_o(beat_empty[s]),
      .level_o(beat_level[s])
    );

    // CHECK
    assign available = beat_level[s] - committed_q[s];
    assign in_window = (slot_addr[s] >= window_i.base) && (slot_last <= window_i.limit);
    assign eligible[s] = slot_valid[s] && in_window && (available >= LevelWidth'(slot_beats[s]));
    assign refuse[s] = slot_valid[s] && !in_window && refuse_ok_i;
    assign slot_ready[s] = (aw_load && grant[s]) || refuse[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        committed_q[s] <= '0;
      end else if (clear_i) begin
        committed_q[s] <= '0;
      end else begin
        committed_q[s] <= committed_q[s]
                        + ((aw_load && grant[s]) ? LevelWidth'(slot_beats[s]) : '0)
                        - LevelWidth'(beat_pop[s]);
      end
    end
  end

  assign refuse_o = |refuse;

  // ARBITRATION
  logic                          arb_valid;
  stream_t                       arb_index;
  logic                          aw_free;
  logic    [BurstCountWidth-1:0] bursts_q;

  ovf_rr_arb #(
    .Count     (NumStreams),
    .IndexWidth(StreamWidth)
  ) u_arb (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (eligible),
    .accept_i(aw_load),
    .valid_o (arb_valid),
    .index_o (arb_index),
    .grant_o (grant)
  );

  assign aw_free = !aw_valid_o || aw_ready_i;
  assign aw_load = arb_valid && aw_free && (bursts_q < BurstCountWidth'(MaxBursts)) && issue_ok_i;

  // ADDRESS REGISTER
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_o <= 1'b0;
      aw_addr_o  <= '0;
      aw_len_o   <= '0;
    end else if (clear_i) begin
      aw_valid_o <= 1'b0;
    end else if (aw_free) begin
      aw_valid_o <= aw_load;
      if (aw_load) begin
        aw_addr_o <= slot_addr[arb_index];
        aw_len_o  <= 8'(slot_beats[arb_index] - 1'b1);
      end
    end
  end

  // WRITE DATA ORDER
  // Each loaded AW queues its stream, so W beats follow the AW order. They
  // may lead their AW handshake, because a subordinate may wait for WVALID
  // before it raises AWREADY.
  order_t                       order_entry;
  order_t                       order_head;
  logic                         order_empty;
  logic                         order_pop;
  logic                         unused_order_full;
  logic   [BurstCountWidth-1:0] unused_order_level;

  assign order_entry.stream = arb_index;
  assign order_entry.beats  = slot_beats[arb_index];

  ovf_fifo #(
    .T    (order_t),
    .Depth(MaxBursts)
  ) u_order (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (aw_load),
    .data_i (order_entry),
    .pop_i  (order_pop),
    .data_o (order_head),
    .full_o (unused_order_full),
    .empty_o(order_empty),
    .level_o(unused_order_level)
  );

  // WRITE DATA REGISTER
  logic [BurstWidth-2:0] w_count_q;
  logic                  w_free;
  logic                  w_load;
  logic                  w_end;

  assign w_free = !w_valid_o || w_ready_i;
  assign w_load = !order_empty && w_free;
  assign w_end = w_load && ((BurstWidth)'(w_count_q) == order_head.beats - 1'b1);
  assign order_pop = w_end;

  always_comb begin
    beat_pop = '0;
    beat_pop[order_head.stream] = w_load;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_count_q <= '0;
    end else if (clear_i) begin
      w_count_q <= '0;
    end else if (w_load) begin
      w_count_q <= w_end ? '0 : w_count_q + 1'b1;
    end
  end

  // Beats owed after an error or a stop go out with no byte enabled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= 1'b0;
      w_data_o  <= '0;
      w_strb_o  <= '0;
      w_last_o  <= 1'b0;
    end else if (clear_i) begin
      w_valid_o <= 1'b0;
    end else if (w_free) begin
      w_valid_o <= w_load;
      if (w_load) begin
        w_data_o <= beat_head[order_head.stream];
        w_strb_o <= zero_strobe_i ? '0 : '1;
        w_last_o <= w_end;
      end
    end
  end

  // WRITE RESPONSE REGISTER
  logic       b_valid_q;
  logic [1:0] b_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= '0;
    end else begin
      b_valid_q <= b_valid_i;
      b_resp_q  <= b_resp_i;
    end
  end

  assign resp_error_o = b_valid_q && b_resp_q[1];
  assign resp_o = b_resp_q;

  // OUTSTANDING BURSTS
  // Counted from the AW load to the write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else if (clear_i) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + BurstCountWidth'(aw_load) - BurstCountWidth'(b_valid_q);
    end
  end

  assign idle_o = (bursts_q == '0) && (split_busy == '0) && (&beat_empty);

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_aw_held :
  assert property (aw_valid_o && !aw_ready_i && !clear_i |=> aw_valid_o && $stable(
      {aw_addr_o, aw_len_o}
  ));
  a_w_held :
  assert property (w_valid_o && !w_ready_i && !clear_i |=> w_valid_o && $stable(
      {w_data_o, w_strb_o, w_last_o}
  ));
  a_aw_len :
  assert property (aw_valid_o |-> aw_len_o < 8'(AxiMaxBurstBeats));
  a_aw_in_page :
  assert property (aw_valid_o |->
    (OffsetBits + 1)'(aw_addr_o[PageBits-1:BeatBits]) + (OffsetBits + 1)'(aw_len_o)
    < (OffsetBits + 1)'(AxiBoundaryBytes / AxiBeatBytes));
  a_aw_inside :
  assert property (aw_valid_o |->
    aw_addr_o >= window_i.base && aw_addr_o + AddrWidth'({aw_len_o, 3'b111}) <= window_i.limit);
  a_aw_beats_held :
  assert property (aw_load |-> beat_level[arb_index] - committed_q[arb_index]
                               >= LevelWidth'(slot_beats[arb_index]));
  a_w_not_waiting :
  assert property (!order_empty && w_free |-> w_load);
  a_bursts_bound :
  assert property (bursts_q <= BurstCountWidth'(MaxBursts));
  a_clear_quiet :
  assert property (clear_i |-> bursts_q == '0);
  a_b_expected :
  assert property (b_valid_q |-> bursts_q != '0);
  a_w_beat_held :
  assert property (w_load |-> !beat_empty[order_head.stream]);
  a_stream_built :
  assert property (!order_empty |-> 32'(order_head.stream) < NumStreams);

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_check
    a_committed_held :
    assert property (committed_q[s] <= beat_level[s]);
  end
`endif

endmodule
