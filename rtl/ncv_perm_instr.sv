// ============================================================================
// ncv_perm_instr.sv
// Instruction and mask registers of the permutation unit
// ============================================================================

module ncv_perm_instr
  import ncv_pkg::*;
  import ncv_perm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepted micro-op and its decode
    input logic  accept_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input ruop_t uop_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input vl_t   vlmax_i,
    input vl_t   offset_i,

    // v0 beats, low half first
    input logic        mask_load_i,
    input vrf_rd_rsp_t mask_i,

    output perm_op_e                     op_o,
    output perm_instr_t                  instr_o,
    output logic        [      Vlen-1:0] mask_o,
    output logic        [2*NumLanes-1:0] mask_poison_o,
    output logic                         mask_last_o
);

  perm_op_e                     op_q;
  perm_instr_t                  instr_q;
  logic        [      Vlen-1:0] mask_q;
  logic        [2*NumLanes-1:0] mask_poison_q;
  logic                         mask_half_q;

  // --------------------------------------------------------------------------
  // Instruction register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q    <= PermSlideup;
      instr_q <= '0;
    end else if (accept_i) begin
      op_q                <= perm_op_e'(uop_i.uop.op);
      instr_q.rob_id      <= uop_i.rob_id;
      instr_q.sew         <= uop_i.uop.sew;
      instr_q.masked      <= uop_i.uop.masked;
      instr_q.vta         <= uop_i.uop.vta;
      instr_q.vma         <= uop_i.uop.vma;
      instr_q.vd_read     <= uop_i.uop.vd_read;
      instr_q.vl          <= uop_i.uop.vl;
      instr_q.vstart      <= uop_i.uop.vstart;
      instr_q.vlmax       <= vlmax_i;
      instr_q.offset      <= offset_i;
      instr_q.scalar      <= uop_i.uop.scalar;
      instr_q.use_scalar  <= uop_i.uop.use_scalar;
      instr_q.frm         <= uop_i.uop.frm;
      instr_q.vd_preg     <= uop_i.vd_preg;
      instr_q.vs2_preg    <= uop_i.vs2_preg;
      instr_q.vd_old_preg <= uop_i.vd_old_preg;
    end
  end

  // --------------------------------------------------------------------------
  // Mask register
  // --------------------------------------------------------------------------

  // An unmasked instruction keeps the all-ones mask set at accept
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q        <= '0;
      mask_poison_q <= '0;
      mask_half_q   <= 1'b0;
    end else if (accept_i) begin
      mask_q        <= '1;
      mask_poison_q <= '0;
      mask_half_q   <= 1'b0;
    end else if (mask_load_i) begin
      if (mask_half_q) begin
        mask_q[Vlen-1:BeatBits]              <= mask_i.data;
        mask_poison_q[2*NumLanes-1:NumLanes] <= mask_i.poison;
      end else begin
        mask_q[BeatBits-1:0]        <= mask_i.data;
        mask_poison_q[NumLanes-1:0] <= mask_i.poison;
      end
      mask_half_q <= !mask_half_q;
    end
  end

  assign op_o          = op_q;
  assign instr_o       = instr_q;
  assign mask_o        = mask_q;
  assign mask_poison_o = mask_poison_q;
  assign mask_last_o   = mask_half_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  accept_excludes_mask_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !mask_load_i);
`endif

endmodule
