// ============================================================================
// ncv_fpu_widen.sv
// Exact FP32 to FP64 conversion for widening operands
// ============================================================================

module ncv_fpu_widen (
    input  logic [31:0] value_i,
    output logic [63:0] value_o
);

  localparam int unsigned ExpShift = 1023 - 127;

  logic        sign;
  logic [ 7:0] exponent;
  logic [22:0] mantissa;
  logic [ 4:0] zeros;
  logic [22:0] shifted;
  logic [10:0] sub_exponent;

  assign sign     = value_i[31];
  assign exponent = value_i[30:23];
  assign mantissa = value_i[22:0];

  ncv_fpu_lzc #(
      .Width(23)
  ) u_lzc (
      .value_i(mantissa),
      .count_o(zeros)
  );

  // A subnormal becomes normal: the leading one moves out to the hidden bit
  assign shifted      = mantissa << (zeros + 5'd1);
  assign sub_exponent = 11'(ExpShift) - 11'(zeros);

  // NaNs keep their quiet bit, so a signaling NaN still raises invalid in the
  // FMA. Every NaN result is canonical, so the payload does not matter.
  always_comb begin
    if (exponent == 8'hff) begin
      value_o = {sign, 11'h7ff, mantissa, 29'b0};
    end else if (exponent != '0) begin
      value_o = {sign, 11'(exponent) + 11'(ExpShift), mantissa, 29'b0};
    end else if (mantissa == '0) begin
      value_o = {sign, 63'b0};
    end else begin
      value_o = {sign, sub_exponent, shifted, 29'b0};
    end
  end

endmodule
