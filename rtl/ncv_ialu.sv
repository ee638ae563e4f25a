// ============================================================================
// ncv_ialu.sv
// Integer, fixed-point, multiply and divide pipes
// ============================================================================

module ncv_ialu
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Operand streams
    input  logic       alu_beat_valid_i,
    output logic       alu_beat_ready_o,
    input  opnd_beat_t alu_beat_i,
    input  logic       mul_beat_valid_i,
    output logic       mul_beat_ready_o,
    input  opnd_beat_t mul_beat_i,

    // VRF write ports
    output logic        alu_wr_valid_o,
    input  logic        alu_wr_ready_i,
    output vrf_wr_req_t alu_wr_o,
    output logic        mul_wr_valid_o,
    input  logic        mul_wr_ready_i,
    output vrf_wr_req_t mul_wr_o,

    // Status to the ROB
    output logic    alu_status_valid_o,
    output status_t alu_status_o,
    output logic    mul_status_valid_o,
    output status_t mul_status_o,

    input flush_t flush_i
);

  // A unit of fewer lanes folds each beat over its lanes
  ncv_ialu_alu_pipe #(
      .Lanes(Cfg.lanes)
  ) u_alu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (alu_beat_valid_i),
      .beat_ready_o  (alu_beat_ready_o),
      .beat_i        (alu_beat_i),
      .wr_valid_o    (alu_wr_valid_o),
      .wr_ready_i    (alu_wr_ready_i),
      .wr_o          (alu_wr_o),
      .status_valid_o(alu_status_valid_o),
      .status_o      (alu_status_o),
      .flush_i       (flush_i)
  );

  ncv_ialu_mul_pipe #(
      .Lanes(Cfg.lanes)
  ) u_mul (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (mul_beat_valid_i),
      .beat_ready_o  (mul_beat_ready_o),
      .beat_i        (mul_beat_i),
      .wr_valid_o    (mul_wr_valid_o),
      .wr_ready_i    (mul_wr_ready_i),
      .wr_o          (mul_wr_o),
      .status_valid_o(mul_status_valid_o),
      .status_o      (mul_status_o),
      .flush_i       (flush_i)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg.lanes inside {1, 2, NumLanes} && Cfg.elen == 64)
    else $fatal(1, "ncv_ialu is built for one, two or four 64-bit lanes");
  end
`endif

endmodule
