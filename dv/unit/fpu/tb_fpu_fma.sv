// ============================================================================
// tb_fpu_fma.sv
// Testbench top for the lane FMA unit test
// ============================================================================

module tb_fpu_fma (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enable_i,
    input  logic             valid_i,
    input  logic             dual_i,
    input  logic [ 2:0]      rm_i,
    input  logic             negate_product_i,
    input  logic             negate_addend_i,
    input  logic [63:0]      a_i,
    input  logic [63:0]      b_i,
    input  logic [63:0]      c_i,
    output logic             valid_o,
    output logic [63:0]      result_o,
    output logic [ 1:0][4:0] flags_o
);

  ncv_fpu_fma u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .enable_i        (enable_i),
      .valid_i         (valid_i),
      .dual_i          (dual_i),
      .rm_i            (rm_i),
      .negate_product_i(negate_product_i),
      .negate_addend_i (negate_addend_i),
      .a_i             (a_i),
      .b_i             (b_i),
      .c_i             (c_i),
      .valid_o         (valid_o),
      .result_o        (result_o),
      .flags_o         (flags_o)
  );

endmodule
