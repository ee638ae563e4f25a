// ============================================================================
// ncv_fpu_divsqrt_prep.sv
// Operand unpack, special cases and recurrence setup
// ============================================================================

module ncv_fpu_divsqrt_prep #(
    parameter int unsigned SigW = 53,
    parameter int unsigned RemW = 59,
    parameter int unsigned RadW = 56,
    parameter int unsigned ExpW = 14
) (
    input logic        sqrt_i,
    input logic        dual_i,
    // Element 1 of an FP32 pair, otherwise element 0
    input logic        high_i,
    // Dividend or radicand
    input logic [63:0] a_i,
    // Divisor
    input logic [63:0] b_i,

    output logic                   special_o,
    output logic        [    63:0] special_result_o,
    output logic        [     4:0] special_flags_o,
    output logic                   sign_o,
    // Biased exponent of the leading result bit
    output logic signed [ExpW-1:0] exponent_o,
    output logic        [RemW-1:0] residual_o,
    output logic        [RadW-1:0] radicand_o,
    output logic        [SigW-1:0] divisor_o,
    output logic        [SigW+1:0] divisor3_o
);

  localparam int unsigned FracW = SigW - 1;
  localparam int unsigned CountW = $clog2(SigW + 1);

  localparam logic [4:0] FlagNv = 5'b10000;
  localparam logic [4:0] FlagDz = 5'b01000;

  typedef logic signed [ExpW-1:0] exp_t;

  // --------------------------------------------------------------------------
  // Field extraction
  // --------------------------------------------------------------------------

  // FP32 fractions sit at the top of the 52-bit field so both formats share
  // the normalizer and the recurrence.
  typedef struct packed {
    logic             sign;
    logic [10:0]      exp_field;
    logic [FracW-1:0] frac;
    logic             is_zero;
    logic             is_inf;
    logic             is_nan;
    logic             is_snan;
  } operand_t;

  function automatic operand_t unpack(logic [63:0] word, logic dual, logic high);
    operand_t        op;
    logic     [31:0] single;
    logic            exp_zero;
    logic            exp_ones;
    logic            frac_zero;
    single = high ? word[63:32] : word[31:0];
    if (dual) begin
      op.sign      = single[31];
      op.exp_field = {3'b000, single[30:23]};
      op.frac      = {single[22:0], (FracW - 23)'(0)};
      exp_ones     = &single[30:23];
    end else begin
      op.sign      = word[63];
      op.exp_field = word[62:52];
      op.frac      = word[51:0];
      exp_ones     = &word[62:52];
    end
    exp_zero   = op.exp_field == '0;
    frac_zero  = op.frac == '0;
    op.is_zero = exp_zero && frac_zero;
    op.is_inf  = exp_ones && frac_zero;
    op.is_nan  = exp_ones && !frac_zero;
    op.is_snan = op.is_nan && !op.frac[FracW-1];
    return op;
  endfunction

  operand_t dividend;
  operand_t divisor;

  assign dividend = unpack(a_i, dual_i, high_i);
  assign divisor  = unpack(b_i, dual_i, high_i);

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------

  logic [  SigW-1:0] dividend_sig;
  logic [  SigW-1:0] divisor_sig;
  logic [CountW-1:0] dividend_zeros;
  logic [CountW-1:0] divisor_zeros;
  logic [  SigW-1:0] dividend_norm;
  logic [  SigW-1:0] divisor_norm;

  assign dividend_sig = {dividend.exp_field != '0, dividend.frac};
  assign divisor_sig  = {divisor.exp_field != '0, divisor.frac};

  ncv_fpu_lzc #(
      .Width(SigW)
  ) u_dividend_lzc (
      .value_i(dividend_sig),
      .count_o(dividend_zeros)
  );

  ncv_fpu_lzc #(
      .Width(SigW)
  ) u_divisor_lzc (
      .value_i(divisor_sig),
      .count_o(divisor_zeros)
  );

  assign dividend_norm = dividend_sig << dividend_zeros;
  assign divisor_norm  = divisor_sig << divisor_zeros;

  // Unbiased exponents of the normalized significands
  exp_t bias;
  exp_t dividend_exp;
  exp_t divisor_exp;

  assign bias = dual_i ? exp_t'(127) : exp_t'(1023);

  always_comb begin
    dividend_exp = exp_t'(dividend.exp_field) - bias - exp_t'(dividend_zeros);
    divisor_exp  = exp_t'(divisor.exp_field) - bias - exp_t'(divisor_zeros);
    if (dividend.exp_field == '0) dividend_exp = exp_t'(1) - bias - exp_t'(dividend_zeros);
    if (divisor.exp_field == '0) divisor_exp = exp_t'(1) - bias - exp_t'(divisor_zeros);
  end

  // --------------------------------------------------------------------------
  // Recurrence setup
  // --------------------------------------------------------------------------

  // The dividend is doubled when its significand is below the divisor's, so
  // the quotient lies in [1, 2). An odd radicand exponent is made even by
  // doubling the radicand, which then lies in [1, 4).
  logic          smaller;
  logic          odd;
  logic [SigW:0] doubled;
  logic [SigW:0] single_width;

  assign smaller      = dividend_norm < divisor_norm;
  assign odd          = dividend_exp[0];
  assign doubled      = {dividend_norm, 1'b0};
  assign single_width = {1'b0, dividend_norm};

  always_comb begin
    if (sqrt_i) begin
      sign_o     = dividend.sign;
      exponent_o = (dividend_exp >>> 1) + bias;
      residual_o = '0;
      radicand_o = {odd ? doubled : single_width, (RadW - SigW - 1)'(0)};
    end else begin
      sign_o     = dividend.sign ^ divisor.sign;
      exponent_o = dividend_exp - divisor_exp - exp_t'(smaller) + bias;
      residual_o = RemW'(smaller ? doubled : single_width);
      radicand_o = '0;
    end
  end

  assign divisor_o  = divisor_norm;
  assign divisor3_o = {2'b00, divisor_norm} + {1'b0, divisor_norm, 1'b0};

  // --------------------------------------------------------------------------
  // Special operands
  // --------------------------------------------------------------------------

  logic [63:0] canonical_nan;
  logic [63:0] signed_inf;
  logic [63:0] signed_zero;

  always_comb begin
    if (dual_i) begin
      canonical_nan = 64'h0000_0000_7fc0_0000;
      signed_inf    = {32'h0, sign_o, 8'hff, 23'h0};
      signed_zero   = {32'h0, sign_o, 31'h0};
    end else begin
      canonical_nan = 64'h7ff8_0000_0000_0000;
      signed_inf    = {sign_o, 11'h7ff, 52'h0};
      signed_zero   = {sign_o, 63'h0};
    end
  end

  always_comb begin
    special_o        = 1'b1;
    special_result_o = canonical_nan;
    special_flags_o  = '0;
    if (sqrt_i) begin
      if (dividend.is_nan) begin
        special_flags_o = dividend.is_snan ? FlagNv : '0;
      end else if (dividend.is_zero) begin
        special_result_o = signed_zero;
      end else if (dividend.sign) begin
        special_flags_o = FlagNv;
      end else if (dividend.is_inf) begin
        special_result_o = signed_inf;
      end else begin
        special_o = 1'b0;
      end
    end else begin
      if (dividend.is_nan || divisor.is_nan) begin
        special_flags_o = (dividend.is_snan || divisor.is_snan) ? FlagNv : '0;
      end else if ((dividend.is_inf && divisor.is_inf) || (dividend.is_zero && divisor.is_zero)) begin
        special_flags_o = FlagNv;
      end else if (dividend.is_inf) begin
        special_result_o = signed_inf;
      end else if (divisor.is_inf || dividend.is_zero) begin
        special_result_o = signed_zero;
      end else if (divisor.is_zero) begin
        special_result_o = signed_inf;
        special_flags_o  = FlagDz;
      end else begin
        special_o = 1'b0;
      end
    end
  end

endmodule
