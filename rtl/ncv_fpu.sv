// ============================================================================
// ncv_fpu.sv
// Vector FP unit with lane pipes, element policy and write-back
// ============================================================================

module ncv_fpu
  import ncv_pkg::*;
#(
    parameter ncv_cfg_t Cfg = NcvCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Operand stream
    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  opnd_beat_t beat_i,

    // VRF write port
    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    // Status to the ROB
    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i
);

  // Register stages from the operand registers to the output of each pipe
  localparam int unsigned FmaStages = 5;
  localparam int unsigned MiscStages = 1;
  localparam int unsigned CvtStages = 2;
  localparam int unsigned NumSlots = 2 * NumLanes;
  localparam int unsigned NumChunks = BeatBits / 16;
  localparam int unsigned HalfBits = BeatBits / 2;
  localparam int unsigned HalfLanes = NumLanes / 2;

  // FP elements are at least 32 bits, so a mask result fits in 128 bits
  localparam int unsigned MaskBits = MaxGroup * Vlen / 32;

  typedef struct packed {
    rob_id_t              rob_id;
    logic                 first;
    logic                 last;
    logic                 fma;
    logic                 misc;
    logic                 cvt;
    logic                 divsqrt;
    logic                 narrow;
    logic                 mask_dest;
    logic                 pair;
    beat_idx_t            egrp;
    logic                 write;
    logic                 write_last;
    preg_t                preg;
    logic                 beat;
    beat_t                old;
    logic [NumSlots-1:0]  slot_active;
    logic [NumSlots-1:0]  slot_ones;
    logic [NumChunks-1:0] take_result;
    logic [NumChunks-1:0] take_ones;
    logic [7:0]           mask_old;
    lane_mask_t           poison;
    elem_idx_t            poison_elem;
  } meta_t;

  typedef struct packed {
    logic [NumLanes-1:0][LaneBits-1:0] result;
    logic [NumLanes-1:0][1:0]          mask;
    logic [NumLanes-1:0][1:0][4:0]     flags;
  } lane_out_t;

  // --------------------------------------------------------------------------
  // Decode and operand selection
  // --------------------------------------------------------------------------

  logic                               prep_negate_product;
  logic                               prep_negate_addend;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_a;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_b;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_c;
  logic  [NumLanes-1:0][         1:0] prep_select;
  meta_t                              prep_meta;

  ncv_fpu_prep u_prep (
      .beat_i          (beat_i),
      .fma_o           (prep_meta.fma),
      .misc_o          (prep_meta.misc),
      .cvt_o           (prep_meta.cvt),
      .divsqrt_o       (prep_meta.divsqrt),
      .narrow_o        (prep_meta.narrow),
      .mask_dest_o     (prep_meta.mask_dest),
      .pair_o          (prep_meta.pair),
      .negate_product_o(prep_negate_product),
      .negate_addend_o (prep_negate_addend),
      .a_o             (prep_a),
      .b_o             (prep_b),
      .c_o             (prep_c),
      .select_o        (prep_select),
      .slot_active_o   (prep_meta.slot_active),
      .slot_ones_o     (prep_meta.slot_ones),
      .take_result_o   (prep_meta.take_result),
      .take_ones_o     (prep_meta.take_ones),
      .mask_old_o      (prep_meta.mask_old),
      .poison_o        (prep_meta.poison),
      .poison_elem_o   (prep_meta.poison_elem),
      .write_o         (prep_meta.write),
      .write_last_o    (prep_meta.write_last),
      .preg_o          (prep_meta.preg),
      .beat_o          (prep_meta.beat)
  );

  assign prep_meta.rob_id = beat_i.ctrl.rob_id;
  assign prep_meta.first  = beat_i.first;
  assign prep_meta.last   = beat_i.last;
  assign prep_meta.egrp   = beat_i.egrp;
  assign prep_meta.old    = beat_i.vd;

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  // Every pipelined op takes the FMA depth, so beats leave in the order they
  // came. The whole pipe holds only while the result queue is full and a
  // beat waits to be pushed. A beat of a discarded instruction is dropped
  // wherever the flush finds it.
  //
  // A divide or square-root beat bypasses the stages. It is taken only when
  // the stages are empty and no other divide beat is open, and no beat is
  // taken behind it until its result is pushed, which keeps program order.
  logic                ready_q;
  logic                enable;
  logic                accept;
  logic                pipe_accept;
  logic                divsqrt_accept;
  logic                divsqrt_open_q;
  logic                divsqrt_ready;
  logic                divsqrt_done;
  logic                out_present;
  logic                queue_full;
  logic  [FmaStages:0] live_q;
  meta_t [FmaStages:0] meta_q;
  logic  [FmaStages:0] stage_killed;

  assign out_present = live_q[FmaStages] || (divsqrt_open_q && divsqrt_done);
  assign enable = !out_present || !queue_full;
  assign beat_ready_o = ready_q && enable && !divsqrt_open_q &&
                        (!prep_meta.divsqrt || (live_q == '0 && divsqrt_ready));
  assign accept = beat_valid_i && beat_ready_o && !flush_hits(flush_i, beat_i.ctrl.rob_id);
  assign pipe_accept = accept && !prep_meta.divsqrt;
  assign divsqrt_accept = accept && prep_meta.divsqrt;

  for (genvar stage = 0; stage <= FmaStages; stage++) begin : g_killed
    assign stage_killed[stage] = flush_hits(flush_i, meta_q[stage].rob_id);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      live_q  <= '0;
    end else begin
      ready_q <= 1'b1;
      if (enable) begin
        live_q <= {live_q[FmaStages-1:0] & ~stage_killed[FmaStages-1:0], pipe_accept};
      end else begin
        live_q <= live_q & ~stage_killed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable) begin
      if (pipe_accept) begin
        meta_q[0] <= prep_meta;
      end
      for (int stage = 1; stage <= FmaStages; stage++) begin
        if (live_q[stage-1]) begin
          meta_q[stage] <= meta_q[stage-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------

  logic    [NumLanes-1:0][LaneBits-1:0] a_q;
  logic    [NumLanes-1:0][LaneBits-1:0] b_q;
  logic    [NumLanes-1:0][LaneBits-1:0] c_q;
  logic    [NumLanes-1:0][         1:0] select_q;
  logic                                 negate_product_q;
  logic                                 negate_addend_q;
  logic    [         2:0]               rm_q;
  fpu_op_e                              op_q;
  eew_e                                 sew_q;

  always_ff @(posedge clk_i) begin
    if (pipe_accept) begin
      a_q              <= prep_a;
      b_q              <= prep_b;
      c_q              <= prep_c;
      select_q         <= prep_select;
      negate_product_q <= prep_negate_product;
      negate_addend_q  <= prep_negate_addend;
      rm_q             <= beat_i.ctrl.frm;
      op_q             <= fpu_op_e'(beat_i.ctrl.op);
      sew_q            <= beat_i.ctrl.sew;
    end
  end

  // --------------------------------------------------------------------------
  // Lane pipes
  // --------------------------------------------------------------------------

  logic                                        fma_in_valid;
  logic                                        misc_in_valid;
  logic                                        cvt_in_valid;
  logic      [NumLanes-1:0]                    fma_valid;
  logic      [NumLanes-1:0]                    misc_valid;
  logic      [NumLanes-1:0]                    cvt_valid;
  logic      [NumLanes-1:0][LaneBits-1:0]      fma_result;
  logic      [NumLanes-1:0][         1:0][4:0] fma_flags;
  lane_out_t                                   misc_out;
  lane_out_t                                   cvt_out;

  assign fma_in_valid  = live_q[0] && meta_q[0].fma;
  assign misc_in_valid = live_q[0] && meta_q[0].misc;
  assign cvt_in_valid  = live_q[0] && meta_q[0].cvt;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    ncv_fpu_fma u_fma (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable),
        .valid_i         (fma_in_valid),
        .dual_i          (meta_q[0].pair),
        .rm_i            (rm_q),
        .negate_product_i(negate_product_q),
        .negate_addend_i (negate_addend_q),
        .a_i             (a_q[lane]),
        .b_i             (b_q[lane]),
        .c_i             (c_q[lane]),
        .valid_o         (fma_valid[lane]),
        .result_o        (fma_result[lane]),
        .flags_o         (fma_flags[lane])
    );

    ncv_fpu_misc u_misc (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(enable),
        .valid_i (misc_in_valid),
        .op_i    (op_q),
        .dual_i  (meta_q[0].pair),
        .rm_i    (rm_q),
        .a_i     (a_q[lane]),
        .b_i     (b_q[lane]),
        .select_i(select_q[lane]),
        .valid_o (misc_valid[lane]),
        .result_o(misc_out.result[lane]),
        .mask_o  (misc_out.mask[lane]),
        .flags_o (misc_out.flags[lane])
    );

    ncv_fpu_cvt u_cvt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(enable),
        .valid_i (cvt_in_valid),
        .op_i    (op_q),
        .sew_i   (sew_q),
        .rm_i    (rm_q),
        .a_i     (a_q[lane]),
        .valid_o (cvt_valid[lane]),
        .result_o(cvt_out.result[lane]),
        .flags_o (cvt_out.flags[lane])
    );

    assign cvt_out.mask[lane] = '0;
  end

  // Misc and conversion results ride a shared delay line to the FMA depth.
  // Misc results enter it at stage 2 and conversion results replace them
  // there, because a stage holds one beat.
  lane_out_t [FmaStages:CvtStages] side_q;
  lane_out_t                       side_at_cvt;

  assign side_at_cvt = meta_q[CvtStages].cvt ? cvt_out : side_q[CvtStages];

  always_ff @(posedge clk_i) begin
    if (enable) begin
      if (live_q[MiscStages] && meta_q[MiscStages].misc) begin
        side_q[MiscStages+1] <= misc_out;
      end
      for (int stage = CvtStages + 1; stage <= FmaStages; stage++) begin
        if (live_q[stage-1] && !meta_q[stage-1].fma) begin
          side_q[stage] <= (stage == CvtStages + 1) ? side_at_cvt : side_q[stage-1];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Divide and square root
  // --------------------------------------------------------------------------

  // Each lane unit takes one lane word per operation. The beat is open from
  // its acceptance until its result is pushed or its instruction is flushed.
  meta_t                                   divsqrt_meta_q;
  logic                                    divsqrt_killed;
  logic                                    divsqrt_take;
  logic  [NumLanes-1:0]                    divsqrt_lane_ready;
  logic  [NumLanes-1:0]                    divsqrt_lane_valid;
  logic  [NumLanes-1:0][LaneBits-1:0]      divsqrt_result;
  logic  [NumLanes-1:0][         1:0][4:0] divsqrt_flags;

  assign divsqrt_killed = divsqrt_open_q && flush_hits(flush_i, divsqrt_meta_q.rob_id);
  assign divsqrt_ready  = &divsqrt_lane_ready;
  assign divsqrt_done   = &divsqrt_lane_valid;
  assign divsqrt_take   = divsqrt_open_q && divsqrt_done && enable && !divsqrt_killed;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_divsqrt
    ncv_fpu_divsqrt u_divsqrt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .abort_i (divsqrt_killed),
        .valid_i (divsqrt_accept),
        .ready_o (divsqrt_lane_ready[lane]),
        .op_i    (fpu_op_e'(beat_i.ctrl.op)),
        .dual_i  (prep_meta.pair),
        .rm_i    (beat_i.ctrl.frm),
        .a_i     (prep_a[lane]),
        .b_i     (prep_b[lane]),
        .valid_o (divsqrt_lane_valid[lane]),
        .ready_i (divsqrt_take),
        .result_o(divsqrt_result[lane]),
        .flags_o (divsqrt_flags[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divsqrt_open_q <= 1'b0;
    end else if (divsqrt_accept) begin
      divsqrt_open_q <= 1'b1;
    end else if (divsqrt_take || divsqrt_killed) begin
      divsqrt_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (divsqrt_accept) begin
      divsqrt_meta_q <= prep_meta;
    end
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------

  meta_t                                     out_meta;
  logic                                      out_live;
  logic                                      out_execute;
  logic    [NumLanes-1:0][LaneBits-1:0]      out_result;
  logic    [NumLanes-1:0][         1:0][4:0] out_flags;
  beat_t                                     fresh;
  beat_t                                     merged;
  fflags_t                                   beat_flags;

  // The stages are empty while a divide beat is open
  assign out_meta = divsqrt_open_q ? divsqrt_meta_q : meta_q[FmaStages];
  assign out_live = divsqrt_open_q ? (divsqrt_done && !divsqrt_killed) :
                                     (live_q[FmaStages] && !stage_killed[FmaStages]);
  assign out_execute = out_meta.fma || out_meta.misc || out_meta.cvt || out_meta.divsqrt;

  always_comb begin
    if (out_meta.fma) begin
      out_result = fma_result;
      out_flags  = fma_flags;
    end else if (out_meta.divsqrt) begin
      out_result = divsqrt_result;
      out_flags  = divsqrt_flags;
    end else begin
      out_result = side_q[FmaStages].result;
      out_flags  = side_q[FmaStages].flags;
    end
  end

  // A narrowing group packs the low word of each lane into both halves, and
  // its chunk policy picks the half it owns.
  always_comb begin
    logic [HalfBits-1:0] packed_words;
    for (int lane = 0; lane < NumLanes; lane++) begin
      packed_words[lane*32+:32] = out_result[lane][31:0];
    end
    fresh = out_meta.narrow ? {packed_words, packed_words} : out_result;
  end

  always_comb begin
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      if (out_meta.take_result[chunk]) begin
        merged[chunk*16+:16] = fresh[chunk*16+:16];
      end else if (out_meta.take_ones[chunk]) begin
        merged[chunk*16+:16] = '1;
      end else begin
        merged[chunk*16+:16] = out_meta.old[chunk*16+:16];
      end
    end
  end

  always_comb begin
    beat_flags = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (out_meta.slot_active[slot]) begin
        beat_flags = beat_flags | out_flags[slot/2][slot%2];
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
  logic                 advance;

  assign advance = enable && out_live;

  always_ff @(posedge clk_i) begin
    if (advance && out_meta.narrow && !out_meta.egrp[0]) begin
      narrow_low_q        <= merged[HalfBits-1:0];
      narrow_low_poison_q <= out_meta.poison[HalfLanes-1:0];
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
      slot = out_meta.pair ? 3'(elem) : 3'(2 * elem);
      compare_bit = out_meta.pair ? side_q[FmaStages].mask[elem/2][elem%2] :
                                    side_q[FmaStages].mask[elem%NumLanes][0];
      if (out_meta.slot_active[slot]) begin
        group_bits[elem] = compare_bit;
      end else if (out_meta.slot_ones[slot]) begin
        group_bits[elem] = 1'b1;
      end else begin
        group_bits[elem] = out_meta.mask_old[elem];
      end
    end
  end

  always_comb begin
    mask_acc_d    = out_meta.first ? '1 : mask_acc_q;
    mask_poison_d = (out_meta.first ? '0 : mask_poison_q) | out_meta.poison;
    for (int bit_index = 0; bit_index < MaskBits; bit_index++) begin
      if (out_meta.pair && (int'(out_meta.egrp) == bit_index / 8)) begin
        mask_acc_d[bit_index] = group_bits[bit_index%8];
      end else if (!out_meta.pair && (int'(out_meta.egrp) == bit_index / 4)) begin
        mask_acc_d[bit_index] = group_bits[bit_index%4];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && out_meta.mask_dest) begin
      mask_acc_q    <= mask_acc_d;
      mask_poison_q <= mask_poison_d;
    end
  end

  // --------------------------------------------------------------------------
  // Per-instruction flags and status
  // --------------------------------------------------------------------------

  fflags_t   flags_q;
  logic      poison_q;
  elem_idx_t poison_elem_q;
  fflags_t   flags_total;
  logic      poison_total;
  elem_idx_t poison_elem_total;
  logic      beat_poison;

  assign beat_poison = |out_meta.poison;

  always_comb begin
    flags_total       = beat_flags;
    poison_total      = beat_poison;
    poison_elem_total = out_meta.poison_elem;
    if (!out_meta.first) begin
      flags_total  = flags_q | beat_flags;
      poison_total = poison_q || beat_poison;
      if (poison_q) begin
        poison_elem_total = poison_elem_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flags_q       <= '0;
      poison_q      <= 1'b0;
      poison_elem_q <= '0;
    end else if (advance) begin
      flags_q       <= flags_total;
      poison_q      <= poison_total;
      poison_elem_q <= poison_elem_total;
    end
  end

  // An op that no pipe executes completes with an illegal-instruction
  // exception, which takes priority over a hardware error.
  logic    status_valid_q;
  status_t status_q;
  status_t status_d;

  always_comb begin
    status_d              = '0;
    status_d.rob_id       = out_meta.rob_id;
    status_d.cause        = CauseNone;
    status_d.fflags       = flags_total;
    status_d.scalar_valid = 1'b0;
    if (!out_execute) begin
      status_d.exc    = 1'b1;
      status_d.cause  = CauseIllegalInsn;
      status_d.fflags = '0;
    end else if (poison_total) begin
      status_d.exc      = 1'b1;
      status_d.cause    = CauseHwError;
      status_d.exc_elem = poison_elem_total;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
    end else begin
      status_valid_q <= advance && out_meta.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance && out_meta.last) begin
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
    push_data.preg   = out_meta.preg;
    push_data.beat   = out_meta.beat;
    push_data.data   = merged;
    push_data.poison = out_meta.poison;
    push_data.rob_id = out_meta.rob_id;
    push_data.last   = out_meta.write_last;
    if (out_meta.narrow) begin
      push_data.data   = {merged[BeatBits-1:HalfBits], narrow_low_q};
      push_data.poison = {out_meta.poison[NumLanes-1:HalfLanes], narrow_low_poison_q};
    end else if (out_meta.mask_dest) begin
      push_data.data   = out_meta.beat ? '1 : beat_t'({{(BeatBits - MaskBits) {1'b1}}, mask_acc_d});
      push_data.poison = out_meta.beat ? '0 : mask_poison_d;
    end
  end

  assign queue_full = queue_valid_q[QueueDepth-1];
  assign push       = advance && out_meta.write;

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
  logic unused_config;
  assign unused_config = ^{
    Cfg, fma_valid[NumLanes-1:1], misc_valid[NumLanes-1:1], cvt_valid[NumLanes-1:1]
  };

  initial begin
    assert (Cfg == NcvCfg)
    else $error("ncv_fpu: the shared types are sized for NcvCfg");
  end

  a_fma_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[FmaStages] && out_meta.fma) |->
                   fma_valid[0]);

  a_misc_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (live_q[MiscStages] && meta_q[MiscStages].misc) |-> misc_valid[0]);

  a_cvt_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (live_q[CvtStages] && meta_q[CvtStages].cvt) |-> cvt_valid[0]);

  // A compare writes its two mask beats on different groups
  a_mask_groups :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_valid_i && prep_meta.mask_dest && beat_i.first) |-> !beat_i.last);

  a_divsqrt_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divsqrt_open_q |-> (live_q == '0));

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !queue_full);

  a_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (wr_valid_o && !wr_ready_i) |=> ($stable(
      wr_o
  ) && (wr_valid_o || flush_i.valid)));

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_valid_i && !beat_ready_o && !flush_i.valid) |=>
                   (beat_valid_i && $stable(
      beat_i
  )) || flush_i.valid);

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {beat_ready_o, wr_valid_o, status_valid_o}
  ));

  a_queue_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid_q[1] |-> queue_valid_q[0]);
`endif

endmodule
