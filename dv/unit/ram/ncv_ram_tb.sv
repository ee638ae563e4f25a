// ============================================================================
// ncv_ram_tb.sv
// Unit test top for the RAM wrapper configurations
// ============================================================================

module ncv_ram_tb #(
    parameter int unsigned Configs   = 5,
    parameter int unsigned MaxWidth  = 288,
    parameter int unsigned AddrWidth = 9
) (
    input  logic                              clk_i,
    input  logic [Configs-1:0]                rd_en_i,
    input  logic [Configs-1:0][AddrWidth-1:0] rd_addr_i,
    output logic [Configs-1:0][ MaxWidth-1:0] rd_data_o,
    input  logic [Configs-1:0]                wr_en_i,
    input  logic [Configs-1:0][AddrWidth-1:0] wr_addr_i,
    input  logic [Configs-1:0][ MaxWidth-1:0] wr_data_i
);

  // --------------------------------------------------------------------------
  // Configurations under test
  // --------------------------------------------------------------------------
  // Register file lane words, load and store buffer rows, store address
  // queue, and a buffer bank of a reduced memory engine
  localparam int unsigned Depth[Configs] = '{32, 64, 128, 512, 8};
  localparam int unsigned Width[Configs] = '{72, 288, 64, 64, 288};

  for (genvar config_index = 0; config_index < Configs; config_index++) begin : gen_ram

    localparam int unsigned RamDepth = Depth[config_index];
    localparam int unsigned RamWidth = Width[config_index];
    localparam int unsigned RamAddrWidth = $clog2(RamDepth);

    logic [ RamWidth-1:0] rd_data;

    // Address bits above the configuration depth are left unconnected
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AddrWidth-1:0] rd_addr;
    logic [AddrWidth-1:0] wr_addr;
    logic [ MaxWidth-1:0] wr_data;
    /* verilator lint_on UNUSEDSIGNAL */

    assign rd_addr = rd_addr_i[config_index];
    assign wr_addr = wr_addr_i[config_index];
    assign wr_data = wr_data_i[config_index];

    ncv_ram_1r1w #(
        .Depth(RamDepth),
        .Width(RamWidth)
    ) u_ram (
        .clk_i    (clk_i),
        .rd_en_i  (rd_en_i[config_index]),
        .rd_addr_i(rd_addr[RamAddrWidth-1:0]),
        .rd_data_o(rd_data),
        .wr_en_i  (wr_en_i[config_index]),
        .wr_addr_i(wr_addr[RamAddrWidth-1:0]),
        .wr_data_i(wr_data[RamWidth-1:0])
    );

    assign rd_data_o[config_index] = MaxWidth'(rd_data);

  end

endmodule
