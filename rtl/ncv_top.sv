// ============================================================================
// ncv_top.sv
// nanchang-vpu vector unit top level
// ============================================================================

module ncv_top
  import ncv_pkg::*;
#(
  parameter ncv_cfg_t Cfg            = NcvCfg,
  parameter type      dispatch_req_t = ncv_dispatch_req_t,
  parameter type      cmpl_t         = ncv_cmpl_t,
  parameter type      mmu_req_t      = ncv_mmu_req_t,
  parameter type      mmu_rsp_t      = ncv_mmu_rsp_t,
  parameter type      axi_req_t      = ncv_axi_req_t,
  parameter type      axi_rsp_t      = ncv_axi_rsp_t,
  parameter type      apb_req_t      = ncv_apb_req_t,
  parameter type      apb_rsp_t      = ncv_apb_rsp_t
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          axi_rst_ni,

  // Dispatch
  input  logic          dispatch_valid_i,
  output logic          dispatch_ready_o,
  input  dispatch_req_t dispatch_req_i,

  // Commit, kill and resolve
  input  logic          commit_i,
  input  logic          kill_valid_i,
  input  logic          kill_all_i,
  input  tag_t          kill_tag_i,
  input  logic          resolve_valid_i,
  input  tag_t          resolve_tag_i,

  // Completion
  output logic          cmpl_valid_o,
  input  logic          cmpl_ready_i,
  output cmpl_t         cmpl_o,

  // MMU
  output logic          mmu_req_valid_o,
  input  logic          mmu_req_ready_i,
  output mmu_req_t      mmu_req_o,
  input  logic          mmu_rsp_valid_i,
  input  mmu_rsp_t      mmu_rsp_i,
  input  logic          tlb_flush_i,

  // AXI4 master
  output axi_req_t      axi_req_o,
  input  axi_rsp_t      axi_rsp_i,

  // APB slave
  input  apb_req_t      apb_req_i,
  output apb_rsp_t      apb_rsp_o,

  // Status
  output logic          ras_irq_o,
  output logic          mem_idle_o
);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------

  logic rst_n;
  logic axi_rst_n;

  ncv_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  ncv_rst_sync u_axi_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (axi_rst_ni),
    .rst_no (axi_rst_n)
  );

  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------

  // Front end
  logic                                 vrf_init_done;
  tag_set_t                             ckpt_valid;
  rob_id_t [NumCheckpoints-1:0]         ckpt_rob_id;
  logic                                 dispatch_ready;
  logic                                 uop_valid;
  logic                                 uop_ready;
  uop_t                                 uop;
  logic                                 rob_alloc_valid;
  logic                                 rob_alloc_ready;
  rob_alloc_t                           rob_alloc;
  rob_id_t                              rob_tail_id;
  logic                                 rename_issue_valid;
  logic [NumQueues-1:0]                 queue_ready;
  ruop_t                                rename_issue_uop;
  logic [NumPhysRegs-1:0]               preg_alloc;

  // Broadcasts
  commit_t                              commit;
  flush_t                               flush;
  vrf_wb_t [NumBanks-1:0]               vrf_wb;

  // Completion
  logic                                 cmpl_valid;
  logic [NumStatusPorts-1:0]            status_valid;
  status_t [NumStatusPorts-1:0]         status;

  // VRF ports
  logic [NumVrfReadPorts-1:0]           vrf_rd_valid;
  vrf_rd_req_t [NumVrfReadPorts-1:0]    vrf_rd_req;
  logic [NumVrfReadPorts-1:0]           vrf_rd_gnt;
  logic [NumVrfReadPorts-1:0]           vrf_rd_rsp_valid;
  vrf_rd_rsp_t [NumVrfReadPorts-1:0]    vrf_rd_rsp;
  logic [NumVrfWritePorts-1:0]          vrf_wr_valid;
  logic [NumVrfWritePorts-1:0]          vrf_wr_ready;
  vrf_wr_req_t [NumVrfWritePorts-1:0]   vrf_wr_req;

  // Operand streams and whole-instruction issue
  logic                                 alu_beat_valid;
  logic                                 alu_beat_ready;
  opnd_beat_t                           alu_beat;
  logic                                 mul_beat_valid;
  logic                                 mul_beat_ready;
  opnd_beat_t                           mul_beat;
  logic                                 fpu_beat_valid;
  logic                                 fpu_beat_ready;
  opnd_beat_t                           fpu_beat;
  logic                                 perm_valid;
  logic                                 perm_ready;
  ruop_t                                perm_uop;
  logic                                 agu_valid;
  logic                                 agu_ready;
  ruop_t                                agu_uop;
  logic                                 store_beat_valid;
  logic                                 store_beat_ready;
  store_beat_t                          store_beat;
  logic [NumPhysRegs-1:0]               vrf_stored0;
  logic [NumPhysRegs-1:0]               vrf_stored1;
  logic [NumQueues-1:0]                 select_valid /* verilator public_flat_rd */;
  rob_id_t [NumQueues-1:0]              select_rob_id /* verilator public_flat_rd */;

  // Memory path
  logic                                 mmu_req_valid;
  logic                                 lsu_req_valid;
  logic                                 lsu_req_ready;
  ncv_lsu_pkg::lsu_xfer_t               lsu_req;
  logic                                 row_alloc_valid;
  logic [2:0]                           row_alloc_count;
  ncv_lsu_pkg::lsu_rsp_t                lsu_rsp;
  axi_req_t                             axi_req;
  apb_rsp_t                             apb_rsp;

  // RAS
  ras_event_t [NumRasPorts-1:0]         ras_event;
  logic [QuarCountW-1:0]                quarantined;
  logic [WdogLimitW-1:0]                wdog_limit;

  // --------------------------------------------------------------------------
  // Front end
  // --------------------------------------------------------------------------

  ncv_dispatch #(
    .Cfg            (Cfg),
    .dispatch_req_t (dispatch_req_t)
  ) u_dispatch (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .dispatch_valid_i (dispatch_valid_i),
    .dispatch_ready_o (dispatch_ready),
    .dispatch_req_i   (dispatch_req_i),
    .kill_valid_i     (kill_valid_i),
    .kill_all_i       (kill_all_i),
    .kill_tag_i       (kill_tag_i),
    .resolve_valid_i  (resolve_valid_i),
    .resolve_tag_i    (resolve_tag_i),
    .vrf_init_done_i  (vrf_init_done),
    .ckpt_valid_i     (ckpt_valid),
    .flush_i          (flush),
    .uop_valid_o      (uop_valid),
    .uop_ready_i      (uop_ready),
    .uop_o            (uop)
  );

  ncv_rename #(
    .Cfg (Cfg)
  ) u_rename (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .uop_valid_i       (uop_valid),
    .uop_ready_o       (uop_ready),
    .uop_i             (uop),
    .rob_alloc_valid_o (rob_alloc_valid),
    .rob_alloc_ready_i (rob_alloc_ready),
    .rob_alloc_o       (rob_alloc),
    .rob_tail_id_i     (rob_tail_id),
    .issue_valid_o     (rename_issue_valid),
    .queue_ready_i     (queue_ready),
    .issue_uop_o       (rename_issue_uop),
    .preg_alloc_o      (preg_alloc),
    .kill_valid_i      (kill_valid_i),
    .kill_all_i        (kill_all_i),
    .kill_tag_i        (kill_tag_i),
    .resolve_valid_i   (resolve_valid_i),
    .resolve_tag_i     (resolve_tag_i),
    .ckpt_valid_o      (ckpt_valid),
    .ckpt_rob_id_o     (ckpt_rob_id),
    .commit_i          (commit)
  );

  ncv_rob #(
    .Cfg    (Cfg),
    .cmpl_t (cmpl_t)
  ) u_rob (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .alloc_valid_i   (rob_alloc_valid),
    .alloc_ready_o   (rob_alloc_ready),
    .alloc_i         (rob_alloc),
    .tail_id_o       (rob_tail_id),
    .status_valid_i  (status_valid),
    .status_i        (status),
    .vrf_wb_i        (vrf_wb),
    .cmpl_valid_o    (cmpl_valid),
    .cmpl_ready_i    (cmpl_ready_i),
    .cmpl_o          (cmpl_o),
    .commit_i        (commit_i),
    .kill_valid_i    (kill_valid_i),
    .kill_all_i      (kill_all_i),
    .kill_tag_i      (kill_tag_i),
    .resolve_valid_i (resolve_valid_i),
    .resolve_tag_i   (resolve_tag_i),
    .ckpt_valid_i    (ckpt_valid),
    .ckpt_rob_id_i   (ckpt_rob_id),
    .commit_o        (commit),
    .flush_o         (flush)
  );

  // --------------------------------------------------------------------------
  // Issue and register file
  // --------------------------------------------------------------------------

  ncv_issue #(
    .Cfg (Cfg)
  ) u_issue (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .issue_valid_i      (rename_issue_valid),
    .queue_ready_o      (queue_ready),
    .issue_uop_i        (rename_issue_uop),
    .preg_alloc_i       (preg_alloc),
    .vrf_wb_i           (vrf_wb),
    .flush_i            (flush),
    .vrf_rd_valid_o     (vrf_rd_valid[NumIssueRdPorts-1:0]),
    .vrf_rd_req_o       (vrf_rd_req[NumIssueRdPorts-1:0]),
    .vrf_rd_gnt_i       (vrf_rd_gnt[NumIssueRdPorts-1:0]),
    .vrf_rd_rsp_valid_i (vrf_rd_rsp_valid[NumIssueRdPorts-1:0]),
    .vrf_rd_rsp_i       (vrf_rd_rsp[NumIssueRdPorts-1:0]),
    .alu_beat_valid_o   (alu_beat_valid),
    .alu_beat_ready_i   (alu_beat_ready),
    .alu_beat_o         (alu_beat),
    .mul_beat_valid_o   (mul_beat_valid),
    .mul_beat_ready_i   (mul_beat_ready),
    .mul_beat_o         (mul_beat),
    .fpu_beat_valid_o   (fpu_beat_valid),
    .fpu_beat_ready_i   (fpu_beat_ready),
    .fpu_beat_o         (fpu_beat),
    .perm_valid_o       (perm_valid),
    .perm_ready_i       (perm_ready),
    .perm_uop_o         (perm_uop),
    .agu_valid_o        (agu_valid),
    .agu_ready_i        (agu_ready),
    .agu_uop_o          (agu_uop),
    .store_beat_valid_o (store_beat_valid),
    .store_beat_ready_i (store_beat_ready),
    .store_beat_o       (store_beat),
    .stored0_o          (vrf_stored0),
    .stored1_o          (vrf_stored1),
    .select_valid_o     (select_valid),
    .select_rob_id_o    (select_rob_id)
  );

  ncv_vrf #(
    .Cfg (Cfg)
  ) u_vrf (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .init_done_o    (vrf_init_done),
    .rd_valid_i     (vrf_rd_valid),
    .rd_req_i       (vrf_rd_req),
    .rd_gnt_o       (vrf_rd_gnt),
    .rd_rsp_valid_o (vrf_rd_rsp_valid),
    .rd_rsp_o       (vrf_rd_rsp),
    .wr_valid_i     (vrf_wr_valid),
    .wr_ready_o     (vrf_wr_ready),
    .wr_req_i       (vrf_wr_req),
    .wb_o           (vrf_wb),
    .flush_i        (flush),
    .ras_event_o    (ras_event[NumRasVrfPorts-1:0])
  );

  // --------------------------------------------------------------------------
  // Execution units
  // --------------------------------------------------------------------------

  ncv_ialu #(
    .Cfg (Cfg)
  ) u_ialu (
    .clk_i              (clk_i),
    .rst_ni             (rst_n),
    .alu_beat_valid_i   (alu_beat_valid),
    .alu_beat_ready_o   (alu_beat_ready),
    .alu_beat_i         (alu_beat),
    .mul_beat_valid_i   (mul_beat_valid),
    .mul_beat_ready_o   (mul_beat_ready),
    .mul_beat_i         (mul_beat),
    .alu_wr_valid_o     (vrf_wr_valid[VrfWrAlu]),
    .alu_wr_ready_i     (vrf_wr_ready[VrfWrAlu]),
    .alu_wr_o           (vrf_wr_req[VrfWrAlu]),
    .mul_wr_valid_o     (vrf_wr_valid[VrfWrMul]),
    .mul_wr_ready_i     (vrf_wr_ready[VrfWrMul]),
    .mul_wr_o           (vrf_wr_req[VrfWrMul]),
    .alu_status_valid_o (status_valid[StatusAlu]),
    .alu_status_o       (status[StatusAlu]),
    .mul_status_valid_o (status_valid[StatusMul]),
    .mul_status_o       (status[StatusMul]),
    .flush_i            (flush)
  );

  ncv_fpu #(
    .Cfg (Cfg)
  ) u_fpu (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .beat_valid_i   (fpu_beat_valid),
    .beat_ready_o   (fpu_beat_ready),
    .beat_i         (fpu_beat),
    .wr_valid_o     (vrf_wr_valid[VrfWrFpu]),
    .wr_ready_i     (vrf_wr_ready[VrfWrFpu]),
    .wr_o           (vrf_wr_req[VrfWrFpu]),
    .status_valid_o (status_valid[StatusFpu]),
    .status_o       (status[StatusFpu]),
    .flush_i        (flush)
  );

  ncv_perm #(
    .Cfg (Cfg)
  ) u_perm (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .uop_valid_i    (perm_valid),
    .uop_ready_o    (perm_ready),
    .uop_i          (perm_uop),
    .rd_valid_o     (vrf_rd_valid[VrfRdPermB:VrfRdPermA]),
    .rd_req_o       (vrf_rd_req[VrfRdPermB:VrfRdPermA]),
    .rd_gnt_i       (vrf_rd_gnt[VrfRdPermB:VrfRdPermA]),
    .rd_rsp_valid_i (vrf_rd_rsp_valid[VrfRdPermB:VrfRdPermA]),
    .rd_rsp_i       (vrf_rd_rsp[VrfRdPermB:VrfRdPermA]),
    .wr_valid_o     (vrf_wr_valid[VrfWrPerm]),
    .wr_ready_i     (vrf_wr_ready[VrfWrPerm]),
    .wr_o           (vrf_wr_req[VrfWrPerm]),
    .status_valid_o (status_valid[StatusPerm]),
    .status_o       (status[StatusPerm]),
    .flush_i        (flush)
  );

  // --------------------------------------------------------------------------
  // Memory path
  // --------------------------------------------------------------------------

  ncv_agu #(
    .Cfg       (Cfg),
    .mmu_req_t (mmu_req_t),
    .mmu_rsp_t (mmu_rsp_t)
  ) u_agu (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .uop_valid_i     (agu_valid),
    .uop_ready_o     (agu_ready),
    .uop_i           (agu_uop),
    .rd_valid_o      (vrf_rd_valid[VrfRdAgu]),
    .rd_req_o        (vrf_rd_req[VrfRdAgu]),
    .rd_gnt_i        (vrf_rd_gnt[VrfRdAgu]),
    .rd_rsp_valid_i  (vrf_rd_rsp_valid[VrfRdAgu]),
    .rd_rsp_i        (vrf_rd_rsp[VrfRdAgu]),
    .mmu_req_valid_o (mmu_req_valid),
    .mmu_req_ready_i (mmu_req_ready_i),
    .mmu_req_o       (mmu_req_o),
    .mmu_rsp_valid_i (mmu_rsp_valid_i),
    .mmu_rsp_i       (mmu_rsp_i),
    .tlb_flush_i     (tlb_flush_i),
    .lsu_req_valid_o (lsu_req_valid),
    .lsu_req_ready_i (lsu_req_ready),
    .lsu_req_o       (lsu_req),
    .lsu_rsp_i         (lsu_rsp),
    .row_alloc_valid_o (row_alloc_valid),
    .row_alloc_count_o (row_alloc_count),
    .flush_i         (flush)
  );

  ncv_mem #(
    .Cfg       (Cfg),
    .axi_req_t (axi_req_t),
    .axi_rsp_t (axi_rsp_t)
  ) u_mem (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .axi_rst_ni           (axi_rst_n),
    .lsu_req_valid_i      (lsu_req_valid),
    .lsu_req_ready_o      (lsu_req_ready),
    .lsu_req_i            (lsu_req),
    .lsu_rsp_o            (lsu_rsp),
    .row_alloc_valid_i    (row_alloc_valid),
    .row_alloc_count_i    (row_alloc_count),
    .store_beat_valid_i   (store_beat_valid),
    .store_beat_ready_o   (store_beat_ready),
    .store_beat_i         (store_beat),
    .stored0_i            (vrf_stored0),
    .stored1_i            (vrf_stored1),
    .rd_valid_o           (vrf_rd_valid[VrfRdLoad]),
    .rd_req_o             (vrf_rd_req[VrfRdLoad]),
    .rd_gnt_i             (vrf_rd_gnt[VrfRdLoad]),
    .rd_rsp_valid_i       (vrf_rd_rsp_valid[VrfRdLoad]),
    .rd_rsp_i             (vrf_rd_rsp[VrfRdLoad]),
    .wr_valid_o           (vrf_wr_valid[VrfWrLoad]),
    .wr_ready_i           (vrf_wr_ready[VrfWrLoad]),
    .wr_o                 (vrf_wr_req[VrfWrLoad]),
    .load_status_valid_o  (status_valid[StatusLoad]),
    .load_status_o        (status[StatusLoad]),
    .store_status_valid_o (status_valid[StatusStore]),
    .store_status_o       (status[StatusStore]),
    .commit_i             (commit),
    .flush_i              (flush),
    .axi_req_o            (axi_req),
    .axi_rsp_i            (axi_rsp_i),
    .ras_event_o          (ras_event[NumRasPorts-1:NumRasVrfPorts]),
    .quarantined_o        (quarantined),
    .wdog_limit_i         (wdog_limit),
    .mem_idle_o           (mem_idle_o)
  );

  ncv_ras #(
    .Cfg       (Cfg),
    .apb_req_t (apb_req_t),
    .apb_rsp_t (apb_rsp_t)
  ) u_ras (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp),
    .event_i       (ras_event),
    .quarantined_i (quarantined),
    .wdog_limit_o  (wdog_limit),
    .irq_o         (ras_irq_o)
  );

  // --------------------------------------------------------------------------
  // Port gating in reset
  // --------------------------------------------------------------------------

  // No port accepts or offers a transfer while the synchronized reset is
  // asserted, whatever the units drive during the release edge.
  always_comb begin
    dispatch_ready_o   = dispatch_ready && rst_n;
    cmpl_valid_o       = cmpl_valid && rst_n;
    mmu_req_valid_o    = mmu_req_valid && rst_n;
    axi_req_o          = axi_req;
    axi_req_o.aw_valid = axi_req.aw_valid && rst_n;
    axi_req_o.w_valid  = axi_req.w_valid && rst_n;
    axi_req_o.ar_valid = axi_req.ar_valid && rst_n;
    axi_req_o.r_ready  = axi_req.r_ready && rst_n;
    axi_req_o.b_ready  = axi_req.b_ready && rst_n;
    apb_rsp_o          = apb_rsp;
    apb_rsp_o.pready   = apb_rsp.pready && rst_n;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Cfg == NcvCfg)
    else $fatal(1, "ncv_top supports the default configuration only");
  end

  // The host may withdraw a waiting instruction after a kill or a commit,
  // because a kill or a trap redirects it, and drops a resolved tag from it
  dispatch_stable_a : assert property (
    @(posedge clk_i) disable iff (!rst_n)
    dispatch_valid_i && !dispatch_ready_o && !kill_valid_i && !commit_i && !resolve_valid_i
    |=> dispatch_valid_i && $stable(dispatch_req_i)
  );

  cmpl_stable_a : assert property (
    @(posedge clk_i) disable iff (!rst_n)
    cmpl_valid_o && !cmpl_ready_i |=> kill_valid_i || (cmpl_valid_o && $stable(cmpl_o))
  );
`endif

endmodule
