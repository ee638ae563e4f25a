// ============================================================================
// ncv_perm_fadd_beat.sv
// Lane-wide FP64 or dual FP32 adders
// ============================================================================

module ncv_perm_fadd_beat
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input  logic                          clk_i,
    input  logic                          fp64_i,
    input  fadd_op_e                      op_i,
    input  logic     [               2:0] rm_i,
    input  logic     [Lanes*LaneBits-1:0] a_i,
    input  logic     [       2*Lanes-1:0] a_present_i,
    input  logic     [Lanes*LaneBits-1:0] b_i,
    input  logic     [       2*Lanes-1:0] b_present_i,
    output logic     [Lanes*LaneBits-1:0] result_o,
    output logic     [       2*Lanes-1:0] present_o,
    output fflags_t                       flags_o
);

  logic    [Lanes-1:0][63:0]       double_result;
  logic    [Lanes-1:0]             double_present;
  fflags_t [Lanes-1:0]             double_flags;
  logic    [Lanes-1:0][ 1:0][31:0] single_result;
  logic    [Lanes-1:0][ 1:0]       single_present;
  fflags_t [Lanes-1:0][ 1:0]       single_flags;

  // Each format's adders see present operands only in their own mode, so the
  // idle format raises no flag
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ncv_perm_fadd #(
        .ExpW(11),
        .ManW(52)
    ) u_double (
        .clk_i      (clk_i),
        .op_i       (op_i),
        .rm_i       (rm_i),
        .a_i        (a_i[64*lane+:64]),
        .a_present_i(fp64_i && a_present_i[2*lane]),
        .b_i        (b_i[64*lane+:64]),
        .b_present_i(fp64_i && b_present_i[2*lane]),
        .result_o   (double_result[lane]),
        .present_o  (double_present[lane]),
        .flags_o    (double_flags[lane])
    );

    for (genvar half = 0; half < 2; half++) begin : g_half
      ncv_perm_fadd #(
          .ExpW(8),
          .ManW(23)
      ) u_single (
          .clk_i      (clk_i),
          .op_i       (op_i),
          .rm_i       (rm_i),
          .a_i        (a_i[64*lane+32*half+:32]),
          .a_present_i(!fp64_i && a_present_i[2*lane+half]),
          .b_i        (b_i[64*lane+32*half+:32]),
          .b_present_i(!fp64_i && b_present_i[2*lane+half]),
          .result_o   (single_result[lane][half]),
          .present_o  (single_present[lane][half]),
          .flags_o    (single_flags[lane][half])
      );
    end
  end

  // Format of the operation in flight, two cycles after issue
  logic [1:0] fp64_pipe_q;

  always_ff @(posedge clk_i) begin
    fp64_pipe_q <= {fp64_pipe_q[0], fp64_i};
  end

  always_comb begin
    flags_o = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (fp64_pipe_q[1]) begin
        result_o[64*lane+:64] = double_result[lane];
        present_o[2*lane+:2]  = {2{double_present[lane]}};
        flags_o               = flags_o | double_flags[lane];
      end else begin
        result_o[64*lane+:64] = {single_result[lane][1], single_result[lane][0]};
        present_o[2*lane+:2]  = single_present[lane];
        flags_o               = flags_o | single_flags[lane][0] | single_flags[lane][1];
      end
    end
  end

endmodule
