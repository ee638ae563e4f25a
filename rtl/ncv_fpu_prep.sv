// ============================================================================
// ncv_fpu_prep.sv
// FPU beat decode, operand selection and element policy
// ============================================================================

module ncv_fpu_prep
  import ncv_pkg::*;
(
    input opnd_beat_t beat_i,

    // FMA controls, the same for every lane
    output logic                              fma_o,
    output logic                              dual_o,
    output logic                              negate_product_o,
    output logic                              negate_addend_o,
    output logic [NumLanes-1:0][LaneBits-1:0] a_o,
    output logic [NumLanes-1:0][LaneBits-1:0] b_o,
    output logic [NumLanes-1:0][LaneBits-1:0] c_o,

    // Per 32-bit slot: take the FMA result, write ones, or keep the old value
    output logic       [2*NumLanes-1:0] take_result_o,
    output logic       [2*NumLanes-1:0] take_ones_o,
    output lane_mask_t                  poison_o,
    output elem_idx_t                   poison_elem_o,

    // Destination beat
    output logic  write_o,
    output logic  write_last_o,
    output preg_t preg_o,
    output logic  beat_o
);

  localparam int unsigned NumSlots = 2 * NumLanes;
  localparam int unsigned LaneIdxW = $clog2(NumLanes);

  localparam logic [63:0] OneDouble = 64'h3ff0_0000_0000_0000;
  localparam logic [31:0] OneSingle = 32'h3f80_0000;
  localparam logic [31:0] CanonicalNan = 32'h7fc0_0000;

  exec_ctrl_t ctrl;
  fpu_op_e    op;

  assign ctrl = beat_i.ctrl;
  assign op   = fpu_op_e'(ctrl.op);

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FormAdd,
    FormMul,
    FormMacc,
    FormMadd
  } form_e;

  logic  known;
  logic  widen;
  form_e form;

  always_comb begin
    known            = 1'b1;
    widen            = 1'b0;
    form             = FormAdd;
    negate_product_o = 1'b0;
    negate_addend_o  = 1'b0;
    case (op)
      FpuAdd:    form = FormAdd;
      FpuSub:    {form, negate_addend_o} = {FormAdd, 1'b1};
      FpuRsub:   {form, negate_product_o} = {FormAdd, 1'b1};
      FpuMul:    form = FormMul;
      FpuMacc:   form = FormMacc;
      FpuNmacc:  {form, negate_product_o, negate_addend_o} = {FormMacc, 2'b11};
      FpuMsac:   {form, negate_addend_o} = {FormMacc, 1'b1};
      FpuNmsac:  {form, negate_product_o} = {FormMacc, 1'b1};
      FpuMadd:   form = FormMadd;
      FpuNmadd:  {form, negate_product_o, negate_addend_o} = {FormMadd, 2'b11};
      FpuMsub:   {form, negate_addend_o} = {FormMadd, 1'b1};
      FpuNmsub:  {form, negate_product_o} = {FormMadd, 1'b1};
      FpuWadd:   {form, widen} = {FormAdd, 1'b1};
      FpuWsub:   {form, widen, negate_addend_o} = {FormAdd, 2'b11};
      FpuWmul:   {form, widen} = {FormMul, 1'b1};
      FpuWmacc:  {form, widen} = {FormMacc, 1'b1};
      FpuWnmacc: {form, widen, negate_product_o, negate_addend_o} = {FormMacc, 3'b111};
      FpuWmsac:  {form, widen, negate_addend_o} = {FormMacc, 2'b11};
      FpuWnmsac: {form, widen, negate_product_o} = {FormMacc, 2'b11};
      default:   known = 1'b0;
    endcase
  end

  // FP32 and FP64 only; a widening op reads FP32 and writes FP64
  logic single;

  assign single = (ctrl.sew == Ew32) && !widen;
  assign fma_o  = known && (widen ? (ctrl.sew == Ew32) : (ctrl.sew inside {Ew32, Ew64}));
  assign dual_o = single;

  // --------------------------------------------------------------------------
  // Scalar operand
  // --------------------------------------------------------------------------

  // An FP32 scalar that is not NaN-boxed reads as the canonical NaN
  logic [31:0] scalar_single;
  logic [63:0] scalar_lane;

  assign scalar_single = (ctrl.scalar[63:32] == '1) ? ctrl.scalar[31:0] : CanonicalNan;
  assign scalar_lane   = (ctrl.sew == Ew64) ? ctrl.scalar : {scalar_single, scalar_single};

  // --------------------------------------------------------------------------
  // Operand words
  // --------------------------------------------------------------------------

  // A widening op takes narrow element 4g + l for lane l, which sits in lane
  // 2 * g[0] + l / 2 of the narrow beat, half l % 2.
  logic [NumLanes-1:0][LaneBits-1:0] vs1_word;
  logic [NumLanes-1:0][LaneBits-1:0] vs2_word;
  logic [NumLanes-1:0][LaneBits-1:0] vd_word;
  logic [NumLanes-1:0]               vs1_word_poison;
  logic [NumLanes-1:0]               vs2_word_poison;
  logic                              vs2_wide;

  assign vs2_wide = ctrl.vs2_eew == Ew64;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_operand
    localparam int unsigned Half = lane % 2;
    localparam int unsigned NarrowLow = lane / 2;

    logic [LaneIdxW-1:0] narrow_lane;
    logic [        31:0] vs1_narrow;
    logic [        31:0] vs2_narrow;
    logic [        63:0] vs1_widened;
    logic [        63:0] vs2_widened;

    assign narrow_lane = beat_i.egrp[0] ? LaneIdxW'(NarrowLow + NumLanes / 2) : LaneIdxW'(NarrowLow);
    assign vs1_narrow  = ctrl.use_scalar ? scalar_single :
                         beat_i.vs1[narrow_lane*LaneBits+Half*32+:32];
    assign vs2_narrow = beat_i.vs2[narrow_lane*LaneBits+Half*32+:32];

    ncv_fpu_widen u_widen_vs1 (
        .value_i(vs1_narrow),
        .value_o(vs1_widened)
    );

    ncv_fpu_widen u_widen_vs2 (
        .value_i(vs2_narrow),
        .value_o(vs2_widened)
    );

    always_comb begin
      vd_word[lane] = beat_i.vd[lane*LaneBits+:LaneBits];
      if (!widen) begin
        vs1_word[lane]        = ctrl.use_scalar ? scalar_lane : beat_i.vs1[lane*LaneBits+:LaneBits];
        vs2_word[lane]        = beat_i.vs2[lane*LaneBits+:LaneBits];
        vs1_word_poison[lane] = !ctrl.use_scalar && beat_i.vs1_poison[lane];
        vs2_word_poison[lane] = beat_i.vs2_poison[lane];
      end else begin
        vs1_word[lane] = vs1_widened;
        vs2_word[lane] = vs2_wide ? beat_i.vs2[lane*LaneBits+:LaneBits] : vs2_widened;
        vs1_word_poison[lane] = !ctrl.use_scalar && beat_i.vs1_poison[narrow_lane];
        vs2_word_poison[lane] = vs2_wide ? beat_i.vs2_poison[lane] : beat_i.vs2_poison[narrow_lane];
      end
    end
  end

  // The product of a plain multiply is added to a zero of its own sign, which
  // leaves the rounded product and its flags unchanged in every mode.
  logic [NumLanes-1:0]               source_poison;
  logic [NumLanes-1:0][LaneBits-1:0] product_zero;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_roles
    assign product_zero[lane] = {
      vs2_word[lane][63] ^ vs1_word[lane][63],
      31'b0,
      single && (vs2_word[lane][31] ^ vs1_word[lane][31]),
      31'b0
    };

    always_comb begin
      a_o[lane]           = vs2_word[lane];
      b_o[lane]           = single ? {OneSingle, OneSingle} : OneDouble;
      c_o[lane]           = vs1_word[lane];
      source_poison[lane] = vs1_word_poison[lane] || vs2_word_poison[lane];
      case (form)
        FormMul: begin
          b_o[lane] = vs1_word[lane];
          c_o[lane] = product_zero[lane];
        end
        FormMacc: begin
          a_o[lane]           = vs1_word[lane];
          b_o[lane]           = vs2_word[lane];
          c_o[lane]           = vd_word[lane];
          source_poison[lane] = source_poison[lane] || beat_i.vd_poison[lane];
        end
        FormMadd: begin
          a_o[lane]           = vs1_word[lane];
          b_o[lane]           = vd_word[lane];
          c_o[lane]           = vs2_word[lane];
          source_poison[lane] = source_poison[lane] || beat_i.vd_poison[lane];
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Element policy
  // --------------------------------------------------------------------------

  // Slot s is the 32-bit half s % 2 of lane s / 2. With 64-bit elements
  // both halves of a lane belong to one element.
  logic [NumSlots-1:0] slot_poison;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    localparam int unsigned Lane = slot / 2;

    logic [$clog2(NumSlots)-1:0] position;
    vl_t                         element;
    logic                        body;
    logic                        mask_on;
    logic                        active;

    assign position = single ? 3'(slot) : 3'(slot / 2);
    assign element = single ? vl_t'({beat_i.egrp, position}) : vl_t'({beat_i.egrp, position[1:0]});
    assign body = (element >= vl_t'(ctrl.vstart)) && (element < ctrl.vl);
    assign mask_on = !ctrl.masked || beat_i.mask[5'(position)];
    assign active = fma_o && body && mask_on;

    assign take_result_o[slot] = active;
    assign take_ones_o[slot]   = !fma_o || (!body && (element >= ctrl.vl) && ctrl.vta) ||
                                 (body && !mask_on && ctrl.vma);

    // A kept old value carries the old word's poison, and every body element
    // of a masked op depends on the mask.
    assign slot_poison[slot] = (active && source_poison[Lane]) ||
                               (!active && !take_ones_o[slot] && beat_i.vd_poison[Lane]) ||
                               (fma_o && body && ctrl.masked && beat_i.mask_poison);
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_poison
    assign poison_o[lane] = slot_poison[2*lane] || slot_poison[2*lane+1];
  end

  always_comb begin
    poison_elem_o = '0;
    for (int slot = NumSlots - 1; slot >= 0; slot--) begin
      if (slot_poison[slot]) begin
        poison_elem_o = single ? elem_idx_t'({beat_i.egrp, 3'(slot)}) :
                                 elem_idx_t'({beat_i.egrp, 2'(slot / 2)});
      end
    end
  end

  // --------------------------------------------------------------------------
  // Destination beat
  // --------------------------------------------------------------------------

  // The FMA ops write one destination beat per element group. Other FPU ops
  // are not executed here: they write ones to each beat of their destination
  // and complete with an illegal-instruction exception.
  logic [BeatIdxW:0] dest_beats;

  assign dest_beats   = ctrl.vd_mask ? (BeatIdxW + 1)'(BeatsPerReg) :
                                       (BeatIdxW + 1)'(BeatsPerReg * emul_nregs(
      ctrl.vd_emul
  ));
  assign write_o = ctrl.vd_write && (fma_o || ({1'b0, beat_i.egrp} < dest_beats));
  assign write_last_o = fma_o ? beat_i.last : ({1'b0, beat_i.egrp} == dest_beats - 1'b1);
  assign preg_o = ctrl.vd_preg[beat_i.egrp[BeatIdxW-1:1]];
  assign beat_o = beat_i.egrp[0];

  logic unused_fields;
  assign unused_fields = ^{ctrl.rob_id, ctrl.fu, ctrl.vs1_eew, ctrl.vd_eew, ctrl.vs2_emul, ctrl.vxrm,
                           ctrl.frm, beat_i.first};

endmodule
