// ============================================================================
// ncv_rob.sv
// Reorder buffer, completion reporting, commit and flush
// ============================================================================

module ncv_rob
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg    = NcvCfg,
  parameter type      cmpl_t = ncv_cmpl_t
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,

  // Allocation from rename
  input  logic                             alloc_valid_i,
  output logic                             alloc_ready_o,
  input  rob_alloc_t                       alloc_i,
  output rob_id_t                          tail_id_o,

  // Status from the execution units
  input  logic [NumStatusPorts-1:0]        status_valid_i,
  input  status_t [NumStatusPorts-1:0]     status_i,
  input  vrf_wb_t [NumBanks-1:0]           vrf_wb_i,

  // Host completion, commit and kill
  output logic                             cmpl_valid_o,
  input  logic                             cmpl_ready_i,
  output cmpl_t                            cmpl_o,
  input  logic                             commit_i,
  input  logic                             kill_valid_i,
  input  logic                             kill_all_i,
  input  tag_t                             kill_tag_i,

  // Checkpoint state from rename
  input  tag_set_t                         ckpt_valid_i,
  input  rob_id_t [NumCheckpoints-1:0]     ckpt_rob_id_i,

  // Broadcasts
  output commit_t                          commit_o,
  output flush_t                           flush_o
);

endmodule
