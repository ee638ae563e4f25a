// ============================================================================
// ncv_fpu.sv
// Floating-point FMA and miscellaneous pipes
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

  // Register stages of ncv_fpu_fma
  localparam int unsigned FmaStages = 5;
  localparam int unsigned NumSlots = 2 * NumLanes;

  typedef struct packed {
    rob_id_t             rob_id;
    logic                first;
    logic                last;
    logic                fma;
    logic                write;
    logic                write_last;
    preg_t               preg;
    logic                beat;
    beat_t               old;
    logic [NumSlots-1:0] take_result;
    logic [NumSlots-1:0] take_ones;
    lane_mask_t          poison;
    elem_idx_t           poison_elem;
  } meta_t;

  // --------------------------------------------------------------------------
  // Decode and operand selection
  // --------------------------------------------------------------------------

  logic                               prep_fma;
  logic                               prep_dual;
  logic                               prep_negate_product;
  logic                               prep_negate_addend;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_a;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_b;
  logic  [NumLanes-1:0][LaneBits-1:0] prep_c;
  meta_t                              prep_meta;

  ncv_fpu_prep u_prep (
      .beat_i          (beat_i),
      .fma_o           (prep_fma),
      .dual_o          (prep_dual),
      .negate_product_o(prep_negate_product),
      .negate_addend_o (prep_negate_addend),
      .a_o             (prep_a),
      .b_o             (prep_b),
      .c_o             (prep_c),
      .take_result_o   (prep_meta.take_result),
      .take_ones_o     (prep_meta.take_ones),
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
  assign prep_meta.fma    = prep_fma;
  assign prep_meta.old    = beat_i.vd;

  // --------------------------------------------------------------------------
  // Stage control
  // --------------------------------------------------------------------------

  // The whole pipe holds only while the result queue is full and its last
  // stage has a beat to push. A beat of a discarded instruction is dropped
  // wherever the flush finds it.
  logic                ready_q;
  logic                enable;
  logic                accept;
  logic                queue_full;
  logic  [FmaStages:0] live_q;
  meta_t [FmaStages:0] meta_q;
  logic  [FmaStages:0] stage_killed;

  assign enable       = !live_q[FmaStages] || !queue_full;
  assign beat_ready_o = ready_q && enable;
  assign accept       = beat_valid_i && beat_ready_o && !flush_hits(flush_i, beat_i.ctrl.rob_id);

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
        live_q <= {live_q[FmaStages-1:0] & ~stage_killed[FmaStages-1:0], accept};
      end else begin
        live_q <= live_q & ~stage_killed;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable) begin
      if (accept) begin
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
  // Lane FMAs
  // --------------------------------------------------------------------------

  logic [NumLanes-1:0][LaneBits-1:0] a_q, b_q, c_q;
  logic       dual_q;
  logic       negate_product_q;
  logic       negate_addend_q;
  logic [2:0] rm_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      a_q              <= prep_a;
      b_q              <= prep_b;
      c_q              <= prep_c;
      dual_q           <= prep_dual;
      negate_product_q <= prep_negate_product;
      negate_addend_q  <= prep_negate_addend;
      rm_q             <= beat_i.ctrl.frm;
    end
  end

  logic                                   fma_in_valid;
  logic [NumLanes-1:0]                    fma_valid;
  logic [NumLanes-1:0][LaneBits-1:0]      fma_result;
  logic [NumLanes-1:0][         1:0][4:0] fma_flags;

  assign fma_in_valid = live_q[0] && meta_q[0].fma;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    ncv_fpu_fma u_fma (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable),
        .valid_i         (fma_in_valid),
        .dual_i          (dual_q),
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
  end

  // --------------------------------------------------------------------------
  // Merge
  // --------------------------------------------------------------------------

  meta_t   out_meta;
  logic    out_live;
  beat_t   merged;
  fflags_t beat_flags;

  assign out_meta = meta_q[FmaStages];
  assign out_live = live_q[FmaStages] && !stage_killed[FmaStages];

  always_comb begin
    beat_flags = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (out_meta.take_result[slot]) begin
        merged[slot*32+:32] = fma_result[slot/2][(slot%2)*32+:32];
        beat_flags          = beat_flags | fma_flags[slot/2][slot%2];
      end else if (out_meta.take_ones[slot]) begin
        merged[slot*32+:32] = '1;
      end else begin
        merged[slot*32+:32] = out_meta.old[slot*32+:32];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Per-instruction flags and status
  // --------------------------------------------------------------------------

  logic      advance;
  fflags_t   flags_q;
  logic      poison_q;
  elem_idx_t poison_elem_q;
  fflags_t   flags_total;
  logic      poison_total;
  elem_idx_t poison_elem_total;
  logic      beat_poison;

  assign advance     = enable && out_live;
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

  // An op other than the FMA family completes with an illegal-instruction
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
    if (!out_meta.fma) begin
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

  assign push_data.preg   = out_meta.preg;
  assign push_data.beat   = out_meta.beat;
  assign push_data.data   = merged;
  assign push_data.poison = out_meta.poison;
  assign push_data.rob_id = out_meta.rob_id;
  assign push_data.last   = out_meta.write_last;

  assign queue_full       = queue_valid_q[QueueDepth-1];
  assign push             = advance && out_meta.write;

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
  assign unused_config = ^{Cfg, fma_valid[NumLanes-1:1]};

  initial begin
    assert (Cfg == NcvCfg)
    else $error("ncv_fpu: the shared types are sized for NcvCfg");
  end

  a_fma_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (live_q[FmaStages] && out_meta.fma) |->
                   fma_valid[0]);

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
