// ============================================================================
// perm_tb.sv
// Random instruction testbench of ncv_perm
// ============================================================================

module perm_tb
  import ncv_pkg::*;
  import perm_model_pkg::*;
#(
    // Cfg.lanes of the unit under test
    parameter int unsigned Lanes = NumLanes
);

  localparam int TimeoutCycles = 20000;

  function automatic ncv_cfg_t unit_cfg();
    ncv_cfg_t cfg = NcvCfg;
    cfg.lanes = Lanes;
    return cfg;
  endfunction

  localparam ncv_cfg_t UnitCfg = unit_cfg();

  localparam int BaseVs2 = 8;
  localparam int BaseVs1 = 16;
  localparam int BaseOld = 24;
  localparam int BaseNew = 40;
  localparam int BaseV0 = 60;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  logic              uop_valid;
  logic              uop_ready;
  ruop_t             uop;
  logic        [1:0] rd_valid;
  vrf_rd_req_t [1:0] rd_req;
  logic        [1:0] rd_gnt;
  logic        [1:0] rd_rsp_valid;
  vrf_rd_rsp_t [1:0] rd_rsp;
  logic              wr_valid;
  logic              wr_ready;
  vrf_wr_req_t       wr;
  logic              status_valid;
  status_t           status;
  flush_t            flush;

  ncv_perm #(
      .Cfg(UnitCfg)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .uop_valid_i   (uop_valid),
      .uop_ready_o   (uop_ready),
      .uop_i         (uop),
      .rd_valid_o    (rd_valid),
      .rd_req_o      (rd_req),
      .rd_gnt_i      (rd_gnt),
      .rd_rsp_valid_i(rd_rsp_valid),
      .rd_rsp_i      (rd_rsp),
      .wr_valid_o    (wr_valid),
      .wr_ready_i    (wr_ready),
      .wr_o          (wr),
      .status_valid_o(status_valid),
      .status_o      (status),
      .flush_i       (flush)
  );

  // --------------------------------------------------------------------------
  // Register file model
  // --------------------------------------------------------------------------

  vreg_t             vrf            [       NumRegs];
  logic        [1:0] gnt_random;
  logic        [1:0] pipe_valid     [VrfReadLatency];
  vrf_rd_req_t [1:0] pipe_req       [VrfReadLatency];
  int                grant_pct = 60;
  int                ready_pct = 70;
  logic              write_random;

  assign rd_gnt = rd_valid & gnt_random;

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      gnt_random[port] <= ($urandom % 100) < grant_pct;
    end
    wr_ready <= !write_random || (($urandom % 100) < ready_pct);
    pipe_valid[0] <= rd_gnt;
    pipe_req[0] <= rd_req;
    for (int stage = 1; stage < VrfReadLatency; stage++) begin
      pipe_valid[stage] <= pipe_valid[stage-1];
      pipe_req[stage]   <= pipe_req[stage-1];
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      automatic vrf_rd_req_t req = pipe_req[VrfReadLatency-1][port];
      rd_rsp_valid[port]  = pipe_valid[VrfReadLatency-1][port];
      rd_rsp[port].data   = vrf[req.preg][BeatBits*req.beat+:BeatBits];
      rd_rsp[port].poison = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Write and status monitor
  // --------------------------------------------------------------------------

  int      writes        [NumRegs][BeatsPerReg];
  int      write_count;
  int      last_count;
  logic    last_on_final;
  int      status_count;
  status_t status_seen;
  rob_id_t dead_id;
  logic    dead_valid;
  int      dead_events;
  int      dead_base;

  // The stimulus loop also loads the register file, so this is a plain always
  always @(posedge clk) begin
    if (wr_valid && wr_ready) begin
      if (dead_valid && wr.rob_id == dead_id) begin
        dead_events <= dead_events + 1;
      end else begin
        vrf[wr.preg][BeatBits*wr.beat+:BeatBits] <= wr.data;
        writes[wr.preg][wr.beat] <= writes[wr.preg][wr.beat] + 1;
        write_count   <= write_count + 1;
        last_count    <= last_count + int'(wr.last);
        last_on_final <= wr.last;
      end
    end
    if (status_valid) begin
      if (dead_valid && status.rob_id == dead_id) begin
        dead_events <= dead_events + 1;
      end else begin
        status_count <= status_count + 1;
        status_seen  <= status;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  perm_op_e op_list[$];

  function automatic logic vstart_legal(perm_op_e op);
    return !(is_reduction(op) || (op inside {PermCpop, PermFirst, PermMsbf, PermMsif, PermMsof,
                                             PermIota, PermCompress}));
  endfunction

  function automatic logic mask_legal(perm_op_e op);
    return !(is_mask_logic(op) ||
             (op inside {PermMvXS, PermFmvFS, PermMvSX, PermFmvSF, PermCompress}));
  endfunction

  function automatic int pick_sew(perm_op_e op);
    int sew = 1 << ($urandom % 4);
    if (op inside {PermFslide1up, PermFslide1down, PermFmvSF, PermFmvFS}) sew = 4 << ($urandom % 2);
    if ((op inside {PermWredsumu, PermWredsum}) && sew == 8) sew = 4;
    return sew;
  endfunction

  // LMUL codes legal at this SEW, with the vrgatherei16 index group inside 1/8 to 8
  function automatic int pick_lmul(perm_op_e op, int sew_bytes);
    int choices[$];
    for (int code = 0; code < 8; code++) begin
      automatic int eighths;
      if (code == 4) continue;
      eighths = lmul_eighths(code);
      if (sew_bytes * 8 > 64 * eighths / 8 && eighths < 8) continue;
      if (op == PermRgatherei16) begin
        automatic int index_eighths = eighths * 2 / sew_bytes;
        if (index_eighths > 64 || index_eighths < 1) continue;
      end
      choices.push_back(code);
    end
    return choices[$urandom%choices.size()];
  endfunction

  function automatic logic [63:0] pick_offset(int max);
    case ($urandom % 6)
      0:       return 0;
      1:       return 1;
      2:       return 64'($urandom % 8);
      3:       return 64'($urandom % 32'(max + 4));
      4:       return {$urandom, $urandom};
      default: return 64'($urandom % max);
    endcase
  endfunction

  task automatic make_instruction(output inst_t inst, output ruop_t u, input rob_id_t rob_id);
    perm_op_e op = op_list[$urandom%op_list.size()];
    int       max;
    int       capacity;
    logic     keeps_vd;
    logic     tail_left;
    logic     vd_read;
    logic     vd_write;

    inst.op        = op;
    inst.sew_bytes = pick_sew(op);
    inst.lmul_code = pick_lmul(op, inst.sew_bytes);
    if ((op inside {PermWredsumu, PermWredsum}) && inst.lmul_code == 3) inst.lmul_code = 2;
    max     = vlmax(inst.sew_bytes, inst.lmul_code);
    inst.vl = 1 + int'($urandom % max);
    if ($urandom % 4 == 0) inst.vl = max;
    inst.vstart = 0;
    if (vstart_legal(op) && ($urandom % 4 == 0)) inst.vstart = int'($urandom % inst.vl);
    inst.masked     = mask_legal(op) && ($urandom % 2 == 1);
    inst.vta        = mask_dest(op) ? 1'b1 : 1'($urandom % 2);
    inst.vma        = 1'($urandom % 2);
    inst.use_scalar = 1'b0;
    inst.scalar     = {$urandom, $urandom};
    if ($urandom % 2 == 1) inst.scalar[63:32] = '1;
    if (op inside {PermSlideup, PermSlidedown}) inst.scalar = pick_offset(max);
    if (op == PermRgather && ($urandom % 3 == 0)) begin
      inst.use_scalar = 1'b1;
      inst.scalar     = pick_offset(max);
    end
    inst.vs1 = BaseVs1;
    inst.vs2 = BaseVs2;
    inst.vd_old = BaseOld;
    inst.v0 = BaseV0;

    // Old destination read, as dispatch derives it
    capacity = (lmul_eighths(inst.lmul_code) < 8 ? 1 : group_regs(inst.lmul_code)) * RegBytes /
        inst.sew_bytes;
    tail_left = inst.vl < capacity;
    keeps_vd = (op inside {PermSlideup, PermMvSX, PermFmvSF, PermCompress}) || is_reduction(op);
    vd_write = !scalar_only(op);
    vd_read   = vd_write && (keeps_vd || inst.vstart != 0 || (inst.masked && !inst.vma) ||
                             (!inst.vta && tail_left));

    u = '0;
    u.rob_id = rob_id;
    u.uop.fu = FuPerm;
    u.uop.op = op_t'(op);
    u.uop.sew = eew_e'($clog2(inst.sew_bytes));
    u.uop.lmul = 3'(inst.lmul_code);
    u.uop.vl = vl_t'(inst.vl);
    u.uop.vstart = elem_idx_t'(inst.vstart);
    u.uop.masked = inst.masked;
    u.uop.vta = inst.vta;
    u.uop.vma = inst.vma;
    u.uop.vd_write = vd_write;
    u.uop.vd_read = vd_read;
    u.uop.use_scalar = inst.use_scalar;
    u.uop.scalar = inst.scalar;
    u.uop.scalar_dest = scalar_only(op);
    u.uop.vs1.valid = !inst.use_scalar;
    u.uop.vs1.eew = (op == PermRgatherei16) ? Ew16 : u.uop.sew;
    u.uop.vs1.is_mask = is_mask_logic(op) || op == PermCompress;
    u.v0_preg = preg_t'(BaseV0);
    for (int r = 0; r < MaxGroup; r++) begin
      u.vs1_preg[r]    = preg_t'(BaseVs1 + r);
      u.vs2_preg[r]    = preg_t'(BaseVs2 + r);
      u.vd_old_preg[r] = preg_t'(BaseOld + r);
      u.vd_preg[r]     = preg_t'(BaseNew + r);
    end
  endtask

  // --------------------------------------------------------------------------
  // FP reduction cases
  // --------------------------------------------------------------------------

  typedef struct {
    perm_op_e    op;
    int          sew_bytes;
    int          lmul_code;
    int          vl;
    logic        masked;
    logic        vta;
    logic [2:0]  frm;
    logic [63:0] vs1;
    fflags_t     flags;
    logic [63:0] result;
    vreg_t       v0;
    vreg_t       vs2[MaxGroup];
  } fred_case_t;

  fred_case_t fred_cases[$];

  task automatic load_fred_cases(string path);
    int         file;
    int         fields;
    string      name;
    int         sew;
    fred_case_t entry;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%s %d %d %d %d %d %d %h %h %h %h",
          name,
          sew,
          entry.lmul_code,
          entry.vl,
          entry.masked,
          entry.vta,
          entry.frm,
          entry.vs1,
          entry.flags,
          entry.result,
          entry.v0
      );
      if (fields <= 0) break;
      if (fields != 11) $fatal(1, "%s: unparsed record after %0d", path, fred_cases.size());
      case (name)
        "Fredusum":  entry.op = PermFredusum;
        "Fredosum":  entry.op = PermFredosum;
        "Fredmin":   entry.op = PermFredmin;
        "Fredmax":   entry.op = PermFredmax;
        "Fwredusum": entry.op = PermFwredusum;
        "Fwredosum": entry.op = PermFwredosum;
        default:     $fatal(1, "%s: unknown op %s", path, name);
      endcase
      entry.sew_bytes = sew / 8;
      for (int r = 0; r < MaxGroup; r++) entry.vs2[r] = '0;
      for (int r = 0; r < group_regs(entry.lmul_code); r++) begin
        if ($fscanf(file, " %h", entry.vs2[r]) != 1) begin
          $fatal(1, "%s: short record %0d", path, fred_cases.size());
        end
      end
      fred_cases.push_back(entry);
    end
    $fclose(file);
  endtask

  // Registers and micro-op of one case, on top of the random register file
  task automatic make_fred_instruction(output inst_t inst, output ruop_t u, input rob_id_t rob_id,
                                       const ref fred_case_t entry);
    int accb = (entry.op inside {PermFwredusum, PermFwredosum}) ? 8 : entry.sew_bytes;
    inst.op         = entry.op;
    inst.sew_bytes  = entry.sew_bytes;
    inst.lmul_code  = entry.lmul_code;
    inst.vl         = entry.vl;
    inst.vstart     = 0;
    inst.masked     = entry.masked;
    inst.vta        = entry.vta;
    inst.vma        = 1'($urandom % 2);
    inst.use_scalar = 1'b0;
    inst.scalar     = '0;
    inst.vs1        = BaseVs1;
    inst.vs2        = BaseVs2;
    inst.vd_old     = BaseOld;
    inst.v0         = BaseV0;
    for (int r = 0; r < group_regs(entry.lmul_code); r++) vrf[BaseVs2+r] = entry.vs2[r];
    vrf[BaseV0] = entry.v0;
    for (int byte_idx = 0; byte_idx < accb; byte_idx++) begin
      vrf[BaseVs1][8*byte_idx+:8] = entry.vs1[8*byte_idx+:8];
    end

    u = '0;
    u.rob_id = rob_id;
    u.uop.fu = FuPerm;
    u.uop.op = op_t'(entry.op);
    u.uop.sew = eew_e'($clog2(entry.sew_bytes));
    u.uop.lmul = 3'(entry.lmul_code);
    u.uop.vl = vl_t'(entry.vl);
    u.uop.masked = entry.masked;
    u.uop.vta = entry.vta;
    u.uop.vma = inst.vma;
    u.uop.frm = entry.frm;
    u.uop.vd_write = 1'b1;
    u.uop.vd_read = 1'b1;
    u.uop.vs1.valid = 1'b1;
    u.uop.vs1.eew = eew_e'($clog2(accb));
    u.v0_preg = preg_t'(BaseV0);
    for (int r = 0; r < MaxGroup; r++) begin
      u.vs1_preg[r]    = preg_t'(BaseVs1 + r);
      u.vs2_preg[r]    = preg_t'(BaseVs2 + r);
      u.vd_old_preg[r] = preg_t'(BaseOld + r);
      u.vd_preg[r]     = preg_t'(BaseNew + r);
    end
  endtask

  // Indices mostly in range, with VLMAX itself and values just past it
  task automatic bias_indices(const ref inst_t inst);
    int    width = (inst.op == PermRgatherei16) ? 2 : inst.sew_bytes;
    int    max = vlmax(inst.sew_bytes, inst.lmul_code);
    vreg_t group                                                     [MaxGroup];
    for (int r = 0; r < MaxGroup; r++) group[r] = vrf[BaseVs1+r];
    for (int i = 0; i < MaxGroup * RegBytes / width; i++) begin
      logic [63:0] value;
      case ($urandom % 8)
        0:       value = 64'(max);
        1:       value = 64'(max) + 64'($urandom % 4);
        2:       value = {$urandom, $urandom};
        default: value = 64'($urandom % max);
      endcase
      set_elem(group, width, i, truncate(value, width));
    end
    for (int r = 0; r < MaxGroup; r++) vrf[BaseVs1+r] = group[r];
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  int errors = 0;
  int passed = 0;
  int flushed = 0;
  int op_runs[perm_op_e];
  int op_cycles[perm_op_e];
  int op_elems[perm_op_e];

  function automatic string describe(const ref inst_t inst);
    return $sformatf(
        "%s sew=%0d lmul=%0d vl=%0d vstart=%0d masked=%0d vta=%0d vma=%0d scalar=%h",
        inst.op.name(),
        8 * inst.sew_bytes,
        inst.lmul_code,
        inst.vl,
        inst.vstart,
        inst.masked,
        inst.vta,
        inst.vma,
        inst.scalar
    );
  endfunction

  // Monitor counters are compared against their values at issue
  int write_base;
  int last_base;
  int status_base;

  // The first failed check ends the run, so that a broken unit cannot run
  // into the wall-clock limit one timeout at a time
  task automatic fail(string text);
    errors++;
    $display("FAIL %s", text);
    $fatal(1, "perm_tb failed after %0d passed checks", passed);
  endtask

  task automatic check(const ref inst_t inst, const ref result_t want, input fflags_t flags);
    int   bad = 0;
    int   total_writes = scalar_only(inst.op) ? 0 : want.nregs * BeatsPerReg;
    logic writes_expected = total_writes != 0;
    int   writes_seen = write_count - write_base;
    int   lasts_seen = last_count - last_base;
    int   statuses_seen = status_count - status_base;

    if (statuses_seen != 1) begin
      bad++;
      $display("  %0d status events", statuses_seen);
    end
    if (status_seen.exc) begin
      bad++;
      $display("  unexpected exception cause %0d", status_seen.cause);
    end
    if (status_seen.fflags !== flags) begin
      bad++;
      $display("  fflags expected %h seen %h", flags, status_seen.fflags);
    end
    if (want.scalar_valid && (!status_seen.scalar_valid || status_seen.scalar != want.scalar)) begin
      bad++;
      $display("  scalar expected %h seen %h (valid %0d)", want.scalar, status_seen.scalar,
               status_seen.scalar_valid);
    end
    if (writes_seen != total_writes || lasts_seen != int'(writes_expected) ||
        (writes_expected && !last_on_final)) begin
      bad++;
      $display("  %0d writes, %0d last, last on final %0d, expected %0d writes", writes_seen,
               lasts_seen, last_on_final, total_writes);
    end
    for (int r = 0; r < NumRegs; r++) begin
      for (int b = 0; b < BeatsPerReg; b++) begin
        automatic
        int
        expected = (r >= BaseNew && r < BaseNew + want.nregs && writes_expected) ? 1 : 0;
        if (writes[r][b] != expected) begin
          bad++;
          $display("  preg %0d beat %0d written %0d times", r, b, writes[r][b]);
        end
      end
    end
    if (writes_expected) begin
      for (int r = 0; r < want.nregs; r++) begin
        for (int byte_idx = 0; byte_idx < RegBytes; byte_idx++) begin
          if (vrf[BaseNew+r][8*byte_idx+:8] !== want.regs[r][8*byte_idx+:8]) begin
            bad++;
            if (bad < 6) begin
              $display("  reg %0d byte %0d expected %h seen %h", r, byte_idx,
                       want.regs[r][8*byte_idx+:8], vrf[BaseNew+r][8*byte_idx+:8]);
            end
          end
        end
      end
    end
    if (bad != 0) begin
      fail(describe(inst));
    end else begin
      passed++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Main loop
  // --------------------------------------------------------------------------

  initial begin : main
    automatic int      count = 2000;
    automatic int      flush_pct = 0;
    automatic int      seed = 1;
    string             group;
    automatic rob_id_t rob_id = '0;

    void'($value$plusargs("count=%d", count));
    void'($value$plusargs("flush=%d", flush_pct));
    void'($value$plusargs("grant=%d", grant_pct));
    void'($value$plusargs("ready=%d", ready_pct));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    write_random = !$test$plusargs("full_rate");
    if (!$value$plusargs("ops=%s", group)) group = "all";

    if (group inside {"all", "mask"}) begin
      op_list.push_back(PermMand);
      op_list.push_back(PermMnand);
      op_list.push_back(PermMandn);
      op_list.push_back(PermMxor);
      op_list.push_back(PermMor);
      op_list.push_back(PermMnor);
      op_list.push_back(PermMorn);
      op_list.push_back(PermMxnor);
      op_list.push_back(PermCpop);
      op_list.push_back(PermFirst);
      op_list.push_back(PermMsbf);
      op_list.push_back(PermMsif);
      op_list.push_back(PermMsof);
      op_list.push_back(PermIota);
      op_list.push_back(PermId);
    end
    if (group inside {"all", "gather"}) begin
      op_list.push_back(PermRgather);
      op_list.push_back(PermRgatherei16);
      op_list.push_back(PermCompress);
    end
    if (group inside {"all", "slide"}) begin
      op_list.push_back(PermSlideup);
      op_list.push_back(PermSlidedown);
      op_list.push_back(PermSlide1up);
      op_list.push_back(PermSlide1down);
      op_list.push_back(PermFslide1up);
      op_list.push_back(PermFslide1down);
      op_list.push_back(PermMvXS);
      op_list.push_back(PermMvSX);
      op_list.push_back(PermFmvFS);
      op_list.push_back(PermFmvSF);
    end
    if (group inside {"all", "reduce"}) begin
      op_list.push_back(PermRedsum);
      op_list.push_back(PermRedand);
      op_list.push_back(PermRedor);
      op_list.push_back(PermRedxor);
      op_list.push_back(PermRedminu);
      op_list.push_back(PermRedmin);
      op_list.push_back(PermRedmaxu);
      op_list.push_back(PermRedmax);
      op_list.push_back(PermWredsumu);
      op_list.push_back(PermWredsum);
    end
    if (group == "fred") begin
      string dir;
      if (!$value$plusargs("cases=%s", dir)) $fatal(1, "+cases=<folder> is required");
      load_fred_cases({dir, "/perm_fred.txt"});
      if (fred_cases.size() == 0) $fatal(1, "no FP reduction cases read");
      if (!$value$plusargs("count=%d", count)) count = fred_cases.size();
      op_list.push_back(PermFredusum);
    end
    if (op_list.size() == 0) $fatal(1, "unknown op group %s", group);

    uop_valid  = 1'b0;
    uop        = '0;
    flush      = '0;
    dead_valid = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int test = 0; test < count; test++) begin
      inst_t          inst;
      ruop_t          u;
      result_t        want;
      automatic int   cycles = 0;
      automatic int   flush_at = -1;
      automatic logic hit = 1'b0;
      fflags_t        fp_flags;

      for (int r = 0; r < NumRegs; r++) begin
        for (int w = 0; w < RegBytes / 4; w++) vrf[r][32*w+:32] = $urandom;
        for (int b = 0; b < BeatsPerReg; b++) writes[r][b] = 0;
      end
      rob_id   = rob_id + 1'b1;
      fp_flags = '0;
      if (group == "fred") begin
        automatic fred_case_t entry = fred_cases[test%fred_cases.size()];
        make_fred_instruction(inst, u, rob_id, entry);
        want     = fp_reduction_result(vrf, inst, entry.result);
        fp_flags = entry.flags;
      end else begin
        make_instruction(inst, u, rob_id);
        if (inst.op inside {PermRgather, PermRgatherei16}) bias_indices(inst);
        want = execute(vrf, inst);
      end
      op_runs[inst.op]++;

      if (($urandom % 100) < flush_pct) flush_at = int'($urandom % 60);

      @(negedge clk);
      write_base  = write_count;
      last_base   = last_count;
      status_base = status_count;
      uop         = u;
      uop_valid   = 1'b1;
      @(posedge clk);
      while (!uop_ready) @(posedge clk);
      @(negedge clk);
      uop_valid = 1'b0;

      // Wait for the status event, or flush part-way
      while (status_count == status_base) begin
        if (cycles == flush_at) begin
          hit          = 1'b1;
          flush.valid  = 1'b1;
          flush.all    = 1'($urandom % 2);
          flush.rob_id = ($urandom % 2 == 1) ? rob_id : rob_id - rob_id_t'($urandom % 4);
          @(negedge clk);
          flush      = '0;
          dead_id    = rob_id;
          dead_valid = 1'b1;
          dead_base  = dead_events;
          repeat (8) @(negedge clk);
          if (dead_events != dead_base || !uop_ready) begin
            fail($sformatf(
                 "flush: %0d events after the flush, ready %0d, %s",
                 dead_events - dead_base,
                 uop_ready,
                 describe(
                     inst
                 )
                 ));
          end
          dead_valid = 1'b0;
          break;
        end
        // A flush of younger instructions must not disturb this one
        if (flush_pct != 0 && ($urandom % 50 == 0)) begin
          flush.valid  = 1'b1;
          flush.rob_id = rob_id + 1'b1;
        end
        @(negedge clk);
        flush = '0;
        cycles++;
        if (cycles > TimeoutCycles) begin
          fail($sformatf("timeout %s", describe(inst)));
        end
      end

      if (hit) begin
        flushed++;
        continue;
      end
      op_cycles[inst.op] += cycles;
      op_elems[inst.op] += inst.vl;
      repeat (2) @(negedge clk);
      check(inst, want, fp_flags);
    end

    // Cycles from acceptance to status, per element of vl
    foreach (op_runs[op]) begin
      $display("  %-16s %5d runs %6.2f cycles per element", op.name(), op_runs[op],
               (op_elems[op] != 0) ? real'(op_cycles[op]) / real'(op_elems[op]) : 0.0);
    end
    $display("perm_tb lanes=%0d ops=%s tests=%0d passed=%0d flushed=%0d errors=%0d", Lanes, group,
             count, passed, flushed, errors);
    if (errors != 0) $fatal(1, "perm_tb failed");
    $finish;
  end

endmodule
