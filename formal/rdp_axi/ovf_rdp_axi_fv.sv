// Formal harness of the range-Doppler AXI manager against a free subordinate and free units.
module ovf_rdp_axi_fv
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          clear_i,
  input logic                          stop_i,
  input rdp_window_t                   window_i,
  input ovf_axi_rsp_t                  axi_rsp_i,
  input logic                          rd_seg_valid_i,
  input rdp_segment_t                  rd_seg_i,
  input logic                          rd_beat_ready_i,
  input logic         [NumStreams-1:0] wr_seg_valid_i,
  input rdp_segment_t [NumStreams-1:0] wr_seg_i,
  input logic         [NumStreams-1:0] wr_beat_valid_i
);

  localparam int unsigned MaxBursts = 16;
  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);

  typedef logic [4:0] burst_count_t;
  typedef logic [3:0] slot_t;

  ovf_axi_req_t                    axi_req;
  rdp_segment_t                    wr_seg          [NumStreams];
  logic         [            63:0] wr_beat         [NumStreams];
  logic                            rd_seg_ready;
  logic                            rd_beat_valid;
  rdp_read_beat_t                  rd_beat;
  logic         [NumStreams-1:0]   wr_seg_ready;
  logic         [NumStreams-1:0]   wr_beat_ready;
  rdp_bus_error_t                  error;
  logic                            rd_idle;
  logic                            wr_idle;

  for (genvar s = 0; s < NumStreams; s++) begin : g_stream_in
    assign wr_seg[s]  = wr_seg_i[s];
    assign wr_beat[s] = 64'(s);
  end

  ovf_rdp_axi u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .stop_i         (stop_i),
    .window_i       (window_i),
    .axi_req_o      (axi_req),
    .axi_rsp_i      (axi_rsp_i),
    .rd_seg_valid_i (rd_seg_valid_i),
    .rd_seg_i       (rd_seg_i),
    .rd_seg_ready_o (rd_seg_ready),
    .rd_beat_valid_o(rd_beat_valid),
    .rd_beat_o      (rd_beat),
    .rd_beat_ready_i(rd_beat_ready_i),
    .wr_seg_valid_i (wr_seg_valid_i),
    .wr_seg_i       (wr_seg),
    .wr_seg_ready_o (wr_seg_ready),
    .wr_beat_valid_i(wr_beat_valid_i),
    .wr_beat_i      (wr_beat),
    .wr_beat_ready_o(wr_beat_ready),
    .error_o        (error),
    .rd_idle_o      (rd_idle),
    .wr_idle_o      (wr_idle)
  );

  // HANDSHAKES
  logic ar_fire;
  logic r_fire;
  logic r_end;
  logic aw_fire;
  logic w_fire;
  logic w_end;
  logic b_fire;

  assign ar_fire = axi_req.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire  = axi_rsp_i.r_valid && axi_req.r_ready;
  assign r_end   = r_fire && axi_rsp_i.r.last;
  assign aw_fire = axi_req.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req.w_valid && axi_rsp_i.w_ready;
  assign w_end   = w_fire && axi_req.w.last;
  assign b_fire  = axi_rsp_i.b_valid && axi_req.b_ready;

  // READ BURSTS ON THE BUS
  logic        [3:0] read_len_q  [MaxBursts];
  slot_t             read_head_q;
  slot_t             read_tail_q;
  burst_count_t      reads_q;
  logic        [3:0] read_beat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q  <= '0;
      read_tail_q  <= '0;
      reads_q      <= '0;
      read_beat_q  <= '0;
    end else begin
      if (ar_fire) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_end) begin
        read_head_q <= read_head_q + 1'b1;
      end
      if (r_fire) begin
        read_beat_q <= axi_rsp_i.r.last ? '0 : read_beat_q + 1'b1;
      end
      reads_q <= reads_q + burst_count_t'(ar_fire) - burst_count_t'(r_end);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      read_len_q[read_tail_q] <= axi_req.ar.len[3:0];
    end
  end

  // WRITE BURSTS ON THE BUS
  burst_count_t addressed_q;  // AW taken, B not yet
  burst_count_t written_q;    // last W taken, B not yet

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addressed_q <= '0;
      written_q   <= '0;
    end else begin
      addressed_q <= addressed_q + burst_count_t'(aw_fire) - burst_count_t'(b_fire);
      written_q   <= written_q + burst_count_t'(w_end) - burst_count_t'(b_fire);
    end
  end

  // ERRORS AND STOPS SEEN
  // The manager sees a response one cycle after the bus does and stops new
  // bursts in that cycle. Both are kept until the clear.
  logic failed_q;
  logic stopped_q;
  logic stop_q;
  logic bus_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q    <= 1'b0;
      stopped_q   <= 1'b0;
      stop_q      <= 1'b0;
      bus_error_q <= 1'b0;
    end else begin
      failed_q    <= !clear_i && (failed_q || bus_error_q || error.valid || u_dut.rd_refuse
                                  || u_dut.wr_refuse);
      stopped_q   <= !clear_i && (stopped_q || stop_i);
      stop_q      <= stop_i;
      bus_error_q <= (r_fire && axi_rsp_i.r.resp[1]) || (b_fire && axi_rsp_i.b.resp[1]);
    end
  end

  // ENVIRONMENT
  // The subordinate answers bursts in order with the beats asked for, and
  // answers a write once its AW and last W beat have gone. The window
  // changes only while the manager is idle and offered nothing, and a clear
  // comes only while both sides are idle.
  logic        start_q = 1'b1;
  rdp_window_t window_q;
  logic        quiet;

  always_ff @(posedge clk_i) begin
    start_q  <= 1'b0;
    window_q <= window_i;
  end

  assign quiet = rd_idle && wr_idle && !rd_seg_valid_i && wr_seg_valid_i == '0;

  always_comb begin
    if (start_q) begin
      assume (!rst_ni);
    end else begin
      assume (window_i == window_q || quiet);
    end
    assume (!clear_i || (rd_idle && wr_idle));
    assume (!rd_seg_valid_i || (rd_seg_i.beats != '0 && rd_seg_i.addr[BeatBits-1:0] == '0));
    for (int s = 0; s < NumStreams; s++) begin
      assume (!wr_seg_valid_i[s]
              || (wr_seg_i[s].beats != '0 && wr_seg_i[s].addr[BeatBits-1:0] == '0));
    end
    if (rst_ni) begin
      assume (!axi_rsp_i.r_valid
              || (reads_q != '0 && axi_rsp_i.r.id == '0
                  && axi_rsp_i.r.last == (read_beat_q == read_len_q[read_head_q])));
      assume (!axi_rsp_i.b_valid
              || (addressed_q != '0 && written_q != '0 && axi_rsp_i.b.id == '0));
    end
  end

  // BURST FORM
  function automatic logic burst_formed(input ovf_axi_ax_t ax);
    return ax.len < 8'(AxiMaxBurstBeats) && ax.burst == AxiBurstIncr && ax.size == AxiSize64
        && ax.id == '0 && ax.addr[BeatBits-1:0] == '0
        && 10'(ax.addr[PageBits-1:BeatBits]) + 10'(ax.len) < 10'(AxiBoundaryBytes / AxiBeatBytes);
  endfunction

  // WAITING REQUESTS
  logic        ar_waiting_q;
  logic        aw_waiting_q;
  ovf_axi_ax_t ar_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= axi_req.ar_valid && !axi_rsp_i.ar_ready;
      aw_waiting_q <= axi_req.aw_valid && !axi_rsp_i.aw_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_q <= axi_req.ar;
  end

  // PROPERTIES
  logic ar_formed;
  logic aw_formed;
  logic ar_held;
  logic new_burst_allowed;
  logic w_strobe_right;
  logic responses_ready;

  assign ar_formed = !axi_req.ar_valid || burst_formed(axi_req.ar);
  assign ar_held   = !ar_waiting_q || (axi_req.ar_valid && axi_req.ar == ar_q);

  // Length, page and window of an AW are proved on the write side alone
  assign aw_formed = !axi_req.aw_valid
                  || (axi_req.aw.burst == AxiBurstIncr && axi_req.aw.size == AxiSize64
                      && axi_req.aw.id == '0);

  // A burst that was not waiting is new. None starts after an error or in
  // the cycle after a stop.
  assign new_burst_allowed = !((axi_req.ar_valid && !ar_waiting_q)
                               || (axi_req.aw_valid && !aw_waiting_q))
                          || !(failed_q || stop_q);

  assign w_strobe_right  = !axi_req.w_valid || axi_req.w.strb == '1
                        || (axi_req.w.strb == '0 && (failed_q || stopped_q));
  assign responses_ready = (reads_q == '0 || axi_req.r_ready)
                        && (addressed_q == '0 || axi_req.b_ready);

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (ar_formed);
      assert (aw_formed);
      assert (ar_held);
      assert (new_burst_allowed);
      assert (w_strobe_right);
      assert (responses_ready);
    end
  end

endmodule
