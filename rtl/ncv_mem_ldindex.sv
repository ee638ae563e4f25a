// ============================================================================
// ncv_mem_ldindex.sv
// Load rows and offset of each gather element
// ============================================================================

module ncv_mem_ldindex
  import ncv_pkg::*;
#(
    parameter  ncv_cfg_t    Cfg    = NcvCfg,
    localparam int unsigned RowW   = $clog2(Cfg.load_beats),
    localparam int unsigned Pieces = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Pieces taken from the channel
    input logic                 record_valid_i,
    input logic                 record_bank_i,
    input elem_idx_t            record_elem_i,
    input logic      [     1:0] record_piece_i,
    input logic      [RowW-1:0] record_row_i,
    input logic      [     4:0] record_offset_i,
    input logic      [     1:0] clear_i,

    // Lookup of elements elem and elem + 1, answered in the next cycle
    input  logic                                  lookup_bank_i,
    input  elem_idx_t                             lookup_elem_i,
    output logic      [1:0][Pieces-1:0]           valid_o,
    output logic      [1:0][Pieces-1:0][RowW-1:0] row_o,
    output logic      [1:0][       4:0]           offset_o
);

  localparam int unsigned Elems = Vlen;
  localparam int unsigned HalfElems = Elems / 2;
  localparam int unsigned FirstW = RowW + 5;
  localparam int unsigned HalfW = ElemW - 1;
  localparam int unsigned AddrW = HalfW + 1;

  // --------------------------------------------------------------------------
  // Parity halves
  // --------------------------------------------------------------------------

  // Even and odd elements sit in separate halves, so one lookup reads an
  // element and its successor in the same cycle. The walk then chooses
  // between them after the read, and its step never reaches a read address.
  logic [1:0][HalfW-1:0] half_index;
  logic                  lookup_odd_q;

  assign half_index[0] = HalfW'((ElemW + 1)'(lookup_elem_i) + (ElemW + 1)'(1) >> 1);
  assign half_index[1] = lookup_elem_i[ElemW-1:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_odd_q <= 1'b0;
    end else begin
      lookup_odd_q <= lookup_elem_i[0];
    end
  end

  // --------------------------------------------------------------------------
  // Recorded pieces
  // --------------------------------------------------------------------------

  // One bank per gather in the load table, so the youngest gather records
  // while the oldest is read out. The flags stay in flops because a bank is
  // cleared whole in one cycle when its gather leaves.
  logic [      1:0][       1:0][Pieces-1:0][HalfElems-1:0] seen_q;
  logic [      1:0][Pieces-1:0]                            half_valid_q;
  logic [HalfW-1:0]                                        record_index;

  assign record_index = record_elem_i[ElemW-1:1];

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    for (genvar h = 0; h < 2; h++) begin : gen_half
      for (genvar p = 0; p < Pieces; p++) begin : gen_piece
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            seen_q[b][h][p] <= '0;
          end else begin
            if (clear_i[b]) begin
              seen_q[b][h][p] <= '0;
            end
            if (record_valid_i && record_bank_i == 1'(b) && record_elem_i[0] == 1'(h)
                && record_piece_i == 2'(p)) begin
              seen_q[b][h][p][record_index] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // A piece recorded in the lookup cycle reads as missing, because the
  // table read may return the old entry. The lookup is repeated.
  for (genvar h = 0; h < 2; h++) begin : gen_valid
    for (genvar p = 0; p < Pieces; p++) begin : gen_piece
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          half_valid_q[h][p] <= 1'b0;
        end else begin
          half_valid_q[h][p] <= seen_q[lookup_bank_i][h][p][half_index[h]]
                                && !clear_i[lookup_bank_i];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  logic [      1:0][FirstW-1:0]           first_data;
  logic [      1:0][Pieces-1:1][RowW-1:0] upper_data;
  logic [AddrW-1:0]                       record_addr;

  assign record_addr = {record_bank_i, record_index};

  for (genvar h = 0; h < 2; h++) begin : gen_table
    logic [AddrW-1:0] lookup_addr;
    logic             record_half;

    assign lookup_addr = {lookup_bank_i, half_index[h]};
    assign record_half = record_valid_i && record_elem_i[0] == 1'(h);

    // First piece with its offset
    ncv_ram_1r1w #(
        .Depth(2 * HalfElems),
        .Width(FirstW)
    ) u_first (
        .clk_i    (clk_i),
        .rd_en_i  (1'b1),
        .rd_addr_i(lookup_addr),
        .rd_data_o(first_data[h]),
        .wr_en_i  (record_half && record_piece_i == 2'd0),
        .wr_addr_i(record_addr),
        .wr_data_i({record_row_i, record_offset_i})
    );

    // Second and third pieces
    for (genvar p = 1; p < Pieces; p++) begin : gen_upper
      ncv_ram_1r1w #(
          .Depth(2 * HalfElems),
          .Width(RowW)
      ) u_upper (
          .clk_i    (clk_i),
          .rd_en_i  (1'b1),
          .rd_addr_i(lookup_addr),
          .rd_data_o(upper_data[h][p]),
          .wr_en_i  (record_half && record_piece_i == 2'(p)),
          .wr_addr_i(record_addr),
          .wr_data_i(record_row_i)
      );
    end
  end

  // Element elem comes from the half of its parity, elem + 1 from the other
  for (genvar j = 0; j < 2; j++) begin : gen_out
    logic half;

    assign half        = lookup_odd_q ^ 1'(j);
    assign valid_o[j]  = half_valid_q[half];
    assign row_o[j][0] = first_data[half][FirstW-1:5];
    assign offset_o[j] = first_data[half][4:0];

    for (genvar p = 1; p < Pieces; p++) begin : gen_piece
      assign row_o[j][p] = upper_data[half][p];
    end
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
      !seen_q[record_bank_i][record_elem_i[0]][record_piece_i][record_index])
  else $error("gather piece %0d recorded twice", record_elem_i);

  a_piece_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i |-> record_piece_i < 2'(Pieces))
  else $error("gather piece index out of range");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
