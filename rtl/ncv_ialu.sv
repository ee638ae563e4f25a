// ============================================================================
// ncv_ialu.sv
// Integer, fixed-point, multiply and divide pipes
// ============================================================================

module ncv_ialu
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // Operand streams
  input  logic        alu_beat_valid_i,
  output logic        alu_beat_ready_o,
  input  opnd_beat_t  alu_beat_i,
  input  logic        mul_beat_valid_i,
  output logic        mul_beat_ready_o,
  input  opnd_beat_t  mul_beat_i,

  // VRF write ports
  output logic        alu_wr_valid_o,
  input  logic        alu_wr_ready_i,
  output vrf_wr_req_t alu_wr_o,
  output logic        mul_wr_valid_o,
  input  logic        mul_wr_ready_i,
  output vrf_wr_req_t mul_wr_o,

  // Status to the ROB
  output logic        alu_status_valid_o,
  output status_t     alu_status_o,
  output logic        mul_status_valid_o,
  output status_t     mul_status_o,

  input  flush_t      flush_i
);

endmodule
