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
    input logic clk_i,
    input logic rst_ni,

    // APB slave. pprot is not checked, as every access is allowed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t apb_rsp_o,

    // Error events
    input ras_event_t [NumRasPorts-1:0] event_i,
    input logic       [ QuarCountW-1:0] quarantined_i,

    output logic [WdogLimitW-1:0] wdog_limit_o,
    output logic                  irq_o
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned WordIdxW = ApbAddrW - 2;
  localparam int unsigned CountW   = 16;
  localparam int unsigned IncW     = RasCountW + $clog2(2 * NumRasPorts);

  localparam logic [WordIdxW-1:0] RegId          = WordIdxW'('h000 >> 2);
  localparam logic [WordIdxW-1:0] RegIrqEnable   = WordIdxW'('h004 >> 2);
  localparam logic [WordIdxW-1:0] RegIrqStatus   = WordIdxW'('h008 >> 2);
  localparam logic [WordIdxW-1:0] RegWdogLimit   = WordIdxW'('h00c >> 2);
  localparam logic [WordIdxW-1:0] RegQuarantined = WordIdxW'('h010 >> 2);
  localparam logic [WordIdxW-1:0] RegLogStatus   = WordIdxW'('h020 >> 2);
  localparam logic [WordIdxW-1:0] RegLogLoc      = WordIdxW'('h024 >> 2);
  localparam logic [WordIdxW-1:0] RegLogAddrLo   = WordIdxW'('h028 >> 2);
  localparam logic [WordIdxW-1:0] RegLogAddrHi   = WordIdxW'('h02c >> 2);
  localparam logic [WordIdxW-1:0] RegCountBase   = WordIdxW'('h040 >> 2);

  // "NC", version 1.0
  localparam logic [31:0] IdValue                  = 32'h4e43_0100;
  localparam logic [WdogLimitW-1:0] WdogLimitReset = WdogLimitW'(256);

  localparam int unsigned LogValidBit    = 0;
  localparam int unsigned LogOverflowBit = 1;
  localparam int unsigned LogClassLsb    = 8;
  // verilog_format: on

  typedef logic [NumRasClasses-1:0] class_mask_t;
  typedef logic [CountW-1:0] count_t;

  // --------------------------------------------------------------------------
  // APB access
  // --------------------------------------------------------------------------
  // Every access completes in its access phase without wait states. Read
  // data and the error come straight from the address, so an access whose
  // setup phase fell in reset still returns the right value.
  logic                setup;
  logic                access;
  logic                write;
  logic [WordIdxW-1:0] word_idx;
  logic                aligned;
  logic [        31:0] write_mask;
  logic [        31:0] write_data;

  assign setup    = apb_req_i.psel && !apb_req_i.penable;
  assign access   = apb_req_i.psel && apb_req_i.penable;
  assign write    = access && apb_req_i.pwrite;
  assign word_idx = apb_req_i.paddr[ApbAddrW-1:2];
  assign aligned  = (apb_req_i.paddr[1:0] == 2'b00);

  always_comb begin
    for (int unsigned byte_idx = 0; byte_idx < 4; byte_idx++) begin
      write_mask[byte_idx*8+:8] = {8{apb_req_i.pstrb[byte_idx]}};
    end
  end

  assign write_data = apb_req_i.pwdata & write_mask;

  // Register selects
  logic                     sel_irq_enable;
  logic                     sel_irq_status;
  logic                     sel_wdog_limit;
  logic                     sel_log_status;
  logic [NumRasClasses-1:0] sel_count;
  logic                     mapped;

  always_comb begin
    sel_irq_enable = aligned && (word_idx == RegIrqEnable);
    sel_irq_status = aligned && (word_idx == RegIrqStatus);
    sel_wdog_limit = aligned && (word_idx == RegWdogLimit);
    sel_log_status = aligned && (word_idx == RegLogStatus);
    for (int unsigned cls = 0; cls < NumRasClasses; cls++) begin
      sel_count[cls] = aligned && (word_idx == RegCountBase + WordIdxW'(cls));
    end
    mapped = sel_irq_enable || sel_irq_status || sel_wdog_limit || sel_log_status ||
        (|sel_count) || (aligned && (word_idx inside {RegId, RegQuarantined, RegLogLoc,
                                                      RegLogAddrLo, RegLogAddrHi}));
  end

  // --------------------------------------------------------------------------
  // Event intake
  // --------------------------------------------------------------------------
  ras_event_t [NumRasPorts-1:0] event_q;
  logic       [ QuarCountW-1:0] quarantined_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q       <= '0;
      quarantined_q <= '0;
    end else begin
      event_q       <= event_i;
      quarantined_q <= quarantined_i;
    end
  end

  // Per-class increments and hits
  logic        [IncW-1:0] class_inc [NumRasClasses];
  class_mask_t            class_hit;

  always_comb begin
    for (int unsigned cls = 0; cls < NumRasClasses; cls++) begin
      class_inc[cls] = '0;
      class_hit[cls] = 1'b0;
      for (int unsigned port = 0; port < NumRasPorts; port++) begin
        if (event_q[port].valid && (event_q[port].cls == ras_class_e'(cls))) begin
          class_inc[cls] = class_inc[cls] + IncW'(event_q[port].count);
          class_hit[cls] = 1'b1;
        end
        if (event_q[port].valid && (event_q[port].second_count != '0) &&
            (event_q[port].second_cls == ras_class_e'(cls))) begin
          class_inc[cls] = class_inc[cls] + IncW'(event_q[port].second_count);
          class_hit[cls] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // A write in the same cycle as an event sets the base the event adds to
  count_t count_q[NumRasClasses];

  for (genvar cls = 0; cls < NumRasClasses; cls++) begin : gen_counter
    count_t            base;
    logic   [CountW:0] sum;

    assign base = (write && sel_count[cls]) ?
        ((count_q[cls] & ~write_mask[CountW-1:0]) | write_data[CountW-1:0]) : count_q[cls];
    assign sum = {1'b0, base} + (CountW + 1)'(class_inc[cls]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[cls] <= '0;
      end else begin
        count_q[cls] <= sum[CountW] ? '1 : sum[CountW-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt enable and status
  // --------------------------------------------------------------------------
  // An event in the cycle of a write-one-to-clear sets the bit again
  class_mask_t irq_enable_q;
  class_mask_t irq_enable_d;
  class_mask_t irq_status_q;
  class_mask_t irq_status_d;
  logic        irq_q;

  always_comb begin
    irq_enable_d = irq_enable_q;
    irq_status_d = irq_status_q;
    if (write && sel_irq_enable) begin
      irq_enable_d = (irq_enable_q & ~write_mask[NumRasClasses-1:0]) |
          write_data[NumRasClasses-1:0];
    end
    if (write && sel_irq_status) begin
      irq_status_d = irq_status_q & ~write_data[NumRasClasses-1:0];
    end
    irq_status_d |= class_hit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_enable_q <= irq_enable_d;
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Watchdog limit
  // --------------------------------------------------------------------------
  logic [WdogLimitW-1:0] wdog_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdog_limit_q <= WdogLimitReset;
    end else if (write && sel_wdog_limit) begin
      wdog_limit_q <= (wdog_limit_q & ~write_mask[WdogLimitW-1:0]) | write_data[WdogLimitW-1:0];
    end
  end

  assign wdog_limit_o = wdog_limit_q;

  // --------------------------------------------------------------------------
  // First-error log
  // --------------------------------------------------------------------------
  // The lowest-numbered port wins when several events arrive together, and
  // its first class is logged. Any error not recorded, including the extra
  // errors and the second class of the logged event, sets the overflow bit.
  logic                         log_clear;
  logic                         log_free;
  logic       [NumRasPorts-1:0] event_valid;
  logic       [NumRasPorts-1:0] event_first;
  ras_event_t                   first_event;
  logic                         any_event;
  logic                         extra_event;

  logic                         log_valid_q;
  logic                         log_overflow_q;
  ras_class_e                   log_class_q;
  logic       [    RasLocW-1:0] log_loc_q;
  logic       [     PaddrW-1:0] log_addr_q;

  assign log_clear = write && sel_log_status && write_data[LogValidBit];
  assign log_free  = !log_valid_q || log_clear;

  always_comb begin
    for (int unsigned port = 0; port < NumRasPorts; port++) begin
      event_valid[port] = event_q[port].valid;
    end
  end

  assign event_first = event_valid & (~event_valid + NumRasPorts'(1));
  assign any_event   = |event_valid;
  assign extra_event = |(event_valid & ~event_first);

  always_comb begin
    first_event = '0;
    for (int unsigned port = 0; port < NumRasPorts; port++) begin
      if (event_first[port]) begin
        first_event |= event_q[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q    <= 1'b0;
      log_overflow_q <= 1'b0;
      log_class_q    <= RasVrfCe;
      log_loc_q      <= '0;
      log_addr_q     <= '0;
    end else if (log_free) begin
      log_valid_q <= any_event;
      log_overflow_q <= extra_event ||
          (any_event && ((first_event.count > ras_count_t'(1)) || (first_event.second_count != '0)));
      if (any_event) begin
        log_class_q <= first_event.cls;
        log_loc_q   <= first_event.loc;
        log_addr_q  <= first_event.addr;
      end
    end else if (any_event) begin
      log_overflow_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------
  logic [31:0] read_data;

  always_comb begin
    read_data = '0;
    if (aligned) begin
      unique case (word_idx)
        RegId:          read_data = IdValue;
        RegIrqEnable:   read_data = 32'(irq_enable_q);
        RegIrqStatus:   read_data = 32'(irq_status_q);
        RegWdogLimit:   read_data = 32'(wdog_limit_q);
        RegQuarantined: read_data = 32'(quarantined_q);
        RegLogStatus: begin
          read_data[LogValidBit]                     = log_valid_q;
          read_data[LogOverflowBit]                  = log_overflow_q;
          read_data[LogClassLsb+:$bits(ras_class_e)] = log_class_q;
        end
        RegLogLoc:      read_data = 32'(log_loc_q);
        RegLogAddrLo:   read_data = log_addr_q[31:0];
        RegLogAddrHi:   read_data = 32'(log_addr_q[PaddrW-1:32]);
        default: begin
          for (int unsigned cls = 0; cls < NumRasClasses; cls++) begin
            if (sel_count[cls]) begin
              read_data = 32'(count_q[cls]);
            end
          end
        end
      endcase
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = 1'b1;
    apb_rsp_o.prdata  = (access && !apb_req_i.pwrite) ? read_data : '0;
    apb_rsp_o.pslverr = access && !mapped;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (Cfg == NcvCfg)
    else $fatal(1, "ncv_ras supports the default configuration only");
  end

  apb_access_after_setup_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup |=> access);

  apb_access_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access && $past(
      setup
  ) |-> $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ) && $stable(
      apb_req_i.pwdata
  ) && $stable(
      apb_req_i.pstrb
  ));

  apb_penable_with_psel_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.penable |-> apb_req_i.psel);

  for (genvar port = 0; port < NumRasPorts; port++) begin : gen_event_check
    event_class_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_i[port].valid |-> (32'(event_i[port].cls) < NumRasClasses) &&
        (event_i[port].count != '0));

    event_second_class_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        event_i[port].valid && (event_i[port].second_count != '0) |->
        (32'(event_i[port].second_cls) < NumRasClasses) &&
        (event_i[port].second_cls != event_i[port].cls));
  end

  irq_level_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));
`endif

endmodule
