// ============================================================================
// ncv_agu_tb.sv
// Flat-port test top for the address unit
// ============================================================================

module ncv_agu_tb
  import ncv_pkg::*;
  import ncv_lsu_pkg::*;
#(
    parameter int unsigned TlbEntries = NcvCfg.tlb_entries,
    parameter int unsigned TlbMisses  = NcvCfg.tlb_misses
) (
    input logic clk_i,
    input logic rst_ni,

    // Micro-op
    input  logic        uop_valid_i,
    output logic        uop_ready_o,
    input  logic [ 5:0] uop_rob_id_i,
    input  logic        uop_store_i,
    input  logic [ 1:0] uop_mop_i,
    input  logic [ 1:0] uop_kind_i,
    input  logic [ 2:0] uop_nf_i,
    input  logic [ 1:0] uop_eew_i,
    input  logic [ 2:0] uop_emul_i,
    input  logic [ 9:0] uop_vl_i,
    input  logic [ 8:0] uop_vstart_i,
    input  logic        uop_masked_i,
    input  logic [63:0] uop_base_i,
    input  logic [63:0] uop_stride_i,
    input  logic        uop_stride_x0_i,
    input  logic [ 5:0] uop_v0_preg_i,
    input  logic [47:0] uop_vd_preg_i,
    input  logic [ 1:0] uop_index_eew_i,
    input  logic [ 2:0] uop_index_emul_i,
    input  logic [47:0] uop_index_preg_i,

    // VRF read port
    output logic         rd_valid_o,
    output logic [  5:0] rd_preg_o,
    output logic         rd_beat_o,
    input  logic         rd_gnt_i,
    input  logic         rd_rsp_valid_i,
    input  logic [255:0] rd_rsp_data_i,
    input  logic [  3:0] rd_rsp_poison_i,

    // MMU
    output logic        mmu_req_valid_o,
    input  logic        mmu_req_ready_i,
    output logic [51:0] mmu_req_vpn_o,
    output logic        mmu_req_store_o,
    output logic        mmu_req_slot_o,
    input  logic        mmu_rsp_valid_i,
    input  logic        mmu_rsp_slot_i,
    input  logic [43:0] mmu_rsp_ppn_i,
    input  logic [ 1:0] mmu_rsp_size_i,
    input  logic        mmu_rsp_perm_r_i,
    input  logic        mmu_rsp_perm_w_i,
    input  logic [ 1:0] mmu_rsp_fault_i,
    input  logic        tlb_flush_i,

    // Channel, header
    output logic         lsu_valid_o,
    input  logic         lsu_ready_i,
    output logic         lsu_is_insn_o,
    output logic [  5:0] hdr_rob_id_o,
    output logic         hdr_store_o,
    output logic [  1:0] hdr_eew_o,
    output logic [  9:0] hdr_vl_o,
    output logic [  8:0] hdr_vstart_o,
    output logic         hdr_masked_o,
    output logic [  3:0] hdr_nregs_o,
    output logic [511:0] hdr_mask_o,
    output logic         hdr_mask_poison_o,
    output logic [  4:0] hdr_base_offset_o,
    output logic [  5:0] hdr_first_row_o,
    output logic [  5:0] hdr_first_beat_o,
    output logic [  6:0] hdr_row_count_o,
    output logic [  6:0] hdr_stride_low_o,
    output logic         hdr_stride_small_o,

    // Channel, request
    output logic [ 5:0] req_rob_id_o,
    output logic        req_store_o,
    output logic [55:0] req_paddr_o,
    output logic [ 1:0] req_beats_m1_o,
    output logic [11:0] req_reg_offset_o,
    output logic [ 5:0] req_row_o,
    output logic        req_fault_o,
    output logic [ 4:0] req_cause_o,
    output logic [ 8:0] req_fault_elem_o,
    output logic        req_skip_o,
    output logic        req_last_o,
    output logic [ 8:0] req_elem_first_o,
    output logic        req_upper_o,
    output logic [ 1:0] req_piece_o,
    output logic [ 4:0] req_offset_o,
    output logic        req_shared_o,

    // Load rows
    input  logic [6:0] rows_free_i,
    input  logic [5:0] row_tail_i,
    output logic       row_alloc_valid_o,
    output logic [2:0] row_alloc_count_o,

    input logic       flush_valid_i,
    input logic       flush_all_i,
    input logic [5:0] flush_rob_id_i
);

  function automatic ncv_cfg_t tlb_cfg();
    ncv_cfg_t cfg;
    cfg             = NcvCfg;
    cfg.tlb_entries = TlbEntries;
    cfg.tlb_misses  = TlbMisses;
    return cfg;
  endfunction

  localparam ncv_cfg_t AguCfg = tlb_cfg();

  ruop_t        ruop;
  vrf_rd_req_t  rd_req;
  vrf_rd_rsp_t  rd_rsp;
  ncv_mmu_req_t mmu_req;
  ncv_mmu_rsp_t mmu_rsp;
  lsu_xfer_t    xfer;
  lsu_rsp_t     lsu_rsp;
  flush_t       flush;

  // --------------------------------------------------------------------------
  // Packing
  // --------------------------------------------------------------------------

  always_comb begin
    ruop                   = '0;
    ruop.rob_id            = uop_rob_id_i;
    ruop.uop.fu            = uop_store_i ? FuStore : FuLoad;
    ruop.uop.mem.mop       = mop_e'(uop_mop_i);
    ruop.uop.mem.kind      = unit_kind_e'(uop_kind_i);
    ruop.uop.mem.nf        = uop_nf_i;
    ruop.uop.mem.stride_x0 = uop_stride_x0_i;
    ruop.uop.vd.eew        = eew_e'(uop_eew_i);
    ruop.uop.vd.emul       = uop_emul_i;
    ruop.uop.sew           = eew_e'(uop_eew_i);
    ruop.uop.vl            = uop_vl_i;
    ruop.uop.vstart        = uop_vstart_i;
    ruop.uop.masked        = uop_masked_i;
    ruop.uop.vd_read       = 1'b1;
    ruop.uop.scalar        = uop_base_i;
    ruop.uop.scalar2       = uop_stride_i;
    ruop.uop.vs2.valid     = 1'b1;
    ruop.uop.vs2.eew       = eew_e'(uop_index_eew_i);
    ruop.uop.vs2.emul      = uop_index_emul_i;
    ruop.vs2_preg          = uop_index_preg_i;
    ruop.v0_preg           = uop_v0_preg_i;
    ruop.vd_preg           = uop_vd_preg_i;
    ruop.vd_old_preg       = uop_vd_preg_i;
  end

  assign rd_preg_o       = rd_req.preg;
  assign rd_beat_o       = rd_req.beat;
  assign rd_rsp.data     = rd_rsp_data_i;
  assign rd_rsp.poison   = rd_rsp_poison_i;

  assign mmu_req_vpn_o   = mmu_req.vpn;
  assign mmu_req_store_o = mmu_req.store;
  assign mmu_req_slot_o  = mmu_req.slot;

  always_comb begin
    mmu_rsp        = '0;
    mmu_rsp.slot   = mmu_rsp_slot_i;
    mmu_rsp.ppn    = mmu_rsp_ppn_i;
    mmu_rsp.size   = page_size_e'(mmu_rsp_size_i);
    mmu_rsp.perm_r = mmu_rsp_perm_r_i;
    mmu_rsp.perm_w = mmu_rsp_perm_w_i;
    mmu_rsp.fault  = mmu_fault_e'(mmu_rsp_fault_i);
  end

  assign lsu_is_insn_o      = xfer.is_insn;
  assign hdr_rob_id_o       = xfer.insn.rob_id;
  assign hdr_store_o        = xfer.insn.is_store;
  assign hdr_eew_o          = xfer.insn.eew;
  assign hdr_vl_o           = xfer.insn.vl;
  assign hdr_vstart_o       = xfer.insn.vstart;
  assign hdr_masked_o       = xfer.insn.masked;
  assign hdr_nregs_o        = xfer.insn.nregs;
  assign hdr_mask_o         = xfer.insn.mask;
  assign hdr_mask_poison_o  = xfer.insn.mask_poison;
  assign hdr_base_offset_o  = xfer.insn.base_offset;
  assign hdr_first_row_o    = xfer.insn.first_row;
  assign hdr_first_beat_o   = xfer.insn.first_beat;
  assign hdr_row_count_o    = xfer.insn.row_count;
  assign hdr_stride_low_o   = xfer.insn.stride_low;
  assign hdr_stride_small_o = xfer.insn.stride_small;

  assign req_rob_id_o       = xfer.req.rob_id;
  assign req_store_o        = xfer.req.is_store;
  assign req_paddr_o        = xfer.req.paddr;
  assign req_beats_m1_o     = xfer.req.beats_m1;
  assign req_reg_offset_o   = xfer.req.reg_offset;
  assign req_row_o          = xfer.req.row;
  assign req_fault_o        = xfer.req.fault;
  assign req_cause_o        = xfer.req.cause;
  assign req_fault_elem_o   = xfer.req.fault_elem;
  assign req_skip_o         = xfer.req.skip;
  assign req_last_o         = xfer.req.last;
  assign req_elem_first_o   = xfer.req.elem_first;
  assign req_upper_o        = xfer.req.upper;
  assign req_piece_o        = xfer.req.piece;
  assign req_offset_o       = xfer.req.offset;
  assign req_shared_o       = xfer.req.shared;

  assign lsu_rsp.rows_free  = rows_free_i;
  assign lsu_rsp.row_tail   = row_tail_i;

  assign flush.valid        = flush_valid_i;
  assign flush.all          = flush_all_i;
  assign flush.rob_id       = flush_rob_id_i;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  ncv_agu #(
      .Cfg(AguCfg)
  ) u_agu (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_valid_i      (uop_valid_i),
      .uop_ready_o      (uop_ready_o),
      .uop_i            (ruop),
      .rd_valid_o       (rd_valid_o),
      .rd_req_o         (rd_req),
      .rd_gnt_i         (rd_gnt_i),
      .rd_rsp_valid_i   (rd_rsp_valid_i),
      .rd_rsp_i         (rd_rsp),
      .mmu_req_valid_o  (mmu_req_valid_o),
      .mmu_req_ready_i  (mmu_req_ready_i),
      .mmu_req_o        (mmu_req),
      .mmu_rsp_valid_i  (mmu_rsp_valid_i),
      .mmu_rsp_i        (mmu_rsp),
      .tlb_flush_i      (tlb_flush_i),
      .lsu_req_valid_o  (lsu_valid_o),
      .lsu_req_ready_i  (lsu_ready_i),
      .lsu_req_o        (xfer),
      .lsu_rsp_i        (lsu_rsp),
      .row_alloc_valid_o(row_alloc_valid_o),
      .row_alloc_count_o(row_alloc_count_o),
      .flush_i          (flush)
  );

endmodule
