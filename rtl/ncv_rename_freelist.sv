// ============================================================================
// ncv_rename_freelist.sv
// Free-register FIFO of one parity with checkpointed head
// ============================================================================

module ncv_rename_freelist #(
    parameter  int unsigned Depth     = 32,
    parameter  int unsigned InitCount = 16,
    parameter  int unsigned InitFirst = 16,
    parameter  int unsigned MaxPop    = 8,
    parameter  int unsigned MaxPush   = 8,
    localparam int unsigned RowW      = $clog2(Depth),
    localparam int unsigned PtrW      = RowW + 1,
    localparam int unsigned PopW      = $clog2(MaxPop + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Speculative allocation
    output logic [  PtrW-1:0]           count_o,
    output logic [  PtrW-1:0]           head_o,
    output logic [MaxPop-1:0][RowW-1:0] pop_row_o,
    input  logic [  PopW-1:0]           pop_count_i,

    // Release at commit
    input logic [MaxPush-1:0]           push_valid_i,
    input logic [MaxPush-1:0][RowW-1:0] push_row_i,
    input logic [   PopW-1:0]           commit_pop_count_i,

    // Head restore
    input logic            restore_ckpt_i,
    input logic [PtrW-1:0] restore_head_i,
    input logic            restore_commit_i,

    // Rows between head and tail, for the rename invariant
    output logic [Depth-1:0] free_rows_o
);

  typedef logic [RowW-1:0] row_t;
  typedef logic [PtrW-1:0] ptr_t;

  row_t [Depth-1:0] entry_q;
  ptr_t             head_q;
  ptr_t             head_d;
  ptr_t             tail_q;
  ptr_t             tail_d;
  ptr_t             commit_head_q;
  ptr_t             commit_head_d;

  // --------------------------------------------------------------------------
  // Allocation side
  // --------------------------------------------------------------------------

  assign count_o = tail_q - head_q;
  assign head_o  = head_q;

  for (genvar slot = 0; slot < MaxPop; slot++) begin : g_pop
    row_t pop_index;
    assign pop_index       = head_q[RowW-1:0] + row_t'(slot);
    assign pop_row_o[slot] = entry_q[pop_index];
  end

  // --------------------------------------------------------------------------
  // Release side
  // --------------------------------------------------------------------------

  // Each released row lands at the tail plus the number of valid pushes
  // ahead of it, so the rows of one commit stay in group order.
  ptr_t [MaxPush-1:0] push_ptr;
  ptr_t               push_total;

  always_comb begin
    push_total = '0;
    for (int slot = 0; slot < MaxPush; slot++) begin
      push_ptr[slot] = tail_q + push_total;
      push_total     = push_total + ptr_t'(push_valid_i[slot]);
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  always_comb begin
    tail_d        = tail_q + push_total;
    commit_head_d = commit_head_q + ptr_t'(commit_pop_count_i);
    head_d        = head_q + ptr_t'(pop_count_i);

    if (restore_commit_i) begin
      head_d = commit_head_d;
    end else if (restore_ckpt_i) begin
      head_d = restore_head_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      commit_head_q <= '0;
      tail_q        <= ptr_t'(InitCount);
    end else begin
      head_q        <= head_d;
      commit_head_q <= commit_head_d;
      tail_q        <= tail_d;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Depth; index++) begin
        entry_q[index] <= (index < InitCount) ? row_t'(InitFirst + index) : '0;
      end
    end else begin
      for (int slot = 0; slot < MaxPush; slot++) begin
        if (push_valid_i[slot]) begin
          entry_q[push_ptr[slot][RowW-1:0]] <= push_row_i[slot];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Free rows
  // --------------------------------------------------------------------------

  logic [Depth-1:0] in_window;

  always_comb begin
    free_rows_o = '0;
    for (int index = 0; index < Depth; index++) begin
      in_window[index] = {1'b0, row_t'(index) - head_q[RowW-1:0]} < count_o;
      if (in_window[index]) begin
        free_rows_o[entry_q[index]] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  ptr_t commit_count;
  logic window_distinct;

  assign commit_count = tail_q - commit_head_q;

  // Pairwise compares rather than a count, which the solvers handle far
  // better
  always_comb begin
    window_distinct = 1'b1;
    for (int first = 0; first < Depth; first++) begin
      for (int second = first + 1; second < Depth; second++) begin
        if (in_window[first] && in_window[second] && entry_q[first] == entry_q[second]) begin
          window_distinct = 1'b0;
        end
      end
    end
  end

  // Yosys reads these one-expression forms for the proofs
`ifdef FORMAL
  assert property (@(posedge clk_i) !rst_ni || count_o <= ptr_t'(Depth));
  assert property (@(posedge clk_i) !rst_ni || commit_count <= ptr_t'(Depth));
  assert property (@(posedge clk_i) !rst_ni || count_o <= commit_count);
  assert property (@(posedge clk_i) !rst_ni || window_distinct);
  assert property (@(posedge clk_i) !rst_ni || ptr_t'(pop_count_i) <= count_o);
  assert property (@(posedge clk_i) !rst_ni || !(restore_ckpt_i || restore_commit_i) ||
                   pop_count_i == '0);
`else
  // Occupancy from either head never exceeds the depth
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= ptr_t'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_count <= ptr_t'(Depth));
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_o <= commit_count);

  // Rows between head and tail are distinct
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_distinct);

  // No pop beyond the free rows
  assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_t'(pop_count_i) <= count_o);

  // No allocation while a head is restored
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (restore_ckpt_i || restore_commit_i) |-> pop_count_i == '0);
`endif
`endif

endmodule
