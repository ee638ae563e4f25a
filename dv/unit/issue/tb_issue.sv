// ============================================================================
// tb_issue.sv
// Random and directed testbench of the issue unit
// ============================================================================

module tb_issue
  import ncv_pkg::*;
#(
    parameter int unsigned Entries        = NcvCfg.queue_entries,
    parameter int unsigned StreamBeats    = NcvCfg.stream_beats,
    parameter int unsigned SequencerSlots = NcvCfg.sequencer_slots
);

  function automatic ncv_cfg_t issue_cfg();
    ncv_cfg_t cfg;
    cfg                 = NcvCfg;
    cfg.queue_entries   = Entries;
    cfg.stream_beats    = StreamBeats;
    cfg.sequencer_slots = SequencerSlots;
    return cfg;
  endfunction

  localparam ncv_cfg_t IssueCfg = issue_cfg();

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------

  localparam int unsigned Lat = VrfReadLatency;
  localparam int unsigned Watchdog = 4000;

  int unsigned                       seed;
  int                                num_instrs;
  int                                flush_rate;
  int                                long_load_rate;
  int                                ready_rate;
  int                                stream_regs;
  int                                grant_rate;
  int                                min_permille;
  int                                errors;
  longint                            cycle;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              issue_valid;
  logic        [      NumQueues-1:0] queue_ready;
  ruop_t                             issue_uop;
  logic        [    NumPhysRegs-1:0] preg_alloc;
  vrf_wb_t     [       NumBanks-1:0] vrf_wb;
  flush_t                            flush;
  logic        [NumIssueRdPorts-1:0] rd_valid;
  vrf_rd_req_t [NumIssueRdPorts-1:0] rd_req;
  logic        [NumIssueRdPorts-1:0] rd_gnt;
  logic        [NumIssueRdPorts-1:0] rd_rsp_valid;
  vrf_rd_rsp_t [NumIssueRdPorts-1:0] rd_rsp;
  logic        [                2:0] beat_valid;
  logic        [                2:0] beat_ready;
  opnd_beat_t  [                2:0] beat;
  logic                              perm_valid;
  logic                              perm_ready;
  ruop_t                             perm_uop;
  logic                              agu_valid;
  logic                              agu_ready;
  ruop_t                             agu_uop;
  logic                              store_valid;
  logic                              store_ready;
  store_beat_t                       store_beat;
  logic        [      NumQueues-1:0] select_valid;
  logic        [    NumPhysRegs-1:0] stored0;
  logic        [    NumPhysRegs-1:0] stored1;
  rob_id_t     [      NumQueues-1:0] select_rob_id;

  ncv_issue #(
      .Cfg(IssueCfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .issue_valid_i     (issue_valid),
      .queue_ready_o     (queue_ready),
      .issue_uop_i       (issue_uop),
      .preg_alloc_i      (preg_alloc),
      .vrf_wb_i          (vrf_wb),
      .flush_i           (flush),
      .vrf_rd_valid_o    (rd_valid),
      .vrf_rd_req_o      (rd_req),
      .vrf_rd_gnt_i      (rd_gnt),
      .vrf_rd_rsp_valid_i(rd_rsp_valid),
      .vrf_rd_rsp_i      (rd_rsp),
      .alu_beat_valid_o  (beat_valid[0]),
      .alu_beat_ready_i  (beat_ready[0]),
      .alu_beat_o        (beat[0]),
      .mul_beat_valid_o  (beat_valid[1]),
      .mul_beat_ready_i  (beat_ready[1]),
      .mul_beat_o        (beat[1]),
      .fpu_beat_valid_o  (beat_valid[2]),
      .fpu_beat_ready_i  (beat_ready[2]),
      .fpu_beat_o        (beat[2]),
      .perm_valid_o      (perm_valid),
      .perm_ready_i      (perm_ready),
      .perm_uop_o        (perm_uop),
      .agu_valid_o       (agu_valid),
      .agu_ready_i       (agu_ready),
      .agu_uop_o         (agu_uop),
      .store_beat_valid_o(store_valid),
      .store_beat_ready_i(store_ready),
      .store_beat_o      (store_beat),
      .stored0_o         (stored0),
      .stored1_o         (stored1),
      .select_valid_o    (select_valid),
      .select_rob_id_o   (select_rob_id)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------

  typedef struct {
    bit    live;
    int    seq;
    ruop_t ruop;
    int    groups;
    int    groups_seen;
    int    dest_beats;
    int    dest_written;
    int    store_seen;
    bit    handed;
    bit    selected;
    int    pipe;
  } instr_t;

  typedef struct {
    int      seq;
    rob_id_t rob_id;
    int      preg;
    int      beat;
    longint  due;
  } write_t;

  typedef struct {
    bit          valid;
    vrf_rd_rsp_t rsp;
  } rsp_slot_t;

  instr_t      rob            [   2*RobEntries];
  int          rob_head;
  int          rob_tail;
  int          map            [    NumArchRegs];
  int          free_list      [              $];
  int          gen            [    NumPhysRegs];
  bit          written        [    NumPhysRegs] [  2];
  bit          issued         [    NumPhysRegs];
  bit          load_dest      [    NumPhysRegs];
  beat_t       mem_data       [    NumPhysRegs] [  2];
  lane_mask_t  mem_poison     [    NumPhysRegs] [  2];
  write_t      writes         [              $];
  rsp_slot_t   rsp_pipe       [NumIssueRdPorts] [Lat];
  int          pipe_cur       [              3];
  int          ldst_order     [              $];
  int          store_order    [              $];
  int          next_seq;
  int          renamed;
  int          committed;
  int          discarded;
  int          beats_checked;
  int          stores_checked;
  longint      last_progress;
  bit          flush_pending;
  rob_id_t     flush_id;
  bit          flush_all;
  int          quiet;
  bit          held_valid;
  int          fu_count       [              8];
  bit          stalled_beat   [              3];
  opnd_beat_t  held_beat      [              3];
  bit          stalled_perm;
  bit          stalled_agu;
  int          handoffs_matched;
  bit          stalled_store;
  ruop_t       held_perm;
  ruop_t       held_agu;
  store_beat_t held_store;
  longint      first_alu_beat;
  longint      last_alu_beat;
  int          alu_beats;
  uop_t        held_uop;
  bit          probe_due;
  bit          probe_active;
  rob_id_t     probe_id;
  longint      probe_flush;
  int          probes;

  // --------------------------------------------------------------------------
  // Data of a written beat
  // --------------------------------------------------------------------------

  function automatic logic [63:0] mix(logic [63:0] value);
    value = value ^ (value >> 31);
    value = value * 64'h9e37_79b9_7f4a_7c15;
    value = value ^ (value >> 29);
    return value;
  endfunction

  function automatic beat_t beat_value(int generation, int preg, int beat_num);
    beat_t data;
    for (int lane = 0; lane < NumLanes; lane++) begin
      data[lane*64+:64] = mix(64'(generation) << 16 ^ 64'(preg) << 4 ^ 64'(beat_num) << 2 ^
                              64'(lane) ^ 64'h1234_5678_0000_0000);
    end
    return data;
  endfunction

  function automatic lane_mask_t beat_poison(int generation, int preg, int beat_num);
    logic [63:0] value;
    value = mix(64'(generation) * 64'd977 + 64'(preg) * 64'd31 + 64'(beat_num) + 64'd5);
    return (value[9:0] < 10'd40) ? value[19:16] : 4'b0;
  endfunction

  function automatic int rob_slot(rob_id_t id);
    return int'(id);
  endfunction

  function automatic int nregs_of(logic [2:0] emul);
    case (emul)
      3'b001:  return 2;
      3'b010:  return 4;
      3'b011:  return 8;
      default: return 1;
    endcase
  endfunction

  function automatic int opnd_regs(vopnd_t opnd);
    return opnd.is_mask ? 1 : nregs_of(opnd.emul);
  endfunction

  function automatic int dest_regs(uop_t uop);
    if (uop.fu == FuLoad || uop.fu == FuStore)
      return nregs_of(uop.vd.emul) * (int'(uop.mem.nf) + 1);
    return opnd_regs(uop.vd);
  endfunction

  function automatic bit vs1_read(uop_t uop);
    return uop.vs1.valid && !uop.use_scalar;
  endfunction

  // Element groups from the widest operand, counted in bytes
  function automatic int widest_bytes(uop_t uop);
    int widest;
    widest = 0;
    if (vs1_read(uop) && !uop.vs1.is_mask) widest = 1 << uop.vs1.eew;
    if (uop.vs2.valid && !uop.vs2.is_mask && (1 << uop.vs2.eew) > widest) widest = 1 << uop.vs2.eew;
    if ((uop.vd_write || uop.vd_read) && !uop.vd.is_mask && (1 << uop.vd.eew) > widest) begin
      widest = 1 << uop.vd.eew;
    end
    return widest == 0 ? (1 << uop.sew) : widest;
  endfunction

  function automatic int group_count(uop_t uop);
    int widest;
    int regs;
    int groups;
    widest = widest_bytes(uop);
    regs   = 0;
    if (vs1_read(uop) && !uop.vs1.is_mask && (1 << uop.vs1.eew) == widest)
      regs = opnd_regs(uop.vs1);
    if (uop.vs2.valid && !uop.vs2.is_mask && (1 << uop.vs2.eew) == widest && opnd_regs(
            uop.vs2
        ) > regs)
      regs = opnd_regs(uop.vs2);
    if ((uop.vd_write || uop.vd_read) && !uop.vd.is_mask && (1 << uop.vd.eew) == widest &&
        opnd_regs(
            uop.vd
        ) > regs)
      regs = opnd_regs(uop.vd);
    if (regs == 0) regs = nregs_of(uop.lmul);
    groups = 2 * regs;
    // Enough groups to cover every destination beat
    if ((uop.vd_write || uop.vd_read) && !uop.vd.is_mask &&
        2 * opnd_regs(uop.vd) * (widest >> uop.vd.eew) > groups)
      groups = 2 * opnd_regs(uop.vd) * (widest >> uop.vd.eew);
    return groups;
  endfunction

  // Beat of a group holding element first_elem, as {register, beat}
  function automatic int opnd_beat_index(vopnd_t opnd, int first_elem);
    if (opnd.is_mask) return first_elem / 256;
    return (first_elem * (1 << opnd.eew)) / 32;
  endfunction

  function automatic void expect_beat(int pipe_num, opnd_beat_t got, instr_t instr, int group);
    uop_t         uop;
    int           elems;
    int           first_elem;
    int           index;
    int           preg;
    logic [511:0] v0_bits;
    logic [511:0] v0_mask;
    logic [  3:0] v0_poison;
    uop = instr.ruop.uop;
    elems = 32 / widest_bytes(uop);
    first_elem = group * elems;

    if (got.ctrl.rob_id != instr.ruop.rob_id || got.ctrl.fu != uop.fu || got.ctrl.op != uop.op ||
        got.ctrl.vd_preg != instr.ruop.vd_preg || got.ctrl.vl != uop.vl ||
        got.ctrl.masked != uop.masked || got.ctrl.use_scalar != uop.use_scalar ||
        got.ctrl.scalar != uop.scalar || got.ctrl.vd_mask != uop.vd.is_mask) begin
      $error("pipe %0d: control mismatch for rob %0d", pipe_num, instr.ruop.rob_id);
      errors++;
    end
    if (got.egrp != beat_idx_t'(group) || got.first != (group == 0) ||
        got.last != (group == instr.groups - 1)) begin
      $error("pipe %0d: rob %0d group %0d seen as egrp %0d first %0b last %0b", pipe_num,
             instr.ruop.rob_id, group, got.egrp, got.first, got.last);
      errors++;
    end

    if (vs1_read(uop)) begin
      index = opnd_beat_index(uop.vs1, first_elem);
      preg  = instr.ruop.vs1_preg[index/2];
      if (index >= 2 * opnd_regs(uop.vs1)) begin
        if (got.vs1 != '0 || got.vs1_poison != '0) begin
          $error("pipe %0d: rob %0d group %0d vs1 past its group is not zero", pipe_num,
                 instr.ruop.rob_id, group);
          errors++;
        end
      end else if (got.vs1 != beat_value(
              gen[preg], preg, index % 2
          ) || got.vs1_poison != beat_poison(
              gen[preg], preg, index % 2
          )) begin
        $error("pipe %0d: rob %0d group %0d vs1 mismatch (p%0d beat %0d)", pipe_num,
               instr.ruop.rob_id, group, preg, index % 2);
        errors++;
      end
    end
    if (uop.vs2.valid) begin
      index = opnd_beat_index(uop.vs2, first_elem);
      preg  = instr.ruop.vs2_preg[index/2];
      if (index >= 2 * opnd_regs(uop.vs2)) begin
        if (got.vs2 != '0 || got.vs2_poison != '0) begin
          $error("pipe %0d: rob %0d group %0d vs2 past its group is not zero", pipe_num,
                 instr.ruop.rob_id, group);
          errors++;
        end
      end else if (got.vs2 != beat_value(
              gen[preg], preg, index % 2
          ) || got.vs2_poison != beat_poison(
              gen[preg], preg, index % 2
          )) begin
        $error("pipe %0d: rob %0d group %0d vs2 mismatch (p%0d beat %0d)", pipe_num,
               instr.ruop.rob_id, group, preg, index % 2);
        errors++;
      end
    end
    if (uop.vd_read) begin
      index = opnd_beat_index(uop.vd, first_elem);
      preg  = instr.ruop.vd_old_preg[index/2];
      if (index >= 2 * opnd_regs(uop.vd)) begin
        if (got.vd != '0 || got.vd_poison != '0) begin
          $error("pipe %0d: rob %0d group %0d vd past its group is not zero", pipe_num,
                 instr.ruop.rob_id, group);
          errors++;
        end
      end else if (got.vd != beat_value(
              gen[preg], preg, index % 2
          ) || got.vd_poison != beat_poison(
              gen[preg], preg, index % 2
          )) begin
        $error("pipe %0d: rob %0d group %0d vd mismatch (p%0d beat %0d)", pipe_num,
               instr.ruop.rob_id, group, preg, index % 2);
        errors++;
      end
    end
    if (uop.masked) begin
      preg = instr.ruop.v0_preg;
      v0_bits = {beat_value(gen[preg], preg, 1), beat_value(gen[preg], preg, 0)};
      v0_poison = {beat_poison(gen[preg], preg, 1), beat_poison(gen[preg], preg, 0)} >>
          ((first_elem / 256) * 4);
      v0_mask = (512'(1) << elems) - 512'(1);
      if ((512'(got.mask) & v0_mask) != ((v0_bits >> first_elem) & v0_mask) ||
          got.mask_poison != v0_poison[(first_elem%256)/64]) begin
        $error("pipe %0d: rob %0d group %0d mask mismatch", pipe_num, instr.ruop.rob_id, group);
        errors++;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Random micro-ops
  // --------------------------------------------------------------------------

  function automatic int rand_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic areg_t aligned_base(int regs);
    return areg_t'(rand_range(0, 32 / regs - 1) * regs);
  endfunction

  function automatic logic [2:0] emul_code(int regs);
    case (regs)
      2:       return 3'b001;
      4:       return 3'b010;
      8:       return 3'b011;
      default: return 3'b000;
    endcase
  endfunction

  function automatic vopnd_t make_opnd(eew_e eew, int regs, bit fraction);
    vopnd_t opnd;
    opnd.valid   = 1'b1;
    opnd.eew     = eew;
    opnd.emul    = fraction ? 3'b111 : emul_code(regs);
    opnd.is_mask = 1'b0;
    opnd.base    = aligned_base(regs);
    return opnd;
  endfunction

  function automatic vopnd_t mask_opnd();
    vopnd_t opnd;
    opnd         = '0;
    opnd.valid   = 1'b1;
    opnd.is_mask = 1'b1;
    opnd.base    = areg_t'(rand_range(0, 31));
    return opnd;
  endfunction

  // Independent ALU adds of one group size, reading v0-v15 and writing
  // v16-v31, to measure the sequencer stream rate
  function automatic uop_t stream_uop();
    uop_t uop;
    uop          = '0;
    uop.fu       = FuAlu;
    uop.sew      = Ew64;
    uop.lmul     = emul_code(stream_regs);
    uop.vl       = vl_t'(8 * stream_regs);
    uop.vs1      = make_opnd(Ew64, stream_regs, 1'b0);
    uop.vs2      = make_opnd(Ew64, stream_regs, 1'b0);
    uop.vd       = make_opnd(Ew64, stream_regs, 1'b0);
    uop.vs1.base = areg_t'(int'(uop.vs1.base) % 16);
    uop.vs2.base = areg_t'(int'(uop.vs2.base) % 16);
    uop.vd.base  = areg_t'(16 + int'(uop.vd.base) % 16);
    uop.vd_write = 1'b1;
    return uop;
  endfunction

  // LMUL 1 add of two committed registers
  function automatic uop_t probe_uop();
    uop_t uop;
    uop          = '0;
    uop.fu       = FuAlu;
    uop.sew      = Ew32;
    uop.lmul     = 3'b000;
    uop.vl       = vl_t'(16);
    uop.vs1      = make_opnd(Ew32, 1, 1'b0);
    uop.vs2      = make_opnd(Ew32, 1, 1'b0);
    uop.vd       = make_opnd(Ew32, 1, 1'b0);
    uop.vd_write = 1'b1;
    return uop;
  endfunction

  function automatic uop_t random_uop();
    uop_t uop;
    int   pick;
    int   regs;
    int   sew;
    int   form;
    bit   fraction;

    uop = '0;
    pick = rand_range(0, 99);
    uop.fu     = pick < 35 ? FuAlu : pick < 45 ? FuMul : pick < 60 ? FuFpu :
                 pick < 70 ? FuPerm : pick < 87 ? FuLoad : FuStore;
    sew = (uop.fu == FuFpu) ? rand_range(2, 3) : rand_range(0, 3);
    uop.sew = eew_e'(sew);
    regs = 1 << rand_range(0, 3);
    fraction = (regs == 1) && (rand_range(0, 3) == 0);
    uop.lmul = fraction ? 3'b111 : emul_code(regs);
    uop.op = op_t'(rand_range(0, 20));
    uop.vl = vl_t'(rand_range(1, 512));
    uop.scalar = {$urandom, $urandom};
    uop.masked = rand_range(0, 3) == 0;
    uop.vta = 1'(rand_range(0, 1));
    uop.vma = 1'(rand_range(0, 1));
    uop.tags = '0;

    case (uop.fu)
      FuAlu, FuMul, FuFpu: begin
        form         = rand_range(0, 9);
        uop.vs1      = make_opnd(uop.sew, regs, fraction);
        uop.vs2      = make_opnd(uop.sew, regs, fraction);
        uop.vd       = make_opnd(uop.sew, regs, fraction);
        uop.vd_write = 1'b1;
        uop.vd_read  = rand_range(0, 2) == 0;
        if (form < 2) uop.use_scalar = 1'b1;
        if (form == 2 && sew < 3 && regs < 8) begin
          // Widening
          uop.vd = make_opnd(eew_e'(sew + 1), regs * 2, 1'b0);
        end else if (form == 3 && sew < 3 && regs < 8) begin
          // Narrowing
          uop.vs2 = make_opnd(eew_e'(sew + 1), regs * 2, 1'b0);
        end else if (form == 4) begin
          // Compare into a mask
          uop.vd = mask_opnd();
        end else if (form == 5 && sew > 0 && uop.fu == FuAlu) begin
          // Extension by 2, 4 or 8
          pick = rand_range(1, sew);
          uop.vs1.valid = 1'b0;
          uop.vs2 = make_opnd(eew_e'(sew - pick), regs, fraction || regs < (1 << pick));
          if (regs >= (1 << pick)) begin
            uop.vs2.emul = emul_code(regs >> pick);
            uop.vs2.base = aligned_base(regs >> pick);
          end
        end else if (form == 6) begin
          uop.vs1.valid = 1'b0;
        end
      end
      FuPerm: begin
        uop.vs1       = make_opnd(uop.sew, regs, fraction);
        uop.vs2       = make_opnd(uop.sew, regs, fraction);
        uop.vd        = make_opnd(uop.sew, regs, fraction);
        uop.vs1.valid = rand_range(0, 1) == 0;
        uop.vd_write  = 1'b1;
        uop.vd_read   = rand_range(0, 2) == 0;
      end
      default: begin
        uop.vd       = make_opnd(eew_e'(rand_range(0, 3)), regs, fraction);
        uop.mem.mop  = rand_range(0, 2) == 0 ? MopIdxUnord : MopUnit;
        uop.mem.kind = UnitNormal;
        // Segment forms of up to eight registers in all
        if (rand_range(0, 3) == 0) begin
          uop.mem.nf  = 3'(rand_range(0, 8 / regs - 1));
          uop.vd.base = areg_t'(rand_range(0, 32 - regs * (int'(uop.mem.nf) + 1)) / regs * regs);
        end
        if (uop.mem.mop == MopIdxUnord)
          uop.vs2 = make_opnd(eew_e'(rand_range(0, 3)), regs, fraction);
        uop.vd_write = uop.fu == FuLoad;
        uop.vd_read  = uop.fu == FuStore || rand_range(0, 3) == 0;
      end
    endcase
    return uop;
  endfunction

  // --------------------------------------------------------------------------
  // Rename model
  // --------------------------------------------------------------------------

  function automatic bit try_rename(uop_t uop, output ruop_t ruop,
                                    output logic [NumPhysRegs-1:0] alloc);
    int regs;
    int rob_count;
    rob_count = rob_tail - rob_head;
    regs      = uop.vd_write ? dest_regs(uop) : 0;
    alloc     = '0;
    ruop      = '0;
    if (rob_count >= RobEntries || free_list.size() < regs) return 1'b0;
    if (!queue_ready[fu_queue(uop.fu)]) return 1'b0;

    ruop.uop    = uop;
    ruop.rob_id = rob_id_t'(rob_tail);
    for (int idx = 0; idx < MaxGroup; idx++) begin
      ruop.vs1_preg[idx]    = preg_t'(map[(int'(uop.vs1.base) + idx) % NumArchRegs]);
      ruop.vs2_preg[idx]    = preg_t'(map[(int'(uop.vs2.base) + idx) % NumArchRegs]);
      ruop.vd_old_preg[idx] = preg_t'(map[(int'(uop.vd.base) + idx) % NumArchRegs]);
    end
    ruop.v0_preg = preg_t'(map[0]);
    for (int idx = 0; idx < regs; idx++) begin
      int preg;
      preg = free_list.pop_front();
      ruop.vd_preg[idx] = preg_t'(preg);
      alloc[preg] = 1'b1;
      map[(int'(uop.vd.base)+idx)%NumArchRegs] = preg;
      gen[preg] = next_seq;
      issued[preg] = 1'b0;
      load_dest[preg] = uop.fu == FuLoad;
      written[preg][0] = 1'b0;
      written[preg][1] = 1'b0;
    end
    return 1'b1;
  endfunction

  // Undo the map from the youngest instruction back to the flush point
  task automatic apply_flush(rob_id_t id, bit all);
    int stop;
    stop = rob_head;
    if (!all) begin
      for (int pos = rob_head; pos < rob_tail; pos++) begin
        if (rob_id_t'(pos) == id) stop = pos;
      end
    end
    for (int pos = rob_tail - 1; pos >= stop; pos--) begin
      instr_t instr;
      instr = rob[pos%(2*RobEntries)];
      if (instr.ruop.uop.vd_write) begin
        for (int idx = dest_regs(instr.ruop.uop) - 1; idx >= 0; idx--) begin
          map[(int'(instr.ruop.uop.vd.base)+idx)%NumArchRegs] = int'(instr.ruop.vd_old_preg[idx]);
          free_list.push_front(int'(instr.ruop.vd_preg[idx]));
        end
      end
      rob[pos%(2*RobEntries)].live = 1'b0;
      discarded++;
    end
    rob_tail = stop;
    if (probe_active && index_of(probe_id) < 0) probe_active = 1'b0;
    for (int pipe_num = 0; pipe_num < 3; pipe_num++) begin
      if (pipe_cur[pipe_num] >= 0 && !rob[pipe_cur[pipe_num]].live) pipe_cur[pipe_num] = -1;
    end
    while (ldst_order.size() > 0 && !rob[ldst_order[$]].live) void'(ldst_order.pop_back());
    while (store_order.size() > 0 && !rob[store_order[$]].live) void'(store_order.pop_back());
  endtask

  function automatic bit instr_done(instr_t instr);
    uop_t uop;
    uop = instr.ruop.uop;
    if (uop.vd_write && instr.dest_written < instr.dest_beats) return 1'b0;
    if (uop.fu == FuStore) return instr.store_seen == 2 * dest_regs(uop);
    if (uop.fu == FuAlu || uop.fu == FuMul || uop.fu == FuFpu)
      return instr.groups_seen == instr.groups;
    return instr.handed;
  endfunction

  function automatic int index_of(rob_id_t id);
    for (int pos = rob_head; pos < rob_tail; pos++) begin
      if (rob_id_t'(pos) == id) return pos % (2 * RobEntries);
    end
    return -1;
  endfunction

  // Destination beats follow the consumed groups, each after its own delay
  task automatic schedule_writes(int slot, int first_beat, int last_beat, int min_delay,
                                 int max_delay);
    instr_t instr;
    instr = rob[slot];
    for (int beat_num = first_beat; beat_num <= last_beat; beat_num++) begin
      write_t wr;
      wr.seq    = instr.seq;
      wr.rob_id = instr.ruop.rob_id;
      wr.preg   = int'(instr.ruop.vd_preg[beat_num/2]);
      wr.beat   = beat_num % 2;
      wr.due    = cycle + rand_range(min_delay, max_delay);
      writes.push_back(wr);
    end
  endtask

  function automatic bit sources_written(ruop_t ruop, bit with_vd);
    uop_t uop;
    uop = ruop.uop;
    if (vs1_read(uop) && uop.fu != FuLoad && uop.fu != FuStore) begin
      for (int idx = 0; idx < opnd_regs(uop.vs1); idx++) begin
        if (!written[ruop.vs1_preg[idx]][0] || !written[ruop.vs1_preg[idx]][1]) return 1'b0;
      end
    end
    if (uop.vs2.valid) begin
      for (int idx = 0; idx < opnd_regs(uop.vs2); idx++) begin
        if (!written[ruop.vs2_preg[idx]][0] || !written[ruop.vs2_preg[idx]][1]) return 1'b0;
      end
    end
    if (with_vd && uop.vd_read) begin
      for (int idx = 0; idx < dest_regs(uop); idx++) begin
        if (!written[ruop.vd_old_preg[idx]][0] || !written[ruop.vd_old_preg[idx]][1]) return 1'b0;
      end
    end
    if (uop.masked && (!written[ruop.v0_preg][0] || !written[ruop.v0_preg][1])) return 1'b0;
    return 1'b1;
  endfunction

  // A streamed instruction leaves its queue only when every source register
  // has an issued producer and beat 0 of each stream is written. A consumer
  // of a load still being written goes only when no older instruction for its
  // pipe waits in the queue.
  function automatic void check_streamed_select(int slot);
    ruop_t ruop;
    uop_t  uop;
    int    regs [$];
    int    firsts [$];
    bit    load_held;
    ruop = rob[slot].ruop;
    uop  = ruop.uop;
    if (vs1_read(uop)) begin
      for (int idx = 0; idx < opnd_regs(uop.vs1); idx++) regs.push_back(int'(ruop.vs1_preg[idx]));
      firsts.push_back(int'(ruop.vs1_preg[0]));
    end
    if (uop.vs2.valid) begin
      for (int idx = 0; idx < opnd_regs(uop.vs2); idx++) regs.push_back(int'(ruop.vs2_preg[idx]));
      firsts.push_back(int'(ruop.vs2_preg[0]));
    end
    if (uop.vd_read) begin
      for (int idx = 0; idx < opnd_regs(uop.vd); idx++) regs.push_back(int'(ruop.vd_old_preg[idx]));
      firsts.push_back(int'(ruop.vd_old_preg[0]));
    end
    if (uop.masked) begin
      regs.push_back(int'(ruop.v0_preg));
      firsts.push_back(int'(ruop.v0_preg));
    end

    load_held = 1'b0;
    foreach (regs[idx]) begin
      if (!issued[regs[idx]]) begin
        $error("rob %0d selected before the producer of p%0d", ruop.rob_id, regs[idx]);
        errors++;
      end
      if (load_dest[regs[idx]] && !(written[regs[idx]][0] && written[regs[idx]][1]))
        load_held = 1'b1;
    end
    foreach (firsts[idx]) begin
      if (!written[firsts[idx]][0]) begin
        $error("rob %0d selected before beat 0 of p%0d was written", ruop.rob_id, firsts[idx]);
        errors++;
      end
    end

    if (load_held) begin
      for (int pos = rob_head; pos < rob_tail; pos++) begin
        int other;
        other = pos % (2 * RobEntries);
        if (other == slot) break;
        if (rob[other].live && !rob[other].selected && rob[other].pipe == rob[slot].pipe &&
            fu_queue(
                rob[other].ruop.uop.fu
            ) == fu_queue(
                uop.fu
            )) begin
          $error("rob %0d, chained on a load, passed older rob %0d of its pipe", ruop.rob_id,
                 rob[other].ruop.rob_id);
          errors++;
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("instrs=%d", num_instrs)) num_instrs = 3000;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 3;
    if (!$value$plusargs("long_load_rate=%d", long_load_rate)) long_load_rate = 5;
    if (!$value$plusargs("ready_rate=%d", ready_rate)) ready_rate = 80;
    if (!$value$plusargs("stream_regs=%d", stream_regs)) stream_regs = 0;
    if (!$value$plusargs("grant_rate=%d", grant_rate)) grant_rate = 90;
    if (!$value$plusargs("min_permille=%d", min_permille)) min_permille = 0;
    void'($urandom(seed));

    errors = 0;
    cycle = 0;
    rob_head = 0;
    rob_tail = 0;
    next_seq = 1;
    renamed = 0;
    committed = 0;
    discarded = 0;
    beats_checked = 0;
    stores_checked = 0;
    last_progress = 0;
    flush_pending = 1'b0;
    quiet = 0;
    held_valid = 1'b0;
    probe_due = 1'b0;
    probe_active = 1'b0;
    probes = 0;
    for (int fu = 0; fu < 8; fu++) fu_count[fu] = 0;
    alu_beats = 0;
    stalled_perm = 1'b0;
    stalled_agu = 1'b0;
    stalled_store = 1'b0;
    for (int pipe_num = 0; pipe_num < 3; pipe_num++) stalled_beat[pipe_num] = 1'b0;
    first_alu_beat = 0;
    last_alu_beat  = 0;
    for (int reg_num = 0; reg_num < NumArchRegs; reg_num++) map[reg_num] = reg_num;
    for (int preg = NumArchRegs; preg < NumPhysRegs; preg++) free_list.push_back(preg);
    for (int preg = 0; preg < NumPhysRegs; preg++) begin
      gen[preg] = 0;
      issued[preg] = 1'b1;
      load_dest[preg] = 1'b0;
      for (int beat_num = 0; beat_num < 2; beat_num++) begin
        written[preg][beat_num]    = 1'b1;
        mem_data[preg][beat_num]   = beat_value(0, preg, beat_num);
        mem_poison[preg][beat_num] = beat_poison(0, preg, beat_num);
      end
    end
    for (int slot = 0; slot < 2 * RobEntries; slot++) rob[slot].live = 1'b0;
    for (int pipe_num = 0; pipe_num < 3; pipe_num++) pipe_cur[pipe_num] = -1;
    for (int port = 0; port < NumIssueRdPorts; port++) begin
      for (int stage = 0; stage < Lat; stage++) rsp_pipe[port][stage].valid = 1'b0;
    end

    rst_n        = 1'b0;
    issue_valid  = 1'b0;
    issue_uop    = '0;
    preg_alloc   = '0;
    vrf_wb       = '0;
    flush        = '0;
    rd_gnt       = '0;
    rd_rsp_valid = '0;
    rd_rsp       = '0;
    beat_ready   = '0;
    perm_ready   = 1'b0;
    agu_ready    = 1'b0;
    store_ready  = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while (committed < num_instrs || rob_tail != rob_head) begin
      @(negedge clk);
      cycle++;
      step_inputs();
      #1;
      step_grants();
      #1;
      step_observe();
      if (cycle - last_progress > Watchdog) begin
        $error("no progress for %0d cycles (rob %0d..%0d)", Watchdog, rob_head, rob_tail);
        errors++;
        break;
      end
      if (errors > 20) break;
    end

    $display(
        "tb_issue seed %0d: %0d renamed, %0d committed, %0d discarded, %0d beats and %0d store beats checked, %0d cycles",
        seed, renamed, committed, discarded, beats_checked, stores_checked, cycle);
    $display("tb_issue %0d adds renamed right after a flush of everything", probes);
    $display("tb_issue %0d permute and load-store selects matched their hand-off",
             handoffs_matched);
    if (fu_count[FuPerm] + fu_count[FuLoad] + fu_count[FuStore] > 0 && handoffs_matched == 0) begin
      $error("no permute or load-store hand-off was seen");
      errors++;
    end
    $display("tb_issue renamed by unit: alu %0d mul %0d fpu %0d perm %0d load %0d store %0d",
             fu_count[FuAlu], fu_count[FuMul], fu_count[FuFpu], fu_count[FuPerm], fu_count[FuLoad],
             fu_count[FuStore]);
    if (alu_beats > 0) begin
      $display("tb_issue ALU stream: %0d beats in %0d cycles", alu_beats,
               last_alu_beat - first_alu_beat + 1);
      if (longint'(alu_beats) * 1000 < longint'(min_permille) * (last_alu_beat - first_alu_beat + 1)) begin
        $error("ALU stream below %0d beats per 1000 cycles", min_permille);
        errors++;
      end
    end
    if (errors != 0) $fatal(1, "tb_issue FAILED with %0d errors", errors);
    $display("tb_issue PASSED");
    $finish;
  end

  // --------------------------------------------------------------------------
  // Rename, one micro-op per cycle. One that finds no room waits, as it would
  // in the front end.
  // --------------------------------------------------------------------------

  task automatic rename_step();
    ruop_t                   ruop;
    logic  [NumPhysRegs-1:0] alloc;
    uop_t                    uop;

    if (!held_valid && renamed < num_instrs + discarded && rand_range(0, 99) < 85) begin
      held_uop   = (stream_regs != 0) ? stream_uop() : random_uop();
      held_valid = 1'b1;
    end
    if (probe_due || held_valid) begin
      uop = probe_due ? probe_uop() : held_uop;
      if (try_rename(uop, ruop, alloc)) begin
        int slot;
        if (probe_due) begin
          probe_due    = 1'b0;
          probe_id     = ruop.rob_id;
          probe_active = 1'b1;
          probes++;
        end else begin
          held_valid = 1'b0;
        end
        fu_count[int'(uop.fu)]++;
        slot                   = rob_tail % (2 * RobEntries);
        rob[slot].live         = 1'b1;
        rob[slot].seq          = next_seq++;
        rob[slot].ruop         = ruop;
        rob[slot].groups       = group_count(uop);
        rob[slot].groups_seen  = 0;
        rob[slot].dest_beats   = uop.vd_write ? 2 * dest_regs(uop) : 0;
        rob[slot].dest_written = 0;
        rob[slot].store_seen   = 0;
        rob[slot].handed       = 1'b0;
        rob[slot].selected     = 1'b0;
        rob[slot].pipe         = uop.fu == FuAlu ? 0 : uop.fu == FuMul ? 1 : 2;
        if (uop.fu == FuLoad || uop.fu == FuStore) ldst_order.push_back(slot);
        rob_tail++;
        renamed++;
        issue_valid = 1'b1;
        issue_uop   = ruop;
        preg_alloc  = alloc;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Phase 1: write-backs, responses, flush and rename
  // --------------------------------------------------------------------------

  task automatic step_inputs();
    bit bank_used[NumBanks];

    // The exported scoreboard holds what the previous cycles wrote
    for (int preg = 0; preg < NumPhysRegs; preg++) begin
      if (stored0[preg] != written[preg][0] || stored1[preg] != written[preg][1]) begin
        $error("p%0d stored %0b%0b, written %0b%0b", preg, stored1[preg], stored0[preg],
               written[preg][1], written[preg][0]);
        errors++;
      end
    end

    vrf_wb      = '0;
    issue_valid = 1'b0;
    preg_alloc  = '0;
    flush       = '0;

    // Write-backs, one per bank, dropped for discarded producers
    for (int bank = 0; bank < NumBanks; bank++) bank_used[bank] = 1'b0;
    for (int idx = 0; idx < writes.size(); idx++) begin
      write_t wr;
      int     slot;
      int     bank;
      wr   = writes[idx];
      slot = rob_slot(wr.rob_id);
      if (!rob[slot].live || rob[slot].seq != wr.seq) begin
        writes.delete(idx);
        idx--;
        continue;
      end
      bank = (wr.preg % 2) * 2 + wr.beat;
      if (wr.due > cycle || bank_used[bank]) continue;
      bank_used[bank]              = 1'b1;
      vrf_wb[bank].valid           = 1'b1;
      vrf_wb[bank].preg            = preg_t'(wr.preg);
      vrf_wb[bank].beat            = 1'(wr.beat);
      vrf_wb[bank].rob_id          = wr.rob_id;
      mem_data[wr.preg][wr.beat]   = beat_value(gen[wr.preg], wr.preg, wr.beat);
      mem_poison[wr.preg][wr.beat] = beat_poison(gen[wr.preg], wr.preg, wr.beat);
      if (written[wr.preg][wr.beat]) begin
        $error("p%0d beat %0d written twice", wr.preg, wr.beat);
        errors++;
      end
      written[wr.preg][wr.beat] = 1'b1;
      rob[slot].dest_written++;
      writes.delete(idx);
      idx--;
    end

    // Read responses
    for (int port = 0; port < NumIssueRdPorts; port++) begin
      rd_rsp_valid[port] = rsp_pipe[port][Lat-1].valid;
      rd_rsp[port]       = rsp_pipe[port][Lat-1].rsp;
      for (int stage = Lat - 1; stage > 0; stage--) rsp_pipe[port][stage] = rsp_pipe[port][stage-1];
      rsp_pipe[port][0].valid = 1'b0;
    end

    // Flush the cycle after the kill. Only a flush of everything may meet a
    // rename, whose micro-op it discards.
    if (flush_pending) begin
      flush.valid   = 1'b1;
      flush.all     = flush_all;
      flush.rob_id  = flush_id;
      flush_pending = 1'b0;
      if (flush_all && rand_range(0, 1) == 0) rename_step();
      apply_flush(flush_id, flush_all);
      quiet = 1;
      // After a flush of everything, a ready add is renamed next cycle and
      // must leave its queue the cycle after
      if (flush_all) begin
        probe_due   = 1'b1;
        probe_flush = cycle;
        quiet       = 0;
      end
      return;
    end
    if (quiet > 0) begin
      quiet--;
      return;
    end
    if (!probe_due && rob_tail != rob_head && rand_range(0, 999) < flush_rate) begin
      int pos;
      pos           = rand_range(rob_head, rob_tail - 1);
      flush_all     = rand_range(0, 3) == 0;
      flush_id      = flush_all ? rob_id_t'(rob_head) : rob_id_t'(pos);
      flush_pending = 1'b1;
      return;
    end

    rename_step();
  endtask

  // --------------------------------------------------------------------------
  // Phase 2: read grants and ready signals
  // --------------------------------------------------------------------------

  task automatic step_grants();
    bit bank_used[NumBanks];
    int start;
    for (int bank = 0; bank < NumBanks; bank++) bank_used[bank] = 1'b0;
    rd_gnt = '0;
    start  = rand_range(0, NumIssueRdPorts - 1);
    for (int offset = 0; offset < NumIssueRdPorts; offset++) begin
      int port;
      int bank;
      port = (start + offset) % NumIssueRdPorts;
      if (!rd_valid[port]) continue;
      bank = int'(rd_req[port].preg[0]) * 2 + int'(rd_req[port].beat);
      if (bank_used[bank] || rand_range(0, 99) >= grant_rate) continue;
      bank_used[bank] = 1'b1;
      rd_gnt[port]    = 1'b1;
      if (!written[rd_req[port].preg][rd_req[port].beat]) begin
        $error("port %0d read p%0d beat %0d before it was written", port, rd_req[port].preg,
               rd_req[port].beat);
        errors++;
      end
      rsp_pipe[port][0].valid      = 1'b1;
      rsp_pipe[port][0].rsp.data   = mem_data[rd_req[port].preg][rd_req[port].beat];
      rsp_pipe[port][0].rsp.poison = mem_poison[rd_req[port].preg][rd_req[port].beat];
    end

    for (int pipe_num = 0; pipe_num < 3; pipe_num++)
      beat_ready[pipe_num] = rand_range(0, 99) < ready_rate;
    perm_ready  = rand_range(0, 99) < ready_rate;
    agu_ready   = rand_range(0, 99) < ready_rate;
    store_ready = rand_range(0, 99) < ready_rate;
  endtask

  // --------------------------------------------------------------------------
  // Phase 3: handshakes
  // --------------------------------------------------------------------------

  task automatic step_observe();
    // Valid and payload hold until taken, unless a flush intervenes
    if (!flush.valid) begin
      for (int pipe_num = 0; pipe_num < 3; pipe_num++) begin
        if (stalled_beat[pipe_num] && (!beat_valid[pipe_num] || beat[pipe_num] != held_beat[pipe_num])) begin
          $error("pipe %0d: operand beat withdrawn or changed before it was taken", pipe_num);
          errors++;
        end
      end
      if (stalled_perm && (!perm_valid || perm_uop != held_perm)) begin
        $error("permute hand-off withdrawn or changed");
        errors++;
      end
      if (stalled_agu && (!agu_valid || agu_uop != held_agu)) begin
        $error("AGU hand-off withdrawn or changed");
        errors++;
      end
      if (stalled_store && (!store_valid || store_beat != held_store)) begin
        $error("store beat withdrawn or changed");
        errors++;
      end
    end
    for (int pipe_num = 0; pipe_num < 3; pipe_num++) begin
      stalled_beat[pipe_num] = beat_valid[pipe_num] && !beat_ready[pipe_num];
      held_beat[pipe_num]    = beat[pipe_num];
    end
    stalled_perm  = perm_valid && !perm_ready;
    held_perm     = perm_uop;
    stalled_agu   = agu_valid && !agu_ready;
    held_agu      = agu_uop;
    stalled_store = store_valid && !store_ready;
    held_store    = store_beat;

    // A permute or load-store select is the hand-off itself, and the unit
    // sees the selected micro-op
    if (select_valid[QueuePerm] != (perm_valid && perm_ready) ||
        (select_valid[QueuePerm] && select_rob_id[QueuePerm] != perm_uop.rob_id)) begin
      $error("permute select and hand-off disagree");
      errors++;
    end
    if (select_valid[QueueLdSt] != (agu_valid && agu_ready) ||
        (select_valid[QueueLdSt] && select_rob_id[QueueLdSt] != agu_uop.rob_id)) begin
      $error("load-store select and hand-off disagree");
      errors++;
    end
    handoffs_matched += int'(select_valid[QueuePerm]) + int'(select_valid[QueueLdSt]);

    // Operand beats
    for (int pipe_num = 0; pipe_num < 3; pipe_num++) begin
      int slot;
      if (!(beat_valid[pipe_num] && beat_ready[pipe_num])) continue;
      slot = index_of(beat[pipe_num].ctrl.rob_id);
      if (slot < 0 || !rob[slot].live || rob[slot].pipe != pipe_num) begin
        $error("pipe %0d: beat for rob %0d, which is not live here", pipe_num,
               beat[pipe_num].ctrl.rob_id);
        errors++;
        continue;
      end
      if (pipe_cur[pipe_num] != slot) begin
        if (pipe_cur[pipe_num] >= 0) begin
          $error("pipe %0d: rob %0d started before rob %0d finished", pipe_num,
                 beat[pipe_num].ctrl.rob_id, rob[pipe_cur[pipe_num]].ruop.rob_id);
          errors++;
        end
        pipe_cur[pipe_num] = slot;
      end
      expect_beat(pipe_num, beat[pipe_num], rob[slot], rob[slot].groups_seen);
      if (pipe_num == 0) begin
        if (alu_beats == 0) first_alu_beat = cycle;
        last_alu_beat = cycle;
        alu_beats++;
      end
      beats_checked++;
      rob[slot].groups_seen++;
      last_progress = cycle;
      if (rob[slot].ruop.uop.vd_write) begin
        int dest;
        int first;
        int last;
        dest  = rob[slot].dest_beats;
        first = ((rob[slot].groups_seen - 1) * dest) / rob[slot].groups;
        last  = (rob[slot].groups_seen * dest) / rob[slot].groups - 1;
        if (last >= first) schedule_writes(slot, first, last, 2, 9);
      end
      if (rob[slot].groups_seen == rob[slot].groups) pipe_cur[pipe_num] = -1;
    end

    // Whole-instruction hand-offs
    if (perm_valid && perm_ready) begin
      int slot;
      slot = index_of(perm_uop.rob_id);
      if (slot < 0 || rob[slot].ruop != perm_uop || rob[slot].handed) begin
        $error("permute hand-off of rob %0d unexpected", perm_uop.rob_id);
        errors++;
      end else begin
        if (!sources_written(perm_uop, 1'b1)) begin
          $error("permute rob %0d handed over before its sources were written", perm_uop.rob_id);
          errors++;
        end
        rob[slot].handed = 1'b1;
        schedule_writes(slot, 0, rob[slot].dest_beats - 1, 3, 12);
        last_progress = cycle;
      end
    end

    if (agu_valid && agu_ready) begin
      int slot;
      slot = index_of(agu_uop.rob_id);
      if (slot < 0 || ldst_order.size() == 0 || ldst_order[0] != slot || rob[slot].ruop != agu_uop) begin
        $error("AGU hand-off of rob %0d out of order", agu_uop.rob_id);
        errors++;
      end else begin
        void'(ldst_order.pop_front());
        if (!sources_written(agu_uop, 1'b0)) begin
          $error("AGU rob %0d handed over before its address operands were written",
                 agu_uop.rob_id);
          errors++;
        end
        rob[slot].handed = 1'b1;
        if (agu_uop.uop.fu == FuLoad) begin
          if (rand_range(0, 99) < long_load_rate)
            schedule_writes(slot, 0, rob[slot].dest_beats - 1, 100, 200);
          else schedule_writes(slot, 0, rob[slot].dest_beats - 1, 4, 40);
        end else begin
          store_order.push_back(slot);
        end
        last_progress = cycle;
      end
    end

    // Store data in store order
    if (store_valid && store_ready) begin
      int slot;
      int preg;
      int beat_num;
      slot = index_of(store_beat.rob_id);
      if (slot < 0 || store_order.size() == 0 || store_order[0] != slot) begin
        $error("store beat for rob %0d out of order", store_beat.rob_id);
        errors++;
      end else begin
        beat_num = rob[slot].store_seen;
        preg     = int'(rob[slot].ruop.vd_old_preg[beat_num/2]);
        if (int'(store_beat.beat) != beat_num || store_beat.last != (beat_num == 2 * dest_regs(
                rob[slot].ruop.uop
            ) - 1) || store_beat.data != beat_value(
                gen[preg], preg, beat_num % 2
            ) || store_beat.poison != beat_poison(
                gen[preg], preg, beat_num % 2
            )) begin
          $error("store rob %0d beat %0d mismatch", store_beat.rob_id, beat_num);
          errors++;
        end
        rob[slot].store_seen++;
        stores_checked++;
        if (store_beat.last) void'(store_order.pop_front());
        last_progress = cycle;
      end
    end

    // Selection events name live instructions of their queue and follow the
    // wake-up rules
    for (int queue = 0; queue < NumQueues; queue++) begin
      int slot;
      if (!select_valid[queue]) continue;
      slot = index_of(select_rob_id[queue]);
      if (slot < 0 || fu_queue(
              rob[slot].ruop.uop.fu
          ) != queue_e'(queue) || rob[slot].selected) begin
        $error("queue %0d selected rob %0d, which it does not hold", queue, select_rob_id[queue]);
        errors++;
        continue;
      end
      if (queue == QueueInt || queue == QueueMulFp) check_streamed_select(slot);
      if (probe_active && select_rob_id[queue] == probe_id) begin
        if (cycle != probe_flush + 2) begin
          $error("add renamed after a flush left its queue %0d cycles after the flush",
                 cycle - probe_flush);
          errors++;
        end
        probe_active = 1'b0;
      end
    end
    for (int queue = 0; queue < NumQueues; queue++) begin
      int slot;
      if (!select_valid[queue]) continue;
      slot = index_of(select_rob_id[queue]);
      if (slot < 0) continue;
      rob[slot].selected = 1'b1;
      if (rob[slot].ruop.uop.vd_write) begin
        for (int idx = 0; idx < dest_regs(rob[slot].ruop.uop); idx++)
        issued[rob[slot].ruop.vd_preg[idx]] = 1'b1;
      end
    end

    if (probe_active && cycle > probe_flush + 2) begin
      $error("add renamed after a flush had not left its queue %0d cycles after the flush",
             cycle - probe_flush);
      errors++;
      probe_active = 1'b0;
    end

    // In-order commit, which frees the old destination registers
    if (rob_tail != rob_head && !flush_pending && rand_range(0, 99) < 70) begin
      int slot;
      slot = rob_head % (2 * RobEntries);
      if (instr_done(rob[slot])) begin
        uop_t uop;
        uop = rob[slot].ruop.uop;
        if (uop.vd_write) begin
          for (int idx = 0; idx < dest_regs(uop); idx++)
          free_list.push_back(int'(rob[slot].ruop.vd_old_preg[idx]));
        end
        rob[slot].live = 1'b0;
        rob_head++;
        committed++;
        last_progress = cycle;
      end
    end
  endtask

endmodule
