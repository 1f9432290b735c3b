// Rounds a wide float to binary32, nearest even, with subnormal results.
module ovf_meas_pack
  import ovf_pkg::*;
  import ovf_meas_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       valid_i,
    input  xf_t        value_i,
    input  logic [3:0] word_i,
    output logic       valid_o,
    output logic [3:0] word_o,
    output f32_t       result_o
);

  localparam int unsigned FracWidth = 23;
  localparam int unsigned ExpFieldWidth = 8;
  localparam int unsigned ExtWidth = 2 * XfManWidth;
  localparam int unsigned ShiftWidth = $clog2(ExtWidth);
  localparam xf_exp_t ExpFieldMax = xf_exp_t'(255);
  localparam f32_t F32Inf = 32'h7f80_0000;

  // ALIGN
  xf_exp_t                     biased;
  xf_exp_t                     shift_wide;
  logic    [   ShiftWidth-1:0] shift;
  logic    [     ExtWidth-1:0] extended;
  logic    [ExpFieldWidth-1:0] exp_field;
  logic                        special;
  f32_t                        special_value;

  always_comb begin
    biased = value_i.exp + xf_exp_t'(F32Bias);
    shift_wide = (biased > xf_exp_t'(0)) ? xf_exp_t'(XfManWidth - 1 - FracWidth)
                                         : xf_exp_t'(XfManWidth - FracWidth) - biased;
    shift      = (shift_wide > xf_exp_t'(ExtWidth - 1)) ? ShiftWidth'(ExtWidth - 1)
                                                        : ShiftWidth'(shift_wide);
    extended = {value_i.man, {XfManWidth{1'b0}}} >> shift;
    exp_field = (biased > xf_exp_t'(0)) ? ExpFieldWidth'(biased) : '0;

    special = 1'b1;
    special_value = {value_i.sign, 31'h0};
    if (value_i.nan) begin
      special_value = F32CanonicalNan;
    end else if (value_i.infinite || biased >= ExpFieldMax) begin
      special_value = {value_i.sign, F32Inf[30:0]};
    end else if (!value_i.zero) begin
      special = 1'b0;
    end
  end

  logic                               valid_q;
  logic [                        3:0] word_q;
  logic                               sign_q;
  logic [ExpFieldWidth+FracWidth-1:0] base_q;
  logic                               increment_q;
  logic                               special_q;
  f32_t                               special_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= word_i;
    sign_q <= value_i.sign;
    base_q <= {exp_field, extended[ExtWidth-XfManWidth+FracWidth-1-:FracWidth]};
    increment_q <= extended[XfManWidth-1] & ((|extended[XfManWidth-2:0]) | extended[XfManWidth]);
    special_q <= special;
    special_value_q <= special_value;
  end

  // ROUND
  // A carry out of the fraction moves into the exponent field, and one out of
  // the largest finite value lands exactly on the infinity encoding.
  assign result_o = special_q ? special_value_q : {sign_q, base_q + 31'(increment_q)};
  assign valid_o  = valid_q;
  assign word_o   = word_q;

endmodule
