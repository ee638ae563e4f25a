// ============================================================================
// ncv_mem_tb.sv
// Memory engine tests against a byte-level reference
// ============================================================================

module ncv_mem_tb
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter int unsigned CfgRobEntries = NcvCfg.rob_entries,
    parameter int unsigned CfgReadIds    = NcvCfg.read_ids,
    parameter int unsigned CfgWriteIds   = NcvCfg.write_ids,
    parameter int unsigned CfgLoadBeats  = NcvCfg.load_beats,
    parameter int unsigned CfgStoreBeats = NcvCfg.store_beats
);

  localparam int unsigned MaxInsns = 64;
  localparam int unsigned GroupBytes = MaxGroup * Vlen / 8;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  function automatic ncv_cfg_t bench_cfg();
    ncv_cfg_t cfg;
    cfg             = NcvCfg;
    cfg.rob_entries = CfgRobEntries;
    cfg.read_ids    = CfgReadIds;
    cfg.write_ids   = CfgWriteIds;
    cfg.load_beats  = CfgLoadBeats;
    cfg.store_beats = CfgStoreBeats;
    return cfg;
  endfunction

  localparam ncv_cfg_t Cfg = bench_cfg();
  localparam int unsigned LdSlots = Cfg.rob_entries;
  localparam int unsigned Rows = Cfg.load_beats;
  localparam int unsigned ReadIds = Cfg.read_ids;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                              clk;
  logic                              rst_n;
  logic                              axi_rst_n;
  logic                              lsu_valid;
  logic                              lsu_ready;
  lsu_xfer_t                         lsu_xfer;
  lsu_rsp_t                          lsu_rsp;
  logic                              alloc_valid;
  logic         [               2:0] alloc_count;
  logic                              sb_valid;
  logic                              sb_ready;
  store_beat_t                       sb;
  logic         [   NumPhysRegs-1:0] stored0;
  logic         [   NumPhysRegs-1:0] stored1;
  logic                              rd_valid;
  vrf_rd_req_t                       rd_req;
  logic                              rd_gnt;
  logic                              rd_rsp_valid;
  vrf_rd_rsp_t                       rd_rsp;
  logic                              wr_valid;
  logic                              wr_ready;
  vrf_wr_req_t                       wr;
  logic                              ld_status_valid;
  status_t                           ld_status;
  logic                              st_status_valid;
  status_t                           st_status;
  commit_t                           commit;
  flush_t                            flush;
  ncv_axi_req_t                      axi_req;
  ncv_axi_rsp_t                      axi_rsp;
  ras_event_t   [NumRasMemPorts-1:0] ras_event;
  logic         [    QuarCountW-1:0] quarantined;
  logic         [    WdogLimitW-1:0] wdog_limit;
  logic                              mem_idle;

  ncv_mem #(
      .Cfg(Cfg)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .axi_rst_ni          (axi_rst_n),
      .lsu_req_valid_i     (lsu_valid),
      .lsu_req_ready_o     (lsu_ready),
      .lsu_req_i           (lsu_xfer),
      .lsu_rsp_o           (lsu_rsp),
      .row_alloc_valid_i   (alloc_valid),
      .row_alloc_count_i   (alloc_count),
      .store_beat_valid_i  (sb_valid),
      .store_beat_ready_o  (sb_ready),
      .store_beat_i        (sb),
      .stored0_i           (stored0),
      .stored1_i           (stored1),
      .rd_valid_o          (rd_valid),
      .rd_req_o            (rd_req),
      .rd_gnt_i            (rd_gnt),
      .rd_rsp_valid_i      (rd_rsp_valid),
      .rd_rsp_i            (rd_rsp),
      .wr_valid_o          (wr_valid),
      .wr_ready_i          (wr_ready),
      .wr_o                (wr),
      .load_status_valid_o (ld_status_valid),
      .load_status_o       (ld_status),
      .store_status_valid_o(st_status_valid),
      .store_status_o      (st_status),
      .commit_i            (commit),
      .flush_i             (flush),
      .axi_req_o           (axi_req),
      .axi_rsp_i           (axi_rsp),
      .ras_event_o         (ras_event),
      .quarantined_o       (quarantined),
      .wdog_limit_i        (wdog_limit),
      .mem_idle_o          (mem_idle)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int unsigned cycle;
  int unsigned errors;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
  endfunction

  // --------------------------------------------------------------------------
  // Instruction records
  // --------------------------------------------------------------------------

  typedef struct {
    bit              used;
    bit              is_store;
    int unsigned     eew;
    int unsigned     vl;
    int unsigned     vstart;
    bit              masked;
    bit [Vlen-1:0]   mask;
    bit              vta;
    bit              vma;
    bit              ff;
    int unsigned     nregs;
    longint unsigned base;
    bit              strided;
    longint          stride;
    bit              indexed;
    int unsigned     index       [Vlen];
    int unsigned     fields;
    int unsigned     vd_preg[MaxGroup];
    int unsigned     vd_old_preg[MaxGroup];
    int              fault_burst;
    exc_cause_e      fault_cause;
    int              fault_elem;
    int              poison_word;
    bit [7:0]        data[GroupBytes];
    int unsigned     written[MaxGroupBeats];
    bit              status_seen;
    status_t         status;
    bit              committed;
    bit              issued;
    bit              in_table;
    bit              flushed;
  } insn_t;

  insn_t       insns    [MaxInsns];

  // --------------------------------------------------------------------------
  // Memory and reference
  // --------------------------------------------------------------------------

  bit    [7:0] mem      [longint unsigned];
  bit    [7:0] ref_mem  [longint unsigned];
  bit          err_block[longint unsigned];

  function automatic bit [7:0] initial_byte(longint unsigned addr);
    return 8'(addr * 37 + (addr >> 8) * 11 + 5);
  endfunction

  function automatic bit [7:0] mem_byte(longint unsigned addr);
    return mem.exists(addr) ? mem[addr] : initial_byte(addr);
  endfunction

  function automatic bit [7:0] ref_byte(longint unsigned addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : initial_byte(addr);
  endfunction

  bit [511:0] vrf_model[NumPhysRegs];

  function automatic bit elem_active(int id, int e);
    return e >= insns[id].vstart && e < insns[id].vl && (!insns[id].masked || insns[id].mask[e]);
  endfunction

  // Address of byte j of element e
  function automatic longint unsigned elem_addr(int id, int e, int j);
    longint step;
    if (insns[id].indexed) return insns[id].base + longint'(insns[id].index[e]) + longint'(j);
    step = insns[id].strided ? insns[id].stride : longint'(1 << insns[id].eew);
    return insns[id].base + longint'(e) * step + longint'(j);
  endfunction

  // Lowest fault the reference expects: the injected translation fault and
  // the lowest active element with a byte in an error block
  function automatic int expected_fault(int id, output exc_cause_e cause);
    int eb;
    int f;
    eb    = store_fields(id) << insns[id].eew;
    f     = -1;
    cause = CauseNone;
    if (insns[id].fault_burst >= 0) begin
      f     = insns[id].fault_elem;
      cause = insns[id].fault_cause;
    end
    for (int e = 0; e < int'(insns[id].vl); e++) begin
      if (elem_active(id, e) && (f < 0 || e < f)) begin
        for (int b = 0; b < eb; b++) begin
          if (err_block.exists((seg_addr(id, e) + longint'(b)) >> 5)) begin
            f     = e;
            cause = CauseLoadAccess;
          end
        end
      end
    end
    return f;
  endfunction

  function automatic void check_load(int id);
    int               eb;
    int               f;
    exc_cause_e       cause;
    bit         [7:0] expect_byte;
    bit         [7:0] got;
    int               e;
    int               k;
    int               field;
    int               offset;
    int               seg_byte;
    eb = 1 << insns[id].eew;
    f  = expected_fault(id, cause);
    for (int b = 0; b < int'(insns[id].nregs) * 64; b++) begin
      field  = b / field_bytes(id);
      offset = b % field_bytes(id);
      e      = offset / eb;
      k      = b / 32;
      if (e < int'(insns[id].vstart) || (f >= 0 && e >= f)) begin
        expect_byte = vrf_model[insns[id].vd_old_preg[k/2]][8*(b%64)+:8];
      end else if (e >= int'(insns[id].vl)) begin
        expect_byte = insns[id].vta ? 8'hff : vrf_model[insns[id].vd_old_preg[k/2]][8*(b%64)+:8];
      end else if (insns[id].masked && !insns[id].mask[e]) begin
        expect_byte = insns[id].vma ? 8'hff : vrf_model[insns[id].vd_old_preg[k/2]][8*(b%64)+:8];
      end else begin
        seg_byte    = field * eb + offset - e * eb;
        expect_byte = ref_byte(seg_addr(id, e) + longint'(seg_byte));
      end
      got = insns[id].data[b];
      if (got !== expect_byte) begin
        fail($sformatf(
             "load %0d byte %0d element %0d: got %02x expected %02x", id, b, e, got, expect_byte));
        return;
      end
    end
    for (int beat = 0; beat < int'(insns[id].nregs) * 2; beat++) begin
      if (insns[id].written[beat] != 1) begin
        fail($sformatf("load %0d beat %0d written %0d times", id, beat, insns[id].written[beat]));
      end
    end
    if (f >= 0 && insns[id].ff && f > 0) begin
      if (!insns[id].status.vl_trim || int'(insns[id].status.trim_vl) != f || insns[id].status.exc) begin
        fail($sformatf("load %0d expected vl trimmed to %0d", id, f));
      end
    end else if (f >= 0) begin
      if (!insns[id].status.exc || insns[id].status.cause != cause
          || int'(insns[id].status.exc_elem) != f) begin
        fail($sformatf(
             "load %0d expected exception %0d at %0d, got exc %0b cause %0d at %0d",
             id,
             cause,
             f,
             insns[id].status.exc,
             insns[id].status.cause,
             insns[id].status.exc_elem
             ));
      end
    end else if (insns[id].status.exc || insns[id].status.vl_trim) begin
      fail($sformatf("load %0d unexpected exception", id));
    end
  endfunction

  // Fields of a store (one for every form but the segment forms) and the
  // data bytes each field takes, a whole register group
  function automatic int store_fields(int id);
    return (insns[id].fields > 1) ? int'(insns[id].fields) : 1;
  endfunction

  function automatic int field_bytes(int id);
    return int'(insns[id].nregs) / store_fields(id) * 64;
  endfunction

  // Address of the first byte of segment (or element) e
  function automatic longint unsigned seg_addr(int id, int e);
    if (insns[id].indexed || insns[id].strided) return elem_addr(id, e, 0);
    return insns[id].base + longint'(e * store_fields(id) * (1 << insns[id].eew));
  endfunction

  // Lowest active element (segment) with a byte in the poisoned data word,
  // or -1
  function automatic int poison_elem(int id);
    int eb;
    int offset;
    eb = 1 << insns[id].eew;
    if (insns[id].poison_word < 0) return -1;
    offset = (8 * insns[id].poison_word) % field_bytes(id);
    for (int e = 0; e < int'(insns[id].vl); e++) begin
      if (elem_active(id, e) && (e + 1) * eb > offset && e * eb < offset + 8) begin
        return e;
      end
    end
    return -1;
  endfunction

  // Committed store elements below the fault or the poisoned element go to
  // the reference memory
  function automatic void commit_store(int id);
    int eb;
    int f;
    int p;
    int lim;
    eb  = 1 << insns[id].eew;
    f   = insns[id].fault_burst >= 0 ? insns[id].fault_elem : -1;
    p   = poison_elem(id);
    lim = (f >= 0) ? f : int'(insns[id].vl);
    if (p >= 0 && p < lim) lim = p;
    for (int e = 0; e < lim; e++) begin
      if (elem_active(id, e)) begin
        for (int fld = 0; fld < store_fields(id); fld++) begin
          for (int b = 0; b < eb; b++) begin
            automatic int offset = fld * eb + b;
            ref_mem[seg_addr(id, e)+longint'(offset)] = insns[id].data[fld*field_bytes(id)+e*eb+b];
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // VRF model
  // --------------------------------------------------------------------------

  int unsigned wr_ready_pct;
  vrf_rd_req_t rd_pipe      [2];
  bit          rd_pipe_valid[2];

  assign rd_gnt = rd_valid;

  always @(posedge clk) begin
    rd_pipe_valid[1] <= rd_pipe_valid[0];
    rd_pipe[1]       <= rd_pipe[0];
    rd_pipe_valid[0] <= rd_valid && rd_gnt;
    rd_pipe[0]       <= rd_req;
  end

  always_comb begin
    rd_rsp_valid = rd_pipe_valid[1];
    rd_rsp.data   = rd_pipe[1].beat ? vrf_model[rd_pipe[1].preg][511:256]
                                    : vrf_model[rd_pipe[1].preg][255:0];
    rd_rsp.poison = '0;
  end

  always @(negedge clk) begin
    wr_ready <= ($urandom_range(99) < wr_ready_pct);
  end

  // Scoreboard of the old destination reads. Every beat starts written. A
  // case clears the beats its producer has yet to write, and loads of the
  // chained case write their own destination into the VRF model.
  bit                   track_writes;
  bit [NumPhysRegs-1:0] wr_seen0;
  bit [NumPhysRegs-1:0] wr_seen1;

  always @(negedge clk) begin
    stored0  = stored0 | wr_seen0;
    stored1  = stored1 | wr_seen1;
    wr_seen0 = '0;
    wr_seen1 = '0;
  end

  always @(posedge clk) begin
    if (rst_n && rd_valid && rd_gnt && !(rd_req.beat ? stored1[rd_req.preg] : stored0[rd_req.preg]))
    begin
      fail($sformatf("old destination p%0d beat %0d read before it was written", rd_req.preg,
                     rd_req.beat));
    end
  end

  always @(posedge clk) begin
    if (rst_n && wr_valid && wr_ready) begin
      automatic int id = int'(wr.rob_id);
      automatic int found = -1;
      for (int i = 0; i < int'(insns[id].nregs); i++) begin
        if (insns[id].vd_preg[i] == int'(wr.preg)) found = i;
      end
      if (!insns[id].used || insns[id].is_store || found < 0) begin
        fail($sformatf("VRF write for rob %0d preg %0d not expected", id, wr.preg));
      end else begin
        automatic int k = 2 * found + int'(wr.beat);
        if (wr.poison != '0) fail($sformatf("load %0d beat %0d written poisoned", id, k));
        insns[id].written[k]++;
        for (int b = 0; b < 32; b++) begin
          insns[id].data[32*k+b] = wr.data[8*b+:8];
        end
        if (track_writes) begin
          vrf_model[wr.preg][256*int'(wr.beat)+:256] = wr.data;
          if (wr.beat) wr_seen1[wr.preg] = 1'b1;
          else wr_seen0[wr.preg] = 1'b1;
        end
        if (wr.last != (k == 2 * int'(insns[id].nregs) - 1)) begin
          fail($sformatf("load %0d last flag wrong on beat %0d", id, k));
        end
      end
    end
    if (rst_n && ld_status_valid) begin
      insns[int'(ld_status.rob_id)].status_seen = 1'b1;
      insns[int'(ld_status.rob_id)].status      = ld_status;
      insns[int'(ld_status.rob_id)].in_table    = 1'b0;
    end
    if (rst_n && flush.valid) begin
      for (int id = 0; id < MaxInsns; id++) begin
        if (insns[id].issued && flush_hits(flush, rob_id_t'(id))) begin
          insns[id].in_table = 1'b0;
          insns[id].flushed  = 1'b1;
        end
      end
    end
    if (rst_n && st_status_valid) begin
      insns[int'(st_status.rob_id)].status_seen = 1'b1;
      insns[int'(st_status.rob_id)].status      = st_status;
    end
  end

  // RAS events by class, and the events the tests expect
  int unsigned ras_count [NumRasClasses];
  int unsigned ras_expect[NumRasClasses];

  always @(posedge clk) begin
    for (int p = 0; p < NumRasMemPorts; p++) begin
      if (rst_n && ras_event[p].valid) begin
        ras_count[int'(ras_event[p].cls)] += 32'(ras_event[p].count);
        ras_count[int'(ras_event[p].second_cls)] += 32'(ras_event[p].second_count);
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI memory
  // --------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     id;
    int unsigned     due;
  } burst_t;

  burst_t      ar_q         [$];
  burst_t      aw_q         [$];
  burst_t      b_q          [$];
  int unsigned latency;
  int unsigned aw_ready_pct;
  int unsigned r_beat;
  int unsigned w_beat;
  int unsigned aw_allowed;
  int unsigned aw_seen;
  int unsigned ar_seen;
  int unsigned r_beats_seen;
  bit          drop_next_b;

  // While hold_b is set, B responses are held back in held_b_q, and
  // held_b_release of them are offered ahead of the others
  bit          hold_b;
  burst_t      held_b_q     [$];
  int unsigned held_b_release;

  // A read burst with a byte in a lost block is held back and answers only
  // lost_release cycles after its AR, by then long expired
  bit          lost_block[longint unsigned];
  burst_t      late_q    [$];
  int unsigned lost_release;

  // A read whose first block is listed here answers that many cycles after
  // its AR, and the reads behind it pass it
  int unsigned late_block[longint unsigned];
  int unsigned lost_reads;

  // A read whose first block is listed here delivers that many beats, and
  // the rest of its burst answers split_release cycles later. Reads behind
  // it pass the pause, as interleaving on R allows.
  int unsigned split_block[longint unsigned];
  int unsigned split_release;

  // The read with AR number r_hold_ar answers r_hold_cycles late, and the
  // reads behind it wait in AR order
  int          r_hold_ar = -1;
  int unsigned r_hold_cycles;

  // Writes on the bus whose strobed bytes overlap must share an ID, so that
  // AXI ordering keeps them in order. Each strobed byte counts the writes
  // that hold it until their B response.
  int unsigned     byte_pend   [longint unsigned];
  int unsigned     byte_owner  [longint unsigned];
  longint unsigned burst_bytes [$];
  longint unsigned strobed_q   [$];
  int unsigned     strobed_n   [$];
  int unsigned     id_overlaps;

  // Address and data stalls
  // A test can hold ARREADY or AWREADY low as a congested target does. With
  // w_early set the slave also takes W beats ahead of their AW, which AXI4
  // allows, and pairs them with the next AW it accepts.
  bit ar_block;
  bit aw_block;
  bit w_early;

  typedef struct {
    beat_t               data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } w_beat_t;

  w_beat_t     w_early_q[$];

  // The write engine may offer W ahead of its AW, which AXI allows. Without
  // w_early this slave takes W beats only for an accepted AW.
  always @(negedge clk) begin
    axi_rsp.ar_ready <= !ar_block;
    axi_rsp.aw_ready <= !aw_block && ($urandom_range(99) < aw_ready_pct);
    axi_rsp.w_ready  <= ($urandom_range(9) != 0) && (aw_q.size() != 0 || w_early);
  end

  always @(posedge clk) begin
    if (rst_n && axi_req.ar_valid && axi_rsp.ar_ready) begin
      automatic burst_t ar = '{addr: longint'(axi_req.ar.addr), beats: int'(axi_req.ar.len) + 1,
                               id: int'(axi_req.ar.id), due: cycle + latency};
      automatic bit lost = 1'b0;
      for (int k = 0; k < int'(ar.beats); k++) begin
        if (lost_block.exists((ar.addr >> 5) + longint'(k))) lost = 1'b1;
      end

      // The expiry marks every row of a lost read in error, so the
      // reference takes all of its blocks as error blocks
      if (int'(ar_seen) == r_hold_ar) ar.due += r_hold_cycles;
      if (lost) begin
        for (int k = 0; k < int'(ar.beats); k++) err_block[(ar.addr>>5)+longint'(k)] = 1'b1;
        ar.due = cycle + lost_release;
        late_q.push_back(ar);
        lost_reads++;
      end else if (late_block.exists(ar.addr >> 5)) begin
        automatic int at = 0;
        ar.due = cycle + late_block[ar.addr>>5];
        while (at < late_q.size() && late_q[at].due <= ar.due) at++;
        late_q.insert(at, ar);
      end else begin
        ar_q.push_back(ar);
      end
      ar_seen++;
      if (axi_req.ar.size != 3'd5 || axi_req.ar.burst != AxiBurstIncr || axi_req.ar.addr[4:0] != 0
          || (int'(axi_req.ar.addr[6:5]) + int'(axi_req.ar.len)) > 3) begin
        fail("AR burst not aligned, sized or bounded");
      end
    end
    if (rst_n && axi_req.aw_valid && axi_rsp.aw_ready) begin
      aw_q.push_back('{addr: longint'(axi_req.aw.addr), beats: int'(axi_req.aw.len) + 1,
                     id: int'(axi_req.aw.id), due: 0});
      aw_seen++;
      if (aw_seen > aw_allowed) fail("AW for a store that is not committed");
      foreach (held_b_q[i]) begin
        if (held_b_q[i].id == int'(axi_req.aw.id)) begin
          fail($sformatf("AW on ID %0d, which still owes a late B", held_b_q[i].id));
        end
      end
    end
    if (rst_n && axi_req.w_valid && axi_rsp.w_ready) begin
      if (aw_q.size() == 0 && !w_early) begin
        fail("W beat before its AW");
      end else begin
        w_early_q.push_back('{data: axi_req.w.data, strb: axi_req.w.strb, last: axi_req.w.last});
      end
    end
    while (w_early_q.size() != 0 && aw_q.size() != 0) begin
      automatic w_beat_t wb = w_early_q.pop_front();
      for (int b = 0; b < 32; b++) begin
        if (wb.strb[b]) begin
          automatic longint unsigned addr = aw_q[0].addr + 64'(32 * w_beat + b);
          mem[addr] = wb.data[8*b+:8];
          if (byte_pend.exists(addr) && byte_pend[addr] != 0 && byte_owner[addr] != aw_q[0].id) begin
            if (id_overlaps == 0) begin
              fail($sformatf("write to %0h on ID %0d overlaps a write on ID %0d", addr, aw_q[0].id,
                             byte_owner[addr]));
            end
            id_overlaps++;
          end
          byte_pend[addr]  = byte_pend.exists(addr) ? byte_pend[addr] + 1 : 1;
          byte_owner[addr] = aw_q[0].id;
          burst_bytes.push_back(addr);
        end
      end
      w_beat++;
      if (wb.last != (w_beat == aw_q[0].beats)) fail("WLAST wrong");
      if (w_beat == aw_q[0].beats) begin
        automatic burst_t done = aw_q.pop_front();
        done.due = cycle + latency;
        b_q.push_back(done);
        w_beat = 0;
        strobed_n.push_back(burst_bytes.size());
        foreach (burst_bytes[i]) strobed_q.push_back(burst_bytes[i]);
        burst_bytes.delete();
      end
    end
  end

  // Idle with an address waiting
  // An AR or AW offered and not taken at one edge is still outstanding at
  // the next, so memory must not be idle then, because a unit-only reset
  // would withdraw it.
  bit ar_waiting;
  bit aw_waiting;

  always @(posedge clk) begin
    if (rst_n && mem_idle && (ar_waiting || aw_waiting)) begin
      fail($sformatf("memory idle with %s waiting", ar_waiting ? "AR" : "AW"));
    end
    ar_waiting = rst_n && axi_req.ar_valid && !axi_rsp.ar_ready;
    aw_waiting = rst_n && axi_req.aw_valid && !axi_rsp.aw_ready;
  end

  // A response stays on its channel until its ready is seen at an edge,
  // also through a unit-only reset. Ready is gated with the unit reset as
  // at the ports of ncv_top, and the unit must drive it low in reset.
  bit r_taken;
  bit b_taken;

  always @(posedge clk) begin
    r_taken = rst_n && axi_rsp.r_valid && axi_req.r_ready;
    b_taken = rst_n && axi_rsp.b_valid && axi_req.b_ready;
    if (axi_rst_n && !rst_n && (axi_req.r_ready || axi_req.b_ready)) begin
      fail($sformatf("RREADY %0b BREADY %0b in a unit reset", axi_req.r_ready, axi_req.b_ready));
    end
  end

  // R beats in AR order, B in W order
  always @(negedge clk) begin
    if (!axi_rst_n || !axi_rsp.r_valid || r_taken) begin
      axi_rsp.r_valid <= 1'b0;
    end
    if (!axi_rst_n || !axi_rsp.b_valid || b_taken) begin
      axi_rsp.b_valid <= 1'b0;
    end
    if (axi_rst_n && r_beat == 0 && late_q.size() != 0 && cycle >= late_q[0].due) begin
      ar_q.push_front(late_q.pop_front());
    end
    if (axi_rst_n && (!axi_rsp.r_valid || r_taken) && ar_q.size() != 0 && cycle >= ar_q[0].due) begin
      automatic longint unsigned addr = ar_q[0].addr + longint'(32 * r_beat);
      axi_rsp.r_valid <= 1'b1;
      axi_rsp.r.id    <= AxiIdW'(ar_q[0].id);
      axi_rsp.r.last  <= (r_beat + 1 == ar_q[0].beats);
      axi_rsp.r.resp  <= err_block.exists(addr >> 5) ? AxiRespSlverr : AxiRespOkay;
      for (int b = 0; b < 32; b++) begin
        axi_rsp.r.data[8*b+:8] <= mem_byte(addr + longint'(b));
      end
      r_beats_seen++;
      r_beat++;
      if (r_beat == ar_q[0].beats) begin
        void'(ar_q.pop_front());
        r_beat = 0;
      end else if (split_block.exists(ar_q[0].addr >> 5)
                   && r_beat == split_block[ar_q[0].addr>>5]) begin
        automatic burst_t rest = ar_q.pop_front();
        automatic int at = 0;
        split_block.delete(rest.addr >> 5);
        rest.addr  = rest.addr + longint'(32 * r_beat);
        rest.beats = rest.beats - r_beat;
        rest.due   = cycle + split_release;
        while (at < late_q.size() && late_q[at].due <= rest.due) at++;
        late_q.insert(at, rest);
        r_beat = 0;
      end
    end
    if (axi_rst_n && (!axi_rsp.b_valid || b_taken) && held_b_release != 0) begin
      automatic burst_t done = held_b_q.pop_front();
      held_b_release--;
      axi_rsp.b_valid <= 1'b1;
      axi_rsp.b.id    <= AxiIdW'(done.id);
      axi_rsp.b.resp  <= AxiRespOkay;
    end else if (axi_rst_n && (!axi_rsp.b_valid || b_taken) && b_q.size() != 0
                 && cycle >= b_q[0].due) begin
      automatic burst_t done = b_q.pop_front();
      automatic int unsigned strobed = strobed_n.pop_front();
      repeat (strobed) byte_pend[strobed_q.pop_front()]--;
      if (drop_next_b) begin
        drop_next_b = 1'b0;
      end else if (hold_b) begin
        held_b_q.push_back(done);
      end else begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id    <= AxiIdW'(done.id);
        axi_rsp.b.resp  <= AxiRespOkay;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Address unit model
  // --------------------------------------------------------------------------

  // Generates the transfers of C1 and C2 for a unit-stride access, written
  // from the channel contract rather than from the address unit's RTL.
  int unsigned bursts_of[MaxInsns];

  // Loads whose header was taken, counted until their status or a flush.
  // The load table holds a subset of them.
  function automatic int loads_in_table();
    int count;
    count = 0;
    for (int id = 0; id < MaxInsns; id++) count += int'(insns[id].in_table);
    return count;
  endfunction

  // A load header waits while as many loads are in flight as the load
  // table holds, as a ROB of that depth would hold the load back. Called
  // at a falling edge before the header reads the row tail.
  task automatic wait_load_room();
    int unsigned start;
    start = cycle;
    while (loads_in_table() >= int'(LdSlots)) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail("load table never had room");
        stop_at_hang();
      end
    end
  endtask

  // Free rows for the next burst of a load, called at a falling edge
  task automatic wait_rows(int id, int count);
    int unsigned start;
    start = cycle;
    while (int'(lsu_rsp.rows_free) < count) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("load %0d found no free row for 20000 cycles", id));
        stop_at_hang();
      end
    end
  endtask

  // Called at a falling edge. Ready is sampled just before the rising edge,
  // and the task returns at the falling edge after the transfer was taken.
  // As in the address unit, a flushed access sends nothing more, and no
  // rows are taken for an access flushed in the cycle. Flushes are raised
  // at the falling edge.
  task automatic send(lsu_xfer_t xfer, int rows);
    bit          taken;
    bit          load_hdr;
    rob_id_t     rob_id;
    int unsigned start;
    load_hdr    = xfer.is_insn && !xfer.insn.is_store;
    rob_id      = xfer.is_insn ? xfer.insn.rob_id : xfer.req.rob_id;
    if (insns[int'(rob_id)].flushed) return;
    lsu_valid   = 1'b1;
    lsu_xfer    = xfer;
    alloc_valid = rows > 0;
    alloc_count = 3'(rows);
    start = cycle;
    do begin
      #4;
      if (flush_hits(flush, rob_id)) alloc_valid = 1'b0;
      taken = lsu_ready;
      if (taken && load_hdr && !flush_hits(flush, xfer.insn.rob_id)) begin
        insns[int'(xfer.insn.rob_id)].in_table = 1'b1;
      end
      @(negedge clk);
      alloc_valid = 1'b0;
      if (cycle - start > 20000) begin
        fail("transfer never accepted");
        stop_at_hang();
      end
    end while (!taken);
    lsu_valid = 1'b0;
  endtask

  task automatic issue(int id);
    lsu_insn_t       hdr;
    lsu_req_t        req;
    int              eb;
    int              bo;
    int              first_beat;
    int              end_beat;
    int              vbeat;
    int              left;
    int              n;
    int              burst;
    int              low;
    bit              live;
    bit              faulted;
    longint unsigned vaddr;

    // A unit-stride segment access is one byte run of whole segments
    eb              = store_fields(id) << insns[id].eew;
    bo              = int'(insns[id].base % 32);
    first_beat      = (bo + int'(insns[id].vstart) * eb) / 32;
    end_beat        = (bo + int'(insns[id].vl) * eb + 31) / 32;

    hdr             = '0;
    hdr.rob_id      = rob_id_t'(id);
    hdr.is_store    = insns[id].is_store;
    hdr.mop         = MopUnit;
    hdr.kind        = insns[id].ff ? UnitFaultFirst : UnitNormal;
    hdr.nf          = 3'(store_fields(id) - 1);
    hdr.eew         = eew_e'(insns[id].eew);
    hdr.vl          = vl_t'(insns[id].vl);
    hdr.vstart      = elem_idx_t'(insns[id].vstart);
    hdr.masked      = insns[id].masked;
    hdr.vta         = insns[id].vta;
    hdr.vma         = insns[id].vma;
    hdr.vd_read     = 1'b1;
    hdr.nregs       = 4'(insns[id].nregs);
    hdr.mask        = insns[id].masked ? insns[id].mask : '1;
    hdr.base_offset = 5'(bo);
    hdr.first_beat  = 6'(first_beat);
    hdr.row_count   = 7'(end_beat - first_beat);
    for (int i = 0; i < MaxGroup; i++) begin
      hdr.vd_preg[i]     = preg_t'(insns[id].vd_preg[i]);
      hdr.vd_old_preg[i] = preg_t'(insns[id].vd_old_preg[i]);
    end

    insns[id].issued = 1'b1;
    @(negedge clk);
    if (!insns[id].is_store) wait_load_room();
    hdr.first_row = insns[id].is_store ? '0 : lsu_rsp.row_tail;
    send('{is_insn: 1'b1, insn: hdr, req: '0}, 0);

    vaddr   = (insns[id].base & ~longint'(31)) + longint'(32 * first_beat);
    vbeat   = first_beat;
    left    = end_beat - first_beat;
    burst   = 0;
    faulted = 1'b0;
    if (left <= 0) begin
      req          = '0;
      req.rob_id   = rob_id_t'(id);
      req.is_store = insns[id].is_store;
      req.skip     = 1'b1;
      req.last     = 1'b1;
      send('{is_insn: 1'b0, insn: '0, req: req}, 0);
      return;
    end
    while (left > 0 && !insns[id].flushed) begin
      n = 4 - int'(vaddr[6:5]);
      if (n > left) n = left;

      // Lowest active element with a byte in the burst
      low  = -1;
      live = 1'b0;
      for (int e = 0; e < int'(insns[id].vl); e++) begin
        if (elem_active(
                id, e
            ) && (e + 1) * eb > vbeat * 32 - bo && e * eb < (vbeat + n) * 32 - bo) begin
          if (low < 0) low = e;
          live = 1'b1;
        end
      end

      req            = '0;
      req.rob_id     = rob_id_t'(id);
      req.is_store   = insns[id].is_store;
      req.paddr      = PaddrW'(vaddr);
      req.beats_m1   = 2'(n - 1);
      req.reg_offset = RegOffsetW'(vbeat * 32 - bo);
      req.last       = (left == n);
      if (burst == insns[id].fault_burst && (faulted || !live)) begin
        insns[id].fault_burst++;
      end
      if (faulted || !live) begin
        req.paddr = '0;
        req.skip  = 1'b1;
      end else if (burst == insns[id].fault_burst) begin
        req.paddr            = '0;
        req.fault            = 1'b1;
        req.cause            = insns[id].fault_cause;
        req.fault_elem       = elem_idx_t'(low);
        insns[id].fault_elem = low;
        faulted              = 1'b1;
      end

      // Rows are taken when the burst is generated, before it is sent
      if (!insns[id].is_store) begin
        wait_rows(id, n);
        req.row = lsu_rsp.row_tail;
      end
      if (faulted && !req.fault && !req.last) begin
        if (!insns[id].is_store) begin
          alloc_valid = 1'b1;
          alloc_count = 3'(n);
          @(negedge clk);
          alloc_valid = 1'b0;
        end
      end else begin
        if (faulted && !req.fault) begin
          req.skip  = 1'b1;
          req.paddr = '0;
        end
        send('{is_insn: 1'b0, insn: '0, req: req}, insns[id].is_store ? 0 : n);
        if (!req.skip && !req.fault) bursts_of[id]++;
      end

      vaddr = vaddr + longint'(32 * n);
      vbeat += n;
      left -= n;
      burst++;
    end
    if (insns[id].fault_burst >= burst) insns[id].fault_burst = -1;
  endtask

  typedef struct {
    longint unsigned block;
    int              elem;
    bit              upper;
    int              piece;
  } piece_t;

  // Strided access from the V specification: element e at base + e * stride,
  // an element crossing a 32-byte block split in two pieces, and the pieces
  // of consecutive elements in one block sent as one single-beat request.
  // Translation is the identity.
  // With flush_after set, everything is flushed in place of that request,
  // as the ROB would do, and the access stops there.
  // Load request row_ahead takes its row one cycle before it is sent, as
  // the address unit's channel register allows, so that no row is taken in
  // the cycle it goes. ahead_rows_free holds the free rows seen in between.
  int ahead_rows_free;

  task automatic issue_strided(int id, int flush_after = -1, int row_ahead = -1);
    lsu_insn_t       hdr;
    lsu_req_t        req;
    piece_t          pieces      [$];
    int              eb;
    int              k;
    int              n;
    int              low;
    int              count;
    bit              live;
    bit              faulted;
    longint unsigned addr;
    longint unsigned block;
    int              first_elem;
    bit              first_upper;
    int              first_piece;
    bit              share;

    // Segments of a segment access take the place of elements. Pieces of
    // different segments share a request only as the address unit merges
    // them, at strides the header carries that cannot overlap.
    eb = store_fields(id) << insns[id].eew;
    share = insns[id].stride >= -64 && insns[id].stride < 64
            && (insns[id].stride >= longint'(eb) || insns[id].stride <= -longint'(eb));
    for (int e = int'(insns[id].vstart); e < int'(insns[id].vl); e++) begin
      addr = seg_addr(id, e);
      for (int p = 0; p <= (int'(addr % 32) + eb - 1) / 32; p++) begin
        pieces.push_back('{block: (addr >> 5) + longint'(p), elem: e, upper: p != 0, piece: p});
      end
    end
    count = 0;
    for (int i = 0; i < pieces.size(); i++) begin
      if (i == 0 || pieces[i].block != pieces[i-1].block
          || (!share && pieces[i].elem != pieces[i-1].elem)) count++;
    end

    hdr              = '0;
    hdr.rob_id       = rob_id_t'(id);
    hdr.is_store     = insns[id].is_store;
    hdr.mop          = MopStrided;
    hdr.kind         = UnitNormal;
    hdr.nf           = 3'(store_fields(id) - 1);
    hdr.eew          = eew_e'(insns[id].eew);
    hdr.vl           = vl_t'(insns[id].vl);
    hdr.vstart       = elem_idx_t'(insns[id].vstart);
    hdr.masked       = insns[id].masked;
    hdr.vta          = insns[id].vta;
    hdr.vma          = insns[id].vma;
    hdr.vd_read      = 1'b1;
    hdr.nregs        = 4'(insns[id].nregs);
    hdr.mask         = insns[id].masked ? insns[id].mask : '1;
    hdr.base_offset  = 5'(insns[id].base % 32);
    hdr.stride_low   = 7'(insns[id].stride);
    hdr.stride_small = share;
    for (int i = 0; i < MaxGroup; i++) begin
      hdr.vd_preg[i]     = preg_t'(insns[id].vd_preg[i]);
      hdr.vd_old_preg[i] = preg_t'(insns[id].vd_old_preg[i]);
    end

    insns[id].issued = 1'b1;
    @(negedge clk);
    if (!insns[id].is_store) wait_load_room();
    hdr.first_row = insns[id].is_store ? '0 : lsu_rsp.row_tail;
    send('{is_insn: 1'b1, insn: hdr, req: '0}, 0);

    k       = 0;
    n       = 0;
    faulted = 1'b0;
    while (k < pieces.size() && !insns[id].flushed) begin
      block       = pieces[k].block;
      first_elem  = pieces[k].elem;
      first_upper = pieces[k].upper;
      first_piece = pieces[k].piece;
      low         = -1;
      live        = 1'b0;
      while (k < pieces.size() && pieces[k].block == block
             && (share || pieces[k].elem == first_elem)) begin
        if (elem_active(id, pieces[k].elem) && low < 0) low = pieces[k].elem;
        if (elem_active(id, pieces[k].elem)) live = 1'b1;
        k++;
      end

      if (n == flush_after) begin
        flush = '{valid: 1'b1, all: 1'b1, rob_id: '0};
        @(negedge clk);
        flush = '0;
        return;
      end

      req            = '0;
      req.rob_id     = rob_id_t'(id);
      req.is_store   = insns[id].is_store;
      req.paddr      = PaddrW'(block << 5);
      req.elem_first = elem_idx_t'(first_elem);
      req.upper      = first_upper;
      req.piece      = 2'(first_piece);
      req.offset     = first_upper ? 5'(seg_addr(id, first_elem)) : 5'd0;
      req.last       = (n == count - 1);
      if (n == insns[id].fault_burst && (faulted || !live)) begin
        insns[id].fault_burst++;
      end
      if (faulted || !live) begin
        req.paddr = '0;
        req.skip  = 1'b1;
      end else if (n == insns[id].fault_burst) begin
        req.paddr            = '0;
        req.fault            = 1'b1;
        req.cause            = insns[id].fault_cause;
        req.fault_elem       = elem_idx_t'(low);
        insns[id].fault_elem = low;
        faulted              = 1'b1;
      end

      if (!insns[id].is_store) begin
        wait_rows(id, 1);
        req.row = lsu_rsp.row_tail;
      end
      if (faulted && !req.fault && !req.last) begin
        if (!insns[id].is_store) begin
          alloc_valid = 1'b1;
          alloc_count = 3'd1;
          @(negedge clk);
          alloc_valid = 1'b0;
        end
      end else begin
        if (faulted && !req.fault) begin
          req.skip  = 1'b1;
          req.paddr = '0;
        end
        if (n == row_ahead && !insns[id].is_store) begin
          alloc_valid = 1'b1;
          alloc_count = 3'd1;
          @(negedge clk);
          alloc_valid     = 1'b0;
          ahead_rows_free = int'(lsu_rsp.rows_free);
          send('{is_insn: 1'b0, insn: '0, req: req}, 0);
        end else begin
          send('{is_insn: 1'b0, insn: '0, req: req}, insns[id].is_store ? 0 : 1);
        end
        if (!req.skip && !req.fault) bursts_of[id]++;
      end
      n++;
    end
    if (insns[id].fault_burst >= count) insns[id].fault_burst = -1;
  endtask

  typedef struct {
    int              elem;
    bit              upper;
    int              piece;
    longint unsigned block;
    int              offset;
    bit              live;
    bit              shared;
    bit              fault;
    int              row;
    int              wait_count;
  } gather_piece_t;

  // Gather from the channel contract: element e at base + index[e], one
  // request per piece in element order. A piece in the block of the last
  // live piece shares that piece's row and sends no read. With reorder set,
  // some reading pieces are held back behind up to three later pieces, as a
  // TLB miss of an unordered access would be, with their rows taken when
  // generated. The first live piece from fault_piece on faults, after every
  // lower held piece has gone, and the walk ends behind it with a skip
  // carrying last.
  task automatic issue_gather(int id, bit reorder, int fault_piece);
    lsu_insn_t       hdr;
    lsu_req_t        req;
    gather_piece_t   pieces     [$];
    gather_piece_t   held       [$];
    gather_piece_t   piece;
    int              eb;
    int              parts;
    int              last_row;
    bit              last_valid;
    bit              faulted;
    longint unsigned addr;
    longint unsigned last_block;

    eb         = store_fields(id) << insns[id].eew;
    last_valid = 1'b0;
    for (int e = int'(insns[id].vstart); e < int'(insns[id].vl); e++) begin
      addr  = seg_addr(id, e);
      parts = (int'(addr % 32) + eb - 1) / 32 + 1;
      for (int p = 0; p < parts; p++) begin
        piece            = '{default: 0};
        piece.elem       = e;
        piece.upper      = p != 0;
        piece.piece      = p;
        piece.block      = (addr >> 5) + longint'(p);
        piece.offset     = int'(addr % 32);
        piece.live       = elem_active(id, e);
        piece.shared     = piece.live && last_valid && piece.block == last_block;
        piece.wait_count = (reorder && piece.live && !piece.shared && $urandom_range(3) == 0)
                           ? $urandom_range(3, 1) : 0;
        if (piece.live) begin
          last_block = piece.block;
          last_valid = 1'b1;
        end
        pieces.push_back(piece);
      end
    end

    hdr             = '0;
    hdr.rob_id      = rob_id_t'(id);
    hdr.mop         = reorder ? MopIdxUnord : MopIdxOrd;
    hdr.kind        = UnitNormal;
    hdr.nf          = 3'(store_fields(id) - 1);
    hdr.eew         = eew_e'(insns[id].eew);
    hdr.vl          = vl_t'(insns[id].vl);
    hdr.vstart      = elem_idx_t'(insns[id].vstart);
    hdr.masked      = insns[id].masked;
    hdr.vta         = insns[id].vta;
    hdr.vma         = insns[id].vma;
    hdr.vd_read     = 1'b1;
    hdr.nregs       = 4'(insns[id].nregs);
    hdr.mask        = insns[id].masked ? insns[id].mask : '1;
    hdr.base_offset = 5'(insns[id].base % 32);
    for (int i = 0; i < MaxGroup; i++) begin
      hdr.vd_preg[i]     = preg_t'(insns[id].vd_preg[i]);
      hdr.vd_old_preg[i] = preg_t'(insns[id].vd_old_preg[i]);
    end

    insns[id].issued = 1'b1;
    @(negedge clk);
    wait_load_room();
    hdr.first_row = lsu_rsp.row_tail;
    send('{is_insn: 1'b1, insn: hdr, req: '0}, 0);

    faulted  = 1'b0;
    last_row = 0;
    for (int n = 0; n < pieces.size() && !faulted && !insns[id].flushed; n++) begin
      piece = pieces[n];
      // Rows are taken in generation order
      if (piece.live && !piece.shared) begin
        wait_rows(id, 1);
        piece.row = int'(lsu_rsp.row_tail);
        last_row  = piece.row;
      end else if (piece.shared) begin
        piece.row = last_row;
      end
      if (piece.live && n >= fault_piece && insns[id].fault_burst < 0) begin
        insns[id].fault_burst = 0;
        insns[id].fault_elem  = piece.elem;
        piece.fault           = 1'b1;
        piece.shared          = 1'b0;
      end

      // The final piece and a fault wait for every held piece
      if (n == pieces.size() - 1 || (piece.fault && piece.wait_count == 0)) begin
        while (held.size() != 0 && !faulted) begin
          send_gather_piece(id, held.pop_front(), 1'b0, 0, faulted);
        end
      end
      if (piece.wait_count > 0 && n != pieces.size() - 1) begin
        alloc_valid = 1'b1;
        alloc_count = 3'd1;
        @(negedge clk);
        alloc_valid = 1'b0;
        held.push_back(piece);
      end else if (!faulted) begin
        send_gather_piece(id, piece, n == pieces.size() - 1, (piece.live && !piece.shared) ? 1 : 0,
                          faulted);
      end

      for (int h = 0; h < held.size(); h++) held[h].wait_count--;
      while (held.size() != 0 && held[0].wait_count <= 0 && !faulted) begin
        send_gather_piece(id, held.pop_front(), 1'b0, 0, faulted);
      end
    end
    if (insns[id].flushed) return;
    if (faulted && pieces[pieces.size()-1].fault && held.size() == 0) begin
      // The fault was the final piece and carried last
      faulted = 1'b0;
    end
    if (faulted) begin
      req            = '0;
      req.rob_id     = rob_id_t'(id);
      req.skip       = 1'b1;
      req.last       = 1'b1;
      req.fault_elem = elem_idx_t'(insns[id].fault_elem);
      send('{is_insn: 1'b0, insn: '0, req: req}, 0);
    end
  endtask

  // A held piece that carries the fault sends it and ends the walk
  task automatic send_gather_piece(int id, gather_piece_t piece, bit last, int rows,
                                   inout bit faulted);
    lsu_req_t req;
    if (faulted) return;
    req            = '0;
    req.rob_id     = rob_id_t'(id);
    req.paddr      = PaddrW'(piece.block << 5);
    req.row        = LdRowW'(piece.row);
    req.elem_first = elem_idx_t'(piece.elem);
    req.fault_elem = elem_idx_t'(piece.elem);
    req.upper      = piece.upper;
    req.piece      = 2'(piece.piece);
    req.offset     = 5'(piece.offset);
    req.shared     = piece.shared;
    req.last       = last;
    if (!piece.live) begin
      req.paddr = '0;
      req.skip  = 1'b1;
    end else if (piece.fault) begin
      req.paddr  = '0;
      req.fault  = 1'b1;
      req.cause  = insns[id].fault_cause;
      req.shared = 1'b0;
      faulted    = 1'b1;
    end else if (piece.shared) begin
      req.paddr = '0;
    end
    send('{is_insn: 1'b0, insn: '0, req: req}, rows);
  endtask

  // Store data beats, in program order
  // A test can stop the beats of one store before a given beat, and the
  // beats of a flushed store are withdrawn as the store-data sequencer does.
  int store_order[$];
  int sb_stop_id = -1;
  int sb_stop_beat;
  bit sb_cut[MaxInsns];

  initial begin
    bit taken;
    sb_valid = 1'b0;
    sb       = '0;
    forever begin
      @(negedge clk);
      while (store_order.size() != 0) begin
        automatic int id = store_order.pop_front();
        for (int k = 0; k < 2 * int'(insns[id].nregs); k++) begin
          while (id == sb_stop_id && k == sb_stop_beat && !sb_cut[id]) @(negedge clk);
          if (sb_cut[id]) break;
          sb_valid  = 1'b1;
          sb.rob_id = rob_id_t'(id);
          sb.beat   = beat_idx_t'(k);
          sb.last   = (k == 2 * int'(insns[id].nregs) - 1);
          for (int w = 0; w < NumLanes; w++) sb.poison[w] = (insns[id].poison_word == 4 * k + w);
          for (int b = 0; b < 32; b++) sb.data[8*b+:8] = insns[id].data[32*k+b];
          do begin
            #4;
            taken = sb_ready;
            @(negedge clk);
          end while (!taken);
          sb_valid = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Test helpers
  // --------------------------------------------------------------------------

  int next_id;
  int next_preg;

  function automatic int new_insn(bit is_store, int eew, int lmul_regs, longint unsigned base,
                                  bit masked, int vstart_max);
    int id;
    int vlmax;
    id                    = next_id;
    next_id               = (next_id + 1) % MaxInsns;
    insns[id]             = '{default: '0, fault_cause: CauseNone};
    insns[id].used        = 1'b1;
    insns[id].is_store    = is_store;
    insns[id].eew         = eew;
    insns[id].nregs       = lmul_regs;
    insns[id].base        = base;
    insns[id].masked      = masked;
    insns[id].vta         = 1'($urandom_range(1));
    insns[id].vma         = 1'($urandom_range(1));
    insns[id].fault_burst = -1;
    insns[id].poison_word = -1;
    bursts_of[id]         = 0;
    vlmax                 = lmul_regs * 64 / (1 << eew);
    insns[id].vl          = $urandom_range(vlmax, 1);
    if ($urandom_range(3) == 0) insns[id].vl = vlmax;
    insns[id].vstart = (vstart_max > 0) ? $urandom_range(vstart_max) : 0;
    if (insns[id].vstart >= insns[id].vl) insns[id].vstart = insns[id].vl - 1;
    for (int e = 0; e < Vlen; e++) insns[id].mask[e] = 1'($urandom_range(1));
    for (int i = 0; i < MaxGroup; i++) begin
      insns[id].vd_preg[i]     = (next_preg + i) % 32 + 32;
      insns[id].vd_old_preg[i] = (next_preg + i + 7) % 32;
    end
    next_preg = (next_preg + lmul_regs) % 32;
    for (int b = 0; b < GroupBytes; b++) insns[id].data[b] = is_store ? 8'($urandom) : 8'hxx;
    return id;
  endfunction

  // A hang ends the run, because every later test would wait out its own
  // time-out behind it
  task automatic stop_at_hang();
    $fatal(1, "ncv_mem_tb stopped at a hang with %0d errors", errors);
  endtask

  task automatic wait_status(int id);
    int unsigned start;
    start = cycle;
    while (!insns[id].status_seen) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("instruction %0d never completed", id));
        stop_at_hang();
      end
    end
  endtask

  task automatic commit_store_now(int id);
    @(negedge clk);
    commit          = '0;
    commit.valid    = 1'b1;
    commit.is_store = 1'b1;
    commit.rob_id   = rob_id_t'(id);
    aw_allowed += bursts_of[id];
    commit_store(id);
    @(negedge clk);
    commit = '0;
  endtask

  task automatic wait_idle();
    int unsigned start;
    start = cycle;
    @(posedge clk);
    while (!mem_idle || ar_q.size() != 0 || b_q.size() != 0) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail("memory never idle");
        stop_at_hang();
      end
    end
  endtask

  function automatic void check_memory(longint unsigned lo, longint unsigned hi);
    for (longint unsigned a = lo; a < hi; a++) begin
      if (mem_byte(a) !== ref_byte(a)) begin
        fail($sformatf("memory %0h got %02x expected %02x", a, mem_byte(a), ref_byte(a)));
        return;
      end
    end
  endfunction

  function automatic longint unsigned random_base(int region);
    return 64'h1000_0000 + longint'(region) * 64'h1_0000 + longint'($urandom_range(4095));
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_loads(int count, bit masked);
    int id;
    for (int n = 0; n < count; n++) begin
      automatic int lmul = 1 << $urandom_range(3);
      id = new_insn(1'b0, $urandom_range(3), lmul, random_base(n % 16), masked, 20);
      issue(id);
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
    end
  endtask

  task automatic test_stores(int count, bit masked);
    int id;
    for (int n = 0; n < count; n++) begin
      automatic int lmul = 1 << $urandom_range(3);
      id = new_insn(1'b1, $urandom_range(3), lmul, random_base(n % 16), masked, 20);
      store_order.push_back(id);
      issue(id);
      wait_status(id);
      if (insns[id].status.exc) fail($sformatf("store %0d unexpected exception", id));
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_memory(64'h1000_0000, 64'h1010_2000);
  endtask

  // Loads stream behind each other with no wait for completion
  task automatic test_load_stream(int count, int eew, int lmul, output int unsigned cycles);
    int          ids   [$];
    int unsigned start;
    int unsigned beats;
    start = cycle;
    beats = 0;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          automatic int id;
          id = new_insn(1'b0, eew, lmul, 64'h2000_0000 + longint'(n * lmul * 64), 1'b0, 0);
          insns[id].vl = lmul * 64 / (1 << eew);
          ids.push_back(id);
          issue(id);
          while (ids.size() > 24) @(posedge clk);
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          while (ids.size() == 0) @(posedge clk);
          wait_status(ids[0]);
          check_load(ids[0]);
          insns[ids[0]].used = 1'b0;
          void'(ids.pop_front());
          beats += 2 * lmul;
        end
      end
    join
    cycles = cycle - start;
  endtask

  // A load to bytes of an older uncommitted store waits for its write
  task automatic test_store_load_order();
    int st;
    int ld;
    st           = new_insn(1'b1, 3, 2, 64'h3000_0010, 1'b0, 0);
    insns[st].vl = 16;
    store_order.push_back(st);
    issue(st);
    ld           = new_insn(1'b0, 2, 1, 64'h3000_0020, 1'b0, 0);
    insns[ld].vl = 16;
    fork
      issue(ld);
      begin
        wait_status(st);
        repeat (30) @(posedge clk);
        if (insns[ld].status_seen) fail("load completed before the older store was written");
        commit_store_now(st);
      end
    join
    wait_status(ld);
    check_load(ld);
    insns[st].used = 1'b0;
    insns[ld].used = 1'b0;
    wait_idle();
  endtask

  // A load goes ahead of older uncommitted stores that write none of its
  // blocks, among them one that ends in the block below the load and one
  // that starts in the block above it
  task automatic test_store_load_apart();
    int st_below;
    int st_above;
    int ld;
    st_below           = new_insn(1'b1, 3, 4, 64'h3200_0000, 1'b0, 0);
    insns[st_below].vl = 32;
    store_order.push_back(st_below);
    issue(st_below);
    st_above           = new_insn(1'b1, 3, 1, 64'h3200_0140, 1'b0, 0);
    insns[st_above].vl = 8;
    store_order.push_back(st_above);
    issue(st_above);
    ld           = new_insn(1'b0, 3, 1, 64'h3200_0100, 1'b0, 0);
    insns[ld].vl = 8;
    issue(ld);
    // Neither store commits before the load completes
    wait_status(ld);
    check_load(ld);
    commit_store_now(st_below);
    commit_store_now(st_above);
    insns[st_below].used = 1'b0;
    insns[st_above].used = 1'b0;
    insns[ld].used       = 1'b0;
    wait_idle();
    check_memory(64'h3200_0000, 64'h3200_0200);
  endtask

  // A load waits for the last of nine older stores, the one it overlaps.
  // Each round moves the oldest store nine slots on, so within eight rounds
  // the overlapped store sits in a slot past the end of the ring while the
  // oldest is still before it. A table of at most nine slots takes one
  // store fewer than it holds, which leaves room for the load in a ROB of
  // that depth.
  localparam int unsigned WrapStores = (LdSlots > 9) ? 9 : LdSlots - 1;

  task automatic test_store_load_order_wrap();
    for (int round = 0; round < 8; round++) begin
      automatic int              stores[$];
      automatic int              ld;
      automatic longint unsigned base;
      base = 64'h3100_0000 + longint'(round) * 64'h1000;
      for (int n = 0; n < int'(WrapStores); n++) begin
        automatic int st;
        st           = new_insn(1'b1, 3, 1, base + longint'(n) * 64'h100, 1'b0, 0);
        insns[st].vl = 8;
        stores.push_back(st);
        store_order.push_back(st);
        issue(st);
      end
      ld = new_insn(1'b0, 3, 1, base + 64'h100 * (longint'(WrapStores) - 1) + 64'h10, 1'b0, 0);
      insns[ld].vl = 8;
      fork
        issue(ld);
        begin
          wait_status(stores[WrapStores-1]);
          repeat (60) @(posedge clk);
          if (insns[ld].status_seen) begin
            fail($sformatf("round %0d: load completed before the older store was written", round));
          end
          foreach (stores[n]) commit_store_now(stores[n]);
        end
      join
      wait_status(ld);
      check_load(ld);
      foreach (stores[n]) insns[stores[n]].used = 1'b0;
      insns[ld].used = 1'b0;
      wait_idle();
    end
  endtask

  task automatic test_load_faults();
    int id;
    for (int n = 0; n < 24; n++) begin
      id = new_insn(1'b0, $urandom_range(3), 1 << $urandom_range(3), random_base(n), 1'(n % 2), 8);
      insns[id].ff = (n % 3 == 0);
      if (n % 4 != 3) begin
        insns[id].fault_burst = $urandom_range(3);
        insns[id].fault_cause = (n % 4 == 1) ? CauseLoadAccess : CauseLoadPageFault;
      end
      if (n % 4 >= 2) begin
        err_block[(insns[id].base>>5)+longint'($urandom_range(8))] = 1'b1;
      end
      issue(id);
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
      err_block.delete();
    end
  endtask

  task automatic test_store_faults();
    int id;
    for (int n = 0; n < 12; n++) begin
      id = new_insn(1'b1, $urandom_range(3), 1 << $urandom_range(3), random_base(n), 1'(n % 2), 8);
      insns[id].fault_burst = $urandom_range(2);
      insns[id].fault_cause = CauseStorePageFault;
      store_order.push_back(id);
      issue(id);
      wait_status(id);
      if (insns[id].fault_burst >= 0
          && (!insns[id].status.exc || int'(insns[id].status.exc_elem) != insns[id].fault_elem)) begin
        fail($sformatf("store %0d fault not reported", id));
      end
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_memory(64'h1000_0000, 64'h1010_2000);
  endtask

  // --------------------------------------------------------------------------
  // Strided tests
  // --------------------------------------------------------------------------

  function automatic longint pick_stride(int eew);
    int eb;
    eb = 1 << eew;
    case ($urandom_range(
        6
    ))
      0: return 0;
      1: return longint'(eb);
      2: return -longint'(eb);
      3: return longint'($urandom_range(80)) - 40;
      4: return ($urandom_range(1) != 0) ? 31 : -31;
      5: return longint'($urandom_range(600)) - 300;
      default: return (($urandom_range(1) != 0) ? 1 : -1) * longint'($urandom_range(5000, 1000));
    endcase
  endfunction

  function automatic int new_strided(bit is_store, int n, bit masked, int vstart_max);
    int id;
    id = new_insn(is_store, $urandom_range(3), 1 << $urandom_range(3), random_base(n % 16), masked,
                  vstart_max);
    insns[id].strided = 1'b1;
    insns[id].stride = pick_stride(insns[id].eew);
    if (insns[id].stride < 0) insns[id].base += longint'(-insns[id].stride) * insns[id].vl;
    return id;
  endfunction

  task automatic test_strided_loads(int count, bit masked);
    int id;
    for (int n = 0; n < count; n++) begin
      id = new_strided(1'b0, n, masked, 20);
      issue_strided(id);
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
    end
  endtask

  // Stores overlap only with a zero stride. The reference then writes the
  // elements in order, as the write engine does.
  task automatic test_strided_stores(int count, bit masked);
    int id;
    for (int n = 0; n < count; n++) begin
      id = new_strided(1'b1, n, masked, 20);
      store_order.push_back(id);
      issue_strided(id);
      wait_status(id);
      if (insns[id].status.exc) fail($sformatf("strided store %0d unexpected exception", id));
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_written();
  endtask

  task automatic test_strided_faults();
    int id;
    for (int n = 0; n < 24; n++) begin
      id = new_strided(n % 3 == 2, n, 1'(n % 2), 8);
      if (n % 4 != 3) begin
        insns[id].fault_burst = $urandom_range(6);
        insns[id].fault_cause = insns[id].is_store ? CauseStorePageFault
                                                   : (n % 4 == 1) ? CauseLoadAccess
                                                                  : CauseLoadPageFault;
      end
      if (n % 4 >= 2 && !insns[id].is_store) begin
        err_block[elem_addr(id, $urandom_range(insns[id].vl-1), 0)>>5] = 1'b1;
      end
      if (insns[id].is_store) store_order.push_back(id);
      issue_strided(id);
      wait_status(id);
      if (insns[id].is_store) begin
        if (insns[id].fault_burst >= 0
            && (!insns[id].status.exc || int'(insns[id].status.exc_elem) != insns[id].fault_elem)) begin
          fail($sformatf("strided store %0d fault not reported", id));
        end
        commit_store_now(id);
      end else begin
        check_load(id);
      end
      insns[id].used = 1'b0;
      err_block.delete();
    end
    wait_idle();
    check_written();
  endtask

  // Strided loads stream behind each other, 64 elements of 8 bytes at a
  // 64-byte stride
  task automatic test_strided_stream(int count, output int unsigned cycles);
    int          ids   [$];
    int unsigned start;
    start = cycle;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          automatic int id;
          id                = new_insn(1'b0, 3, 8, 64'h2800_0000 + longint'(n * 4096), 1'b0, 0);
          insns[id].vl      = 64;
          insns[id].strided = 1'b1;
          insns[id].stride  = 64;
          ids.push_back(id);
          issue_strided(id);
          while (ids.size() > 24) @(posedge clk);
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          while (ids.size() == 0) @(posedge clk);
          wait_status(ids[0]);
          check_load(ids[0]);
          insns[ids[0]].used = 1'b0;
          void'(ids.pop_front());
        end
      end
    join
    cycles = cycle - start;
  endtask

  // A flush in the middle of a long strided load returns its rows, and the
  // next strided loads run normally
  task automatic test_strided_flush();
    int ld;
    wdog_limit        = 16'd64;
    latency           = 200;
    ld                = new_insn(1'b0, 1, 8, 64'h5800_0000, 1'b0, 0);
    insns[ld].vl      = 256;
    insns[ld].strided = 1'b1;
    insns[ld].stride  = 100;
    issue_strided(ld, 90);
    latency = 20;
    repeat (400) @(posedge clk);
    if (insns[ld].status_seen) fail("flushed strided load reported");
    if (int'(lsu_rsp.rows_free) != Rows) fail("rows of the strided load not returned");
    insns[ld].used = 1'b0;
    wait_idle();
    wdog_limit = 16'd8;
    test_strided_loads(8, 1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Scatter and segment store tests
  // --------------------------------------------------------------------------

  // Scatters, strided segment stores and unit-stride segment stores from
  // the channel contract. A segment is fields << eew contiguous bytes.
  // Strided pieces of consecutive segments in one block share a request,
  // indexed pieces go one per request with offset naming where the segment
  // starts in its first block, and unit-stride segment stores are byte runs
  // cut into bursts as for unit-stride. With reorder set, some scatter
  // pieces are held back behind up to three later ones, as a TLB miss of an
  // unordered access would be. The first live request from fault_req on
  // faults at its lowest active segment, every held request goes before it,
  // and a skip carrying last ends the walk.
  task automatic issue_walk_store(int id, bit reorder, int fault_req);
    lsu_insn_t       hdr;
    lsu_req_t        reqs       [$];
    lsu_req_t        held       [$];
    int              hold       [$];
    lsu_req_t        req;
    int              seg_size;
    int              bo;
    int              parts;
    int              low;
    int              k;
    int              n;
    bit              live;
    bit              stride_small;
    longint unsigned addr;
    longint unsigned block;

    seg_size    = store_fields(id) << insns[id].eew;
    bo    = int'(insns[id].base % 32);
    stride_small = insns[id].stride >= -64 && insns[id].stride < 64
            && (insns[id].stride == 0 || insns[id].stride >= longint'(seg_size) || insns[id].stride <= -longint'(seg_size));

    hdr              = '0;
    hdr.rob_id       = rob_id_t'(id);
    hdr.is_store     = 1'b1;
    hdr.mop          = insns[id].indexed ? (reorder ? MopIdxUnord : MopIdxOrd)
                     : insns[id].strided ? MopStrided : MopUnit;
    hdr.kind         = UnitNormal;
    hdr.nf           = 3'(store_fields(id) - 1);
    hdr.eew          = eew_e'(insns[id].eew);
    hdr.vl           = vl_t'(insns[id].vl);
    hdr.vstart       = elem_idx_t'(insns[id].vstart);
    hdr.masked       = insns[id].masked;
    hdr.nregs        = 4'(insns[id].nregs);
    hdr.mask         = insns[id].masked ? insns[id].mask : '1;
    hdr.base_offset  = 5'(bo);
    hdr.stride_low   = 7'(insns[id].stride);
    hdr.stride_small = stride_small;

    // Requests in element order
    if (!insns[id].indexed && !insns[id].strided) begin
      automatic int first_beat = (bo + int'(insns[id].vstart) * seg_size) / 32;
      automatic int end_beat = (bo + int'(insns[id].vl) * seg_size + 31) / 32;
      addr = (insns[id].base & ~longint'(31)) + longint'(32 * first_beat);
      for (int vbeat = first_beat; vbeat < end_beat; vbeat += n) begin
        n = 4 - int'(addr[6:5]);
        if (n > end_beat - vbeat) n = end_beat - vbeat;
        low = -1;
        for (int e = int'(insns[id].vl) - 1; e >= 0; e--) begin
          if (elem_active(id, e) && (e + 1) * seg_size > vbeat * 32 - bo && e * seg_size < (vbeat + n) * 32 - bo)
            low = e;
        end
        req            = '0;
        req.paddr      = PaddrW'(addr);
        req.beats_m1   = 2'(n - 1);
        req.reg_offset = RegOffsetW'(vbeat * 32 - bo);
        req.fault_elem = elem_idx_t'(low);
        req.skip       = low < 0;
        reqs.push_back(req);
        addr += longint'(32 * n);
      end
    end else begin
      k = 0;
      for (int e = int'(insns[id].vstart); e < int'(insns[id].vl); e++) begin
        addr  = seg_addr(id, e);
        parts = (int'(addr % 32) + seg_size + 31) / 32;
        for (int p = 0; p < parts; p++) begin
          block = (addr >> 5) + longint'(p);
          if (insns[id].strided && reqs.size() != 0 && (longint'(reqs[$].paddr) >> 5) == block
              && (p != 0 || stride_small)) begin
            if (elem_active(id, e) && reqs[$].skip) begin
              reqs[$].skip       = 1'b0;
              reqs[$].fault_elem = elem_idx_t'(e);
            end
          end else begin
            req            = '0;
            req.paddr      = PaddrW'(block << 5);
            req.elem_first = elem_idx_t'(e);
            req.fault_elem = elem_idx_t'(e);
            req.piece      = 2'(p);
            req.upper      = p != 0;
            req.offset     = (insns[id].indexed || p != 0) ? 5'(addr % 32) : 5'd0;
            req.skip       = !elem_active(id, e);
            reqs.push_back(req);
          end
        end
      end
    end
    if (reqs.size() == 0) begin
      req      = '0;
      req.skip = 1'b1;
      reqs.push_back(req);
    end

    @(negedge clk);
    send('{is_insn: 1'b1, insn: hdr, req: '0}, 0);

    for (int r = 0; r < reqs.size(); r++) begin
      req          = reqs[r];
      req.rob_id   = rob_id_t'(id);
      req.is_store = 1'b1;
      req.last     = r == reqs.size() - 1;
      if (req.skip) req.paddr = '0;
      if (!req.skip && r >= fault_req && insns[id].fault_burst < 0) begin
        while (held.size() != 0) begin
          send('{is_insn: 1'b0, insn: '0, req: held.pop_front()}, 0);
          void'(hold.pop_front());
        end
        insns[id].fault_burst = 0;
        insns[id].fault_elem  = int'(req.fault_elem);
        req.paddr             = '0;
        req.fault             = 1'b1;
        req.cause             = insns[id].fault_cause;
        send('{is_insn: 1'b0, insn: '0, req: req}, 0);
        if (!req.last) begin
          req       = '0;
          req.rob_id   = rob_id_t'(id);
          req.is_store = 1'b1;
          req.skip     = 1'b1;
          req.last     = 1'b1;
          send('{is_insn: 1'b0, insn: '0, req: req}, 0);
        end
        return;
      end
      if (!req.skip) bursts_of[id]++;
      if (reorder && !req.skip && !req.last && $urandom_range(3) == 0) begin
        held.push_back(req);
        hold.push_back($urandom_range(3, 1));
      end else begin
        if (req.last) begin
          while (held.size() != 0) begin
            send('{is_insn: 1'b0, insn: '0, req: held.pop_front()}, 0);
            void'(hold.pop_front());
          end
        end
        send('{is_insn: 1'b0, insn: '0, req: req}, 0);
      end
      for (int h = 0; h < hold.size(); h++) hold[h]--;
      while (hold.size() != 0 && hold[0] <= 0) begin
        send('{is_insn: 1'b0, insn: '0, req: held.pop_front()}, 0);
        void'(hold.pop_front());
      end
    end
  endtask

  // kind 0 is a unit-stride segment store, 1 a strided one and 2 a scatter.
  // Segment stores take two to eight fields with EMUL x fields at most
  // eight registers. Scatters without repeat write disjoint segments, so any
  // order is right. With repeat, indices pick from eight overlapping
  // addresses, and the reference writes the elements in order as an ordered
  // scatter must.
  task automatic test_walk_stores(int count, int kind, bit segments, bit masked, bit reorder,
                                  bit repeated, bit faults);
    int id;
    int fields;
    int lmul;
    int vlmax;
    int seg_size;
    for (int n = 0; n < count; n++) begin
      fields = segments ? $urandom_range(8, 2) : 1;
      lmul   = 1 << $urandom_range(3);
      while (lmul * fields > 8) lmul = lmul / 2;
      id = new_insn(1'b1, $urandom_range(3), lmul * fields, random_base(n % 16), masked, 8);
      insns[id].fields = fields;
      seg_size               = fields << insns[id].eew;
      vlmax            = lmul * 64 / (1 << insns[id].eew);
      insns[id].vl     = $urandom_range(vlmax, 1);
      if ($urandom_range(3) == 0) insns[id].vl = vlmax;
      if (insns[id].vstart >= insns[id].vl) insns[id].vstart = insns[id].vl - 1;
      if (kind == 1) begin
        insns[id].strided = 1'b1;
        case ($urandom_range(4))
          0: insns[id].stride = segments ? longint'(seg_size) : 0;
          1: insns[id].stride = -longint'(seg_size);
          2: insns[id].stride = longint'(seg_size) + longint'($urandom_range(40));
          3: insns[id].stride = -longint'(seg_size) - longint'($urandom_range(40));
          default:
          insns[id].stride = (($urandom_range(1) != 0) ? 1 : -1) * longint'($urandom_range(3000, 64));
        endcase
        if (insns[id].stride < 0) insns[id].base += longint'(-insns[id].stride) * insns[id].vl;
      end else if (kind == 2) begin
        insns[id].indexed = 1'b1;
        for (int e = 0; e < Vlen; e++) begin
          insns[id].index[e] = repeated ? $urandom_range(7) * 5 * (1 << insns[id].eew)
                             : e * 64 + $urandom_range(64 - seg_size);
        end
        if (!repeated) begin
          insns[id].index.shuffle();
        end
      end
      insns[id].fault_cause = CauseStorePageFault;
      store_order.push_back(id);
      issue_walk_store(id, reorder, faults ? $urandom_range(12) : 1 << 20);
      wait_status(id);
      if (insns[id].fault_burst >= 0) begin
        if (!insns[id].status.exc || insns[id].status.cause != CauseStorePageFault
            || int'(insns[id].status.exc_elem) != insns[id].fault_elem) begin
          fail($sformatf("store %0d fault at %0d not reported", id, insns[id].fault_elem));
        end
      end else if (insns[id].status.exc) begin
        fail($sformatf("store %0d kind %0d unexpected exception", id, kind));
      end
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_written();
  endtask

  // Poisoned data in a segment store faults the lowest active segment with
  // a byte in the poisoned word, in whichever field the word lies
  task automatic test_segment_poison();
    int id;
    int p;
    for (int n = 0; n < 16; n++) begin
      automatic int fields = $urandom_range(8, 2);
      automatic int lmul = (fields <= 4) ? 2 : 1;
      id                    = new_insn(1'b1, $urandom_range(3), lmul * fields, random_base(n), 1'(n % 2), 4);
      insns[id].fields      = fields;
      insns[id].vl          = $urandom_range(lmul * 64 / (1 << insns[id].eew), 1);
      if (insns[id].vstart >= insns[id].vl) insns[id].vstart = insns[id].vl - 1;
      insns[id].poison_word = $urandom_range(8 * insns[id].nregs - 1);
      store_order.push_back(id);
      issue_walk_store(id, 1'b0, 1 << 20);
      wait_status(id);
      p = poison_elem(id);
      if (p >= 0 && (!insns[id].status.exc || insns[id].status.cause != CauseHwError
                     || int'(insns[id].status.exc_elem) != p)) begin
        fail($sformatf("poisoned segment store %0d: expected cause 19 at %0d, got %0b at %0d", id, p,
                       insns[id].status.exc, insns[id].status.exc_elem));
      end else if (p < 0 && insns[id].status.exc) begin
        fail($sformatf("segment store %0d with poison in no active segment reported", id));
      end
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_written();
  endtask

  // --------------------------------------------------------------------------
  // Gather tests
  // --------------------------------------------------------------------------

  // Indices spread over 4 KiB or packed into a few blocks, where neighbours
  // share reads, aligned to the element or not
  function automatic int new_gather(int n, bit masked);
    int id;
    int span;
    int eb;
    id = new_insn(1'b0, $urandom_range(3), 1 << $urandom_range(3), random_base(n % 16), masked, 20);
    insns[id].indexed = 1'b1;
    eb = 1 << insns[id].eew;
    span = ($urandom_range(1) != 0) ? 4096 : 96;
    for (int e = 0; e < Vlen; e++) begin
      insns[id].index[e] = $urandom_range(span - 1);
      if ($urandom_range(3) != 0) insns[id].index[e] &= ~(eb - 1);
    end
    return id;
  endfunction

  task automatic test_gathers(int count, bit masked, bit reorder);
    int id;
    for (int n = 0; n < count; n++) begin
      id = new_gather(n, masked);
      issue_gather(id, reorder, Vlen);
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
    end
  endtask

  // Translation faults on a piece, held pieces passing it, and R errors
  task automatic test_gather_faults();
    int id;
    for (int n = 0; n < 24; n++) begin
      id = new_gather(n, 1'(n % 2));
      insns[id].fault_cause = (n % 3 == 0) ? CauseHwError : CauseLoadPageFault;
      if (n % 4 >= 2) begin
        err_block[elem_addr(id, $urandom_range(insns[id].vl - 1), 0)>>5] = 1'b1;
      end
      issue_gather(id, 1'(n % 2), (n % 4 == 3) ? Vlen : $urandom_range(12));
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
      err_block.delete();
    end
  endtask

  // Two gathers back to back at a long latency, the second recording into
  // the other element table bank while the first is read out
  task automatic test_gather_pair();
    int first;
    int second;
    latency = 120;
    first   = new_gather(1, 1'b0);
    second  = new_gather(2, 1'b1);
    issue_gather(first, 1'b1, Vlen);
    issue_gather(second, 1'b1, Vlen);
    wait_status(first);
    wait_status(second);
    check_load(first);
    check_load(second);
    insns[first].used  = 1'b0;
    insns[second].used = 1'b0;
    latency            = 20;
  endtask

  // --------------------------------------------------------------------------
  // Segment load tests
  // --------------------------------------------------------------------------

  // Segment load of 2 to 8 fields of EMUL registers each, at most eight
  // registers in all. Form 0 is unit-stride, 1 strided and 2 indexed.
  function automatic int new_segment(int n, int form, bit masked, int vstart_max);
    int id;
    int fields;
    int emul;
    int eew;
    int eb;
    int vlmax;
    fields = $urandom_range(8, 2);
    emul   = 1 << $urandom_range(2);
    while (fields * emul > 8) emul = emul / 2;
    eew = $urandom_range(3);
    eb  = 1 << eew;
    id  = new_insn(1'b0, eew, fields * emul, random_base(n % 16), masked, 0);
    insns[id].fields = fields;
    vlmax            = emul * 64 / eb;
    insns[id].vl     = $urandom_range(vlmax, 1);
    if ($urandom_range(3) == 0) insns[id].vl = vlmax;
    insns[id].vstart = (vstart_max > 0) ? $urandom_range(vstart_max) : 0;
    if (insns[id].vstart >= insns[id].vl) insns[id].vstart = insns[id].vl - 1;
    if (form == 1) begin
      insns[id].strided = 1'b1;
      insns[id].stride  = pick_stride(eew);
      if (insns[id].stride < 0) insns[id].base += longint'(-insns[id].stride) * insns[id].vl;
    end else if (form == 2) begin
      insns[id].indexed = 1'b1;
      for (int e = 0; e < Vlen; e++) begin
        insns[id].index[e] = $urandom_range(($urandom_range(1) != 0) ? 4095 : 200);
        if ($urandom_range(3) != 0) insns[id].index[e] &= ~(eb - 1);
      end
    end
    return id;
  endfunction

  // With faults set, a translation fault in a request or piece, an R error
  // in the last field of a segment, and fault-only-first unit-stride forms
  task automatic test_segment_loads(int count, bit masked, bit faults);
    int id;
    int form;
    int seg;
    int eb;
    for (int n = 0; n < count; n++) begin
      form = n % 3;
      id   = new_segment(n, form, masked, faults ? 4 : 12);
      eb   = 1 << insns[id].eew;
      if (faults) begin
        insns[id].ff          = form == 0 && n % 2 == 0;
        insns[id].fault_cause = CauseLoadPageFault;
        if (n % 4 != 3 && form != 2) insns[id].fault_burst = $urandom_range(4);
        if (n % 4 >= 2) begin
          seg = $urandom_range(insns[id].vl - 1);
          err_block[(seg_addr(id, seg) + longint'(store_fields(id) * eb - 1)) >> 5] = 1'b1;
        end
      end
      case (form)
        0:       issue(id);
        1:       issue_strided(id);
        default: issue_gather(id, 1'(n % 2), (faults && n % 4 != 3) ? $urandom_range(12) : Vlen);
      endcase
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
      err_block.delete();
    end
  endtask

  // Masked strided segment load whose inactive first segment spans three
  // blocks (vlsseg6e64.v, stride -48, base offset 24, only segment 1
  // active), behind unit-stride loads that leave every row of the ring
  // filled. The walk passes an inactive segment in one step, so it must
  // wait for every row of that segment before it reads the next one.
  task automatic test_segment_skip_rows();
    int id;
    for (int n = 0; n < 5; n++) begin
      id           = new_insn(1'b0, 3, 8, random_base(n), 1'b0, 0);
      insns[id].vl = 64;
      issue(id);
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
    end
    id                = new_insn(1'b0, 3, 6, 64'h1000_0918, 1'b1, 0);
    insns[id].fields  = 6;
    insns[id].strided = 1'b1;
    insns[id].stride  = -48;
    insns[id].vl      = 8;
    insns[id].vstart  = 0;
    insns[id].vta     = 1'b0;
    insns[id].vma     = 1'b0;
    insns[id].mask    = '0;
    insns[id].mask[1] = 1'b1;
    issue_strided(id);
    wait_status(id);
    check_load(id);
    insns[id].used = 1'b0;
  endtask

  // Indexed segment load vloxseg3ei8.v at LMUL 2 (vl 128, vstart 88) whose
  // segments all start at block byte 30, so each takes two rows, 80 in all.
  // The read of segment 96 answers late, after beat 2 of every field has
  // left. Finishing field 0 of beat 3 then needs the rows of segments 96 to
  // 127, more than the ring holds beyond the 15 rows freed so far, so the
  // walk must free the rows it passes before the next beat leaves.
  task automatic test_segment_gather_rows();
    int id;
    id                = new_insn(1'b0, 0, 6, 64'h1000_2a40, 1'b0, 0);
    insns[id].fields  = 3;
    insns[id].indexed = 1'b1;
    insns[id].vl      = 128;
    insns[id].vstart  = 88;
    for (int e = 0; e < Vlen; e++) insns[id].index[e] = 30;
    r_hold_ar     = int'(ar_seen) + 16;
    r_hold_cycles = 80;
    issue_gather(id, 1'b0, Vlen);
    wait_status(id);
    check_load(id);
    insns[id].used = 1'b0;
    r_hold_ar      = -1;
  endtask

  // --------------------------------------------------------------------------
  // Rows of reads still owed
  // --------------------------------------------------------------------------

  // vlseg2e32.v at vl 16 with a masked-off block whose read is held, then
  // vlse64.v at LMUL 8 and a 128-byte stride, one row per element. The
  // strided load takes the ring's 60 free rows and waits for more. The
  // element that would take the row of the masked-off block answers later
  // than the held read, and the strided load must still read its own
  // bytes. In the first form (the reported case) segments 0 to 3 are masked
  // off and fill the first beat of the one four-beat read. In the second
  // the load starts 96 bytes into a region, its first read (segments 0 to
  // 3) answers at once, and segments 4 to 7 are masked off and fill the
  // first beat of the held three-beat read.
  task automatic test_row_return_masked(bit offset_form);
    longint unsigned seg_base;
    longint unsigned held_block;
    int              seg;
    int              strided;
    int              young_elem;
    seg_base          = 64'h6a00_0000 + (offset_form ? 64'd96 : 64'd0);
    held_block        = (seg_base >> 5) + (offset_form ? 64'd1 : 64'd0);
    young_elem        = offset_form ? 61 : 60;
    wdog_limit        = 16'hffff;
    latency           = 40;

    seg               = new_insn(1'b0, 2, 2, seg_base, 1'b1, 0);
    insns[seg].fields = 2;
    insns[seg].vl     = 16;
    insns[seg].vstart = 0;
    insns[seg].mask   = '0;
    for (int e = 0; e < 16; e++) begin
      insns[seg].mask[e] = offset_form ? (e < 4 || e >= 8) : (e >= 4);
    end
    strided = new_insn(1'b0, 3, 8, 64'h6b00_0000, 1'b0, 0);
    insns[strided].strided = 1'b1;
    insns[strided].stride = 128;
    insns[strided].vl = 64;
    insns[strided].vstart = 0;

    late_block[held_block] = 280;
    late_block[elem_addr(strided, young_elem, 0)>>5] = 600;
    issue(seg);
    issue_strided(strided);
    wait_status(seg);
    wait_status(strided);
    check_load(seg);
    check_load(strided);
    wait_idle();

    late_block.delete();
    insns[seg].used     = 1'b0;
    insns[strided].used = 1'b0;
    latency             = 20;
    wdog_limit          = 16'd8;
  endtask

  // Strided or indexed load of eight 8-byte elements 128 bytes apart, one
  // row and one single-beat read each. Element 3 waits on a TLB miss while
  // elements 4 and 5 are sent, and then faults. As in the address unit, a
  // strided load then takes the rows of elements 6 and 7 and sends the last
  // as a skip, and a gather ends with a skip that takes no row.
  task automatic issue_parked(int id);
    lsu_insn_t hdr;
    lsu_req_t  req;
    lsu_req_t  parked;
    bit        gather;

    gather           = insns[id].indexed;
    hdr              = '0;
    hdr.rob_id       = rob_id_t'(id);
    hdr.mop          = gather ? MopIdxUnord : MopStrided;
    hdr.kind         = UnitNormal;
    hdr.eew          = eew_e'(insns[id].eew);
    hdr.vl           = vl_t'(insns[id].vl);
    hdr.vstart       = elem_idx_t'(insns[id].vstart);
    hdr.vta          = insns[id].vta;
    hdr.vma          = insns[id].vma;
    hdr.vd_read      = 1'b1;
    hdr.nregs        = 4'(insns[id].nregs);
    hdr.mask         = '1;
    hdr.base_offset  = 5'(insns[id].base % 32);
    hdr.stride_low   = gather ? 7'd0 : 7'(insns[id].stride);
    hdr.stride_small = 1'b0;
    for (int i = 0; i < MaxGroup; i++) begin
      hdr.vd_preg[i]     = preg_t'(insns[id].vd_preg[i]);
      hdr.vd_old_preg[i] = preg_t'(insns[id].vd_old_preg[i]);
    end

    insns[id].issued = 1'b1;
    @(negedge clk);
    wait_load_room();
    hdr.first_row = lsu_rsp.row_tail;
    send('{is_insn: 1'b1, insn: hdr, req: '0}, 0);

    for (int e = 0; e < 8; e++) begin
      if (gather && e == 6) break;
      wait_rows(id, 1);
      req            = '0;
      req.rob_id     = rob_id_t'(id);
      req.paddr      = PaddrW'(elem_addr(id, e, 0));
      req.row        = lsu_rsp.row_tail;
      req.elem_first = elem_idx_t'(e);
      req.fault_elem = elem_idx_t'(e);
      req.offset     = gather ? 5'(elem_addr(id, e, 0)) : 5'd0;
      if (e == 3) begin
        parked       = req;
        parked.paddr = '0;
        parked.fault = 1'b1;
        parked.cause = insns[id].fault_cause;
        alloc_valid  = 1'b1;
        alloc_count  = 3'd1;
        @(negedge clk);
        alloc_valid = 1'b0;
      end else if (e == 6) begin
        alloc_valid = 1'b1;
        alloc_count = 3'd1;
        @(negedge clk);
        alloc_valid = 1'b0;
      end else if (e == 7) begin
        req.paddr = '0;
        req.skip  = 1'b1;
        req.last  = 1'b1;
        send('{is_insn: 1'b0, insn: '0, req: req}, 1);
      end else begin
        send('{is_insn: 1'b0, insn: '0, req: req}, 1);
      end
      if (e == 5) send('{is_insn: 1'b0, insn: '0, req: parked}, 0);
    end
    if (gather) begin
      req            = '0;
      req.rob_id     = rob_id_t'(id);
      req.skip       = 1'b1;
      req.last       = 1'b1;
      req.fault_elem = elem_idx_t'(3);
      send('{is_insn: 1'b0, insn: '0, req: req}, 0);
    end
  endtask

  // The reads of elements 4 and 5, past the fault, answer 300 cycles late.
  // The vlse64.v at LMUL 8 behind the load takes every free row and then
  // the rows of the faulting load as they come back. Its elements that would
  // take the rows of elements 4 and 5 answer later still, and it must read
  // its own bytes.
  task automatic test_row_return_fault(bit gather);
    int id;
    int strided;
    int young_elem;
    wdog_limit            = 16'hffff;
    latency               = 40;

    id                    = new_insn(1'b0, 3, 1, 64'h6c00_0000, 1'b0, 0);
    insns[id].vl          = 8;
    insns[id].vstart      = 0;
    insns[id].fault_burst = 0;
    insns[id].fault_elem  = 3;
    insns[id].fault_cause = CauseLoadPageFault;
    if (gather) begin
      insns[id].indexed = 1'b1;
      for (int e = 0; e < Vlen; e++) insns[id].index[e] = 128 * e;
    end else begin
      insns[id].strided = 1'b1;
      insns[id].stride  = 128;
    end
    strided                = new_insn(1'b0, 3, 8, 64'h6d00_0000, 1'b0, 0);
    insns[strided].strided = 1'b1;
    insns[strided].stride  = 128;
    insns[strided].vl      = 64;
    insns[strided].vstart  = 0;

    // The gather takes rows for elements 0 to 5, the strided load for all 8
    young_elem             = int'(Rows) - (gather ? 6 : 8) + 4;
    for (int e = 4; e < 6; e++) late_block[elem_addr(id, e, 0)>>5] = 300;
    for (int e = young_elem; e < young_elem + 2; e++) begin
      late_block[elem_addr(strided, e, 0)>>5] = 600;
    end
    issue_parked(id);
    issue_strided(strided);
    wait_status(id);
    wait_status(strided);
    check_load(id);
    check_load(strided);
    wait_idle();

    late_block.delete();
    insns[id].used      = 1'b0;
    insns[strided].used = 1'b0;
    latency             = 20;
    wdog_limit          = 16'd8;
  endtask

  // --------------------------------------------------------------------------
  // Skip at a multiple of 128 rows
  // --------------------------------------------------------------------------

  // vlse8.v v0.t at a 64-byte stride, one row and one single-beat read per
  // element, with only element 128 * laps - 1 masked off, so that its skip
  // is the load's 128th (or 256th) row. The read 63 rows below the skip is
  // held, so the skip's row fills the ring, and the skip is sent in the
  // next cycle with no row taken. The 72 elements behind it need more rows
  // than the ring holds beside the skipped one, so the walk must pass it.
  task automatic test_skip_ring_lap(int laps);
    int id;
    int skip_elem;
    skip_elem                 = 128 * laps - 1;
    wdog_limit                = 16'hffff;
    latency                   = 40;

    id                        = new_insn(1'b0, 0, 4 * laps, 64'h6e00_0000, 1'b1, 0);
    insns[id].strided         = 1'b1;
    insns[id].stride          = 64;
    insns[id].vl              = skip_elem + 73;
    insns[id].vstart          = 0;
    insns[id].vta             = 1'b1;
    insns[id].vma             = laps > 1;
    insns[id].mask            = '1;
    insns[id].mask[skip_elem] = 1'b0;

    late_block[elem_addr(id, skip_elem - int'(Rows) + 1, 0)>>5] = 600;
    ahead_rows_free = -1;
    issue_strided(id, -1, skip_elem);
    if (ahead_rows_free != 0) begin
      fail($sformatf("%0d rows free after the skip of load %0d took its row, expected 0",
                     ahead_rows_free, id));
    end
    wait_status(id);
    check_load(id);
    wait_idle();

    late_block.delete();
    insns[id].used = 1'b0;
    latency        = 20;
    wdog_limit     = 16'd8;
  endtask

  // Gathers stream behind each other, 64 elements of 8 bytes with indices
  // spread over 1 MiB
  task automatic test_gather_stream(int count, output int unsigned cycles);
    int          ids   [$];
    int unsigned start;
    start = cycle;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          automatic int id;
          id                = new_insn(1'b0, 3, 8, 64'h3000_0000, 1'b0, 0);
          insns[id].vl      = 64;
          insns[id].indexed = 1'b1;
          for (int e = 0; e < Vlen; e++) insns[id].index[e] = $urandom_range((1 << 17) - 1) * 8;
          ids.push_back(id);
          issue_gather(id, 1'b0, Vlen);
          while (ids.size() > 24) @(posedge clk);
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          while (ids.size() == 0) @(posedge clk);
          wait_status(ids[0]);
          check_load(ids[0]);
          insns[ids[0]].used = 1'b0;
          void'(ids.pop_front());
        end
      end
    join
    cycles = cycle - start;
  endtask

  // --------------------------------------------------------------------------
  // Old destination wait
  // --------------------------------------------------------------------------

  // The old group's producer has yet to write it, as allocation leaves it
  function automatic void clear_old(int id);
    for (int i = 0; i < int'(insns[id].nregs); i++) begin
      stored0[insns[id].vd_old_preg[i]] = 1'b0;
      stored1[insns[id].vd_old_preg[i]] = 1'b0;
    end
  endfunction

  // Producer of the old group, which writes each beat with new values in a
  // random order after a random delay. The load must take the new values
  // and cannot complete before the last one.
  task automatic produce_old(int id, int max_delay);
    int order[$];
    for (int k = 0; k < 2 * int'(insns[id].nregs); k++) order.push_back(k);
    order.shuffle();
    foreach (order[n]) begin
      automatic int k = order[n];
      automatic int preg = int'(insns[id].vd_old_preg[k/2]);
      repeat ($urandom_range(max_delay)) @(negedge clk);
      if (insns[id].status_seen) begin
        fail($sformatf("load %0d completed before old beat %0d was written", id, k));
      end
      for (int b = 0; b < 32; b++) vrf_model[preg][256*(k%2)+8*b+:8] = 8'($urandom);
      if (k % 2 != 0) stored1[preg] = 1'b1;
      else stored0[preg] = 1'b1;
    end
  endtask

  task automatic issue_form(int id, int form);
    case (form)
      0:       issue(id);
      1:       issue_strided(id);
      default: issue_gather(id, 1'($urandom_range(1)), Vlen);
    endcase
  endtask

  // Every load form, masked or not, whose old group is written beat by beat
  // while its data arrives or long after
  task automatic test_old_wait(int count);
    int id;
    int form;
    for (int n = 0; n < count; n++) begin
      form = n % 4;
      case (form)
        0: id = new_insn(1'b0, $urandom_range(3), 1 << $urandom_range(3), random_base(n % 16),
                         1'(n % 2), 20);
        1: id = new_strided(1'b0, n, 1'(n % 2), 20);
        2: id = new_gather(n, 1'(n % 2));
        default: begin
          form = n % 3;
          id   = new_segment(n, form, 1'(n % 2), 12);
        end
      endcase
      @(negedge clk);
      clear_old(id);
      fork
        issue_form(id, form);
        produce_old(id, (n % 3 == 0) ? 60 : 3);
      join
      wait_status(id);
      check_load(id);
      insns[id].used = 1'b0;
    end
  endtask

  // Three loads, one of which waits for its old group, and a flush from a
  // random one of them at a random time. The survivors complete once the
  // group is written, a flushed load reports only if it did so before the
  // flush, and the reader serves the loads after the flush.
  task automatic test_old_flush(int rounds);
    for (int round = 0; round < rounds; round++) begin
      automatic int ids[3];
      automatic bit reported[3];
      automatic int waiting = $urandom_range(2);
      automatic int cut = $urandom_range(2);
      for (int k = 0; k < 3; k++) begin
        ids[k] = new_insn(1'b0, 3, 1 << $urandom_range(3), random_base(k), 1'(k % 2), 0);
      end
      @(negedge clk);
      clear_old(ids[waiting]);
      for (int k = 0; k < 3; k++) issue(ids[k]);
      repeat ($urandom_range(150, 5)) @(posedge clk);
      @(negedge clk);
      foreach (ids[k]) reported[k] = insns[ids[k]].status_seen;
      flush = '{valid: 1'b1, all: 1'b0, rob_id: rob_id_t'(ids[cut])};
      @(negedge clk);
      flush = '0;
      if (waiting < cut) produce_old(ids[waiting], 8);
      for (int k = 0; k < cut; k++) begin
        wait_status(ids[k]);
        check_load(ids[k]);
      end
      if (waiting >= cut) produce_old(ids[waiting], 8);
      repeat (300) @(posedge clk);
      for (int k = cut; k < 3; k++) begin
        if (insns[ids[k]].status_seen && !reported[k]) begin
          fail($sformatf("flushed load %0d reported", ids[k]));
        end
      end
      foreach (ids[k]) insns[ids[k]].used = 1'b0;
      wait_idle();
      if (int'(lsu_rsp.rows_free) != Rows) fail("rows not returned after the flush");
      test_loads(2, 1'b1);
    end
  endtask

  // Four loads stay in the table behind the first, which waits for its old
  // group, and a flush takes the fourth. Three loads survive each round, so
  // over 32 rounds the flushed load falls past the end of the table ring
  // from every head slot.
  task automatic test_flush_ring_wrap(int rounds);
    for (int round = 0; round < rounds; round++) begin
      automatic int ids[4];
      for (int k = 0; k < 4; k++) begin
        ids[k] = new_insn(1'b0, 3, 1, random_base(k), 1'(k % 2), 0);
      end
      @(negedge clk);
      clear_old(ids[0]);
      foreach (ids[k]) issue(ids[k]);
      repeat ($urandom_range(20, 2)) @(posedge clk);

      @(negedge clk);
      flush = '{valid: 1'b1, all: 1'b0, rob_id: rob_id_t'(ids[3])};
      @(negedge clk);
      flush = '0;
      produce_old(ids[0], 8);

      for (int k = 0; k < 3; k++) begin
        wait_status(ids[k]);
        check_load(ids[k]);
      end
      repeat (100) @(posedge clk);
      if (insns[ids[3]].status_seen) fail($sformatf("flushed load %0d reported", ids[3]));
      foreach (ids[k]) insns[ids[k]].used = 1'b0;
      wait_idle();
      if (int'(lsu_rsp.rows_free) != Rows) fail("rows not returned after the flush");
    end
    test_loads(2, 1'b1);
  endtask

  // Gathers where each one merges into the destination of the one before,
  // as in a loop of tail-undisturbed gathers. Four register groups rotate,
  // and a group is taken again only after the load that reads it as its
  // old destination has been checked, as the free list would allow.
  task automatic test_old_chain(int count, output int unsigned cycles);
    int          ids     [$];
    int          checked;
    int unsigned start;
    track_writes = 1'b1;
    checked      = 0;
    start        = cycle;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          automatic int id;
          id                = new_insn(1'b0, 3, 8, 64'h3800_0000, 1'(n % 2), 0);
          insns[id].vl      = (n % 3 == 0) ? 60 : 64;
          insns[id].vta     = 1'b0;
          insns[id].vma     = 1'b0;
          insns[id].indexed = 1'b1;
          for (int e = 0; e < Vlen; e++) insns[id].index[e] = $urandom_range((1 << 17) - 1) * 8;
          for (int i = 0; i < MaxGroup; i++) begin
            insns[id].vd_preg[i]     = 32 + 8 * (n % 4) + i;
            insns[id].vd_old_preg[i] = 32 + 8 * ((n + 3) % 4) + i;
          end
          while (checked + 2 < n) @(posedge clk);
          @(negedge clk);
          for (int i = 0; i < MaxGroup; i++) begin
            stored0[insns[id].vd_preg[i]] = 1'b0;
            stored1[insns[id].vd_preg[i]] = 1'b0;
          end
          ids.push_back(id);
          issue_gather(id, 1'b0, Vlen);
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          while (ids.size() == 0) @(posedge clk);
          wait_status(ids[0]);
          check_load(ids[0]);
          insns[ids[0]].used = 1'b0;
          void'(ids.pop_front());
          checked++;
        end
      end
    join
    cycles       = cycle - start;
    track_writes = 1'b0;
  endtask

  // Every byte either memory has written must match the reference
  function automatic void check_written();
    foreach (mem[a]) begin
      if (mem[a] !== ref_byte(a)) begin
        fail($sformatf("memory %0h got %02x expected %02x", a, mem[a], ref_byte(a)));
        return;
      end
    end
    foreach (ref_mem[a]) begin
      if (mem_byte(a) !== ref_mem[a]) begin
        fail($sformatf("memory %0h got %02x expected %02x", a, mem_byte(a), ref_mem[a]));
        return;
      end
    end
  endfunction

  // A flush removes an uncommitted store and an unfinished load
  task automatic test_flush();
    int st;
    int ld;
    st = new_insn(1'b1, 3, 8, 64'h4000_0000, 1'b0, 0);
    store_order.push_back(st);
    issue(st);
    wait_status(st);
    wdog_limit = 16'd64;
    latency    = 200;
    ld         = new_insn(1'b0, 3, 8, 64'h5000_0000, 1'b0, 0);
    issue(ld);
    repeat (5) @(posedge clk);
    @(negedge clk);
    flush = '{valid: 1'b1, all: 1'b1, rob_id: '0};
    @(negedge clk);
    flush   = '0;
    latency = 20;
    repeat (300) @(posedge clk);
    if (insns[ld].status_seen) fail("flushed load reported");
    if (aw_seen != aw_allowed) fail("flushed store reached AW");
    if (int'(lsu_rsp.rows_free) != Rows) fail("rows not returned by the flush");
    insns[st].used = 1'b0;
    insns[ld].used = 1'b0;
    wait_idle();
    wdog_limit = 16'd8;
    test_loads(8, 1'b1);
  endtask

  // Store flush accounting
  // Each round has an older store that is kept, a second one with its status
  // sent and a 16-beat third one whose beats stop before a drawn beat. A
  // flush cuts at the second or third store, with the third store mid-beat
  // or with no beat in, and half of the flushes come in the cycle that
  // commits the kept store. A fourth store follows and every kept store
  // must reach memory. Over the rounds the slot ring, the address queue and
  // the data buffer wrap many times. The data of the first three stores
  // must fit the data buffer together, because the first commits only after
  // the second has sent its status, so a smaller buffer takes smaller kept
  // stores.
  localparam int unsigned KeptLmulLog = (Cfg.store_beats >= 64) ? 3
                                        : $clog2((Cfg.store_beats - MaxGroupBeats) / 4);

  task automatic test_store_flush_accounting(int rounds);
    for (int round = 0; round < rounds; round++) begin
      automatic int ids       [4];
      automatic int cut       = 1 + $urandom_range(1);
      automatic int stop      = $urandom_range(15);
      automatic bit in_commit = 1'($urandom_range(1));
      for (int k = 0; k < 4; k++) begin
        automatic int lmul   = (k == 2) ? 8 : 1 << $urandom_range(KeptLmulLog);
        automatic int region = (4 * round + k) % 64;
        ids[k] = new_insn(1'b1, $urandom_range(3), lmul,
                          64'h1020_0000 + longint'(region) * 64'h1000
                          + longint'($urandom_range(2047)), 1'($urandom_range(1)), 0);
      end
      insns[ids[2]].vl = 64 << (3 - insns[ids[2]].eew);

      for (int k = 0; k < 2; k++) begin
        store_order.push_back(ids[k]);
        issue(ids[k]);
        wait_status(ids[k]);
        if (insns[ids[k]].status.exc) fail($sformatf("store %0d unexpected exception", ids[k]));
      end
      sb_stop_id   = ids[2];
      sb_stop_beat = stop;
      store_order.push_back(ids[2]);
      issue(ids[2]);
      repeat ($urandom_range(12, 4)) @(posedge clk);

      @(negedge clk);
      flush = '{valid: 1'b1, all: 1'b0, rob_id: rob_id_t'(ids[cut])};
      if (in_commit) begin
        commit          = '0;
        commit.valid    = 1'b1;
        commit.is_store = 1'b1;
        commit.rob_id   = rob_id_t'(ids[0]);
        aw_allowed += bursts_of[ids[0]];
        commit_store(ids[0]);
      end
      for (int k = cut; k < 3; k++) sb_cut[ids[k]] = 1'b1;
      @(negedge clk);
      flush      = '0;
      commit     = '0;
      sb_stop_id = -1;
      if (insns[ids[2]].status_seen) fail($sformatf("store %0d reported mid-beat", ids[2]));
      if (!in_commit) commit_store_now(ids[0]);
      if (cut == 2) commit_store_now(ids[1]);

      store_order.push_back(ids[3]);
      issue(ids[3]);
      wait_status(ids[3]);
      if (insns[ids[3]].status.exc) fail($sformatf("store %0d unexpected exception", ids[3]));
      commit_store_now(ids[3]);
      wait_idle();
      for (int k = 0; k < 4; k++) begin
        sb_cut[ids[k]]     = 1'b0;
        insns[ids[k]].used = 1'b0;
      end
      if (errors != 0) return;
    end
    check_memory(64'h1020_0000, 64'h1024_0000);
    if (aw_seen != aw_allowed) fail("flushed store reached AW");
  endtask

  // AW is mostly refused while stores follow each other, so drain jobs wait
  // in the write engine after the drain has passed their store, and later
  // stores' data fills the buffer behind them
  task automatic test_stores_aw_stall();
    aw_ready_pct = 15;
    test_stores(60, 1'b0);
    aw_ready_pct = 100;
  endtask

  // A store over the bytes of two writes on different IDs waits in the write
  // engine for a B response after the drain has passed it. Four stores of
  // 16 beats follow, and would overwrite its data beats if they were freed
  // before its W burst.
  task automatic test_job_wait();
    int id;
    latency    = 600;
    wdog_limit = 16'd64;
    for (int n = 0; n < 7; n++) begin
      if (n < 3) begin
        id           = new_insn(1'b1, 3, 1, 64'h7000_0000 + ((n == 1) ? 64'd32 : 64'd0), 1'b0, 0);
        insns[id].vl = (n == 2) ? 8 : 4;
      end else begin
        id           = new_insn(1'b1, 3, 8, 64'h7001_0000 + longint'(n) * 64'h1000, 1'b0, 0);
        insns[id].vl = 64;
      end
      store_order.push_back(id);
      issue(id);
      wait_status(id);
      if (insns[id].status.exc) fail($sformatf("store %0d unexpected exception", id));
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_memory(64'h7000_0000, 64'h7001_8000);
    latency    = 20;
    wdog_limit = 16'd8;
  endtask

  // A lost B response expires and is quarantined, so memory goes idle
  task automatic test_lost_b();
    int id;
    id           = new_insn(1'b1, 3, 1, 64'h6000_0000, 1'b0, 0);
    insns[id].vl = 8;
    store_order.push_back(id);
    issue(id);
    wait_status(id);
    drop_next_b = 1'b1;
    commit_store_now(id);
    insns[id].used = 1'b0;
    wait_idle();
    if (quarantined != 1) fail($sformatf("expected one quarantined ID, got %0d", quarantined));
  endtask


  // --------------------------------------------------------------------------
  // Table depth
  // --------------------------------------------------------------------------

  int unsigned reads_max;

  always @(posedge clk) begin
    #1;
    if (rst_n && ar_q.size() > reads_max) reads_max = ar_q.size();
  end

  // Loads that start 32 bytes before a page need two single-beat reads
  // each, so 48 reads outstanding take 24 loads in the load table. A
  // smaller table and pool fill every read ID with fewer.
  task automatic test_many_loads();
    int ids[$];
    wdog_limit = 16'd64;
    latency    = 400;
    reads_max  = 0;
    for (int n = 0; n < 24; n++) begin
      automatic int id;
      id           = new_insn(1'b0, 3, 1, 64'h7000_1000 + longint'(n) * 64'h1000 - 32, 1'b0, 0);
      insns[id].vl = 8;
      ids.push_back(id);
      issue(id);
    end
    foreach (ids[i]) begin
      wait_status(ids[i]);
      check_load(ids[i]);
      insns[ids[i]].used = 1'b0;
    end
    if (reads_max < ReadIds) begin
      fail($sformatf("%0d reads outstanding from 24 loads, expected %0d", reads_max, ReadIds));
    end
    wait_idle();
    latency    = 20;
    wdog_limit = 16'd8;
  endtask

  // One strided load with a block per element keeps every read ID busy,
  // as a gather does
  task automatic test_one_load_all_ids();
    int id;
    wdog_limit        = 16'd64;
    latency           = 400;
    reads_max         = 0;
    id                = new_insn(1'b0, 3, 8, 64'h7800_0000, 1'b0, 0);
    insns[id].vl      = 64;
    insns[id].strided = 1'b1;
    insns[id].stride  = 4096;
    issue_strided(id);
    wait_status(id);
    check_load(id);
    insns[id].used = 1'b0;
    if (reads_max < ReadIds) begin
      fail($sformatf("%0d reads outstanding from one load, expected %0d", reads_max, ReadIds));
    end
    wait_idle();
    latency    = 20;
    wdog_limit = 16'd8;
  endtask

  // Loads stream four deep, and an R error faults one of them. As on a
  // trap commit, the younger loads are flushed in the cycle after its
  // status, while their beats are being written.
  task automatic test_error_flush();
    for (int round = 0; round < 24; round++) begin
      automatic int ids[4];
      automatic int faulting = -1;
      for (int k = 0; k < 4; k++) begin
        ids[k] = new_insn(1'b0, 3, 8, 64'h6800_0000 + longint'(round * 2048 + k * 512), 1'b0, 0);
        insns[ids[k]].vl = 64;
      end
      err_block[(insns[ids[round%3]].base>>5)+longint'($urandom_range(15))] = 1'b1;

      // The forked process gets its own copy of faulting in this simulator,
      // so it reads the statuses from the records. A load behind the fault
      // is not issued, and one flushed while it is issued stops.
      fork
        for (int k = 0; k < 4; k++) begin
          automatic bit behind_fault = 1'b0;
          for (int j = 0; j < k; j++) begin
            if (insns[ids[j]].status_seen && insns[ids[j]].status.exc) behind_fault = 1'b1;
          end
          if (!behind_fault) issue(ids[k]);
        end
      join_none
      for (int k = 0; k < 4 && faulting < 0; k++) begin
        wait_status(ids[k]);
        check_load(ids[k]);
        if (insns[ids[k]].status.exc) faulting = k;
      end
      if (faulting < 0) fail($sformatf("round %0d: no load faulted", round));
      if (faulting >= 0 && faulting < 3) begin
        @(negedge clk);
        flush = '{valid: 1'b1, all: 1'b0, rob_id: rob_id_t'(ids[faulting+1])};
        @(negedge clk);
        flush = '0;
      end
      wait fork;
      foreach (ids[k]) insns[ids[k]].used = 1'b0;
      err_block.delete();
      wait_idle();
    end
  endtask

  // Twelve masked loads and twelve masked stores in flight. Masks have
  // eight slots per direction, so the ninth masked header waits until the
  // oldest masked access leaves.
  task automatic test_masked_in_flight();
    int loads [$];
    int stores[$];
    wdog_limit = 16'd64;
    latency    = 200;
    for (int n = 0; n < 12; n++) begin
      automatic int id;
      id = new_insn(1'b0, $urandom_range(3), 1, random_base(n), 1'b1, 4);
      loads.push_back(id);
      issue(id);
    end
    foreach (loads[i]) begin
      wait_status(loads[i]);
      check_load(loads[i]);
      insns[loads[i]].used = 1'b0;
    end
    fork
      for (int n = 0; n < 12; n++) begin
        automatic int id;
        id = new_insn(1'b1, $urandom_range(3), 1, random_base(n), 1'b1, 4);
        stores.push_back(id);
        store_order.push_back(id);
        issue(id);
      end
      for (int n = 0; n < 12; n++) begin
        while (stores.size() <= n) @(posedge clk);
        wait_status(stores[n]);
        if (insns[stores[n]].status.exc) fail($sformatf("store %0d unexpected exception", stores[n]));
        commit_store_now(stores[n]);
        insns[stores[n]].used = 1'b0;
      end
    join
    wait_idle();
    latency    = 20;
    wdog_limit = 16'd8;
    check_written();
  endtask

  // --------------------------------------------------------------------------
  // Store data errors
  // --------------------------------------------------------------------------

  // Store data buffer rows are seven 46-bit macro columns wide. Lane 1 data
  // bits [19:0] sit in column 1 from bit 26, and bits [63:20] in column 2.
  `define NCV_STQ_COLUMN(bank, column) \
      dut.u_stq.gen_bank[bank].u_ram.gen_bank[0].gen_column[column].gen_32x46.u_macro.mem

  function automatic bit [63:0] stq_lane1(int bank, int row);
    if (bank == 0) return {`NCV_STQ_COLUMN(0, 2)[row][43:0], `NCV_STQ_COLUMN(0, 1)[row][45:26]};
    return {`NCV_STQ_COLUMN(1, 2)[row][43:0], `NCV_STQ_COLUMN(1, 1)[row][45:26]};
  endfunction

  // Flips data bits 0 and 1 of lane 1, a double-bit error
  task automatic stq_flip_lane1(int bank, int row);
    if (bank == 0) `NCV_STQ_COLUMN(0, 1)[row][27:26] = ~`NCV_STQ_COLUMN(0, 1)[row][27:26];
    else `NCV_STQ_COLUMN(1, 1)[row][27:26] = ~`NCV_STQ_COLUMN(1, 1)[row][27:26];
  endtask

  // A double-bit error in one lane word of the first data beat. That W beat
  // goes out with no strobes, although its other strobed bytes are clean,
  // and the second beat is written.
  task automatic test_store_buffer_error();
    int              id;
    int              hits;
    bit       [63:0] word;
    id           = new_insn(1'b1, 3, 1, 64'h7c00_0000, 1'b0, 0);
    insns[id].vl = 8;
    store_order.push_back(id);
    issue(id);
    wait_status(id);
    for (int b = 0; b < 8; b++) word[8*b+:8] = insns[id].data[8+b];
    hits = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < int'(Cfg.store_beats / 2); row++) begin
        if (stq_lane1(bank, row) == word) begin
          stq_flip_lane1(bank, row);
          hits++;
        end
      end
    end
    if (hits != 1) fail($sformatf("store data word found %0d times in the buffer", hits));
    if (insns[id].status.exc) fail("store with a clean data beat reported an exception");

    @(negedge clk);
    commit          = '0;
    commit.valid    = 1'b1;
    commit.is_store = 1'b1;
    commit.rob_id   = rob_id_t'(id);
    aw_allowed += bursts_of[id];
    for (int b = 32; b < 64; b++) ref_mem[insns[id].base+longint'(b)] = insns[id].data[b];
    @(negedge clk);
    commit = '0;
    ras_expect[RasStbUe]++;
    insns[id].used = 1'b0;
    wait_idle();
    check_written();
  endtask

  // Poisoned store data completes with cause 19 at the lowest active
  // element in the poisoned word, and only the elements below it are
  // written
  task automatic test_store_poison();
    int id;
    int p;
    for (int n = 0; n < 24; n++) begin
      id = new_insn(1'b1, $urandom_range(3), 1 << $urandom_range(3), random_base(n), 1'(n % 2), 8);
      insns[id].poison_word = $urandom_range(8 * insns[id].nregs - 1);
      store_order.push_back(id);
      issue(id);
      wait_status(id);
      p = poison_elem(id);
      if (p >= 0 && (!insns[id].status.exc || insns[id].status.cause != CauseHwError
                     || int'(insns[id].status.exc_elem) != p)) begin
        fail($sformatf(
             "poisoned store %0d: expected cause 19 at %0d, got exc %0b cause %0d at %0d",
             id,
             p,
             insns[id].status.exc,
             insns[id].status.cause,
             insns[id].status.exc_elem
             ));
      end else if (p < 0 && insns[id].status.exc) begin
        fail($sformatf("store %0d with poison in no active element reported an exception", id));
      end
      commit_store_now(id);
      insns[id].used = 1'b0;
    end
    wait_idle();
    check_written();
  endtask

  // --------------------------------------------------------------------------
  // Load data errors
  // --------------------------------------------------------------------------

  // Load buffer rows sit in two banks of 32, row r in bank r % 2 at r / 2,
  // each seven 46-bit macro columns wide. Data bit i of word w is bit
  // 72 * w + i of the row.
  `define NCV_LDB_COLUMN(bank, column) \
      dut.u_rdeng.gen_bank[bank].u_ram.gen_bank[0].gen_column[column].gen_32x46.u_macro.mem

  localparam int unsigned LdbRowBits = 7 * 46;

  function automatic bit [LdbRowBits-1:0] ldb_row(int row);
    if (row % 2 == 0) begin
      return {`NCV_LDB_COLUMN(0, 6)[row/2], `NCV_LDB_COLUMN(0, 5)[row/2], `NCV_LDB_COLUMN(0, 4)[row/2],
              `NCV_LDB_COLUMN(0, 3)[row/2], `NCV_LDB_COLUMN(0, 2)[row/2], `NCV_LDB_COLUMN(0, 1)[row/2],
              `NCV_LDB_COLUMN(0, 0)[row/2]};
    end
    return {`NCV_LDB_COLUMN(1, 6)[row/2], `NCV_LDB_COLUMN(1, 5)[row/2], `NCV_LDB_COLUMN(1, 4)[row/2],
            `NCV_LDB_COLUMN(1, 3)[row/2], `NCV_LDB_COLUMN(1, 2)[row/2], `NCV_LDB_COLUMN(1, 1)[row/2],
            `NCV_LDB_COLUMN(1, 0)[row/2]};
  endfunction

  task automatic ldb_flip(int row, int index);
    bit [LdbRowBits-1:0] value;
    value        = ldb_row(row);
    value[index] = !value[index];
    if (row % 2 == 0) begin
      {`NCV_LDB_COLUMN(0, 6)[row/2], `NCV_LDB_COLUMN(0, 5)[row/2], `NCV_LDB_COLUMN(0, 4)[row/2],
       `NCV_LDB_COLUMN(0, 3)[row/2], `NCV_LDB_COLUMN(0, 2)[row/2], `NCV_LDB_COLUMN(0, 1)[row/2],
       `NCV_LDB_COLUMN(0, 0)[row/2]} = value;
    end else begin
      {`NCV_LDB_COLUMN(1, 6)[row/2], `NCV_LDB_COLUMN(1, 5)[row/2], `NCV_LDB_COLUMN(1, 4)[row/2],
       `NCV_LDB_COLUMN(1, 3)[row/2], `NCV_LDB_COLUMN(1, 2)[row/2], `NCV_LDB_COLUMN(1, 1)[row/2],
       `NCV_LDB_COLUMN(1, 0)[row/2]} = value;
    end
  endtask

  // Location of the last corrected load buffer error logged as first class
  int ldb_ce_loc;

  always @(posedge clk) begin
    for (int p = 0; p < NumRasMemPorts; p++) begin
      if (rst_n && ras_event[p].valid && ras_event[p].cls == RasLdbCe) begin
        ldb_ce_loc = int'(ras_event[p].loc);
      end
    end
  end

  // A single-bit flip in a load buffer row that waits for the read-out.
  // VRF writes are held off, so the load stops a few beats in with its
  // later rows filled. The unit-stride load starts 8 bytes into a block,
  // so the flipped row is first read as the upper row of the beat before
  // its own. The strided load (8-bit elements, stride 2) reads each word
  // for four elements. The error is corrected and counted once, and the
  // unit-stride one is logged at its row and word.
  task automatic test_load_buffer_error(bit strided);
    localparam longint unsigned Base = 64'h7e00_0000;
    int                   id;
    int                   word_index;
    int                   hits;
    int                   found_row;
    int unsigned          count_before;
    longint unsigned      block;
    bit              [63:0] word;

    for (longint unsigned a = Base; a < Base + 2048; a++) begin
      mem[a]     = 8'($urandom);
      ref_mem[a] = mem[a];
    end

    wr_ready_pct = 0;
    id           = new_insn(1'b0, strided ? 0 : $urandom_range(3), 8, strided ? Base : Base + 8, 1'b0, 0);
    insns[id].vl = 8 * 64 / (1 << insns[id].eew);
    if (strided) begin
      insns[id].strided = 1'b1;
      insns[id].stride  = 2;
      block             = (Base >> 5) + 21;
    end else begin
      block = (Base >> 5) + 10;
    end
    word_index = $urandom_range(3);
    for (int b = 0; b < 8; b++) word[8*b+:8] = mem[32*block+longint'(8*word_index)+longint'(b)];

    if (strided) issue_strided(id);
    else issue(id);

    // The row is flipped once its block is in the buffer
    hits = 0;
    for (int t = 0; t < 2000 && hits == 0; t++) begin
      @(posedge clk);
      for (int row = 0; row < int'(Rows); row++) begin
        if (ldb_row(row)[72*word_index+:64] == word) begin
          hits++;
          found_row = row;
        end
      end
    end
    if (hits != 1) fail($sformatf("load data word found %0d times in the buffer", hits));

    count_before = ras_count[RasLdbCe];
    @(negedge clk);
    ldb_flip(found_row, 72 * word_index + $urandom_range(63));
    wr_ready_pct = 80;
    wait_status(id);
    check_load(id);
    insns[id].used = 1'b0;
    ras_expect[RasLdbCe]++;
    if (ras_count[RasLdbCe] != count_before + 1) begin
      fail($sformatf("corrected load buffer error counted %0d times", ras_count[RasLdbCe] - count_before));
    end
    if (!strided && ldb_ce_loc != found_row * 4 + word_index) begin
      fail($sformatf("corrected load buffer error logged at %0h, expected row %0d word %0d",
                     ldb_ce_loc, found_row, word_index));
    end
  endtask

  // Two aligned loads, the second flipped in its first row. The last beat
  // of the first load has that row as its upper neighbour but never uses
  // it, so the error is counted once, by the second load.
  task automatic test_load_buffer_neighbour();
    localparam longint unsigned Base = 64'h7e00_1000;
    int                     first;
    int                     second;
    int                     word_index;
    int                     hits;
    int                     found_row;
    int unsigned            count_before;
    longint unsigned        block;
    bit              [63:0] word;

    for (longint unsigned a = Base; a < Base + 1024; a++) begin
      mem[a]     = 8'($urandom);
      ref_mem[a] = mem[a];
    end

    wr_ready_pct     = 0;
    first            = new_insn(1'b0, 3, 8, Base, 1'b0, 0);
    insns[first].vl  = 64;
    second           = new_insn(1'b0, 3, 8, Base + 512, 1'b0, 0);
    insns[second].vl = 64;
    block            = (Base + 512) >> 5;
    word_index       = $urandom_range(3);
    for (int b = 0; b < 8; b++) word[8*b+:8] = mem[32*block+longint'(8*word_index)+longint'(b)];
    issue(first);
    issue(second);

    hits = 0;
    for (int t = 0; t < 2000 && hits == 0; t++) begin
      @(posedge clk);
      for (int row = 0; row < int'(Rows); row++) begin
        if (ldb_row(row)[72*word_index+:64] == word) begin
          hits++;
          found_row = row;
        end
      end
    end
    if (hits != 1) fail($sformatf("load data word found %0d times in the buffer", hits));

    count_before = ras_count[RasLdbCe];
    @(negedge clk);
    ldb_flip(found_row, 72 * word_index + $urandom_range(63));
    wr_ready_pct = 80;
    wait_status(first);
    wait_status(second);
    check_load(first);
    check_load(second);
    insns[first].used  = 1'b0;
    insns[second].used = 1'b0;
    ras_expect[RasLdbCe]++;
    if (ras_count[RasLdbCe] != count_before + 1) begin
      fail($sformatf("corrected load buffer error counted %0d times",
                     ras_count[RasLdbCe] - count_before));
    end
  endtask

  // --------------------------------------------------------------------------
  // Read expiry
  // --------------------------------------------------------------------------

  // R beats taken in the last cycle before RREADY falls. Each reaches the
  // read IDs through the R entry register in the first cycle of the hold.
  int unsigned hold_edge_beats;
  bit          r_took_q;

  always @(posedge clk) begin
    if (rst_n && r_took_q && !axi_req.r_ready) hold_edge_beats++;
    r_took_q = rst_n && axi_rsp.r_valid && axi_req.r_ready;
  end

  // A load with lost reads, and younger loads whose beats stream across the
  // expiry. Even rounds lose the read of a random element. Odd rounds lose
  // a one-beat read and the four-beat read behind it, which expire at the
  // same epoch and are reported in consecutive cycles, the shorter first.
  // The younger loads start shortly before the second watchdog
  // epoch after the lost reads, so a beat is often taken just before RREADY
  // falls for the expiry report. The lost load faults at its lowest element
  // in a lost read, the younger loads complete, and the late responses free
  // the quarantined IDs.
  task automatic test_read_expiry(int rounds);
    int unsigned epoch_cycles;
    int unsigned quarantined_before;
    lost_release    = 800;
    latency         = 20;
    hold_edge_beats = 0;
    lost_reads      = 0;
    epoch_cycles    = 16 * int'(wdog_limit);
    wait_idle();
    quarantined_before = int'(quarantined);
    for (int round = 0; round < rounds; round++) begin
      automatic int victim;
      automatic int young[6];
      automatic int lost;
      automatic longint unsigned line;
      line = 64'h5800_0000 + longint'(round) * 64'h1000;
      if (round % 2 == 0) begin
        victim = new_insn(1'b0, $urandom_range(3), 1 << $urandom_range(2),
                          line + longint'($urandom_range(255)), 1'b0, 0);
        lost_block[elem_addr(victim, $urandom_range(insns[victim].vl - 1), 0)>>5] = 1'b1;
      end else begin
        victim = new_insn(1'b0, $urandom_range(3), 4, line + 96 + longint'($urandom_range(31)), 1'b0,
                          0);
        insns[victim].vl = 256 >> insns[victim].eew;
        lost_block[insns[victim].base>>5]     = 1'b1;
        lost_block[(insns[victim].base>>5)+1] = 1'b1;
      end
      for (int k = 0; k < 6; k++) begin
        young[k] = new_insn(1'b0, 3, 4, 64'h5c00_0000 + 64'h400 * (longint'(round) * 6 + longint'(k)),
                            1'b0, 0);
        insns[young[k]].vl = 32;
      end

      lost = int'(lost_reads);
      issue(victim);
      do @(posedge clk); while (!dut.u_wdog.epoch_o);
      repeat (epoch_cycles - 64 + $urandom_range(24)) @(posedge clk);
      foreach (young[k]) issue(young[k]);

      wait_status(victim);
      check_load(victim);
      if (!insns[victim].status.exc) fail($sformatf("load %0d did not fault", victim));
      foreach (young[k]) begin
        wait_status(young[k]);
        check_load(young[k]);
      end
      lost = int'(lost_reads) - lost;
      ras_expect[RasRdTimeout] += lost;
      if (int'(quarantined) != quarantined_before + lost) begin
        fail($sformatf("%0d IDs quarantined after the expiry, expected %0d", quarantined,
                       quarantined_before + lost));
      end

      while (late_q.size() != 0 || ar_q.size() != 0) @(posedge clk);
      repeat (8) @(posedge clk);
      ras_expect[RasLateRsp] += lost;
      if (int'(quarantined) != quarantined_before) begin
        fail($sformatf("%0d IDs quarantined after the late response, expected %0d", quarantined,
                       quarantined_before));
      end
      wait_idle();
      insns[victim].used = 1'b0;
      foreach (young[k]) insns[young[k]].used = 1'b0;
      lost_block.delete();
      err_block.delete();
    end
    if (lost_reads != rounds + rounds / 2) begin
      fail($sformatf("%0d reads lost in %0d rounds, expected %0d", lost_reads, rounds,
                     rounds + rounds / 2));
    end
    if (hold_edge_beats == 0) fail("no R beat reached the read IDs in the first cycle of a hold");
    latency = 40;
  endtask

  // --------------------------------------------------------------------------
  // Late responses across a unit-only reset
  // --------------------------------------------------------------------------

  // Two overlapping stores share an AWID, and both B responses and the R
  // beat of a load are held back until the IDs expire. With memory idle,
  // the first late B and the late R beat are offered from the cycle before
  // a unit-only reset and stay on the bus through it. No response may be
  // taken in reset, so the IDs stay quarantined, and each late response
  // taken after the reset is counted late and frees its ID. A store and a
  // load sent while the second B is still held must avoid its AWID, and the
  // load returns the stored bytes.
  task automatic test_reset_late_rsp(int unsigned reset_cycles);
    int              st[2];
    int              ld;
    int              st_new;
    int              ld_new;
    int unsigned     quar_before;
    int unsigned     late_before;
    int unsigned     unexp_before;
    int unsigned     start;
    longint unsigned base;
    base         = 64'h6400_0000;
    lost_release = 1_000_000;
    wait_idle();
    quar_before  = int'(quarantined);
    late_before  = ras_count[RasLateRsp];
    unexp_before = ras_count[RasUnexpRsp];

    // Lost responses
    hold_b = 1'b1;
    for (int k = 0; k < 2; k++) begin
      st[k]           = new_insn(1'b1, 3, 1, base + 64'(8 * k), 1'b0, 0);
      insns[st[k]].vl = 4;
      store_order.push_back(st[k]);
      issue(st[k]);
      wait_status(st[k]);
      commit_store_now(st[k]);
      insns[st[k]].used = 1'b0;
    end
    ld           = new_insn(1'b0, 3, 1, base + 64'h1000, 1'b0, 0);
    insns[ld].vl = 4;
    lost_block[(base+64'h1000)>>5] = 1'b1;
    issue(ld);
    wait_status(ld);
    check_load(ld);
    if (!insns[ld].status.exc) fail("load with a lost read did not fault");
    insns[ld].used = 1'b0;
    start = cycle;
    while (int'(quarantined) != quar_before + 2 || held_b_q.size() != 2) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%0d IDs quarantined and %0d B held, expected %0d and 2", quarantined,
                       held_b_q.size(), quar_before + 2));
        stop_at_hang();
      end
    end
    hold_b = 1'b0;
    ras_expect[RasWrTimeout]++;
    ras_expect[RasRdTimeout]++;
    wait_idle();

    // First late B and the late R beat offered, then the unit reset
    @(posedge clk);
    #1;
    held_b_release = 1;
    late_q[0].due  = cycle;
    @(negedge clk);
    #1;
    if (!axi_rsp.b_valid || !axi_rsp.r_valid) fail("late responses not offered before the reset");
    rst_n = 1'b0;
    repeat (reset_cycles) @(negedge clk);
    if (int'(quarantined) != quar_before + 2) begin
      fail($sformatf("%0d IDs quarantined at the end of the reset, expected %0d", quarantined,
                     quar_before + 2));
    end
    rst_n = 1'b1;

    // Both taken after the reset, and the write ID still owes one B
    start = cycle;
    while (ras_count[RasLateRsp] < late_before + 2 && cycle - start < 200) @(posedge clk);
    repeat (4) @(posedge clk);
    if (ras_count[RasLateRsp] != late_before + 2 || int'(quarantined) != quar_before + 1) begin
      fail($sformatf("after the reset %0d late responses and %0d IDs quarantined, expected 2 and %0d",
                     ras_count[RasLateRsp] - late_before, quarantined, quar_before + 1));
    end

    // A new store and a load of its bytes, with the second late B returned
    // after the store's AW
    st_new           = new_insn(1'b1, 3, 1, base + 64'h2000, 1'b0, 0);
    insns[st_new].vl = 4;
    store_order.push_back(st_new);
    issue(st_new);
    wait_status(st_new);
    start = aw_seen;
    commit_store_now(st_new);
    ld_new           = new_insn(1'b0, 3, 1, base + 64'h2000, 1'b0, 0);
    insns[ld_new].vl = 4;
    fork
      issue(ld_new);
      begin
        while (aw_seen == start) @(posedge clk);
        repeat (10) @(posedge clk);
        #1;
        held_b_release = 1;
      end
    join
    wait_status(ld_new);
    check_load(ld_new);
    insns[st_new].used = 1'b0;
    insns[ld_new].used = 1'b0;
    wait_idle();
    ras_expect[RasLateRsp] += 3;
    if (ras_count[RasLateRsp] != late_before + 3 || ras_count[RasUnexpRsp] != unexp_before
        || int'(quarantined) != quar_before) begin
      fail($sformatf("%0d late and %0d unexpected responses, %0d IDs quarantined, expected 3, 0, %0d",
                     ras_count[RasLateRsp] - late_before, ras_count[RasUnexpRsp] - unexp_before,
                     quarantined, quar_before));
    end
    check_memory(base, base + 64'h2040);
    lost_block.delete();
    err_block.delete();
    lost_release = 800;
  endtask

  // --------------------------------------------------------------------------
  // Addresses held past the watchdog
  // --------------------------------------------------------------------------

  // Cycles in which memory is idle while ARVALID or AWVALID waits, over a
  // hold of many watchdog epochs, as with a hung target
  task automatic count_idle_held(int unsigned hold, output int unsigned idle_cycles);
    idle_cycles = 0;
    repeat (hold) begin
      @(posedge clk);
      if (mem_idle) idle_cycles++;
      if (!axi_req.ar_valid && !axi_req.aw_valid) fail("address withdrawn while held");
    end
  endtask

  task automatic wait_late(int unsigned count);
    int unsigned start;
    start = cycle;
    while (ras_count[RasLateRsp] < count) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%0d late responses, expected %0d", ras_count[RasLateRsp], count));
        stop_at_hang();
      end
    end
  endtask

  task automatic wait_quarantined(int unsigned count);
    int unsigned start;
    start = cycle;
    while (int'(quarantined) != count) begin
      @(posedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("%0d IDs quarantined, expected %0d", quarantined, count));
        stop_at_hang();
      end
    end
  endtask

  // A load's AR is held until its read ID expires. The load faults at its
  // first element and the ID is quarantined, but the read is still owed,
  // so memory stays busy while ARVALID waits. Once the target takes the AR,
  // the late read frees the ID.
  task automatic test_ar_held_expiry();
    int          ld;
    int unsigned quar_before;
    int unsigned late_before;
    int unsigned unexp_before;
    int unsigned idle_cycles;
    wait_idle();
    quar_before  = int'(quarantined);
    late_before  = ras_count[RasLateRsp];
    unexp_before = ras_count[RasUnexpRsp];
    wdog_limit   = 16'd1;
    ar_block     = 1'b1;

    ld           = new_insn(1'b0, 3, 1, 64'h6800_0000, 1'b0, 0);
    insns[ld].vl = 8;
    err_block[insns[ld].base>>5]     = 1'b1;
    err_block[(insns[ld].base>>5)+1] = 1'b1;
    issue(ld);
    wait_status(ld);
    check_load(ld);
    if (!insns[ld].status.exc) fail("load with a held AR did not fault");
    insns[ld].used = 1'b0;
    err_block.delete();
    wait_quarantined(quar_before + 1);
    ras_expect[RasRdTimeout]++;

    count_idle_held(512, idle_cycles);
    if (idle_cycles != 0) fail($sformatf("memory idle in %0d cycles of a held AR", idle_cycles));

    ar_block = 1'b0;
    wait_late(late_before + 1);
    wait_idle();
    repeat (8) @(posedge clk);
    ras_expect[RasLateRsp]++;
    if (ras_count[RasLateRsp] != late_before + 1 || ras_count[RasUnexpRsp] != unexp_before
        || int'(quarantined) != quar_before) begin
      fail($sformatf("%0d late and %0d unexpected responses, %0d IDs quarantined, expected 1, 0, %0d",
                     ras_count[RasLateRsp] - late_before, ras_count[RasUnexpRsp] - unexp_before,
                     quarantined, quar_before));
    end
    wdog_limit = 16'd8;
  endtask

  // The target takes a committed store's W beats and holds its AW. A short
  // hold ends before the write ID can expire. A long hold outlasts the
  // expiry, the ID is quarantined, and memory stays busy while AWVALID
  // waits. Once the target takes the AW, it pairs the early W beats with
  // it, and the late B frees the ID.
  task automatic test_aw_held_expiry();
    int              st[2];
    int unsigned     quar_before;
    int unsigned     late_before;
    int unsigned     unexp_before;
    int unsigned     idle_cycles;
    int unsigned     start;
    longint unsigned base;
    base = 64'h6a00_0000;
    wait_idle();
    quar_before  = int'(quarantined);
    late_before  = ras_count[RasLateRsp];
    unexp_before = ras_count[RasUnexpRsp];
    w_early      = 1'b1;

    for (int k = 0; k < 2; k++) begin
      wdog_limit      = (k == 0) ? 16'd8 : 16'd1;
      aw_block        = 1'b1;
      st[k]           = new_insn(1'b1, 3, 1, base + 64'h1000 * longint'(k), 1'b0, 0);
      insns[st[k]].vl = 8;
      store_order.push_back(st[k]);
      issue(st[k]);
      wait_status(st[k]);
      if (insns[st[k]].status.exc) fail($sformatf("store %0d unexpected exception", st[k]));
      commit_store_now(st[k]);
      insns[st[k]].used = 1'b0;

      start = cycle;
      while (w_early_q.size() != 2) begin
        @(posedge clk);
        if (cycle - start > 2000) begin
          fail($sformatf("%0d W beats taken ahead of a held AW, expected 2", w_early_q.size()));
          stop_at_hang();
        end
      end
      if (k == 1) begin
        wait_quarantined(quar_before + 1);
        ras_expect[RasWrTimeout]++;
      end

      count_idle_held((k == 0) ? 40 : 512, idle_cycles);
      if (idle_cycles != 0) fail($sformatf("memory idle in %0d cycles of a held AW", idle_cycles));

      aw_block = 1'b0;
      if (k == 1) wait_late(late_before + 1);
      wait_idle();
      repeat (8) @(posedge clk);
    end

    ras_expect[RasLateRsp]++;
    if (ras_count[RasLateRsp] != late_before + 1 || ras_count[RasUnexpRsp] != unexp_before
        || int'(quarantined) != quar_before) begin
      fail($sformatf("%0d late and %0d unexpected responses, %0d IDs quarantined, expected 1, 0, %0d",
                     ras_count[RasLateRsp] - late_before, ras_count[RasUnexpRsp] - unexp_before,
                     quarantined, quar_before));
    end
    check_memory(base, base + 64'h1040);
    w_early    = 1'b0;
    wdog_limit = 16'd8;
  endtask

  // --------------------------------------------------------------------------
  // Expiry of a partly delivered read
  // --------------------------------------------------------------------------

  // vle64.v at LMUL 2 and vl 16 with elements 8 to 15 masked off, one
  // four-beat read whose last two beats hold no active element. Memory
  // delivers beats 0 and 1 and pauses the rest past the expiry. Four
  // unit-stride loads behind it take the other 60 rows, and a two-beat
  // vle64.v then takes the two rows the first load has freed. Its read
  // answers between the first read's expiry and its own, so it must
  // complete with its own bytes and no fault, and the first load completes
  // without a fault because its expired beats hold only inactive elements.
  task automatic test_expiry_reused_rows();
    int unsigned     epoch_cycles;
    int unsigned     epoch_seen;
    int unsigned     quarantined_before;
    int unsigned     timeouts_before;
    int unsigned     latency_before;
    int              first_row;
    int              masked_load;
    int              filler      [4];
    int              young;
    longint unsigned base;
    latency_before = latency;
    latency        = 20;
    wdog_limit     = 16'd16;
    epoch_cycles   = 16 * int'(wdog_limit);
    base           = 64'h5e00_0000;
    wait_idle();
    quarantined_before = int'(quarantined);
    timeouts_before    = ras_count[RasRdTimeout];

    masked_load = new_insn(1'b0, 3, 2, base, 1'b1, 0);
    insns[masked_load].vl     = 16;
    insns[masked_load].vstart = 0;
    insns[masked_load].mask   = '0;
    for (int e = 0; e < 8; e++) insns[masked_load].mask[e] = 1'b1;
    for (int k = 0; k < 4; k++) begin
      filler[k] = new_insn(1'b0, 3, 8, base + 64'h1_0000 + 64'h1000 * longint'(k), 1'b0, 0);
      insns[filler[k]].vl     = (k == 3) ? 48 : 64;
      insns[filler[k]].vstart = 0;
    end
    young = new_insn(1'b0, 3, 1, base + 64'h2_0000, 1'b0, 0);
    insns[young].vl     = 8;
    insns[young].vstart = 0;

    // Undelivered beats of the expired read
    split_block[base>>5] = 2;
    split_release        = 4 * epoch_cycles;
    err_block[(base>>5)+2] = 1'b1;
    err_block[(base>>5)+3] = 1'b1;

    // The first read starts just after an epoch and expires two epochs on.
    // The younger loads start after the next epoch, so the young read
    // expires one epoch after the first.
    do @(posedge clk); while (!dut.u_wdog.epoch_o);
    repeat (8) @(posedge clk);
    first_row = int'(lsu_rsp.row_tail);
    issue(masked_load);
    do @(posedge clk); while (!dut.u_wdog.epoch_o);
    epoch_seen = cycle;
    foreach (filler[k]) issue(filler[k]);
    @(negedge clk);
    if (int'(lsu_rsp.row_tail) != first_row) begin
      fail($sformatf("row tail %0d after the fillers, expected %0d", lsu_rsp.row_tail, first_row));
    end
    if (cycle + 32 > epoch_seen + epoch_cycles) fail("younger loads not issued within one epoch");
    late_block[insns[young].base>>5] = epoch_seen + epoch_cycles * 3 / 2 - cycle;
    issue(young);

    wait_status(masked_load);
    check_load(masked_load);
    foreach (filler[k]) begin
      wait_status(filler[k]);
      check_load(filler[k]);
    end
    wait_status(young);
    if (insns[young].status.exc) begin
      fail($sformatf("load %0d faulted at element %0d, its read answered before its expiry", young,
                     insns[young].status.exc_elem));
    end
    check_load(young);
    if (ras_count[RasRdTimeout] != timeouts_before + 1) begin
      fail($sformatf("%0d read expiries, expected 1", ras_count[RasRdTimeout] - timeouts_before));
    end
    ras_expect[RasRdTimeout]++;
    ras_expect[RasLateRsp]++;

    while (late_q.size() != 0 || ar_q.size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    if (int'(quarantined) != quarantined_before) begin
      fail($sformatf("%0d IDs quarantined after the late response, expected %0d", quarantined,
                     quarantined_before));
    end
    wait_idle();

    insns[masked_load].used = 1'b0;
    insns[young].used       = 1'b0;
    foreach (filler[k]) insns[filler[k]].used = 1'b0;
    split_block.delete();
    late_block.delete();
    err_block.delete();
    latency    = latency_before;
    wdog_limit = 16'd8;
  endtask

  initial begin
    automatic int unsigned cycles;
    rst_n        = 1'b0;
    axi_rst_n    = 1'b0;
    lsu_valid    = 1'b0;
    lsu_xfer     = '0;
    alloc_valid  = 1'b0;
    alloc_count  = '0;
    commit       = '0;
    flush        = '0;
    stored0      = '1;
    stored1      = '1;
    wdog_limit   = 16'd8;
    latency      = 20;
    wr_ready_pct = 80;
    aw_ready_pct = 100;
    axi_rsp      = '0;
    for (int p = 0; p < NumPhysRegs; p++) begin
      for (int b = 0; b < 64; b++) vrf_model[p][8*b+:8] = 8'($urandom);
    end
    $display("CONFIG rob_entries=%0d read_ids=%0d write_ids=%0d load_beats=%0d store_beats=%0d",
             Cfg.rob_entries, Cfg.read_ids, Cfg.write_ids, Cfg.load_beats, Cfg.store_beats);
    repeat (4) @(posedge clk);
    #1;
    rst_n     = 1'b1;
    axi_rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_loads(200, 1'b0);
    $display("RESULT loads_unmasked errors=%0d", errors);
    test_loads(200, 1'b1);
    $display("RESULT loads_masked errors=%0d", errors);
    test_stores(100, 1'b0);
    $display("RESULT stores_unmasked errors=%0d", errors);
    test_stores(100, 1'b1);
    $display("RESULT stores_masked errors=%0d", errors);
    test_stores_aw_stall();
    $display("RESULT stores_aw_stall errors=%0d", errors);
    test_job_wait();
    $display("RESULT job_wait errors=%0d", errors);
    test_load_faults();
    $display("RESULT load_faults errors=%0d", errors);
    test_store_faults();
    $display("RESULT store_faults errors=%0d", errors);
    test_store_load_order();
    $display("RESULT store_load_order errors=%0d", errors);
    test_store_load_order_wrap();
    $display("RESULT store_load_order_wrap errors=%0d", errors);
    test_store_load_apart();
    $display("RESULT store_load_apart errors=%0d", errors);
    test_flush();
    $display("RESULT flush errors=%0d", errors);
    test_lost_b();
    $display("RESULT lost_b errors=%0d", errors);
    ras_expect[RasWrTimeout]++;
    test_many_loads();
    $display("RESULT many_loads reads=%0d errors=%0d", reads_max, errors);
    test_one_load_all_ids();
    $display("RESULT one_load_all_ids reads=%0d errors=%0d", reads_max, errors);
    test_masked_in_flight();
    $display("RESULT masked_in_flight errors=%0d", errors);
    test_error_flush();
    $display("RESULT error_flush errors=%0d", errors);
    test_store_buffer_error();
    $display("RESULT store_buffer_error errors=%0d", errors);
    test_store_poison();
    $display("RESULT store_poison errors=%0d", errors);
    test_load_buffer_error(1'b0);
    test_load_buffer_error(1'b1);
    $display("RESULT load_buffer_error errors=%0d", errors);

    test_store_flush_accounting(60);
    $display("RESULT store_flush_accounting errors=%0d", errors);

    test_strided_loads(150, 1'b0);
    $display("RESULT strided_loads_unmasked errors=%0d", errors);
    test_strided_loads(150, 1'b1);
    $display("RESULT strided_loads_masked errors=%0d", errors);
    test_strided_stores(80, 1'b0);
    $display("RESULT strided_stores_unmasked errors=%0d", errors);
    test_strided_stores(80, 1'b1);
    $display("RESULT strided_stores_masked errors=%0d", errors);
    test_strided_faults();
    $display("RESULT strided_faults errors=%0d", errors);
    test_strided_flush();
    $display("RESULT strided_flush errors=%0d", errors);
    test_walk_stores(60, 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    $display("RESULT scatter_ordered errors=%0d", errors);
    test_walk_stores(60, 2, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    $display("RESULT scatter_unordered_masked errors=%0d", errors);
    test_walk_stores(40, 2, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    $display("RESULT scatter_repeated errors=%0d", errors);
    test_walk_stores(30, 2, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1);
    $display("RESULT scatter_faults errors=%0d", errors);
    test_walk_stores(60, 0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    $display("RESULT segment_unit_stores errors=%0d", errors);
    test_walk_stores(60, 1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    $display("RESULT segment_strided_stores errors=%0d", errors);
    test_walk_stores(60, 2, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    $display("RESULT segment_indexed_stores errors=%0d", errors);
    test_walk_stores(20, 2, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0);
    $display("RESULT segment_indexed_repeated errors=%0d", errors);
    test_walk_stores(30, 0, 1'b1, 1'b1, 1'b0, 1'b0, 1'b1);
    test_walk_stores(30, 1, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1);
    $display("RESULT segment_faults errors=%0d", errors);
    test_segment_poison();
    $display("RESULT segment_poison errors=%0d", errors);
    test_gathers(150, 1'b0, 1'b0);
    $display("RESULT gathers_ordered errors=%0d", errors);
    test_gathers(150, 1'b1, 1'b1);
    $display("RESULT gathers_unordered_masked errors=%0d", errors);
    test_gather_faults();
    $display("RESULT gather_faults errors=%0d", errors);
    test_gather_pair();
    $display("RESULT gather_pair errors=%0d", errors);
    test_segment_loads(90, 1'b0, 1'b0);
    $display("RESULT segment_loads errors=%0d", errors);
    test_segment_loads(90, 1'b1, 1'b0);
    $display("RESULT segment_loads_masked errors=%0d", errors);
    test_segment_loads(60, 1'b1, 1'b1);
    $display("RESULT segment_load_faults errors=%0d", errors);
    test_segment_skip_rows();
    $display("RESULT segment_skip_rows errors=%0d", errors);
    test_segment_gather_rows();
    $display("RESULT segment_gather_rows errors=%0d", errors);
    test_row_return_masked(1'b0);
    test_row_return_masked(1'b1);
    $display("RESULT row_return_masked errors=%0d", errors);
    test_row_return_fault(1'b0);
    test_row_return_fault(1'b1);
    $display("RESULT row_return_fault errors=%0d", errors);
    test_skip_ring_lap(1);
    test_skip_ring_lap(2);
    $display("RESULT skip_ring_lap errors=%0d", errors);
    test_old_wait(96);
    $display("RESULT old_wait errors=%0d", errors);
    test_old_flush(24);
    $display("RESULT old_flush errors=%0d", errors);
    test_flush_ring_wrap(32);
    $display("RESULT flush_ring_wrap errors=%0d", errors);

    latency      = 40;
    wr_ready_pct = 100;
    test_load_stream(32, 3, 8, cycles);
    $display("RESULT vle64_m8_stream beats=512 cycles=%0d errors=%0d", cycles, errors);
    test_strided_stream(16, cycles);
    $display("RESULT vlse64_m8_stream elements=1024 cycles=%0d errors=%0d", cycles, errors);
    test_gather_stream(16, cycles);
    $display("RESULT vluxei64_m8_stream elements=1024 cycles=%0d errors=%0d", cycles, errors);
    test_old_chain(16, cycles);
    $display("RESULT vluxei64_m8_chain elements=1024 cycles=%0d errors=%0d", cycles, errors);
    test_load_buffer_neighbour();
    $display("RESULT load_buffer_neighbour errors=%0d", errors);
    test_read_expiry(16);
    $display("RESULT read_expiry lost_reads=%0d hold_edge_beats=%0d errors=%0d", lost_reads,
             hold_edge_beats, errors);
    test_reset_late_rsp(5);
    $display("RESULT reset_late_rsp errors=%0d", errors);
    test_ar_held_expiry();
    $display("RESULT ar_held_expiry errors=%0d", errors);
    test_aw_held_expiry();
    $display("RESULT aw_held_expiry errors=%0d", errors);
    test_expiry_reused_rows();
    $display("RESULT expiry_reused_rows errors=%0d", errors);

    for (int c = 0; c < NumRasClasses; c++) begin
      if (ras_count[c] != ras_expect[c]) begin
        fail($sformatf("%0d RAS events of class %0d, expected %0d", ras_count[c], c, ras_expect[c]));
      end
    end
    $display("RESULT ras errors=%0d", errors);

    if (errors == 0) begin
      $display("PASS ncv_mem");
    end else begin
      $display("FAIL ncv_mem errors=%0d", errors);
    end
    $finish;
  end

  // Run watchdog
  // The whole run takes about 200,000 cycles. A hang in a wait without its
  // own bound is stopped at ten times that, well before the mutation run's
  // wall-clock limit.
  initial begin
    wait (cycle >= 2_000_000);
    $display("FAIL ncv_mem watchdog at cycle %0d", cycle);
    stop_at_hang();
  end

endmodule
