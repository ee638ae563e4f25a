// ============================================================================
// ncv_agu_ffs.sv
// Lowest set bit of a vector as a binary tree
// ============================================================================

module ncv_agu_ffs #(
    parameter int unsigned Width = 512,
    // Derived
    parameter int unsigned IdxW  = $clog2(Width)
) (
    input  logic [Width-1:0] value_i,
    output logic             found_o,
    output logic [ IdxW-1:0] index_o
);

  // Level k has 2**k nodes, each covering Width >> k bits. A node reports
  // whether its span holds a one and the offset of the lowest one in it.
  for (genvar level = IdxW; level >= 0; level--) begin : g_level
    localparam int unsigned Nodes = 1 << level;
    localparam int unsigned OffW = (level == IdxW) ? 1 : IdxW - level;

    logic [Nodes-1:0]           found;
    // The leaves carry no offset
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Nodes-1:0][OffW-1:0] offset;
    /* verilator lint_on UNUSEDSIGNAL */

    if (level == IdxW) begin : g_leaves
      assign found  = value_i;
      assign offset = '0;
    end else if (level == IdxW - 1) begin : g_pairs
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        assign found[node]  = g_level[level+1].found[2*node] || g_level[level+1].found[2*node+1];
        assign offset[node] = !g_level[level+1].found[2*node];
      end
    end else begin : g_inner
      for (genvar node = 0; node < Nodes; node++) begin : g_node
        logic low_found;
        assign low_found = g_level[level+1].found[2*node];
        assign found[node] = low_found || g_level[level+1].found[2*node+1];
        assign offset[node] = low_found ? {1'b0, g_level[level+1].offset[2*node]}
                                        : {1'b1, g_level[level+1].offset[2*node+1]};
      end
    end
  end

  assign found_o = g_level[0].found[0];
  assign index_o = g_level[0].offset[0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    power_of_two_a : assert (Width == (1 << IdxW) && Width >= 2);
  end

  always_comb begin
    if (found_o) begin
      lowest_a : assert (value_i[index_o] && ((value_i & ((Width'(1) << index_o) - 1'b1)) == '0));
    end
  end
`endif

endmodule
