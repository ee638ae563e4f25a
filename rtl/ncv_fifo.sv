// ============================================================================
// ncv_fifo.sv
// Flop-based synchronous FIFO with flush
// ============================================================================

module ncv_fifo #(
    parameter int unsigned Depth = 4,
    parameter type         T     = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic push_valid_i,
    output logic push_ready_o,
    input  T     push_data_i,

    output logic pop_valid_o,
    input  logic pop_ready_i,
    output T     pop_data_o,

    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);

  T                  mem_q    [Depth];
  logic [  PtrW-1:0] rd_ptr_q;
  logic [  PtrW-1:0] wr_ptr_q;
  logic [CountW-1:0] count_q;
  logic              push;
  logic              pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = mem_q[rd_ptr_q];
  assign count_o      = count_q;

  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // Data flops carry no reset, because a slot is read only after a push.
  always_ff @(posedge clk_i) begin
    if (push && !clear_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  count_bound_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth));

  no_overflow_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    push_valid_i && !clear_i && (count_q == CountW'(Depth)) |-> !push
  );

  pointer_gap_a :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    (count_q == '0) || (count_q == CountW'(Depth)) || (rd_ptr_q != wr_ptr_q)
  );
`endif

endmodule
