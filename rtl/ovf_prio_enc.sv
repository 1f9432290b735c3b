// Lowest set bit of a masked vector, found by a binary tree.
module ovf_prio_enc #(
  parameter int unsigned Width      = 8,
  parameter int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic [     Width-1:0] bits_i,
  input  logic [     Width-1:0] mask_i,
  output logic                  valid_o,
  output logic [IndexWidth-1:0] index_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;

  logic [Leaves-1:0] leaf_bits;

  assign leaf_bits = Leaves'(bits_i & mask_i);

  // TREE
  // Node n of a level covers leaves n * 2^level to (n + 1) * 2^level - 1.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Nodes = Leaves >> level;

    logic [     Nodes-1:0] node_valid;
    logic [IndexWidth-1:0] node_index [Nodes];

    if (level == 0) begin : g_leaf
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign node_valid[node] = leaf_bits[node];
        assign node_index[node] = IndexWidth'(node);
      end
    end else begin : g_merge
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic low_valid;
        logic high_valid;

        assign low_valid = g_level[level-1].node_valid[2*node];
        assign high_valid = g_level[level-1].node_valid[2*node+1];
        assign node_valid[node] = low_valid | high_valid;
        assign node_index[node] = low_valid ? g_level[level-1].node_index[2*node]
                                            : g_level[level-1].node_index[2*node+1];
      end
    end
  end

  assign valid_o = g_level[Levels].node_valid[0];
  assign index_o = g_level[Levels].node_index[0];

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    if (valid_o) begin
      assert (leaf_bits[index_o])
      else $error("priority encoder picked a clear bit");
      assert ((leaf_bits & ((Leaves'(1) << index_o) - Leaves'(1))) == '0)
      else $error("priority encoder skipped a lower bit");
    end else begin
      assert (leaf_bits == '0)
      else $error("priority encoder missed a set bit");
    end
  end
`endif

endmodule
