// ============================================================================
// ialu_tb.sv
// Flat-port wrapper of ncv_ialu for the C++ test
// ============================================================================

module ialu_tb
  import ncv_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes
) (
    input logic clk_i,
    input logic rst_ni,

    // Operand beats, index 0 is the ALU port and 1 the MUL port
    input  logic [1:0]        beat_valid_i,
    output logic [1:0]        beat_ready_o,
    input  logic [1:0][  5:0] rob_id_i,
    input  logic [1:0][  6:0] op_i,
    input  logic [1:0][  1:0] sew_i,
    input  logic [1:0][  1:0] vs2_eew_i,
    input  logic [1:0]        masked_i,
    input  logic [1:0]        vta_i,
    input  logic [1:0]        vma_i,
    input  logic [1:0][  9:0] vl_i,
    input  logic [1:0][  8:0] vstart_i,
    input  logic [1:0]        use_scalar_i,
    input  logic [1:0][ 63:0] scalar_i,
    input  logic [1:0][  1:0] vxrm_i,
    input  logic [1:0][ 47:0] vd_preg_i,
    input  logic [1:0][  3:0] egrp_i,
    input  logic [1:0]        first_i,
    input  logic [1:0]        last_i,
    input  logic [1:0][255:0] vs1_i,
    input  logic [1:0][255:0] vs2_i,
    input  logic [1:0][255:0] vd_i,
    input  logic [1:0][  3:0] vs1_poison_i,
    input  logic [1:0][  3:0] vs2_poison_i,
    input  logic [1:0][  3:0] vd_poison_i,
    input  logic [1:0][ 31:0] mask_i,
    input  logic [1:0]        mask_poison_i,

    // VRF writes
    output logic [1:0]        wr_valid_o,
    input  logic [1:0]        wr_ready_i,
    output logic [1:0][  5:0] wr_preg_o,
    output logic [1:0]        wr_beat_o,
    output logic [1:0][255:0] wr_data_o,
    output logic [1:0][  3:0] wr_poison_o,
    output logic [1:0][  5:0] wr_rob_id_o,
    output logic [1:0]        wr_last_o,

    // Status
    output logic [1:0]      status_valid_o,
    output logic [1:0][5:0] status_rob_id_o,
    output logic [1:0]      status_exc_o,
    output logic [1:0][4:0] status_cause_o,
    output logic [1:0]      status_vxsat_o,

    input logic       flush_valid_i,
    input logic       flush_all_i,
    input logic [5:0] flush_rob_id_i
);

  function automatic ncv_cfg_t unit_cfg();
    ncv_cfg_t cfg;
    cfg       = NcvCfg;
    cfg.lanes = Lanes;
    return cfg;
  endfunction

  localparam ncv_cfg_t Cfg = unit_cfg();

  opnd_beat_t  [1:0] beat;
  vrf_wr_req_t [1:0] wr;
  status_t     [1:0] status;
  flush_t            flush;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      beat[p]                 = '0;
      beat[p].ctrl.rob_id     = rob_id_i[p];
      beat[p].ctrl.fu         = p == 0 ? FuAlu : FuMul;
      beat[p].ctrl.op         = op_i[p];
      beat[p].ctrl.sew        = eew_e'(sew_i[p]);
      beat[p].ctrl.vs2_eew    = eew_e'(vs2_eew_i[p]);
      beat[p].ctrl.vd_write   = 1'b1;
      beat[p].ctrl.masked     = masked_i[p];
      beat[p].ctrl.vta        = vta_i[p];
      beat[p].ctrl.vma        = vma_i[p];
      beat[p].ctrl.vl         = vl_i[p];
      beat[p].ctrl.vstart     = vstart_i[p];
      beat[p].ctrl.use_scalar = use_scalar_i[p];
      beat[p].ctrl.scalar     = scalar_i[p];
      beat[p].ctrl.vxrm       = vxrm_i[p];
      for (int unsigned r = 0; r < MaxGroup; r++) begin
        beat[p].ctrl.vd_preg[r] = vd_preg_i[p][6*r+:6];
      end
      beat[p].egrp        = egrp_i[p];
      beat[p].first       = first_i[p];
      beat[p].last        = last_i[p];
      beat[p].vs1         = vs1_i[p];
      beat[p].vs2         = vs2_i[p];
      beat[p].vd          = vd_i[p];
      beat[p].vs1_poison  = vs1_poison_i[p];
      beat[p].vs2_poison  = vs2_poison_i[p];
      beat[p].vd_poison   = vd_poison_i[p];
      beat[p].mask        = mask_i[p];
      beat[p].mask_poison = mask_poison_i[p];
    end
    flush.valid  = flush_valid_i;
    flush.all    = flush_all_i;
    flush.rob_id = flush_rob_id_i;
  end

  ncv_ialu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alu_beat_valid_i  (beat_valid_i[0]),
      .alu_beat_ready_o  (beat_ready_o[0]),
      .alu_beat_i        (beat[0]),
      .mul_beat_valid_i  (beat_valid_i[1]),
      .mul_beat_ready_o  (beat_ready_o[1]),
      .mul_beat_i        (beat[1]),
      .alu_wr_valid_o    (wr_valid_o[0]),
      .alu_wr_ready_i    (wr_ready_i[0]),
      .alu_wr_o          (wr[0]),
      .mul_wr_valid_o    (wr_valid_o[1]),
      .mul_wr_ready_i    (wr_ready_i[1]),
      .mul_wr_o          (wr[1]),
      .alu_status_valid_o(status_valid_o[0]),
      .alu_status_o      (status[0]),
      .mul_status_valid_o(status_valid_o[1]),
      .mul_status_o      (status[1]),
      .flush_i           (flush)
  );

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      wr_preg_o[p]       = wr[p].preg;
      wr_beat_o[p]       = wr[p].beat;
      wr_data_o[p]       = wr[p].data;
      wr_poison_o[p]     = wr[p].poison;
      wr_rob_id_o[p]     = wr[p].rob_id;
      wr_last_o[p]       = wr[p].last;
      status_rob_id_o[p] = status[p].rob_id;
      status_exc_o[p]    = status[p].exc;
      status_cause_o[p]  = status[p].cause;
      status_vxsat_o[p]  = status[p].vxsat;
    end
  end

endmodule
