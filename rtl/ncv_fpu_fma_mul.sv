// ============================================================================
// ncv_fpu_fma_mul.sv
// Tiled 53x53 significand multiplier shared by two FP32
// ============================================================================

module ncv_fpu_fma_mul #(
    parameter int unsigned Prec  = 53,
    parameter int unsigned LowW  = 24,
    // Derived
    parameter int unsigned HighW = Prec - LowW
) (
    input  logic                  dual_i,
    input  logic [      Prec-1:0] a_i,
    input  logic [      Prec-1:0] b_i,
    output logic [   2*HighW-1:0] high_high_o,
    output logic [HighW+LowW-1:0] high_low_o,
    output logic [HighW+LowW-1:0] low_high_o,
    output logic [    2*LowW-1:0] low_low_o
);

  // The array is four tiles. In dual mode the low tile multiplies the low
  // FP32 significands and the high tile the high ones, while the two cross
  // tiles are held at zero inputs so they neither toggle nor contribute.
  logic [LowW-1:0] a_low, b_low;
  logic [HighW-1:0] a_high, b_high;
  logic [LowW-1:0] a_low_cross, b_low_cross;
  logic [HighW-1:0] a_high_cross, b_high_cross;

  assign a_low        = a_i[LowW-1:0];
  assign b_low        = b_i[LowW-1:0];
  assign a_high       = a_i[Prec-1:LowW];
  assign b_high       = b_i[Prec-1:LowW];
  assign a_low_cross  = dual_i ? '0 : a_low;
  assign b_low_cross  = dual_i ? '0 : b_low;
  assign a_high_cross = dual_i ? '0 : a_high;
  assign b_high_cross = dual_i ? '0 : b_high;

  assign low_low_o    = a_low * b_low;
  assign high_high_o  = a_high * b_high;
  assign high_low_o   = a_high_cross * b_low_cross;
  assign low_high_o   = a_low_cross * b_high_cross;

endmodule
