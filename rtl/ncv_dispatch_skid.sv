// ============================================================================
// ncv_dispatch_skid.sv
// Dispatch input buffer with tag kill and resolve
// ============================================================================

module ncv_dispatch_skid
  import ncv_pkg::*;
#(
    parameter type         entry_t = ncv_dispatch_req_t,
    parameter int unsigned Depth   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Write side
    input  logic     push_i,
    input  entry_t   push_data_i,
    input  tag_set_t push_tags_i,
    input  logic     init_done_i,
    output logic     ready_o,

    // Read side
    output logic     head_valid_o,
    output entry_t   head_data_o,
    output tag_set_t head_tags_o,
    input  logic     pop_i,

    // Discards and tag updates
    input logic clear_i,
    input logic kill_valid_i,
    input tag_t kill_tag_i,
    input logic resolve_valid_i,
    input tag_t resolve_tag_i
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;

  entry_t   [Depth-1:0] data_q;
  tag_set_t [Depth-1:0] tags_q;
  ptr_t                 rd_ptr_q;
  ptr_t                 rd_ptr_d;
  count_t               count_q;
  count_t               count_d;
  logic                 ready_q;

  // --------------------------------------------------------------------------
  // Kill from the oldest entry holding the tag
  // --------------------------------------------------------------------------

  count_t               kept;
  count_t               kept_after_kill;
  ptr_t                 wr_ptr;

  always_comb begin
    kept_after_kill = count_q;
    for (int pos = Depth - 1; pos >= 0; pos--) begin
      if ((count_t'(pos) < count_q) && tags_q[ptr_t'(rd_ptr_q+ptr_t'(pos))][kill_tag_i]) begin
        kept_after_kill = count_t'(pos);
      end
    end
  end

  always_comb begin
    if (clear_i) begin
      kept = '0;
    end else if (kill_valid_i) begin
      kept = kept_after_kill;
    end else begin
      kept = count_q;
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and ready
  // --------------------------------------------------------------------------

  assign wr_ptr   = ptr_t'(rd_ptr_q + ptr_t'(kept));
  assign rd_ptr_d = ptr_t'(rd_ptr_q + ptr_t'(pop_i));
  assign count_d  = kept - count_t'(pop_i) + count_t'(push_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
      ready_q  <= init_done_i && (count_d < count_t'(Depth));
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      data_q[wr_ptr] <= push_data_i;
    end
  end

  // A resolve clears the tag from stored entries only, as the entry pushed in
  // the same cycle is younger than the resolved branch.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q <= '0;
    end else begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (resolve_valid_i) begin
          tags_q[slot][resolve_tag_i] <= 1'b0;
        end
      end
      if (push_i) begin
        tags_q[wr_ptr] <= push_tags_i;
      end
    end
  end

  assign ready_o      = ready_q;
  assign head_valid_o = count_q != '0;
  assign head_data_o  = data_q[rd_ptr_q];
  assign head_tags_o  = tags_q[rd_ptr_q];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Depth >= 2 && (Depth & (Depth - 1)) == 0)
    else $error("ncv_dispatch_skid: Depth must be a power of two of at least 2");
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth))
  else $error("skid count %0d above depth", count_q);

  a_push_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> ready_q && (count_q < count_t'(Depth)))
  else $error("skid push without room");

  a_ready_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> count_q < count_t'(Depth))
  else $error("skid ready while full");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> head_valid_o && !clear_i && !kill_valid_i)
  else $error("skid pop of an empty or discarded head");

  // Checked at the release, because a reset that is low from time zero has
  // no falling edge and the first edge in reset still samples start-up state
  a_no_ready_after_reset :
  assert property (@(posedge clk_i) $rose(rst_ni) |-> !ready_o)
  else $error("skid ready as reset ends");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
