// ============================================================================
// ncv_fpu_fma_path.sv
// FMA align, add, normalize and round pipe for one format
// ============================================================================

module ncv_fpu_fma_path #(
    parameter int unsigned ExpW      = 11,
    parameter int unsigned ManW      = 52,
    parameter int unsigned NumStages = 5,
    // Derived
    parameter int unsigned FpW       = 1 + ExpW + ManW,
    parameter int unsigned Prec      = ManW + 1
) (
    input logic                 clk_i,
    // load_i[k] captures the results of stage k + 1
    input logic [NumStages-1:0] load_i,

    // Stage 1
    input  logic [ FpW-1:0] a_i,
    input  logic [ FpW-1:0] b_i,
    input  logic [ FpW-1:0] c_i,
    input  logic            negate_product_i,
    input  logic            negate_addend_i,
    input  logic [     2:0] rm_i,
    output logic [Prec-1:0] a_sig_o,
    output logic [Prec-1:0] b_sig_o,

    // Stage 3
    input logic [2*Prec-1:0] product_i,

    // Output register
    output logic [FpW-1:0] result_o,
    output logic [    4:0] flags_o
);

  localparam int unsigned WinW = 3 * Prec + 5;
  localparam int unsigned SExpW = ExpW + 3;
  localparam int unsigned ShiftW = $clog2(WinW + 1);

  // Operation state carried from stage to stage
  typedef struct packed {
    logic           sign;
    logic [2:0]     rm;
    logic           special;
    logic [FpW-1:0] special_result;
    logic           special_invalid;
  } carry_t;

  // --------------------------------------------------------------------------
  // Stage 1: unpack and alignment distance
  // --------------------------------------------------------------------------

  logic                     align_sign_addend;
  logic                     align_subtract;
  logic        [  Prec-1:0] align_c_sig;
  logic        [ShiftW-1:0] align_shift;
  logic signed [ SExpW-1:0] align_exp_top;
  carry_t                   align_carry;

  ncv_fpu_fma_align #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_align (
      .a_i              (a_i),
      .b_i              (b_i),
      .c_i              (c_i),
      .negate_product_i (negate_product_i),
      .negate_addend_i  (negate_addend_i),
      .a_sig_o          (a_sig_o),
      .b_sig_o          (b_sig_o),
      .sign_product_o   (align_carry.sign),
      .sign_addend_o    (align_sign_addend),
      .subtract_o       (align_subtract),
      .c_sig_o          (align_c_sig),
      .shift_o          (align_shift),
      .exp_top_o        (align_exp_top),
      .special_o        (align_carry.special),
      .special_result_o (align_carry.special_result),
      .special_invalid_o(align_carry.special_invalid)
  );

  assign align_carry.rm = rm_i;

  logic                     s1_sign_addend_q;
  logic                     s1_subtract_q;
  logic        [  Prec-1:0] s1_c_sig_q;
  logic        [ShiftW-1:0] s1_shift_q;
  logic signed [ SExpW-1:0] s1_exp_top_q;
  carry_t                   s1_carry_q;

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      s1_sign_addend_q <= align_sign_addend;
      s1_subtract_q    <= align_subtract;
      s1_c_sig_q       <= align_c_sig;
      s1_shift_q       <= align_shift;
      s1_exp_top_q     <= align_exp_top;
      s1_carry_q       <= align_carry;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: addend shift
  // --------------------------------------------------------------------------

  logic [WinW-1:0] shift_addend;

  ncv_fpu_fma_shift #(
      .ManW(ManW)
  ) u_shift (
      .sig_i   (s1_c_sig_q),
      .shift_i (s1_shift_q),
      .addend_o(shift_addend)
  );

  logic                    s2_sign_addend_q;
  logic                    s2_subtract_q;
  logic        [ WinW-1:0] s2_addend_q;
  logic signed [SExpW-1:0] s2_exp_top_q;
  carry_t                  s2_carry_q;

  always_ff @(posedge clk_i) begin
    if (load_i[1]) begin
      s2_sign_addend_q <= s1_sign_addend_q;
      s2_subtract_q    <= s1_subtract_q;
      s2_addend_q      <= shift_addend;
      s2_exp_top_q     <= s1_exp_top_q;
      s2_carry_q       <= s1_carry_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3: add
  // --------------------------------------------------------------------------

  logic   [WinW-1:0] add_magnitude;
  carry_t            add_carry;

  ncv_fpu_fma_add #(
      .ManW(ManW)
  ) u_add (
      .product_i     (product_i),
      .addend_i      (s2_addend_q),
      .sign_product_i(s2_carry_q.sign),
      .sign_addend_i (s2_sign_addend_q),
      .subtract_i    (s2_subtract_q),
      .rm_i          (s2_carry_q.rm),
      .magnitude_o   (add_magnitude),
      .sign_o        (add_carry.sign)
  );

  assign add_carry.rm              = s2_carry_q.rm;
  assign add_carry.special         = s2_carry_q.special;
  assign add_carry.special_result  = s2_carry_q.special_result;
  assign add_carry.special_invalid = s2_carry_q.special_invalid;

  logic        [ WinW-1:0] s3_magnitude_q;
  logic signed [SExpW-1:0] s3_exp_top_q;
  carry_t                  s3_carry_q;

  always_ff @(posedge clk_i) begin
    if (load_i[2]) begin
      s3_magnitude_q <= add_magnitude;
      s3_exp_top_q   <= s2_exp_top_q;
      s3_carry_q     <= add_carry;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 4: normalize
  // --------------------------------------------------------------------------

  logic        [ WinW-1:0] norm_value;
  logic signed [SExpW-1:0] norm_exp;

  ncv_fpu_fma_norm #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_norm (
      .magnitude_i (s3_magnitude_q),
      .exp_top_i   (s3_exp_top_q),
      .normalized_o(norm_value),
      .exp_o       (norm_exp)
  );

  logic        [ WinW-1:0] s4_normalized_q;
  logic signed [SExpW-1:0] s4_exp_q;
  carry_t                  s4_carry_q;

  always_ff @(posedge clk_i) begin
    if (load_i[3]) begin
      s4_normalized_q <= norm_value;
      s4_exp_q        <= norm_exp;
      s4_carry_q      <= s3_carry_q;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: round
  // --------------------------------------------------------------------------

  logic [FpW-1:0] round_result;
  logic [    4:0] round_flags;

  ncv_fpu_fma_round #(
      .ExpW(ExpW),
      .ManW(ManW)
  ) u_round (
      .normalized_i     (s4_normalized_q),
      .exp_i            (s4_exp_q),
      .sign_i           (s4_carry_q.sign),
      .rm_i             (s4_carry_q.rm),
      .special_i        (s4_carry_q.special),
      .special_result_i (s4_carry_q.special_result),
      .special_invalid_i(s4_carry_q.special_invalid),
      .result_o         (round_result),
      .flags_o          (round_flags)
  );

  always_ff @(posedge clk_i) begin
    if (load_i[4]) begin
      result_o <= round_result;
      flags_o  <= round_flags;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The register layout above is written for exactly five stages
  if (NumStages != 5) begin : g_stage_check
    $error("ncv_fpu_fma_path: NumStages must be 5");
  end

endmodule
