// ============================================================================
// ncv_fpu_fma.sv
// Lane FMA, one FP64 or two FP32 per cycle
// ============================================================================

// Kept whole through synthesis, so that ABC maps each lane FMA on its own
(* keep_hierarchy *)
module ncv_fpu_fma (
    input logic clk_i,
    input logic rst_ni,

    // Every stage advances when enable_i is high and holds otherwise
    input logic enable_i,

    input logic        valid_i,
    input logic        dual_i,
    input logic [ 2:0] rm_i,
    input logic        negate_product_i,
    input logic        negate_addend_i,
    input logic [63:0] a_i,
    input logic [63:0] b_i,
    input logic [63:0] c_i,

    output logic             valid_o,
    output logic [63:0]      result_o,
    // Index 0 is the FP64 or the low FP32, index 1 the high FP32
    output logic [ 1:0][4:0] flags_o
);

  localparam int unsigned NumStages = 5;
  localparam int unsigned Prec64 = 53;
  localparam int unsigned Prec32 = 24;
  localparam int unsigned LowW = 24;
  localparam int unsigned HighW = Prec64 - LowW;

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  logic [NumStages-1:0] valid_q;
  logic [NumStages-1:0] dual_q;
  logic [NumStages-1:0] stage_in_valid;
  logic [NumStages-1:0] stage_in_dual;
  logic [NumStages-1:0] load;
  logic [NumStages-1:0] load_single;
  logic [NumStages-1:0] load_dual;

  assign stage_in_valid = {valid_q[NumStages-2:0], valid_i};
  assign stage_in_dual  = {dual_q[NumStages-2:0], dual_i};
  assign load           = {NumStages{enable_i}} & stage_in_valid;
  assign load_single    = load & ~stage_in_dual;
  assign load_dual      = load & stage_in_dual;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (enable_i) begin
      valid_q <= stage_in_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int stage = 0; stage < NumStages; stage++) begin
      if (load[stage]) begin
        dual_q[stage] <= stage_in_dual[stage];
      end
    end
  end

  assign valid_o = valid_q[NumStages-1];

  // --------------------------------------------------------------------------
  // Format paths
  // --------------------------------------------------------------------------

  logic [Prec64-1:0] double_a_sig, double_b_sig;
  logic [Prec32-1:0] low_a_sig, low_b_sig;
  logic [Prec32-1:0] high_a_sig, high_b_sig;
  logic [2*Prec64-1:0] double_product;
  logic [2*Prec32-1:0] low_product;
  logic [2*Prec32-1:0] high_product;
  logic [        63:0] double_result;
  logic [        31:0] low_result;
  logic [        31:0] high_result;
  logic [         4:0] double_flags;
  logic [         4:0] low_flags;
  logic [         4:0] high_flags;

  ncv_fpu_fma_path #(
      .ExpW(11),
      .ManW(52)
  ) u_double (
      .clk_i           (clk_i),
      .load_i          (load_single),
      .a_i             (a_i),
      .b_i             (b_i),
      .c_i             (c_i),
      .negate_product_i(negate_product_i),
      .negate_addend_i (negate_addend_i),
      .rm_i            (rm_i),
      .a_sig_o         (double_a_sig),
      .b_sig_o         (double_b_sig),
      .product_i       (double_product),
      .result_o        (double_result),
      .flags_o         (double_flags)
  );

  ncv_fpu_fma_path #(
      .ExpW(8),
      .ManW(23)
  ) u_low (
      .clk_i           (clk_i),
      .load_i          (load_dual),
      .a_i             (a_i[31:0]),
      .b_i             (b_i[31:0]),
      .c_i             (c_i[31:0]),
      .negate_product_i(negate_product_i),
      .negate_addend_i (negate_addend_i),
      .rm_i            (rm_i),
      .a_sig_o         (low_a_sig),
      .b_sig_o         (low_b_sig),
      .product_i       (low_product),
      .result_o        (low_result),
      .flags_o         (low_flags)
  );

  ncv_fpu_fma_path #(
      .ExpW(8),
      .ManW(23)
  ) u_high (
      .clk_i           (clk_i),
      .load_i          (load_dual),
      .a_i             (a_i[63:32]),
      .b_i             (b_i[63:32]),
      .c_i             (c_i[63:32]),
      .negate_product_i(negate_product_i),
      .negate_addend_i (negate_addend_i),
      .rm_i            (rm_i),
      .a_sig_o         (high_a_sig),
      .b_sig_o         (high_b_sig),
      .product_i       (high_product),
      .result_o        (high_result),
      .flags_o         (high_flags)
  );

  // --------------------------------------------------------------------------
  // Shared multiplier
  // --------------------------------------------------------------------------

  logic [Prec64-1:0] mul_a, mul_b;
  logic [2*HighW-1:0] high_high, high_high_q;
  logic [HighW+LowW-1:0] high_low, high_low_q;
  logic [HighW+LowW-1:0] low_high, low_high_q;
  logic [2*LowW-1:0] low_low, low_low_q;

  assign mul_a = dual_i ? {{(HighW - Prec32) {1'b0}}, high_a_sig, low_a_sig} : double_a_sig;
  assign mul_b = dual_i ? {{(HighW - Prec32) {1'b0}}, high_b_sig, low_b_sig} : double_b_sig;

  ncv_fpu_fma_mul #(
      .Prec(Prec64),
      .LowW(LowW)
  ) u_mul (
      .dual_i     (dual_i),
      .a_i        (mul_a),
      .b_i        (mul_b),
      .high_high_o(high_high),
      .high_low_o (high_low),
      .low_high_o (low_high),
      .low_low_o  (low_low)
  );

  logic [2*Prec64-1:0] product_q;
  logic [2*Prec64-1:0] product_sum;

  always_ff @(posedge clk_i) begin
    if (load[0]) begin
      high_high_q <= high_high;
      high_low_q  <= high_low;
      low_high_q  <= low_high;
      low_low_q   <= low_low;
    end
  end

  // Stage 2 sums the tiles for FP64 and passes the two FP32 products on
  assign product_sum = ({high_high_q, {(2 * LowW) {1'b0}}})
                     + ({{HighW{1'b0}}, high_low_q, {LowW{1'b0}}})
                     + ({{HighW{1'b0}}, low_high_q, {LowW{1'b0}}})
                     + ({{(2 * HighW) {1'b0}}, low_low_q});

  always_ff @(posedge clk_i) begin
    if (load[1]) begin
      if (dual_q[0]) begin
        product_q <= {{(2 * Prec64 - 4 * Prec32) {1'b0}}, high_high_q[2*Prec32-1:0], low_low_q};
      end else begin
        product_q <= product_sum;
      end
    end
  end

  assign double_product = product_q;
  assign low_product    = product_q[2*Prec32-1:0];
  assign high_product   = product_q[4*Prec32-1:2*Prec32];

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  logic dual_out;

  assign dual_out = dual_q[NumStages-1];
  assign result_o = dual_out ? {high_result, low_result} : double_result;
  assign flags_o  = dual_out ? {high_flags, low_flags} : {5'b00000, double_flags};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS

  a_known_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {result_o, flags_o}
  ));

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({enable_i, valid_i}));

  a_known_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enable_i && valid_i) |-> !$isunknown(
      {dual_i, rm_i, negate_product_i, negate_addend_i, a_i, b_i, c_i}
  ));
`endif

endmodule
