// ============================================================================
// ncv_issue_payload.sv
// Queue payload in flops, read by a one-hot select
// ============================================================================

module ncv_issue_payload #(
    parameter  int unsigned Entries = 8,
    parameter  type         data_t  = logic,
    localparam int unsigned IdxW    = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             wr_en_i,
    input logic  [IdxW-1:0] wr_idx_i,
    input data_t            wr_data_i,

    input  logic  [Entries-1:0] read_i,
    output data_t               rd_data_o
);

  data_t [Entries-1:0] mem_q;

  always_ff @(posedge clk_i) begin
    if (wr_en_i) mem_q[wr_idx_i] <= wr_data_i;
  end

  always_comb begin
    rd_data_o = '0;
    for (int idx = 0; idx < Entries; idx++) begin
      if (read_i[idx]) rd_data_o |= mem_q[idx];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property ($onehot0(read_i))
  else $error("payload read of more than one entry");
`endif

endmodule
