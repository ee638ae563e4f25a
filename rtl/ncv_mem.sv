// ============================================================================
// ncv_mem.sv
// AXI4 read and write engines, buffers and watchdog
// ============================================================================

module ncv_mem
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
  parameter ncv_cfg_t Cfg       = NcvCfg,
  parameter type      axi_req_t = ncv_axi_req_t,
  parameter type      axi_rsp_t = ncv_axi_rsp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic                              axi_rst_ni,

  // Address unit
  input  logic                              lsu_req_valid_i,
  output logic                              lsu_req_ready_o,
  input  lsu_xfer_t                         lsu_req_i,
  output lsu_rsp_t                          lsu_rsp_o,
  input  logic                              row_alloc_valid_i,
  input  logic [2:0]                        row_alloc_count_i,

  // Store data
  input  logic                              store_beat_valid_i,
  output logic                              store_beat_ready_o,
  input  store_beat_t                       store_beat_i,

  // VRF read port (old destination) and write port (load data)
  output logic                              rd_valid_o,
  output vrf_rd_req_t                       rd_req_o,
  input  logic                              rd_gnt_i,
  input  logic                              rd_rsp_valid_i,
  input  vrf_rd_rsp_t                       rd_rsp_i,
  output logic                              wr_valid_o,
  input  logic                              wr_ready_i,
  output vrf_wr_req_t                       wr_o,

  // Status to the ROB
  output logic                              load_status_valid_o,
  output status_t                           load_status_o,
  output logic                              store_status_valid_o,
  output status_t                           store_status_o,

  // Commit and flush
  input  commit_t                           commit_i,
  input  flush_t                            flush_i,

  // AXI4 master
  output axi_req_t                          axi_req_o,
  input  axi_rsp_t                          axi_rsp_i,

  // RAS
  output ras_event_t [NumRasMemPorts-1:0]   ras_event_o,
  output logic [QuarCountW-1:0]             quarantined_o,
  input  logic [WdogLimitW-1:0]             wdog_limit_i,

  output logic                              mem_idle_o
);

endmodule
