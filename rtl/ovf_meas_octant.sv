// Octant and table angle of atan2 from the unit vector (px, py) / r.
module ovf_meas_octant
  import ovf_meas_pkg::*;
  import ovf_meas_table_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    input  logic valid_i,
    input  xf_t  cos_i,          // px / r
    input  xf_t  sin_i,          // py / r
    input  logic origin_i,       // px and py are both zero
    input  logic x_negative_i,
    input  logic y_negative_i,
    output logic valid_o,
    output xf_t  minor_o,        // sine of the octant angle
    output xf_t  major_o,        // its cosine
    output xf_t  table_cos_o,
    output xf_t  table_sin_o,
    output xf_t  table_angle_o,  // negated when flip_o is set
    output xf_t  base_o,         // 0, pi/2 or pi
    output logic flip_o,         // the octant angle is subtracted from the base
    output logic negative_o      // py is negative
);

  localparam int unsigned TableBits = 6;
  localparam int unsigned TableEntries = 46;  // up to sin(pi/4) * 64
  localparam int unsigned CoarseWidth = 8;  // a * 128
  localparam xf_exp_t CoarseShift = xf_exp_t'(XfManWidth - 1 - (TableBits + 1));

  // ORDER
  xf_t                       cos_abs;
  xf_t                       sin_abs;
  logic                      swap;
  xf_t                       minor;
  xf_t                       major;
  xf_exp_t                   shift;
  logic    [ XfManWidth-1:0] coarse_full;
  logic    [CoarseWidth-1:0] coarse;
  logic    [  TableBits-1:0] index;

  always_comb begin
    cos_abs      = cos_i;
    cos_abs.sign = 1'b0;
    sin_abs      = sin_i;
    sin_abs.sign = 1'b0;
    swap         = xf_mag_less(cos_abs, sin_abs);
    minor        = swap ? cos_abs : sin_abs;
    major        = swap ? sin_abs : cos_abs;

    // atan2 of two zeros takes the angle of (+-1, +-0)
    if (origin_i) begin
      swap  = 1'b0;
      minor = XfZero;
      major = XfOne;
    end

    shift       = CoarseShift - minor.exp;
    coarse_full = (shift > xf_exp_t'(XfManWidth - 1) || minor.zero) ? '0 : minor.man >> shift;
    coarse      = CoarseWidth'(coarse_full);
    index       = TableBits'((coarse + 1'b1) >> 1);
    if (coarse_full > XfManWidth'(2 * TableEntries - 3)) index = TableBits'(TableEntries - 1);
  end

  logic                 valid_q;
  xf_t                  minor_q;
  xf_t                  major_q;
  logic [TableBits-1:0] index_q;
  logic                 swap_q;
  logic                 x_neg_q;
  logic                 y_neg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    minor_q <= minor;
    major_q <= major;
    index_q <= index;
    swap_q  <= swap;
    x_neg_q <= x_negative_i;
    y_neg_q <= y_negative_i;
  end

  // TABLE AND BASE ANGLE
  always_comb begin
    table_cos_o        = atan_cos(index_q);
    table_sin_o        = atan_sin(index_q);
    table_angle_o      = atan_angle(index_q);
    flip_o             = swap_q ^ x_neg_q;
    table_angle_o.sign = flip_o;
    if (swap_q) begin
      base_o = XfHalfPi;
    end else if (x_neg_q) begin
      base_o = XfPi;
    end else begin
      base_o = XfZero;
    end
  end

  assign valid_o    = valid_q;
  assign minor_o    = minor_q;
  assign major_o    = major_q;
  assign negative_o = y_neg_q;

endmodule
