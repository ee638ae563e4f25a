// ============================================================================
// tb_fpu_misc.sv
// Test wrapper of the FP misc and conversion pipes
// ============================================================================

module tb_fpu_misc
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        misc_enable_i,
    input  logic        misc_valid_i,
    input  logic [ 4:0] misc_code_i,
    input  logic        misc_dual_i,
    input  logic [ 2:0] misc_rm_i,
    input  logic [63:0] misc_a_i,
    input  logic [63:0] misc_b_i,
    input  logic [ 1:0] misc_select_i,
    output logic        misc_valid_o,
    output logic [63:0] misc_result_o,
    output logic [ 1:0] misc_mask_o,
    output logic [ 9:0] misc_flags_o,

    input  logic        cvt_enable_i,
    input  logic        cvt_valid_i,
    input  logic [ 4:0] cvt_code_i,
    input  logic [ 1:0] cvt_sew_i,
    input  logic [ 2:0] cvt_rm_i,
    input  logic [63:0] cvt_a_i,
    output logic        cvt_valid_o,
    output logic [63:0] cvt_result_o,
    output logic [ 9:0] cvt_flags_o
);

  // Operation codes in the order of the op tables in tb_fpu_misc.cpp
  fpu_op_e misc_op;
  fpu_op_e cvt_op;

  always_comb begin
    case (misc_code_i)
      5'd0: misc_op = FpuMin;
      5'd1: misc_op = FpuMax;
      5'd2: misc_op = FpuSgnj;
      5'd3: misc_op = FpuSgnjn;
      5'd4: misc_op = FpuSgnjx;
      5'd5: misc_op = FpuMfeq;
      5'd6: misc_op = FpuMfne;
      5'd7: misc_op = FpuMflt;
      5'd8: misc_op = FpuMfle;
      5'd9: misc_op = FpuMfgt;
      5'd10: misc_op = FpuMfge;
      5'd11: misc_op = FpuClass;
      5'd12: misc_op = FpuMerge;
      5'd13: misc_op = FpuMv;
      5'd14: misc_op = FpuRec7;
      5'd15: misc_op = FpuRsqrt7;
      default: misc_op = FpuAdd;
    endcase
  end

  always_comb begin
    case (cvt_code_i)
      5'd0: cvt_op = FpuCvtXuF;
      5'd1: cvt_op = FpuCvtXF;
      5'd2: cvt_op = FpuCvtRtzXuF;
      5'd3: cvt_op = FpuCvtRtzXF;
      5'd4: cvt_op = FpuCvtFXu;
      5'd5: cvt_op = FpuCvtFX;
      5'd6: cvt_op = FpuWcvtXuF;
      5'd7: cvt_op = FpuWcvtXF;
      5'd8: cvt_op = FpuWcvtRtzXuF;
      5'd9: cvt_op = FpuWcvtRtzXF;
      5'd10: cvt_op = FpuWcvtFXu;
      5'd11: cvt_op = FpuWcvtFX;
      5'd12: cvt_op = FpuWcvtFF;
      5'd13: cvt_op = FpuNcvtXuF;
      5'd14: cvt_op = FpuNcvtXF;
      5'd15: cvt_op = FpuNcvtRtzXuF;
      5'd16: cvt_op = FpuNcvtRtzXF;
      5'd17: cvt_op = FpuNcvtFXu;
      5'd18: cvt_op = FpuNcvtFX;
      5'd19: cvt_op = FpuNcvtFF;
      5'd20: cvt_op = FpuNcvtRodFF;
      default: cvt_op = FpuAdd;
    endcase
  end

  logic [1:0][4:0] misc_flags;
  logic [1:0][4:0] cvt_flags;

  ncv_fpu_misc u_misc (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(misc_enable_i),
      .valid_i (misc_valid_i),
      .op_i    (misc_op),
      .dual_i  (misc_dual_i),
      .rm_i    (misc_rm_i),
      .a_i     (misc_a_i),
      .b_i     (misc_b_i),
      .select_i(misc_select_i),
      .valid_o (misc_valid_o),
      .result_o(misc_result_o),
      .mask_o  (misc_mask_o),
      .flags_o (misc_flags)
  );

  ncv_fpu_cvt u_cvt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cvt_enable_i),
      .valid_i (cvt_valid_i),
      .op_i    (cvt_op),
      .sew_i   (eew_e'(cvt_sew_i)),
      .rm_i    (cvt_rm_i),
      .a_i     (cvt_a_i),
      .valid_o (cvt_valid_o),
      .result_o(cvt_result_o),
      .flags_o (cvt_flags)
  );

  assign misc_flags_o = misc_flags;
  assign cvt_flags_o  = cvt_flags;

endmodule
