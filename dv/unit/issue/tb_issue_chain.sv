// ============================================================================
// tb_issue_chain.sv
// Chained consumers behind a held load keep the FPU free
// ============================================================================

// Program in ROB order: L0 vle64 v5 (data at cycle 400), O vfadd.vv v4,v5,v5,
// S vse64 v20, L vle64 v8 m8 whose beats 12..15 are held behind S,
// C1 vadd.vv v16,v8,v8 m8, C2 vfadd.vv v24,v16,v16 m8. S commits only after O
// completes, so O must get the FPU sequencer although C2 woke earlier.
module tb_issue_chain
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

  logic clk = 0, rst_n = 0;
  always #5 clk = ~clk;

  logic issue_valid;
  logic [NumQueues-1:0] queue_ready;
  ruop_t issue_uop;
  logic [NumPhysRegs-1:0] preg_alloc;
  vrf_wb_t [NumBanks-1:0] vrf_wb;
  flush_t flush;
  logic [NumIssueRdPorts-1:0] rd_valid, rd_gnt, rd_rsp_valid;
  vrf_rd_req_t [NumIssueRdPorts-1:0] rd_req;
  vrf_rd_rsp_t [NumIssueRdPorts-1:0] rd_rsp;
  logic alu_v, mul_v, fpu_v;
  opnd_beat_t alu_b, mul_b, fpu_b;
  logic perm_valid, agu_valid, store_valid;
  ruop_t perm_uop, agu_uop;
  store_beat_t store_beat;
  logic [NumQueues-1:0] select_valid;
  rob_id_t [NumQueues-1:0] select_rob_id;

  ncv_issue #(
      .Cfg(IssueCfg)
  ) u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .issue_valid_i(issue_valid),
      .queue_ready_o(queue_ready),
      .issue_uop_i(issue_uop),
      .preg_alloc_i(preg_alloc),
      .vrf_wb_i(vrf_wb),
      .flush_i(flush),
      .vrf_rd_valid_o(rd_valid),
      .vrf_rd_req_o(rd_req),
      .vrf_rd_gnt_i(rd_gnt),
      .vrf_rd_rsp_valid_i(rd_rsp_valid),
      .vrf_rd_rsp_i(rd_rsp),
      .alu_beat_valid_o(alu_v),
      .alu_beat_ready_i(1'b1),
      .alu_beat_o(alu_b),
      .mul_beat_valid_o(mul_v),
      .mul_beat_ready_i(1'b1),
      .mul_beat_o(mul_b),
      .fpu_beat_valid_o(fpu_v),
      .fpu_beat_ready_i(1'b1),
      .fpu_beat_o(fpu_b),
      .perm_valid_o(perm_valid),
      .perm_ready_i(1'b1),
      .perm_uop_o(perm_uop),
      .agu_valid_o(agu_valid),
      .agu_ready_i(1'b1),
      .agu_uop_o(agu_uop),
      .store_beat_valid_o(store_valid),
      .store_beat_ready_i(1'b1),
      .store_beat_o(store_beat),
      .select_valid_o(select_valid),
      .select_rob_id_o(select_rob_id)
  );

  // VRF reads: granted at once, answered two cycles later
  assign rd_gnt = rd_valid;
  logic [NumIssueRdPorts-1:0] gnt_d1, gnt_d2;
  always_ff @(posedge clk) begin
    gnt_d1 <= rd_gnt;
    gnt_d2 <= gnt_d1;
  end
  assign rd_rsp_valid = gnt_d2;
  assign rd_rsp = '0;

  // Write-back events
  typedef struct {
    int preg;
    int beat;
    int rob;
    int last;
    longint due;
  } wb_ev_t;
  wb_ev_t evq[$];
  longint cycle = 0;

  always_comb begin
    vrf_wb = '0;
    foreach (evq[i]) begin
      if (evq[i].due == cycle) begin
        int bank;
        bank = ((evq[i].preg & 1) << 1) | evq[i].beat;
        vrf_wb[bank].valid = 1'b1;
        vrf_wb[bank].preg = preg_t'(evq[i].preg);
        vrf_wb[bank].beat = evq[i].beat[0];
        vrf_wb[bank].rob_id = rob_id_t'(evq[i].rob);
        vrf_wb[bank].last = evq[i].last[0];
      end
    end
  end

  function automatic void sched(int preg, int beat, int rob, int last, longint due);
    wb_ev_t e;
    // one broadcast per bank per cycle
    forever begin
      bit clash = 0;
      foreach (evq[i])
      if (evq[i].due == due && (evq[i].preg & 1) == (preg & 1) && evq[i].beat == beat) clash = 1;
      if (!clash) break;
      due++;
    end
    e.preg = preg;
    e.beat = beat;
    e.rob  = rob;
    e.last = last;
    e.due  = due;
    evq.push_back(e);
  endfunction

  // ALU and FPU pipes: result beat g written 4 cycles after operand group g
  always_ff @(posedge clk) begin
    if (rst_n && alu_v)
      sched(alu_b.ctrl.vd_preg[alu_b.egrp>>1], alu_b.egrp & 1, alu_b.ctrl.rob_id, alu_b.last,
            cycle + 4);
    if (rst_n && fpu_v) begin
      if (fpu_b.ctrl.rob_id == rob_id_t'(1)) older_fpu_beats++;
      sched(fpu_b.ctrl.vd_preg[fpu_b.egrp>>1], fpu_b.egrp & 1, fpu_b.ctrl.rob_id, fpu_b.last,
            cycle + 4);
    end
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  // The older FP add must reach the FPU pipe once its load data is in
  int older_fpu_beats = 0;

  function automatic vopnd_t opnd(int base, eew_e eew, int emul);
    vopnd_t o;
    o = '0;
    o.valid = 1;
    o.base = areg_t'(base);
    o.eew = eew;
    o.emul = 3'(emul);
    return o;
  endfunction

  function automatic ruop_t mk(int rob, fu_e fu, int vd, int vs1, int vs2, int emul,
                               int vd_first_preg, int vs1_first, int vs2_first);
    ruop_t r;
    int n;
    r = '0;
    n = 1 << emul;
    r.rob_id = rob_id_t'(rob);
    r.uop.fu = fu;
    r.uop.sew = Ew64;
    r.uop.lmul = 3'(emul);
    r.uop.vl = vl_t'(8 * n);
    if (vd >= 0) begin
      r.uop.vd = opnd(vd, Ew64, emul);
      r.uop.vd_write = (fu != FuStore);
    end
    if (vs1 >= 0) r.uop.vs1 = opnd(vs1, Ew64, emul);
    if (vs2 >= 0) r.uop.vs2 = opnd(vs2, Ew64, emul);
    for (int i = 0; i < 8; i++) begin
      r.vd_preg[i]     = preg_t'(vd_first_preg + i);
      r.vd_old_preg[i] = preg_t'((vd + i) & 31);
      r.vs1_preg[i]    = preg_t'(vs1_first + i);
      r.vs2_preg[i]    = preg_t'(vs2_first + i);
    end
    if (fu == FuStore) r.uop.vd_read = 1;
    return r;
  endfunction

  task automatic rename(ruop_t r);
    issue_uop   = r;
    issue_valid = 1;
    preg_alloc  = '0;
    if (r.uop.vd_write) for (int i = 0; i < (1 << r.uop.vd.emul); i++) preg_alloc[r.vd_preg[i]] = 1;
    @(posedge clk);
    #1;
    issue_valid = 0;
    preg_alloc  = '0;
  endtask

  initial begin
    issue_valid = 0;
    preg_alloc  = '0;
    flush       = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1;
    @(posedge clk);
    #1;
    rename(mk(0, FuLoad, 5, -1, -1, 0, 32, 0, 0));  // L0 -> p32
    rename(mk(1, FuFpu, 4, 5, 5, 0, 34, 32, 32));  // O  -> p34
    rename(mk(2, FuStore, 20, -1, -1, 0, 0, 0, 0));  // S  data p20
    rename(mk(3, FuLoad, 8, -1, -1, 3, 40, 0, 0));  // L  -> p40..p47
    rename(mk(4, FuAlu, 16, 8, 8, 3, 48, 40, 40));  // C1 -> p48..p55
    rename(mk(5, FuFpu, 24, 16, 16, 3, 56, 48, 48));  // C2 -> p56..p63
    // L: bursts 0..2 (beats 0..11) return at cycle 60
    for (int b = 0; b < 12; b++) sched(40 + b / 2, b & 1, 3, 0, 60 + b);
    // L0: slow response
    sched(32, 0, 0, 0, 400);
    sched(32, 1, 0, 1, 401);
    repeat (1200) @(posedge clk);
    if (older_fpu_beats != 2) begin
      $fatal(1, "tb_issue_chain: older FP add got %0d of 2 operand beats", older_fpu_beats);
    end
    $display("tb_issue_chain PASSED");
    $finish;
  end
endmodule
