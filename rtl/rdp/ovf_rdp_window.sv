// Window of the range and Doppler passes: coefficient multiply and zero padding to the FFT size.
module ovf_rdp_window
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic                          clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                          rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  rdp_pass_cfg_t                 pass_i,
  input  logic                          start_i,
  input  logic                          clear_i,
  input  logic                          sample_valid_i,
  input  rdp_sample_t                   sample_i,
  output logic                          sample_ready_o,
  output logic                          win_valid_o,
  output rdp_sample_t                   win_o,
  input  logic                          win_ready_i,
  input  logic                          coef_wr_i,
  input  logic                          coef_rd_i,
  input  logic                          coef_doppler_i,
  input  logic          [MaxFftLog-1:0] coef_wr_index_i,
  input  logic          [MaxFftLog-1:0] coef_rd_index_i,
  input  logic          [CoefWidth-1:0] coef_wdata_i,
  output logic          [CoefWidth-1:0] coef_rdata_o,  // the cycle after coef_rd_i
  output logic          [          1:0] sat_o
);

  localparam int unsigned RangeDepth = Cfg.MaxRangeFft;
  localparam int unsigned DopplerDepth = Cfg.MaxDopplerFft;
  localparam int unsigned RangeAddrBits = $clog2(RangeDepth);
  localparam int unsigned DopplerAddrBits = $clog2(DopplerDepth);
  localparam int unsigned ProductBits = SampleBits + CoefWidth + 1;

  localparam int unsigned OutDepth = 8;  // output FIFO entries
  localparam int unsigned LevelWidth = $clog2(OutDepth + 1);

  typedef logic signed [ProductBits-1:0] product_t;

  logic [          2:0] valid_q;  // sample, coefficient and product registers
  logic [MaxFftLog-1:0] unused_scale;

  assign unused_scale = pass_i.scale;

  // POSITION
  // Positions at and past the sample count are zeros made here, with no
  // input taken and no table read. A count of zero outside a pass makes
  // nothing. A position is taken only when the output FIFO has room for it
  // and for every sample in flight, so the input ready comes from registers
  // and not from the FFT's ready.
  logic [ MaxFftLog-1:0] count_q;
  logic [ SizeWidth-1:0] vector_size;
  logic [ MaxFftLog-1:0] last;
  logic                  pad;
  logic                  room;
  logic                  take;
  logic [           2:0] in_flight;
  logic [LevelWidth-1:0] level;

  assign vector_size    = SizeWidth'(1 << pass_i.size_log);
  assign last           = MaxFftLog'(vector_size - 1'b1);
  assign pad            = SizeWidth'(count_q) >= pass_i.samples;
  assign in_flight      = 3'(valid_q[0]) + 3'(valid_q[1]) + 3'(valid_q[2]);
  assign room           = (LevelWidth'(in_flight) + level < LevelWidth'(OutDepth)) && !clear_i;
  assign take           = room && (pad ? pass_i.samples != '0 : sample_valid_i);

  assign sample_ready_o = room && !pad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || start_i) begin
      count_q <= '0;
    end else if (take) begin
      count_q <= (count_q == last) ? '0 : count_q + 1'b1;
    end
  end

  // TABLES
  // The host writes through the write port while the read port serves the
  // passes, or the register page's read ahead while idle, so a write and the
  // read of the next index go in the same cycle.
  logic                 read;
  logic                 host_wr_range;
  logic                 host_wr_doppler;
  logic                 host_rd_range;
  logic                 host_rd_doppler;
  logic [CoefWidth-1:0] range_rdata;
  logic [CoefWidth-1:0] doppler_rdata;
  logic                 host_read_q;
  logic                 host_doppler_q;

  function automatic logic fits(input logic [MaxFftLog-1:0] index, input logic [SizeWidth-1:0] depth);
    return SizeWidth'(index) < depth;
  endfunction

  assign read            = take && !pad;
  assign host_wr_range   = coef_wr_i && !coef_doppler_i && fits(coef_wr_index_i, SizeWidth'(RangeDepth));
  assign host_wr_doppler = coef_wr_i && coef_doppler_i && fits(coef_wr_index_i, SizeWidth'(DopplerDepth));
  assign host_rd_range   = coef_rd_i && !coef_doppler_i && fits(coef_rd_index_i, SizeWidth'(RangeDepth));
  assign host_rd_doppler = coef_rd_i && coef_doppler_i && fits(coef_rd_index_i, SizeWidth'(DopplerDepth));

  // Both tables ask for a macro, since a table of 256 coefficients sits at
  // the flop limit of the RAM wrapper and takes about seven times the area of
  // a macro in flops.
  ovf_sram_2p #(
    .Depth(RangeDepth),
    .Width(CoefWidth),
    .Macro(1'b1)
  ) u_range_table (
    .clk_i    (clk_i),
    .wr_en_i  (host_wr_range),
    .wr_addr_i(RangeAddrBits'(coef_wr_index_i)),
    .wr_data_i(coef_wdata_i),
    .wr_mask_i({CoefWidth{1'b1}}),
    .rd_en_i  (host_rd_range || read && !pass_i.doppler),
    .rd_addr_i(coef_rd_i ? RangeAddrBits'(coef_rd_index_i) : RangeAddrBits'(count_q)),
    .rd_data_o(range_rdata)
  );

  ovf_sram_2p #(
    .Depth(DopplerDepth),
    .Width(CoefWidth),
    .Macro(1'b1)
  ) u_doppler_table (
    .clk_i    (clk_i),
    .wr_en_i  (host_wr_doppler),
    .wr_addr_i(DopplerAddrBits'(coef_wr_index_i)),
    .wr_data_i(coef_wdata_i),
    .wr_mask_i({CoefWidth{1'b1}}),
    .rd_en_i  (host_rd_doppler || read && pass_i.doppler),
    .rd_addr_i(coef_rd_i ? DopplerAddrBits'(coef_rd_index_i) : DopplerAddrBits'(count_q)),
    .rd_data_o(doppler_rdata)
  );

  // Host reads past the table size return zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_read_q    <= 1'b0;
      host_doppler_q <= 1'b0;
    end else begin
      host_read_q    <= host_rd_range || host_rd_doppler;
      host_doppler_q <= coef_doppler_i;
    end
  end

  assign coef_rdata_o = !host_read_q ? '0 : host_doppler_q ? doppler_rdata : range_rdata;

  // PIPELINE
  // Sample and table read, coefficient registers, products, then the
  // rounded result into the output FIFO.
  rdp_sample_t                 sample_q       [2];
  logic        [CoefWidth-1:0] range_coef_q;
  logic        [CoefWidth-1:0] doppler_coef_q;
  logic        [CoefWidth-1:0] coef;
  product_t                    product_i_q;
  product_t                    product_q_q;
  rdp_sample_t                 result;
  logic        [          1:0] sat_q;
  logic                        out_empty;
  logic                        out_full;

  // Pad positions carry a zero sample, so the stale coefficient is harmless
  assign coef = pass_i.doppler ? doppler_coef_q : range_coef_q;

  always_ff @(posedge clk_i) begin
    sample_q[0]    <= pad ? '0 : sample_i;
    sample_q[1]    <= sample_q[0];
    range_coef_q   <= range_rdata;
    doppler_coef_q <= doppler_rdata;
    product_i_q    <= product_t'(sample_q[1].i) * product_t'({1'b0, coef});
    product_q_q    <= product_t'(sample_q[1].q) * product_t'({1'b0, coef});
  end

  rdp_rounded_t rounded_i;
  rdp_rounded_t rounded_q;

  assign rounded_i = round_product(rdp_wide_t'(product_i_q));
  assign rounded_q = round_product(rdp_wide_t'(product_q_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sat_q   <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
      sat_q   <= '0;
    end else begin
      valid_q <= {valid_q[1:0], take};
      sat_q   <= valid_q[2] ? 2'(rounded_i.clamped) + 2'(rounded_q.clamped) : '0;
    end
  end

  assign result.i = rounded_i.value;
  assign result.q = rounded_q.value;

  ovf_fifo #(
    .T    (rdp_sample_t),
    .Depth(OutDepth)
  ) u_out (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(clear_i),
    .push_i (valid_q[2]),
    .data_i (result),
    .pop_i  (win_ready_i && !out_empty),
    .data_o (win_o),
    .full_o (out_full),
    .empty_o(out_empty),
    .level_o(level)
  );

  assign win_valid_o = !out_empty;
  assign sat_o       = sat_q;

  // ROUNDING

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_out_stable :
  assert property (win_valid_o && !win_ready_i && !clear_i |=> clear_i || win_valid_o && $stable(win_o));
  a_in_stable :
  assert property (sample_valid_i && !sample_ready_o && !clear_i && !start_i |=> clear_i || sample_valid_i);
  a_in_data_stable :
  assert property (sample_valid_i && !sample_ready_o && !clear_i && !start_i |=> clear_i || $stable(sample_i));
  a_count_range :
  assert property (count_q <= last);
  a_samples_range :
  assert property (take |-> pass_i.samples != '0 && pass_i.samples <= vector_size);
  a_room_kept :
  assert property (valid_q[2] |-> !out_full);
  a_held_bound :
  assert property (LevelWidth'(in_flight) + level <= LevelWidth'(OutDepth));
  a_host_idle :
  assert property (coef_wr_i || coef_rd_i |-> valid_q == '0);
  a_no_pad_read :
  assert property (read |-> !pad);
`endif

endmodule
