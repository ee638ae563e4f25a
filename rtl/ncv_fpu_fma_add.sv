// ============================================================================
// ncv_fpu_fma_add.sv
// FMA product and addend sum with sign selection
// ============================================================================

module ncv_fpu_fma_add #(
    parameter int unsigned ManW = 52,
    // Derived
    parameter int unsigned Prec = ManW + 1,
    parameter int unsigned WinW = 3 * Prec + 5
) (
    input logic [2*Prec-1:0] product_i,
    input logic [  WinW-1:0] addend_i,
    input logic              sign_product_i,
    input logic              sign_addend_i,
    input logic              subtract_i,
    input logic [       2:0] rm_i,

    output logic [WinW-1:0] magnitude_o,
    output logic            sign_o
);

  localparam logic [2:0] RoundDown = 3'd2;

  logic [WinW-1:0] product_win;
  logic [WinW-1:0] sum;
  logic [  WinW:0] product_minus_addend;
  logic [WinW-1:0] addend_minus_product;
  logic            addend_larger;

  assign product_win          = {{(WinW - 2 * Prec - 3) {1'b0}}, product_i, 3'b000};

  // Both differences are formed in parallel to avoid a negation after the
  // subtraction.
  assign sum                  = product_win + addend_i;
  assign product_minus_addend = {1'b0, product_win} - {1'b0, addend_i};
  assign addend_minus_product = addend_i - product_win;
  assign addend_larger        = product_minus_addend[WinW];

  always_comb begin
    if (!subtract_i) begin
      magnitude_o = sum;
      sign_o      = sign_product_i;
    end else if (addend_larger) begin
      magnitude_o = addend_minus_product;
      sign_o      = sign_addend_i;
    end else begin
      magnitude_o = product_minus_addend[WinW-1:0];
      sign_o      = sign_product_i;
      // Exact cancellation gives +0, or -0 when rounding down
      if (product_minus_addend[WinW-1:0] == '0) begin
        sign_o = (rm_i == RoundDown);
      end
    end
  end

endmodule
