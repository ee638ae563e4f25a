// ============================================================================
// ncv_fpu_misc.sv
// Lane compare, sign, class, select and estimate pipe
// ============================================================================

// Kept whole through synthesis, like the lane FMA
(* keep_hierarchy *)
module ncv_fpu_misc
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Every stage advances when enable_i is high and holds otherwise
    input logic enable_i,

    input logic           valid_i,
    input fpu_op_e        op_i,
    input logic           dual_i,
    input logic    [ 2:0] rm_i,
    // vs2 elements
    input logic    [63:0] a_i,
    // vs1 elements, or the scalar in each element
    input logic    [63:0] b_i,
    // vfmerge takes b where the element bit is set
    input logic    [ 1:0] select_i,

    output logic             valid_o,
    output logic [63:0]      result_o,
    // Compare results, index 0 is the FP64 or the low FP32
    output logic [ 1:0]      mask_o,
    output logic [ 1:0][4:0] flags_o
);

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  logic valid_q;
  logic dual_q;
  logic load;

  assign load = enable_i && valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (enable_i) begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      dual_q <= dual_i;
    end
  end

  assign valid_o = valid_q;

  // --------------------------------------------------------------------------
  // Elements
  // --------------------------------------------------------------------------

  logic [63:0] double_result;
  logic        double_mask;
  logic [ 4:0] double_flags;
  logic [31:0] low_result;
  logic        low_mask;
  logic [ 4:0] low_flags;
  logic [31:0] high_result;
  logic        high_mask;
  logic [ 4:0] high_flags;

  ncv_fpu_misc_elem #(
      .ExpW(11),
      .ManW(52)
  ) u_double (
      .clk_i   (clk_i),
      .load_i  (load && !dual_i),
      .op_i    (op_i),
      .rm_i    (rm_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .select_i(select_i[0]),
      .result_o(double_result),
      .mask_o  (double_mask),
      .flags_o (double_flags)
  );

  ncv_fpu_misc_elem #(
      .ExpW(8),
      .ManW(23)
  ) u_low (
      .clk_i   (clk_i),
      .load_i  (load && dual_i),
      .op_i    (op_i),
      .rm_i    (rm_i),
      .a_i     (a_i[31:0]),
      .b_i     (b_i[31:0]),
      .select_i(select_i[0]),
      .result_o(low_result),
      .mask_o  (low_mask),
      .flags_o (low_flags)
  );

  ncv_fpu_misc_elem #(
      .ExpW(8),
      .ManW(23)
  ) u_high (
      .clk_i   (clk_i),
      .load_i  (load && dual_i),
      .op_i    (op_i),
      .rm_i    (rm_i),
      .a_i     (a_i[63:32]),
      .b_i     (b_i[63:32]),
      .select_i(select_i[1]),
      .result_o(high_result),
      .mask_o  (high_mask),
      .flags_o (high_flags)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------

  always_comb begin
    if (dual_q) begin
      result_o = {high_result, low_result};
      mask_o   = {high_mask, low_mask};
      flags_o  = {high_flags, low_flags};
    end else begin
      result_o = double_result;
      mask_o   = {1'b0, double_mask};
      flags_o  = {5'b0, double_flags};
    end
  end

`ifndef SYNTHESIS
  a_supported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> op_i inside {
    FpuMin, FpuMax, FpuSgnj, FpuSgnjn, FpuSgnjx, FpuMfeq, FpuMfne, FpuMflt, FpuMfle, FpuMfgt,
    FpuMfge, FpuClass, FpuMerge, FpuMv, FpuRec7, FpuRsqrt7
  });

  // The output holds while the pipe is stalled
  a_hold_on_stall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_i |=> $stable(
      {valid_o, result_o, mask_o, flags_o}
  ));

  a_known_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(valid_o));

  a_known_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> !$isunknown(
      {result_o, mask_o, flags_o}
  ));
`endif

endmodule
