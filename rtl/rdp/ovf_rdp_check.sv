// Field checks and buffer extents of a fetched range-Doppler descriptor.
module ovf_rdp_check
  import ovf_rdp_pkg::*;
#(
  parameter ovf_rdp_cfg_t Cfg = RdpDefaultCfg
) (
  input  logic                                   clk_i,
  // Assertions disable on the reset, which is not a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                                   rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic                                   start_i,
  input  rdp_desc_t                              desc_i,           // held from start_i to done_o
  input  rdp_window_t                            window_i,
  output logic                                   done_o,
  output rdp_status_e                            status_o,
  output logic        [                     3:0] detail_o,
  output logic        [SizeWidth+ChirpWidth-1:0] chirp_vectors_o,  // Nc * A
  output logic        [SizeWidth+ChirpWidth-1:0] bin_vectors_o     // R * A
);

  localparam int unsigned VectorWidth = SizeWidth + ChirpWidth;
  localparam int unsigned Fields = 12;
  localparam int unsigned Buffers = 5;
  localparam int unsigned WideWidth = AddrWidth + 4;
  localparam int unsigned ProductWidth = 32 + ChirpWidth;
  localparam logic [SizeWidth-1:0] MaxN = SizeWidth'(Cfg.MaxRangeFft);
  localparam logic [ChirpWidth-1:0] MaxC = ChirpWidth'(Cfg.MaxDopplerFft);
  localparam logic [ChirpWidth-1:0] MaxA = ChirpWidth'(MaxChannels);

  typedef logic [WideWidth-1:0] wide_t;

  function automatic logic is_pow2(input logic [SizeWidth-1:0] value);
    return value != '0 && (value & (value - 1'b1)) == '0;
  endfunction

  function automatic logic misaligned(input logic [2:0] low_bits);
    return low_bits != '0;
  endfunction

  // FIELD CHECKS
  // Bit f-1 fails check f of the descriptor check order.
  // Scales, the power shift, alphas and the tag take any value
  /* verilator lint_off UNUSEDSIGNAL */
  rdp_desc_t                 desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      doppler_on;
  logic                      range_on;
  logic                      det_used;
  logic      [SizeWidth-1:0] n;
  logic      [SizeWidth-1:0] c;
  logic      [SizeWidth-1:0] nc;
  logic      [SizeWidth-1:0] r;
  logic      [SizeWidth-1:0] doppler_span;
  logic      [SizeWidth-1:0] range_span;
  logic      [   Fields-1:0] field_bad;

  assign desc         = desc_i;
  assign doppler_on   = desc.doppler_pass;
  assign range_on     = desc.range_pass;
  assign det_used     = desc.cfar && desc.capacity != '0;
  assign n            = desc.n;
  assign c            = SizeWidth'(desc.c);
  assign nc           = SizeWidth'(desc.nc);
  assign r            = desc.r_bins;
  assign doppler_span = SizeWidth'(2 * (32'(desc.doppler_guard) + 32'(desc.doppler_train)) + 1);
  assign range_span   = SizeWidth'(2 * (32'(desc.range_guard) + 32'(desc.range_train)) + 1);

  always_comb begin
    field_bad = '0;

    field_bad[FieldPasses-1] = !(range_on || doppler_on) || (desc.cfar && !doppler_on);
    field_bad[FieldN-1] = !is_pow2(n) || n < SizeWidth'(MinFft) || n > MaxN;
    field_bad[FieldNs-1] = range_on && (desc.ns == '0 || desc.ns > n);
    field_bad[FieldC-1] = !is_pow2(c) || c < SizeWidth'(MinFft) || c > SizeWidth'(MaxC);
    field_bad[FieldNc-1] = nc == '0 || nc > c;
    field_bad[FieldChannels-1] = desc.channels == '0 || desc.channels > MaxA;
    field_bad[FieldRBins-1] = doppler_on && (r < SizeWidth'(TileBins) || r > n || r[2:0] != '0);

    field_bad[FieldAlign-1] = (
        range_on && (misaligned(desc.adc_addr[2:0]) || misaligned(desc.chirp_stride[2:0]) ||
                     misaligned(desc.chan_stride[2:0]))) || misaligned(desc.range_cube_addr[2:0]) ||
        (desc.write_doppler_cube && misaligned(desc.doppler_cube_addr[2:0])) ||
        (desc.write_power_map && misaligned(desc.power_map_addr[2:0])) ||
        (det_used && misaligned(desc.det_list_addr[2:0]));

    field_bad[FieldDopplerWindow-1] =
        desc.cfar && desc.doppler_test
        && (desc.doppler_guard > 3'(MaxGuard) || !is_pow2(SizeWidth'(desc.doppler_train)) ||
        doppler_span > c);
    field_bad[FieldRangeWindow-1] =
        desc.cfar && desc.range_test
        && (desc.range_guard > 3'(MaxGuard) || !is_pow2(SizeWidth'(desc.range_train)) ||
        range_span > r);
    field_bad[FieldCfarMode-1] = desc.cfar
                              && ((desc.doppler_test && desc.doppler_mode == 2'd3)
                                  || (desc.range_test && desc.range_mode == 2'd3));
    field_bad[FieldLimits-1] = desc.cfar
                            && (desc.min_range > desc.max_range || desc.max_range >= r);
  end

  // STAGE 1: field results and products
  // The products run ahead of the field results, and a failed field check
  // discards whatever they give.
  logic                    stage1_q;
  logic [      Fields-1:0] field_bad_q;
  logic [ProductWidth-1:0] chirp_span_q;  // (Nc - 1) * chirp_stride
  logic [ProductWidth-1:0] chan_span_q;  // (A - 1) * chan_stride
  logic [ VectorWidth-1:0] chirp_vectors_q;
  logic [ VectorWidth-1:0] bin_vectors_q;
  logic [    LogWidth-1:0] n_log_q;
  logic [    LogWidth-1:0] c_log_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q        <= 1'b0;
      field_bad_q     <= '0;
      chirp_span_q    <= '0;
      chan_span_q     <= '0;
      chirp_vectors_q <= '0;
      bin_vectors_q   <= '0;
      n_log_q         <= '0;
      c_log_q         <= '0;
    end else begin
      stage1_q <= start_i;
      if (start_i) begin
        field_bad_q     <= field_bad;
        chirp_span_q    <= ProductWidth'(desc.nc - 1'b1) * ProductWidth'(desc.chirp_stride);
        chan_span_q     <= ProductWidth'(desc.channels - 1'b1) * ProductWidth'(desc.chan_stride);
        chirp_vectors_q <= VectorWidth'(desc.nc) * VectorWidth'(desc.channels);
        bin_vectors_q   <= VectorWidth'(r) * VectorWidth'(desc.channels);
        n_log_q         <= size_log2(n);
        c_log_q         <= size_log2(c);
      end
    end
  end

  assign chirp_vectors_o = chirp_vectors_q;
  assign bin_vectors_o   = bin_vectors_q;

  // STAGE 2: two addends of each last byte
  // Sizes are bounded once the field checks pass, so the shifts stay well
  // inside the wide type. A span is the size less one byte.
  logic                  stage2_q;
  logic  [  Buffers-1:0] used_q;
  wide_t                 first_q   [Buffers];
  wide_t                 head_q    [Buffers];
  wide_t                 span_q    [Buffers];
  logic  [SizeWidth-1:0] adc_beats;

  assign adc_beats = (desc.ns + 1'b1) >> 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_q <= 1'b0;
      used_q   <= '0;
      for (int unsigned b = 0; b < Buffers; b++) begin
        first_q[b] <= '0;
        head_q[b]  <= '0;
        span_q[b]  <= '0;
      end
    end else begin
      stage2_q <= stage1_q;
      if (stage1_q) begin
        used_q <= {det_used, desc.write_power_map, desc.write_doppler_cube, 1'b1, range_on};

        first_q[BufferAdc-1] <= wide_t'(desc.adc_addr);
        head_q[BufferAdc-1] <= wide_t'(desc.adc_addr) + wide_t'(chirp_span_q);
        span_q[BufferAdc-1] <= wide_t'(chan_span_q) + wide_t'({adc_beats - 1'b1, 3'b111});

        first_q[BufferRangeCube-1] <= wide_t'(desc.range_cube_addr);
        head_q[BufferRangeCube-1] <= wide_t'(desc.range_cube_addr);
        span_q[BufferRangeCube-1] <= (wide_t'(desc.channels) << (2 + n_log_q + c_log_q)) - 1'b1;

        first_q[BufferDopplerCube-1] <= wide_t'(desc.doppler_cube_addr);
        head_q[BufferDopplerCube-1] <= wide_t'(desc.doppler_cube_addr);
        span_q[BufferDopplerCube-1] <= (wide_t'(bin_vectors_q) << (2 + c_log_q)) - 1'b1;

        first_q[BufferPowerMap-1] <= wide_t'(desc.power_map_addr);
        head_q[BufferPowerMap-1] <= wide_t'(desc.power_map_addr);
        span_q[BufferPowerMap-1] <= (wide_t'(r) << (2 + c_log_q)) - 1'b1;

        first_q[BufferDetections-1] <= wide_t'(desc.det_list_addr);
        head_q[BufferDetections-1] <= wide_t'(desc.det_list_addr);
        span_q[BufferDetections-1] <= (wide_t'(desc.capacity) << 4) - 1'b1;
      end
    end
  end

  // STAGE 3: last byte of every buffer
  logic  stage3_q;
  wide_t last_q   [Buffers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_q <= 1'b0;
      for (int unsigned b = 0; b < Buffers; b++) begin
        last_q[b] <= '0;
      end
    end else begin
      stage3_q <= stage2_q;
      if (stage2_q) begin
        for (int unsigned b = 0; b < Buffers; b++) begin
          last_q[b] <= head_q[b] + span_q[b];
        end
      end
    end
  end

  // STAGE 4: window compares
  logic               stage4_q;
  logic [Buffers-1:0] outside_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage4_q  <= 1'b0;
      outside_q <= '0;
    end else begin
      stage4_q <= stage3_q;
      if (stage3_q) begin
        for (int unsigned b = 0; b < Buffers; b++) begin
          outside_q[b] <= used_q[b] && (first_q[b] < wide_t'(window_i.base)
                                        || last_q[b] > wide_t'(window_i.limit));
        end
      end
    end
  end

  // RESULT
  // The lowest failing field, else the lowest buffer outside the window
  logic       field_fail;
  logic [3:0] field_first;
  logic       buffer_fail;
  logic [3:0] buffer_first;

  always_comb begin
    field_fail  = 1'b0;
    field_first = '0;
    for (int f = Fields - 1; f >= 0; f--) begin
      if (field_bad_q[f]) begin
        field_fail  = 1'b1;
        field_first = 4'(f + 1);
      end
    end
    buffer_fail  = 1'b0;
    buffer_first = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (outside_q[b]) begin
        buffer_fail  = 1'b1;
        buffer_first = 4'(b + 1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o   <= 1'b0;
      status_o <= StatusOk;
      detail_o <= '0;
    end else begin
      done_o <= stage4_q;
      if (stage4_q) begin
        if (field_fail) begin
          status_o <= StatusMalformed;
          detail_o <= field_first;
        end else if (buffer_fail) begin
          status_o <= StatusWindow;
          detail_o <= buffer_first;
        end else begin
          status_o <= StatusOk;
          detail_o <= '0;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_check :
  assert property (start_i |-> !stage1_q && !stage2_q && !stage3_q && !stage4_q);
  a_desc_held :
  assert property (stage1_q || stage2_q || stage3_q || stage4_q |-> $stable(desc_i));
  a_result_known :
  assert property (done_o |-> status_o inside {StatusOk, StatusMalformed, StatusWindow});
  a_passed_sizes :
  assert property (done_o && status_o == StatusOk
                   |-> desc_i.n <= MaxN && desc_i.c <= MaxC && desc_i.channels != '0);
`endif

endmodule
