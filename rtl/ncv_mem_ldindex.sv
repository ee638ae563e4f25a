// ============================================================================
// ncv_mem_ldindex.sv
// Load row and offset of each gather element
// ============================================================================

module ncv_mem_ldindex
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Pieces taken from the channel
    input logic                   record_valid_i,
    input elem_idx_t              record_elem_i,
    input logic                   record_upper_i,
    input logic      [LdRowW-1:0] record_row_i,
    input logic      [       4:0] record_offset_i,
    input logic                   clear_i,

    // Lookup, answered in the next cycle
    input  elem_idx_t              lookup_elem_i,
    output logic                   lower_valid_o,
    output logic                   upper_valid_o,
    output logic      [LdRowW-1:0] lower_row_o,
    output logic      [       4:0] offset_o,
    output logic      [LdRowW-1:0] upper_row_o
);

  localparam int unsigned Elems = Vlen;
  localparam int unsigned LowerW = LdRowW + 5;

  // --------------------------------------------------------------------------
  // Recorded pieces
  // --------------------------------------------------------------------------

  logic [Elems-1:0] lower_seen_q;
  logic [Elems-1:0] upper_seen_q;
  logic             lower_valid_q;
  logic             upper_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_seen_q <= '0;
      upper_seen_q <= '0;
    end else begin
      if (clear_i) begin
        lower_seen_q <= '0;
        upper_seen_q <= '0;
      end
      if (record_valid_i && !record_upper_i) begin
        lower_seen_q[record_elem_i] <= 1'b1;
      end
      if (record_valid_i && record_upper_i) begin
        upper_seen_q[record_elem_i] <= 1'b1;
      end
    end
  end

  // A piece recorded in the lookup cycle reads as missing, because the
  // table read may return the old entry. The lookup is repeated.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lower_valid_q <= 1'b0;
      upper_valid_q <= 1'b0;
    end else begin
      lower_valid_q <= lower_seen_q[lookup_elem_i] && !clear_i;
      upper_valid_q <= upper_seen_q[lookup_elem_i] && !clear_i;
    end
  end

  assign lower_valid_o = lower_valid_q;
  assign upper_valid_o = upper_valid_q;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------

  logic [LowerW-1:0] lower_data;

  ncv_ram_1r1w #(
      .Depth(Elems),
      .Width(LowerW)
  ) u_lower (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(lookup_elem_i),
      .rd_data_o(lower_data),
      .wr_en_i  (record_valid_i && !record_upper_i),
      .wr_addr_i(record_elem_i),
      .wr_data_i({record_row_i, record_offset_i})
  );

  ncv_ram_1r1w #(
      .Depth(Elems),
      .Width(LdRowW)
  ) u_upper (
      .clk_i    (clk_i),
      .rd_en_i  (1'b1),
      .rd_addr_i(lookup_elem_i),
      .rd_data_o(upper_row_o),
      .wr_en_i  (record_valid_i && record_upper_i),
      .wr_addr_i(record_elem_i),
      .wr_data_i(record_row_i)
  );

  assign lower_row_o = lower_data[LowerW-1:5];
  assign offset_o    = lower_data[4:0];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  a_record_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && !clear_i |->
      !(record_upper_i ? upper_seen_q[record_elem_i] : lower_seen_q[record_elem_i]))
  else $error("gather piece %0d recorded twice", record_elem_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
