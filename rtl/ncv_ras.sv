// ============================================================================
// ncv_ras.sv
// APB error log, counters and interrupt
// ============================================================================

module ncv_ras
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg       = NcvCfg,
  parameter type      apb_req_t = ncv_apb_req_t,
  parameter type      apb_rsp_t = ncv_apb_rsp_t
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // APB slave
  input  apb_req_t                       apb_req_i,
  output apb_rsp_t                       apb_rsp_o,

  // Error events
  input  ras_event_t [NumRasPorts-1:0]   event_i,
  input  logic [QuarCountW-1:0]          quarantined_i,

  output logic [WdogLimitW-1:0]          wdog_limit_o,
  output logic                           irq_o
);

endmodule
