// ============================================================================
// ncv_agu_thermo.sv
// Thermometer code of the bits at or above a value
// ============================================================================

module ncv_agu_thermo #(
    parameter int unsigned Width  = 512,
    parameter int unsigned ValueW = 10,
    parameter int unsigned LowW   = 5
) (
    input  logic [ValueW-1:0] value_i,
    output logic [ Width-1:0] ge_o
);

  localparam int unsigned HighW = ValueW - LowW;
  localparam int unsigned Columns = 1 << LowW;
  localparam int unsigned Rows = (Width + Columns - 1) / Columns;

  // A row compare and a column compare are shared by all bits, which leaves
  // one AND-OR per output bit instead of a full-width comparator
  logic [   Rows-1:0] row_above;
  logic [   Rows-1:0] row_equal;
  logic [Columns-1:0] col_ge;

  always_comb begin
    for (int r = 0; r < Rows; r++) begin
      row_above[r] = HighW'(r) > value_i[ValueW-1:LowW];
      row_equal[r] = HighW'(r) == value_i[ValueW-1:LowW];
    end
    for (int c = 0; c < Columns; c++) begin
      col_ge[c] = LowW'(c) >= value_i[LowW-1:0];
    end
    for (int i = 0; i < Width; i++) begin
      ge_o[i] = row_above[i/Columns] || (row_equal[i/Columns] && col_ge[i%Columns]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    rows_fit_a : assert (Rows <= (1 << HighW));
  end
`endif

endmodule
