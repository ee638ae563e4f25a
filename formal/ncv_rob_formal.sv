// ============================================================================
// ncv_rob_formal.sv
// Reduced ROB with free inputs for the order proofs
// ============================================================================

module ncv_rob_formal
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                            alloc_valid_i,
    input rob_alloc_t                      alloc_i,
    input logic       [NumStatusPorts-1:0] status_valid_i,
    input status_t    [NumStatusPorts-1:0] status_i,
    input vrf_wb_t    [      NumBanks-1:0] vrf_wb_i,
    input logic                            cmpl_ready_i,
    input logic                            commit_i,
    input logic                            kill_valid_i,
    input logic                            kill_all_i,
    input tag_t                            kill_tag_i,
    input logic                            resolve_valid_i,
    input tag_t                            resolve_tag_i,
    input tag_set_t                        ckpt_valid_i,
    input rob_id_t    [NumCheckpoints-1:0] ckpt_rob_id_i
);

  localparam ncv_cfg_t FormalCfg = '{
      vlen: NcvCfg.vlen,
      elen: NcvCfg.elen,
      lanes: NcvCfg.lanes,
      xlen: NcvCfg.xlen,
      arch_regs: NcvCfg.arch_regs,
      phys_regs: NcvCfg.phys_regs,
      rob_entries: 4,
      checkpoints: NcvCfg.checkpoints,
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
      axi_data_width: NcvCfg.axi_data_width,
      stream_beats: NcvCfg.stream_beats,
      sequencer_slots: NcvCfg.sequencer_slots
  };

  logic      alloc_ready;
  rob_id_t   tail_id;
  logic      cmpl_valid;
  ncv_cmpl_t cmpl;
  commit_t   commit;
  flush_t    flush;

  ncv_rob #(
      .Cfg(FormalCfg)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready),
      .alloc_i        (alloc_i),
      .tail_id_o      (tail_id),
      .status_valid_i (status_valid_i),
      .status_i       (status_i),
      .vrf_wb_i       (vrf_wb_i),
      .cmpl_valid_o   (cmpl_valid),
      .cmpl_ready_i   (cmpl_ready_i),
      .cmpl_o         (cmpl),
      .commit_i       (commit_i),
      .kill_valid_i   (kill_valid_i),
      .kill_all_i     (kill_all_i),
      .kill_tag_i     (kill_tag_i),
      .resolve_valid_i(resolve_valid_i),
      .resolve_tag_i  (resolve_tag_i),
      .ckpt_valid_i   (ckpt_valid_i),
      .ckpt_rob_id_i  (ckpt_rob_id_i),
      .commit_o       (commit),
      .flush_o        (flush)
  );

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Reported ids follow each other, except that a kill moves the report
  // point back to the killed opener
  rob_id_t next_report_q;
  logic    report_in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_report_q <= '0;
    end else if (cmpl_valid && cmpl_ready_i) begin
      next_report_q <= next_report_q + rob_id_t'(1);
    end else if (flush.valid && (flush.all || rob_older(flush.rob_id, next_report_q))) begin
      next_report_q <= flush.rob_id;
    end
  end

  assign report_in_order = !cmpl_valid || cmpl.rob_idx == rob_idx_t'(next_report_q);

  assert property (@(posedge clk_i) !rst_ni || report_in_order);

endmodule
