// ============================================================================
// fakeregfile_64x64.sv
// Simulation model of the ASAP7 fakeregfile_64x64 macro
// ============================================================================

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in  /*verilator public_flat_rd*/,
    input  logic [ 5:0] raddr_in  /*verilator public_flat_rd*/,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in  /*verilator public_flat_rd*/,
    input  logic [ 5:0] waddr_in  /*verilator public_flat_rd*/,
    input  logic [63:0] wdata_in  /*verilator public_flat_rd*/,
    input  logic [63:0] wmask_in                                 /*verilator public_flat_rd*/
);

  localparam int unsigned Rows = 64;
  localparam int unsigned Bits = 64;

  // The testbench watches both ports and flips stored bits through VPI, so
  // the ports and the array stay public.
  logic [Bits-1:0] mem[Rows]  /*verilator public_flat_rw*/;

  // --------------------------------------------------------------------------
  // Write port
  // --------------------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // --------------------------------------------------------------------------
  // Read port
  // --------------------------------------------------------------------------
  // A read of the row written on the same edge returns the old contents.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
