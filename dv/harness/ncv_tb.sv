// ============================================================================
// ncv_tb.sv
// Flattened top-level wrapper for the C++ harness
// ============================================================================

module ncv_tb
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic axi_rst_ni,

    // Dispatch
    input  logic             dispatch_valid_i,
    output logic             dispatch_ready_o,
    input  logic [     31:0] insn_i,
    input  logic [     63:0] rs1_i,
    input  logic [     63:0] rs2_i,
    input  logic [      8:0] vtype_i,
    input  logic [  VlW-1:0] vl_i,
    input  logic [ElemW-1:0] vstart_i,
    input  logic [      2:0] frm_i,
    input  logic [      1:0] vxrm_i,
    input  logic [      3:0] tags_i,

    // Commit, kill and resolve
    input logic       commit_i,
    input logic       kill_valid_i,
    input logic       kill_all_i,
    input logic [1:0] kill_tag_i,
    input logic       resolve_valid_i,
    input logic [1:0] resolve_tag_i,

    // Completion
    output logic             cmpl_valid_o,
    input  logic             cmpl_ready_i,
    output logic [      4:0] cmpl_rob_idx_o,
    output logic             cmpl_exc_o,
    output logic [      4:0] cmpl_cause_o,
    output logic [ElemW-1:0] cmpl_vstart_o,
    output logic             cmpl_vl_trim_o,
    output logic [  VlW-1:0] cmpl_vl_o,
    output logic [      4:0] cmpl_fflags_o,
    output logic             cmpl_vxsat_o,
    output logic             cmpl_hw_err_o,
    output logic             cmpl_scalar_valid_o,
    output logic [     63:0] cmpl_scalar_o,

    // MMU
    output logic            mmu_req_valid_o,
    input  logic            mmu_req_ready_i,
    output logic [VpnW-1:0] mmu_req_vpn_o,
    output logic            mmu_req_store_o,
    output logic            mmu_req_slot_o,
    input  logic            mmu_rsp_valid_i,
    input  logic            mmu_rsp_slot_i,
    input  logic [PpnW-1:0] mmu_rsp_ppn_i,
    input  logic [     1:0] mmu_rsp_size_i,
    input  logic            mmu_rsp_perm_r_i,
    input  logic            mmu_rsp_perm_w_i,
    input  logic [     1:0] mmu_rsp_fault_i,
    input  logic            tlb_flush_i,

    // AXI write address and data
    output logic                aw_valid_o,
    input  logic                aw_ready_i,
    output logic [  AxiIdW-1:0] aw_id_o,
    output logic [  PaddrW-1:0] aw_addr_o,
    output logic [         7:0] aw_len_o,
    output logic [         2:0] aw_size_o,
    output logic [         1:0] aw_burst_o,
    output logic [        11:0] aw_attr_o,
    output logic                w_valid_o,
    input  logic                w_ready_i,
    output logic [AxiDataW-1:0] w_data_o,
    output logic [AxiStrbW-1:0] w_strb_o,
    output logic                w_last_o,

    // AXI write response
    input  logic              b_valid_i,
    output logic              b_ready_o,
    input  logic [AxiIdW-1:0] b_id_i,
    input  logic [       1:0] b_resp_i,

    // AXI read address and data
    output logic                ar_valid_o,
    input  logic                ar_ready_i,
    output logic [  AxiIdW-1:0] ar_id_o,
    output logic [  PaddrW-1:0] ar_addr_o,
    output logic [         7:0] ar_len_o,
    output logic [         2:0] ar_size_o,
    output logic [         1:0] ar_burst_o,
    output logic [        11:0] ar_attr_o,
    input  logic                r_valid_i,
    output logic                r_ready_o,
    input  logic [  AxiIdW-1:0] r_id_i,
    input  logic [AxiDataW-1:0] r_data_i,
    input  logic [         1:0] r_resp_i,
    input  logic                r_last_i,

    // APB
    input  logic [11:0] paddr_i,
    input  logic        psel_i,
    input  logic        penable_i,
    input  logic        pwrite_i,
    input  logic [31:0] pwdata_i,
    input  logic [ 3:0] pstrb_i,
    output logic        pready_o,
    output logic [31:0] prdata_o,
    output logic        pslverr_o,

    // Status
    output logic ras_irq_o,
    output logic mem_idle_o
);

  // --------------------------------------------------------------------------
  // Struct packing
  // --------------------------------------------------------------------------

  ncv_dispatch_req_t dispatch_req;
  ncv_cmpl_t         cmpl;
  ncv_mmu_req_t      mmu_req;
  ncv_mmu_rsp_t      mmu_rsp;
  ncv_axi_req_t      axi_req;
  ncv_axi_rsp_t      axi_rsp;
  ncv_apb_req_t      apb_req;
  ncv_apb_rsp_t      apb_rsp;

  assign dispatch_req.insn   = insn_i;
  assign dispatch_req.rs1    = rs1_i;
  assign dispatch_req.rs2    = rs2_i;
  assign dispatch_req.vtype  = vtype_i;
  assign dispatch_req.vl     = vl_i;
  assign dispatch_req.vstart = vstart_i;
  assign dispatch_req.frm    = frm_i;
  assign dispatch_req.vxrm   = vxrm_i;
  assign dispatch_req.tags   = tags_i;

  assign cmpl_rob_idx_o      = cmpl.rob_idx;
  assign cmpl_exc_o          = cmpl.exc;
  assign cmpl_cause_o        = cmpl.cause;
  assign cmpl_vstart_o       = cmpl.vstart;
  assign cmpl_vl_trim_o      = cmpl.vl_trim;
  assign cmpl_vl_o           = cmpl.vl;
  assign cmpl_fflags_o       = cmpl.fflags;
  assign cmpl_vxsat_o        = cmpl.vxsat;
  assign cmpl_hw_err_o       = cmpl.hw_err;
  assign cmpl_scalar_valid_o = cmpl.scalar_valid;
  assign cmpl_scalar_o       = cmpl.scalar;

  assign mmu_req_vpn_o       = mmu_req.vpn;
  assign mmu_req_store_o     = mmu_req.store;
  assign mmu_req_slot_o      = mmu_req.slot;
  assign mmu_rsp.slot        = mmu_rsp_slot_i;
  assign mmu_rsp.ppn         = mmu_rsp_ppn_i;
  assign mmu_rsp.size        = page_size_e'(mmu_rsp_size_i);
  assign mmu_rsp.perm_r      = mmu_rsp_perm_r_i;
  assign mmu_rsp.perm_w      = mmu_rsp_perm_w_i;
  assign mmu_rsp.fault       = mmu_fault_e'(mmu_rsp_fault_i);

  assign aw_valid_o          = axi_req.aw_valid;
  assign aw_id_o             = axi_req.aw.id;
  assign aw_addr_o           = axi_req.aw.addr;
  assign aw_len_o            = axi_req.aw.len;
  assign aw_size_o           = axi_req.aw.size;
  assign aw_burst_o          = axi_req.aw.burst;
  assign aw_attr_o           = {axi_req.aw.lock, axi_req.aw.cache, axi_req.aw.prot, axi_req.aw.qos};
  assign w_valid_o           = axi_req.w_valid;
  assign w_data_o            = axi_req.w.data;
  assign w_strb_o            = axi_req.w.strb;
  assign w_last_o            = axi_req.w.last;
  assign b_ready_o           = axi_req.b_ready;
  assign ar_valid_o          = axi_req.ar_valid;
  assign ar_id_o             = axi_req.ar.id;
  assign ar_addr_o           = axi_req.ar.addr;
  assign ar_len_o            = axi_req.ar.len;
  assign ar_size_o           = axi_req.ar.size;
  assign ar_burst_o          = axi_req.ar.burst;
  assign ar_attr_o           = {axi_req.ar.lock, axi_req.ar.cache, axi_req.ar.prot, axi_req.ar.qos};
  assign r_ready_o           = axi_req.r_ready;

  assign axi_rsp.aw_ready    = aw_ready_i;
  assign axi_rsp.ar_ready    = ar_ready_i;
  assign axi_rsp.w_ready     = w_ready_i;
  assign axi_rsp.b_valid     = b_valid_i;
  assign axi_rsp.b.id        = b_id_i;
  assign axi_rsp.b.resp      = b_resp_i;
  assign axi_rsp.r_valid     = r_valid_i;
  assign axi_rsp.r.id        = r_id_i;
  assign axi_rsp.r.data      = r_data_i;
  assign axi_rsp.r.resp      = r_resp_i;
  assign axi_rsp.r.last      = r_last_i;

  assign apb_req.paddr       = paddr_i;
  assign apb_req.pprot       = 3'b000;
  assign apb_req.psel        = psel_i;
  assign apb_req.penable     = penable_i;
  assign apb_req.pwrite      = pwrite_i;
  assign apb_req.pwdata      = pwdata_i;
  assign apb_req.pstrb       = pstrb_i;
  assign pready_o            = apb_rsp.pready;
  assign prdata_o            = apb_rsp.prdata;
  assign pslverr_o           = apb_rsp.pslverr;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  ncv_top u_top (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .axi_rst_ni      (axi_rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_req_i  (dispatch_req),
      .commit_i        (commit_i),
      .kill_valid_i    (kill_valid_i),
      .kill_all_i      (kill_all_i),
      .kill_tag_i      (kill_tag_i),
      .resolve_valid_i (resolve_valid_i),
      .resolve_tag_i   (resolve_tag_i),
      .cmpl_valid_o    (cmpl_valid_o),
      .cmpl_ready_i    (cmpl_ready_i),
      .cmpl_o          (cmpl),
      .mmu_req_valid_o (mmu_req_valid_o),
      .mmu_req_ready_i (mmu_req_ready_i),
      .mmu_req_o       (mmu_req),
      .mmu_rsp_valid_i (mmu_rsp_valid_i),
      .mmu_rsp_i       (mmu_rsp),
      .tlb_flush_i     (tlb_flush_i),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .ras_irq_o       (ras_irq_o),
      .mem_idle_o      (mem_idle_o)
  );

  // --------------------------------------------------------------------------
  // Register ownership checker
  // --------------------------------------------------------------------------

  // The checker reads rename and ROB registers by name, which a netlist does
  // not have, so the gate-level build leaves it out
`ifndef NCV_GATE
  bind ncv_top ncv_reg_owner_check #(
      .Cfg(Cfg)
  ) u_reg_owner_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .map_i             (u_rename.map_q),
      .retire_map_i      (u_rename.retire_map_q),
      .ckpt_map_i        (u_rename.ckpt_map_q),
      .ckpt_head_even_i  (u_rename.ckpt_head_even_q),
      .ckpt_head_odd_i   (u_rename.ckpt_head_odd_q),
      .ckpt_valid_i      (ckpt_valid),
      .ckpt_rob_id_i     (ckpt_rob_id),
      .even_rows_i       (u_rename.u_free_even.entry_q),
      .even_head_i       (u_rename.u_free_even.head_q),
      .even_commit_head_i(u_rename.u_free_even.commit_head_q),
      .even_tail_i       (u_rename.u_free_even.tail_q),
      .odd_rows_i        (u_rename.u_free_odd.entry_q),
      .odd_head_i        (u_rename.u_free_odd.head_q),
      .odd_commit_head_i (u_rename.u_free_odd.commit_head_q),
      .odd_tail_i        (u_rename.u_free_odd.tail_q),
      .rob_head_i        (u_rob.head_q),
      .rob_tail_i        (u_rob.tail_q),
      .rob_mapping_i     (u_rob.mapping_q),
      .commit_i          (commit),
      .flush_i           (flush)
  );
`endif

endmodule
