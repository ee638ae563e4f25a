// ============================================================================
// ncv_agu_stride.sv
// Strided element walk and request merging
// ============================================================================

module ncv_agu_stride
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Instruction start and drop
    input logic      start_i,
    input logic      stop_i,
    input xlen_t     base_i,
    input xlen_t     stride_i,
    input elem_idx_t vstart_i,
    input vl_t       vl_i,
    input seg_size_t size_i,
    input logic      share_i,

    // Element activity, valid from mask_ready_i on
    input logic            mask_ready_i,
    input logic [Vlen-1:0] live_i,
    input logic [Vlen-1:0] poison_i,

    // Completed request
    output logic                   req_valid_o,
    input  logic                   req_take_i,
    output logic      [VaddrW-1:0] req_vaddr_o,
    output logic                   req_live_o,
    output logic                   req_poison_o,
    output elem_idx_t              req_low_o,
    output elem_idx_t              req_first_o,
    output logic      [       1:0] req_piece_o,
    output logic      [       4:0] req_offset_o,
    output logic                   req_final_o
);

  localparam int unsigned BlockW = VaddrW - 5;

  // ==========================================================================
  // Element walk
  // ==========================================================================

  // The walk visits one element piece per cycle: an element (or segment)
  // that runs into later 32-byte blocks is visited once per block.
  logic                   running_q;
  logic                   resume_q;
  vl_t                    elem_q;
  logic      [VaddrW-1:0] addr_q;
  logic      [       1:0] piece_q;
  xlen_t                  stride_q;
  vl_t                    vl_q;
  seg_size_t              size_q;
  logic                   share_q;
  logic      [BlockW-1:0] piece_block;
  logic                   split;
  logic                   walk_end;
  logic                   piece_live;
  logic                   piece_poison;

  logic                   acc_valid_q;
  logic      [BlockW-1:0] acc_block_q;
  elem_idx_t              acc_first_q;
  logic      [       1:0] acc_piece_q;
  logic      [       4:0] acc_offset_q;
  logic                   acc_live_q;
  logic                   acc_poison_q;
  elem_idx_t              acc_low_q;

  logic                   merge;
  logic                   walk_go;
  logic                   advance;

  assign piece_block  = addr_q[VaddrW-1:5] + BlockW'(piece_q);
  assign split        = piece_pieces(addr_q[4:0], size_q) > piece_q + 2'd1;
  assign walk_end     = elem_q >= vl_q;
  assign piece_live   = live_i[elem_q[ElemW-1:0]];
  assign piece_poison = poison_i[elem_q[ElemW-1:0]];

  // Pieces in one block share a request only when share_i was set. Merged
  // elements with overlapping bytes would reach memory as one access.
  assign merge        = !acc_valid_q || (share_q && piece_block == acc_block_q);
  assign walk_go      = running_q && !resume_q && mask_ready_i;
  assign req_valid_o  = running_q && mask_ready_i && acc_valid_q && (walk_end || !merge);
  assign advance      = walk_go && !walk_end && (merge || req_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      resume_q  <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
      resume_q  <= (vstart_i != '0);
    end else begin
      if (stop_i || (req_take_i && walk_end)) running_q <= 1'b0;
      resume_q <= 1'b0;
    end
  end

  // A resumed access starts at base + stride * vstart, which keeps it from
  // walking the skipped elements. The 9 by 64 bit product is taken from the
  // registered operands in the cycle after start, which the walk waits for,
  // because behind the micro-op input it misses the clock.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      elem_q   <= vl_t'(vstart_i);
      addr_q   <= base_i;
      piece_q  <= '0;
      stride_q <= stride_i;
      vl_q     <= vl_i;
      size_q   <= size_i;
      share_q  <= share_i;
    end else if (resume_q) begin
      addr_q <= addr_q + stride_q * xlen_t'(elem_q);
    end else if (advance) begin
      if (split) begin
        piece_q <= piece_q + 2'd1;
      end else begin
        elem_q  <= elem_q + vl_t'(1);
        addr_q  <= addr_q + stride_q;
        piece_q <= '0;
      end
    end
  end

  // ==========================================================================
  // Request merge
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
    end else if (start_i || stop_i) begin
      acc_valid_q <= 1'b0;
    end else if (advance) begin
      acc_valid_q <= 1'b1;
    end else if (req_take_i) begin
      acc_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && merge && acc_valid_q) begin
      acc_live_q   <= acc_live_q || piece_live;
      acc_poison_q <= acc_poison_q || piece_poison;
      if (!acc_live_q && piece_live) begin
        acc_low_q <= elem_q[ElemW-1:0];
      end
    end else if (advance) begin
      acc_block_q  <= piece_block;
      acc_first_q  <= elem_q[ElemW-1:0];
      acc_piece_q  <= piece_q;
      acc_offset_q <= addr_q[4:0];
      acc_live_q   <= piece_live;
      acc_poison_q <= piece_poison;
      acc_low_q    <= elem_q[ElemW-1:0];
    end
  end

  assign req_vaddr_o  = {acc_block_q, 5'd0};
  assign req_live_o   = acc_live_q;
  assign req_poison_o = acc_poison_q;
  assign req_low_o    = acc_low_q;
  assign req_first_o  = acc_first_q;
  assign req_piece_o  = acc_piece_q;
  // A later piece names where its element starts in the first block, which
  // the store engine needs to place its bytes
  assign req_offset_o = (acc_piece_q != '0) ? acc_offset_q : '0;
  assign req_final_o  = walk_end;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */
  a_take_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o)
  else $error("strided request taken before it was complete");

  a_no_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q || stop_i)
  else $error("strided walk restarted while running");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
