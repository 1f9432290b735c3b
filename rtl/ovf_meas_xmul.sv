// Wide-float multiplier of the measurement unit, truncating, three cycles.
module ovf_meas_xmul
  import ovf_meas_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  xf_t      a_i,
    input  xf_t      b_i,
    input  logic     negate_i,
    input  reg_idx_t dst_i,
    output logic     valid_o,
    output reg_idx_t dst_o,
    output xf_t      result_o
);

  localparam int unsigned HalfWidth = XfManWidth / 2;
  localparam int unsigned PartWidth = XfManWidth + HalfWidth;
  localparam int unsigned ProdWidth = 2 * XfManWidth;

  // OPERANDS
  logic     read_valid_q;
  xf_t      a_q;
  xf_t      b_q;
  logic     negate_q;
  reg_idx_t read_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    a_q        <= a_i;
    b_q        <= b_i;
    negate_q   <= negate_i;
    read_dst_q <= dst_i;
  end

  // PARTIAL PRODUCTS
  logic                     prod_valid_q;
  logic     [PartWidth-1:0] part_low_q;
  logic     [PartWidth-1:0] part_high_q;
  xf_exp_t                  exp_q;
  logic                     sign_q;
  logic                     nan_q;
  logic                     inf_q;
  logic                     zero_q;
  reg_idx_t                 prod_dst_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    part_low_q  <= a_q.man * b_q.man[HalfWidth-1:0];
    part_high_q <= a_q.man * b_q.man[XfManWidth-1:HalfWidth];
    exp_q       <= a_q.exp + b_q.exp;
    sign_q      <= a_q.sign ^ b_q.sign ^ negate_q;
    nan_q       <= a_q.nan | b_q.nan | (a_q.infinite & b_q.zero) | (a_q.zero & b_q.infinite);
    inf_q       <= a_q.infinite | b_q.infinite;
    zero_q      <= a_q.zero | b_q.zero;
    prod_dst_q  <= read_dst_q;
  end

  // SUM AND NORMALIZE
  logic [ProdWidth-1:0] product;

  assign product = {part_high_q, {HalfWidth{1'b0}}} + ProdWidth'(part_low_q);

  always_comb begin
    result_o      = '0;
    result_o.sign = sign_q;
    if (nan_q) begin
      result_o.nan  = 1'b1;
      result_o.sign = 1'b0;
    end else if (inf_q) begin
      result_o.infinite = 1'b1;
    end else if (zero_q) begin
      result_o.zero = 1'b1;
    end else if (product[ProdWidth-1]) begin
      result_o.man = product[ProdWidth-1-:XfManWidth];
      result_o.exp = exp_q + xf_exp_t'(1);
    end else begin
      result_o.man = product[ProdWidth-2-:XfManWidth];
      result_o.exp = exp_q;
    end
  end

  assign valid_o = prod_valid_q;
  assign dst_o   = prod_dst_q;

endmodule
