// ============================================================================
// ncv_fpu_misc_elem.sv
// Compare, sign, class, select and estimates of one element
// ============================================================================

module ncv_fpu_misc_elem
  import ncv_pkg::*;
  import ncv_fpu_cvt_pkg::*;
#(
    parameter int unsigned ExpW  = 11,
    parameter int unsigned ManW  = 52,
    // Derived
    parameter int unsigned Width = 1 + ExpW + ManW
) (
    input logic clk_i,

    // The output registers load when set
    input logic load_i,

    input fpu_op_e             op_i,
    input logic    [      2:0] rm_i,
    input logic    [Width-1:0] a_i,
    input logic    [Width-1:0] b_i,
    input logic                select_i,

    output logic [Width-1:0] result_o,
    output logic             mask_o,
    output logic [      4:0] flags_o
);

  localparam int unsigned ExpSW = ExpW + 3;
  localparam int unsigned ZerosW = $clog2(ManW + 1);

  typedef logic signed [ExpSW-1:0] exp_t;

  localparam exp_t Bias = exp_t'((1 << (ExpW - 1)) - 1);
  localparam exp_t RecOffset = exp_t'(2) * Bias - exp_t'(1);
  localparam exp_t RsqrtOffset = exp_t'(3) * Bias - exp_t'(1);
  localparam logic [Width-1:0] CanonicalNan = {1'b0, {ExpW{1'b1}}, 1'b1, (ManW - 1)'(0)};
  localparam logic [Width-1:0] Infinity = {1'b0, {ExpW{1'b1}}, ManW'(0)};
  localparam logic [Width-1:0] LargestFinite = {1'b0, {(ExpW - 1) {1'b1}}, 1'b0, {ManW{1'b1}}};

  // --------------------------------------------------------------------------
  // Classify, compare magnitudes, normalize
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic sign;
    logic nan;
    logic snan;
    logic infinite;
    logic zero;
    logic subnormal;
  } class_t;

  function automatic class_t classify(logic [Width-1:0] value);
    logic   [ExpW-1:0] exponent;
    logic   [ManW-1:0] mantissa;
    class_t            kind;
    exponent       = value[Width-2-:ExpW];
    mantissa       = value[ManW-1:0];
    kind.sign      = value[Width-1];
    kind.nan       = (exponent == '1) && (mantissa != '0);
    kind.snan      = kind.nan && !mantissa[ManW-1];
    kind.infinite  = (exponent == '1) && (mantissa == '0);
    kind.zero      = (exponent == '0) && (mantissa == '0);
    kind.subnormal = (exponent == '0) && (mantissa != '0);
    return kind;
  endfunction

  class_t a_class;
  class_t b_class;

  assign a_class = classify(a_i);
  assign b_class = classify(b_i);

  // Estimate operand: a subnormal moves its leading one out of the field
  logic [  ExpW-1:0] a_exp;
  logic [  ManW-1:0] a_man;
  logic [ZerosW-1:0] zeros;
  logic [  ManW-1:0] norm_man;
  exp_t              norm_exp;

  assign a_exp = a_i[Width-2-:ExpW];
  assign a_man = a_i[ManW-1:0];

  ncv_fpu_lzc #(
      .Width(ManW)
  ) u_lzc (
      .value_i(a_man),
      .count_o(zeros)
  );

  assign norm_man = a_class.subnormal ? a_man << (zeros + 1'b1) : a_man;
  assign norm_exp = a_class.subnormal ? -exp_t'(zeros) : exp_t'(a_exp);

  logic       magnitude_less;
  logic       magnitude_equal;
  logic [6:0] norm_top;

  assign magnitude_less = a_i[Width-2:0] < b_i[Width-2:0];
  assign magnitude_equal = a_i[Width-2:0] == b_i[Width-2:0];
  assign norm_top = norm_man[ManW-1-:7];

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  // Compares
  logic ordered;
  logic equal;
  logic less;
  logic any_snan;
  logic any_nan;

  assign ordered = !a_class.nan && !b_class.nan;
  assign any_snan = a_class.snan || b_class.snan;
  assign any_nan = !ordered;
  assign equal    = ordered && ((a_class.zero && b_class.zero) ||
                               (magnitude_equal && (a_class.sign == b_class.sign)));

  always_comb begin
    if (a_class.sign != b_class.sign) begin
      less = ordered && !equal && a_class.sign;
    end else if (a_class.sign) begin
      less = ordered && !magnitude_less && !magnitude_equal;
    end else begin
      less = ordered && magnitude_less;
    end
  end

  // minimumNumber and maximumNumber order -0 below +0
  logic             a_first;
  logic [Width-1:0] min_max;

  assign a_first = (a_class.sign != b_class.sign) ? a_class.sign :
                   (a_class.sign ? !magnitude_less : magnitude_less);

  always_comb begin
    if (a_class.nan && b_class.nan) begin
      min_max = CanonicalNan;
    end else if (a_class.nan) begin
      min_max = b_i;
    end else if (b_class.nan) begin
      min_max = a_i;
    end else begin
      min_max = (a_first == (op_i == FpuMin)) ? a_i : b_i;
    end
  end

  // Class bits
  logic [9:0] class_bits;
  logic       a_normal;

  assign a_normal = !a_class.nan && !a_class.infinite && !a_class.zero && !a_class.subnormal;
  assign class_bits = {
    a_class.nan && !a_class.snan,
    a_class.snan,
    !a_class.sign && a_class.infinite,
    !a_class.sign && a_normal,
    !a_class.sign && a_class.subnormal,
    !a_class.sign && a_class.zero,
    a_class.sign && a_class.zero,
    a_class.sign && a_class.subnormal,
    a_class.sign && a_normal,
    a_class.sign && a_class.infinite
  };

  // Reciprocal estimate
  logic [      6:0] rec_sig;
  exp_t             rec_exp;
  logic [Width-1:0] rec_result;
  logic [      4:0] rec_flags;

  ncv_fpu_misc_rec7 u_rec7 (
      .index_i(norm_top),
      .value_o(rec_sig)
  );

  assign rec_exp = RecOffset - norm_exp;

  always_comb begin
    rec_flags = '0;
    if (a_class.nan) begin
      rec_result = CanonicalNan;
      rec_flags[FlagNv] = a_class.snan;
    end else if (a_class.infinite) begin
      rec_result = {a_class.sign, (Width - 1)'(0)};
    end else if (a_class.zero) begin
      rec_result = Infinity | {a_class.sign, (Width - 1)'(0)};
      rec_flags[FlagDz] = 1'b1;
    end else if (rec_exp > exp_t'(2) * Bias) begin
      rec_result = (overflow_to_inf(rm_i, a_class.sign) ? Infinity : LargestFinite) |
          {a_class.sign, (Width - 1)'(0)};
      rec_flags[FlagOf] = 1'b1;
      rec_flags[FlagNx] = 1'b1;
    end else if (rec_exp < exp_t'(1)) begin
      // Subnormal output: the hidden one moves into the fraction
      rec_result = {
        a_class.sign, ExpW'(0), ManW'({1'b1, rec_sig, (ManW - 7)'(0)} >> (rec_exp == '0 ? 1 : 2))
      };
    end else begin
      rec_result = {a_class.sign, rec_exp[ExpW-1:0], rec_sig, (ManW - 7)'(0)};
    end
  end

  // Reciprocal square-root estimate
  logic [      6:0] rsqrt_sig;
  exp_t             rsqrt_sum;
  logic [Width-1:0] rsqrt_result;
  logic [      4:0] rsqrt_flags;

  ncv_fpu_misc_rsqrt7 u_rsqrt7 (
      .index_i({norm_exp[0], norm_top[6:1]}),
      .value_o(rsqrt_sig)
  );

  assign rsqrt_sum = RsqrtOffset - norm_exp;

  always_comb begin
    rsqrt_flags = '0;
    if (a_class.nan) begin
      rsqrt_result = CanonicalNan;
      rsqrt_flags[FlagNv] = a_class.snan;
    end else if (a_class.zero) begin
      rsqrt_result = Infinity | {a_class.sign, (Width - 1)'(0)};
      rsqrt_flags[FlagDz] = 1'b1;
    end else if (a_class.sign) begin
      rsqrt_result = CanonicalNan;
      rsqrt_flags[FlagNv] = 1'b1;
    end else if (a_class.infinite) begin
      rsqrt_result = '0;
    end else begin
      rsqrt_result = {1'b0, rsqrt_sum[ExpW:1], rsqrt_sig, (ManW - 7)'(0)};
    end
  end

  // Operation select
  logic [Width-1:0] result;
  logic             mask;
  logic [      4:0] flags;

  always_comb begin
    result = '0;
    mask   = 1'b0;
    flags  = '0;
    case (op_i)
      FpuMin, FpuMax: begin
        result = min_max;
        flags[FlagNv] = any_snan;
      end
      FpuSgnj:   result = {b_i[Width-1], a_i[Width-2:0]};
      FpuSgnjn:  result = {!b_i[Width-1], a_i[Width-2:0]};
      FpuSgnjx:  result = {a_i[Width-1] ^ b_i[Width-1], a_i[Width-2:0]};
      FpuMfeq:   {mask, flags[FlagNv]} = {equal, any_snan};
      FpuMfne:   {mask, flags[FlagNv]} = {!equal, any_snan};
      FpuMflt:   {mask, flags[FlagNv]} = {less, any_nan};
      FpuMfle:   {mask, flags[FlagNv]} = {less || equal, any_nan};
      FpuMfgt:   {mask, flags[FlagNv]} = {ordered && !less && !equal, any_nan};
      FpuMfge:   {mask, flags[FlagNv]} = {ordered && !less, any_nan};
      FpuClass:  result = Width'(class_bits);
      FpuMerge:  result = select_i ? b_i : a_i;
      FpuMv:     result = b_i;
      FpuRec7:   {result, flags} = {rec_result, rec_flags};
      FpuRsqrt7: {result, flags} = {rsqrt_result, rsqrt_flags};
      default:   ;
    endcase
  end

  // Output registers
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      result_o <= result;
      mask_o   <= mask;
      flags_o  <= flags;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{rsqrt_sum[ExpSW-1:ExpW+1], rsqrt_sum[0], rec_exp[ExpSW-1:ExpW],
                           norm_man[ManW-8:0], b_class.infinite, b_class.subnormal};

endmodule
