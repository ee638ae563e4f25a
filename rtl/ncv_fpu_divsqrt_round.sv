// ============================================================================
// ncv_fpu_divsqrt_round.sv
// Rounding, subnormal shift and packing of one result
// ============================================================================

module ncv_fpu_divsqrt_round #(
    parameter int unsigned MantW = 56,
    parameter int unsigned ExpW  = 14
) (
    input  logic                    dual_i,
    input  logic        [      2:0] rm_i,
    input  logic                    sign_i,
    // Biased exponent of mant_i[MantW-1], which is set
    input  logic signed [ ExpW-1:0] exponent_i,
    input  logic        [MantW-1:0] mant_i,
    // Nonzero bits below mant_i
    input  logic                    sticky_i,
    // FP32 results in bits 31:0
    output logic        [     63:0] result_o,
    output logic        [      4:0] flags_o
);

  // Result lsb position within mant_i
  localparam int unsigned DoubleLsb = MantW - 53;
  localparam int unsigned SingleLsb = MantW - 24;
  localparam int unsigned ShiftW = $clog2(MantW + 1);

  localparam logic [2:0] RmRne = 3'd0;
  localparam logic [2:0] RmRtz = 3'd1;
  localparam logic [2:0] RmRdn = 3'd2;
  localparam logic [2:0] RmRup = 3'd3;
  localparam logic [2:0] RmRmm = 3'd4;

  typedef logic signed [ExpW-1:0] exp_t;

  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic guard,
                                    logic sticky);
    unique case (rm)
      RmRtz:   return 1'b0;
      RmRdn:   return sign && (guard || sticky);
      RmRup:   return !sign && (guard || sticky);
      RmRmm:   return guard;
      default: return guard && (sticky || lsb);
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Tininess
  // --------------------------------------------------------------------------

  // Tininess is detected after rounding, yet the exponent test alone is
  // enough. A quotient of two p-bit significands that is not a power of two
  // sits at least 2^-p below the next one, so rounding with an unbounded
  // exponent never carries it up to the smallest normal. Roots are never tiny.
  logic subnormal;

  assign subnormal = exponent_i < exp_t'(1);

  // --------------------------------------------------------------------------
  // Subnormal shift
  // --------------------------------------------------------------------------

  exp_t              distance;
  logic [ShiftW-1:0] shift;
  logic [ MantW-1:0] shifted;
  logic              lost;

  assign distance = exp_t'(1) - exponent_i;

  always_comb begin
    if (!subnormal) shift = '0;
    else if (distance > exp_t'(MantW)) shift = ShiftW'(MantW);
    else shift = distance[ShiftW-1:0];
    shifted = mant_i >> shift;
    lost    = |(mant_i & ~({MantW{1'b1}} << shift));
  end

  // --------------------------------------------------------------------------
  // Rounding
  // --------------------------------------------------------------------------

  logic             lsb;
  logic             guard;
  logic             sticky;
  logic [MantW-1:0] kept;
  logic [MantW-1:0] unit;
  logic             increment;
  logic [  MantW:0] rounded;

  always_comb begin
    if (dual_i) begin
      lsb    = shifted[SingleLsb];
      guard  = shifted[SingleLsb-1];
      sticky = |shifted[SingleLsb-2:0];
      kept   = shifted & ({MantW{1'b1}} << SingleLsb);
      unit   = MantW'(1) << SingleLsb;
    end else begin
      lsb    = shifted[DoubleLsb];
      guard  = shifted[DoubleLsb-1];
      sticky = |shifted[DoubleLsb-2:0];
      kept   = shifted & ({MantW{1'b1}} << DoubleLsb);
      unit   = MantW'(1) << DoubleLsb;
    end
    sticky    = sticky || lost || sticky_i;
    increment = round_up(rm_i, sign_i, lsb, guard, sticky);
    rounded   = {1'b0, kept} + (increment ? {1'b0, unit} : '0);
  end

  // --------------------------------------------------------------------------
  // Exponent and packing
  // --------------------------------------------------------------------------

  // A carry out of a normal significand leaves the fraction zero. A
  // subnormal that rounds into the hidden bit becomes the smallest normal.
  exp_t        exp_out;
  exp_t        exp_limit;
  logic        overflow;
  logic        inexact;
  logic        to_inf;
  logic [63:0] packed_result;
  logic [63:0] overflow_result;

  always_comb begin
    exp_out = subnormal ? exp_t'(rounded[MantW-1]) : exponent_i + exp_t'(rounded[MantW]);
    exp_limit = dual_i ? exp_t'(255) : exp_t'(2047);
    overflow = exp_out >= exp_limit;
    inexact = guard || sticky;
    to_inf    = rm_i == RmRne || rm_i == RmRmm || (rm_i == RmRdn && sign_i) ||
                (rm_i == RmRup && !sign_i);

    if (dual_i) begin
      packed_result = {32'h0, sign_i, exp_out[7:0], rounded[MantW-2-:23]};
      overflow_result = to_inf ? {32'h0, sign_i, 8'hff, 23'h0} : {32'h0, sign_i, 8'hfe, {23{1'b1}}};
    end else begin
      packed_result   = {sign_i, exp_out[10:0], rounded[MantW-2-:52]};
      overflow_result = to_inf ? {sign_i, 11'h7ff, 52'h0} : {sign_i, 11'h7fe, {52{1'b1}}};
    end

    result_o = overflow ? overflow_result : packed_result;
    flags_o  = {2'b00, overflow, subnormal && inexact, inexact || overflow};
  end

endmodule
