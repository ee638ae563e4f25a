// ============================================================================
// ncv_mem_ldindex.sv
// Load rows and offset of each gather element
// ============================================================================

module ncv_mem_ldindex
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    localparam int unsigned Pieces = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Pieces taken from the channel
    input logic                   record_valid_i,
    input logic                   record_bank_i,
    input elem_idx_t              record_elem_i,
    input logic      [       1:0] record_piece_i,
    input logic      [LdRowW-1:0] record_row_i,
    input logic      [       4:0] record_offset_i,
    input logic      [       1:0] clear_i,

    // Lookup, answered in the next cycle
    input  logic                               lookup_bank_i,
    input  elem_idx_t                          lookup_elem_i,
    output logic      [Pieces-1:0]             valid_o,
    output logic      [Pieces-1:0][LdRowW-1:0] row_o,
    output logic      [       4:0]             offset_o
);

  localparam int unsigned Elems = Vlen;
  localparam int unsigned FirstW = LdRowW + 5;
  localparam int unsigned AddrW = ElemW + 1;

  // --------------------------------------------------------------------------
  // Recorded pieces
  // --------------------------------------------------------------------------

  // One bank per gather in the load table, so the youngest gather records
  // while the oldest is read out
  logic [       1:0][Pieces-1:0][Elems-1:0] seen_q;
  logic [Pieces-1:0]                        valid_q;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    for (genvar p = 0; p < Pieces; p++) begin : gen_piece
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          seen_q[b][p] <= '0;
        end else begin
          if (clear_i[b]) begin
            seen_q[b][p] <= '0;
          end
          if (record_valid_i && record_bank_i == 1'(b) && record_piece_i == 2'(p)) begin
            seen_q[b][p][record_elem_i] <= 1'b1;
          end
        end
      end
    end
  end

  // A piece recorded in the lookup cycle reads as missing, because the
  // table read may return the old entry. The lookup is repeated.
  for (genvar p = 0; p < Pieces; p++) begin : gen_valid
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[p] <= 1'b0;
      end else begin
        valid_q[p] <= seen_q[lookup_bank_i][p][lookup_elem_i] && !clear_i[lookup_bank_i];
      end
    end
  end

  assign valid_o = valid_q;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  logic [FirstW-1:0] first_data;
  logic [ AddrW-1:0] record_addr;
  logic [ AddrW-1:0] lookup_addr;

  assign record_addr = {record_bank_i, record_elem_i};
  assign lookup_addr = {lookup_bank_i, lookup_elem_i};

  // First piece with its offset
  ncv_ram_1r1w #(
      .Depth(2 * Elems),
      .Width(FirstW)
  ) u_first (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(lookup_addr),
      .rd_data_o(first_data),
      .wr_en_i  (record_valid_i && record_piece_i == 2'd0),
      .wr_addr_i(record_addr),
      .wr_data_i({record_row_i, record_offset_i})
  );

  assign row_o[0] = first_data[FirstW-1:5];
  assign offset_o = first_data[4:0];

  // Second and third pieces
  for (genvar p = 1; p < Pieces; p++) begin : gen_upper
    ncv_ram_1r1w #(
        .Depth(2 * Elems),
        .Width(LdRowW)
    ) u_upper (
        .clk_i    (clk_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(lookup_addr),
        .rd_data_o(row_o[p]),
        .wr_en_i  (record_valid_i && record_piece_i == 2'(p)),
        .wr_addr_i(record_addr),
        .wr_data_i(record_row_i)
    );
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_record_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && !clear_i[record_bank_i] |->
      !seen_q[record_bank_i][record_piece_i][record_elem_i])
  else $error("gather piece %0d recorded twice", record_elem_i);

  a_piece_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i |-> record_piece_i < 2'(Pieces))
  else $error("gather piece index out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
