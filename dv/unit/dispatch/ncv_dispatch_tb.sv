// ============================================================================
// ncv_dispatch_tb.sv
// Unit test top for dispatch with flat micro-op fields
// ============================================================================

module ncv_dispatch_tb
  import ncv_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host dispatch
    input  logic        dispatch_valid_i,
    output logic        dispatch_ready_o,
    input  logic [31:0] insn_i,
    input  logic [63:0] rs1_i,
    input  logic [63:0] rs2_i,
    input  logic [ 8:0] vtype_i,
    input  logic [ 9:0] vl_i,
    input  logic [ 8:0] vstart_i,
    input  logic [ 2:0] frm_i,
    input  logic [ 1:0] vxrm_i,
    input  logic [ 3:0] tags_i,

    // Kill, resolve and unit state
    input logic       kill_valid_i,
    input logic       kill_all_i,
    input logic [1:0] kill_tag_i,
    input logic       resolve_valid_i,
    input logic [1:0] resolve_tag_i,
    input logic       vrf_init_done_i,
    input logic [3:0] ckpt_valid_i,
    input logic       flush_valid_i,
    input logic       flush_all_i,
    input logic [5:0] flush_rob_id_i,

    // Micro-op
    output logic        uop_valid_o,
    input  logic        uop_ready_i,
    output logic [ 2:0] fu_o,
    output logic [ 6:0] op_o,
    output logic        illegal_o,
    output logic [11:0] vs1_o,
    output logic [11:0] vs2_o,
    output logic [11:0] vd_o,
    output logic        vd_write_o,
    output logic        vd_read_o,
    output logic        masked_o,
    output logic        use_scalar_o,
    output logic [63:0] scalar_o,
    output logic [63:0] scalar2_o,
    output logic [ 1:0] sew_o,
    output logic [ 2:0] lmul_o,
    output logic        vta_o,
    output logic        vma_o,
    output logic [ 9:0] vl_o,
    output logic [ 8:0] vstart_o,
    output logic        no_exec_o,
    output logic        scalar_dest_o,
    output logic [ 1:0] mem_mop_o,
    output logic [ 1:0] mem_kind_o,
    output logic [ 2:0] mem_nf_o,
    output logic [ 3:0] tags_o
);

  ncv_dispatch_req_t req;
  flush_t            flush;
  uop_t              uop;

  always_comb begin
    req.insn   = insn_i;
    req.rs1    = rs1_i;
    req.rs2    = rs2_i;
    req.vtype  = vtype_t'(vtype_i);
    req.vl     = vl_i;
    req.vstart = vstart_i;
    req.frm    = frm_i;
    req.vxrm   = vxrm_i;
    req.tags   = tags_i;
  end

  assign flush.valid  = flush_valid_i;
  assign flush.all    = flush_all_i;
  assign flush.rob_id = flush_rob_id_i;

  ncv_dispatch u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_req_i  (req),
      .kill_valid_i    (kill_valid_i),
      .kill_all_i      (kill_all_i),
      .kill_tag_i      (kill_tag_i),
      .resolve_valid_i (resolve_valid_i),
      .resolve_tag_i   (resolve_tag_i),
      .vrf_init_done_i (vrf_init_done_i),
      .ckpt_valid_i    (ckpt_valid_i),
      .flush_i         (flush),
      .uop_valid_o     (uop_valid_o),
      .uop_ready_i     (uop_ready_i),
      .uop_o           (uop)
  );

  assign fu_o          = uop.fu;
  assign op_o          = uop.op;
  assign illegal_o     = uop.illegal;
  assign vs1_o         = uop.vs1;
  assign vs2_o         = uop.vs2;
  assign vd_o          = uop.vd;
  assign vd_write_o    = uop.vd_write;
  assign vd_read_o     = uop.vd_read;
  assign masked_o      = uop.masked;
  assign use_scalar_o  = uop.use_scalar;
  assign scalar_o      = uop.scalar;
  assign scalar2_o     = uop.scalar2;
  assign sew_o         = uop.sew;
  assign lmul_o        = uop.lmul;
  assign vta_o         = uop.vta;
  assign vma_o         = uop.vma;
  assign vl_o          = uop.vl;
  assign vstart_o      = uop.vstart;
  assign no_exec_o     = uop.no_exec;
  assign scalar_dest_o = uop.scalar_dest;
  assign mem_mop_o     = uop.mem.mop;
  assign mem_kind_o    = uop.mem.kind;
  assign mem_nf_o      = uop.mem.nf;
  assign tags_o        = uop.tags;

  logic unused_uop;
  assign unused_uop = ^{uop.frm, uop.vxrm};

endmodule
