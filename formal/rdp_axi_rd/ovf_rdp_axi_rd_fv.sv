// Formal harness of the AXI read side at a small buffer against a free subordinate.
module ovf_rdp_axi_rd_fv
  import ovf_rdp_pkg::*, ovf_bus_pkg::*;
#(
  parameter int unsigned BufferBeats = 16,
  parameter int unsigned MaxBursts   = 2
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic         clear_i,
  input logic         abort_i,
  input logic         refuse_ok_i,
  input logic         issue_ok_i,
  input rdp_window_t  window_i,
  input logic         rd_seg_valid_i,
  input rdp_segment_t rd_seg_i,
  input logic         rd_beat_ready_i,
  input logic         ar_ready_i,
  input logic         r_valid_i,
  input logic [1:0]   r_resp_i,
  input logic         r_last_i
);

  localparam int unsigned PageBits = $clog2(AxiBoundaryBytes);
  localparam int unsigned BeatBits = $clog2(AxiBeatBytes);
  localparam int unsigned SlotWidth = $clog2(MaxBursts);
  localparam int unsigned CountWidth = $clog2(MaxBursts + 1) + 2;
  localparam int unsigned BeatCountWidth = $clog2(BufferBeats + AxiMaxBurstBeats + 1) + 1;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;

  logic                 rd_seg_ready;
  logic                 rd_beat_valid;
  rdp_read_beat_t       rd_beat;
  logic                 ar_valid;
  logic [AddrWidth-1:0] ar_addr;
  logic [          7:0] ar_len;
  logic                 refuse;
  logic                 resp_error;
  logic [          1:0] resp;
  logic                 idle;

  ovf_rdp_axi_rd #(
    .BufferBeats(BufferBeats),
    .MaxBursts  (MaxBursts)
  ) u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .clear_i        (clear_i),
    .abort_i        (abort_i),
    .refuse_ok_i    (refuse_ok_i),
    .issue_ok_i     (issue_ok_i),
    .window_i       (window_i),
    .rd_seg_valid_i (rd_seg_valid_i),
    .rd_seg_i       (rd_seg_i),
    .rd_seg_ready_o (rd_seg_ready),
    .rd_beat_valid_o(rd_beat_valid),
    .rd_beat_o      (rd_beat),
    .rd_beat_ready_i(rd_beat_ready_i),
    .ar_valid_o     (ar_valid),
    .ar_addr_o      (ar_addr),
    .ar_len_o       (ar_len),
    .ar_ready_i     (ar_ready_i),
    .r_valid_i      (r_valid_i),
    .r_data_i       (64'd0),
    .r_resp_i       (r_resp_i),
    .r_last_i       (r_last_i),
    .refuse_o       (refuse),
    .resp_error_o   (resp_error),
    .resp_o         (resp),
    .idle_o         (idle)
  );

  // READ BURSTS ON THE BUS
  logic        ar_fire;
  logic        r_end;
  logic [3:0]  read_len_q [MaxBursts];
  slot_t       read_head_q;
  slot_t       read_tail_q;
  count_t      reads_q;
  logic [3:0]  read_beat_q;
  beat_count_t read_beats_q;  // beats owed by the subordinate

  assign ar_fire = ar_valid && ar_ready_i;
  assign r_end   = r_valid_i && r_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q  <= '0;
      read_tail_q  <= '0;
      reads_q      <= '0;
      read_beat_q  <= '0;
      read_beats_q <= '0;
    end else begin
      if (ar_fire) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_end) begin
        read_head_q <= read_head_q + 1'b1;
      end
      if (r_valid_i) begin
        read_beat_q <= r_last_i ? '0 : read_beat_q + 1'b1;
      end
      reads_q      <= reads_q + count_t'(ar_fire) - count_t'(r_end);
      read_beats_q <= read_beats_q + (ar_fire ? beat_count_t'(ar_len) + 1'b1 : '0)
                    - beat_count_t'(r_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      read_len_q[read_tail_q] <= ar_len[3:0];
    end
  end

  // ENVIRONMENT
  // RREADY is high outside reset. The subordinate answers bursts in order
  // with the beats asked for. The window changes only while the side is idle
  // and offered nothing, and a clear comes only while it is idle.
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
      assume (window_i == window_q || (idle && !rd_seg_valid_i));
    end
    assume (!clear_i || idle);
    assume (!rd_seg_valid_i || (rd_seg_i.beats != '0 && rd_seg_i.addr[BeatBits-1:0] == '0));
    if (rst_ni) begin
      assume (!r_valid_i
              || (reads_q != '0 && r_last_i == (read_beat_q == read_len_q[read_head_q])));
    end
  end

  // PROPERTIES
  logic                 ar_waiting_q;
  logic [AddrWidth+7:0] ar_q;
  logic [  AddrWidth:0] ar_last;
  logic                 ar_formed;
  logic                 ar_inside;
  logic                 ar_held;
  logic                 reads_bound;
  logic                 read_room_reserved;
  logic                 buffer_no_overflow;
  logic                 idle_right;
  logic                 counts_agree;
  logic                 shadow_agrees;
  logic                 split_formed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= ar_valid && !ar_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_q <= {ar_addr, ar_len};
  end

  assign ar_last   = (AddrWidth + 1)'(ar_addr) + (AddrWidth + 1)'({ar_len, 3'b111});
  assign ar_formed = !ar_valid
                  || (ar_len < 8'(AxiMaxBurstBeats) && ar_addr[BeatBits-1:0] == '0
                      && ar_last[AddrWidth:PageBits]
                         == (AddrWidth + 1 - PageBits)'(ar_addr[AddrWidth-1:PageBits]));
  assign ar_inside = !ar_valid
                  || (ar_addr >= window_i.base && ar_last <= (AddrWidth + 1)'(window_i.limit));
  assign ar_held   = !ar_waiting_q || clear_i || (ar_valid && {ar_addr, ar_len} == ar_q);

  assign reads_bound        = reads_q <= count_t'(MaxBursts);
  assign read_room_reserved = beat_count_t'(u_rd.stored_q) + read_beats_q
                            + beat_count_t'(u_rd.r_valid_q)
                            + (ar_valid ? beat_count_t'(ar_len) + 1'b1 : '0)
                           <= beat_count_t'(BufferBeats);
  assign buffer_no_overflow = !u_rd.buffer_write
                           || beat_count_t'(u_rd.stored_q) < beat_count_t'(BufferBeats);
  assign idle_right         = !idle || (reads_q == '0 && !ar_valid);

  // INDUCTION LEMMAS
  // The side's counts against the bus, the shadow against itself, and the
  // burst the split holds.
  beat_count_t shadow_beats;

  always_comb begin
    shadow_beats = '0;
    for (int i = 0; i < MaxBursts; i++) begin
      if (count_t'(i) < reads_q) begin
        shadow_beats += beat_count_t'(read_len_q[slot_t'(read_head_q + slot_t'(i))]) + 1'b1;
      end
    end
  end

  assign counts_agree  = beat_count_t'(u_rd.pending_q)
                         == read_beats_q + beat_count_t'(u_rd.r_valid_q)
                            + (ar_valid ? beat_count_t'(ar_len) + 1'b1 : '0)
                      && count_t'(u_rd.bursts_q)
                         == reads_q + count_t'(ar_valid) + count_t'(u_rd.r_valid_q && u_rd.r_last_q)
                      && (beat_count_t'(u_rd.pending_q) + beat_count_t'(u_rd.stored_q)
                          <= beat_count_t'(BufferBeats))
                      && count_t'(u_rd.bursts_q) <= count_t'(MaxBursts)
                      && u_rd.out_used_q <= 3'd4
                      && 4'(u_rd.out_used_q) == 4'(u_rd.u_out.level_q) + 4'(u_rd.read_valid_q)
                                                + 4'(u_rd.capture_valid_q);
  assign shadow_agrees = read_beats_q == shadow_beats - beat_count_t'(read_beat_q)
                      && (reads_q == '0 ? read_beat_q == '0
                                        : read_beat_q <= read_len_q[read_head_q])
                      && read_tail_q == slot_t'(read_head_q + slot_t'(reads_q));
  assign split_formed  = (!u_rd.u_split.out_valid_q
                          || (u_rd.u_split.out_beats_q != '0
                              && u_rd.u_split.out_beats_q <= 5'(AxiMaxBurstBeats)
                              && u_rd.u_split.out_addr_q[BeatBits-1:0] == '0
                              && 10'(u_rd.u_split.out_addr_q[PageBits-1:BeatBits])
                                 + 10'(u_rd.u_split.out_beats_q)
                                 <= 10'(AxiBoundaryBytes / AxiBeatBytes)
                              && u_rd.u_split.out_last_q
                                 == u_rd.u_split.out_addr_q
                                    + AddrWidth'({u_rd.u_split.out_beats_q, 3'b000}) - 1'b1))
                      && (!u_rd.u_split.active_q
                          || (u_rd.u_split.left_q != '0
                              && u_rd.u_split.addr_q[BeatBits-1:0] == '0));

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (counts_agree);
      assert (shadow_agrees);
      assert (split_formed);
      assert (ar_formed);
      assert (ar_inside);
      assert (ar_held);
      assert (reads_bound);
      assert (read_room_reserved);
      assert (buffer_no_overflow);
      assert (idle_right);
    end
  end

endmodule
