// CFAR detector over the power map in raster order, one CUT row at a time.
module ovf_rdp_cfar
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic               clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic               rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Only the size and CFAR fields are read
  /* verilator lint_off UNUSEDSIGNAL */
  input  rdp_desc_t          desc_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic               start_i,
  input  logic               clear_i,
  input  logic               value_valid_i,
  input  logic        [31:0] value_i,
  output logic               value_ready_o,
  output logic               rec_valid_o,
  output rdp_record_t        rec_o,
  input  logic               rec_ready_i,
  output logic               done_o
);

  localparam int unsigned Slots = MaxRingRows;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned Pairs = Cfg.MaxDopplerFft / 2;
  localparam int unsigned PairBits = $clog2(Pairs);
  localparam int unsigned Roles = 6;
  localparam int unsigned PairDepth = 8;
  localparam int unsigned CellDepth = 4;
  localparam int unsigned RecDepth = 4;
  localparam int unsigned DopplerSumWidth = PowerWidth + $clog2(MaxTrainDoppler);
  localparam int unsigned RangeSumWidth = PowerWidth + $clog2(MaxTrainRange);

  // FRAME STATE
  logic active_q;
  logic setup_q;
  logic tested_q;
  logic done_q;
  logic frame_reset;
  logic running;
  logic last_tested;
  logic rec_empty;

  assign frame_reset = clear_i || start_i;
  assign running     = active_q && !setup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      setup_q  <= 1'b0;
      tested_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (clear_i) begin
      active_q <= 1'b0;
      setup_q  <= 1'b0;
      tested_q <= 1'b0;
      done_q   <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      setup_q  <= 1'b1;
      tested_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      setup_q <= 1'b0;
      if (last_tested) begin
        tested_q <= 1'b1;
      end
      if (active_q && tested_q && rec_empty) begin
        active_q <= 1'b0;
        done_q   <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // SETTINGS
  // A test that is off keeps the smallest window, which still gives the
  // neighbours of the peak test.
  logic [ChirpWidth-1:0] cells_q;
  logic [  LogWidth-1:0] cells_log_q;
  logic [ SizeWidth-1:0] rows_q;
  logic [           2:0] doppler_guard_q;
  logic [           4:0] doppler_train_q;
  logic [           2:0] range_guard_q;
  logic [           3:0] range_train_q;
  logic                  doppler_test_q;
  logic                  range_test_q;
  logic                  peak_test_q;
  logic [           1:0] doppler_mode_q;
  logic [           1:0] range_mode_q;
  logic [          15:0] doppler_alpha_q;
  logic [          15:0] range_alpha_q;
  logic [ SizeWidth-1:0] min_range_q;
  logic [ SizeWidth-1:0] max_range_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q         <= ChirpWidth'(MinFft);
      cells_log_q     <= LogWidth'($clog2(MinFft));
      rows_q          <= '0;
      doppler_guard_q <= '0;
      doppler_train_q <= 5'd1;
      range_guard_q   <= '0;
      range_train_q   <= 4'd1;
      doppler_test_q  <= 1'b0;
      range_test_q    <= 1'b0;
      peak_test_q     <= 1'b0;
      doppler_mode_q  <= '0;
      range_mode_q    <= '0;
      doppler_alpha_q <= '0;
      range_alpha_q   <= '0;
      min_range_q     <= '0;
      max_range_q     <= '0;
    end else if (start_i) begin
      cells_q         <= desc_i.c;
      cells_log_q     <= size_log2(SizeWidth'(desc_i.c));
      rows_q          <= desc_i.r_bins;
      doppler_guard_q <= desc_i.doppler_test ? desc_i.doppler_guard : 3'd0;
      doppler_train_q <= desc_i.doppler_test ? desc_i.doppler_train : 5'd1;
      range_guard_q   <= desc_i.range_test ? desc_i.range_guard : 3'd0;
      range_train_q   <= desc_i.range_test ? desc_i.range_train : 4'd1;
      doppler_test_q  <= desc_i.doppler_test;
      range_test_q    <= desc_i.range_test;
      peak_test_q     <= desc_i.peak_test;
      doppler_mode_q  <= desc_i.doppler_mode;
      range_mode_q    <= desc_i.range_mode;
      doppler_alpha_q <= desc_i.doppler_alpha;
      range_alpha_q   <= desc_i.range_alpha;
      min_range_q     <= desc_i.min_range;
      max_range_q     <= desc_i.max_range;
    end
  end

  // DERIVED SIZES
  logic [4:0] doppler_reach;  // Gd + Td
  logic [3:0] doppler_half;  // ceil((Gd + Td)/2)
  logic [8:0] first_cell;

  assign doppler_reach = 5'(doppler_guard_q) + doppler_train_q;
  assign doppler_half  = 4'((doppler_reach + 1'b1) >> 1);
  assign first_cell    = 9'({doppler_half, 1'b0}) + 9'(doppler_reach);

  // RING ADDRESSING
  logic                                         wr;
  logic [           SlotBits-1:0]               wr_slot;
  logic [           PairBits-1:0]               wr_pair;
  logic [                   63:0]               wr_data;
  logic                                         col_rd;
  logic [              Slots-1:0]               col_mask;
  logic [           PairBits-1:0]               col_pair;
  logic [              Roles-1:0][SlotBits-1:0] col_slots;
  logic                                         dop_rd;
  logic [           SlotBits-1:0]               dop_slot;
  logic [           PairBits-1:0]               dop_pair;
  logic                                         step_first_row;
  logic                                         step_emit;
  logic [          SizeWidth-1:0]               step_row;
  logic [              Roles-1:0]               step_use;
  logic                                         step_lower_used;
  logic                                         step_upper_used;
  logic                                         col_pair_valid;
  logic [$clog2(CellDepth+1)-1:0]               col_level;
  logic [$clog2(PairDepth+1)-1:0]               pair_level;
  logic                                         feed_valid;
  logic                                         feed_first;
  logic [          SizeWidth-1:0]               feed_row;

  ovf_rdp_cfar_walk #(
    .Cfg      (Cfg),
    .PairDepth(PairDepth),
    .CellDepth(CellDepth)
  ) u_walk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (frame_reset),
    .setup_i          (setup_q),
    .running_i        (running),
    .cells_i          (cells_q),
    .cells_log_i      (cells_log_q),
    .rows_i           (rows_q),
    .range_guard_i    (range_guard_q),
    .range_train_i    (range_train_q),
    .doppler_half_i   (doppler_half),
    .value_valid_i    (value_valid_i),
    .value_i          (value_i),
    .value_ready_o    (value_ready_o),
    .wr_o             (wr),
    .wr_slot_o        (wr_slot),
    .wr_pair_o        (wr_pair),
    .wr_data_o        (wr_data),
    .col_rd_o         (col_rd),
    .col_mask_o       (col_mask),
    .col_pair_o       (col_pair),
    .col_slot_o       (col_slots),
    .dop_rd_o         (dop_rd),
    .dop_slot_o       (dop_slot),
    .dop_pair_o       (dop_pair),
    .step_first_row_o (step_first_row),
    .step_emit_o      (step_emit),
    .step_row_o       (step_row),
    .step_use_o       (step_use),
    .step_lower_used_o(step_lower_used),
    .step_upper_used_o(step_upper_used),
    .col_pair_valid_i (col_pair_valid),
    .col_level_i      (col_level),
    .pair_level_i     (pair_level),
    .feed_valid_o     (feed_valid),
    .feed_first_o     (feed_first),
    .feed_row_o       (feed_row)
  );

  // RING
  logic [Roles-1:0][63:0] col_data;
  logic [     63:0]       dop_data;

  ovf_rdp_cfar_ring #(
    .Cfg(Cfg)
  ) u_ring (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .wr_i      (wr),
    .wr_slot_i (wr_slot),
    .wr_pair_i (wr_pair),
    .wr_data_i (wr_data),
    .col_rd_i  (col_rd),
    .col_mask_i(col_mask),
    .col_pair_i(col_pair),
    .col_slot_i(col_slots),
    .col_data_o(col_data),
    .dop_rd_i  (dop_rd),
    .dop_slot_i(dop_slot),
    .dop_pair_i(dop_pair),
    .dop_data_o(dop_data)
  );

  // COLUMN SUMS
  logic [SizeWidth-1:0]                    col_pair_row;
  logic [ PairBits-1:0]                    col_pair_index;
  logic [          1:0][RangeSumWidth-1:0] col_pair_lower;
  logic [          1:0][RangeSumWidth-1:0] col_pair_upper;
  logic [          1:0][   PowerWidth-1:0] col_pair_above;
  logic [          1:0][   PowerWidth-1:0] col_pair_below;
  logic                                    col_pair_above_used;
  logic                                    col_pair_below_used;
  logic                                    col_pair_lower_used;
  logic                                    col_pair_upper_used;

  ovf_rdp_cfar_columns #(
    .Cfg(Cfg)
  ) u_columns (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (frame_reset),
    .step_i           (col_rd),
    .step_first_row_i (step_first_row),
    .step_emit_i      (step_emit),
    .step_row_i       (step_row),
    .step_pair_i      (col_pair),
    .step_use_i       (step_use),
    .step_lower_used_i(step_lower_used),
    .step_upper_used_i(step_upper_used),
    .ring_data_i      (col_data),
    .pair_valid_o     (col_pair_valid),
    .pair_row_o       (col_pair_row),
    .pair_index_o     (col_pair_index),
    .pair_lower_o     (col_pair_lower),
    .pair_upper_o     (col_pair_upper),
    .pair_above_o     (col_pair_above),
    .pair_below_o     (col_pair_below),
    .pair_above_used_o(col_pair_above_used),
    .pair_below_used_o(col_pair_below_used),
    .pair_lower_used_o(col_pair_lower_used),
    .pair_upper_used_o(col_pair_upper_used)
  );

  typedef struct packed {
    logic [SizeWidth-1:0]          row;
    logic [PairBits-1:0]           index;
    logic [1:0][RangeSumWidth-1:0] lower;
    logic [1:0][RangeSumWidth-1:0] upper;
    logic [1:0][PowerWidth-1:0]    above;
    logic [1:0][PowerWidth-1:0]    below;
    logic                          above_used;
    logic                          below_used;
    logic                          lower_used;
    logic                          upper_used;
  } col_entry_t;

  col_entry_t col_head;
  logic       col_empty;
  logic       col_pop;
  logic       unused_col_full;

  ovf_fifo #(
    .T    (col_entry_t),
    .Depth(CellDepth)
  ) u_col_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(frame_reset),
    .push_i(col_pair_valid),
    .data_i(
    '{
      row: col_pair_row,
      index: col_pair_index,
      lower: col_pair_lower,
      upper: col_pair_upper,
      above: col_pair_above,
      below: col_pair_below,
      above_used: col_pair_above_used,
      below_used: col_pair_below_used,
      lower_used: col_pair_lower_used,
      upper_used: col_pair_upper_used
    }
    ),
    .pop_i(col_pop),
    .data_o(col_head),
    .full_o(unused_col_full),
    .empty_o(col_empty),
    .level_o(col_level)
  );

  // DOPPLER WINDOW
  typedef struct packed {
    logic                 first;
    logic [SizeWidth-1:0] row;
    logic [63:0]          data;
  } pair_entry_t;

  pair_entry_t                           pair_head;
  logic                                  pair_empty;
  logic                                  unpack_high_q;
  logic                                  window_push;
  logic                                  window_push_two;
  logic                                  window_two_ok;
  logic                                  window_row_end;
  logic                                  unpack_next;
  logic                                  cell_valid;
  logic        [          SizeWidth-1:0] cell_row;
  logic        [    DopplerBinWidth-1:0] cell_bin;
  logic        [         PowerWidth-1:0] cell_value;
  logic        [         PowerWidth-1:0] cell_lower;
  logic        [         PowerWidth-1:0] cell_upper;
  logic        [    DopplerSumWidth-1:0] cell_sum_lower;
  logic        [    DopplerSumWidth-1:0] cell_sum_upper;
  logic        [$clog2(CellDepth+1)-1:0] dop_level;
  logic                                  unused_pair_full;
  logic                                  unused_dop_full;
  logic                                  unused_rec_full;

  ovf_fifo #(
    .T    (pair_entry_t),
    .Depth(PairDepth)
  ) u_pair_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(frame_reset),
    .push_i (feed_valid),
    .data_i ('{first: feed_first, row: feed_row, data: dop_data}),
    .pop_i  (window_push && !unpack_next),
    .data_o (pair_head),
    .full_o (unused_pair_full),
    .empty_o(pair_empty),
    .level_o(pair_level)
  );

  // The cells ahead of bin 0 enter two at a time. A pair whose low half
  // gives bin C-1 holds a cell that no window needs, so it is dropped.
  assign window_push     = !pair_empty && (32'(dop_level) + 32'(cell_valid) < CellDepth);
  assign window_push_two = window_push && !unpack_high_q && window_two_ok;
  assign unpack_next     = !unpack_high_q && !window_push_two && !window_row_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unpack_high_q <= 1'b0;
    end else if (frame_reset) begin
      unpack_high_q <= 1'b0;
    end else if (window_push) begin
      unpack_high_q <= unpack_next;
    end
  end

  ovf_rdp_cfar_doppler u_doppler (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .clear_i     (frame_reset),
    .guard_i     (doppler_guard_q),
    .train_i     (doppler_train_q),
    .first_cell_i(first_cell),
    .cells_i     (cells_q),
    .push_i      (window_push),
    .push_two_i  (window_push_two),
    .row_first_i (pair_head.first && !unpack_high_q),
    .row_i       (pair_head.row),
    .value_i     (unpack_high_q ? pair_head.data[63:32] : pair_head.data[31:0]),
    .second_i    (pair_head.data[63:32]),
    .two_ok_o    (window_two_ok),
    .row_end_o   (window_row_end),
    .cell_valid_o(cell_valid),
    .cell_row_o  (cell_row),
    .cell_bin_o  (cell_bin),
    .cell_value_o(cell_value),
    .lower_cell_o(cell_lower),
    .upper_cell_o(cell_upper),
    .sum_lower_o (cell_sum_lower),
    .sum_upper_o (cell_sum_upper)
  );

  typedef struct packed {
    logic [SizeWidth-1:0]       row;
    logic [DopplerBinWidth-1:0] bin;
    logic [PowerWidth-1:0]      value;
    logic [PowerWidth-1:0]      lower;
    logic [PowerWidth-1:0]      upper;
    logic [DopplerSumWidth-1:0] sum_lower;
    logic [DopplerSumWidth-1:0] sum_upper;
  } dop_entry_t;

  dop_entry_t dop_head;
  logic       dop_empty;
  logic       join_go;

  ovf_fifo #(
    .T    (dop_entry_t),
    .Depth(CellDepth)
  ) u_dop_fifo (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flush_i(frame_reset),
    .push_i(cell_valid),
    .data_i(
    '{
      row: cell_row,
      bin: cell_bin,
      value: cell_value,
      lower: cell_lower,
      upper: cell_upper,
      sum_lower: cell_sum_lower,
      sum_upper: cell_sum_upper
    }
    ),
    .pop_i(join_go),
    .data_o(dop_head),
    .full_o(unused_dop_full),
    .empty_o(dop_empty),
    .level_o(dop_level)
  );

  // JOIN AND TESTS
  logic        [                   1:0] test_in_flight;
  logic        [$clog2(RecDepth+1)-1:0] rec_level;
  logic                                 half;
  logic                                 test_rec_valid;
  rdp_record_t                          test_rec;

  assign join_go = !dop_empty && !col_empty && (32'(test_in_flight) + 32'(rec_level) < RecDepth);
  assign half    = dop_head.bin[0];
  assign col_pop = join_go && half;

  ovf_rdp_cfar_test u_test (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .clear_i             (frame_reset),
    .doppler_test_i      (doppler_test_q),
    .range_test_i        (range_test_q),
    .peak_test_i         (peak_test_q),
    .doppler_mode_i      (doppler_mode_q),
    .range_mode_i        (range_mode_q),
    .doppler_train_log_i (3'(size_log2(SizeWidth'(doppler_train_q)))),
    .range_train_log_i   (3'(size_log2(SizeWidth'(range_train_q)))),
    .doppler_alpha_i     (doppler_alpha_q),
    .range_alpha_i       (range_alpha_q),
    .min_range_i         (min_range_q),
    .max_range_i         (max_range_q),
    .cell_valid_i        (join_go),
    .cell_last_i         ((dop_head.row == rows_q - 1'b1) && (9'(dop_head.bin) == cells_q - 1'b1)),
    .cell_row_i          (dop_head.row),
    .cell_bin_i          (dop_head.bin),
    .cell_value_i        (dop_head.value),
    .doppler_lower_cell_i(dop_head.lower),
    .doppler_upper_cell_i(dop_head.upper),
    .doppler_lower_sum_i (dop_head.sum_lower),
    .doppler_upper_sum_i (dop_head.sum_upper),
    .range_above_i       (col_head.above[half]),
    .range_above_used_i  (col_head.above_used),
    .range_below_i       (col_head.below[half]),
    .range_below_used_i  (col_head.below_used),
    .range_lower_sum_i   (col_head.lower[half]),
    .range_lower_used_i  (col_head.lower_used),
    .range_upper_sum_i   (col_head.upper[half]),
    .range_upper_used_i  (col_head.upper_used),
    .in_flight_o         (test_in_flight),
    .rec_valid_o         (test_rec_valid),
    .rec_o               (test_rec),
    .last_o              (last_tested)
  );

  // RECORD QUEUE
  ovf_fifo #(
    .T    (rdp_record_t),
    .Depth(RecDepth)
  ) u_rec_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(frame_reset),
    .push_i (test_rec_valid),
    .data_i (test_rec),
    .pop_i  (rec_valid_o && rec_ready_i),
    .data_o (rec_o),
    .full_o (unused_rec_full),
    .empty_o(rec_empty),
    .level_o(rec_level)
  );

  assign rec_valid_o = !rec_empty;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Handshakes
  a_rec_stable :
  assert property (rec_valid_o && !rec_ready_i && !frame_reset |=> frame_reset || rec_valid_o && $stable(rec_o));
  a_done_level :
  assert property (done_o && !frame_reset |=> done_o);
  a_done_quiet :
  assert property (done_o |-> !rec_valid_o && !value_ready_o);

  // Join
  a_join_aligned :
  assert property (join_go |-> dop_head.row == col_head.row
                               && dop_head.bin[DopplerBinWidth-1:1] == 7'(col_head.index));
  a_col_room :
  assert property (col_pair_valid |-> col_level < CellDepth[$bits(col_level)-1:0]);
  a_dop_room :
  assert property (cell_valid |-> dop_level < CellDepth[$bits(dop_level)-1:0]);
  a_rec_room :
  assert property (test_rec_valid |-> rec_level < RecDepth[$bits(rec_level)-1:0]);

  // Records in raster order
  logic [SizeWidth+DopplerBinWidth-1:0] rec_position_q;
  logic                                 rec_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_seen_q <= 1'b0;
    end else if (frame_reset) begin
      rec_seen_q <= 1'b0;
    end else if (rec_valid_o && rec_ready_i) begin
      rec_seen_q     <= 1'b1;
      rec_position_q <= {rec_o.range_bin[SizeWidth-1:0], rec_o.doppler_bin};
    end
  end

  a_raster_order :
  assert property (rec_valid_o && rec_ready_i && rec_seen_q
                   |-> {rec_o.range_bin[SizeWidth-1:0], rec_o.doppler_bin} > rec_position_q);
  a_record_in_map :
  assert property (rec_valid_o |-> rec_o.range_bin < 16'(rows_q)
                                   && 9'(rec_o.doppler_bin) < cells_q);
`endif

endmodule
