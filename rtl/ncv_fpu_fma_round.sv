// ============================================================================
// ncv_fpu_fma_round.sv
// FMA rounding, overflow, underflow and result packing
// ============================================================================

module ncv_fpu_fma_round #(
    parameter int unsigned ExpW  = 11,
    parameter int unsigned ManW  = 52,
    // Derived
    parameter int unsigned FpW   = 1 + ExpW + ManW,
    parameter int unsigned Prec  = ManW + 1,
    parameter int unsigned WinW  = 3 * Prec + 5,
    parameter int unsigned SExpW = ExpW + 3
) (
    input  logic        [ WinW-1:0] normalized_i,
    input  logic signed [SExpW-1:0] exp_i,
    input  logic                    sign_i,
    input  logic        [      2:0] rm_i,
    input  logic                    special_i,
    input  logic        [  FpW-1:0] special_result_i,
    input  logic                    special_invalid_i,
    output logic        [  FpW-1:0] result_o,
    output logic        [      4:0] flags_o
);

  localparam logic [2:0] RoundNearestEven = 3'd0;
  localparam logic [2:0] RoundTowardZero = 3'd1;
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [2:0] RoundUp = 3'd3;
  localparam logic [2:0] RoundNearestMax = 3'd4;

  localparam logic signed [SExpW-1:0] ExpInf = SExpW'((1 << ExpW) - 1);

  // Round-up decision for one rounding position
  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic guard,
                                    logic sticky);
    case (rm)
      RoundNearestEven: round_up = guard && (sticky || lsb);
      RoundTowardZero:  round_up = 1'b0;
      RoundDown:        round_up = sign && (guard || sticky);
      RoundUp:          round_up = !sign && (guard || sticky);
      RoundNearestMax:  round_up = guard;
      default:          round_up = guard && (sticky || lsb);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Round at the result precision
  // --------------------------------------------------------------------------

  logic [Prec-1:0] mantissa;
  logic            guard;
  logic            sticky;
  logic            increment;
  logic [  Prec:0] rounded;
  logic            inexact;

  assign mantissa  = normalized_i[WinW-1-:Prec];
  assign guard     = normalized_i[WinW-Prec-1];
  assign sticky    = |normalized_i[WinW-Prec-2:0];
  assign increment = round_up(rm_i, sign_i, mantissa[0], guard, sticky);
  assign rounded   = {1'b0, mantissa} + (Prec + 1)'(increment);
  assign inexact   = guard || sticky;

  logic signed [SExpW-1:0] exp_rounded;
  logic        [ ManW-1:0] man_rounded;

  // A carry out renormalizes by one, and a subnormal that rounds up into
  // the hidden bit becomes the smallest normal with no exponent change.
  always_comb begin
    if (rounded[Prec]) begin
      exp_rounded = exp_i + SExpW'(1);
      man_rounded = '0;
    end else begin
      exp_rounded = rounded[Prec-1] ? exp_i : '0;
      man_rounded = rounded[ManW-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Tininess after rounding
  // --------------------------------------------------------------------------

  // A value below the smallest normal is tiny unless rounding it to full
  // precision, as if the exponent range were unbounded, reaches that
  // normal. That needs all ones in the Prec bits below the hidden-bit
  // position and a round-up one position further down.
  logic below_normal;
  logic full_ones;
  logic full_increment;
  logic tiny;

  assign below_normal = !normalized_i[WinW-1];
  assign full_ones = &normalized_i[WinW-2-:Prec];
  assign full_increment = round_up(
      rm_i,
      sign_i,
      normalized_i[WinW-Prec-1],
      normalized_i[WinW-Prec-2],
      |normalized_i[WinW-Prec-3:0]
  );
  assign tiny = below_normal && !(full_ones && full_increment);

  // --------------------------------------------------------------------------
  // Overflow
  // --------------------------------------------------------------------------

  logic           overflow;
  logic           overflow_to_inf;
  logic [FpW-1:0] overflow_result;

  assign overflow = exp_rounded >= ExpInf;

  always_comb begin
    case (rm_i)
      RoundTowardZero: overflow_to_inf = 1'b0;
      RoundDown:       overflow_to_inf = sign_i;
      RoundUp:         overflow_to_inf = !sign_i;
      default:         overflow_to_inf = 1'b1;
    endcase
  end

  assign overflow_result = overflow_to_inf ? {sign_i, {ExpW{1'b1}}, {ManW{1'b0}}} :
                                             {sign_i, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};

  // --------------------------------------------------------------------------
  // Result and flags
  // --------------------------------------------------------------------------

  // flags: {invalid, divide by zero, overflow, underflow, inexact}
  always_comb begin
    if (special_i) begin
      result_o = special_result_i;
      flags_o  = {special_invalid_i, 4'b0000};
    end else if (overflow) begin
      result_o = overflow_result;
      flags_o  = 5'b00101;
    end else begin
      result_o = {sign_i, exp_rounded[ExpW-1:0], man_rounded};
      flags_o  = {3'b000, tiny && inexact, inexact};
    end
  end

endmodule
