// Binary32 fused multiply-add, round to nearest even, four register stages.
module ovf_fma (
    input  logic        clk_i,
    // Assertions disable on the reset, which is not a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        valid_i,
    input  logic [31:0] a_i,
    input  logic [31:0] b_i,
    input  logic [31:0] c_i,
    input  logic        negate_product_i,
    input  logic        negate_addend_i,
    output logic        valid_o,
    output logic [31:0] result_o,
    output logic [ 3:0] flags_o
);

  localparam int Latency = 4;

  // FORMAT
  localparam int ExpWidth = 8;
  localparam int FracWidth = 23;
  localparam int ManWidth = FracWidth + 1;
  localparam int ProductWidth = 2 * ManWidth;
  localparam int ExpBias = 127;
  localparam logic [ExpWidth-1:0] ExpMax = '1;
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  localparam int FlagInvalid = 3;
  localparam int FlagOverflow = 2;
  localparam int FlagUnderflow = 1;
  localparam int FlagInexact = 0;

  // SUM FIELD
  // The addend sits at the top of the field when unshifted, two bits clear of
  // the highest product bit, and is shifted right by the exponent difference.
  localparam int SumWidth = 3 * ManWidth + 4;
  localparam int ProductOffset = 2;
  localparam int AddendLsb = SumWidth - ManWidth;
  localparam int ShiftWidth = $clog2(SumWidth);
  localparam int AlignWidth = SumWidth + ManWidth;
  localparam int GuardBit = AddendLsb - 1;
  localparam int ProductExpAdjust = ExpBias + FracWidth + ProductOffset - AddendLsb;

  // Signed exponent arithmetic covers ea + eb - ec - ProductExpAdjust.
  localparam int ExpCalcWidth = ExpWidth + 2;
  localparam int ExpTopWidth = ExpWidth + 1;

  // ===========================================================================
  // STAGE 1: UNPACK, SPECIAL CASES, EXPONENTS, ALIGNMENT, PRODUCT TREE
  // ===========================================================================

  typedef struct packed {
    logic                 sign;
    logic [ExpWidth-1:0]  exponent;
    logic [FracWidth-1:0] fraction;
  } float_t;

  typedef struct packed {
    logic                zero;
    logic                infinity;
    logic                nan;
    logic                signaling;
    logic [ExpWidth-1:0] exponent;   // subnormals read as exponent 1
    logic [ManWidth-1:0] mantissa;
  } operand_t;

  function automatic operand_t classify(logic [ExpWidth-1:0] exponent,
                                        logic [FracWidth-1:0] fraction);
    operand_t operand;
    logic exp_zero;
    logic exp_max;
    logic frac_zero;

    exp_zero = exponent == '0;
    exp_max = exponent == ExpMax;
    frac_zero = fraction == '0;

    operand.zero = exp_zero && frac_zero;
    operand.infinity = exp_max && frac_zero;
    operand.nan = exp_max && !frac_zero;
    operand.signaling = exp_max && !frac_zero && !fraction[FracWidth-1];
    operand.exponent = {exponent[ExpWidth-1:1], exponent[0] | exp_zero};
    operand.mantissa = {!exp_zero, fraction};
    return operand;
  endfunction

  float_t   a_float;
  float_t   b_float;
  float_t   c_float;
  operand_t a_operand;
  operand_t b_operand;
  operand_t c_operand;

  assign a_float   = a_i;
  assign b_float   = b_i;
  assign c_float   = c_i;
  assign a_operand = classify(a_float.exponent, a_float.fraction);
  assign b_operand = classify(b_float.exponent, b_float.fraction);
  assign c_operand = classify(c_float.exponent, c_float.fraction);

  // Signs
  logic sign_product;
  logic sign_addend;
  logic subtract;

  assign sign_product = a_float.sign ^ b_float.sign ^ negate_product_i;
  assign sign_addend = c_float.sign ^ negate_addend_i;
  assign subtract = sign_product ^ sign_addend;

  // Special results
  logic any_nan;
  logic any_signaling;
  logic inf_times_zero;
  logic product_zero;
  logic product_inf;
  logic inf_minus_inf;
  logic invalid;
  logic special;
  logic [31:0] special_result;

  assign any_nan = a_operand.nan || b_operand.nan || c_operand.nan;
  assign any_signaling = a_operand.signaling || b_operand.signaling || c_operand.signaling;
  assign inf_times_zero = (a_operand.infinity && b_operand.zero)
      || (a_operand.zero && b_operand.infinity);
  assign product_zero = a_operand.zero || b_operand.zero;
  assign product_inf = (a_operand.infinity || b_operand.infinity)
      && !a_operand.nan && !b_operand.nan && !product_zero;
  assign inf_minus_inf = product_inf && c_operand.infinity && subtract;
  assign invalid = any_signaling || inf_times_zero || inf_minus_inf;
  assign special = any_nan || invalid || product_inf || c_operand.infinity || product_zero;

  always_comb begin
    if (any_nan || invalid) begin
      special_result = CanonicalNan;
    end else if (product_inf) begin
      special_result = {sign_product, ExpMax, {FracWidth{1'b0}}};
    end else if (c_operand.infinity) begin
      special_result = {sign_addend, ExpMax, {FracWidth{1'b0}}};
    end else if (c_operand.zero) begin
      // Zero product plus zero addend: -0 only when both are negative
      special_result = {sign_product && sign_addend, 31'b0};
    end else begin
      special_result = {sign_addend, c_float.exponent, c_float.fraction};
    end
  end

  // Alignment shift and top exponent
  logic [ShiftWidth-1:0] shift_amount;
  logic [ExpCalcWidth-1:0] shift_low_raw;
  logic [ExpCalcWidth-1:0] shift_high_raw;
  logic [ExpTopWidth-1:0] product_exp;
  logic shift_low;
  logic shift_high;
  logic [ExpTopWidth-1:0] exp_top;

  function automatic logic [ExpCalcWidth-1:0] exp_difference(
      logic [ExpWidth-1:0] a_exp, logic [ExpWidth-1:0] b_exp, logic [ExpWidth-1:0] c_exp,
      logic [ExpCalcWidth-1:0] offset);
    return ExpCalcWidth'(a_exp) + ExpCalcWidth'(b_exp) - ExpCalcWidth'(c_exp) - offset;
  endfunction

  // The range checks take their own adders to keep them off the shift path.
  // Only the low bits of the shift matter inside the range.
  assign shift_amount = ShiftWidth'(exp_difference(
      a_operand.exponent, b_operand.exponent, c_operand.exponent, ExpCalcWidth'(ProductExpAdjust)
  ));
  assign shift_low_raw = exp_difference(
      a_operand.exponent,
      b_operand.exponent,
      c_operand.exponent,
      ExpCalcWidth'(ProductExpAdjust + 1)
  );
  assign shift_high_raw = exp_difference(
      a_operand.exponent,
      b_operand.exponent,
      c_operand.exponent,
      ExpCalcWidth'(ProductExpAdjust + SumWidth)
  );
  assign product_exp = ExpTopWidth'(a_operand.exponent) + ExpTopWidth'(b_operand.exponent)
      - ExpTopWidth'(ProductExpAdjust);
  assign shift_low = shift_low_raw[ExpCalcWidth-1];
  assign shift_high = !shift_high_raw[ExpCalcWidth-1];

  // An addend above the product is anchored at the top of the field and takes
  // the result exponent, since the product then only reaches the sticky bit.
  assign exp_top = shift_low ? ExpTopWidth'(c_operand.exponent) : product_exp;

  logic [AlignWidth-1:0] addend_shifted;
  logic [AlignWidth-1:0] addend_aligned;

  assign addend_shifted = {c_operand.mantissa, {SumWidth{1'b0}}} >> shift_amount;

  always_comb begin
    if (shift_low) begin
      addend_aligned = {c_operand.mantissa, {SumWidth{1'b0}}};
    end else if (shift_high) begin
      addend_aligned = AlignWidth'(c_operand.mantissa);
    end else begin
      addend_aligned = addend_shifted;
    end
  end

  // Product tree
  logic [ProductWidth-1:0] product_sum;
  logic [ProductWidth-1:0] product_carry;

  ovf_fma_mul #(
      .Width(ManWidth)
  ) u_mul (
      .multiplicand_i(a_operand.mantissa),
      .multiplier_i  (b_operand.mantissa),
      .sum_o         (product_sum),
      .carry_o       (product_carry)
  );

  // Stage 1 registers
  logic [Latency-1:0] valid_q;
  logic [ProductWidth-1:0] s1_product_sum_q;
  logic [ProductWidth-1:0] s1_product_carry_q;
  logic [SumWidth-1:0] s1_addend_q;
  logic [ManWidth-1:0] s1_addend_low_q;
  logic [ExpTopWidth-1:0] s1_exp_top_q;
  logic s1_subtract_q;
  logic s1_sign_product_q;
  logic s1_sign_addend_q;
  logic s1_special_q;
  logic s1_invalid_q;
  logic [31:0] s1_special_result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      s1_product_sum_q <= product_sum;
      s1_product_carry_q <= product_carry;
      s1_addend_q <= addend_aligned[AlignWidth-1-:SumWidth];
      s1_addend_low_q <= addend_aligned[ManWidth-1:0];
      s1_exp_top_q <= exp_top;
      s1_subtract_q <= subtract;
      s1_sign_product_q <= sign_product;
      s1_sign_addend_q <= sign_addend;
      s1_special_q <= special;
      s1_invalid_q <= invalid;
      s1_special_result_q <= special_result;
    end
  end

  // ===========================================================================
  // STAGE 2: ADDITION
  // ===========================================================================

  localparam int AddWidth = SumWidth + 1;  // one sign bit

  logic addend_sticky;
  logic [AddWidth-1:0] product_sum_field;
  logic [AddWidth-1:0] product_carry_field;
  logic [AddWidth-1:0] addend_field;

  assign addend_sticky = |s1_addend_low_q;
  assign product_sum_field = AddWidth'({s1_product_sum_q, {ProductOffset{1'b0}}});
  assign product_carry_field = AddWidth'({s1_product_carry_q, {ProductOffset{1'b0}}});
  assign addend_field = AddWidth'(s1_addend_q);

  logic [AddWidth-1:0] addend_operand;
  logic [AddWidth-1:0] partial_sum;
  logic [AddWidth-1:0] partial_carry;
  logic [AddWidth-1:0] difference;
  logic carry_in;

  // Shifted-out addend bits make the exact difference slightly smaller, so the
  // increment of the two's complement is dropped and the sticky bit kept.
  assign carry_in = s1_subtract_q && !addend_sticky;
  assign addend_operand = s1_subtract_q ? ~addend_field : addend_field;
  assign partial_sum = product_sum_field ^ product_carry_field ^ addend_operand;
  assign partial_carry = {
    (product_sum_field[AddWidth-2:0] & product_carry_field[AddWidth-2:0])
        | (product_sum_field[AddWidth-2:0] & addend_operand[AddWidth-2:0])
        | (product_carry_field[AddWidth-2:0] & addend_operand[AddWidth-2:0]),
    carry_in
  };
  assign difference = partial_sum + partial_carry;

  logic negative;

  assign negative = s1_subtract_q && difference[AddWidth-1];

  // Stage 2 registers
  logic [SumWidth-1:0] s2_difference_q;
  logic [ExpTopWidth-1:0] s2_exp_top_q;
  logic s2_negative_q;
  logic s2_sticky_q;
  logic s2_sign_q;
  logic s2_special_q;
  logic s2_invalid_q;
  logic [31:0] s2_special_result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      s2_difference_q <= difference[SumWidth-1:0];
      s2_exp_top_q <= s1_exp_top_q;
      s2_negative_q <= negative;
      s2_sticky_q <= addend_sticky;
      s2_sign_q <= negative ? s1_sign_addend_q : s1_sign_product_q;
      s2_special_q <= s1_special_q;
      s2_invalid_q <= s1_invalid_q;
      s2_special_result_q <= s1_special_result_q;
    end
  end

  // ===========================================================================
  // STAGE 3: MAGNITUDE AND NORMALIZATION
  // ===========================================================================

  localparam int CountWidth = $clog2(SumWidth);

  // Carry of an increment into each bit: the AND of all bits below it
  function automatic logic [SumWidth-1:0] prefix_and(logic [SumWidth-1:0] bits);
    logic [SumWidth-1:0] result;

    result = bits;
    for (int span = 1; span < SumWidth; span = span * 2) begin
      result = result & ((result << span) | ~({SumWidth{1'b1}} << span));
    end
    return result;
  endfunction

  // A negative difference is never accompanied by shifted-out addend bits, so
  // its magnitude is the exact two's complement.
  logic [SumWidth-1:0] inverted;
  logic [SumWidth-1:0] increment_carry;
  logic [SumWidth-1:0] magnitude;

  assign inverted = s2_difference_q ^ {SumWidth{s2_negative_q}};
  assign increment_carry = prefix_and({inverted[SumWidth-2:0], s2_negative_q});
  assign magnitude = inverted ^ increment_carry;

  // A one at position SumWidth - exp_top stops the leading-zero count where the
  // exponent reaches 1, which gives the subnormal alignment for free.
  logic [SumWidth-1:0] limit_mask;
  logic [SumWidth-1:0] lead;

  // exp_top is at least 1, so the top bit of the shifted constant is never kept
  assign limit_mask = SumWidth'({1'b1, {SumWidth{1'b0}}} >> s2_exp_top_q);
  assign lead = magnitude | limit_mask;

  logic [CountWidth-1:0] lead_zeros;
  logic [SumWidth-1:0] normalized;
  logic magnitude_zero;

  ovf_fma_lzc #(
      .Width     (SumWidth),
      .CountWidth(CountWidth)
  ) u_lzc (
      .bits_i (lead),
      .count_o(lead_zeros)
  );

  assign normalized = magnitude << lead_zeros;
  // The difference is never -2**SumWidth, so zero is read before negation
  assign magnitude_zero = s2_difference_q == '0;

  // Stage 3 registers
  logic [SumWidth-1:0] s3_normalized_q;
  logic [ExpTopWidth-1:0] s3_exp_top_q;
  logic [CountWidth-1:0] s3_lead_zeros_q;
  logic s3_zero_q;
  logic s3_sticky_q;
  logic s3_sign_q;
  logic s3_special_q;
  logic s3_invalid_q;
  logic [31:0] s3_special_result_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      s3_normalized_q <= normalized;
      s3_exp_top_q <= s2_exp_top_q;
      s3_lead_zeros_q <= lead_zeros;
      s3_zero_q <= magnitude_zero && !s2_sticky_q;
      s3_sticky_q <= s2_sticky_q;
      s3_sign_q <= s2_sign_q;
      s3_special_q <= s2_special_q;
      s3_invalid_q <= s2_invalid_q;
      s3_special_result_q <= s2_special_result_q;
    end
  end

  // ===========================================================================
  // STAGE 4: ROUNDING, PACKING, FLAGS
  // ===========================================================================

  localparam int PackedWidth = ExpTopWidth + FracWidth;

  logic hidden;
  logic guard;
  logic sticky;
  logic round_up;
  logic inexact;
  logic [ExpTopWidth-1:0] exp_normalized;
  logic [ExpTopWidth-1:0] exp_field;
  logic [PackedWidth-1:0] rounded;
  logic overflow;
  logic tiny;
  logic underflow;
  logic [31:0] finite_result;

  assign hidden = s3_normalized_q[SumWidth-1];
  assign guard = s3_normalized_q[GuardBit];
  assign sticky = (|s3_normalized_q[GuardBit-1:0]) || s3_sticky_q;
  assign round_up = guard && (sticky || s3_normalized_q[AddendLsb]);
  assign inexact = guard || sticky;

  // The mantissa carry runs into the exponent field, which covers the step
  // from subnormal to normal and from 1.11..1 to the next binade.
  assign exp_normalized = s3_exp_top_q - ExpTopWidth'(s3_lead_zeros_q);
  assign exp_field = hidden ? exp_normalized : '0;
  assign rounded = {exp_field, s3_normalized_q[SumWidth-2-:FracWidth]} + PackedWidth'(round_up);
  assign overflow = rounded[PackedWidth-1] || (&rounded[PackedWidth-2-:ExpWidth]);

  // Tininess after rounding: a subnormal is tiny unless rounding it with one
  // more bit of precision would reach the smallest normal.
  assign tiny = !hidden && !(&s3_normalized_q[SumWidth-2:GuardBit-1]);
  assign underflow = tiny && inexact;

  always_comb begin
    if (s3_zero_q) begin
      // Exact cancellation gives +0 in round to nearest
      finite_result = '0;
    end else if (overflow) begin
      finite_result = {s3_sign_q, ExpMax, {FracWidth{1'b0}}};
    end else begin
      finite_result = {s3_sign_q, rounded[ExpWidth+FracWidth-1:0]};
    end
  end

  logic [31:0] result;
  logic [ 3:0] flags;

  always_comb begin
    flags = '0;
    if (s3_special_q) begin
      result = s3_special_result_q;
      flags[FlagInvalid] = s3_invalid_q;
    end else begin
      result = finite_result;
      flags[FlagOverflow] = overflow;
      flags[FlagUnderflow] = underflow;
      flags[FlagInexact] = inexact || overflow;
    end
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    if (valid_q[2]) begin
      result_o <= result;
      flags_o  <= flags;
    end
  end

  assign valid_o = valid_q[Latency-1];

  // ===========================================================================
  // ASSERTIONS
  // ===========================================================================

`ifndef SYNTHESIS
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i |-> !$isunknown({a_i, b_i, c_i, negate_product_i, negate_addend_i}));
  a_valid_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##Latency valid_o);
  a_no_extra_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(valid_i, Latency));
  a_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> !$isunknown({result_o, flags_o}));
  a_nan_canonical :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && result_o[30:FracWidth] == ExpMax && result_o[FracWidth-1:0] != '0
        |-> result_o == CanonicalNan);
  a_invalid_nan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && flags_o[FlagInvalid] |-> result_o == CanonicalNan);
  a_overflow_inexact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && flags_o[FlagOverflow] |-> flags_o[FlagInexact]);
  a_underflow_inexact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && flags_o[FlagUnderflow] |-> flags_o[FlagInexact]);
  a_zero_no_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && result_o[30:0] == '0 && !flags_o[FlagUnderflow] |-> !flags_o[FlagInexact]);

  // Datapath invariants
  a_exp_top_positive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[1] |-> s2_exp_top_q != '0);
  a_negative_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[1] && !s2_special_q && s2_negative_q |-> !s2_sticky_q);
  a_subnormal_at_min_exp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_q[2] && !s3_special_q && !s3_zero_q && !hidden |-> exp_normalized == ExpTopWidth'(1));
`endif

endmodule
