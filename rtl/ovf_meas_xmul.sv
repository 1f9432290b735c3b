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

  localparam int unsigned ProdWidth = 2 * XfManWidth;

  // Rows left after each level of 3:2 compression of the partial products
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned rows = XfManWidth;
    for (int unsigned level = 0; level < levels; level++) begin
      rows = 2 * (rows / 3) + rows % 3;
    end
    return rows;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 0;
    while (rows_after(levels) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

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
  // The product leaves this stage as a sum and a carry vector, and the carry
  // propagation is done in the next one.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Rows = rows_after(level);

    logic [ProdWidth-1:0] row[Rows];

    if (level == 0) begin : g_rows
      for (genvar bit_index = 0; bit_index < XfManWidth; bit_index++) begin : g_row
        assign row[bit_index] = b_q.man[bit_index] ? ProdWidth'(a_q.man) << bit_index : '0;
      end
    end else begin : g_compress
      localparam int unsigned Above  = rows_after(level - 1);
      localparam int unsigned Groups = Above / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [ProdWidth-1:0] x;
        logic [ProdWidth-1:0] y;
        logic [ProdWidth-1:0] z;

        assign x = g_level[level-1].row[3*group];
        assign y = g_level[level-1].row[3*group+1];
        assign z = g_level[level-1].row[3*group+2];
        assign row[2*group]   = x ^ y ^ z;
        assign row[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      for (genvar rest = 0; rest < Above % 3; rest++) begin : g_pass
        assign row[2*Groups+rest] = g_level[level-1].row[3*Groups+rest];
      end
    end
  end

  logic                     prod_valid_q;
  logic     [ProdWidth-1:0] sum_q;
  logic     [ProdWidth-1:0] carry_q;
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
    sum_q      <= g_level[Levels].row[0];
    carry_q    <= g_level[Levels].row[1];
    exp_q      <= a_q.exp + b_q.exp;
    sign_q     <= a_q.sign ^ b_q.sign ^ negate_q;
    nan_q      <= a_q.nan | b_q.nan | (a_q.infinite & b_q.zero) | (a_q.zero & b_q.infinite);
    inf_q      <= a_q.infinite | b_q.infinite;
    zero_q     <= a_q.zero | b_q.zero;
    prod_dst_q <= read_dst_q;
  end

  // SUM AND NORMALIZE
  logic [ProdWidth-1:0] product;

  assign product = sum_q + carry_q;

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
