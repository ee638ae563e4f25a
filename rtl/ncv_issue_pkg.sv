// ============================================================================
// ncv_issue_pkg.sv
// Issue-unit types and micro-op decode helpers
// ============================================================================

package ncv_issue_pkg;

  import ncv_pkg::*;

  // --------------------------------------------------------------------------
  // Streams and counts
  // --------------------------------------------------------------------------

  localparam int unsigned NumStreams = 4;
  localparam int unsigned StreamVs1 = 0;
  localparam int unsigned StreamVs2 = 1;
  localparam int unsigned StreamVd = 2;
  localparam int unsigned StreamMask = 3;
  localparam int unsigned PortsPerPipe = 3;

  localparam int unsigned CountW = $clog2(MaxGroupBeats) + 1;
  localparam int unsigned ShiftW = 3;

  typedef logic [CountW-1:0] count_t;
  typedef logic [ShiftW-1:0] shift_t;
  typedef logic [NumPhysRegs-1:0] preg_vec_t;

  // Element group g reads beat (g >> shift) of each stream
  typedef struct packed {
    eew_e                    widest;
    count_t                  groups;
    shift_t [NumStreams-1:0] shift;
    count_t [NumStreams-1:0] beats;
  } seq_info_t;

  // Register holding beat 0 of each stream, where the stream is read
  typedef struct packed {
    logic [NumStreams-1:0]  need;
    preg_t [NumStreams-1:0] preg;
  } first_beats_t;

  // Fields a queue compares on every entry. pipe picks MUL or FPU in the
  // multiply/FP queue and store in the load-store queue.
  typedef struct packed {
    rob_id_t      rob_id;
    preg_vec_t    need_all;
    first_beats_t first;
    logic         pipe;
  } queue_key_t;

  // Payload of a streamed queue, read only through the pick
  typedef struct packed {
    ruop_t     ruop;
    seq_info_t info;
  } queue_entry_t;

  typedef struct packed {
    exec_ctrl_t           ctrl;
    seq_info_t            info;
    preg_t [MaxGroup-1:0] vs1_preg;
    preg_t [MaxGroup-1:0] vs2_preg;
    preg_t [MaxGroup-1:0] vd_old_preg;
    preg_t                v0_preg;
  } seq_instr_t;

  // Data group of a store handed to the AGU
  typedef struct packed {
    rob_id_t              rob_id;
    preg_t [MaxGroup-1:0] pregs;
    count_t               beats;
  } store_desc_t;

  // --------------------------------------------------------------------------
  // Operand decode
  // --------------------------------------------------------------------------

  // The helpers below take whole micro-ops and read a few fields of each
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic logic reads_vs1(uop_t uop);
    return uop.vs1.valid && !uop.use_scalar;
  endfunction

  function automatic logic is_indexed(uop_t uop);
    return uop.mem.mop == MopIdxUnord || uop.mem.mop == MopIdxOrd;
  endfunction

  function automatic logic [3:0] opnd_nregs(vopnd_t opnd);
    return opnd.is_mask ? 4'd1 : emul_nregs(opnd.emul);
  endfunction

  function automatic logic [3:0] vd_group_nregs(uop_t uop);
    if (uop.fu == FuLoad || uop.fu == FuStore) return uop_vd_nregs(uop);
    return opnd_nregs(uop.vd);
  endfunction

  function automatic preg_vec_t preg_onehot(preg_t preg);
    return preg_vec_t'(1) << preg;
  endfunction

  // One decoder per register of the group, ORed together
  function automatic preg_vec_t group_vec(preg_t [MaxGroup-1:0] pregs, logic [3:0] nregs);
    preg_vec_t vec;
    vec = '0;
    for (int i = 0; i < MaxGroup; i++) begin
      vec |= (4'(i) < nregs) ? preg_onehot(pregs[i]) : '0;
    end
    return vec;
  endfunction

  // --------------------------------------------------------------------------
  // Element-group sequencing
  // --------------------------------------------------------------------------

  // Beats of a stream, never past the end of its own group
  function automatic count_t stream_beats(count_t groups, shift_t shift, logic [3:0] nregs);
    count_t beats;
    beats = count_t'((groups - count_t'(1)) >> shift) + count_t'(1);
    return (beats > count_t'({nregs, 1'b0})) ? count_t'({nregs, 1'b0}) : beats;
  endfunction

  // Groups that cover every beat of an operand group
  function automatic count_t cover_groups(eew_e widest, vopnd_t opnd);
    return count_t'({opnd_nregs(opnd), 1'b0}) << (shift_t'(widest) - shift_t'(opnd.eew));
  endfunction

  function automatic shift_t opnd_shift(eew_e widest, vopnd_t opnd);
    if (opnd.is_mask) return shift_t'(widest) + shift_t'(3);
    return shift_t'(widest) - shift_t'(opnd.eew);
  endfunction

  // The widest EEW sets the element group. Mask operands and a scalar vs1
  // take no part, and the count covers every register of the widest group.
  function automatic seq_info_t seq_info(uop_t uop);
    seq_info_t       info;
    logic            rd_vs1;
    logic            use_vd;
    logic            found;
    eew_e            widest;
    logic      [3:0] nregs;

    rd_vs1 = reads_vs1(uop);
    use_vd = uop.vd_write || uop.vd_read;

    found  = 1'b0;
    widest = uop.sew;
    if (rd_vs1 && !uop.vs1.is_mask) begin
      widest = uop.vs1.eew;
      found  = 1'b1;
    end
    if (uop.vs2.valid && !uop.vs2.is_mask && (!found || uop.vs2.eew > widest)) begin
      widest = uop.vs2.eew;
      found  = 1'b1;
    end
    if (use_vd && !uop.vd.is_mask && (!found || uop.vd.eew > widest)) begin
      widest = uop.vd.eew;
      found  = 1'b1;
    end

    nregs = found ? 4'd1 : emul_nregs(uop.lmul);
    if (rd_vs1 && !uop.vs1.is_mask && uop.vs1.eew == widest && opnd_nregs(uop.vs1) > nregs) begin
      nregs = opnd_nregs(uop.vs1);
    end
    if (uop.vs2.valid && !uop.vs2.is_mask && uop.vs2.eew == widest && opnd_nregs(
            uop.vs2
        ) > nregs) begin
      nregs = opnd_nregs(uop.vs2);
    end
    if (use_vd && !uop.vd.is_mask && uop.vd.eew == widest && opnd_nregs(uop.vd) > nregs) begin
      nregs = opnd_nregs(uop.vd);
    end

    // A narrowing result into a fractional group has more destination beats
    // than its source group covers. A fractional source never adds groups,
    // because its register holds less than one group of elements.
    info.widest = widest;
    info.groups = count_t'({nregs, 1'b0});
    if (use_vd && !uop.vd.is_mask && cover_groups(widest, uop.vd) > info.groups) begin
      info.groups = cover_groups(widest, uop.vd);
    end
    info.shift[StreamVs1] = opnd_shift(widest, uop.vs1);
    info.shift[StreamVs2] = opnd_shift(widest, uop.vs2);
    info.shift[StreamVd] = opnd_shift(widest, uop.vd);
    info.shift[StreamMask] = shift_t'(widest) + shift_t'(3);
    info.beats[StreamVs1] = rd_vs1 ?
        stream_beats(info.groups, info.shift[StreamVs1], opnd_nregs(uop.vs1)) : '0;
    info.beats[StreamVs2] = uop.vs2.valid ?
        stream_beats(info.groups, info.shift[StreamVs2], opnd_nregs(uop.vs2)) : '0;
    info.beats[StreamVd] = uop.vd_read ?
        stream_beats(info.groups, info.shift[StreamVd], opnd_nregs(uop.vd)) : '0;
    info.beats[StreamMask] = uop.masked ? stream_beats(info.groups, info.shift[StreamMask], 4'd1) :
        '0;
    return info;
  endfunction

  // --------------------------------------------------------------------------
  // Wake-up sets
  // --------------------------------------------------------------------------

  // Every register an instruction waits on. A store leaves its data group
  // to the store-data sequencer. A load leaves its old destination to the
  // memory unit, which reads each beat once the scoreboard has it stored,
  // so a gather can enter the load table behind the one that writes its
  // old destination.
  function automatic preg_vec_t need_all(ruop_t ruop);
    preg_vec_t vec;
    uop_t      uop;
    uop = ruop.uop;
    vec = '0;
    if (uop.fu == FuLoad || uop.fu == FuStore) begin
      if (is_indexed(uop) && uop.vs2.valid) vec |= group_vec(ruop.vs2_preg, opnd_nregs(uop.vs2));
    end else begin
      if (reads_vs1(uop)) vec |= group_vec(ruop.vs1_preg, opnd_nregs(uop.vs1));
      if (uop.vs2.valid) vec |= group_vec(ruop.vs2_preg, opnd_nregs(uop.vs2));
    end
    if (uop.vd_read && uop.fu != FuStore && uop.fu != FuLoad) begin
      vec |= group_vec(ruop.vd_old_preg, vd_group_nregs(uop));
    end
    if (uop.masked) vec |= preg_onehot(ruop.v0_preg);
    return vec;
  endfunction

  // Beats 0 that must be written before a streamed instruction wakes
  function automatic first_beats_t need_first(ruop_t ruop);
    first_beats_t first;
    uop_t         uop;
    uop                    = ruop.uop;
    first.need[StreamVs1]  = reads_vs1(uop);
    first.need[StreamVs2]  = uop.vs2.valid;
    first.need[StreamVd]   = uop.vd_read;
    first.need[StreamMask] = uop.masked;
    first.preg[StreamVs1]  = ruop.vs1_preg[0];
    first.preg[StreamVs2]  = ruop.vs2_preg[0];
    first.preg[StreamVd]   = ruop.vd_old_preg[0];
    first.preg[StreamMask] = ruop.v0_preg;
    return first;
  endfunction

  // A beat is written once it is stored or broadcast in this cycle. Only
  // bank {preg[0], beat} can broadcast it, so one compare replaces the decode
  // of every broadcast and keeps the write-back ports off the wide mux.
  // Both beats are looked up as one vector, so no select sits between two
  // lookups for synthesis to share.
  function automatic logic beat_written(preg_vec_t stored0, preg_vec_t stored1,
                                        vrf_wb_t [NumBanks-1:0] wb, preg_t preg, logic beat);
    logic    [2*NumPhysRegs-1:0] stored;
    vrf_wb_t                     bank_wb;
    stored  = {stored1, stored0};
    bank_wb = wb[{preg[0], beat}];
    return stored[{beat, preg}] || (bank_wb.valid && bank_wb.preg == preg);
  endfunction

  function automatic preg_vec_t dest_vec(ruop_t ruop);
    if (!ruop.uop.vd_write) return '0;
    return group_vec(ruop.vd_preg, vd_group_nregs(ruop.uop));
  endfunction

  // --------------------------------------------------------------------------
  // Pipe control
  // --------------------------------------------------------------------------

  function automatic exec_ctrl_t exec_ctrl(ruop_t ruop);
    exec_ctrl_t ctrl;
    ctrl.rob_id     = ruop.rob_id;
    ctrl.fu         = ruop.uop.fu;
    ctrl.op         = ruop.uop.op;
    ctrl.sew        = ruop.uop.sew;
    ctrl.vs1_eew    = ruop.uop.vs1.eew;
    ctrl.vs2_eew    = ruop.uop.vs2.eew;
    ctrl.vd_eew     = ruop.uop.vd.eew;
    ctrl.vs2_emul   = ruop.uop.vs2.emul;
    ctrl.vd_emul    = ruop.uop.vd.emul;
    ctrl.vd_mask    = ruop.uop.vd.is_mask;
    ctrl.vd_write   = ruop.uop.vd_write;
    ctrl.masked     = ruop.uop.masked;
    ctrl.vta        = ruop.uop.vta;
    ctrl.vma        = ruop.uop.vma;
    ctrl.vl         = ruop.uop.vl;
    ctrl.vstart     = ruop.uop.vstart;
    ctrl.use_scalar = ruop.uop.use_scalar;
    ctrl.scalar     = ruop.uop.scalar;
    ctrl.frm        = ruop.uop.frm;
    ctrl.vxrm       = ruop.uop.vxrm;
    ctrl.vd_preg    = ruop.vd_preg;
    return ctrl;
  endfunction

  function automatic store_desc_t store_desc(ruop_t ruop);
    store_desc_t desc;
    desc.rob_id = ruop.rob_id;
    desc.pregs  = ruop.vd_old_preg;
    desc.beats  = count_t'({uop_vd_nregs(ruop.uop), 1'b0});
    return desc;
  endfunction

  function automatic seq_instr_t seq_instr(queue_entry_t entry);
    seq_instr_t instr;
    instr.ctrl        = exec_ctrl(entry.ruop);
    instr.info        = entry.info;
    instr.vs1_preg    = entry.ruop.vs1_preg;
    instr.vs2_preg    = entry.ruop.vs2_preg;
    instr.vd_old_preg = entry.ruop.vd_old_preg;
    instr.v0_preg     = entry.ruop.v0_preg;
    return instr;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
