// ============================================================================
// ncv_fpu_fma_norm.sv
// FMA normalization shift limited at the minimum exponent
// ============================================================================

module ncv_fpu_fma_norm #(
    parameter int unsigned ExpW  = 11,
    parameter int unsigned ManW  = 52,
    // Derived
    parameter int unsigned Prec  = ManW + 1,
    parameter int unsigned WinW  = 3 * Prec + 5,
    parameter int unsigned SExpW = ExpW + 3
) (
    input  logic        [ WinW-1:0] magnitude_i,
    input  logic signed [SExpW-1:0] exp_top_i,
    output logic        [ WinW-1:0] normalized_o,
    output logic signed [SExpW-1:0] exp_o
);

  localparam int unsigned CountW = $clog2(WinW + 1);

  logic        [CountW-1:0] zeros;
  logic signed [ SExpW-1:0] limit;
  logic        [CountW-1:0] shift;

  ncv_fpu_lzc #(
      .Width(WinW)
  ) u_lzc (
      .value_i(magnitude_i),
      .count_o(zeros)
  );

  // exp_top_i is at least one, so the limit is never negative. A result
  // that would fall below the minimum exponent stays subnormal.
  assign limit = exp_top_i - SExpW'(1);

  always_comb begin
    if (SExpW'({1'b0, zeros}) > limit) begin
      shift = CountW'(limit);
    end else begin
      shift = zeros;
    end
  end

  assign normalized_o = magnitude_i << shift;
  assign exp_o        = exp_top_i - SExpW'({1'b0, shift});

endmodule
