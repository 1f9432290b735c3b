// Argument reduction of sine and cosine to a table angle and a small offset.
module ovf_meas_reduce
  import ovf_pkg::f32_t;
  import ovf_meas_pkg::*;
  import ovf_meas_table_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input f32_t x_i,
    output logic valid_o,
    output xf_t offset_o,  // d
    output xf_t cos_d_coef_o,  // P
    output xf_t sin_d_coef_o,  // Q
    output xf_t sin_cos_coef_o,  // R
    output xf_t sin_sin_coef_o  // T
);

  // Magnitudes up to 8 in fixed point with FracBits fraction bits
  localparam int unsigned FracBits = 61;
  localparam int unsigned FixWidth = 64;
  localparam int unsigned MantBits = 24;
  localparam int unsigned TableBits = 6;  // 64 entries per radian
  localparam int unsigned OffsetWidth = FracBits - TableBits;  // |d| <= 2**-7
  localparam int unsigned IndexWidth = FixWidth - FracBits + TableBits;

  localparam f32_t QuarterPi = 32'h3f49_0fdb;  // smallest binary32 >= pi/4
  localparam f32_t ThreeQuarterPi = 32'h4016_cbe4;
  localparam f32_t FiveQuarterPi = 32'h407b_53d2;
  localparam f32_t SmallLimit = 32'h3c00_0000;  // 2**-7

  localparam logic [FixWidth-1:0] HalfPiMultiple[4] = '{
      64'h0,
      64'h3243_f6a8_885a_308d,
      64'h6487_ed51_10b4_611a,
      64'h96cb_e3f9_990e_91a8
  };

  // QUADRANT
  logic [MantBits-1:0] mant;
  logic [FixWidth-1:0] x_fix;
  logic [         1:0] quadrant;
  logic [  FixWidth:0] forward;
  logic [FixWidth-1:0] backward;

  always_comb begin
    mant = {1'b1, x_i[22:0]};
    x_fix = FixWidth'(mant) << (x_i[30:23] - 8'd89);
    quadrant = 2'(x_i[30:0] >= QuarterPi[30:0]) + 2'(x_i[30:0] >= ThreeQuarterPi[30:0]) +
               2'(x_i[30:0] >= FiveQuarterPi[30:0]);
    forward = {1'b0, x_fix} - {1'b0, HalfPiMultiple[quadrant]};
    backward = HalfPiMultiple[quadrant] - x_fix;
  end

  logic                valid_1_q;
  logic [FixWidth-1:0] rest_q;
  logic                rest_neg_q;
  logic [         1:0] quadrant_q;
  logic                x_neg_q;
  logic                small_q;
  xf_t                 x_abs_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q <= 1'b0;
    end else begin
      valid_1_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rest_neg_q <= forward[FixWidth];
    rest_q     <= forward[FixWidth] ? backward : forward[FixWidth-1:0];
    quadrant_q <= quadrant;
    x_neg_q    <= x_i[31];
    small_q    <= x_i[30:0] < SmallLimit[30:0];
    x_abs_q    <= xf_from_f32({1'b0, x_i[30:0]});
  end

  // TABLE ANGLE
  // Rounding |r| to a multiple of 1/64 leaves d as the low bits read in two's complement.
  // |r| <= pi/4 keeps the index below 64
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ IndexWidth-1:0] index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  OffsetWidth:0] offset_signed;
  logic [OffsetWidth-1:0] offset_abs;

  always_comb begin
    index = rest_q[FixWidth-1-:IndexWidth] + IndexWidth'(rest_q[OffsetWidth-1]);
    offset_signed = {rest_q[OffsetWidth-1], rest_q[OffsetWidth-1:0]};
    offset_abs    = offset_signed[OffsetWidth] ? OffsetWidth'(-offset_signed)
                                               : offset_signed[OffsetWidth-1:0];
  end

  logic                   valid_2_q;
  logic [OffsetWidth-1:0] offset_abs_q;
  logic                   offset_neg_q;
  xf_t                    table_sin_q;
  xf_t                    table_cos_q;
  logic [            1:0] quadrant_2_q;
  logic                   angle_neg_q;
  logic                   small_2_q;
  xf_t                    x_abs_2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_2_q <= 1'b0;
    end else begin
      valid_2_q <= valid_1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    offset_abs_q <= offset_abs;
    offset_neg_q <= offset_signed[OffsetWidth];
    table_sin_q  <= small_q ? XfZero : table_sin(TableBits'(index));
    table_cos_q  <= small_q ? XfOne : table_cos(TableBits'(index));
    quadrant_2_q <= small_q ? 2'd0 : (x_neg_q ? 2'(-quadrant_q) : quadrant_q);
    angle_neg_q  <= small_q ? x_neg_q : (x_neg_q ^ rest_neg_q);
    small_2_q    <= small_q;
    x_abs_2_q    <= x_abs_q;
  end

  // OFFSET AND COEFFICIENTS
  // Bits below the wide-float mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OffsetWidth-1:0] offset_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [            5:0] lead;
  xf_t                    offset;
  xf_t                    sin_signed;
  xf_t                    cos_signed;

  function automatic xf_t negate(xf_t value, logic flip);
    xf_t result;
    result      = value;
    result.sign = value.sign ^ flip;
    return result;
  endfunction

  always_comb begin
    lead = 6'(OffsetWidth - 1);
    for (int i = 0; i < OffsetWidth; i++) begin
      if (offset_abs_q[i]) lead = 6'(OffsetWidth - 1 - i);
    end
    offset_norm = offset_abs_q << lead;

    offset = '0;
    if (small_2_q) begin
      offset = x_abs_2_q;
    end else if (offset_abs_q == '0) begin
      offset.zero = 1'b1;
    end else begin
      offset.sign = offset_neg_q;
      offset.man  = offset_norm[OffsetWidth-1-:XfManWidth];
      offset.exp  = xf_exp_t'(OffsetWidth - 1) - xf_exp_t'(FracBits) - xf_exp_t'(lead);
    end

    sin_signed = negate(table_sin_q, angle_neg_q);
    cos_signed = negate(table_cos_q, angle_neg_q);
    case (quadrant_2_q)
      2'd0: begin
        cos_d_coef_o   = table_cos_q;
        sin_d_coef_o   = negate(table_sin_q, 1'b1);
        sin_cos_coef_o = sin_signed;
        sin_sin_coef_o = cos_signed;
      end
      2'd1: begin
        cos_d_coef_o   = negate(sin_signed, 1'b1);
        sin_d_coef_o   = negate(cos_signed, 1'b1);
        sin_cos_coef_o = table_cos_q;
        sin_sin_coef_o = negate(table_sin_q, 1'b1);
      end
      2'd2: begin
        cos_d_coef_o   = negate(table_cos_q, 1'b1);
        sin_d_coef_o   = table_sin_q;
        sin_cos_coef_o = negate(sin_signed, 1'b1);
        sin_sin_coef_o = negate(cos_signed, 1'b1);
      end
      default: begin
        cos_d_coef_o   = sin_signed;
        sin_d_coef_o   = cos_signed;
        sin_cos_coef_o = negate(table_cos_q, 1'b1);
        sin_sin_coef_o = table_sin_q;
      end
    endcase
  end

  assign valid_o  = valid_2_q;
  assign offset_o = offset;

endmodule
