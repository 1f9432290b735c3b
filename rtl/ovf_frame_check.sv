// Field checks of a fetched frame descriptor and its parameter copy.
module ovf_frame_check
  import ovf_pkg::*;
#(
  parameter ovf_cfg_t Cfg = OvfDefaultCfg
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        start_i,
  input  logic        [         31:0] words_i [DescBytes/4],
  input  ovf_params_t                 params_i,
  input  logic        [AddrWidth-1:0] base_i,
  input  logic        [AddrWidth-1:0] limit_i,
  output logic                        done_o,
  output ovf_status_e                 status_o,
  output ovf_desc_t                   desc_o
);

  localparam int unsigned WideWidth = AddrWidth + 1;
  localparam int unsigned DetShift = $clog2(DetBytes);
  localparam int unsigned OutShift = $clog2(RecordBytes);
  localparam logic [31:0] MaxHistoryWord = 32'(MaxHistory);

  typedef logic [WideWidth-1:0] wide_t;

  // Only the exponent decides
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_finite(f32_t value);
    return value[30:23] != 8'hff;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_negative(f32_t value);
    return value[31] && (value[30:0] != '0);
  endfunction

  function automatic logic usable(f32_t value);
    return is_finite(value) && !is_negative(value);
  endfunction

  // FIELDS
  ovf_desc_t desc;
  logic [31:0] det_count_word;
  logic [31:0] out_cap_word;

  always_comb begin
    desc              = '0;
    det_count_word    = words_i[DescWordDetCount];
    out_cap_word      = words_i[DescWordOutCap];
    desc.tag          = words_i[DescWordTag];
    desc.det_addr     = {words_i[DescWordDetHi], words_i[DescWordDetLo]};
    desc.det_count    = DetCountWidth'(det_count_word);
    desc.out_capacity = (SlotWidth + 1)'(out_cap_word);
    desc.out_addr     = {words_i[DescWordOutHi], words_i[DescWordOutLo]};
    desc.dt           = words_i[DescWordDt];
    desc.cos_psi      = words_i[DescWordCos];
    desc.sin_psi      = words_i[DescWordSin];
    desc.tx           = words_i[DescWordTx];
    desc.ty           = words_i[DescWordTy];
    desc.ex           = words_i[DescWordEx];
    desc.ey           = words_i[DescWordEy];
    desc.budget       = words_i[DescWordBudget];
  end

  // STAGE 1: simple fields and area ends
  logic      stage1_q;
  logic      fields_bad_q;
  logic      params_bad_q;
  logic      det_used_q;
  logic      out_used_q;
  logic      det_aligned_q;
  logic      out_aligned_q;
  wide_t     det_first_q;
  wide_t     det_last_q;
  wide_t     out_first_q;
  wide_t     out_last_q;
  ovf_desc_t desc_q;

  logic      fields_bad;
  logic      params_bad;

  always_comb begin
    fields_bad = words_i[DescWordMagic] != DescMagic
              || det_count_word > 32'(Cfg.Detections)
              || out_cap_word > 32'(Cfg.Tracks)
              || !is_finite(desc.dt) || is_negative(desc.dt) || !is_finite(desc.cos_psi) ||
        !is_finite(desc.sin_psi) || !is_finite(desc.tx) || !is_finite(desc.ty) ||
        !is_finite(desc.ex) || !is_finite(desc.ey);

    // Both bounds are known to be non-negative here, so their magnitudes
    // compare as unsigned integers.
    params_bad = !usable(params_i.var_range) || !usable(params_i.var_azimuth) ||
        !usable(params_i.var_doppler) || !usable(params_i.q) || !usable(params_i.gamma) ||
        !usable(params_i.p0_pos) || !usable(params_i.p0_vel) || !usable(params_i.p0_acc) ||
        !usable(params_i.r_min) || !usable(params_i.r_max) ||
        params_i.r_min[30:0] > params_i.r_max[30:0] || params_i.m == '0 ||
        params_i.m > params_i.n || 32'(params_i.n) > MaxHistoryWord || params_i.k == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q      <= 1'b0;
      fields_bad_q  <= 1'b0;
      params_bad_q  <= 1'b0;
      det_used_q    <= 1'b0;
      out_used_q    <= 1'b0;
      det_aligned_q <= 1'b0;
      out_aligned_q <= 1'b0;
      det_first_q   <= '0;
      det_last_q    <= '0;
      out_first_q   <= '0;
      out_last_q    <= '0;
      desc_q        <= '0;
    end else begin
      stage1_q <= start_i;
      if (start_i) begin
        fields_bad_q  <= fields_bad;
        params_bad_q  <= params_bad;
        det_used_q    <= det_count_word != '0;
        out_used_q    <= out_cap_word != '0;
        det_aligned_q <= desc.det_addr[DetShift-1:0] == '0;
        out_aligned_q <= desc.out_addr[OutShift-1:0] == '0;
        det_first_q   <= wide_t'(desc.det_addr);
        det_last_q    <= wide_t'(desc.det_addr) + (wide_t'(desc.det_count) << DetShift) - 1'b1;
        out_first_q   <= wide_t'(desc.out_addr);
        out_last_q    <= wide_t'(desc.out_addr) + (wide_t'(desc.out_capacity) << OutShift) - 1'b1;
        desc_q        <= desc;
      end
    end
  end

  // STAGE 2: window compares
  // An area is checked only when it is used, so an empty list or a zero
  // capacity may carry any address.
  logic  det_bad;
  logic  out_bad;
  wide_t base;
  wide_t limit;

  assign base    = wide_t'(base_i);
  assign limit   = wide_t'(limit_i);
  assign det_bad = det_used_q
                && (!det_aligned_q || det_first_q < base || det_last_q > limit);
  assign out_bad = out_used_q
                && (!out_aligned_q || out_first_q < base || out_last_q > limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_o   <= 1'b0;
      status_o <= StatusOk;
      desc_o   <= '0;
    end else begin
      done_o <= stage1_q;
      if (stage1_q) begin
        desc_o <= desc_q;
        if (fields_bad_q || det_bad || out_bad) begin
          status_o <= StatusDescError;
        end else if (params_bad_q) begin
          status_o <= StatusParamError;
        end else begin
          status_o <= StatusOk;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  checked_desc_fits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_o && status_o == StatusOk |->
                   desc_o.det_count <= DetCountWidth'(Cfg.Detections)
                   && desc_o.out_capacity <= (SlotWidth + 1)'(Cfg.Tracks))
  else $error("a descriptor passed with a count out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
