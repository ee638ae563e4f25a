// ============================================================================
// tb_fpu_divsqrt.sv
// Test wrapper of the FP divide and square-root lane
// ============================================================================

module tb_fpu_divsqrt
  import ncv_pkg::*;
#(
    parameter int unsigned StepsPerCycle = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic        valid_i,
    output logic        ready_o,
    input  logic [ 1:0] op_code_i,
    input  logic        dual_i,
    input  logic [ 2:0] rm_i,
    input  logic [63:0] a_i,
    input  logic [63:0] b_i,

    output logic        valid_o,
    input  logic        ready_i,
    output logic [63:0] result_o,
    output logic [ 9:0] flags_o
);

  // Codes in the order of kOps in tb_fpu_divsqrt.cpp
  fpu_op_e            op;
  logic    [1:0][4:0] flags;

  always_comb begin
    case (op_code_i)
      2'd0:    op = FpuDiv;
      2'd1:    op = FpuRdiv;
      default: op = FpuSqrt;
    endcase
  end

  ncv_fpu_divsqrt #(
      .StepsPerCycle(StepsPerCycle)
  ) u_divsqrt (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .abort_i (abort_i),
      .valid_i (valid_i),
      .ready_o (ready_o),
      .op_i    (op),
      .dual_i  (dual_i),
      .rm_i    (rm_i),
      .a_i     (a_i),
      .b_i     (b_i),
      .valid_o (valid_o),
      .ready_i (ready_i),
      .result_o(result_o),
      .flags_o (flags)
  );

  assign flags_o = flags;

endmodule
