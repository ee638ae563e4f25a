// ============================================================================
// ncv_rename.sv
// Group-aware register renaming with checkpoints
// ============================================================================

module ncv_rename
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,

  // Decoded micro-op from dispatch
  input  logic                                uop_valid_i,
  output logic                                uop_ready_o,
  input  uop_t                                uop_i,

  // ROB allocation
  output logic                                rob_alloc_valid_o,
  input  logic                                rob_alloc_ready_i,
  output rob_alloc_t                          rob_alloc_o,
  input  rob_id_t                             rob_tail_id_i,

  // Issue queue entry
  output logic                                issue_valid_o,
  input  logic [NumQueues-1:0]                queue_ready_i,
  output ruop_t                               issue_uop_o,
  output logic [NumPhysRegs-1:0]              preg_alloc_o,

  // Host kill and resolve
  input  logic                                kill_valid_i,
  input  logic                                kill_all_i,
  input  tag_t                                kill_tag_i,
  input  logic                                resolve_valid_i,
  input  tag_t                                resolve_tag_i,

  // Checkpoint state
  output tag_set_t                            ckpt_valid_o,
  output rob_id_t [NumCheckpoints-1:0]        ckpt_rob_id_o,

  // Commit from the ROB
  input  commit_t                             commit_i
);

endmodule
