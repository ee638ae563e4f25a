// ============================================================================
// ncv_issue_fifo.sv
// Beat FIFO whose entries can be discarded in place
// ============================================================================

module ncv_issue_fifo #(
    parameter  int unsigned Depth       = 4,
    parameter  type         data_t      = logic,
    parameter  bit          FallThrough = 1'b1,
    localparam int unsigned PtrW        = $clog2(Depth),
    localparam int unsigned CntW        = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             push_i,
    input  data_t            push_data_i,
    input  logic             pop_i,
    output logic             head_valid_o,
    output data_t            head_o,
    output logic  [PtrW-1:0] head_idx_o,
    output logic  [CntW-1:0] count_o,

    // A discarded entry leaves a hole that is skipped at either end
    output data_t [Depth-1:0] entries_o,
    input  logic  [Depth-1:0] discard_i
);

  data_t [Depth-1:0] mem_q;
  logic  [Depth-1:0] live_q;
  logic  [ PtrW-1:0] rd_q;
  logic  [ PtrW-1:0] wr_q;
  logic  [ CntW-1:0] count_q;

  logic              any_live;
  logic  [ CntW-1:0] lead;
  logic  [ CntW-1:0] trail;
  logic  [ PtrW-1:0] head_idx;
  logic  [ PtrW-1:0] wr_idx;
  logic              bypass;
  logic              store;
  logic              pop_mem;

  // --------------------------------------------------------------------------
  // Holes at the head and the tail
  // --------------------------------------------------------------------------

  // Pointers wrap at Depth, which need not be a power of two. A step never
  // exceeds Depth, so one correction is enough.
  function automatic logic [PtrW-1:0] ptr_add(logic [PtrW-1:0] ptr, logic [CntW-1:0] step);
    logic [CntW:0] sum;
    sum = (CntW + 1)'(ptr) + (CntW + 1)'(step);
    if (sum >= (CntW + 1)'(Depth)) sum = sum - (CntW + 1)'(Depth);
    return PtrW'(sum);
  endfunction

  function automatic logic [PtrW-1:0] ptr_sub(logic [PtrW-1:0] ptr, logic [CntW-1:0] step);
    logic [CntW:0] diff;
    diff = (CntW + 1)'(ptr) - (CntW + 1)'(step);
    if (diff[CntW]) diff = diff + (CntW + 1)'(Depth);
    return PtrW'(diff);
  endfunction

  always_comb begin
    any_live = 1'b0;
    lead     = count_q;
    trail    = '0;
    for (int offset = Depth - 1; offset >= 0; offset--) begin
      if (CntW'(offset) < count_q && live_q[ptr_add(rd_q, CntW'(offset))]) begin
        lead = CntW'(offset);
      end
    end
    for (int offset = 0; offset < Depth; offset++) begin
      if (CntW'(offset) < count_q && live_q[ptr_add(rd_q, CntW'(offset))]) begin
        any_live = 1'b1;
        trail    = count_q - CntW'(offset) - CntW'(1);
      end
    end
  end

  assign head_idx     = ptr_add(rd_q, lead);
  assign wr_idx       = ptr_sub(wr_q, trail);
  assign head_valid_o = any_live || (FallThrough && push_i);

  // Without fall-through the head never shows the push data, even while the
  // FIFO is empty, which keeps the push side off every path from the head.
  assign head_o       = (FallThrough && !any_live) ? push_data_i : mem_q[head_idx];

  assign head_idx_o   = head_idx;
  assign count_o      = count_q;
  assign entries_o    = mem_q;

  assign bypass       = FallThrough && !any_live && push_i && pop_i;
  assign store        = push_i && !bypass;
  assign pop_mem      = pop_i && any_live;

  // --------------------------------------------------------------------------
  // Pointers and storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q    <= '0;
      wr_q    <= '0;
      count_q <= '0;
      live_q  <= '0;
    end else begin
      rd_q <= ptr_add(head_idx, CntW'(pop_mem));
      wr_q <= ptr_add(wr_idx, CntW'(store));
      count_q <= count_q - lead - trail - CntW'(pop_mem) + CntW'(store);
      live_q  <= live_q & ~discard_i & ~((pop_mem ? Depth'(1) : '0) << head_idx) |
                 ((store ? Depth'(1) : '0) << wr_idx);
    end
  end

  always_ff @(posedge clk_i) begin
    if (store) mem_q[wr_idx] <= push_data_i;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if (Depth < 2) begin : g_depth_check
    $error("ncv_issue_fifo: Depth must be at least two");
  end

  assert property (count_q <= CntW'(Depth))
  else $error("FIFO count out of range");

  assert property (store |-> count_q - lead - trail < CntW'(Depth))
  else $error("push into a full FIFO");

  assert property (pop_i |-> head_valid_o)
  else $error("pop from an empty FIFO");

  assert property (pop_mem |-> !discard_i[head_idx])
  else $error("pop of a discarded entry");
`endif

endmodule
