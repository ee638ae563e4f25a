// ============================================================================
// ncv_fpu_fma_align.sv
// FMA operand unpack, special cases and alignment distance
// ============================================================================

module ncv_fpu_fma_align #(
    parameter int unsigned ExpW = 11,
    parameter int unsigned ManW = 52,
    // Derived
    parameter int unsigned FpW = 1 + ExpW + ManW,
    parameter int unsigned Prec = ManW + 1,
    parameter int unsigned WinW = 3 * Prec + 5,
    parameter int unsigned SExpW = ExpW + 3,
    parameter int unsigned ShiftW = $clog2(WinW + 1)
) (
    input logic [FpW-1:0] a_i,
    input logic [FpW-1:0] b_i,
    input logic [FpW-1:0] c_i,
    input logic           negate_product_i,
    input logic           negate_addend_i,

    // Significands for the shared multiplier
    output logic [Prec-1:0] a_sig_o,
    output logic [Prec-1:0] b_sig_o,

    output logic                     sign_product_o,
    output logic                     sign_addend_o,
    output logic                     subtract_o,
    output logic        [  Prec-1:0] c_sig_o,
    output logic        [ShiftW-1:0] shift_o,
    output logic signed [ SExpW-1:0] exp_top_o,
    output logic                     special_o,
    output logic        [   FpW-1:0] special_result_o,
    output logic                     special_invalid_o
);

  localparam int unsigned Bias = (1 << (ExpW - 1)) - 1;

  localparam logic [FpW-1:0] CanonicalNan = {1'b0, {ExpW{1'b1}}, 1'b1, {(ManW - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Unpack
  // --------------------------------------------------------------------------

  logic [ExpW-1:0] a_exp, b_exp, c_exp;
  logic [ManW-1:0] a_man, b_man, c_man;
  logic a_zero, b_zero;
  logic a_inf, b_inf, c_inf;
  logic a_nan, b_nan, c_nan;
  logic a_snan, b_snan, c_snan;

  assign a_exp  = a_i[FpW-2-:ExpW];
  assign b_exp  = b_i[FpW-2-:ExpW];
  assign c_exp  = c_i[FpW-2-:ExpW];
  assign a_man  = a_i[ManW-1:0];
  assign b_man  = b_i[ManW-1:0];
  assign c_man  = c_i[ManW-1:0];

  assign a_zero = (a_exp == '0) && (a_man == '0);
  assign b_zero = (b_exp == '0) && (b_man == '0);
  assign a_inf  = (a_exp == '1) && (a_man == '0);
  assign b_inf  = (b_exp == '1) && (b_man == '0);
  assign c_inf  = (c_exp == '1) && (c_man == '0);
  assign a_nan  = (a_exp == '1) && (a_man != '0);
  assign b_nan  = (b_exp == '1) && (b_man != '0);
  assign c_nan  = (c_exp == '1) && (c_man != '0);
  assign a_snan = a_nan && !a_man[ManW-1];
  assign b_snan = b_nan && !b_man[ManW-1];
  assign c_snan = c_nan && !c_man[ManW-1];

  // Subnormals and zeros take the minimum exponent without the hidden bit
  logic signed [SExpW-1:0] a_exp_eff, b_exp_eff, c_exp_eff;

  assign a_sig_o        = {a_exp != '0, a_man};
  assign b_sig_o        = {b_exp != '0, b_man};
  assign c_sig_o        = {c_exp != '0, c_man};
  assign a_exp_eff      = (a_exp == '0) ? SExpW'(1) : SExpW'({1'b0, a_exp});
  assign b_exp_eff      = (b_exp == '0) ? SExpW'(1) : SExpW'({1'b0, b_exp});
  assign c_exp_eff      = (c_exp == '0) ? SExpW'(1) : SExpW'({1'b0, c_exp});

  // --------------------------------------------------------------------------
  // Signs
  // --------------------------------------------------------------------------

  assign sign_product_o = a_i[FpW-1] ^ b_i[FpW-1] ^ negate_product_i;
  assign sign_addend_o  = c_i[FpW-1] ^ negate_addend_i;
  assign subtract_o     = sign_product_o ^ sign_addend_o;

  // --------------------------------------------------------------------------
  // Addend alignment
  // --------------------------------------------------------------------------

  // The window holds the product at [2*Prec+2:3] with its binary point at
  // bit 2*Prec+1, and the addend starts at the top, Prec+3 binades above
  // the product, from where it is shifted right by shift_o. An addend that is larger still keeps that place, and the
  // product is then only ever seen below the rounding position, which
  // leaves guard and sticky intact.
  logic signed [SExpW-1:0] exp_product;
  logic signed [SExpW-1:0] distance;

  assign exp_product = a_exp_eff + b_exp_eff - SExpW'(Bias);
  assign distance    = exp_product + SExpW'(Prec + 3) - c_exp_eff;

  // A zero product takes no part in the sum, so the addend keeps the top
  // of the window however large the product exponent is.
  always_comb begin
    if (distance < 0 || a_zero || b_zero) begin
      shift_o   = '0;
      exp_top_o = c_exp_eff;
    end else begin
      shift_o   = (distance > SExpW'(WinW)) ? ShiftW'(WinW) : ShiftW'(distance);
      exp_top_o = exp_product + SExpW'(Prec + 3);
    end
  end


  // --------------------------------------------------------------------------
  // Special cases
  // --------------------------------------------------------------------------

  logic product_invalid;
  logic product_inf;
  logic any_nan;

  assign product_invalid = (a_inf && b_zero) || (a_zero && b_inf);
  assign product_inf     = a_inf || b_inf;
  assign any_nan         = a_nan || b_nan || c_nan;

  always_comb begin
    special_o         = 1'b1;
    special_result_o  = CanonicalNan;
    special_invalid_o = 1'b0;
    if (any_nan || product_invalid) begin
      special_invalid_o = a_snan || b_snan || c_snan || product_invalid;
    end else if (product_inf && c_inf && subtract_o) begin
      special_invalid_o = 1'b1;
    end else if (product_inf) begin
      special_result_o = {sign_product_o, {ExpW{1'b1}}, {ManW{1'b0}}};
    end else if (c_inf) begin
      special_result_o = {sign_addend_o, {ExpW{1'b1}}, {ManW{1'b0}}};
    end else begin
      special_o = 1'b0;
    end
  end

endmodule
