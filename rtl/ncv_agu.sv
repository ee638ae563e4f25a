// ============================================================================
// ncv_agu.sv
// Element address generation and micro-TLB
// ============================================================================

module ncv_agu
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
  parameter ncv_cfg_t Cfg       = NcvCfg,
  parameter type      mmu_req_t = ncv_mmu_req_t,
  parameter type      mmu_rsp_t = ncv_mmu_rsp_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,

  // Instruction from the load-store queue
  input  logic        uop_valid_i,
  output logic        uop_ready_o,
  input  ruop_t       uop_i,

  // VRF read port (index and mask)
  output logic        rd_valid_o,
  output vrf_rd_req_t rd_req_o,
  input  logic        rd_gnt_i,
  input  logic        rd_rsp_valid_i,
  input  vrf_rd_rsp_t rd_rsp_i,

  // MMU
  output logic        mmu_req_valid_o,
  input  logic        mmu_req_ready_i,
  output mmu_req_t    mmu_req_o,
  input  logic        mmu_rsp_valid_i,
  input  mmu_rsp_t    mmu_rsp_i,
  input  logic        tlb_flush_i,

  // Memory engines
  output logic        lsu_req_valid_o,
  input  logic        lsu_req_ready_i,
  output lsu_xfer_t   lsu_req_o,
  input  lsu_rsp_t    lsu_rsp_i,
  output logic        row_alloc_valid_o,
  output logic [2:0]  row_alloc_count_o,

  input  flush_t      flush_i
);

endmodule
