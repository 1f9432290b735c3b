// Unsigned mantissa multiplier that leaves the product in carry-save form.
module ovf_fma_mul #(
    parameter int Width = 24
) (
    input  logic [  Width-1:0] multiplicand_i,
    input  logic [  Width-1:0] multiplier_i,
    output logic [2*Width-1:0] sum_o,
    output logic [2*Width-1:0] carry_o
);

  localparam int ProductWidth = 2 * Width;

  // Each 3:2 level turns every group of three rows into two.
  function automatic int rows_at_level(int level);
    int rows;
    rows = Width;
    for (int step = 0; step < level; step++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int level_count();
    int levels;
    int rows;
    levels = 0;
    rows   = Width;
    while (rows > 2) begin
      rows = rows - rows / 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int Levels = level_count();

  // PARTIAL PRODUCTS AND CARRY-SAVE TREE
  // Every row stays below 2**ProductWidth because all rows are non-negative and
  // their total is the product, so dropping the top carry bit loses nothing.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Rows = rows_at_level(level);

    logic [ProductWidth-1:0] rows[Rows];

    if (level == 0) begin : g_partial
      for (genvar row = 0; row < Rows; row++) begin : g_row
        assign rows[row] = ProductWidth'(multiplicand_i & {Width{multiplier_i[row]}}) << row;
      end
    end else begin : g_reduce
      localparam int RowsIn = rows_at_level(level - 1);
      localparam int Groups = RowsIn / 3;

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [ProductWidth-1:0] first;
        logic [ProductWidth-1:0] second;
        logic [ProductWidth-1:0] third;

        assign first = g_level[level-1].rows[3*group];
        assign second = g_level[level-1].rows[3*group+1];
        assign third = g_level[level-1].rows[3*group+2];
        assign rows[2*group] = first ^ second ^ third;
        assign rows[2*group+1] = ((first & second) | (first & third) | (second & third)) << 1;
      end

      for (genvar row = 3 * Groups; row < RowsIn; row++) begin : g_pass
        assign rows[row-Groups] = g_level[level-1].rows[row];
      end
    end
  end

  assign sum_o   = g_level[Levels].rows[0];
  assign carry_o = g_level[Levels].rows[1];

endmodule
