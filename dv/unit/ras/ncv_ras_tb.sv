// ============================================================================
// ncv_ras_tb.sv
// Unit test top for the RAS register block
// ============================================================================

module ncv_ras_tb
  import ncv_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  psel_i,
    input  logic                                  penable_i,
    input  logic                                  pwrite_i,
    input  logic [   ApbAddrW-1:0]                paddr_i,
    input  logic [           31:0]                pwdata_i,
    input  logic [            3:0]                pstrb_i,
    output logic                                  pready_o,
    output logic [           31:0]                prdata_o,
    output logic                                  pslverr_o,
    input  logic [NumRasPorts-1:0]                event_valid_i,
    input  logic [NumRasPorts-1:0][          3:0] event_class_i,
    input  logic [NumRasPorts-1:0][RasCountW-1:0] event_count_i,
    input  logic [NumRasPorts-1:0][          3:0] event_second_class_i,
    input  logic [NumRasPorts-1:0][RasCountW-1:0] event_second_count_i,
    input  logic [NumRasPorts-1:0][  RasLocW-1:0] event_loc_i,
    input  logic [NumRasPorts-1:0][   PaddrW-1:0] event_addr_i,
    input  logic [ QuarCountW-1:0]                quarantined_i,
    output logic [ WdogLimitW-1:0]                wdog_limit_o,
    output logic                                  irq_o
);

  ncv_apb_req_t                   apb_req;
  ncv_apb_rsp_t                   apb_rsp;
  ras_event_t   [NumRasPorts-1:0] events;

  always_comb begin
    apb_req         = '0;
    apb_req.psel    = psel_i;
    apb_req.penable = penable_i;
    apb_req.pwrite  = pwrite_i;
    apb_req.paddr   = paddr_i;
    apb_req.pwdata  = pwdata_i;
    apb_req.pstrb   = pstrb_i;
    for (int unsigned port = 0; port < NumRasPorts; port++) begin
      events[port].valid = event_valid_i[port];
      events[port].cls = ras_class_e'(event_class_i[port]);
      events[port].count = event_count_i[port];
      events[port].second_cls = ras_class_e'(event_second_class_i[port]);
      events[port].second_count = event_second_count_i[port];
      events[port].loc = event_loc_i[port];
      events[port].addr = event_addr_i[port];
    end
  end

  ncv_ras u_ras (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .apb_req_i    (apb_req),
      .apb_rsp_o    (apb_rsp),
      .event_i      (events),
      .quarantined_i(quarantined_i),
      .wdog_limit_o (wdog_limit_o),
      .irq_o        (irq_o)
  );

  assign pready_o  = apb_rsp.pready;
  assign prdata_o  = apb_rsp.prdata;
  assign pslverr_o = apb_rsp.pslverr;

endmodule
