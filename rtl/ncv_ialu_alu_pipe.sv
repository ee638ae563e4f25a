// ============================================================================
// ncv_ialu_alu_pipe.sv
// Integer and fixed-point ALU pipe over one, two or four lanes
// ============================================================================

module ncv_ialu_alu_pipe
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

  // A beat takes one pass per group of Lanes lanes
  localparam int unsigned Passes = NumLanes / Lanes;
  localparam int unsigned PassW  = Passes > 1 ? $clog2(Passes) : 1;

  typedef enum logic [1:0] {
    DestNormal,
    DestNarrow,
    DestMask
  } dest_kind_e;

  // Everything the write-back step needs besides the lane results
  typedef struct packed {
    rob_id_t      rob_id;
    beat_idx_t    egrp;
    logic         last;
    dest_kind_e   kind;
    eew_e         work_eew;
    eew_e         dest_eew;
    elem_policy_t policy;
    beat_t        old;
    lane_mask_t   old_poison;
    lane_mask_t   src_poison;
    logic         mask_poison;
    preg_t        dest_preg;
    logic         dest_beat;
  } alu_meta_t;

  // --------------------------------------------------------------------------
  // Operand register
  // --------------------------------------------------------------------------

  // The beat is registered before the lanes, because the sequencer builds it
  // late in the cycle. A beat that the flush of its cycle hits is accepted
  // and dropped.
  logic       beat_valid_q;
  logic       beat_take;
  opnd_beat_t beat_q;
  logic       beat_accept;

  assign beat_ready_o = !beat_valid_q || beat_take;
  assign beat_accept  = beat_valid_i && beat_ready_o && !flush_hits(flush_i, beat_i.ctrl.rob_id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else if (beat_ready_o) begin
      beat_valid_q <= beat_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_accept) beat_q <= beat_i;
  end

  // The group index already marks the first beat
  logic unused_first;

  assign unused_first = beat_q.first;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  // The shared control struct also carries fields for the FP and memory pipes
  /* verilator lint_off UNUSEDSIGNAL */
  exec_ctrl_t       ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  alu_op_e          op;
  logic             is_fixed;
  logic             is_widen;
  logic             is_narrow;
  logic             is_ext;
  logic             is_mask_dest;
  logic             mask_is_data;
  logic             is_whole;
  eew_e             work_eew;
  logic       [1:0] src2_factor;
  logic       [1:0] src1_factor;
  lane_op_e         lane_op;
  fix_op_e          fix_op;

  assign ctrl = beat_q.ctrl;
  assign op = alu_op_e'(ctrl.op);
  assign is_fixed     = op inside {AluSaddu, AluSadd, AluSsubu, AluSsub, AluAaddu, AluAadd, AluAsubu,
                                   AluAsub, AluSsrl, AluSsra, AluNclipu, AluNclip};
  assign is_widen = op inside {AluWaddu, AluWadd, AluWsubu, AluWsub};
  assign is_narrow = op inside {AluNsrl, AluNsra, AluNclipu, AluNclip};
  assign is_ext = op inside {AluZext, AluSext};
  assign is_mask_dest = op inside {AluMseq, AluMsne, AluMsltu, AluMslt, AluMsleu, AluMsle,
                                   AluMsgtu, AluMsgt, AluMadc, AluMsbc};
  assign mask_is_data = op inside {AluAdc, AluSbc, AluMadc, AluMsbc, AluMerge};
  assign is_whole = op == AluMvWhole;
  assign work_eew = (is_widen || is_narrow) ? eew_e'(ctrl.sew + 2'd1) : ctrl.sew;

  // vwadd.wv keeps a wide vs2; extension factors come from the vs2 EEW
  always_comb begin
    src2_factor = 2'd0;
    if (is_widen && ctrl.vs2_eew == ctrl.sew) src2_factor = 2'd1;
    if (is_ext) src2_factor = 2'(ctrl.sew - ctrl.vs2_eew);
    src1_factor = (is_widen || is_narrow) ? 2'd1 : 2'd0;
  end

  always_comb begin
    lane_op = ALU_ADD;
    fix_op  = FIX_SADDU;
    unique case (op)
      AluAdd, AluWaddu, AluWadd:    lane_op = ALU_ADD;
      AluSub, AluWsubu, AluWsub:    lane_op = ALU_SUB;
      AluRsub:                      lane_op = ALU_RSUB;
      AluAnd:                       lane_op = ALU_AND;
      AluOr:                        lane_op = ALU_OR;
      AluXor:                       lane_op = ALU_XOR;
      AluSll:                       lane_op = ALU_SLL;
      AluSrl, AluNsrl:              lane_op = ALU_SRL;
      AluSra, AluNsra:              lane_op = ALU_SRA;
      AluMinu:                      lane_op = ALU_MINU;
      AluMin:                       lane_op = ALU_MIN;
      AluMaxu:                      lane_op = ALU_MAXU;
      AluMax:                       lane_op = ALU_MAX;
      AluMseq:                      lane_op = ALU_SEQ;
      AluMsne:                      lane_op = ALU_SNE;
      AluMsltu:                     lane_op = ALU_SLTU;
      AluMslt:                      lane_op = ALU_SLT;
      AluMsleu:                     lane_op = ALU_SLEU;
      AluMsle:                      lane_op = ALU_SLE;
      AluMsgtu:                     lane_op = ALU_SGTU;
      AluMsgt:                      lane_op = ALU_SGT;
      AluAdc:                       lane_op = ALU_ADC;
      AluMadc:                      lane_op = ALU_MADC;
      AluSbc:                       lane_op = ALU_SBC;
      AluMsbc:                      lane_op = ALU_MSBC;
      AluMerge:                     lane_op = ALU_MERGE;
      AluMv:                        lane_op = ALU_MOVE;
      AluMvWhole, AluZext, AluSext: lane_op = ALU_EXT;
      AluSaddu:                     fix_op = FIX_SADDU;
      AluSadd:                      fix_op = FIX_SADD;
      AluSsubu:                     fix_op = FIX_SSUBU;
      AluSsub:                      fix_op = FIX_SSUB;
      AluAaddu:                     fix_op = FIX_AADDU;
      AluAadd:                      fix_op = FIX_AADD;
      AluAsubu:                     fix_op = FIX_ASUBU;
      AluAsub:                      fix_op = FIX_ASUB;
      AluSsrl:                      fix_op = FIX_SSRL;
      AluSsra:                      fix_op = FIX_SSRA;
      AluNclipu:                    fix_op = FIX_NCLIPU;
      AluNclip:                     fix_op = FIX_NCLIP;
      default:                      ;
    endcase
  end

  alu_ctrl_t alu_ctrl;
  fix_ctrl_t fix_ctrl;

  always_comb begin
    alu_ctrl.op          = lane_op;
    alu_ctrl.size        = elem_size_e'(work_eew);
    alu_ctrl.src2_ext    = ext_factor_e'(src2_factor);
    alu_ctrl.src2_signed = op inside {AluWadd, AluWsub, AluSext};
    alu_ctrl.src1_ext    = src1_factor != 2'd0;
    alu_ctrl.src1_signed = op inside {AluWadd, AluWsub};
    alu_ctrl.use_mask    = mask_is_data && ctrl.masked;
    alu_ctrl.narrow      = op inside {AluNsrl, AluNsra};
    fix_ctrl.op          = fix_op;
    fix_ctrl.size        = elem_size_e'(work_eew);
    fix_ctrl.vxrm        = vxrm_e'(ctrl.vxrm);
  end

  // --------------------------------------------------------------------------
  // Operands and element policy
  // --------------------------------------------------------------------------

  lane_word_t  [NumLanes-1:0] beat_src2;
  lane_word_t  [NumLanes-1:0] beat_src1;
  lane_flags_t [NumLanes-1:0] beat_mask;
  lane_mask_t                 src_poison;
  alu_meta_t                  meta_in;

  assign beat_mask = split_lanes(beat_q.mask, work_eew);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      beat_src2[l] = part_select(beat_q.vs2, src2_factor, beat_q.egrp[2:0], 2'(l));
      beat_src1[l] = ctrl.use_scalar ? replicate(ctrl.scalar, ctrl.sew) :
          part_select(beat_q.vs1, src1_factor, beat_q.egrp[2:0], 2'(l));
      src_poison[l] = beat_q.vs2_poison[part_lane(src2_factor, beat_q.egrp[2:0], 2'(l))] ||
          (!ctrl.use_scalar && beat_q.vs1_poison[part_lane(src1_factor, beat_q.egrp[2:0], 2'(l))]);
    end
  end

  logic [ElemW:0] group_base;
  logic [    5:0] group_count;

  assign group_base  = (ElemW + 1)'(beat_q.egrp) << (5 - work_eew);
  assign group_count = 6'(32 >> work_eew);

  always_comb begin
    meta_in.rob_id = ctrl.rob_id;
    meta_in.egrp = beat_q.egrp;
    meta_in.last = beat_q.last;
    meta_in.kind = is_mask_dest ? DestMask : (is_narrow ? DestNarrow : DestNormal);
    meta_in.work_eew = work_eew;
    meta_in.dest_eew = is_narrow ? ctrl.sew : work_eew;
    meta_in.policy = element_policy(
      group_base,
      group_count,
      ctrl.vl,
      ctrl.vstart,
      is_whole,
      beat_q.mask,
      ctrl.masked && !mask_is_data,
      ctrl.vta || is_mask_dest,
      ctrl.vma
    );
    meta_in.old = beat_q.vd;
    meta_in.old_poison = beat_q.vd_poison;
    meta_in.src_poison = src_poison;
    meta_in.mask_poison = ctrl.masked && beat_q.mask_poison;
    if (is_mask_dest) begin
      meta_in.dest_preg = ctrl.vd_preg[0];
      meta_in.dest_beat = group_base[8];
    end else if (is_narrow) begin
      meta_in.dest_preg = ctrl.vd_preg[beat_q.egrp[BeatIdxW-1:2]];
      meta_in.dest_beat = beat_q.egrp[1];
    end else begin
      meta_in.dest_preg = ctrl.vd_preg[beat_q.egrp[BeatIdxW-1:1]];
      meta_in.dest_beat = beat_q.egrp[0];
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------

  logic        [PassW-1:0] pass_q;
  logic                    fix_load;
  lane_word_t  [Lanes-1:0] lane_src2;
  lane_word_t  [Lanes-1:0] lane_src1;
  lane_flags_t [Lanes-1:0] lane_mask;
  lane_word_t  [Lanes-1:0] alu_result;
  lane_flags_t [Lanes-1:0] alu_mask_bits;
  lane_word_t  [Lanes-1:0] fix_result;
  lane_flags_t [Lanes-1:0] fix_saturate;

  if (Passes == 1) begin : gen_lane_whole
    assign lane_src2 = beat_src2;
    assign lane_src1 = beat_src1;
    assign lane_mask = beat_mask;
  end else begin : gen_lane_folded
    always_comb begin
      for (int unsigned l = 0; l < Lanes; l++) begin
        lane_src2[l] = beat_src2[32'(pass_q)*Lanes+l];
        lane_src1[l] = beat_src1[32'(pass_q)*Lanes+l];
        lane_mask[l] = beat_mask[32'(pass_q)*Lanes+l];
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_lane
    ncv_ialu_alu_lane u_lane (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .alu_ctrl_i    (alu_ctrl),
        .alu_src2_i    (lane_src2[l]),
        .alu_src1_i    (lane_src1[l]),
        .alu_mask_i    (lane_mask[l]),
        .alu_result_o  (alu_result[l]),
        .alu_mask_o    (alu_mask_bits[l]),
        .fix_enable_i  (fix_load),
        .fix_ctrl_i    (fix_ctrl),
        .fix_src2_i    (lane_src2[l]),
        .fix_src1_i    (lane_src1[l]),
        .fix_result_o  (fix_result[l]),
        .fix_saturate_o(fix_saturate[l])
    );
  end

  // --------------------------------------------------------------------------
  // Fixed-point stage and flow control
  // --------------------------------------------------------------------------

  // A fixed-point beat spends one cycle in the stage register. A
  // single-cycle beat behind it waits one cycle, so results leave in order.
  // With fewer lanes than the beat, the beat stays in the operand register
  // until its last pass, and only the last pass waits for the queue.
  logic                  fix_valid_q;
  alu_meta_t             fix_meta_q;
  logic      [PassW-1:0] fix_pass_q;
  logic                  filler_q;
  preg_t                 filler_preg_q;
  rob_id_t               filler_rob_q;
  logic                  queue_ready;
  logic                  input_dropped;
  logic                  last_pass;
  logic                  fix_last;
  logic                  direct_step;
  logic                  direct_fire;
  logic                  fix_partial;
  logic                  fix_fire;
  logic                  post_fire;

  assign last_pass = Passes == 1 || pass_q == PassW'(Passes - 1);
  assign fix_last = Passes == 1 || fix_pass_q == PassW'(Passes - 1);

  assign input_dropped = beat_valid_q && flush_hits(flush_i, ctrl.rob_id);
  assign fix_fire = fix_valid_q && fix_last && !filler_q && queue_ready;
  assign fix_partial = fix_valid_q && !fix_last;
  assign direct_step   = beat_valid_q && !input_dropped && !is_fixed && !fix_valid_q && !filler_q &&
                         (queue_ready || !last_pass);
  assign direct_fire = direct_step && last_pass;
  assign fix_load      = beat_valid_q && !input_dropped && is_fixed &&
                         (!fix_valid_q || fix_fire || fix_partial);
  assign post_fire = fix_fire || direct_fire;
  assign beat_take = input_dropped || direct_fire || (fix_load && last_pass);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fix_valid_q <= 1'b0;
    end else begin
      if (fix_load) fix_valid_q <= 1'b1;
      else if (fix_fire || fix_partial || flush_hits(flush_i, fix_meta_q.rob_id)) begin
        fix_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fix_load) fix_meta_q <= meta_in;
  end

  // --------------------------------------------------------------------------
  // Pass buffers
  // --------------------------------------------------------------------------

  lane_word_t  [NumLanes-1:0] alu_lanes;
  lane_word_t  [NumLanes-1:0] fix_lanes;
  lane_flags_t [NumLanes-1:0] mask_lanes;
  lane_flags_t [NumLanes-1:0] saturate_lanes;

  if (Passes == 1) begin : gen_whole
    assign pass_q         = '0;
    assign fix_pass_q     = '0;
    assign alu_lanes      = alu_result;
    assign fix_lanes      = fix_result;
    assign mask_lanes     = alu_mask_bits;
    assign saturate_lanes = fix_saturate;
  end else begin : gen_folded
    logic                    direct_partial;
    logic        [PassW-1:0] pass_count_q;
    logic        [PassW-1:0] fix_pass_count_q;
    lane_word_t  [NumLanes-1:0] result_held_q;
    lane_flags_t [NumLanes-1:0] mask_held_q;
    lane_flags_t [NumLanes-1:0] saturate_held_q;

    assign direct_partial = direct_step && !last_pass;
    assign pass_q         = pass_count_q;
    assign fix_pass_q     = fix_pass_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pass_count_q <= '0;
      end else if (beat_take) begin
        pass_count_q <= '0;
      end else if (direct_partial || fix_load) begin
        pass_count_q <= pass_count_q + PassW'(1);
      end
    end

    // Direct and fixed-point passes of one beat share the result buffer
    always_ff @(posedge clk_i) begin
      if (fix_load) fix_pass_count_q <= pass_count_q;
      for (int unsigned l = 0; l < Lanes; l++) begin
        if (direct_partial) begin
          result_held_q[32'(pass_q)*Lanes+l] <= alu_result[l];
          mask_held_q[32'(pass_q)*Lanes+l]   <= alu_mask_bits[l];
        end
        if (fix_partial) begin
          result_held_q[32'(fix_pass_q)*Lanes+l]   <= fix_result[l];
          saturate_held_q[32'(fix_pass_q)*Lanes+l] <= fix_saturate[l];
        end
      end
    end

    // The last pass is still at the lane outputs
    for (genvar k = 0; k < NumLanes; k++) begin : gen_lane
      if (k / Lanes == Passes - 1) begin : gen_live
        assign alu_lanes[k]      = alu_result[k%Lanes];
        assign fix_lanes[k]      = fix_result[k%Lanes];
        assign mask_lanes[k]     = alu_mask_bits[k%Lanes];
        assign saturate_lanes[k] = fix_saturate[k%Lanes];
      end else begin : gen_held
        assign alu_lanes[k]      = result_held_q[k];
        assign fix_lanes[k]      = result_held_q[k];
        assign mask_lanes[k]     = mask_held_q[k];
        assign saturate_lanes[k] = saturate_held_q[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Write-back assembly
  // --------------------------------------------------------------------------

  alu_meta_t                   post;
  lane_word_t   [NumLanes-1:0] post_result;
  group_flags_t                post_bits;
  group_flags_t                post_saturate;

  always_comb begin
    post          = fix_valid_q ? fix_meta_q : meta_in;
    post_result   = fix_valid_q ? fix_lanes : alu_lanes;
    post_bits     = join_lanes(mask_lanes, post.work_eew);
    post_saturate = fix_valid_q ? join_lanes(saturate_lanes, post.work_eew) : '0;
  end

  // Compute lanes with at least one element written
  lane_elems_t lane_take_new;
  lane_mask_t  lane_written;

  assign lane_take_new = split_lanes(post.policy.take_new, post.work_eew);

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) lane_written[l] = |lane_take_new[l];
  end

  logic [BeatBytes-1:0] new_bytes;
  logic [BeatBytes-1:0] ones_bytes;
  logic [BeatBytes-1:0] old_bytes;

  assign new_bytes  = group_bytes(post.policy.take_new, post.dest_eew);
  assign ones_bytes = group_bytes(post.policy.take_ones, post.dest_eew);
  assign old_bytes  = ~new_bytes & ~ones_bytes;

  // Whole-beat destinations
  beat_t      normal_data;
  lane_mask_t normal_poison;

  always_comb begin
    beat_t result_beat;
    result_beat = post_result;
    normal_data = (byte_bits(new_bytes) & result_beat) | byte_bits(ones_bytes) |
        (byte_bits(old_bytes) & post.old);
    for (int unsigned l = 0; l < NumLanes; l++) begin
      normal_poison[l] = (|new_bytes[8*l+:8] && post.src_poison[l]) ||
                         (|old_bytes[8*l+:8] && post.old_poison[l]) || post.mask_poison;
    end
  end

  // Narrowing: the even group fills the low half, the odd one completes it
  localparam int unsigned HalfBits = BeatBits / 2;

  logic [HalfBits-1:0] narrow_half;
  logic [         1:0] narrow_half_poison;
  logic [HalfBits-1:0] narrow_low_q;
  logic [         1:0] narrow_low_poison_q;

  always_comb begin
    logic [HalfBits-1:0] packed_result;
    logic [HalfBits-1:0] old_half;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      packed_result[32*l+:32] = post_result[l][31:0];
    end
    old_half = post.egrp[0] ? post.old[HalfBits+:HalfBits] : post.old[HalfBits-1:0];
    narrow_half = (byte_bits(new_bytes) [HalfBits-1:0] & packed_result) |
        byte_bits(ones_bytes) [HalfBits-1:0] | (byte_bits(old_bytes) [HalfBits-1:0] & old_half);
    for (int unsigned d = 0; d < 2; d++) begin
      narrow_half_poison[d] =
          (lane_written[2*d] && post.src_poison[2*d]) ||
          (lane_written[2*d+1] && post.src_poison[2*d+1]) ||
          (|old_bytes[8*d+:8] && post.old_poison[2*post.egrp[0]+d]) || post.mask_poison;
    end
  end

  // Mask destinations: bits gather into the destination beat
  logic       [7:0] mask_offset;
  beat_t            mask_window;
  beat_t            mask_acc_q;
  lane_mask_t       mask_poison_q;
  beat_t            mask_data;
  lane_mask_t       mask_poison;
  logic             mask_complete;

  always_comb begin
    beat_t        start;
    beat_t        new_bits;
    lane_mask_t   start_poison;
    group_flags_t merged;
    group_flags_t old_bits;
    group_flags_t window;
    group_flags_t window_bits;
    logic         source_poison;
    mask_offset = {4'b0000, post.egrp} << (5 - post.work_eew);
    window = group_flags_t'((64'(1) << (32 >> post.work_eew)) - 1);
    old_bits = group_flags_t'(post.old >> mask_offset);
    merged        = (post.policy.take_new & post_bits) | post.policy.take_ones |
                    (~post.policy.take_new & ~post.policy.take_ones & old_bits);
    start = mask_offset == '0 ? '1 : mask_acc_q;
    start_poison = mask_offset == '0 ? '0 : mask_poison_q;
    mask_window = beat_t'(window) << mask_offset;
    window_bits = merged & window;
    new_bits = beat_t'(window_bits) << mask_offset;
    mask_data = (start & ~mask_window) | new_bits;
    // A source lane counts only when one of its elements is written
    source_poison = post.mask_poison || |(lane_written & post.src_poison);
    mask_poison = start_poison;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (|mask_window[64*l+:64]) begin
        mask_poison[l] = mask_poison[l] || source_poison ||
                         (|(~post.policy.take_new & ~post.policy.take_ones & window) &&
                          post.old_poison[l]);
      end
    end
    mask_complete = 9'(mask_offset) + 9'(32 >> post.work_eew) == 9'd256 || post.last;
  end

  // --------------------------------------------------------------------------
  // Queue push and status
  // --------------------------------------------------------------------------

  logic        push_valid;
  vrf_wr_req_t push;
  logic        sat_acc_q;
  logic        poison_acc_q;
  logic        first_beat;
  logic        beat_saturate;
  logic        beat_poison;
  logic        needs_filler;

  assign first_beat    = post.egrp == '0;
  assign beat_saturate = |(post_saturate & post.policy.take_new);
  assign needs_filler  = post.kind == DestMask && post.last && !post.dest_beat;

  always_comb begin
    push_valid  = 1'b0;
    push        = '0;
    push.rob_id = post.rob_id;
    push.preg   = post.dest_preg;
    push.beat   = post.dest_beat;
    push.last   = post.last && !needs_filler;
    beat_poison = 1'b0;
    if (filler_q) begin
      // Mask destination beat past every element: tail, so all ones
      push_valid  = queue_ready;
      push.rob_id = filler_rob_q;
      push.preg   = filler_preg_q;
      push.beat   = 1'b1;
      push.data   = '1;
      push.last   = 1'b1;
    end else if (post_fire) begin
      unique case (post.kind)
        DestNarrow: begin
          push_valid  = post.egrp[0];
          push.data   = {narrow_half, narrow_low_q};
          push.poison = {narrow_half_poison, narrow_low_poison_q};
          beat_poison = |narrow_half_poison;
        end
        DestMask: begin
          push_valid  = mask_complete;
          push.data   = mask_data;
          push.poison = mask_poison;
          beat_poison = |mask_poison;
        end
        default: begin
          push_valid  = 1'b1;
          push.data   = normal_data;
          push.poison = normal_poison;
          beat_poison = |normal_poison;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filler_q            <= 1'b0;
      filler_preg_q       <= '0;
      filler_rob_q        <= '0;
      sat_acc_q           <= 1'b0;
      poison_acc_q        <= 1'b0;
      narrow_low_poison_q <= '0;
      mask_poison_q       <= '0;
    end else begin
      if (filler_q && (queue_ready || flush_hits(flush_i, filler_rob_q))) filler_q <= 1'b0;
      if (post_fire) begin
        sat_acc_q    <= (!first_beat && sat_acc_q) || beat_saturate;
        poison_acc_q <= (!first_beat && poison_acc_q) || beat_poison;
        if (post.kind == DestNarrow && !post.egrp[0]) narrow_low_poison_q <= narrow_half_poison;
        if (post.kind == DestMask) mask_poison_q <= mask_poison;
        if (needs_filler && !flush_hits(flush_i, post.rob_id)) begin
          filler_q      <= 1'b1;
          filler_preg_q <= post.dest_preg;
          filler_rob_q  <= post.rob_id;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (post_fire) begin
      if (post.kind == DestNarrow && !post.egrp[0]) narrow_low_q <= narrow_half;
      if (post.kind == DestMask) mask_acc_q <= mask_data;
    end
  end

  // The status leaves with the last write of the instruction
  status_t status_q;
  logic    status_valid_q;
  logic    final_poison;
  logic    final_saturate;

  assign final_poison   = (!first_beat && poison_acc_q) || beat_poison;
  assign final_saturate = (!first_beat && sat_acc_q) || beat_saturate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= 1'b0;
      status_q       <= '0;
    end else begin
      status_valid_q <= 1'b0;
      if (filler_q && queue_ready && !flush_hits(flush_i, filler_rob_q)) begin
        status_valid_q  <= 1'b1;
        status_q        <= '0;
        status_q.rob_id <= filler_rob_q;
        status_q.exc    <= poison_acc_q;
        status_q.cause  <= poison_acc_q ? CauseHwError : CauseNone;
        status_q.vxsat  <= sat_acc_q;
      end else if (post_fire && post.last && !needs_filler && !flush_hits(
              flush_i, post.rob_id
          )) begin
        status_valid_q  <= 1'b1;
        status_q        <= '0;
        status_q.rob_id <= post.rob_id;
        status_q.exc    <= final_poison;
        status_q.cause  <= final_poison ? CauseHwError : CauseNone;
        status_q.vxsat  <= final_saturate;
      end
    end
  end

  // A flush in the cycle after the last write cancels the event
  assign status_valid_o = status_valid_q && !flush_hits(flush_i, status_q.rob_id);
  assign status_o       = status_q;

  ncv_ialu_wbq #(
      .Depth(4)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .push_valid_i(push_valid),
      .push_ready_o(queue_ready),
      .push_i      (push),
      .wr_valid_o  (wr_valid_o),
      .wr_ready_i  (wr_ready_i),
      .wr_o        (wr_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A beat that the flush of its cycle hits may be withdrawn after it
  property p_beat_held;
    @(posedge clk_i) disable iff (!rst_ni)
    beat_valid_i && !beat_ready_o && !flush_hits(flush_i, beat_i.ctrl.rob_id) |=>
        (beat_valid_i && $stable(beat_i)) || flush_i.valid;
  endproperty
  assume property (p_beat_held);

  property p_push_fits;
    @(posedge clk_i) disable iff (!rst_ni) push_valid |-> queue_ready;
  endproperty
  assert property (p_push_fits);

  property p_one_source;
    @(posedge clk_i) disable iff (!rst_ni) !(direct_fire && fix_fire);
  endproperty
  assert property (p_one_source);

  property p_alu_op_known;
    @(posedge clk_i) disable iff (!rst_ni)
    beat_valid_q |-> ctrl.fu == FuAlu && ctrl.op <= op_t'(AluNclip);
  endproperty
  assert property (p_alu_op_known);
`endif

endmodule
