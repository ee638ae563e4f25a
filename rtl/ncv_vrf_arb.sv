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
  logic [Ports-1:0] gnt_masked;
  logic [Ports-1:0] gnt_any;

  // Ports below each port that hold a bit
  function automatic logic [Ports-1:0] below(logic [Ports-1:0] bits);
    logic [Ports-1:0] seen;
    seen = '0;
    for (int port = 1; port < Ports; port++) seen[port] = seen[port-1] | bits[port-1];
    return seen;
  endfunction

  // Both candidate sets are resolved side by side and the mask only picks the
  // result, which keeps the request ports off a carry chain
  assign masked_req = req_i & mask_q;
  assign gnt_masked = masked_req & ~below(masked_req);
  assign gnt_any    = req_i & ~below(req_i);
  assign gnt_o      = (masked_req != '0) ? gnt_masked : gnt_any;

  assign mask_d     = below(gnt_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (|req_i) begin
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
