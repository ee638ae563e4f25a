// ============================================================================
// ncv_fpu_fma_shift.sv
// FMA addend alignment shift with sticky collection
// ============================================================================

module ncv_fpu_fma_shift #(
    parameter int unsigned ManW   = 52,
    // Derived
    parameter int unsigned Prec   = ManW + 1,
    parameter int unsigned WinW   = 3 * Prec + 5,
    parameter int unsigned ShiftW = $clog2(WinW + 1)
) (
    input  logic [  Prec-1:0] sig_i,
    input  logic [ShiftW-1:0] shift_i,
    output logic [  WinW-1:0] addend_o
);

  // Bits shifted out of the window are ORed into its lsb, which lies below
  // every guard position the rounder can use.
  logic [2*WinW-1:0] wide;

  assign wide     = {sig_i, {(2 * WinW - Prec) {1'b0}}} >> shift_i;
  assign addend_o = {wide[2*WinW-1-:WinW-1], wide[WinW] | (|wide[WinW-1:0])};

endmodule
