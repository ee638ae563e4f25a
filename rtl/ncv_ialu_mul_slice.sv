// ============================================================================
// ncv_ialu_mul_slice.sv
// Operand select and multiply lane of one lane
// ============================================================================

// Kept as a module of its own through synthesis, so that ABC maps one lane
// and the four lanes share the netlist. The operand select stays inside,
// because a module boundary on the path from the beat port to the second
// stage would leave that path to area recovery. The pipe hands each slice
// the pieces of its own lane (lane_sources), which is wiring only, so the
// slice takes no lane parameter.
(* keep_hierarchy *)
module ncv_ialu_mul_slice
  import ncv_pkg::*;
  import ncv_ialu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    // Beat fields, and the operands handed on to the divider
    input  op_t              op_i,
    input  eew_e             sew_i,
    input  logic       [1:0] vxrm_i,
    input  logic             use_scalar_i,
    input  xlen_t            scalar_i,
    input  logic       [2:0] egrp_i,
    input  beat_t            vs1_sources_i,
    input  beat_t            vs2_sources_i,
    input  lane_word_t       vd_i,
    output lane_word_t       a_o,
    output lane_word_t       b_o,

    output lane_word_t  result_o,
    output lane_flags_t saturate_o
);

  // The divide half of the decode serves the pipe only
  /* verilator lint_off UNUSEDSIGNAL */
  mul_decode_t decode;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_word_t  addend;

  assign decode = mul_decode(op_i, sew_i, vxrm_i);

  // a is vs2 (vd for vmadd and vnmsub), b is vs1 or the scalar
  always_comb begin
    if (decode.vd_multiplicand) begin
      a_o    = vd_i;
      addend = vs2_sources_i[63:0];
    end else begin
      a_o    = lane_source_select(vs2_sources_i, decode.src_factor, egrp_i);
      addend = vd_i;
    end
    if (use_scalar_i) b_o = replicate(scalar_i, sew_i);
    else b_o = lane_source_select(vs1_sources_i, decode.src_factor, egrp_i);
  end

  ncv_ialu_mul_lane u_lane (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .enable_i  (enable_i),
      .ctrl_i    (decode.mul),
      .a_i       (a_o),
      .b_i       (b_o),
      .addend_i  (addend),
      .result_o  (result_o),
      .saturate_o(saturate_o)
  );

endmodule
