// ============================================================================
// ncv_ram_1r1w.sv
// One-read one-write RAM tiled from fakeregfile macros
// ============================================================================

module ncv_ram_1r1w #(
    parameter int unsigned Depth = 32,
    parameter int unsigned Width = 72
) (
    input  logic                     clk_i,
    input  logic                     rd_en_i,
    input  logic [$clog2(Depth)-1:0] rd_addr_i,
    output logic [        Width-1:0] rd_data_o,
    input  logic                     wr_en_i,
    input  logic [$clog2(Depth)-1:0] wr_addr_i,
    input  logic [        Width-1:0] wr_data_i
);

  // --------------------------------------------------------------------------
  // Macro selection and tiling
  // --------------------------------------------------------------------------
  // A depth below 32 leaves the upper words of a 32-word macro unused,
  // because every macro of the flow has a fixed depth.
  // verilog_format: off
  localparam int unsigned MacroDepth     = (Depth <= 32) ? 32 : (Depth == 64) ? 64 : 128;
  localparam int unsigned MacroWidth     = (Depth <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned AddrWidth      = $clog2(Depth);
  localparam int unsigned Columns        = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Banks          = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned PaddedWidth    = Columns * MacroWidth;
  // verilog_format: on

  localparam bit DepthSupported = (Depth >= 2 && Depth <= 32) || (Depth == 64) ||
      ((Depth >= 128) && (Depth % 128 == 0));

  typedef logic [PaddedWidth-1:0] row_t;
  typedef logic [MacroAddrWidth-1:0] macro_addr_t;

  // --------------------------------------------------------------------------
  // Bank decode
  // --------------------------------------------------------------------------
  logic        [Banks-1:0] bank_rd_en;
  logic        [Banks-1:0] bank_wr_en;
  macro_addr_t             macro_rd_addr;
  macro_addr_t             macro_wr_addr;
  row_t                    wr_row;

  // Unused column bits are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  row_t                    bank_rd_row   [Banks];
  /* verilator lint_on UNUSEDSIGNAL */

  if (AddrWidth < MacroAddrWidth) begin : gen_short_addr
    assign macro_rd_addr = MacroAddrWidth'(rd_addr_i);
    assign macro_wr_addr = MacroAddrWidth'(wr_addr_i);
  end else begin : gen_full_addr
    assign macro_rd_addr = rd_addr_i[MacroAddrWidth-1:0];
    assign macro_wr_addr = wr_addr_i[MacroAddrWidth-1:0];
  end

  assign wr_row = row_t'(wr_data_i);

  if (Banks == 1) begin : gen_single_bank

    assign bank_rd_en[0] = rd_en_i;
    assign bank_wr_en[0] = wr_en_i;
    assign rd_data_o     = bank_rd_row[0][Width-1:0];

  end else begin : gen_stacked_banks

    localparam int unsigned BankWidth = AddrWidth - MacroAddrWidth;

    logic [BankWidth-1:0] rd_bank;
    logic [BankWidth-1:0] wr_bank;
    logic [BankWidth-1:0] rd_bank_q;

    assign rd_bank = rd_addr_i[AddrWidth-1:MacroAddrWidth];
    assign wr_bank = wr_addr_i[AddrWidth-1:MacroAddrWidth];

    for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank_decode
      assign bank_rd_en[bank] = rd_en_i && (rd_bank == BankWidth'(bank));
      assign bank_wr_en[bank] = wr_en_i && (wr_bank == BankWidth'(bank));
    end

    // The select follows the macro output register and holds with it, so it
    // needs no reset.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        rd_bank_q <= rd_bank;
      end
    end

    assign rd_data_o = bank_rd_row[rd_bank_q][Width-1:0];

  end

  // --------------------------------------------------------------------------
  // Macro array
  // --------------------------------------------------------------------------
  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    for (genvar column = 0; column < Columns; column++) begin : gen_column

      localparam int unsigned Low = column * MacroWidth;

      if (Depth <= 32) begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .ren_in   (bank_rd_en[bank]),
            .raddr_in (macro_rd_addr),
            .rdata_out(bank_rd_row[bank][Low+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (bank_wr_en[bank]),
            .waddr_in (macro_wr_addr),
            .wdata_in (wr_row[Low+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (Depth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (bank_rd_en[bank]),
            .raddr_in (macro_rd_addr),
            .rdata_out(bank_rd_row[bank][Low+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (bank_wr_en[bank]),
            .waddr_in (macro_wr_addr),
            .wdata_in (wr_row[Low+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end else if (DepthSupported) begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (bank_rd_en[bank]),
            .raddr_in (macro_rd_addr),
            .rdata_out(bank_rd_row[bank][Low+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (bank_wr_en[bank]),
            .waddr_in (macro_wr_addr),
            .wdata_in (wr_row[Low+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}})
        );
      end

    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  if (!DepthSupported) begin : gen_depth_unsupported
    $error("ncv_ram_1r1w: Depth %0d is not 2 to 32, 64 or a multiple of 128", Depth);
  end

`ifndef SYNTHESIS
  rd_addr_range_a :
  assert property (@(posedge clk_i) rd_en_i |-> (32'(rd_addr_i) < Depth))
  else $error("read address %0d out of range", rd_addr_i);

  wr_addr_range_a :
  assert property (@(posedge clk_i) wr_en_i |-> (32'(wr_addr_i) < Depth))
  else $error("write address %0d out of range", wr_addr_i);

  rd_en_known_a :
  assert property (@(posedge clk_i) !$isunknown(rd_en_i))
  else $error("read enable unknown");

  wr_en_known_a :
  assert property (@(posedge clk_i) !$isunknown(wr_en_i))
  else $error("write enable unknown");
`endif

endmodule
