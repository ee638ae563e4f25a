// ============================================================================
// ncv_issue.sv
// Issue queues, beat scoreboard and pipe sequencers
// ============================================================================

module ncv_issue
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Renamed micro-ops
  input  logic                                  issue_valid_i,
  output logic [NumQueues-1:0]                  queue_ready_o,
  input  ruop_t                                 issue_uop_i,
  input  logic [NumPhysRegs-1:0]                preg_alloc_i,

  // Write-back and flush
  input  vrf_wb_t [NumBanks-1:0]                vrf_wb_i,
  input  flush_t                                flush_i,

  // VRF read ports 0 .. NumIssueRdPorts-1
  output logic [NumIssueRdPorts-1:0]            vrf_rd_valid_o,
  output vrf_rd_req_t [NumIssueRdPorts-1:0]     vrf_rd_req_o,
  input  logic [NumIssueRdPorts-1:0]            vrf_rd_gnt_i,
  input  logic [NumIssueRdPorts-1:0]            vrf_rd_rsp_valid_i,
  input  vrf_rd_rsp_t [NumIssueRdPorts-1:0]     vrf_rd_rsp_i,

  // Operand streams
  output logic                                  alu_beat_valid_o,
  input  logic                                  alu_beat_ready_i,
  output opnd_beat_t                            alu_beat_o,
  output logic                                  mul_beat_valid_o,
  input  logic                                  mul_beat_ready_i,
  output opnd_beat_t                            mul_beat_o,
  output logic                                  fpu_beat_valid_o,
  input  logic                                  fpu_beat_ready_i,
  output opnd_beat_t                            fpu_beat_o,

  // Whole-instruction issue
  output logic                                  perm_valid_o,
  input  logic                                  perm_ready_i,
  output ruop_t                                 perm_uop_o,
  output logic                                  agu_valid_o,
  input  logic                                  agu_ready_i,
  output ruop_t                                 agu_uop_o,

  // Store data
  output logic                                  store_beat_valid_o,
  input  logic                                  store_beat_ready_i,
  output store_beat_t                           store_beat_o,

  // Selection events, one per queue (observed by the testbench)
  output logic [NumQueues-1:0]                  select_valid_o,
  output rob_id_t [NumQueues-1:0]               select_rob_id_o
);

endmodule
