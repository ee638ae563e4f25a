// ============================================================================
// ncv_perm.sv
// Cross-lane permutation, mask and reduction unit
// ============================================================================

module ncv_perm
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg = NcvCfg
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,

  // Instruction from the permute queue
  input  logic                     uop_valid_i,
  output logic                     uop_ready_o,
  input  ruop_t                    uop_i,

  // VRF read ports (sources, old destination)
  output logic [1:0]               rd_valid_o,
  output vrf_rd_req_t [1:0]        rd_req_o,
  input  logic [1:0]               rd_gnt_i,
  input  logic [1:0]               rd_rsp_valid_i,
  input  vrf_rd_rsp_t [1:0]        rd_rsp_i,

  // VRF write port
  output logic                     wr_valid_o,
  input  logic                     wr_ready_i,
  output vrf_wr_req_t              wr_o,

  // Status to the ROB
  output logic                     status_valid_o,
  output status_t                  status_o,

  input  flush_t                   flush_i
);

endmodule
