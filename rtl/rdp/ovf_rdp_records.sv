// Detection list writer: CFAR records into StreamRecords segments of whole bursts.
module ovf_rdp_records
  import ovf_rdp_pkg::*;
#(
  // The writer needs no build size, the parameter keeps the unit interface uniform
  /* verilator lint_off UNUSEDPARAM */
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
  /* verilator lint_on UNUSEDPARAM */
) (
  input  logic                          clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Only the list address and the capacity are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  rdp_desc_t                     desc_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                          start_i,
  input  logic                          clear_i,
  input  logic                          rec_valid_i,
  input  rdp_record_t                   rec_i,
  output logic                          rec_ready_o,
  input  logic                          cfar_done_i,
  output logic                          wr_seg_valid_o,
  output rdp_segment_t                  wr_seg_o,
  input  logic                          wr_seg_ready_i,
  output logic                          wr_beat_valid_o,
  output logic         [          63:0] wr_beat_o,
  input  logic                          wr_beat_ready_i,
  output logic         [CountWidth-1:0] count_o,
  output logic                          overflow_o,
  output logic                          done_o
);

  localparam int unsigned BurstRecords = 8;  // 16 beats
  localparam int unsigned GroupWidth = $clog2(BurstRecords + 1);
  localparam int unsigned QueueDepth = 2;
  localparam int unsigned BurstBytes = BurstRecords * RecordBytes;

  logic frame_reset;

  assign frame_reset = clear_i || start_i;

  // FRAME SETTINGS
  logic [ AddrWidth-1:0] seg_addr_q;
  logic [          15:0] capacity_q;

  // COUNT
  logic                  accept;
  logic                  keep;
  logic [CountWidth-1:0] count_q;

  assign keep = count_q < CountWidth'(capacity_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (frame_reset) begin
      count_q <= '0;
    end else if (accept && count_q != '1) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count_o    = count_q;
  assign overflow_o = count_q > CountWidth'(capacity_q);

  // GROUPS OF A BURST
  logic                          queue_full;
  logic                          queue_empty;
  logic         [GroupWidth-1:0] group_q;
  logic                          group_close;
  logic                          tail_close;
  logic                          seg_valid_q;
  rdp_segment_t                  seg_q;
  logic                          done_q;

  assign rec_ready_o = !done_q && !queue_full
                    && !(seg_valid_q && group_q == GroupWidth'(BurstRecords - 1));
  assign accept = rec_valid_i && rec_ready_o;
  assign group_close = accept && keep && (group_q == GroupWidth'(BurstRecords - 1));
  // The last group goes out once the CFAR is done or the list is full
  assign tail_close = (cfar_done_i || !keep) && (group_q != '0) && !seg_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q     <= '0;
      seg_valid_q <= 1'b0;
      seg_q       <= '0;
      seg_addr_q  <= '0;
      capacity_q  <= '0;
    end else if (clear_i) begin
      group_q     <= '0;
      seg_valid_q <= 1'b0;
    end else if (start_i) begin
      group_q     <= '0;
      seg_valid_q <= 1'b0;
      seg_addr_q  <= desc_i.det_list_addr;
      capacity_q  <= desc_i.capacity;
    end else begin
      if (wr_seg_valid_o && wr_seg_ready_i) begin
        seg_valid_q <= 1'b0;
      end
      if (group_close || tail_close) begin
        seg_valid_q <= 1'b1;
        seg_q <= '{
          addr: seg_addr_q,
          beats: SegBeatWidth'(RecordBeats) * SegBeatWidth'(group_close ? BurstRecords : group_q),
          kind: 2'd0
        };
        seg_addr_q <= seg_addr_q + AddrWidth'(BurstBytes);
        group_q <= '0;
      end else if (accept && keep) begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  assign wr_seg_valid_o = seg_valid_q;
  assign wr_seg_o       = seg_q;

  // BEATS
  // Beats leave as records arrive, ahead of the segment of their group. The
  // AXI manager holds them until the segment comes, at most one group of 16.
  rdp_record_t       queue_head;
  logic              beat_high_q;
  logic        [1:0] unused_queue_level;

  ovf_fifo #(
    .T    (rdp_record_t),
    .Depth(QueueDepth)
  ) u_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(frame_reset),
    .push_i (accept && keep),
    .data_i (rec_i),
    .pop_i  (wr_beat_valid_o && wr_beat_ready_i && beat_high_q),
    .data_o (queue_head),
    .full_o (queue_full),
    .empty_o(queue_empty),
    .level_o(unused_queue_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_high_q <= 1'b0;
    end else if (frame_reset) begin
      beat_high_q <= 1'b0;
    end else if (wr_beat_valid_o && wr_beat_ready_i) begin
      beat_high_q <= !beat_high_q;
    end
  end

  assign wr_beat_valid_o = !queue_empty;
  assign wr_beat_o       = beat_high_q ? queue_head[127:64] : queue_head[63:0];

  // DONE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (frame_reset) begin
      done_q <= 1'b0;
    end else if (cfar_done_i && !rec_valid_i && group_q == '0 && !seg_valid_q && queue_empty) begin
      done_q <= 1'b1;
    end
  end

  assign done_o = done_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_rec_stable :
  assert property (rec_valid_i && !rec_ready_o && !frame_reset |=> frame_reset || rec_valid_i && $stable(rec_i));
  a_seg_stable :
  assert property (wr_seg_valid_o && !wr_seg_ready_i && !frame_reset |=> wr_seg_valid_o && $stable(
    wr_seg_o
  ));
  a_beat_stable :
  assert property (wr_beat_valid_o && !wr_beat_ready_i && !frame_reset
                   |=> wr_beat_valid_o && $stable(
    wr_beat_o
  ));
  a_no_record_after_done :
  assert property (cfar_done_i && !frame_reset |-> !rec_valid_i);
  a_group_range :
  assert property (group_q < GroupWidth'(BurstRecords));

  // Nothing written past the capacity
  logic [AddrWidth-1:0] list_end_q;
  logic [ CountWidth:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_q <= '0;
    end else if (frame_reset) begin
      beats_q <= '0;
    end else if (wr_beat_valid_o && wr_beat_ready_i) begin
      beats_q <= beats_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      list_end_q <= desc_i.det_list_addr + AddrWidth'(desc_i.capacity) * AddrWidth'(RecordBytes);
    end
  end

  a_beats_in_capacity :
  assert property (wr_beat_valid_o && wr_beat_ready_i
                   |-> beats_q < (CountWidth + 1)'(RecordBeats) * (CountWidth + 1)'(capacity_q));
  a_segment_in_list :
  assert property (wr_seg_valid_o
                   |-> wr_seg_o.addr + AddrWidth'(wr_seg_o.beats) * 8 <= list_end_q
                       && wr_seg_o.beats != '0
                       && wr_seg_o.beats <= SegBeatWidth'(RecordBeats * BurstRecords));
`endif

endmodule
