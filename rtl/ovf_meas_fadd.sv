// Binary32 adder, round to nearest even, subnormals kept, three cycles.
module ovf_meas_fadd
  import ovf_pkg::*;
(
    input  logic clk_i,
    input  f32_t a_i,
    input  f32_t b_i,
    input  logic subtract_i,
    output f32_t sum_o
);

  localparam int unsigned MantWidth = 24;
  localparam int unsigned FracWidth = MantWidth - 1;
  localparam int unsigned GuardBits = 3;
  localparam int unsigned ExtWidth = MantWidth + GuardBits;
  localparam int unsigned SumWidth = ExtWidth + 1;
  localparam int unsigned ShiftWidth = $clog2(SumWidth + 1);
  localparam int unsigned ExpWidth = 9;
  localparam logic [7:0] ExpMax = 8'hff;
  localparam f32_t F32Inf = 32'h7f80_0000;

  // ORDER AND ALIGN
  f32_t                  b_eff;
  logic                  a_nan;
  logic                  b_nan;
  logic                  a_inf;
  logic                  b_inf;
  logic                  b_larger;
  f32_t                  major;
  f32_t                  minor;
  logic [           7:0] major_exp;
  logic [           7:0] minor_exp;
  logic [           7:0] exp_diff;
  logic [ShiftWidth-1:0] shift;
  logic [  ExtWidth-1:0] major_ext;
  logic [  ExtWidth-1:0] minor_ext;
  logic [  ExtWidth-1:0] minor_aligned;
  logic                  special;
  f32_t                  special_value;

  always_comb begin
    b_eff            = {b_i[31] ^ subtract_i, b_i[30:0]};
    a_nan            = a_i[30:23] == ExpMax && a_i[22:0] != '0;
    b_nan            = b_i[30:23] == ExpMax && b_i[22:0] != '0;
    a_inf            = a_i[30:0] == F32Inf[30:0];
    b_inf            = b_i[30:0] == F32Inf[30:0];

    b_larger         = b_eff[30:0] > a_i[30:0];
    major            = b_larger ? b_eff : a_i;
    minor            = b_larger ? a_i : b_eff;

    // Subnormals share the scale of exponent field 1
    major_exp        = (major[30:23] == '0) ? 8'd1 : major[30:23];
    minor_exp        = (minor[30:23] == '0) ? 8'd1 : minor[30:23];
    exp_diff         = major_exp - minor_exp;
    shift            = (exp_diff > 8'(ExtWidth)) ? ShiftWidth'(ExtWidth) : ShiftWidth'(exp_diff);
    major_ext        = {major[30:23] != '0, major[22:0], {GuardBits{1'b0}}};
    minor_ext        = {minor[30:23] != '0, minor[22:0], {GuardBits{1'b0}}};
    minor_aligned    = minor_ext >> shift;
    minor_aligned[0] = minor_aligned[0] | ((minor_aligned << shift) != minor_ext);

    special          = 1'b1;
    special_value    = F32CanonicalNan;
    if (a_nan || b_nan || (a_inf && b_inf && a_i[31] != b_eff[31])) begin
      special_value = F32CanonicalNan;
    end else if (a_inf) begin
      special_value = a_i;
    end else if (b_inf) begin
      special_value = b_eff;
    end else begin
      special = 1'b0;
    end
  end

  logic                major_sign_q;
  logic                effective_sub_q;
  logic                zero_sign_q;
  logic [ExtWidth-1:0] major_ext_q;
  logic [ExtWidth-1:0] minor_aligned_q;
  logic [         7:0] exp_q;
  logic                special_q;
  f32_t                special_value_q;

  always_ff @(posedge clk_i) begin
    major_sign_q    <= major[31];
    effective_sub_q <= major[31] != minor[31];
    zero_sign_q     <= a_i[31] & b_eff[31];
    major_ext_q     <= major_ext;
    minor_aligned_q <= minor_aligned;
    exp_q           <= major_exp;
    special_q       <= special;
    special_value_q <= special_value;
  end

  // ADD AND COUNT
  logic [  SumWidth-1:0] sum;
  logic [ShiftWidth-1:0] lead;
  logic [ShiftWidth-1:0] left_shift;
  logic                  carry;

  always_comb begin
    sum   = effective_sub_q ? SumWidth'(major_ext_q) - SumWidth'(minor_aligned_q)
                            : SumWidth'(major_ext_q) + SumWidth'(minor_aligned_q);
    carry = sum[SumWidth-1];

    lead = ShiftWidth'(ExtWidth);
    for (int i = 0; i < ExtWidth; i++) begin
      if (sum[i]) lead = ShiftWidth'(ExtWidth - 1 - i);
    end

    // Stop at exponent field 1 so that tiny results come out subnormal
    left_shift = (ExpWidth'(lead) >= ExpWidth'(exp_q)) ? ShiftWidth'(exp_q - 8'd1) : lead;
  end

  logic [  SumWidth-1:0] sum_q;
  logic                  carry_q;
  logic [ShiftWidth-1:0] left_shift_q;
  logic [           7:0] norm_exp_q;
  logic                  sign_q;
  logic                  zero_sign_2_q;
  logic                  special_2_q;
  f32_t                  special_value_2_q;

  always_ff @(posedge clk_i) begin
    sum_q             <= sum;
    carry_q           <= carry;
    left_shift_q      <= left_shift;
    norm_exp_q        <= carry ? exp_q + 8'd1 : exp_q - 8'(left_shift);
    sign_q            <= major_sign_q;
    zero_sign_2_q     <= zero_sign_q;
    special_2_q       <= special_q;
    special_value_2_q <= special_value_q;
  end

  // NORMALIZE AND ROUND
  logic [ExtWidth-1:0] normalized;
  logic [         7:0] exp_field;
  logic                increment;
  logic [        30:0] magnitude;
  f32_t                result;

  always_comb begin
    if (carry_q) begin
      normalized = ExtWidth'(sum_q >> 1);
      normalized[0] = normalized[0] | sum_q[0];
    end else begin
      normalized = ExtWidth'(sum_q) << left_shift_q;
    end
    exp_field = normalized[ExtWidth-1] ? norm_exp_q : 8'd0;
    increment = normalized[GuardBits-1] & ((|normalized[GuardBits-2:0]) | normalized[GuardBits]);
    magnitude = {exp_field, normalized[ExtWidth-2-:FracWidth]} + 31'(increment);

    if (special_2_q) begin
      result = special_value_2_q;
    end else if (sum_q == '0) begin
      result = {zero_sign_2_q, 31'h0};
    end else if (carry_q && norm_exp_q == ExpMax) begin
      result = {sign_q, F32Inf[30:0]};
    end else begin
      result = {sign_q, magnitude};
    end
  end

  always_ff @(posedge clk_i) begin
    sum_o <= result;
  end

endmodule
