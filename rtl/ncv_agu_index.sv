// ============================================================================
// ncv_agu_index.sv
// Indexed element walk and index reads
// ============================================================================

module ncv_agu_index
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Instruction start and drop
    input logic                     start_i,
    input logic                     stop_i,
    input logic                     finish_i,
    input xlen_t                    base_i,
    input elem_idx_t                vstart_i,
    input vl_t                      vl_i,
    input seg_size_t                size_i,
    input eew_e                     index_eew_i,
    input preg_t     [MaxGroup-1:0] index_preg_i,

    // Index beats through the unit's VRF read port
    input  logic        rd_enable_i,
    output logic        rd_valid_o,
    output vrf_rd_req_t rd_req_o,
    input  logic        rd_gnt_i,
    input  logic        rd_rsp_valid_i,
    input  vrf_rd_rsp_t rd_rsp_i,

    // Element activity, valid from mask_ready_i on
    input logic            mask_ready_i,
    input logic [Vlen-1:0] live_i,
    input logic [Vlen-1:0] poison_i,

    // One element piece per request
    output logic                   req_valid_o,
    input  logic                   req_take_i,
    output logic      [VaddrW-1:0] req_vaddr_o,
    output logic                   req_live_o,
    output logic                   req_poison_o,
    output elem_idx_t              req_elem_o,
    output logic      [       1:0] req_piece_o,
    output logic      [       4:0] req_offset_o,
    output logic                   req_shared_o,
    output logic                   req_final_o
);

  localparam int unsigned Depth = 4;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned BlockW = VaddrW - 5;
  localparam int unsigned GroupByteW = ElemW + 3;

  typedef struct packed {
    beat_t      data;
    lane_mask_t poison;
  } index_beat_t;

  // ==========================================================================
  // Instruction state
  // ==========================================================================

  logic                       running_q;
  xlen_t                      base_q;
  vl_t                        vl_q;
  seg_size_t                  size_q;
  eew_e                       index_eew_q;
  preg_t     [  MaxGroup-1:0] index_preg_q;
  logic      [GroupByteW-1:0] start_pos;
  logic      [GroupByteW-1:0] last_pos;

  assign start_pos = GroupByteW'(vstart_i) << index_eew_i;
  assign last_pos  = GroupByteW'(vl_i - vl_t'(1)) << index_eew_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (start_i) begin
      running_q <= 1'b1;
    end else if (stop_i || (req_take_i && req_final_o)) begin
      running_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      base_q       <= base_i;
      vl_q         <= vl_i;
      size_q       <= size_i;
      index_eew_q  <= index_eew_i;
      index_preg_q <= index_preg_i;
    end
  end

  // ==========================================================================
  // Index beat fetch
  // ==========================================================================

  // Beats are requested in order while the buffer, counting reads still in
  // flight, has room
  logic        [      BeatIdxW-1:0] fetch_beat_q;
  logic        [      BeatIdxW-1:0] fetch_last_q;
  logic                             fetch_more_q;
  logic        [VrfReadLatency-1:0] track_q;
  index_beat_t [         Depth-1:0] buffer_q;
  logic        [          PtrW-1:0] write_ptr_q;
  logic        [          PtrW-1:0] read_ptr_q;
  logic        [            PtrW:0] stored_q;
  logic        [            PtrW:0] in_flight;
  logic                             rd_fire;
  logic                             rsp_take;
  logic                             pop;

  always_comb begin
    in_flight = '0;
    for (int s = 0; s < VrfReadLatency; s++) begin
      in_flight += (PtrW + 1)'(track_q[s]);
    end
  end

  assign rd_valid_o    = running_q && fetch_more_q && rd_enable_i && !stop_i
                         && (stored_q + in_flight < (PtrW + 1)'(Depth));
  assign rd_req_o.preg = index_preg_q[fetch_beat_q[BeatIdxW-1:1]];
  assign rd_req_o.beat = fetch_beat_q[0];
  assign rd_fire = rd_valid_o && rd_gnt_i;
  assign rsp_take = track_q[VrfReadLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_more_q <= 1'b0;
      track_q      <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      stored_q     <= '0;
    end else if (start_i || stop_i) begin
      fetch_more_q <= start_i;
      track_q      <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      stored_q     <= '0;
    end else begin
      track_q <= {track_q[VrfReadLatency-2:0], rd_fire};
      if (rd_fire && fetch_beat_q == fetch_last_q) fetch_more_q <= 1'b0;
      if (rsp_take) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= read_ptr_q + 1'b1;
      stored_q <= stored_q + (PtrW + 1)'(rsp_take) - (PtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      fetch_beat_q <= BeatIdxW'(start_pos >> 5);
      fetch_last_q <= BeatIdxW'(last_pos >> 5);
    end else if (rd_fire) begin
      fetch_beat_q <= fetch_beat_q + 1'b1;
    end
    if (rsp_take) begin
      buffer_q[write_ptr_q] <= '{data: rd_rsp_i.data, poison: rd_rsp_i.poison};
    end
  end

  // ==========================================================================
  // Element address
  // ==========================================================================

  // The index is zero-extended to XLEN and added to the base in the cycle
  // the element leaves the buffer
  vl_t                      elem_q;
  logic        [       4:0] index_pos;
  logic        [       5:0] index_end;
  index_beat_t              head;
  xlen_t                    index_value;
  logic                     index_poison;
  logic                     elem_avail;
  logic                     elem_load;

  logic                     piece_valid_q;
  logic        [VaddrW-1:0] addr_q;
  elem_idx_t                piece_elem_q;
  logic        [       1:0] piece_q;
  logic                     live_q;
  logic                     poison_q;
  logic                     last_elem_q;
  logic                     split;
  logic                     piece_done;

  assign head       = buffer_q[read_ptr_q];
  assign index_pos  = 5'(elem_q << index_eew_q);
  assign index_end  = 6'(index_pos) + (6'd1 << index_eew_q);
  assign elem_avail = running_q && mask_ready_i && (stored_q != '0) && (elem_q < vl_q);
  assign piece_done = req_take_i && !split;
  assign elem_load  = elem_avail && (!piece_valid_q || piece_done) && !stop_i;
  assign pop        = elem_load && (index_end == 6'd32 || elem_q + vl_t'(1) == vl_q);

  always_comb begin
    index_value = xlen_t'(head.data >> {index_pos, 3'd0});
    unique case (index_eew_q)
      Ew8:     index_value = xlen_t'(index_value[7:0]);
      Ew16:    index_value = xlen_t'(index_value[15:0]);
      Ew32:    index_value = xlen_t'(index_value[31:0]);
      default: ;
    endcase
    index_poison = head.poison[index_pos[4:3]];
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      elem_q <= vl_t'(vstart_i);
    end else if (elem_load) begin
      elem_q <= elem_q + vl_t'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      piece_valid_q <= 1'b0;
    end else if (start_i || stop_i) begin
      piece_valid_q <= 1'b0;
    end else if (elem_load) begin
      piece_valid_q <= 1'b1;
    end else if (piece_done) begin
      piece_valid_q <= 1'b0;
    end
  end

  // An inactive element keeps the buffer walk but never faults on its index
  always_ff @(posedge clk_i) begin
    if (elem_load) begin
      addr_q       <= VaddrW'(base_q + index_value);
      piece_elem_q <= elem_q[ElemW-1:0];
      piece_q      <= '0;
      live_q       <= live_i[elem_q[ElemW-1:0]];
      poison_q     <= live_i[elem_q[ElemW-1:0]] && (poison_i[elem_q[ElemW-1:0]] || index_poison);
      last_elem_q  <= elem_q + vl_t'(1) == vl_q;
    end else if (req_take_i && split) begin
      piece_q <= piece_q + 2'd1;
    end
  end

  // ==========================================================================
  // Element pieces and read sharing
  // ==========================================================================

  // A piece in the block of the last read piece shares its read. A poisoned
  // piece never shares, because its address is not known.
  logic              prev_valid_q;
  logic [BlockW-1:0] prev_block_q;
  logic [BlockW-1:0] piece_block;

  assign split       = piece_pieces(addr_q[4:0], size_q) > piece_q + 2'd1;
  assign piece_block = addr_q[VaddrW-1:5] + BlockW'(piece_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
      prev_block_q <= '0;
    end else if (start_i || stop_i) begin
      prev_valid_q <= 1'b0;
    end else if (req_take_i && live_q && !poison_q) begin
      prev_valid_q <= 1'b1;
      prev_block_q <= piece_block;
    end
  end

  assign req_valid_o  = running_q && piece_valid_q;
  assign req_vaddr_o  = {piece_block, 5'd0};
  assign req_live_o   = live_q;
  assign req_poison_o = poison_q;
  assign req_elem_o   = piece_elem_q;
  assign req_piece_o  = piece_q;
  assign req_offset_o = addr_q[4:0];
  assign req_shared_o = live_q && !poison_q && prev_valid_q && (piece_block == prev_block_q);
  assign req_final_o  = (last_elem_q && !split) || finish_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Assertions sample the reset, which Verilator reports as a reset net used
  // both asynchronously and synchronously.
  /* verilator lint_off SYNCASYNCNET */

  take_valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o);

  no_restart_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !running_q || stop_i);

  buffer_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_take |-> stored_q < (PtrW + 1)'(Depth) || pop);

  index_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_take |-> rd_rsp_valid_i);

  pop_stored_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> stored_q != '0);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
