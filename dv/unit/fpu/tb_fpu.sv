// ============================================================================
// tb_fpu.sv
// Testbench top for the ncv_fpu unit test
// ============================================================================

module tb_fpu
  import ncv_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                               beat_valid_i,
    output logic                               beat_ready_o,
    input  logic [      RobIdW-1:0]            rob_id_i,
    input  logic [         OpW-1:0]            op_i,
    input  logic [             1:0]            sew_i,
    input  logic [             1:0]            vs2_eew_i,
    input  logic [             2:0]            lmul_i,
    input  logic [             2:0]            vd_emul_i,
    input  logic                               vd_mask_i,
    input  logic [         VlW-1:0]            vl_i,
    input  logic [       ElemW-1:0]            vstart_i,
    input  logic                               masked_i,
    input  logic                               vta_i,
    input  logic                               vma_i,
    input  logic                               use_scalar_i,
    input  logic [            63:0]            scalar_i,
    input  logic [             2:0]            frm_i,
    input  logic [    MaxGroup-1:0][PregW-1:0] vd_preg_i,
    input  logic [    BeatIdxW-1:0]            egrp_i,
    input  logic                               first_i,
    input  logic                               last_i,
    input  logic [    BeatBits-1:0]            vs1_i,
    input  logic [    NumLanes-1:0]            vs1_poison_i,
    input  logic [    BeatBits-1:0]            vs2_i,
    input  logic [    NumLanes-1:0]            vs2_poison_i,
    input  logic [    BeatBits-1:0]            vd_i,
    input  logic [    NumLanes-1:0]            vd_poison_i,
    input  logic [MaxBeatElems-1:0]            mask_i,
    input  logic                               mask_poison_i,

    output logic                wr_valid_o,
    input  logic                wr_ready_i,
    output logic [   PregW-1:0] wr_preg_o,
    output logic                wr_beat_o,
    output logic [BeatBits-1:0] wr_data_o,
    output logic [NumLanes-1:0] wr_poison_o,
    output logic [  RobIdW-1:0] wr_rob_id_o,
    output logic                wr_last_o,

    output logic              status_valid_o,
    output logic [RobIdW-1:0] status_rob_id_o,
    output logic              status_exc_o,
    output logic [       4:0] status_cause_o,
    output logic [ ElemW-1:0] status_exc_elem_o,
    output logic [       4:0] status_fflags_o,

    input logic              flush_valid_i,
    input logic              flush_all_i,
    input logic [RobIdW-1:0] flush_rob_id_i
);

  function automatic ncv_cfg_t lane_cfg();
    ncv_cfg_t cfg;
    cfg       = NcvCfg;
    cfg.lanes = Lanes;
    return cfg;
  endfunction

  localparam ncv_cfg_t FpuCfg = lane_cfg();

  opnd_beat_t  beat;
  vrf_wr_req_t wr;
  status_t     status;
  flush_t      flush;

  always_comb begin
    beat                 = '0;
    beat.ctrl.rob_id     = rob_id_i;
    beat.ctrl.fu         = FuFpu;
    beat.ctrl.op         = op_i;
    beat.ctrl.sew        = eew_e'(sew_i);
    beat.ctrl.vs1_eew    = eew_e'(sew_i);
    beat.ctrl.vs2_eew    = eew_e'(vs2_eew_i);
    beat.ctrl.vs2_emul   = lmul_i;
    beat.ctrl.vd_emul    = vd_emul_i;
    beat.ctrl.vd_mask    = vd_mask_i;
    beat.ctrl.vd_write   = 1'b1;
    beat.ctrl.masked     = masked_i;
    beat.ctrl.vta        = vta_i;
    beat.ctrl.vma        = vma_i;
    beat.ctrl.vl         = vl_i;
    beat.ctrl.vstart     = vstart_i;
    beat.ctrl.use_scalar = use_scalar_i;
    beat.ctrl.scalar     = scalar_i;
    beat.ctrl.frm        = frm_i;
    beat.ctrl.vd_preg    = vd_preg_i;
    beat.egrp            = egrp_i;
    beat.first           = first_i;
    beat.last            = last_i;
    beat.vs1             = vs1_i;
    beat.vs1_poison      = vs1_poison_i;
    beat.vs2             = vs2_i;
    beat.vs2_poison      = vs2_poison_i;
    beat.vd              = vd_i;
    beat.vd_poison       = vd_poison_i;
    beat.mask            = mask_i;
    beat.mask_poison     = mask_poison_i;
  end

  assign flush.valid  = flush_valid_i;
  assign flush.all    = flush_all_i;
  assign flush.rob_id = flush_rob_id_i;

  ncv_fpu #(
      .Cfg(FpuCfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .beat_valid_i  (beat_valid_i),
      .beat_ready_o  (beat_ready_o),
      .beat_i        (beat),
      .wr_valid_o    (wr_valid_o),
      .wr_ready_i    (wr_ready_i),
      .wr_o          (wr),
      .status_valid_o(status_valid_o),
      .status_o      (status),
      .flush_i       (flush)
  );

  assign wr_preg_o         = wr.preg;
  assign wr_beat_o         = wr.beat;
  assign wr_data_o         = wr.data;
  assign wr_poison_o       = wr.poison;
  assign wr_rob_id_o       = wr.rob_id;
  assign wr_last_o         = wr.last;
  assign status_rob_id_o   = status.rob_id;
  assign status_exc_o      = status.exc;
  assign status_cause_o    = status.cause;
  assign status_exc_elem_o = status.exc_elem;
  assign status_fflags_o   = status.fflags;

  logic unused_status;
  assign unused_status = ^{status.vl_trim, status.trim_vl, status.vxsat, status.scalar_valid,
                           status.scalar};

endmodule
