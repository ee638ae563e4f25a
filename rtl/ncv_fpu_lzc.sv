// ============================================================================
// ncv_fpu_lzc.sv
// Leading-zero counter built as a binary tree
// ============================================================================

module ncv_fpu_lzc #(
    parameter int unsigned Width  = 164,
    // Derived
    parameter int unsigned CountW = $clog2(Width + 1)
) (
    input  logic [ Width-1:0] value_i,
    output logic [CountW-1:0] count_o
);

  // At least one padding leaf, so an all-zero value counts Width zeros
  localparam int unsigned Levels = $clog2(Width + 1);
  localparam int unsigned Leaves = 1 << Levels;

  // Level k has 2**k nodes. found says a one lies in the node's span and
  // zeros counts the zeros above that one, in Levels - k bits.
  for (genvar level = Levels; level >= 0; level--) begin : g_level
    localparam int unsigned Nodes = 1 << level;
    localparam int unsigned ZerosW = (level == Levels) ? 1 : Levels - level;

    logic [Nodes-1:0]             found;
    logic [Nodes-1:0][ZerosW-1:0] zeros;

    if (level == Levels) begin : g_leaves
      // Padding ones sit below the lsb
      for (genvar leaf = 0; leaf < Leaves; leaf++) begin : g_leaf
        if (leaf < Width) begin : g_bit
          assign found[leaf] = value_i[Width-1-leaf];
        end else begin : g_pad
          assign found[leaf] = 1'b1;
        end
      end
      assign zeros = '0;
    end else if (level == Levels - 1) begin : g_pairs
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign found[node] = g_level[level+1].found[2*node] || g_level[level+1].found[2*node+1];
        assign zeros[node] = !g_level[level+1].found[2*node];
      end
    end else begin : g_join
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic left_found;
        assign left_found = g_level[level+1].found[2*node];
        assign found[node] = left_found || g_level[level+1].found[2*node+1];
        assign zeros[node] = left_found ? {1'b0, g_level[level+1].zeros[2*node]} :
                                          {1'b1, g_level[level+1].zeros[2*node+1]};
      end
    end
  end

  assign count_o = g_level[0].zeros[0];

  logic unused_leaves;
  assign unused_leaves = ^{g_level[Levels].zeros, g_level[0].found};

endmodule
