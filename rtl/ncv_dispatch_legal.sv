// ============================================================================
// ncv_dispatch_legal.sv
// vtype, register group and vl checks into the micro-op
// ============================================================================

module ncv_dispatch_legal
  import ncv_pkg::*;
  import ncv_dispatch_pkg::*;
(
    input  dec_info_t       info_i,
    input  vtype_t          vtype_i,
    input  vl_t             vl_i,
    input  elem_idx_t       vstart_i,
    input  logic      [2:0] frm_i,
    input  logic      [1:0] vxrm_i,
    input  xlen_t           rs2_i,
    input  tag_set_t        tags_i,
    output uop_t            uop_o
);

  typedef logic signed [4:0] log_t;

  typedef struct packed {
    logic       bad;
    eew_e       eew;
    logic [2:0] emul;
    logic       is_mask;
    logic       frac;
    logic [3:0] nregs;
  } opnd_eval_t;

  // --------------------------------------------------------------------------
  // Operand EEW, EMUL and alignment
  // --------------------------------------------------------------------------

  function automatic opnd_eval_t eval_opnd(logic valid, areg_t base, eew_rule_e rule, logic single,
                                           eew_e fixed_eew, eew_e whole_eew, logic [2:0] whole_emul,
                                           eew_e sew, logic [2:0] lmul);
    opnd_eval_t result;
    log_t       eew_log;
    log_t       emul_log;
    log_t       lmul_log;
    log_t       sew_log;
    log_t       fixed_log;

    lmul_log  = log_t'(signed'(lmul));
    sew_log   = log_t'(sew);
    fixed_log = log_t'(fixed_eew);

    unique case (rule)
      RuleWide: begin
        eew_log  = sew_log + 5'sd1;
        emul_log = lmul_log + 5'sd1;
      end
      RuleVf2: begin
        eew_log  = sew_log - 5'sd1;
        emul_log = lmul_log - 5'sd1;
      end
      RuleVf4: begin
        eew_log  = sew_log - 5'sd2;
        emul_log = lmul_log - 5'sd2;
      end
      RuleVf8: begin
        eew_log  = sew_log - 5'sd3;
        emul_log = lmul_log - 5'sd3;
      end
      RuleFixed: begin
        eew_log  = fixed_log;
        emul_log = lmul_log + fixed_log - sew_log;
      end
      RuleWhole: begin
        eew_log  = log_t'(whole_eew);
        emul_log = log_t'(whole_emul);
      end
      RuleMask: begin
        eew_log  = sew_log;
        emul_log = '0;
      end
      default: begin
        eew_log  = sew_log;
        emul_log = lmul_log;
      end
    endcase

    if (single) emul_log = '0;

    result.is_mask = rule == RuleMask;
    result.frac = emul_log < 0;
    result.nregs = (emul_log > 0) ? 4'(1 << emul_log[1:0]) : 4'd1;
    result.eew = eew_e'(eew_log[1:0]);
    result.emul = emul_log[2:0];
    result.bad     = valid
                     && (eew_log < 0 || eew_log > 5'sd3
                         || emul_log < -5'sd3 || emul_log > 5'sd3
                         || (base & areg_t'(result.nregs - 4'd1)) != '0);
    return result;
  endfunction

  // A destination may share registers with a source of equal EEW. A narrower
  // destination may sit only at the bottom of the source group, and a wider
  // one only at the top of a source group of at least one register.
  function automatic logic overlap_bad(logic src_valid, areg_t src_base, overlap_e src_overlap,
                                       logic src_mask, eew_e src_eew, logic src_frac,
                                       logic [3:0] src_nregs, areg_t dst_base, logic [6:0] dst_span,
                                       logic dst_mask, eew_e dst_eew);
    logic [6:0] src_lo;
    logic [6:0] src_hi;
    logic [6:0] dst_lo;
    logic [6:0] dst_hi;
    logic       hit;
    logic       same_eew;
    logic       dst_narrower;

    src_lo       = 7'(src_base);
    src_hi       = src_lo + 7'(src_nregs);
    dst_lo       = 7'(dst_base);
    dst_hi       = dst_lo + dst_span;
    hit          = (src_lo < dst_hi) && (dst_lo < src_hi);
    same_eew     = (src_mask == dst_mask) && (dst_mask || src_eew == dst_eew);
    dst_narrower = dst_mask || (!src_mask && dst_eew < src_eew);

    if (!src_valid || !hit || src_overlap == OverlapFree) return 1'b0;
    if (src_overlap == OverlapNone) return 1'b1;
    if (same_eew) return 1'b0;
    if (dst_narrower) return dst_lo != src_lo;
    return src_frac || (src_hi != dst_hi);
  endfunction

  // --------------------------------------------------------------------------
  // vtype
  // --------------------------------------------------------------------------

  eew_e sew;
  log_t lmul_log;
  logic vtype_bad;
  logic move_vtype_bad;

  // vill leaves the other vtype bits zero, so whole-register moves run at SEW 8
  assign sew = vtype_i.vill ? Ew8 : eew_e'(vtype_i.vsew[1:0]);
  assign lmul_log = log_t'(signed'(vtype_i.vlmul));

  // SEW above LMUL * ELEN is an unsupported fractional setting
  assign vtype_bad = vtype_i.vill || vtype_i.vsew[2] || (vtype_i.vlmul == 3'b100)
                     || (log_t'(vtype_i.vsew) > lmul_log + 5'sd3);

  assign move_vtype_bad = !vtype_i.vill && vtype_i.vsew[2];

  // --------------------------------------------------------------------------
  // Operand checks
  // --------------------------------------------------------------------------

  eew_e             whole_eew;
  opnd_eval_t       vs1_eval;
  opnd_eval_t       vs2_eval;
  opnd_eval_t       vd_eval;
  logic             is_mem;
  logic       [3:0] fields;
  logic       [6:0] vd_span;
  logic             segment_bad;
  logic             whole_bad;
  logic             overlap_any;
  logic             v0_bad;
  logic             fp_bad;
  logic             frm_bad;
  logic             vstart_bad;
  logic             illegal;

  assign whole_eew = (info_i.evl == EvlWholeMove) ? sew : info_i.fixed_eew;

  assign vs1_eval = eval_opnd(
      info_i.vs1.valid,
      info_i.vs1.base,
      info_i.vs1.rule,
      info_i.vs1.single,
      info_i.fixed_eew,
      whole_eew,
      info_i.whole_emul,
      sew,
      vtype_i.vlmul
  );
  assign vs2_eval = eval_opnd(
      info_i.vs2.valid,
      info_i.vs2.base,
      info_i.vs2.rule,
      info_i.vs2.single,
      info_i.fixed_eew,
      whole_eew,
      info_i.whole_emul,
      sew,
      vtype_i.vlmul
  );
  assign vd_eval = eval_opnd(
      info_i.vd.valid,
      info_i.vd.base,
      info_i.vd.rule,
      info_i.vd.single,
      info_i.fixed_eew,
      whole_eew,
      info_i.whole_emul,
      sew,
      vtype_i.vlmul
  );

  // Segment fields sit in consecutive groups above vd
  assign is_mem = info_i.fu inside {FuLoad, FuStore};
  assign fields = is_mem ? 4'(info_i.mem.nf) + 4'd1 : 4'd1;
  assign vd_span = 7'(vd_eval.nregs) * 7'(fields);

  assign segment_bad = is_mem && info_i.vd.valid
                       && (vd_span > 7'(MaxGroup) || 7'(info_i.vd.base) + vd_span > 7'(NumArchRegs));

  assign whole_bad = is_mem && (info_i.mem.kind == UnitWhole)
                     && ((info_i.vd.base & areg_t'(info_i.mem.nf)) != '0);

  assign overlap_any = info_i.vd_write && (overlap_bad(
      info_i.vs1.valid,
      info_i.vs1.base,
      info_i.vs1.overlap,
      vs1_eval.is_mask,
      vs1_eval.eew,
      vs1_eval.frac,
      vs1_eval.nregs,
      info_i.vd.base,
      vd_span,
      vd_eval.is_mask,
      vd_eval.eew
  ) || overlap_bad(
      info_i.vs2.valid,
      info_i.vs2.base,
      info_i.vs2.overlap,
      vs2_eval.is_mask,
      vs2_eval.eew,
      vs2_eval.frac,
      vs2_eval.nregs,
      info_i.vd.base,
      vd_span,
      vd_eval.is_mask,
      vd_eval.eew
  ));

  assign v0_bad = info_i.masked && info_i.v0_forbid && info_i.vd_write && (info_i.vd.base == '0);

  // FP32 and FP64 only
  assign fp_bad = (info_i.fp_sew && !(sew inside {Ew32, Ew64}))
                  || (info_i.fp_wide && !(sew inside {Ew16, Ew32}));

  assign frm_bad = info_i.fp_op && (frm_i > 3'd4);
  assign vstart_bad = info_i.vstart_zero && (vstart_i != '0);

  assign illegal = !info_i.known
                   || (info_i.uses_vtype && vtype_bad)
                   || ((info_i.evl == EvlWholeMove) && move_vtype_bad)
                   || vs1_eval.bad
                   || vs2_eval.bad
                   || vd_eval.bad
                   || segment_bad
                   || whole_bad
                   || overlap_any
                   || v0_bad
                   || fp_bad
                   || frm_bad
                   || vstart_bad;

  // --------------------------------------------------------------------------
  // Effective length and empty bodies
  // --------------------------------------------------------------------------

  localparam int unsigned ShiftW = 4;

  logic [ShiftW-1:0] whole_shift;
  vl_t               vl_eff;
  logic              no_exec;

  always_comb begin
    whole_shift = ShiftW'(VlenBytesLog) + ShiftW'(info_i.evl_log) - ShiftW'(whole_eew);
    unique case (info_i.evl)
      EvlMask:                   vl_eff = vl_t'(({1'b0, vl_i} + (VlW + 1)'(7)) >> 3);
      EvlWholeMem, EvlWholeMove: vl_eff = vl_t'(1) << whole_shift;
      default:                   vl_eff = vl_i;
    endcase
  end

  assign no_exec = !illegal && !info_i.runs_empty && (vl_t'(vstart_i) >= vl_eff);

  // --------------------------------------------------------------------------
  // Old destination as a source
  // --------------------------------------------------------------------------

  logic              vta;
  logic [ShiftW-1:0] capacity_shift;
  logic              tail_left;
  logic              inactive_kept;
  logic              vd_read;

  // Mask results are always tail-agnostic
  assign vta = vtype_i.vta || info_i.mask_dest;
  assign inactive_kept = info_i.masked && !info_i.all_body && !vtype_i.vma;

  // The group holds 2^capacity_shift elements
  assign capacity_shift = ShiftW'(VlenBytesLog) + (vd_eval.frac ? '0 : ShiftW'(vd_eval.emul))
                          - ShiftW'(vd_eval.eew);

  assign tail_left = (vl_eff >> capacity_shift) == '0;

  // A load that traps writes old values at and past the faulting element,
  // so every load waits for its old destination.
  assign vd_read = (info_i.fu == FuStore)
                   || (info_i.fu == FuLoad)
                   || (info_i.vd_write
                       && (info_i.accumulate
                           || info_i.keeps_vd
                           || (vstart_i != '0)
                           || inactive_kept
                           || (!vta && tail_left)
                           || (info_i.narrowing && vd_eval.frac)));

  // --------------------------------------------------------------------------
  // Micro-op
  // --------------------------------------------------------------------------

  vopnd_t vs1_opnd;
  vopnd_t vs2_opnd;
  vopnd_t vd_opnd;
  xlen_t  scalar;

  always_comb begin
    vs1_opnd = '0;
    vs2_opnd = '0;
    vd_opnd  = '0;

    if (info_i.vs1.valid) begin
      vs1_opnd = '{1'b1, info_i.vs1.base, vs1_eval.eew, vs1_eval.emul, vs1_eval.is_mask};
    end
    if (info_i.vs2.valid) begin
      vs2_opnd = '{1'b1, info_i.vs2.base, vs2_eval.eew, vs2_eval.emul, vs2_eval.is_mask};
    end
    if (info_i.vd.valid) begin
      vd_opnd = '{1'b1, info_i.vd.base, vd_eval.eew, vd_eval.emul, vd_eval.is_mask};
    end
  end

  // vcpop.m and vfirst.m take no scalar operand, so their field carries the
  // result for vl = 0 (0, or -1 for vfirst.m) without waiting for no_exec.
  always_comb begin
    scalar = info_i.scalar;
    if (info_i.empty_scalar) scalar = info_i.empty_ones ? '1 : '0;
  end

  always_comb begin
    uop_o             = '0;
    uop_o.fu          = info_i.fu;
    uop_o.op          = info_i.op;
    uop_o.illegal     = illegal;
    uop_o.vs1         = vs1_opnd;
    uop_o.vs2         = vs2_opnd;
    uop_o.vd          = vd_opnd;
    uop_o.vd_write    = info_i.vd_write && !illegal && !no_exec;
    uop_o.vd_read     = vd_read && !illegal && !no_exec;
    uop_o.masked      = info_i.masked;
    uop_o.use_scalar  = info_i.use_scalar;
    uop_o.scalar      = scalar;
    uop_o.scalar2     = rs2_i;
    uop_o.sew         = sew;
    uop_o.lmul        = vtype_i.vlmul;
    uop_o.vta         = vta;
    uop_o.vma         = vtype_i.vma;
    uop_o.vl          = vl_eff;
    uop_o.vstart      = vstart_i;
    uop_o.frm         = frm_i;
    uop_o.vxrm        = vxrm_i;
    uop_o.no_exec     = no_exec;
    uop_o.scalar_dest = info_i.scalar_dest;
    uop_o.mem         = info_i.mem;
    uop_o.tags        = tags_i;
  end

endmodule
