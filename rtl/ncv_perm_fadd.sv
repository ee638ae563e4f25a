// ============================================================================
// ncv_perm_fadd.sv
// Pipelined FP add, minimum and maximum
// ============================================================================

// An operand whose present bit is clear is absent: the other operand passes
// unchanged, without rounding or flags, and two absent operands give an
// absent result. The result appears combinationally in the third cycle and
// is registered by the user.
module ncv_perm_fadd
  import ncv_perm_pkg::*;
#(
    parameter int unsigned ExpW  = 11,
    parameter int unsigned ManW  = 52,
    // Derived
    parameter int unsigned FpW   = 1 + ExpW + ManW,
    parameter int unsigned Prec  = ManW + 1,
    parameter int unsigned SumW  = Prec + 4,
    parameter int unsigned WinW  = Prec + 3,
    parameter int unsigned SExpW = ExpW + 3
) (
    input  logic               clk_i,
    input  fadd_op_e           op_i,
    input  logic     [    2:0] rm_i,
    input  logic     [FpW-1:0] a_i,
    input  logic               a_present_i,
    input  logic     [FpW-1:0] b_i,
    input  logic               b_present_i,
    output logic     [FpW-1:0] result_o,
    output logic               present_o,
    output logic     [    4:0] flags_o
);

  localparam int unsigned CountW = $clog2(WinW + 1);
  localparam int unsigned ShiftW = $clog2(SumW + 1);
  localparam logic [2:0] RoundDown = 3'd2;
  localparam logic [FpW-1:0] CanonicalNan = {1'b0, {ExpW{1'b1}}, 1'b1, (ManW - 1)'(0)};

  typedef struct packed {
    logic sign;
    logic nan;
    logic snan;
    logic infinite;
  } class_t;

  function automatic class_t classify(logic [FpW-1:0] value);
    class_t kind;
    kind.sign     = value[FpW-1];
    kind.nan      = (value[FpW-2-:ExpW] == '1) && (value[ManW-1:0] != '0);
    kind.snan     = kind.nan && !value[ManW-1];
    kind.infinite = (value[FpW-2-:ExpW] == '1) && (value[ManW-1:0] == '0);
    return kind;
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: classify, special results, swap and align
  // --------------------------------------------------------------------------

  class_t              a_class;
  class_t              b_class;
  logic                a_larger;
  logic                a_less;
  logic   [   FpW-1:0] larger;
  logic   [   FpW-2:0] smaller;
  logic   [  ExpW-1:0] larger_exp;
  logic   [  ExpW-1:0] smaller_exp;
  logic   [  ExpW-1:0] exp_diff;
  logic   [ShiftW-1:0] align_shift;
  logic   [2*SumW-1:0] smaller_wide;
  logic   [  SumW-1:0] larger_aligned;
  logic   [  SumW-1:0] smaller_aligned;
  logic                special;
  logic   [   FpW-1:0] special_result;
  logic                special_invalid;

  assign a_class  = classify(a_i);
  assign b_class  = classify(b_i);

  // Magnitudes compare as unsigned integers
  assign a_larger = a_i[FpW-2:0] >= b_i[FpW-2:0];

  // Total order with -0 below +0
  always_comb begin
    if (a_class.sign != b_class.sign) begin
      a_less = a_class.sign;
    end else if (a_class.sign) begin
      a_less = a_i[FpW-2:0] > b_i[FpW-2:0];
    end else begin
      a_less = a_i[FpW-2:0] < b_i[FpW-2:0];
    end
  end

  assign larger      = a_larger ? a_i : b_i;
  assign smaller     = a_larger ? b_i[FpW-2:0] : a_i[FpW-2:0];
  assign larger_exp  = (larger[FpW-2-:ExpW] == '0) ? ExpW'(1) : larger[FpW-2-:ExpW];
  assign smaller_exp = (smaller[FpW-2-:ExpW] == '0) ? ExpW'(1) : smaller[FpW-2-:ExpW];
  assign exp_diff    = larger_exp - smaller_exp;

  always_comb begin
    if (exp_diff > ExpW'(SumW)) begin
      align_shift = ShiftW'(SumW);
    end else begin
      align_shift = ShiftW'(exp_diff);
    end
  end

  // Hidden bit below a zero carry bit, then guard, round and sticky
  assign larger_aligned = {1'b0, larger[FpW-2-:ExpW] != '0, larger[ManW-1:0], 3'b000};
  assign smaller_wide = {1'b0, smaller[FpW-2-:ExpW] != '0, smaller[ManW-1:0], 3'b000, SumW'(0)} >>
      align_shift;
  assign smaller_aligned = {
    smaller_wide[2*SumW-1-:SumW-1], smaller_wide[SumW] | (|smaller_wide[SumW-1:0])
  };

  always_comb begin
    special         = 1'b1;
    special_result  = CanonicalNan;
    special_invalid = 1'b0;
    if (!a_present_i || !b_present_i) begin
      special_result = a_present_i ? a_i : b_i;
    end else if (op_i != FaddSum) begin
      special_invalid = a_class.snan || b_class.snan;
      if (a_class.nan && b_class.nan) begin
        special_result = CanonicalNan;
      end else if (a_class.nan) begin
        special_result = b_i;
      end else if (b_class.nan) begin
        special_result = a_i;
      end else if (a_less == (op_i == FaddMin)) begin
        special_result = a_i;
      end else begin
        special_result = b_i;
      end
    end else if (a_class.nan || b_class.nan) begin
      special_invalid = a_class.snan || b_class.snan;
    end else if (a_class.infinite && b_class.infinite && (a_class.sign != b_class.sign)) begin
      special_invalid = 1'b1;
    end else if (a_class.infinite) begin
      special_result = a_i;
    end else if (b_class.infinite) begin
      special_result = b_i;
    end else begin
      special = 1'b0;
    end
  end

  typedef struct packed {
    logic            present;
    logic            special;
    logic [FpW-1:0]  special_result;
    logic            special_invalid;
    logic [2:0]      rm;
    logic            subtract;
    logic            sign;
    logic            zero_sign;
    logic [ExpW-1:0] exp;
    logic [SumW-1:0] larger;
    logic [SumW-1:0] smaller;
  } align_t;

  align_t align_d;
  align_t align_q;

  always_comb begin
    align_d.present         = a_present_i || b_present_i;
    align_d.special         = special;
    align_d.special_result  = special_result;
    align_d.special_invalid = special_invalid;
    align_d.rm              = rm_i;
    align_d.subtract        = a_class.sign != b_class.sign;
    align_d.sign            = larger[FpW-1];
    align_d.zero_sign       = (a_class.sign == b_class.sign) ? a_class.sign : (rm_i == RoundDown);
    align_d.exp             = larger_exp;
    align_d.larger          = larger_aligned;
    align_d.smaller         = smaller_aligned;
  end

  always_ff @(posedge clk_i) begin
    align_q <= align_d;
  end

  // --------------------------------------------------------------------------
  // Stage 2: add or subtract magnitudes, count leading zeros
  // --------------------------------------------------------------------------

  logic [  SumW-1:0] sum;
  logic [CountW-1:0] zeros;

  assign sum = align_q.subtract ? align_q.larger - align_q.smaller : align_q.larger + align_q.smaller;

  ncv_fpu_lzc #(
      .Width(WinW)
  ) u_lzc (
      .value_i(sum[WinW-1:0]),
      .count_o(zeros)
  );

  typedef struct packed {
    logic              present;
    logic              special;
    logic [FpW-1:0]    special_result;
    logic              special_invalid;
    logic [2:0]        rm;
    logic              sign;
    logic              zero_sign;
    logic [ExpW-1:0]   exp;
    logic [SumW-1:0]   magnitude;
    logic [CountW-1:0] zeros;
  } sum_t;

  sum_t sum_q;

  always_ff @(posedge clk_i) begin
    sum_q.present         <= align_q.present;
    sum_q.special         <= align_q.special;
    sum_q.special_result  <= align_q.special_result;
    sum_q.special_invalid <= align_q.special_invalid;
    sum_q.rm              <= align_q.rm;
    sum_q.sign            <= align_q.sign;
    sum_q.zero_sign       <= align_q.zero_sign;
    sum_q.exp             <= align_q.exp;
    sum_q.magnitude       <= sum;
    sum_q.zeros           <= zeros;
  end

  // --------------------------------------------------------------------------
  // Stage 3: normalize and round
  // --------------------------------------------------------------------------

  logic        [  WinW-1:0] normalized;
  logic signed [ SExpW-1:0] norm_exp;
  logic        [CountW-1:0] norm_shift;
  logic                     exact_zero;
  logic                     round_special;
  logic        [   FpW-1:0] round_special_result;

  // The shift stops at the minimum exponent, so a smaller result stays
  // subnormal
  always_comb begin
    if (SExpW'(sum_q.zeros) > SExpW'(sum_q.exp) - SExpW'(1)) begin
      norm_shift = CountW'(sum_q.exp - ExpW'(1));
    end else begin
      norm_shift = sum_q.zeros;
    end
  end

  always_comb begin
    if (sum_q.magnitude[SumW-1]) begin
      normalized = {sum_q.magnitude[SumW-1:2], sum_q.magnitude[1] | sum_q.magnitude[0]};
      norm_exp   = SExpW'(sum_q.exp) + SExpW'(1);
    end else begin
      normalized = sum_q.magnitude[WinW-1:0] << norm_shift;
      norm_exp   = SExpW'(sum_q.exp) - SExpW'(norm_shift);
    end
  end

  assign exact_zero = (sum_q.magnitude == '0);
  assign round_special = sum_q.special || exact_zero;
  assign round_special_result = sum_q.special ? sum_q.special_result :
                                                {sum_q.zero_sign, (FpW - 1)'(0)};

  ncv_fpu_fma_round #(
      .ExpW(ExpW),
      .ManW(ManW),
      .WinW(WinW)
  ) u_round (
      .normalized_i     (normalized),
      .exp_i            (norm_exp),
      .sign_i           (sum_q.sign),
      .rm_i             (sum_q.rm),
      .special_i        (round_special),
      .special_result_i (round_special_result),
      .special_invalid_i(sum_q.special && sum_q.special_invalid),
      .result_o         (result_o),
      .flags_o          (flags_o)
  );

  assign present_o = sum_q.present;

endmodule
