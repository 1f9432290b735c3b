// Formal harness of the AXI write side at small depths against a free subordinate.
module ovf_rdp_axi_wr_fv
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned StreamBeats = 16,
  parameter int unsigned MaxBursts   = 2
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          clear_i,
  input logic                          abort_i,
  input logic                          refuse_ok_i,
  input logic                          issue_ok_i,
  input logic                          zero_strobe_i,
  input rdp_window_t                   window_i,
  input logic         [NumStreams-1:0] wr_seg_valid_i,
  input rdp_segment_t [NumStreams-1:0] wr_seg_i,
  input logic         [NumStreams-1:0] wr_beat_valid_i,
  input logic                          aw_ready_i,
  input logic                          w_ready_i,
  input logic                          b_valid_i,
  input logic         [           1:0] b_resp_i
);

  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned StreamWidth = $clog2(NumStreams);
  localparam int unsigned SlotWidth = (MaxBursts > 1) ? $clog2(MaxBursts) : 1;
  localparam int unsigned CountWidth = $clog2(MaxBursts + 1) + 2;
  localparam int unsigned BeatCountWidth =
      $clog2(MaxBursts * AxiMaxBurstBeats + StreamBeats + 1) + 2;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [StreamWidth-1:0] stream_t;

  typedef struct packed {
    stream_t    stream;
    logic [3:0] len;
  } aw_entry_t;

  rdp_segment_t                    wr_seg       [NumStreams];
  logic         [            63:0] wr_beat      [NumStreams];
  logic         [NumStreams-1:0]   wr_seg_ready;
  logic         [NumStreams-1:0]   wr_beat_ready;
  logic                            aw_valid;
  logic         [ AddrWidth-1:0]   aw_addr;
  logic         [            7:0]  aw_len;
  logic                            w_valid;
  logic         [           63:0]  w_data;
  logic         [            7:0]  w_strb;
  logic                            w_last;
  logic                            refuse;
  logic                            resp_error;
  logic         [            1:0]  resp;
  logic                            idle;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_in
    assign wr_seg[s]  = wr_seg_i[s];
    assign wr_beat[s] = 64'(s);
  end

  ovf_rdp_axi_wr #(
    .StreamBeats(StreamBeats),
    .MaxBursts  (MaxBursts)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .abort_i        (abort_i),
    .refuse_ok_i    (refuse_ok_i),
    .issue_ok_i     (issue_ok_i),
    .zero_strobe_i  (zero_strobe_i),
    .window_i       (window_i),
    .wr_seg_valid_i (wr_seg_valid_i),
    .wr_seg_i       (wr_seg),
    .wr_seg_ready_o (wr_seg_ready),
    .wr_beat_valid_i(wr_beat_valid_i),
    .wr_beat_i      (wr_beat),
    .wr_beat_ready_o(wr_beat_ready),
    .aw_valid_o     (aw_valid),
    .aw_addr_o      (aw_addr),
    .aw_len_o       (aw_len),
    .aw_ready_i     (aw_ready_i),
    .w_valid_o      (w_valid),
    .w_data_o       (w_data),
    .w_strb_o       (w_strb),
    .w_last_o       (w_last),
    .w_ready_i      (w_ready_i),
    .b_valid_i      (b_valid_i),
    .b_resp_i       (b_resp_i),
    .refuse_o       (refuse),
    .resp_error_o   (resp_error),
    .resp_o         (resp),
    .idle_o         (idle)
  );

  // WRITE BURSTS
  // A burst enters the shadow when its AW is loaded, with the stream the
  // side picked, and leaves with its last W beat. W beats may lead the AW
  // handshake.
  logic                            aw_load;
  logic                            aw_fire;
  logic                            w_fire;
  logic                            w_end;
  aw_entry_t                       write_q      [MaxBursts];
  slot_t                           write_head_q;
  slot_t                           write_tail_q;
  count_t                          writes_q;      // AW loaded, last W not yet
  count_t                          addressed_q;   // AW taken, B not yet
  count_t                          written_q;     // last W taken, B not yet
  logic           [           3:0] write_beat_q;
  beat_count_t                     owed_q       [NumStreams];  // beats of loaded AWs still held
  stream_t                         w_stream_q;    // stream of the beat in the W register
  stream_t                         load_stream;
  logic           [NumStreams-1:0] beat_pop;
  aw_entry_t                       write_head;
  aw_entry_t                       write_newest;

  function automatic slot_t slot_step(input slot_t slot, input int unsigned step);
    return slot_t'((int'(slot) + step) % MaxBursts);
  endfunction

  assign aw_load      = u_wr.aw_load;
  assign load_stream  = u_wr.arb_index;
  assign aw_fire      = aw_valid && aw_ready_i;
  assign w_fire       = w_valid && w_ready_i;
  assign w_end        = w_fire && w_last;
  assign beat_pop     = u_wr.beat_pop;
  assign write_head   = write_q[write_head_q];
  assign write_newest = write_q[slot_step(write_tail_q, MaxBursts - 1)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_head_q <= '0;
      write_tail_q <= '0;
      writes_q     <= '0;
      addressed_q  <= '0;
      written_q    <= '0;
      write_beat_q <= '0;
      w_stream_q   <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        owed_q[s] <= '0;
      end
    end else if (clear_i) begin
      write_head_q <= '0;
      write_tail_q <= '0;
      writes_q     <= '0;
      write_beat_q <= '0;
      for (int s = 0; s < NumStreams; s++) begin
        owed_q[s] <= '0;
      end
    end else begin
      if (aw_load) begin
        write_tail_q <= slot_step(write_tail_q, 1);
      end
      if (w_end) begin
        write_head_q <= slot_step(write_head_q, 1);
      end
      if (w_fire) begin
        write_beat_q <= w_last ? '0 : write_beat_q + 1'b1;
      end
      writes_q    <= writes_q + count_t'(aw_load) - count_t'(w_end);
      addressed_q <= addressed_q + count_t'(aw_fire) - count_t'(b_valid_i);
      written_q   <= written_q + count_t'(w_end) - count_t'(b_valid_i);
      for (int s = 0; s < NumStreams; s++) begin
        owed_q[s] <= owed_q[s]
                   + ((aw_load && load_stream == stream_t'(s))
                      ? beat_count_t'(u_wr.slot_beats[s]) : '0)
                   - beat_count_t'(beat_pop[s]);
        if (beat_pop[s]) begin
          w_stream_q <= stream_t'(s);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load && !clear_i) begin
      write_q[write_tail_q] <= '{stream: load_stream, len: 4'(u_wr.slot_beats[load_stream] - 1'b1)};
    end
  end

  // ENVIRONMENT
  // BREADY is high outside reset, and a response comes only for a burst
  // whose AW and last W beat have both gone. The window changes only while
  // the side is idle and offered nothing, and a clear comes only while it is
  // idle. As in the manager, a burst issues or is refused only while no
  // abort is in force.
  logic        start_q = 1'b1;
  rdp_window_t window_q;

  always_ff @(posedge clk_i) begin
    start_q  <= 1'b0;
    window_q <= window_i;
  end

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end else begin
      assume (window_i == window_q || (idle && wr_seg_valid_i == '0));
    end
    assume (!clear_i || idle);
    assume (!issue_ok_i || refuse_ok_i);
    assume (!refuse_ok_i || !abort_i);
    for (int s = 0; s < NumStreams; s++) begin
      assume (!wr_seg_valid_i[s]
              || (wr_seg_i[s].beats != '0 && wr_seg_i[s].addr[BeatBits-1:0] == '0));
    end
    if (rst_ni) begin
      assume (!b_valid_i || (addressed_q != '0 && written_q != '0));
    end
  end

  // PROPERTIES
  logic                 aw_waiting_q;
  logic                 w_waiting_q;
  logic [AddrWidth+7:0] aw_q;
  logic [          8:0] w_q;
  logic [  AddrWidth:0] aw_last;
  logic                 aw_formed;
  logic                 aw_inside;
  logic                 aw_held;
  logic                 w_held;
  logic                 aw_beats_held;
  logic                 aw_matches_order;
  logic                 w_offered_q;
  logic                 w_not_starved;
  logic                 w_last_right;
  logic                 w_stream_right;
  logic                 w_strobe_whole;
  logic                 writes_bound;
  logic                 idle_right;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_waiting_q <= 1'b0;
      w_waiting_q  <= 1'b0;
    end else begin
      aw_waiting_q <= aw_valid && !aw_ready_i;
      w_waiting_q  <= w_valid && !w_ready_i;
    end
  end

  // A W beat is owed when a loaded burst has beats that have not reached the
  // W register. It must show in the next cycle if the register is free.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_offered_q <= 1'b0;
    end else begin
      w_offered_q <= !clear_i && writes_q > count_t'(w_valid && w_last) && (!w_valid || w_ready_i);
    end
  end

  always_ff @(posedge clk_i) begin
    aw_q <= {aw_addr, aw_len};
    w_q  <= {w_strb, w_last};
  end

  assign aw_last   = (AddrWidth + 1)'(aw_addr) + (AddrWidth + 1)'({aw_len, 3'b111});
  assign aw_formed = !aw_valid
                  || (aw_len < 8'(AxiMaxBurstBeats) && aw_addr[BeatBits-1:0] == '0
                      && aw_last[AddrWidth:PageBits]
                         == (AddrWidth + 1 - PageBits)'(aw_addr[AddrWidth-1:PageBits]));
  assign aw_inside = !aw_valid
                  || (aw_addr >= window_i.base && aw_last <= (AddrWidth + 1)'(window_i.limit));
  assign aw_held   = !aw_waiting_q || clear_i || (aw_valid && {aw_addr, aw_len} == aw_q);
  assign w_held    = !w_waiting_q || clear_i || (w_valid && {w_strb, w_last} == w_q);

  // Every W beat of a loaded AW is held until it is sent, so no burst waits
  // on the datapath once its AW shows.
  always_comb begin
    aw_beats_held = 1'b1;
    for (int s = 0; s < NumStreams; s++) begin
      aw_beats_held &= owed_q[s] <= beat_count_t'(u_wr.beat_level[s]);
    end
  end

  assign aw_matches_order = !aw_valid || (writes_q + addressed_q + written_q != '0
                                          && aw_len == 8'(write_newest.len));
  assign w_not_starved    = !w_offered_q || w_valid;
  assign w_last_right     = !w_valid || (writes_q != '0
                                         && w_last == (write_beat_q == write_head.len));
  assign w_stream_right   = !w_valid || w_stream_q == write_head.stream;
  assign w_strobe_whole   = !w_valid || w_strb == '0 || w_strb == '1;
  assign writes_bound     = addressed_q < count_t'(MaxBursts) + count_t'(!aw_valid)
                         && written_q <= count_t'(MaxBursts) && writes_q <= count_t'(MaxBursts);
  assign idle_right       = !idle || (addressed_q == '0 && !aw_valid && !w_valid && writes_q == '0);

  // INDUCTION LEMMAS
  // The side's counts and burst order against the shadow, and the bursts the
  // splits hold.
  logic        counts_agree;
  logic        order_agrees;
  logic        shadow_agrees;
  logic        splits_formed;
  logic        skip;
  beat_count_t expected_committed[NumStreams];

  assign skip = w_valid && w_last;

  always_comb begin
    order_agrees = count_t'(u_wr.u_order.level_q) + count_t'(skip) == writes_q
                && u_wr.u_order.level_q <= (CountWidth - 2)'(MaxBursts)
                && u_wr.u_order.write_ptr_q
                   == slot_step(u_wr.u_order.read_ptr_q, int'(u_wr.u_order.level_q))
                && write_tail_q == slot_step(write_head_q, int'(writes_q))
                && u_wr.w_count_q
                   == (!w_valid ? write_beat_q : skip ? 4'd0 : write_beat_q + 1'b1);
    for (int s = 0; s < NumStreams; s++) begin
      expected_committed[s] = '0;
    end
    for (int j = 0; j < MaxBursts; j++) begin
      if (count_t'(j) < count_t'(u_wr.u_order.level_q)) begin
        automatic slot_t     order_slot   = slot_step(u_wr.u_order.read_ptr_q, j);
        automatic aw_entry_t shadow       = write_q[slot_step(write_head_q, j + int'(skip))];
        automatic stream_t   entry_stream = u_wr.u_order.mem_q[order_slot].stream;
        automatic logic [4:0] entry_beats = u_wr.u_order.mem_q[order_slot].beats;
        order_agrees &= entry_stream == shadow.stream && entry_beats == 5'(shadow.len) + 1'b1
                     && 32'(entry_stream) < NumStreams;
        for (int s = 0; s < NumStreams; s++) begin
          if (entry_stream == stream_t'(s)) begin
            expected_committed[s] += beat_count_t'(entry_beats);
            if (j == 0) begin
              expected_committed[s] -= beat_count_t'(u_wr.w_count_q);
            end
          end
        end
      end
    end
    if (u_wr.u_order.level_q != '0) begin
      order_agrees &= 5'(u_wr.w_count_q) < u_wr.u_order.mem_q[u_wr.u_order.read_ptr_q].beats;
    end
  end

  always_comb begin
    counts_agree = count_t'(u_wr.bursts_q)
                   == addressed_q + count_t'(aw_valid) + count_t'(u_wr.b_valid_q)
                && count_t'(u_wr.bursts_q) <= count_t'(MaxBursts)
                && addressed_q + count_t'(aw_valid) == written_q + writes_q
                && (!w_valid || 32'(w_stream_q) < NumStreams);
    for (int s = 0; s < NumStreams; s++) begin
      counts_agree &= beat_count_t'(u_wr.committed_q[s]) == expected_committed[s]
                   && beat_count_t'(u_wr.committed_q[s]) == owed_q[s]
                   && u_wr.committed_q[s] <= u_wr.beat_level[s]
                   && beat_count_t'(u_wr.beat_level[s]) <= beat_count_t'(StreamBeats);
    end
  end

  always_comb begin
    shadow_agrees = 1'b1;
    for (int j = 0; j < MaxBursts; j++) begin
      if (count_t'(j) < writes_q) begin
        shadow_agrees &= 32'(write_q[slot_step(write_head_q, j)].stream) < NumStreams;
      end
    end
    if (writes_q != '0) begin
      shadow_agrees &= write_beat_q <= write_head.len;
    end else begin
      shadow_agrees &= write_beat_q == '0;
    end
  end

  logic [NumStreams-1:0] split_formed;

  for (genvar s = 0; s < NumStreams; s++) begin : g_split_check
    assign split_formed[s] =
        (!u_wr.g_stream[s].u_split.out_valid_q
         || (u_wr.g_stream[s].u_split.out_beats_q != '0
             && u_wr.g_stream[s].u_split.out_beats_q <= 5'(AxiMaxBurstBeats)
             && u_wr.g_stream[s].u_split.out_addr_q[BeatBits-1:0] == '0
             && 10'(u_wr.g_stream[s].u_split.out_addr_q[PageBits-1:BeatBits])
                + 10'(u_wr.g_stream[s].u_split.out_beats_q) <= 10'(AxiBoundaryBytes / AxiBeatBytes)
             && u_wr.g_stream[s].u_split.out_last_q
                == u_wr.g_stream[s].u_split.out_addr_q
                   + AddrWidth'({u_wr.g_stream[s].u_split.out_beats_q, 3'b000}) - 1'b1))
        && (!u_wr.g_stream[s].u_split.active_q
            || (u_wr.g_stream[s].u_split.left_q != '0
                && u_wr.g_stream[s].u_split.addr_q[BeatBits-1:0] == '0));
  end

  assign splits_formed = &split_formed;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (counts_agree);
      assert (order_agrees);
      assert (shadow_agrees);
      assert (splits_formed);
      assert (aw_formed);
      assert (aw_inside);
      assert (aw_held);
      assert (w_held);
      assert (aw_beats_held);
      assert (aw_matches_order);
      assert (w_not_starved);
      assert (w_last_right);
      assert (w_stream_right);
      assert (w_strobe_whole);
      assert (writes_bound);
      assert (idle_right);
    end
  end

endmodule
