// Wide-float adder of the measurement unit, truncating, three cycles.
module ovf_meas_xadd
  import ovf_meas_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  xf_t      a_i,
    input  xf_t      b_i,
    input  logic     negate_b_i,
    input  logic     half_b_i,
    input  reg_idx_t dst_i,
    output logic     valid_o,
    output reg_idx_t dst_o,
    output xf_t      result_o
);

  localparam int unsigned GuardBits = 3;
  localparam int unsigned AlignWidth = XfManWidth + GuardBits;
  localparam int unsigned SumWidth = AlignWidth + 1;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned CountWidth = $clog2(SumWidth);

  // ORDER BY EXPONENT
  xf_t                      b_eff;
  logic                     b_larger;
  logic    [XfManWidth-1:0] major_man;
  logic    [XfManWidth-1:0] minor_man;
  logic                     major_sign;
  logic                     minor_sign;
  xf_exp_t                  major_exp;
  xf_exp_t                  exp_diff;
  logic    [ShiftWidth-1:0] shift;
  logic                     pass;
  xf_t                      pass_value;

  always_comb begin
    b_eff = b_i;
    b_eff.sign = b_i.sign ^ negate_b_i;
    if (half_b_i) b_eff.exp = b_i.exp - xf_exp_t'(1);

    b_larger = b_eff.exp > a_i.exp;
    major_man = b_larger ? b_eff.man : a_i.man;
    minor_man = b_larger ? a_i.man : b_eff.man;
    major_sign = b_larger ? b_eff.sign : a_i.sign;
    minor_sign = b_larger ? a_i.sign : b_eff.sign;
    major_exp = b_larger ? b_eff.exp : a_i.exp;
    exp_diff = major_exp - (b_larger ? a_i.exp : b_eff.exp);
    shift = (exp_diff > xf_exp_t'(AlignWidth)) ? ShiftWidth'(AlignWidth) : ShiftWidth'(exp_diff);

    // Zeros, infinities and NaNs bypass the datapath
    pass = 1'b1;
    pass_value = '0;
    if (a_i.nan || b_eff.nan || (a_i.infinite && b_eff.infinite && a_i.sign != b_eff.sign)) begin
      pass_value.nan = 1'b1;
    end else if (a_i.infinite) begin
      pass_value = a_i;
    end else if (b_eff.infinite) begin
      pass_value = b_eff;
    end else if (a_i.zero && b_eff.zero) begin
      pass_value.zero = 1'b1;
      pass_value.sign = a_i.sign & b_eff.sign;
    end else if (a_i.zero) begin
      pass_value = b_eff;
    end else if (b_eff.zero) begin
      pass_value = a_i;
    end else begin
      pass = 1'b0;
    end
  end

  logic                      order_valid_q;
  logic     [XfManWidth-1:0] major_man_q;
  logic     [XfManWidth-1:0] minor_man_q;
  logic     [ShiftWidth-1:0] shift_q;
  logic                      major_sign_q;
  logic                      minor_sign_q;
  xf_exp_t                   order_exp_q;
  logic                      order_pass_q;
  xf_t                       order_pass_value_q;
  reg_idx_t                  order_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q <= 1'b0;
    end else begin
      order_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    major_man_q        <= major_man;
    minor_man_q        <= minor_man;
    shift_q            <= shift;
    major_sign_q       <= major_sign;
    minor_sign_q       <= minor_sign;
    order_exp_q        <= major_exp;
    order_pass_q       <= pass;
    order_pass_value_q <= pass_value;
    order_dst_q        <= dst_i;
  end

  // ALIGN AND ADD
  logic [AlignWidth-1:0] major_ext;
  logic [AlignWidth-1:0] minor_ext;
  logic [AlignWidth-1:0] minor_aligned;
  logic                  sticky;
  logic [  SumWidth-1:0] sum;
  logic [  SumWidth-1:0] diff;
  logic [  SumWidth-1:0] rdiff;
  logic [  SumWidth-1:0] magnitude;
  logic                  result_sign;

  always_comb begin
    major_ext        = {major_man_q, {GuardBits{1'b0}}};
    minor_ext        = {minor_man_q, {GuardBits{1'b0}}};
    minor_aligned    = minor_ext >> shift_q;
    sticky           = (minor_aligned << shift_q) != minor_ext;
    minor_aligned[0] = minor_aligned[0] | sticky;

    sum              = SumWidth'(major_ext) + SumWidth'(minor_aligned);
    diff             = SumWidth'(major_ext) - SumWidth'(minor_aligned);
    rdiff            = SumWidth'(minor_aligned) - SumWidth'(major_ext);

    // Equal exponents can leave the smaller operand in the major slot
    if (major_sign_q == minor_sign_q) begin
      magnitude   = sum;
      result_sign = major_sign_q;
    end else if (diff[SumWidth-1]) begin
      magnitude   = rdiff;
      result_sign = minor_sign_q;
    end else begin
      magnitude   = diff;
      result_sign = major_sign_q;
    end
  end

  logic                    add_valid_q;
  logic     [SumWidth-1:0] magnitude_q;
  logic                    sign_q;
  xf_exp_t                 exp_q;
  logic                    pass_q;
  xf_t                     pass_value_q;
  reg_idx_t                add_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_valid_q <= 1'b0;
    end else begin
      add_valid_q <= order_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    magnitude_q  <= magnitude;
    sign_q       <= result_sign;
    exp_q        <= order_exp_q;
    pass_q       <= order_pass_q;
    pass_value_q <= order_pass_value_q;
    add_dst_q    <= order_dst_q;
  end

  // NORMALIZE
  logic [CountWidth-1:0] lead;
  // The guard bits fall away below the kept mantissa
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  SumWidth-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    lead = CountWidth'(SumWidth - 1);
    for (int i = 0; i < SumWidth; i++) begin
      if (magnitude_q[i]) lead = CountWidth'(SumWidth - 1 - i);
    end
    normalized = magnitude_q << lead;

    result_o   = '0;
    if (pass_q) begin
      result_o = pass_value_q;
    end else if (magnitude_q == '0) begin
      result_o.zero = 1'b1;
    end else begin
      result_o.sign = sign_q;
      result_o.man  = normalized[SumWidth-1-:XfManWidth];
      result_o.exp  = exp_q + xf_exp_t'(1) - xf_exp_t'(lead);
    end
  end

  assign valid_o = add_valid_q;
  assign dst_o   = add_dst_q;

endmodule
