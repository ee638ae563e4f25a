// ============================================================================
// ncv_ras_xinit_tb.v
// Reset of the ncv_ras netlist from unknown state
// ============================================================================

`timescale 1ns / 1ps

module ncv_ras_xinit_tb #(
  parameter integer EventW = 1,
  parameter integer QuarW  = 1,
  parameter integer WdogW  = 1
);

  // --------------------------------------------------------------------------
  // Port layout
  // --------------------------------------------------------------------------

  // Bit positions of ncv_apb_req_t and ncv_apb_rsp_t, most significant
  // field first. The build checks the port widths against the netlist.
  localparam integer ApbReqW     = 54;
  localparam integer ApbRspW     = 34;
  localparam integer PaddrLsb    = 42;
  localparam integer PselBit     = 38;
  localparam integer PenableBit  = 37;
  localparam integer PwriteBit   = 36;
  localparam integer PwdataLsb   = 4;
  localparam integer PstrbLsb    = 0;
  localparam integer PreadyBit   = 33;
  localparam integer PrdataLsb   = 1;
  localparam integer PslverrBit  = 0;

  // Register map and reset values
  localparam [11:0] RegId          = 12'h000;
  localparam [11:0] RegIrqEnable   = 12'h004;
  localparam [11:0] RegIrqStatus   = 12'h008;
  localparam [11:0] RegWdogLimit   = 12'h00c;
  localparam [11:0] RegQuarantined = 12'h010;
  localparam [11:0] RegLogStatus   = 12'h020;
  localparam [11:0] RegLogLoc      = 12'h024;
  localparam [11:0] RegLogAddrLo   = 12'h028;
  localparam [11:0] RegLogAddrHi   = 12'h02c;
  localparam [11:0] RegCountBase   = 12'h040;
  localparam integer NumClasses    = 11;
  localparam [31:0] IdValue        = 32'h4e430100;
  localparam [31:0] WdogReset      = 32'h00000100;
  localparam [31:0] ClassMask      = 32'h000007ff;
  localparam [31:0] WdogTest       = 32'h00001234;

  localparam real HalfPeriod = 5.0;

  // --------------------------------------------------------------------------
  // Design
  // --------------------------------------------------------------------------

  reg                clk;
  reg                rst_n;
  reg  [ApbReqW-1:0] apb_req;
  wire [ApbRspW-1:0] apb_rsp;
  reg  [ EventW-1:0] events;
  reg  [  QuarW-1:0] quarantined;
  wire [  WdogW-1:0] wdog_limit;
  wire               irq;

  ncv_ras u_ras (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .event_i       (events),
    .quarantined_i (quarantined),
    .wdog_limit_o  (wdog_limit),
    .irq_o         (irq)
  );

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  integer checks = 0;
  integer errors = 0;
  reg     checking_outputs = 1'b0;

  task check(input ok, input [8*48-1:0] what);
    begin
      checks = checks + 1;
      if (!ok) begin
        errors = errors + 1;
        $display("ERROR %0t: %0s", $time, what);
      end
    end
  endtask

  // Every output is known in every cycle once reset has been applied
  always @(negedge clk) begin
    if (checking_outputs) begin
      check(^{apb_rsp, wdog_limit, irq} !== 1'bx, "output unknown after reset");
    end
  end

  // --------------------------------------------------------------------------
  // APB transfers
  // --------------------------------------------------------------------------

  task apb_idle;
    begin
      apb_req = {ApbReqW{1'b0}};
    end
  endtask

  task apb(input write, input [11:0] addr, input [31:0] data, output [31:0] rdata,
           output slverr);
    begin
      @(negedge clk);
      apb_req                = {ApbReqW{1'b0}};
      apb_req[PaddrLsb+:12]  = addr;
      apb_req[PselBit]       = 1'b1;
      apb_req[PwriteBit]     = write;
      apb_req[PwdataLsb+:32] = data;
      apb_req[PstrbLsb+:4]   = 4'hf;
      @(negedge clk);
      apb_req[PenableBit] = 1'b1;
      #(HalfPeriod - 1.0);
      while (apb_rsp[PreadyBit] !== 1'b1) begin
        check(apb_rsp[PreadyBit] === 1'b0, "pready unknown");
        @(negedge clk);
        #(HalfPeriod - 1.0);
      end
      rdata  = apb_rsp[PrdataLsb+:32];
      slverr = apb_rsp[PslverrBit];
      @(negedge clk);
      apb_idle;
    end
  endtask

  task read_expect(input [11:0] addr, input [31:0] expected);
    reg [31:0] rdata;
    reg        slverr;
    begin
      apb(1'b0, addr, 32'h0, rdata, slverr);
      check(^rdata !== 1'bx, "read data unknown");
      check(slverr === 1'b0, "unexpected slverr");
      if (rdata !== expected) begin
        $display("ERROR %0t: read %h gave %h, expected %h", $time, addr, rdata, expected);
        errors = errors + 1;
      end
    end
  endtask

  task write(input [11:0] addr, input [31:0] data);
    reg [31:0] rdata;
    reg        slverr;
    begin
      apb(1'b1, addr, data, rdata, slverr);
      check(slverr === 1'b0, "unexpected slverr on write");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  integer cls;
  integer cycle;
  reg     unknown_before_reset;

  initial begin
    rst_n       = 1'b1;
    events      = {EventW{1'b0}};
    quarantined = {QuarW{1'b0}};
    apb_idle;

    // Clocked without reset, every flop stays unknown
    repeat (4) @(posedge clk);
    unknown_before_reset = (^wdog_limit === 1'bx);
    check(unknown_before_reset, "state known before reset");

    // Asynchronous reset in the middle of the cycle, released on the
    // falling edge
    #(HalfPeriod / 2.0);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n            = 1'b1;
    checking_outputs = 1'b1;

    // Reset values of every register
    read_expect(RegId, IdValue);
    read_expect(RegIrqEnable, 32'h0);
    read_expect(RegIrqStatus, 32'h0);
    read_expect(RegWdogLimit, WdogReset);
    read_expect(RegQuarantined, 32'h0);
    read_expect(RegLogStatus, 32'h0);
    read_expect(RegLogLoc, 32'h0);
    read_expect(RegLogAddrLo, 32'h0);
    read_expect(RegLogAddrHi, 32'h0);
    for (cls = 0; cls < NumClasses; cls = cls + 1) begin
      read_expect(RegCountBase + 4 * cls, 32'h0);
    end
    check(irq === 1'b0, "irq after reset");
    check(wdog_limit === WdogReset[WdogW-1:0], "watchdog limit after reset");

    // Writable registers after reset
    write(RegIrqEnable, 32'hffffffff);
    read_expect(RegIrqEnable, ClassMask);
    write(RegWdogLimit, WdogTest);
    read_expect(RegWdogLimit, WdogTest);
    check(wdog_limit === WdogTest[WdogW-1:0], "watchdog limit output");

    for (cycle = 0; cycle < 20; cycle = cycle + 1) begin
      @(posedge clk);
    end

    if (errors == 0) begin
      $display("PASS %0d checks", checks);
    end else begin
      $display("FAIL %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
