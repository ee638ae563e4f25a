// ============================================================================
// ncv_rename_tb.sv
// Flat-port test top for the rename unit
// ============================================================================

module ncv_rename_tb
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Micro-op fields
    input  logic        uop_valid_i,
    output logic        uop_ready_o,
    input  logic [ 2:0] uop_fu_i,
    input  logic        uop_illegal_i,
    input  logic        uop_no_exec_i,
    input  logic        uop_vd_write_i,
    input  logic        uop_scalar_dest_i,
    input  logic [63:0] uop_scalar_i,
    input  logic [ 4:0] uop_vs1_base_i,
    input  logic [ 2:0] uop_vs1_emul_i,
    input  logic [ 4:0] uop_vs2_base_i,
    input  logic [ 2:0] uop_vs2_emul_i,
    input  logic [ 4:0] uop_vd_base_i,
    input  logic [ 2:0] uop_vd_emul_i,
    input  logic [ 2:0] uop_nf_i,
    input  logic [ 3:0] uop_tags_i,

    // ROB side
    output logic        alloc_valid_o,
    input  logic        alloc_ready_i,
    input  logic [ 5:0] tail_id_i,
    output logic        alloc_complete_o,
    output logic        alloc_exc_o,
    output logic [ 4:0] alloc_cause_o,
    output logic        alloc_scalar_valid_o,
    output logic [63:0] alloc_scalar_o,
    output logic        alloc_vd_write_o,
    output logic        alloc_is_load_o,
    output logic        alloc_is_store_o,
    output logic [ 4:0] alloc_vd_base_o,
    output logic [ 3:0] alloc_vd_nregs_o,
    output logic [47:0] alloc_vd_new_o,
    output logic [47:0] alloc_vd_old_o,
    output logic [ 3:0] alloc_tags_o,

    // Issue side
    output logic        issue_valid_o,
    input  logic [ 3:0] queue_ready_i,
    output logic [ 5:0] issue_rob_id_o,
    output logic [ 2:0] issue_fu_o,
    output logic [47:0] issue_vs1_o,
    output logic [47:0] issue_vs2_o,
    output logic [47:0] issue_vd_o,
    output logic [47:0] issue_vd_old_o,
    output logic [ 5:0] issue_v0_o,
    output logic [63:0] preg_alloc_o,

    // Host
    input  logic        kill_valid_i,
    input  logic        kill_all_i,
    input  logic [ 1:0] kill_tag_i,
    input  logic        resolve_valid_i,
    input  logic [ 1:0] resolve_tag_i,
    output logic [ 3:0] ckpt_valid_o,
    output logic [23:0] ckpt_rob_id_o,

    // Commit
    input logic        commit_valid_i,
    input logic [ 5:0] commit_rob_id_i,
    input logic        commit_flush_i,
    input logic [ 4:0] commit_vd_base_i,
    input logic [ 3:0] commit_vd_nregs_i,
    input logic [47:0] commit_vd_new_i,
    input logic [47:0] commit_vd_old_i
);

  uop_t       uop;
  rob_alloc_t rob_alloc;
  ruop_t      issue_uop;
  commit_t    commit;

  always_comb begin
    uop             = '0;
    uop.fu          = fu_e'(uop_fu_i);
    uop.illegal     = uop_illegal_i;
    uop.no_exec     = uop_no_exec_i;
    uop.vd_write    = uop_vd_write_i;
    uop.scalar_dest = uop_scalar_dest_i;
    uop.scalar      = uop_scalar_i;
    uop.vs1.valid   = 1'b1;
    uop.vs1.base    = uop_vs1_base_i;
    uop.vs1.emul    = uop_vs1_emul_i;
    uop.vs2.valid   = 1'b1;
    uop.vs2.base    = uop_vs2_base_i;
    uop.vs2.emul    = uop_vs2_emul_i;
    uop.vd.valid    = 1'b1;
    uop.vd.base     = uop_vd_base_i;
    uop.vd.emul     = uop_vd_emul_i;
    uop.mem.nf      = uop_nf_i;
    uop.tags        = uop_tags_i;
  end

  always_comb begin
    commit          = '0;
    commit.valid    = commit_valid_i;
    commit.rob_id   = commit_rob_id_i;
    commit.flush    = commit_flush_i;
    commit.vd_base  = commit_vd_base_i;
    commit.vd_nregs = commit_vd_nregs_i;
    commit.vd_new   = commit_vd_new_i;
    commit.vd_old   = commit_vd_old_i;
  end

  ncv_rename u_rename (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .uop_valid_i      (uop_valid_i),
      .uop_ready_o      (uop_ready_o),
      .uop_i            (uop),
      .rob_alloc_valid_o(alloc_valid_o),
      .rob_alloc_ready_i(alloc_ready_i),
      .rob_alloc_o      (rob_alloc),
      .rob_tail_id_i    (tail_id_i),
      .issue_valid_o    (issue_valid_o),
      .queue_ready_i    (queue_ready_i),
      .issue_uop_o      (issue_uop),
      .preg_alloc_o     (preg_alloc_o),
      .kill_valid_i     (kill_valid_i),
      .kill_all_i       (kill_all_i),
      .kill_tag_i       (kill_tag_i),
      .resolve_valid_i  (resolve_valid_i),
      .resolve_tag_i    (resolve_tag_i),
      .ckpt_valid_o     (ckpt_valid_o),
      .ckpt_rob_id_o    (ckpt_rob_id_o),
      .commit_i         (commit)
  );

  assign alloc_complete_o     = rob_alloc.complete;
  assign alloc_exc_o          = rob_alloc.exc;
  assign alloc_cause_o        = rob_alloc.cause;
  assign alloc_scalar_valid_o = rob_alloc.scalar_valid;
  assign alloc_scalar_o       = rob_alloc.scalar;
  assign alloc_vd_write_o     = rob_alloc.vd_write;
  assign alloc_is_load_o      = rob_alloc.is_load;
  assign alloc_is_store_o     = rob_alloc.is_store;
  assign alloc_vd_base_o      = rob_alloc.vd_base;
  assign alloc_vd_nregs_o     = rob_alloc.vd_nregs;
  assign alloc_vd_new_o       = rob_alloc.vd_new;
  assign alloc_vd_old_o       = rob_alloc.vd_old;
  assign alloc_tags_o         = rob_alloc.tags;

  assign issue_rob_id_o       = issue_uop.rob_id;
  assign issue_fu_o           = issue_uop.uop.fu;
  assign issue_vs1_o          = issue_uop.vs1_preg;
  assign issue_vs2_o          = issue_uop.vs2_preg;
  assign issue_vd_o           = issue_uop.vd_preg;
  assign issue_vd_old_o       = issue_uop.vd_old_preg;
  assign issue_v0_o           = issue_uop.v0_preg;

endmodule
