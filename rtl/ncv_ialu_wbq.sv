// ============================================================================
// ncv_ialu_wbq.sv
// Result queue toward one VRF write port
// ============================================================================

module ncv_ialu_wbq
  import ncv_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    input  logic        push_valid_i,
    output logic        push_ready_o,
    input  vrf_wr_req_t push_i,

    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  vrf_wr_req_t              entry_q     [Depth];
  logic        [ Depth-1:0] killed_q;
  logic        [  PtrW-1:0] head_q;
  logic        [  PtrW-1:0] tail_q;
  logic        [CountW-1:0] count_q;
  logic                     push;
  logic                     pop;
  logic                     head_killed;

  // A killed entry leaves the queue without a write
  assign head_killed  = killed_q[head_q] || flush_hits(flush_i, entry_q[head_q].rob_id);
  assign push_ready_o = count_q != CountW'(Depth);
  assign wr_valid_o   = count_q != '0 && !head_killed;
  assign wr_o         = entry_q[head_q];
  assign push         = push_valid_i && push_ready_o;
  assign pop          = count_q != '0 && (head_killed || wr_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      killed_q <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (flush_hits(flush_i, entry_q[e].rob_id)) killed_q[e] <= 1'b1;
      end
      if (push) begin
        killed_q[tail_q] <= flush_hits(flush_i, push_i.rob_id);
        tail_q           <= tail_q + PtrW'(1);
      end
      if (pop) head_q <= head_q + PtrW'(1);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) entry_q[tail_q] <= push_i;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial
    assert (Depth == (1 << PtrW))
    else $fatal(1, "Depth must be a power of two");

  property p_write_held;
    @(posedge clk_i) disable iff (!rst_ni) wr_valid_o && !wr_ready_i |=> (wr_valid_o && $stable(
        wr_o
    )) || flush_i.valid;
  endproperty
  assert property (p_write_held);

  property p_no_overflow;
    @(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth);
  endproperty
  assert property (p_no_overflow);
`endif

endmodule
