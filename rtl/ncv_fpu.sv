// ============================================================================
// ncv_fpu.sv
// Floating-point FMA and miscellaneous pipes
// ============================================================================

module ncv_fpu
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // Operand stream
  input  logic        beat_valid_i,
  output logic        beat_ready_o,
  input  opnd_beat_t  beat_i,

  // VRF write port
  output logic        wr_valid_o,
  input  logic        wr_ready_i,
  output vrf_wr_req_t wr_o,

  // Status to the ROB
  output logic        status_valid_o,
  output status_t     status_o,

  input  flush_t      flush_i
);

endmodule
