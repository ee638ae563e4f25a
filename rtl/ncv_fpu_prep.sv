// ============================================================================
// ncv_fpu_prep.sv
// FPU beat decode, operand selection and element policy
// ============================================================================

module ncv_fpu_prep
  import ncv_pkg::*;
(
    input opnd_beat_t beat_i,

    // Executing pipe and result shape
    output logic fma_o,
    output logic misc_o,
    output logic cvt_o,
    output logic divsqrt_o,
    output logic narrow_o,
    output logic mask_dest_o,
    output logic pair_o,

    // FMA controls, the same for every lane
    output logic negate_product_o,
    output logic negate_addend_o,

    // FMA a, b, c; misc and divide a = vs2, b = vs1; conversion a
    output logic [NumLanes-1:0][LaneBits-1:0] a_o,
    output logic [NumLanes-1:0][LaneBits-1:0] b_o,
    output logic [NumLanes-1:0][LaneBits-1:0] c_o,
    output logic [NumLanes-1:0][         1:0] select_o,

    // Slot s is half s % 2 of lane s / 2. Chunks are 16 bits of the beat.
    output logic       [ 2*NumLanes-1:0] slot_active_o,
    output logic       [ 2*NumLanes-1:0] slot_ones_o,
    output logic       [BeatBits/16-1:0] take_result_o,
    output logic       [BeatBits/16-1:0] take_ones_o,
    output logic       [            7:0] mask_old_o,
    output lane_mask_t                   poison_o,

    // Destination beat
    output logic  write_o,
    output logic  write_last_o,
    output preg_t preg_o,
    output logic  beat_o
);

  localparam int unsigned NumSlots = 2 * NumLanes;
  localparam int unsigned NumChunks = BeatBits / 16;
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

  logic  fma_known;
  logic  widen;
  form_e form;

  always_comb begin
    fma_known        = 1'b1;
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
      default:   fma_known = 1'b0;
    endcase
  end

  logic misc_known;
  logic compare;
  logic merge;

  assign misc_known = op inside {FpuMin, FpuMax, FpuSgnj, FpuSgnjn, FpuSgnjx, FpuMfeq, FpuMfne,
                                 FpuMflt, FpuMfle, FpuMfgt, FpuMfge, FpuClass, FpuMerge, FpuMv,
                                 FpuRec7, FpuRsqrt7};
  assign compare = op inside {FpuMfeq, FpuMfne, FpuMflt, FpuMfle, FpuMfgt, FpuMfge};
  assign merge = op == FpuMerge;
  assign divsqrt_o = (op inside {FpuDiv, FpuRdiv, FpuSqrt}) && (ctrl.sew inside {Ew32, Ew64});

  // Conversion shapes and the SEWs ncv_fpu_cvt builds
  logic cvt_widen;
  logic cvt_narrow;

  assign cvt_widen = op inside {FpuWcvtXuF, FpuWcvtXF, FpuWcvtRtzXuF, FpuWcvtRtzXF, FpuWcvtFXu,
                                FpuWcvtFX, FpuWcvtFF};
  assign cvt_narrow = op inside {FpuNcvtXuF, FpuNcvtXF, FpuNcvtRtzXuF, FpuNcvtRtzXF, FpuNcvtFXu,
                                 FpuNcvtFX, FpuNcvtFF, FpuNcvtRodFF};

  always_comb begin
    cvt_o = 1'b0;
    if (op inside {FpuCvtXuF, FpuCvtXF, FpuCvtRtzXuF, FpuCvtRtzXF, FpuCvtFXu, FpuCvtFX}) begin
      cvt_o = ctrl.sew inside {Ew32, Ew64};
    end else if (op inside {FpuWcvtFXu, FpuWcvtFX, FpuNcvtXuF, FpuNcvtXF, FpuNcvtRtzXuF,
                            FpuNcvtRtzXF}) begin
      cvt_o = ctrl.sew inside {Ew16, Ew32};
    end else if (op inside {FpuWcvtXuF, FpuWcvtXF, FpuWcvtRtzXuF, FpuWcvtRtzXF, FpuWcvtFF,
                            FpuNcvtFXu, FpuNcvtFX, FpuNcvtFF, FpuNcvtRodFF}) begin
      cvt_o = ctrl.sew == Ew32;
    end
  end

  // FP32 and FP64 only; a widening FMA reads FP32 and writes FP64
  logic single;
  logic execute;

  assign single      = (ctrl.sew == Ew32) && !widen;
  assign fma_o       = fma_known && (widen ? (ctrl.sew == Ew32) : (ctrl.sew inside {Ew32, Ew64}));
  assign misc_o      = misc_known && (ctrl.sew inside {Ew32, Ew64});
  assign execute     = fma_o || misc_o || cvt_o || divsqrt_o;
  assign narrow_o    = cvt_o && cvt_narrow;
  assign mask_dest_o = misc_o && compare;

  // Two elements per lane when the widest element of the op is 32 bits
  assign pair_o      = (cvt_widen || cvt_narrow) ? (ctrl.sew == Ew16) : single;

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
  // 2 * g[0] + l / 2 of the narrow beat, half l % 2. A widening conversion
  // with 16-bit sources finds its pair of elements in that same word.
  logic [NumLanes-1:0][LaneBits-1:0] vs1_word;
  logic [NumLanes-1:0][LaneBits-1:0] vs2_word;
  logic [NumLanes-1:0][LaneBits-1:0] vd_word;
  logic [NumLanes-1:0][        31:0] vs2_narrow_word;
  logic [NumLanes-1:0]               vs1_word_poison;
  logic [NumLanes-1:0]               vs2_word_poison;
  logic [NumLanes-1:0]               vs2_narrow_poison;
  logic                              vs2_wide;

  assign vs2_wide = ctrl.vs2_eew == Ew64;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_operand
    localparam int unsigned Half = lane % 2;
    localparam int unsigned NarrowLow = lane / 2;

    logic [LaneIdxW-1:0] narrow_lane;
    logic [        31:0] vs1_narrow;
    logic [        63:0] vs1_widened;
    logic [        63:0] vs2_widened;

    assign narrow_lane = beat_i.egrp[0] ? LaneIdxW'(NarrowLow + NumLanes / 2) : LaneIdxW'(NarrowLow);
    assign vs1_narrow  = ctrl.use_scalar ? scalar_single :
                         beat_i.vs1[narrow_lane*LaneBits+Half*32+:32];
    assign vs2_narrow_word[lane] = beat_i.vs2[narrow_lane*LaneBits+Half*32+:32];
    assign vs2_narrow_poison[lane] = beat_i.vs2_poison[narrow_lane];

    ncv_fpu_widen u_widen_vs1 (
        .value_i(vs1_narrow),
        .value_o(vs1_widened)
    );

    ncv_fpu_widen u_widen_vs2 (
        .value_i(vs2_narrow_word[lane]),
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
        vs2_word_poison[lane] = vs2_wide ? beat_i.vs2_poison[lane] : vs2_narrow_poison[lane];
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
      if (cvt_o) begin
        a_o[lane]           = cvt_widen ? {32'b0, vs2_narrow_word[lane]} : vs2_word[lane];
        source_poison[lane] = cvt_widen ? vs2_narrow_poison[lane] : vs2_word_poison[lane];
      end else if (misc_o || divsqrt_o) begin
        b_o[lane] = vs1_word[lane];
      end else begin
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

    // vfmerge selects by the mask bit of each element
    assign select_o[lane] = pair_o ? beat_i.mask[2*lane+:2] : {2{beat_i.mask[lane]}};
  end

  // --------------------------------------------------------------------------
  // Element policy
  // --------------------------------------------------------------------------

  // Without pairs both halves of a lane belong to one element. A mask
  // destination has an agnostic tail whatever vta says, and vfmerge takes
  // every body element whatever its mask bit.
  logic [NumSlots-1:0] slot_body;
  logic [NumSlots-1:0] slot_poison;
  logic [         1:0] mask_old_lane;

  assign mask_old_lane = pair_o ? {1'b0, beat_i.egrp[BeatIdxW-1]} : 2'd0;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    localparam int unsigned Lane = slot / 2;

    logic [$clog2(NumSlots)-1:0] position;
    vl_t                         element;
    logic                        mask_on;
    logic                        old_poison;

    assign position = pair_o ? 3'(slot) : 3'(slot / 2);
    assign element = pair_o ? vl_t'({beat_i.egrp, position}) : vl_t'({beat_i.egrp, position[1:0]});
    assign slot_body[slot] = (element >= vl_t'(ctrl.vstart)) && (element < ctrl.vl);
    assign mask_on = !ctrl.masked || beat_i.mask[5'(position)];

    assign slot_active_o[slot] = execute && slot_body[slot] && (mask_on || merge);
    assign slot_ones_o[slot] = !execute ||
        (!slot_body[slot] && (element >= ctrl.vl) && (ctrl.vta || mask_dest_o)) ||
        (slot_body[slot] && !mask_on && !merge && ctrl.vma);

    // The old element sits in the destination lane of this slot, which for a
    // narrowing result is in the half of the beat this group fills.
    always_comb begin
      if (mask_dest_o) begin
        old_poison = beat_i.vd_poison[mask_old_lane];
      end else if (narrow_o) begin
        old_poison = beat_i.vd_poison[2*beat_i.egrp[0]+slot/4];
      end else begin
        old_poison = beat_i.vd_poison[Lane];
      end
    end

    // A kept old value carries the old word's poison, and every body element
    // of a masked op depends on the mask.
    assign slot_poison[slot] = (slot_active_o[slot] && source_poison[Lane]) ||
                               (!slot_active_o[slot] && !slot_ones_o[slot] && old_poison) ||
                               (execute && slot_body[slot] && ctrl.masked && beat_i.mask_poison);
  end

  // Chunk c takes slot c / 2. A narrowing group fills half g[0] of its
  // destination beat from slot c % 8 and leaves the other half to its
  // neighbour group.
  for (genvar chunk = 0; chunk < NumChunks; chunk++) begin : g_chunk
    logic own;
    logic [$clog2(NumSlots)-1:0] slot;

    assign own = !narrow_o || (chunk / 8 == int'(beat_i.egrp[0]));
    assign slot = narrow_o ? 3'(chunk % 8) : 3'(chunk / 2);

    assign take_result_o[chunk] = own && slot_active_o[slot];
    assign take_ones_o[chunk] = own && slot_ones_o[slot];
  end

  always_comb begin
    poison_o = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (mask_dest_o) begin
        poison_o[mask_old_lane] = poison_o[mask_old_lane] || slot_poison[slot];
      end else if (narrow_o) begin
        poison_o[2*beat_i.egrp[0]+slot/4] = poison_o[2*beat_i.egrp[0]+slot/4] || slot_poison[slot];
      end else begin
        poison_o[slot/2] = poison_o[slot/2] || slot_poison[slot];
      end
    end
  end

  // Old mask bits of this group's elements
  logic [7:0] mask_offset;

  assign mask_offset = pair_o ? {1'b0, beat_i.egrp, 3'b0} : {2'b0, beat_i.egrp, 2'b0};
  assign mask_old_o  = 8'(beat_i.vd >> mask_offset);

  // --------------------------------------------------------------------------
  // Destination beat
  // --------------------------------------------------------------------------

  // A narrowing result writes on odd groups and a compare writes the mask
  // tail beat on its first group and beat 0 on its last. An op that is not
  // executed here writes ones to each beat of its destination and completes
  // with an illegal-instruction exception.
  logic [BeatIdxW:0] dest_beats;

  assign dest_beats = ctrl.vd_mask ? (BeatIdxW + 1)'(BeatsPerReg) :
                                     (BeatIdxW + 1)'(BeatsPerReg * emul_nregs(
      ctrl.vd_emul
  ));

  always_comb begin
    write_o      = ctrl.vd_write;
    write_last_o = beat_i.last;
    preg_o       = ctrl.vd_preg[beat_i.egrp[BeatIdxW-1:1]];
    beat_o       = beat_i.egrp[0];
    if (!execute) begin
      write_o      = ctrl.vd_write && ({1'b0, beat_i.egrp} < dest_beats);
      write_last_o = {1'b0, beat_i.egrp} == dest_beats - 1'b1;
    end else if (narrow_o) begin
      write_o = ctrl.vd_write && beat_i.egrp[0];
      preg_o  = ctrl.vd_preg[{1'b0, beat_i.egrp[BeatIdxW-1:2]}];
      beat_o  = beat_i.egrp[1];
    end else if (mask_dest_o) begin
      write_o = ctrl.vd_write && (beat_i.first || beat_i.last);
      preg_o  = ctrl.vd_preg[0];
      beat_o  = !beat_i.last;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{ctrl.rob_id, ctrl.fu, ctrl.vs1_eew, ctrl.vd_eew, ctrl.vs2_emul, ctrl.vxrm,
                           ctrl.frm};

endmodule
