// ============================================================================
// ncv_fpu.sv
// Vector FP unit with operand decode and lane pipes
// ============================================================================

module ncv_fpu
  import ncv_pkg::*;
  import ncv_fpu_pkg::*;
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

  // A unit of fewer lanes takes each beat in passes of Lanes lane words
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW = Passes > 1 ? $clog2(Passes) : 1;
  localparam logic [PassW-1:0] LastPass = PassW'(Passes - 1);

  typedef struct packed {
    logic [Lanes-1:0][LaneBits-1:0] result;
    logic [Lanes-1:0][1:0]          mask;
    logic [Lanes-1:0][1:0][4:0]     flags;
  } pass_out_t;

  // --------------------------------------------------------------------------
  // Configuration check
  // --------------------------------------------------------------------------

  if (Lanes == 0 || Lanes > NumLanes || NumLanes % Lanes != 0) begin : g_cfg_check
    $error("ncv_fpu: Cfg.lanes must divide the beat into whole passes");
  end

  // --------------------------------------------------------------------------
  // Decode and operand selection
  // --------------------------------------------------------------------------

  logic                                   prep_negate_product;
  logic                                   prep_negate_addend;
  logic      [NumLanes-1:0][LaneBits-1:0] prep_a;
  logic      [NumLanes-1:0][LaneBits-1:0] prep_b;
  logic      [NumLanes-1:0][LaneBits-1:0] prep_c;
  logic      [NumLanes-1:0][         1:0] prep_select;
  fpu_meta_t                              prep_meta;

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
  logic                    ready_q;
  logic                    enable;
  logic                    accept;
  logic                    pipe_accept;
  logic                    divsqrt_accept;
  logic                    divsqrt_step;
  logic                    divsqrt_open_q;
  logic                    divsqrt_ready;
  logic                    divsqrt_done;
  logic                    divsqrt_killed;
  logic                    divsqrt_last;
  logic                    out_present;
  logic                    out_last;
  logic      [  PassW-1:0] out_pass_index;
  logic                    queue_full;
  logic      [  PassW-1:0] pass_q;
  logic                    pass_last;
  logic      [FmaStages:0] live_q;
  fpu_meta_t [FmaStages:0] meta_q;
  logic      [FmaStages:0] stage_killed;

  assign out_present = (live_q[FmaStages] && out_last) ||
                       (divsqrt_open_q && divsqrt_done && divsqrt_last);
  assign enable = !out_present || !queue_full;
  assign accept = beat_valid_i && beat_ready_o && !flush_hits(flush_i, beat_i.ctrl.rob_id);

  if (Passes == 1) begin : g_whole
    assign beat_ready_o = ready_q && enable && !divsqrt_open_q &&
                          (!prep_meta.divsqrt || (live_q == '0 && divsqrt_ready));
    assign pipe_accept    = accept && !prep_meta.divsqrt;
    assign divsqrt_accept = accept && prep_meta.divsqrt;
    assign divsqrt_step   = 1'b0;
    assign divsqrt_last   = 1'b1;
    assign pass_q         = '0;
    assign pass_last      = 1'b1;
  end else begin : g_fold
    // Pass pass_q of the beat at the input goes next. A pipelined beat is
    // taken with its last pass. A divide beat is taken when its last pass
    // starts in the lane units, so it stays at the input, held by the
    // handshake, while the earlier passes run.
    logic beat_live;
    logic divsqrt_first;

    assign beat_live = beat_valid_i && !flush_hits(flush_i, beat_i.ctrl.rob_id);
    assign pass_last = pass_q == LastPass;

    // Once the divide beat is taken the pass in the lane units is its last
    assign divsqrt_last = pass_q == '0;

    assign beat_ready_o = prep_meta.divsqrt ? (divsqrt_open_q && divsqrt_done && pass_last) :
                                              (ready_q && enable && !divsqrt_open_q && pass_last);

    assign pipe_accept = beat_live && !prep_meta.divsqrt && ready_q && enable && !divsqrt_open_q;
    assign divsqrt_first = beat_live && prep_meta.divsqrt && ready_q && enable &&
                           !divsqrt_open_q && live_q == '0 && divsqrt_ready && pass_q == '0;
    assign divsqrt_step = beat_live && divsqrt_open_q && divsqrt_done && !divsqrt_last;
    assign divsqrt_accept = divsqrt_first || divsqrt_step;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_q <= '0;
      end else if (pipe_accept || divsqrt_accept) begin
        pass_q <= pass_last ? '0 : pass_q + 1'b1;
      end else if (divsqrt_killed || (!divsqrt_open_q && !beat_live)) begin
        pass_q <= '0;
      end
    end
  end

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

  // Pass of each stage
  if (Passes == 1) begin : g_whole_stages
    assign out_last       = 1'b1;
    assign out_pass_index = '0;
  end else begin : g_fold_stages
    logic [FmaStages:0][PassW-1:0] stage_pass_q;

    always_ff @(posedge clk_i) begin
      if (enable) begin
        if (pipe_accept) begin
          stage_pass_q[0] <= pass_q;
        end
        for (int stage = 1; stage <= FmaStages; stage++) begin
          if (live_q[stage-1]) begin
            stage_pass_q[stage] <= stage_pass_q[stage-1];
          end
        end
      end
    end

    assign out_last       = stage_pass_q[FmaStages] == LastPass;
    assign out_pass_index = stage_pass_q[FmaStages];
  end

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------

  logic    [Lanes-1:0][LaneBits-1:0] pass_a;
  logic    [Lanes-1:0][LaneBits-1:0] pass_b;
  logic    [Lanes-1:0][LaneBits-1:0] pass_c;
  logic    [Lanes-1:0][         1:0] pass_select;
  logic    [Lanes-1:0][LaneBits-1:0] a_q;
  logic    [Lanes-1:0][LaneBits-1:0] b_q;
  logic    [Lanes-1:0][LaneBits-1:0] c_q;
  logic    [Lanes-1:0][         1:0] select_q;
  logic                              negate_product_q;
  logic                              negate_addend_q;
  logic    [      2:0]               rm_q;
  fpu_op_e                           op_q;
  eew_e                              sew_q;

  if (Passes == 1) begin : g_whole_operands
    assign pass_a      = prep_a;
    assign pass_b      = prep_b;
    assign pass_c      = prep_c;
    assign pass_select = prep_select;
  end else begin : g_fold_operands
    assign pass_a      = prep_a[pass_q*Lanes+:Lanes];
    assign pass_b      = prep_b[pass_q*Lanes+:Lanes];
    assign pass_c      = prep_c[pass_q*Lanes+:Lanes];
    assign pass_select = prep_select[pass_q*Lanes+:Lanes];
  end

  always_ff @(posedge clk_i) begin
    if (pipe_accept) begin
      a_q              <= pass_a;
      b_q              <= pass_b;
      c_q              <= pass_c;
      select_q         <= pass_select;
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

  logic                                     fma_in_valid;
  logic                                     misc_in_valid;
  logic                                     cvt_in_valid;
  logic      [Lanes-1:0]                    fma_valid;
  logic      [Lanes-1:0]                    misc_valid;
  logic      [Lanes-1:0]                    cvt_valid;
  logic      [Lanes-1:0][LaneBits-1:0]      fma_result;
  logic      [Lanes-1:0][         1:0][4:0] fma_flags;
  pass_out_t                                misc_out;
  pass_out_t                                cvt_out;

  assign fma_in_valid  = live_q[0] && meta_q[0].fma;
  assign misc_in_valid = live_q[0] && meta_q[0].misc;
  assign cvt_in_valid  = live_q[0] && meta_q[0].cvt;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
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
  pass_out_t [FmaStages:CvtStages] side_q;
  pass_out_t                       side_at_cvt;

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
  fpu_meta_t                                divsqrt_meta_q;
  logic                                     divsqrt_take;
  logic      [Lanes-1:0]                    divsqrt_lane_ready;
  logic      [Lanes-1:0]                    divsqrt_lane_valid;
  logic      [Lanes-1:0][LaneBits-1:0]      divsqrt_result;
  logic      [Lanes-1:0][         1:0][4:0] divsqrt_flags;

  assign divsqrt_killed = divsqrt_open_q && flush_hits(flush_i, divsqrt_meta_q.rob_id);
  assign divsqrt_ready  = &divsqrt_lane_ready;
  assign divsqrt_done   = &divsqrt_lane_valid;
  assign divsqrt_take   = divsqrt_open_q && divsqrt_done && divsqrt_last && enable &&
                          !divsqrt_killed;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_divsqrt
    ncv_fpu_divsqrt u_divsqrt (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .abort_i (divsqrt_killed),
        .valid_i (divsqrt_accept),
        .ready_o (divsqrt_lane_ready[lane]),
        .op_i    (fpu_op_e'(beat_i.ctrl.op)),
        .dual_i  (prep_meta.pair),
        .rm_i    (beat_i.ctrl.frm),
        .a_i     (pass_a[lane]),
        .b_i     (pass_b[lane]),
        .valid_o (divsqrt_lane_valid[lane]),
        .ready_i (divsqrt_take || divsqrt_step),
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

  fpu_meta_t                                   out_meta;
  logic                                        out_live;
  pass_out_t                                   out_pass;
  logic      [NumLanes-1:0][LaneBits-1:0]      out_result;
  logic      [NumLanes-1:0][         1:0][4:0] out_flags;
  logic      [NumLanes-1:0][         1:0]      out_compare;

  // The stages are empty while a divide beat is open
  assign out_meta = divsqrt_open_q ? divsqrt_meta_q : meta_q[FmaStages];
  assign out_live = divsqrt_open_q ? (divsqrt_done && divsqrt_last && !divsqrt_killed) :
                                     (live_q[FmaStages] && out_last && !stage_killed[FmaStages]);

  always_comb begin
    if (out_meta.fma) begin
      out_pass.result = fma_result;
      out_pass.flags  = fma_flags;
    end else if (out_meta.divsqrt) begin
      out_pass.result = divsqrt_result;
      out_pass.flags  = divsqrt_flags;
    end else begin
      out_pass.result = side_q[FmaStages].result;
      out_pass.flags  = side_q[FmaStages].flags;
    end
  end

  assign out_pass.mask = side_q[FmaStages].mask;

  // The earlier passes of a folded beat wait beside the pipe for its last.
  // A pass of a killed beat is left behind and overwritten by the next beat.
  if (Passes == 1) begin : g_whole_merge
    assign out_result  = out_pass.result;
    assign out_flags   = out_pass.flags;
    assign out_compare = out_pass.mask;
  end else begin : g_fold_merge
    pass_out_t [Passes-2:0] held_q;

    always_ff @(posedge clk_i) begin
      if (live_q[FmaStages] && !out_last) begin
        held_q[out_pass_index] <= out_pass;
      end else if (divsqrt_step) begin
        held_q[pass_q-1'b1] <= out_pass;
      end
    end

    for (genvar pass = 0; pass < Passes - 1; pass++) begin : g_held
      assign out_result[pass*Lanes+:Lanes]  = held_q[pass].result;
      assign out_flags[pass*Lanes+:Lanes]   = held_q[pass].flags;
      assign out_compare[pass*Lanes+:Lanes] = held_q[pass].mask;
    end

    assign out_result[LastPass*Lanes+:Lanes]  = out_pass.result;
    assign out_flags[LastPass*Lanes+:Lanes]   = out_pass.flags;
    assign out_compare[LastPass*Lanes+:Lanes] = out_pass.mask;
  end

  // --------------------------------------------------------------------------
  // Merge, status and write-back
  // --------------------------------------------------------------------------

  logic advance;

  assign advance = enable && out_live;

  ncv_fpu_result u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .advance_i     (advance),
      .meta_i        (out_meta),
      .result_i      (out_result),
      .flags_i       (out_flags),
      .compare_i     (out_compare),
      .full_o        (queue_full),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr_o),
      .status_valid_o(status_valid_o),
      .status_o      (status_o),
      .flush_i       (flush_i)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic unused_config;
  assign unused_config = ^{Cfg, fma_valid, misc_valid, cvt_valid, out_pass_index};

  // The shared types follow NcvCfg, and only the lane count may differ
  initial begin
    ncv_cfg_t full_cfg;
    full_cfg       = Cfg;
    full_cfg.lanes = NumLanes;
    assert (full_cfg == NcvCfg)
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

  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (beat_valid_i && !beat_ready_o && !flush_i.valid) |=>
                   (beat_valid_i && $stable(
      beat_i
  )) || flush_i.valid);

  a_known_control :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(beat_ready_o));

  // A folded beat leaves the input between its passes only when flushed
  a_fold_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (pass_q != '0) |-> beat_valid_i || flush_i.valid);

  a_fold_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> (pass_last && (pipe_accept || divsqrt_accept)));
`endif

endmodule
