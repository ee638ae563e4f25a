// ============================================================================
// ncv_vrf.sv
// Vector register file with bank arbitration and SECDED
// ============================================================================

module ncv_vrf
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  output logic                                   init_done_o,

  // Read ports
  input  logic [NumVrfReadPorts-1:0]             rd_valid_i,
  input  vrf_rd_req_t [NumVrfReadPorts-1:0]      rd_req_i,
  output logic [NumVrfReadPorts-1:0]             rd_gnt_o,
  output logic [NumVrfReadPorts-1:0]             rd_rsp_valid_o,
  output vrf_rd_rsp_t [NumVrfReadPorts-1:0]      rd_rsp_o,

  // Write ports
  input  logic [NumVrfWritePorts-1:0]            wr_valid_i,
  output logic [NumVrfWritePorts-1:0]            wr_ready_o,
  input  vrf_wr_req_t [NumVrfWritePorts-1:0]     wr_req_i,

  // Write-back broadcast and flush
  output vrf_wb_t [NumBanks-1:0]                 wb_o,
  input  flush_t                                 flush_i,

  // Error events
  output ras_event_t [NumRasVrfPorts-1:0]        ras_event_o
);

endmodule
