// ============================================================================
// ncv_ialu_pkg.sv
// Integer unit lane controls and helpers
// ============================================================================

package ncv_ialu_pkg;

  import ncv_pkg::*;

  // --------------------------------------------------------------------------
  // Lane geometry
  // --------------------------------------------------------------------------

  localparam int unsigned WordBits = 64;
  localparam int unsigned WordBytes = WordBits / 8;
  localparam int unsigned ShiftBits = 6;

  typedef logic [WordBits-1:0] lane_word_t;
  typedef logic [WordBytes-1:0] lane_flags_t;

  // Element width of one lane operation (8 << code)
  typedef enum logic [1:0] {
    ELEM_8  = 2'd0,
    ELEM_16 = 2'd1,
    ELEM_32 = 2'd2,
    ELEM_64 = 2'd3
  } elem_size_e;

  // Operand extension factor (vf2, vf4, vf8 and widening sources)
  typedef enum logic [1:0] {
    EXT_NONE = 2'd0,
    EXT_VF2  = 2'd1,
    EXT_VF4  = 2'd2,
    EXT_VF8  = 2'd3
  } ext_factor_e;

  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  // --------------------------------------------------------------------------
  // ALU lane
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    ALU_ADD   = 5'd0,
    ALU_SUB   = 5'd1,
    ALU_RSUB  = 5'd2,
    ALU_ADC   = 5'd3,
    ALU_SBC   = 5'd4,
    ALU_MADC  = 5'd5,
    ALU_MSBC  = 5'd6,
    ALU_AND   = 5'd7,
    ALU_OR    = 5'd8,
    ALU_XOR   = 5'd9,
    ALU_SLL   = 5'd10,
    ALU_SRL   = 5'd11,
    ALU_SRA   = 5'd12,
    ALU_SEQ   = 5'd13,
    ALU_SNE   = 5'd14,
    ALU_SLTU  = 5'd15,
    ALU_SLT   = 5'd16,
    ALU_SLEU  = 5'd17,
    ALU_SLE   = 5'd18,
    ALU_SGTU  = 5'd19,
    ALU_SGT   = 5'd20,
    ALU_MINU  = 5'd21,
    ALU_MIN   = 5'd22,
    ALU_MAXU  = 5'd23,
    ALU_MAX   = 5'd24,
    ALU_MERGE = 5'd25,
    ALU_MOVE  = 5'd26,
    ALU_EXT   = 5'd27
  } lane_op_e;

  // Fixed-point operations of the two-stage path
  typedef enum logic [3:0] {
    FIX_SADDU  = 4'd0,
    FIX_SADD   = 4'd1,
    FIX_SSUBU  = 4'd2,
    FIX_SSUB   = 4'd3,
    FIX_AADDU  = 4'd4,
    FIX_AADD   = 4'd5,
    FIX_ASUBU  = 4'd6,
    FIX_ASUB   = 4'd7,
    FIX_SSRL   = 4'd8,
    FIX_SSRA   = 4'd9,
    FIX_NCLIPU = 4'd10,
    FIX_NCLIP  = 4'd11
  } fix_op_e;

  // The element size is the width the adder and shifter work at. Widening
  // and narrowing operations give the wide size, with the narrow operands
  // packed in the low half of the lane word.
  typedef struct packed {
    lane_op_e    op;
    elem_size_e  size;
    ext_factor_e src2_ext;
    logic        src2_signed;
    logic        src1_ext;
    logic        src1_signed;
    logic        use_mask;
    logic        narrow;
  } alu_ctrl_t;

  typedef struct packed {
    fix_op_e    op;
    elem_size_e size;
    vxrm_e      vxrm;
  } fix_ctrl_t;

  // --------------------------------------------------------------------------
  // Multiply lane
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    MUL_LOW  = 2'd0,
    MUL_HIGH = 2'd1,
    MUL_FRAC = 2'd2
  } mul_part_e;

  // Size is the source element width. A widening operation takes its
  // sources packed in the low half and returns the full product.
  typedef struct packed {
    mul_part_e  part;
    elem_size_e size;
    logic       a_signed;
    logic       b_signed;
    logic       widen;
    logic       accumulate;
    logic       negate;
    vxrm_e      vxrm;
  } mul_ctrl_t;

  // --------------------------------------------------------------------------
  // Divide lane
  // --------------------------------------------------------------------------

  typedef struct packed {
    elem_size_e size;
    logic       is_signed;
    logic       remainder;
  } div_ctrl_t;

  // --------------------------------------------------------------------------
  // Multiply pipe decode
  // --------------------------------------------------------------------------

  // The source factor is 1 for widening forms, whose sources are half
  // the width of the work EEW
  typedef struct packed {
    mul_ctrl_t  mul;
    div_ctrl_t  div;
    logic       is_div;
    logic       is_widen;
    logic       vd_multiplicand;
    logic [1:0] src_factor;
  } mul_decode_t;

  // a is vs2 (vd for vmadd and vnmsub), b is vs1 or the scalar
  function automatic mul_decode_t mul_decode(op_t code, eew_e sew, logic [1:0] vxrm);
    mul_op_e     op;
    mul_decode_t decode;
    op = mul_op_e'(code);
    decode.is_div = op inside {MulDivu, MulDiv, MulRemu, MulRem};
    decode.is_widen        = op inside {MulWmul, MulWmulu, MulWmulsu, MulWmaccu, MulWmacc,
                                         MulWmaccsu, MulWmaccus};
    decode.vd_multiplicand = op inside {MulMadd, MulNmsub};
    decode.src_factor = decode.is_widen ? 2'd1 : 2'd0;

    decode.mul.part = MUL_LOW;
    decode.mul.size = elem_size_e'(sew);
    decode.mul.a_signed = 1'b0;
    decode.mul.b_signed = 1'b0;
    decode.mul.widen = decode.is_widen;
    decode.mul.accumulate = op inside {MulMacc, MulNmsac, MulMadd, MulNmsub, MulWmaccu, MulWmacc,
                                       MulWmaccsu, MulWmaccus};
    decode.mul.negate = op inside {MulNmsac, MulNmsub};
    decode.mul.vxrm = vxrm_e'(vxrm);
    unique case (op)
      MulMulh: begin
        decode.mul.part     = MUL_HIGH;
        decode.mul.a_signed = 1'b1;
        decode.mul.b_signed = 1'b1;
      end
      MulMulhu:   decode.mul.part = MUL_HIGH;
      MulMulhsu: begin
        decode.mul.part     = MUL_HIGH;
        decode.mul.a_signed = 1'b1;
      end
      MulSmul: begin
        decode.mul.part     = MUL_FRAC;
        decode.mul.a_signed = 1'b1;
        decode.mul.b_signed = 1'b1;
      end
      MulWmul, MulWmacc: begin
        decode.mul.a_signed = 1'b1;
        decode.mul.b_signed = 1'b1;
      end
      MulWmulsu:  decode.mul.a_signed = 1'b1;
      MulWmaccsu: decode.mul.b_signed = 1'b1;
      MulWmaccus: decode.mul.a_signed = 1'b1;
      default:    ;
    endcase

    decode.div.size      = elem_size_e'(sew);
    decode.div.is_signed = op inside {MulDiv, MulRem};
    decode.div.remainder = op inside {MulRemu, MulRem};
    return decode;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Bytes that hold the top of their element
  function automatic lane_flags_t element_top_bytes(elem_size_e size);
    unique case (size)
      ELEM_8:  return 8'hff;
      ELEM_16: return 8'haa;
      ELEM_32: return 8'h88;
      default: return 8'h80;
    endcase
  endfunction

  // One flag per element of the lane, indexed by element
  function automatic lane_flags_t element_slots(elem_size_e size);
    unique case (size)
      ELEM_8:  return 8'hff;
      ELEM_16: return 8'h0f;
      ELEM_32: return 8'h03;
      default: return 8'h01;
    endcase
  endfunction

  // Top bit of the element that holds each byte
  function automatic lane_flags_t element_msb(lane_word_t value, elem_size_e size);
    lane_flags_t result;
    for (int unsigned u = 0; u < WordBytes; u++) begin
      unique case (size)
        ELEM_8:  result[u] = value[8*u+7];
        ELEM_16: result[u] = value[8*(u|1)+7];
        ELEM_32: result[u] = value[8*(u|3)+7];
        default: result[u] = value[WordBits-1];
      endcase
    end
    return result;
  endfunction

  // Bottom bit of the element that holds each byte
  function automatic lane_flags_t element_lsb(lane_word_t value, elem_size_e size);
    lane_flags_t result;
    for (int unsigned u = 0; u < WordBytes; u++) begin
      unique case (size)
        ELEM_8:  result[u] = value[8*u];
        ELEM_16: result[u] = value[8*(u&~1)];
        ELEM_32: result[u] = value[8*(u&~3)];
        default: result[u] = value[0];
      endcase
    end
    return result;
  endfunction

  // OR of each element's byte flags, copied to every byte of the element
  function automatic lane_flags_t element_or(lane_flags_t flags, elem_size_e size);
    lane_flags_t result;
    unique case (size)
      ELEM_8:  result = flags;
      ELEM_16: for (int unsigned k = 0; k < 4; k++) result[2*k+:2] = {2{|flags[2*k+:2]}};
      ELEM_32: for (int unsigned k = 0; k < 2; k++) result[4*k+:4] = {4{|flags[4*k+:4]}};
      default: result = {WordBytes{|flags}};
    endcase
    return result;
  endfunction

  // AND of each element's byte flags, copied to every byte of the element
  function automatic lane_flags_t element_and(lane_flags_t flags, elem_size_e size);
    return ~element_or(~flags, size);
  endfunction

  // Flag of each element's top byte, indexed by element
  function automatic lane_flags_t top_byte_to_element(lane_flags_t flags, elem_size_e size);
    unique case (size)
      ELEM_8:  return flags;
      ELEM_16: return {4'h0, flags[7], flags[5], flags[3], flags[1]};
      ELEM_32: return {6'h00, flags[7], flags[3]};
      default: return {7'h00, flags[7]};
    endcase
  endfunction

  // Element-indexed flags copied to every byte of their element
  function automatic lane_flags_t element_to_bytes(lane_flags_t flags, elem_size_e size);
    unique case (size)
      ELEM_8:  return flags;
      ELEM_16: return {{2{flags[3]}}, {2{flags[2]}}, {2{flags[1]}}, {2{flags[0]}}};
      ELEM_32: return {{4{flags[1]}}, {4{flags[0]}}};
      default: return {WordBytes{flags[0]}};
    endcase
  endfunction

  // Byte flags widened to a bit mask
  function automatic lane_word_t bytes_to_bits(lane_flags_t flags);
    lane_word_t result;
    for (int unsigned i = 0; i < WordBits; i++) begin
      result[i] = flags[i/8];
    end
    return result;
  endfunction

  // Elements of a wide size cut to their low halves and packed at the bottom
  function automatic lane_word_t pack_narrow(lane_word_t value, elem_size_e wide_size);
    lane_word_t result;
    result = '0;
    unique case (wide_size)
      ELEM_16: for (int unsigned k = 0; k < 4; k++) result[8*k+:8] = value[16*k+:8];
      ELEM_32: for (int unsigned k = 0; k < 2; k++) result[16*k+:16] = value[32*k+:16];
      ELEM_64: result[31:0] = value[31:0];
      default: result = value;
    endcase
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Beat helpers
  // --------------------------------------------------------------------------

  localparam int unsigned GroupElems = BeatBytes;

  typedef logic [GroupElems-1:0] group_flags_t;

  // Per element of one element group: written with the new value, with all
  // ones, or (neither set) kept from the old destination
  typedef struct packed {
    group_flags_t take_new;
    group_flags_t take_ones;
  } elem_policy_t;

  function automatic elem_policy_t element_policy(
      logic [ElemW:0] base, logic [5:0] count, vl_t vl, elem_idx_t vstart, logic whole,
      group_flags_t mask, logic predicated, logic vta, logic vma);
    elem_policy_t policy;
    for (int unsigned j = 0; j < GroupElems; j++) begin
      logic [ElemW+1:0] index;
      logic             in_group;
      logic             prestart;
      logic             tail;
      logic             active;
      index               = (ElemW + 2)'(base) + (ElemW + 2)'(j);
      in_group            = 6'(j) < count;
      prestart            = index < (ElemW + 2)'(vstart);
      tail                = !whole && index >= (ElemW + 2)'(vl);
      active              = !predicated || mask[j];
      policy.take_new[j]  = in_group && !prestart && !tail && active;
      policy.take_ones[j] = in_group && ((tail && vta) || (!prestart && !tail && !active && vma));
    end
    return policy;
  endfunction

  // Lane word of an operand beat, or of the part of a narrower operand
  // beat that feeds this element group (packed at the bottom)
  function automatic lane_word_t part_select(beat_t beat, logic [1:0] factor, logic [2:0] egrp,
                                             logic [1:0] lane);
    unique case (factor)
      2'd1:    return {32'h0, beat[128*egrp[0]+32*lane+:32]};
      2'd2:    return {48'h0, beat[64*egrp[1:0]+16*lane+:16]};
      2'd3:    return {56'h0, beat[32*egrp[2:0]+8*lane+:8]};
      default: return beat[64*lane+:64];
    endcase
  endfunction

  // The pieces of a beat that part_select can hand to one lane, placed so
  // that a lane-independent select picks them (lane_source_select)
  function automatic beat_t lane_sources(beat_t beat, int unsigned lane);
    beat_t sources;
    sources[63:0] = beat[64*lane+:64];
    for (int unsigned e = 0; e < 2; e++) sources[64+32*e+:32] = beat[128*e+32*lane+:32];
    for (int unsigned e = 0; e < 4; e++) sources[128+16*e+:16] = beat[64*e+16*lane+:16];
    for (int unsigned e = 0; e < 8; e++) sources[192+8*e+:8] = beat[32*e+8*lane+:8];
    return sources;
  endfunction

  // part_select of the lane whose pieces lane_sources gathered
  function automatic lane_word_t lane_source_select(beat_t sources, logic [1:0] factor,
                                                    logic [2:0] egrp);
    unique case (factor)
      2'd1:    return {32'h0, sources[64+32*egrp[0]+:32]};
      2'd2:    return {48'h0, sources[128+16*egrp[1:0]+:16]};
      2'd3:    return {56'h0, sources[192+8*egrp[2:0]+:8]};
      default: return sources[63:0];
    endcase
  endfunction

  // Source lane that feeds the given lane through part_select
  function automatic logic [1:0] part_lane(logic [1:0] factor, logic [2:0] egrp, logic [1:0] lane);
    logic [4:0] position;
    position = ({2'b00, egrp} << 2) + 5'(lane);
    unique case (factor)
      2'd1:    return 2'((position & 5'h07) >> 1);
      2'd2:    return 2'((position & 5'h0f) >> 2);
      2'd3:    return 2'((position & 5'h1f) >> 3);
      default: return 2'(lane);
    endcase
  endfunction

  function automatic lane_word_t replicate(xlen_t scalar, eew_e eew);
    unique case (eew)
      Ew8:     return {8{scalar[7:0]}};
      Ew16:    return {4{scalar[15:0]}};
      Ew32:    return {2{scalar[31:0]}};
      default: return scalar;
    endcase
  endfunction

  // Element flags of a group widened to its bytes at the given EEW
  function automatic logic [BeatBytes-1:0] group_bytes(group_flags_t flags, eew_e eew);
    logic [BeatBytes-1:0] bytes;
    for (int unsigned b = 0; b < BeatBytes; b++) begin
      unique case (eew)
        Ew8:     bytes[b] = flags[b];
        Ew16:    bytes[b] = flags[b/2];
        Ew32:    bytes[b] = flags[b/4];
        default: bytes[b] = flags[b/8];
      endcase
    end
    return bytes;
  endfunction

  typedef lane_flags_t [NumLanes-1:0] lane_elems_t;

  // Element flags of a group split over the lanes, each lane from element 0
  function automatic lane_elems_t split_lanes(group_flags_t flags, eew_e eew);
    lane_elems_t lanes;
    lanes = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      unique case (eew)
        Ew8:     lanes[l] = flags[8*l+:8];
        Ew16:    lanes[l][3:0] = flags[4*l+:4];
        Ew32:    lanes[l][1:0] = flags[2*l+:2];
        default: lanes[l][0] = flags[l];
      endcase
    end
    return lanes;
  endfunction

  // Element flags of every lane gathered into group order
  function automatic group_flags_t join_lanes(lane_elems_t lanes, eew_e eew);
    group_flags_t flags;
    flags = '0;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      unique case (eew)
        Ew8:     flags[8*l+:8] = lanes[l];
        Ew16:    flags[4*l+:4] = lanes[l][3:0];
        Ew32:    flags[2*l+:2] = lanes[l][1:0];
        default: flags[l] = lanes[l][0];
      endcase
    end
    return flags;
  endfunction

  function automatic beat_t byte_bits(logic [BeatBytes-1:0] bytes);
    beat_t bits;
    for (int unsigned i = 0; i < BeatBits; i++) bits[i] = bytes[i/8];
    return bits;
  endfunction

endpackage
