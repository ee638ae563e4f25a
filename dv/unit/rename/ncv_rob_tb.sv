// ============================================================================
// ncv_rob_tb.sv
// Flat-port test top for the reorder buffer
// ============================================================================

module ncv_rob_tb
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Allocation
    input  logic        alloc_valid_i,
    output logic        alloc_ready_o,
    output logic [ 5:0] tail_id_o,
    input  logic        alloc_complete_i,
    input  logic        alloc_exc_i,
    input  logic [ 4:0] alloc_cause_i,
    input  logic        alloc_scalar_valid_i,
    input  logic [63:0] alloc_scalar_i,
    input  logic        alloc_vd_write_i,
    input  logic        alloc_is_store_i,
    input  logic [ 4:0] alloc_vd_base_i,
    input  logic [ 3:0] alloc_vd_nregs_i,
    input  logic [47:0] alloc_vd_new_i,
    input  logic [47:0] alloc_vd_old_i,

    // Status ports
    input logic        status_valid_i       [NumStatusPorts],
    input logic [ 5:0] status_rob_id_i      [NumStatusPorts],
    input logic        status_exc_i         [NumStatusPorts],
    input logic [ 4:0] status_cause_i       [NumStatusPorts],
    input logic [ 8:0] status_exc_elem_i    [NumStatusPorts],
    input logic        status_vl_trim_i     [NumStatusPorts],
    input logic [ 9:0] status_trim_vl_i     [NumStatusPorts],
    input logic [ 4:0] status_fflags_i      [NumStatusPorts],
    input logic        status_vxsat_i       [NumStatusPorts],
    input logic        status_scalar_valid_i[NumStatusPorts],
    input logic [63:0] status_scalar_i      [NumStatusPorts],

    // Write-back broadcasts
    input logic       wb_valid_i [NumBanks],
    input logic [5:0] wb_rob_id_i[NumBanks],
    input logic       wb_last_i  [NumBanks],

    // Host
    output logic        cmpl_valid_o,
    input  logic        cmpl_ready_i,
    output logic [ 4:0] cmpl_rob_idx_o,
    output logic        cmpl_exc_o,
    output logic [ 4:0] cmpl_cause_o,
    output logic [ 8:0] cmpl_vstart_o,
    output logic        cmpl_vl_trim_o,
    output logic [ 9:0] cmpl_vl_o,
    output logic [ 4:0] cmpl_fflags_o,
    output logic        cmpl_vxsat_o,
    output logic        cmpl_hw_err_o,
    output logic        cmpl_scalar_valid_o,
    output logic [63:0] cmpl_scalar_o,
    input  logic        commit_i,
    input  logic        kill_valid_i,
    input  logic        kill_all_i,
    input  logic [ 1:0] kill_tag_i,
    input  logic        resolve_valid_i,
    input  logic [ 1:0] resolve_tag_i,
    input  logic [ 3:0] ckpt_valid_i,
    input  logic [23:0] ckpt_rob_id_i,

    // Broadcasts
    output logic        commit_valid_o,
    output logic [ 5:0] commit_rob_id_o,
    output logic        commit_is_store_o,
    output logic        commit_flush_o,
    output logic [ 4:0] commit_vd_base_o,
    output logic [ 3:0] commit_vd_nregs_o,
    output logic [47:0] commit_vd_new_o,
    output logic [47:0] commit_vd_old_o,
    output logic        flush_valid_o,
    output logic        flush_all_o,
    output logic [ 5:0] flush_rob_id_o
);

  rob_alloc_t                      alloc;
  status_t    [NumStatusPorts-1:0] status;
  logic       [NumStatusPorts-1:0] status_valid;
  vrf_wb_t    [      NumBanks-1:0] vrf_wb;
  ncv_cmpl_t                       cmpl;
  commit_t                         commit;
  flush_t                          flush;

  always_comb begin
    alloc              = '0;
    alloc.complete     = alloc_complete_i;
    alloc.exc          = alloc_exc_i;
    alloc.cause        = exc_cause_e'(alloc_cause_i);
    alloc.scalar_valid = alloc_scalar_valid_i;
    alloc.scalar       = alloc_scalar_i;
    alloc.vd_write     = alloc_vd_write_i;
    alloc.is_store     = alloc_is_store_i;
    alloc.vd_base      = alloc_vd_base_i;
    alloc.vd_nregs     = alloc_vd_nregs_i;
    alloc.vd_new       = alloc_vd_new_i;
    alloc.vd_old       = alloc_vd_old_i;
  end

  always_comb begin
    for (int port = 0; port < NumStatusPorts; port++) begin
      status_valid[port]        = status_valid_i[port];
      status[port]              = '0;
      status[port].rob_id       = status_rob_id_i[port];
      status[port].exc          = status_exc_i[port];
      status[port].cause        = exc_cause_e'(status_cause_i[port]);
      status[port].exc_elem     = status_exc_elem_i[port];
      status[port].vl_trim      = status_vl_trim_i[port];
      status[port].trim_vl      = status_trim_vl_i[port];
      status[port].fflags       = status_fflags_i[port];
      status[port].vxsat        = status_vxsat_i[port];
      status[port].scalar_valid = status_scalar_valid_i[port];
      status[port].scalar       = status_scalar_i[port];
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      vrf_wb[bank]        = '0;
      vrf_wb[bank].valid  = wb_valid_i[bank];
      vrf_wb[bank].rob_id = wb_rob_id_i[bank];
      vrf_wb[bank].last   = wb_last_i[bank];
    end
  end

  ncv_rob u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_ready_o  (alloc_ready_o),
      .alloc_i        (alloc),
      .tail_id_o      (tail_id_o),
      .status_valid_i (status_valid),
      .status_i       (status),
      .vrf_wb_i       (vrf_wb),
      .cmpl_valid_o   (cmpl_valid_o),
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

  assign commit_valid_o      = commit.valid;
  assign commit_rob_id_o     = commit.rob_id;
  assign commit_is_store_o   = commit.is_store;
  assign commit_flush_o      = commit.flush;
  assign commit_vd_base_o    = commit.vd_base;
  assign commit_vd_nregs_o   = commit.vd_nregs;
  assign commit_vd_new_o     = commit.vd_new;
  assign commit_vd_old_o     = commit.vd_old;

  assign flush_valid_o       = flush.valid;
  assign flush_all_o         = flush.all;
  assign flush_rob_id_o      = flush.rob_id;

endmodule
