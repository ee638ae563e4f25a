// ============================================================================
// ncv_vrf_arb.sv
// Rotating-priority arbiter for register file banks
// ============================================================================

module ncv_vrf_arb #(
    parameter int unsigned Ports = 4
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Ports-1:0] req_i,
    output logic [Ports-1:0] gnt_o
);

  // --------------------------------------------------------------------------
  // Priority mask
  // --------------------------------------------------------------------------
  // mask_q holds the ports above the last winner, which are served first.
  logic [Ports-1:0] mask_q;
  logic [Ports-1:0] mask_d;
  logic [Ports-1:0] masked_req;
  logic [Ports-1:0] candidates;

  assign masked_req = req_i & mask_q;
  assign candidates = (|masked_req) ? masked_req : req_i;

  // Lowest set bit
  assign gnt_o      = candidates & (~candidates + Ports'(1));

  assign mask_d     = ~(gnt_o | (gnt_o - Ports'(1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (|gnt_o) begin
      mask_q <= mask_d;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  gnt_onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o));

  gnt_requested_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);

  gnt_work_conserving_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> (|gnt_o));
`endif

endmodule
