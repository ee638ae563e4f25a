// ============================================================================
// ncv_mem_wdog.sv
// Watchdog prescaler shared by the read and write IDs
// ============================================================================

module ncv_mem_wdog
  import ncv_pkg::*;
#(
    parameter int unsigned PrescaleW = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [WdogLimitW-1:0] wdog_limit_i,
    output logic                  epoch_o
);

  // A tick every 2^PrescaleW cycles and an epoch every wdog_limit_i ticks.
  // An ID expires at its second epoch boundary, so between one and two
  // limits after it started waiting.
  logic [ PrescaleW-1:0] prescale_q;
  logic [WdogLimitW-1:0] ticks_q;
  logic                  tick;

  assign tick    = &prescale_q;
  assign epoch_o = tick && (ticks_q + WdogLimitW'(1) >= wdog_limit_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      ticks_q    <= '0;
    end else begin
      prescale_q <= prescale_q + PrescaleW'(1);
      if (epoch_o) begin
        ticks_q <= '0;
      end else if (tick) begin
        ticks_q <= ticks_q + WdogLimitW'(1);
      end
    end
  end

endmodule
