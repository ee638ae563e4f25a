// ============================================================================
// ncv_dispatch.sv
// Dispatch skid buffer, decode and legality checks
// ============================================================================

module ncv_dispatch
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg            = NcvCfg,
  parameter type      dispatch_req_t = ncv_dispatch_req_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,

  // Host dispatch
  input  logic          dispatch_valid_i,
  output logic          dispatch_ready_o,
  input  dispatch_req_t dispatch_req_i,

  // Host kill and resolve
  input  logic          kill_valid_i,
  input  logic          kill_all_i,
  input  tag_t          kill_tag_i,
  input  logic          resolve_valid_i,
  input  tag_t          resolve_tag_i,

  // Unit state
  input  logic          vrf_init_done_i,
  input  tag_set_t      ckpt_valid_i,
  input  flush_t        flush_i,

  // Decoded micro-op to rename
  output logic          uop_valid_o,
  input  logic          uop_ready_i,
  output uop_t          uop_o
);

endmodule
