// ============================================================================
// ncv_fpu_result.sv
// FP result merge, status and write queue
// ============================================================================

module ncv_fpu_result
  import ncv_pkg::*;
  import ncv_fpu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Beat leaving the lane pipes
    input  logic                                        advance_i,
    input  fpu_meta_t                                   meta_i,
    input  logic      [NumLanes-1:0][LaneBits-1:0]      result_i,
    input  logic      [NumLanes-1:0][         1:0][4:0] flags_i,
    input  logic      [NumLanes-1:0][         1:0]      compare_i,
    output logic                                        full_o,

    // VRF write port
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    // Status to the ROB
    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i
);

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------

  logic    executed;
  beat_t   fresh;
  beat_t   merged;
  fflags_t beat_flags;
  logic    queue_full;

  assign executed = meta_i.fma || meta_i.misc || meta_i.cvt || meta_i.divsqrt;

  // A narrowing group packs the low word of each lane into both halves, and
  // its chunk policy picks the half it owns.
  always_comb begin
    logic [HalfBits-1:0] packed_words;
    for (int lane = 0; lane < NumLanes; lane++) begin
      packed_words[lane*32+:32] = result_i[lane][31:0];
    end
    fresh = meta_i.narrow ? {packed_words, packed_words} : result_i;
  end

  always_comb begin
    for (int chunk = 0; chunk < FpuChunks; chunk++) begin
      if (meta_i.take_result[chunk]) begin
        merged[chunk*16+:16] = fresh[chunk*16+:16];
      end else if (meta_i.take_ones[chunk]) begin
        merged[chunk*16+:16] = '1;
      end else begin
        merged[chunk*16+:16] = meta_i.old[chunk*16+:16];
      end
    end
  end

  always_comb begin
    beat_flags = '0;
    for (int slot = 0; slot < FpuSlots; slot++) begin
      if (meta_i.slot_active[slot]) begin
        beat_flags = beat_flags | flags_i[slot/2][slot%2];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Narrowing pairs and mask results
  // --------------------------------------------------------------------------

  // An even narrowing group keeps its half until the odd group completes the
  // destination beat.
  logic [ HalfBits-1:0] narrow_low_q;
  logic [HalfLanes-1:0] narrow_low_poison_q;

  always_ff @(posedge clk_i) begin
    if (advance_i && meta_i.narrow && !meta_i.egrp[0]) begin
      narrow_low_q        <= merged[HalfBits-1:0];
      narrow_low_poison_q <= meta_i.poison[HalfLanes-1:0];
    end
  end

  // Compare bits of group g land at bit g * E of the mask result. The result
  // starts as ones, so every tail bit is written as one.
  logic       [         7:0] group_bits;
  logic       [MaskBits-1:0] mask_acc_q;
  logic       [MaskBits-1:0] mask_acc_d;
  lane_mask_t                mask_poison_q;
  lane_mask_t                mask_poison_d;

  always_comb begin
    for (int elem = 0; elem < 8; elem++) begin
      logic [2:0] slot;
      logic       compare_bit;
      slot = meta_i.pair ? 3'(elem) : 3'(2 * elem);
      compare_bit = meta_i.pair ? compare_i[elem/2][elem%2] : compare_i[elem%NumLanes][0];
      if (meta_i.slot_active[slot]) begin
        group_bits[elem] = compare_bit;
      end else if (meta_i.slot_ones[slot]) begin
        group_bits[elem] = 1'b1;
      end else begin
        group_bits[elem] = meta_i.mask_old[elem];
      end
    end
  end

  always_comb begin
    mask_acc_d    = meta_i.first ? '1 : mask_acc_q;
    mask_poison_d = (meta_i.first ? '0 : mask_poison_q) | meta_i.poison;
    for (int bit_index = 0; bit_index < MaskBits; bit_index++) begin
      if (meta_i.pair && (int'(meta_i.egrp) == bit_index / 8)) begin
        mask_acc_d[bit_index] = group_bits[bit_index%8];
      end else if (!meta_i.pair && (int'(meta_i.egrp) == bit_index / 4)) begin
        mask_acc_d[bit_index] = group_bits[bit_index%4];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && meta_i.mask_dest) begin
      mask_acc_q    <= mask_acc_d;
      mask_poison_q <= mask_poison_d;
    end
  end

  // --------------------------------------------------------------------------
  // Per-instruction flags and status
  // --------------------------------------------------------------------------

  fflags_t flags_q;
  logic    poison_q;
  fflags_t flags_total;
  logic    poison_total;
  logic    beat_poison;

  assign beat_poison = |meta_i.poison;

  always_comb begin
    flags_total  = beat_flags;
    poison_total = beat_poison;
    if (!meta_i.first) begin
      flags_total  = flags_q | beat_flags;
      poison_total = poison_q || beat_poison;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q  <= '0;
      poison_q <= 1'b0;
    end else if (advance_i) begin
      flags_q  <= flags_total;
      poison_q <= poison_total;
    end
  end

  // An op that no pipe executes completes with an illegal-instruction
  // exception, which takes priority over a hardware error. A hardware error
  // reports element 0, because the destination is written whole.
  logic    status_valid_q;
  status_t status_q;
  status_t status_d;

  always_comb begin
    status_d              = '0;
    status_d.rob_id       = meta_i.rob_id;
    status_d.cause        = CauseNone;
    status_d.fflags       = flags_total;
    status_d.scalar_valid = 1'b0;
    if (!executed) begin
      status_d.exc    = 1'b1;
      status_d.cause  = CauseIllegalInsn;
      status_d.fflags = '0;
    end else if (poison_total) begin
      status_d.exc   = 1'b1;
      status_d.cause = CauseHwError;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= advance_i && meta_i.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i && meta_i.last) begin
      status_q <= status_d;
    end
  end

  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  // --------------------------------------------------------------------------
  // Result queue
  // --------------------------------------------------------------------------

  // Two entries, head at index 0. A killed entry is popped without a write.
  localparam int unsigned QueueDepth = 2;

  vrf_wr_req_t [QueueDepth-1:0] queue_q;
  logic        [QueueDepth-1:0] queue_valid_q;
  logic        [QueueDepth-1:0] queue_live_q;
  logic        [QueueDepth-1:0] queue_killed;
  vrf_wr_req_t                  push_data;
  logic                         push;
  logic                         pop;

  // A compare writes its all-ones tail beat first and the mask beat last
  always_comb begin
    push_data.preg   = meta_i.preg;
    push_data.beat   = meta_i.beat;
    push_data.data   = merged;
    push_data.poison = meta_i.poison;
    push_data.rob_id = meta_i.rob_id;
    push_data.last   = meta_i.write_last;
    if (meta_i.narrow) begin
      push_data.data   = {merged[BeatBits-1:HalfBits], narrow_low_q};
      push_data.poison = {meta_i.poison[NumLanes-1:HalfLanes], narrow_low_poison_q};
    end else if (meta_i.mask_dest) begin
      push_data.data   = meta_i.beat ? '1 : beat_t'({{(BeatBits - MaskBits) {1'b1}}, mask_acc_d});
      push_data.poison = meta_i.beat ? '0 : mask_poison_d;
    end
  end

  assign queue_full = queue_valid_q[QueueDepth-1];
  assign full_o     = queue_full;
  assign push       = advance_i && meta_i.write;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue_kill
    assign queue_killed[entry] = flush_hits(flush_i, queue_q[entry].rob_id);
  end

  assign wr_valid_o = queue_valid_q[0] && queue_live_q[0] && !queue_killed[0];
  assign wr_o       = queue_q[0];
  assign pop        = queue_valid_q[0] && (wr_ready_i || !wr_valid_o);

  logic [QueueDepth-1:0] valid_shifted;
  logic [QueueDepth-1:0] live_shifted;
  logic [QueueDepth-1:0] push_slot;

  always_comb begin
    valid_shifted = pop ? {1'b0, queue_valid_q[QueueDepth-1:1]} : queue_valid_q;
    live_shifted  = queue_live_q & ~queue_killed;
    live_shifted  = pop ? {1'b0, live_shifted[QueueDepth-1:1]} : live_shifted;
    push_slot     = '0;
    if (push) begin
      push_slot = valid_shifted[0] ? 2'b10 : 2'b01;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_live_q  <= '0;
    end else begin
      queue_valid_q <= valid_shifted | push_slot;
      queue_live_q  <= live_shifted | push_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      queue_q[0] <= queue_q[1];
    end
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (push_slot[entry]) begin
        queue_q[entry] <= push_data;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !queue_full);

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid_o && !wr_ready_i) |=> ($stable(
      wr_o
  ) && (wr_valid_o || flush_i.valid)));

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {wr_valid_o, status_valid_o, full_o}
  ));

  a_queue_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid_q[1] |-> queue_valid_q[0]);
`endif

endmodule
