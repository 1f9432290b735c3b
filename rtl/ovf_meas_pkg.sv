// Internal number format and micro-operations of the measurement unit.
package ovf_meas_pkg;

  import ovf_pkg::f32_t;

  // WIDE FLOAT
  // Value of a finite non-zero number: man / 2**31 * 2**exp, man[31] set.
  // The exponent covers squares and reciprocal squares of every binary32.
  localparam int unsigned XfManWidth = 32;
  localparam int unsigned XfExpWidth = 12;

  typedef logic signed [XfExpWidth-1:0] xf_exp_t;

  typedef struct packed {
    logic                  nan;
    logic                  infinite;
    logic                  zero;
    logic                  sign;
    xf_exp_t               exp;
    logic [XfManWidth-1:0] man;
  } xf_t;

  localparam xf_t XfZero = '{
      nan: 1'b0,
      infinite: 1'b0,
      zero: 1'b1,
      sign: 1'b0,
      exp: '0,
      man: '0
  };
  localparam xf_t XfOne = '{
      nan: 1'b0,
      infinite: 1'b0,
      zero: 1'b0,
      sign: 1'b0,
      exp: '0,
      man: 32'h8000_0000
  };
  localparam xf_t XfSixth = '{
      nan: 1'b0,
      infinite: 1'b0,
      zero: 1'b0,
      sign: 1'b0,
      exp: -12'sd3,
      man: 32'haaaa_aaab
  };
  localparam xf_t XfHalfPi = '{
      nan: 1'b0,
      infinite: 1'b0,
      zero: 1'b0,
      sign: 1'b0,
      exp: 12'sd0,
      man: 32'hc90f_daa2
  };
  localparam xf_t XfPi = '{
      nan: 1'b0,
      infinite: 1'b0,
      zero: 1'b0,
      sign: 1'b0,
      exp: 12'sd1,
      man: 32'hc90f_daa2
  };

  localparam int unsigned F32Bias = 127;

  // MICRO-OPERATIONS
  // Sources below NumRegs name a register, from SrcConst on a constant.
  localparam int unsigned NumRegs = 18;
  localparam int unsigned RegWidth = 5;
  localparam int unsigned SrcWidth = 6;
  localparam int unsigned PcWidth = 6;

  typedef logic [RegWidth-1:0] reg_idx_t;
  typedef logic [SrcWidth-1:0] src_t;

  localparam src_t SrcConst = 6'd32;
  localparam src_t SrcOne = 6'd32;
  localparam src_t SrcSixth = 6'd33;

  // Registers loaded at the call
  localparam reg_idx_t RegPx = 5'd0;  // also the single operand
  localparam reg_idx_t RegPy = 5'd1;
  localparam reg_idx_t RegVx = 5'd2;
  localparam reg_idx_t RegVy = 5'd3;
  localparam reg_idx_t RegEx = 5'd4;
  localparam reg_idx_t RegEy = 5'd5;

  // Registers written by the angle reduction of atan2
  localparam reg_idx_t RegOctA = 5'd6;  // sine of the octant angle
  localparam reg_idx_t RegOctB = 5'd7;  // its cosine
  localparam reg_idx_t RegOctCos = 5'd8;  // cosine of the table angle
  localparam reg_idx_t RegOctSin = 5'd9;  // sine of the table angle
  localparam reg_idx_t RegOctAngle = 5'd10;  // table angle, signed
  localparam reg_idx_t RegOctBase = 5'd11;  // 0, pi/2 or pi

  // Registers written by the argument reduction of sine and cosine
  localparam reg_idx_t RegRedD = 5'd6;  // offset from the table angle
  localparam reg_idx_t RegRedP = 5'd7;  // cos x = P cos d + Q sin d
  localparam reg_idx_t RegRedQ = 5'd8;
  localparam reg_idx_t RegRedR = 5'd9;  // sin x = R cos d + T sin d
  localparam reg_idx_t RegRedT = 5'd10;

  typedef struct packed {
    logic       mul_en;
    src_t       mul_a;
    src_t       mul_b;
    logic       mul_neg;
    reg_idx_t   mul_dst;
    logic       add_en;
    src_t       add_a;
    src_t       add_b;
    logic       add_sub;         // a - b
    logic       add_flip;        // negate b when the octant flag is set
    logic       add_half;        // b scaled by 1/2
    reg_idx_t   add_dst;
    logic       recip_en;
    src_t       recip_src;
    logic       recip_rsqrt;
    reg_idx_t   recip_dst;
    logic       recip_root_en;   // also write the square root
    reg_idx_t   recip_root_dst;
    logic       oct_en;
    src_t       oct_cos;
    src_t       oct_sin;
    logic       red_en;
    logic       pack_en;
    src_t       pack_src;
    logic [3:0] pack_word;
    logic       pack_flip;       // negate when py is negative
    logic       done;
  } meas_uop_t;

  // FUNCTIONS
  // Whole words are passed even where a function looks at a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] lzc32(logic [31:0] bits);
    logic [4:0] count;
    logic       found;
    count = 5'd31;
    found = 1'b0;
    for (int i = 31; i >= 0; i--) begin
      if (!found && bits[i]) begin
        count = 5'(31 - i);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  function automatic xf_t xf_from_f32(f32_t value);
    xf_t        result;
    logic [7:0] exp_field;
    logic [4:0] lead;
    exp_field   = value[30:23];
    result      = '0;
    result.sign = value[31];
    lead        = lzc32({value[22:0], 9'h1ff});
    if (exp_field == 8'hff) begin
      result.nan = value[22:0] != '0;
      result.infinite = value[22:0] == '0;
    end else if (exp_field == '0 && value[22:0] == '0) begin
      result.zero = 1'b1;
    end else if (exp_field == '0) begin
      result.man = {value[22:0], 9'h0} << lead;
      result.exp = -12'sd127 - xf_exp_t'(lead);
    end else begin
      result.man = {1'b1, value[22:0], 8'h0};
      result.exp = xf_exp_t'(exp_field) - xf_exp_t'(F32Bias);
    end
    return result;
  endfunction

  function automatic logic f32_finite(f32_t value);
    return value[30:23] != 8'hff;
  endfunction

  function automatic logic f32_is_nan(f32_t value);
    return value[30:23] == 8'hff && value[22:0] != '0;
  endfunction

  // a < b for binary32, false when either is a NaN
  function automatic logic f32_less(f32_t a, f32_t b);
    logic both_zero;
    both_zero = a[30:0] == '0 && b[30:0] == '0;
    if (f32_is_nan(a) || f32_is_nan(b) || both_zero) return 1'b0;
    if (a[31] != b[31]) return a[31];
    if (a[31]) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  function automatic xf_t xf_const(logic sign, xf_exp_t exp, logic [XfManWidth-1:0] man);
    xf_t result;
    result      = '0;
    result.sign = sign;
    result.zero = man == '0;
    result.exp  = exp;
    result.man  = man;
    return result;
  endfunction

  // |a| < |b| for wide floats that are zero or finite
  function automatic logic xf_mag_less(xf_t a, xf_t b);
    if (b.zero) return 1'b0;
    if (a.zero) return 1'b1;
    if (a.exp != b.exp) return a.exp < b.exp;
    return a.man < b.man;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
