// Leading-zero counter built as a binary tree of valid and count pairs.
module ovf_fma_lzc #(
    parameter int Width = 76,
    parameter int CountWidth = $clog2(Width)
) (
    input  logic [     Width-1:0] bits_i,
    output logic [CountWidth-1:0] count_o
);

  localparam int Levels = $clog2(Width);
  localparam int Padded = 1 << Levels;

  // Nodes are numbered from the most significant end.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int Nodes = Padded >> level;

    // The root valid is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ Nodes-1:0] node_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [Levels-1:0] node_count [Nodes];

    if (level == 0) begin : g_leaf
      logic [Padded-1:0] padded;

      assign padded = {bits_i, {(Padded - Width) {1'b0}}};
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign node_valid[node] = padded[Padded-1-node];
        assign node_count[node] = '0;
      end
    end else begin : g_merge
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic upper_valid;
        logic lower_valid;
        logic [Levels-1:0] upper_count;
        logic [Levels-1:0] lower_count;

        assign upper_valid = g_level[level-1].node_valid[2*node];
        assign lower_valid = g_level[level-1].node_valid[2*node+1];
        assign upper_count = g_level[level-1].node_count[2*node];
        assign lower_count = g_level[level-1].node_count[2*node+1];
        assign node_valid[node] = upper_valid | lower_valid;
        assign node_count[node] =
            upper_valid ? upper_count : (lower_count | Levels'(1 << (level - 1)));
      end
    end
  end

  // An all-zero input gives Padded - 1
  assign count_o = CountWidth'(g_level[Levels].node_count[0]);

endmodule
