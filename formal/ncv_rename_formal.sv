// ============================================================================
// ncv_rename_formal.sv
// Reduced rename with a bare ROB for register proofs
// ============================================================================

module ncv_rename_formal
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                     uop_valid_i,
    input fu_e                      uop_fu_i,
    input logic                     uop_illegal_i,
    input logic                     uop_no_exec_i,
    input logic                     uop_vd_write_i,
    input areg_t                    uop_vs1_base_i,
    input areg_t                    uop_vs2_base_i,
    input areg_t                    uop_vd_base_i,
    input logic     [          2:0] uop_vd_emul_i,
    input logic     [          2:0] uop_nf_i,
    input tag_set_t                 uop_tags_i,
    input logic     [NumQueues-1:0] queue_ready_i,

    input logic commit_i,
    input logic commit_trap_i,
    input logic kill_valid_i,
    input logic kill_all_i,
    input tag_t kill_tag_i,
    input logic resolve_valid_i,
    input tag_t resolve_tag_i
);

  // Four architectural and eight physical registers and two checkpoints,
  // so every list wraps within a few commits
  localparam ncv_cfg_t FormalCfg = '{
      vlen: NcvCfg.vlen,
      elen: NcvCfg.elen,
      lanes: NcvCfg.lanes,
      xlen: NcvCfg.xlen,
      arch_regs: 4,
      phys_regs: 8,
      rob_entries: NcvCfg.rob_entries,
      checkpoints: 2,
      issue_queues: NcvCfg.issue_queues,
      queue_entries: NcvCfg.queue_entries,
      read_ids: NcvCfg.read_ids,
      write_ids: NcvCfg.write_ids,
      tlb_entries: NcvCfg.tlb_entries,
      tlb_misses: NcvCfg.tlb_misses,
      load_beats: NcvCfg.load_beats,
      store_beats: NcvCfg.store_beats,
      store_addr_entries: NcvCfg.store_addr_entries,
      paddr_width: NcvCfg.paddr_width,
      vaddr_width: NcvCfg.vaddr_width,
      axi_data_width: NcvCfg.axi_data_width
  };

  // Fields that renaming never looks at are held at zero
  uop_t uop;

  always_comb begin
    uop          = '0;
    uop.fu       = uop_fu_i;
    uop.illegal  = uop_illegal_i;
    uop.no_exec  = uop_no_exec_i;
    uop.vd_write = uop_vd_write_i;
    uop.vs1.base = uop_vs1_base_i;
    uop.vs2.base = uop_vs2_base_i;
    uop.vd.base  = uop_vd_base_i;
    uop.vd.emul  = uop_vd_emul_i;
    uop.mem.nf   = uop_nf_i;
    uop.tags     = uop_tags_i;
  end

  logic                            uop_ready;
  logic                            rob_alloc_valid;
  logic                            rob_alloc_ready;
  rob_alloc_t                      rob_alloc;
  rob_id_t                         rob_tail_id;
  logic                            issue_valid;
  ruop_t                           issue_uop;
  logic       [   NumPhysRegs-1:0] preg_alloc;
  tag_set_t                        ckpt_valid;
  rob_id_t    [NumCheckpoints-1:0] ckpt_rob_id;
  commit_t                         commit_q;

  ncv_rename #(
      .Cfg(FormalCfg)
  ) u_rename (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_valid_i      (uop_valid_i),
      .uop_ready_o      (uop_ready),
      .uop_i            (uop),
      .rob_alloc_valid_o(rob_alloc_valid),
      .rob_alloc_ready_i(rob_alloc_ready),
      .rob_alloc_o      (rob_alloc),
      .rob_tail_id_i    (rob_tail_id),
      .issue_valid_o    (issue_valid),
      .queue_ready_i    (queue_ready_i),
      .issue_uop_o      (issue_uop),
      .preg_alloc_o     (preg_alloc),
      .kill_valid_i     (kill_valid_i),
      .kill_all_i       (kill_all_i),
      .kill_tag_i       (kill_tag_i),
      .resolve_valid_i  (resolve_valid_i),
      .resolve_tag_i    (resolve_tag_i),
      .ckpt_valid_o     (ckpt_valid),
      .ckpt_rob_id_o    (ckpt_rob_id),
      .commit_i         (commit_q)
  );

  // --------------------------------------------------------------------------
  // Bare ROB
  // --------------------------------------------------------------------------

  // Allocation, commit and discard follow ncv_rob, without reporting. The
  // host may commit any entry it holds, and a trap commit discards the
  // younger ones, so commits reach rename two cycles after allocation.
  localparam int unsigned Entries = 4;

  typedef logic [1:0] slot_t;

  rob_alloc_t [Entries-1:0] entry_q;
  rob_id_t                  head_q;
  rob_id_t                  tail_q;
  rob_id_t                  head_next;
  rob_id_t                  count;
  rob_id_t                  kill_id;
  logic                     kill_live;
  logic                     discard_all;

  assign count           = tail_q - head_q;
  assign rob_alloc_ready = count < rob_id_t'(Entries);
  assign rob_tail_id     = tail_q;
  assign head_next       = commit_i ? head_q + rob_id_t'(1) : head_q;
  assign kill_id         = ckpt_rob_id[kill_tag_i];
  assign kill_live       = rob_id_t'(kill_id - head_next) < rob_id_t'(tail_q - head_next);
  assign discard_all     = (commit_i && commit_trap_i) || (kill_valid_i && kill_all_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      tail_q   <= '0;
      commit_q <= '0;
    end else begin
      head_q <= head_next;
      if (discard_all) begin
        tail_q <= head_next;
      end else if (kill_valid_i && ckpt_valid[kill_tag_i] && kill_live) begin
        tail_q <= kill_id;
      end else if (rob_alloc_valid) begin
        tail_q <= tail_q + rob_id_t'(1);
      end

      commit_q          <= '0;
      commit_q.valid    <= commit_i;
      commit_q.rob_id   <= head_q;
      commit_q.flush    <= commit_trap_i;
      commit_q.vd_base  <= entry_q[slot_t'(head_q)].vd_base;
      commit_q.vd_nregs <= entry_q[slot_t'(head_q)].vd_nregs;
      commit_q.vd_new   <= entry_q[slot_t'(head_q)].vd_new;
      commit_q.vd_old   <= entry_q[slot_t'(head_q)].vd_old;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rob_alloc_valid) begin
      entry_q[slot_t'(tail_q)] <= rob_alloc;
    end
  end

  // Host rules: commit only what the ROB holds, never a checkpoint opener
  logic commit_opener;

  always_comb begin
    commit_opener = 1'b0;
    for (int ckpt = 0; ckpt < NumCheckpoints; ckpt++) begin
      if (ckpt_valid[ckpt] && ckpt_rob_id[ckpt] == head_q) begin
        commit_opener = 1'b1;
      end
    end
  end

  assume property (@(posedge clk_i) !commit_i || (count != '0 && !commit_opener));

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Tags within the reduced checkpoint count, groups within the reduced
  // register file
  assume property (@(posedge clk_i) kill_tag_i < tag_t'(FormalCfg.checkpoints));
  assume property (@(posedge clk_i) resolve_tag_i < tag_t'(FormalCfg.checkpoints));
  assume property (@(posedge clk_i) uop_vd_nregs(uop) <= 4'(FormalCfg.arch_regs));

endmodule
