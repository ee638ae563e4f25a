// ============================================================================
// ncv_ialu_mul_pipe.sv
// Multiply-add pipe and iterative divider over one, two or four lanes
// ============================================================================

module ncv_ialu_mul_pipe
  import ncv_pkg::*;
  import ncv_ialu_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic       beat_valid_i,
    output logic       beat_ready_o,
    input  opnd_beat_t beat_i,

    output logic        wr_valid_o,
    input  logic        wr_ready_i,
    output vrf_wr_req_t wr_o,

    output logic    status_valid_o,
    output status_t status_o,

    input flush_t flush_i
);

  // Registers inside the multiply lanes; the third stage ends at the queue
  localparam int unsigned MulStages = 2;

  // A beat takes one pass per group of Lanes lanes
  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW  = Passes > 1 ? $clog2(Passes) : 1;

  // Old destination already resolved to ones or old value per byte
  typedef struct packed {
    rob_id_t              rob_id;
    logic                 last;
    logic                 first;
    logic [BeatBytes-1:0] new_bytes;
    group_flags_t         take_new;
    eew_e                 work_eew;
    beat_t                fallback;
    lane_mask_t           new_poison;
    lane_mask_t           fallback_poison;
    preg_t                dest_preg;
    logic                 dest_beat;
  } mul_meta_t;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  // The shared control struct also carries fields for the FP and memory pipes
  /* verilator lint_off UNUSEDSIGNAL */
  exec_ctrl_t        ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  mul_decode_t       decode;
  logic              is_div;
  logic              is_widen;
  logic              vd_multiplicand;
  eew_e              work_eew;
  logic        [1:0] src_factor;
  div_ctrl_t         div_ctrl;

  assign ctrl            = beat_i.ctrl;
  assign decode          = mul_decode(ctrl.op, ctrl.sew, ctrl.vxrm);
  assign is_div          = decode.is_div;
  assign is_widen        = decode.is_widen;
  assign vd_multiplicand = decode.vd_multiplicand;
  assign src_factor      = decode.src_factor;
  assign div_ctrl        = decode.div;
  assign work_eew        = is_widen ? eew_e'(ctrl.sew + 2'd1) : ctrl.sew;

  // --------------------------------------------------------------------------
  // Operands and element policy
  // --------------------------------------------------------------------------

  lane_word_t   [   Lanes-1:0] lane_a;
  lane_word_t   [   Lanes-1:0] lane_b;
  lane_flags_t  [NumLanes-1:0] lane_active;
  lane_mask_t                  src_poison;
  elem_policy_t                policy;
  mul_meta_t                   meta_in;

  logic         [     ElemW:0] group_base;
  logic         [         5:0] group_count;

  assign group_base = (ElemW + 1)'(beat_i.egrp) << (5 - work_eew);
  assign group_count = 6'(32 >> work_eew);
  assign policy = element_policy(
      group_base,
      group_count,
      ctrl.vl,
      ctrl.vstart,
      1'b0,
      beat_i.mask,
      ctrl.masked,
      ctrl.vta,
      ctrl.vma
  );

  assign lane_active = split_lanes(policy.take_new, work_eew);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      src_poison[l] = (vd_multiplicand ? beat_i.vd_poison[l] :
                       beat_i.vs2_poison[part_lane(src_factor, beat_i.egrp[2:0], 2'(l))]) ||
          (!ctrl.use_scalar && beat_i.vs1_poison[part_lane(src_factor, beat_i.egrp[2:0], 2'(l))]) ||
          (decode.mul.accumulate && (vd_multiplicand ? beat_i.vs2_poison[l] : beat_i.vd_poison[l]));
    end
  end

  always_comb begin
    logic [BeatBytes-1:0] ones_bytes;
    meta_in.rob_id    = ctrl.rob_id;
    meta_in.last      = beat_i.last;
    meta_in.first     = beat_i.first;
    meta_in.take_new  = policy.take_new;
    meta_in.work_eew  = work_eew;
    meta_in.new_bytes = group_bytes(policy.take_new, work_eew);
    ones_bytes        = group_bytes(policy.take_ones, work_eew);
    meta_in.fallback  = byte_bits(ones_bytes) | (~byte_bits(ones_bytes) & beat_i.vd);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      meta_in.new_poison[l]      = (|meta_in.new_bytes[8*l+:8] && src_poison[l]) ||
                                   (ctrl.masked && beat_i.mask_poison);
      meta_in.fallback_poison[l] = (|(~meta_in.new_bytes[8*l+:8] & ~ones_bytes[8*l+:8]) &&
                                    beat_i.vd_poison[l]) || (ctrl.masked && beat_i.mask_poison);
    end
    meta_in.dest_preg = ctrl.vd_preg[beat_i.egrp[BeatIdxW-1:1]];
    meta_in.dest_beat = beat_i.egrp[0];
  end

  // --------------------------------------------------------------------------
  // Flow control
  // --------------------------------------------------------------------------

  // The multiply stages advance together. A divide holds the input until
  // it is done, and its result waits for the multiply stages to drain, so
  // results leave in order. With fewer lanes than the beat, the beat is held
  // at the input until its last pass enters, and only the last pass waits
  // for the queue.
  logic       [MulStages-1:0]            stage_valid_q;
  mul_meta_t  [MulStages-1:0]            stage_meta_q;
  logic       [MulStages-1:0][PassW-1:0] stage_pass_q;
  logic       [    PassW-1:0]            pass_q;
  logic                                  div_busy_q;
  mul_meta_t                             div_meta_q;
  logic       [    PassW-1:0]            div_pass_q;
  logic       [    Lanes-1:0]            div_in_ready;
  logic       [    Lanes-1:0]            div_out_valid;
  lane_word_t [    Lanes-1:0]            div_result;
  logic                                  queue_ready;
  logic                                  input_dropped;
  logic                                  last_pass;
  logic                                  out_last;
  logic                                  div_last;
  logic                                  mul_advance;
  logic                                  mul_issue;
  logic                                  mul_accept;
  logic                                  mul_partial;
  logic                                  div_start;
  logic                                  div_accept;
  logic                                  div_partial;
  logic                                  div_abort;
  logic                                  div_fire;
  logic                                  mul_fire;

  logic       [MulStages-1:0]            stage_killed;

  always_comb begin
    for (int unsigned s = 0; s < MulStages; s++) begin
      stage_killed[s] = flush_hits(flush_i, stage_meta_q[s].rob_id);
    end
  end

  assign last_pass = Passes == 1 || pass_q == PassW'(Passes - 1);
  assign out_last = Passes == 1 || stage_pass_q[MulStages-1] == PassW'(Passes - 1);
  assign div_last = Passes == 1 || div_pass_q == PassW'(Passes - 1);

  assign input_dropped = beat_valid_i && flush_hits(flush_i, ctrl.rob_id);
  assign mul_fire = stage_valid_q[MulStages-1] && out_last && queue_ready;
  assign mul_partial = stage_valid_q[MulStages-1] && !out_last;
  assign mul_advance = !stage_valid_q[MulStages-1] || mul_fire || mul_partial;
  assign mul_issue = beat_valid_i && !input_dropped && !is_div && !div_busy_q && mul_advance;
  assign mul_accept = mul_issue && last_pass;
  assign div_start = beat_valid_i && !input_dropped && is_div && !div_busy_q && &div_in_ready;
  assign div_accept = div_start && last_pass;
  assign div_abort = div_busy_q && flush_hits(flush_i, div_meta_q.rob_id);
  assign div_fire      = div_busy_q && div_last && &div_out_valid && stage_valid_q == '0 &&
                         queue_ready && !div_abort;
  assign div_partial = div_busy_q && !div_last && &div_out_valid && !div_abort;
  assign beat_ready_o = input_dropped || mul_accept || div_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      div_busy_q    <= 1'b0;
    end else begin
      if (mul_advance) begin
        stage_valid_q <= {stage_valid_q[MulStages-2:0] & ~stage_killed[MulStages-2:0], mul_issue};
      end else begin
        stage_valid_q <= stage_valid_q & ~stage_killed;
      end
      if (div_start) div_busy_q <= 1'b1;
      else if (div_fire || div_partial || div_abort) div_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_advance) begin
      stage_meta_q <= {stage_meta_q[MulStages-2:0], meta_in};
    end
    if (div_start) div_meta_q <= meta_in;
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  lane_word_t  [Lanes-1:0] mul_result;
  lane_flags_t [Lanes-1:0] mul_saturate;
  beat_t       [Lanes-1:0] vs1_sources;
  beat_t       [Lanes-1:0] vs2_sources;
  lane_word_t  [Lanes-1:0] vd_lane;
  lane_flags_t [Lanes-1:0] active_lane;

  if (Passes == 1) begin : gen_lane_whole
    for (genvar l = 0; l < Lanes; l++) begin : gen_source
      assign vs1_sources[l] = lane_sources(beat_i.vs1, l);
      assign vs2_sources[l] = lane_sources(beat_i.vs2, l);
      assign vd_lane[l]     = beat_i.vd[64*l+:64];
      assign active_lane[l] = lane_active[l];
    end
  end else begin : gen_lane_folded
    always_comb begin
      vs1_sources = '0;
      vs2_sources = '0;
      vd_lane     = '0;
      active_lane = '0;
      for (int unsigned p = 0; p < Passes; p++) begin
        if (pass_q == PassW'(p)) begin
          for (int unsigned l = 0; l < Lanes; l++) begin
            vs1_sources[l] = lane_sources(beat_i.vs1, p * Lanes + l);
            vs2_sources[l] = lane_sources(beat_i.vs2, p * Lanes + l);
            vd_lane[l]     = beat_i.vd[64*(p*Lanes+l)+:64];
            active_lane[l] = lane_active[p*Lanes+l];
          end
        end
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    ncv_ialu_mul_slice u_mul (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .enable_i     (mul_advance),
        .op_i         (ctrl.op),
        .sew_i        (ctrl.sew),
        .vxrm_i       (ctrl.vxrm),
        .use_scalar_i (ctrl.use_scalar),
        .scalar_i     (ctrl.scalar),
        .egrp_i       (beat_i.egrp[2:0]),
        .vs1_sources_i(vs1_sources[l]),
        .vs2_sources_i(vs2_sources[l]),
        .vd_i         (vd_lane[l]),
        .a_o          (lane_a[l]),
        .b_o          (lane_b[l]),
        .result_o     (mul_result[l]),
        .saturate_o   (mul_saturate[l])
    );

    ncv_ialu_div_lane u_div (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .abort_i    (div_abort),
        .in_valid_i (div_start),
        .in_ready_o (div_in_ready[l]),
        .ctrl_i     (div_ctrl),
        .dividend_i (lane_a[l]),
        .divisor_i  (lane_b[l]),
        .active_i   (active_lane[l]),
        .out_valid_o(div_out_valid[l]),
        .out_ready_i(div_fire || div_partial),
        .result_o   (div_result[l])
    );
  end

  // --------------------------------------------------------------------------
  // Pass buffers
  // --------------------------------------------------------------------------

  lane_word_t  [NumLanes-1:0] mul_lanes;
  lane_flags_t [NumLanes-1:0] saturate_lanes;
  lane_word_t  [NumLanes-1:0] div_lanes;

  if (Passes == 1) begin : gen_whole
    assign pass_q         = '0;
    assign stage_pass_q   = '0;
    assign div_pass_q     = '0;
    assign mul_lanes      = mul_result;
    assign saturate_lanes = mul_saturate;
    assign div_lanes      = div_result;
  end else begin : gen_folded
    logic        [    PassW-1:0]            pass_count_q;
    rob_id_t                                pass_rob_q;
    logic        [MulStages-1:0][PassW-1:0] stage_pass_count_q;
    logic        [    PassW-1:0]            div_pass_count_q;
    lane_word_t  [ NumLanes-1:0]            mul_held_q;
    lane_flags_t [ NumLanes-1:0]            saturate_held_q;
    lane_word_t  [ NumLanes-1:0]            div_held_q;

    assign pass_q       = pass_count_q;
    assign stage_pass_q = stage_pass_count_q;
    assign div_pass_q   = div_pass_count_q;

    // The pass count also restarts when a flush hits a beat that was
    // withdrawn before its last pass
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_count_q <= '0;
      end else if (beat_ready_o || (pass_count_q != '0 && flush_hits(flush_i, pass_rob_q))) begin
        pass_count_q <= '0;
      end else if (mul_issue || div_start) begin
        pass_count_q <= pass_count_q + PassW'(1);
      end
    end

    always_ff @(posedge clk_i) begin
      if (mul_issue || div_start) pass_rob_q <= ctrl.rob_id;
      if (mul_advance) stage_pass_count_q <= {stage_pass_count_q[MulStages-2:0], pass_q};
      if (div_start) div_pass_count_q <= pass_q;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (mul_partial) begin
          mul_held_q[32'(stage_pass_q[MulStages-1])*Lanes+l]      <= mul_result[l];
          saturate_held_q[32'(stage_pass_q[MulStages-1])*Lanes+l] <= mul_saturate[l];
        end
        if (div_partial) div_held_q[32'(div_pass_q)*Lanes+l] <= div_result[l];
      end
    end

    // The last pass is still at the lane outputs
    for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
      if (k / Lanes == Passes - 1) begin : gen_live
        assign mul_lanes[k]      = mul_result[k%Lanes];
        assign saturate_lanes[k] = mul_saturate[k%Lanes];
        assign div_lanes[k]      = div_result[k%Lanes];
      end else begin : gen_held
        assign mul_lanes[k]      = mul_held_q[k];
        assign saturate_lanes[k] = saturate_held_q[k];
        assign div_lanes[k]      = div_held_q[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write-back assembly
  // --------------------------------------------------------------------------

  mul_meta_t    post;
  beat_t        post_result;
  group_flags_t post_saturate;
  logic         post_fire;
  logic         beat_saturate;
  logic         beat_poison;
  vrf_wr_req_t  push;

  assign post_fire = mul_fire || div_fire;

  always_comb begin
    post = mul_fire ? stage_meta_q[MulStages-1] : div_meta_q;
    post_result = mul_fire ? mul_lanes : div_lanes;
    post_saturate = mul_fire ? join_lanes(saturate_lanes, post.work_eew) : '0;
    push = '0;
    push.rob_id = post.rob_id;
    push.preg = post.dest_preg;
    push.beat = post.dest_beat;
    push.last = post.last;
    push.data = (byte_bits(post.new_bytes) & post_result) |
        (~byte_bits(post.new_bytes) & post.fallback);
    push.poison = post.new_poison | post.fallback_poison;
    beat_saturate = |(post_saturate & post.take_new);
    beat_poison = |push.poison;
  end

  ncv_ialu_wbq #(
      .Depth(4)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(post_fire),
      .push_ready_o(queue_ready),
      .push_i      (push),
      .wr_valid_o  (wr_valid_o),
      .wr_ready_i  (wr_ready_i),
      .wr_o        (wr_o)
  );

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  logic    sat_acc_q;
  logic    poison_acc_q;
  logic    final_saturate;
  logic    final_poison;
  logic    status_valid_q;
  status_t status_q;

  assign final_saturate = (!post.first && sat_acc_q) || beat_saturate;
  assign final_poison   = (!post.first && poison_acc_q) || beat_poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_acc_q      <= 1'b0;
      poison_acc_q   <= 1'b0;
      status_valid_q <= 1'b0;
      status_q       <= '0;
    end else begin
      status_valid_q <= 1'b0;
      if (post_fire) begin
        sat_acc_q    <= final_saturate;
        poison_acc_q <= final_poison;
        if (post.last && !flush_hits(flush_i, post.rob_id)) begin
          status_valid_q  <= 1'b1;
          status_q        <= '0;
          status_q.rob_id <= post.rob_id;
          status_q.exc    <= final_poison;
          status_q.cause  <= final_poison ? CauseHwError : CauseNone;
          status_q.vxsat  <= final_saturate;
        end
      end
    end
  end

  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_beat_held;
    @(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_ready_o |=> (beat_valid_i && $stable(
        beat_i
    )) || flush_i.valid;
  endproperty
  assume property (p_beat_held);

  property p_push_fits;
    @(posedge clk_i) disable iff (!rst_ni) post_fire |-> queue_ready;
  endproperty
  assert property (p_push_fits);

  property p_div_after_mul;
    @(posedge clk_i) disable iff (!rst_ni) div_fire |-> stage_valid_q == '0 && !mul_fire;
  endproperty
  assert property (p_div_after_mul);

  property p_div_lanes_together;
    @(posedge clk_i) disable iff (!rst_ni) div_start |-> &div_in_ready;
  endproperty
  assert property (p_div_lanes_together);

  property p_mul_op_known;
    @(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i |-> ctrl.fu == FuMul && ctrl.op <= op_t'(MulRem);
  endproperty
  assert property (p_mul_op_known);
`endif

endmodule
