// ============================================================================
// perm_model_pkg.sv
// Instruction semantics of the permutation unit
// ============================================================================

// Written from the RISC-V V extension 1.0, sections 14.1, 14.2, 15 and 16.1
// to 16.5.
// Agnostic elements are expected as all ones, as the unit writes them.
package perm_model_pkg;

  import ncv_pkg::*;

  localparam int RegBytes = 64;
  localparam int NumRegs = 64;

  typedef logic [8*RegBytes-1:0] vreg_t;

  typedef struct {
    perm_op_e    op;
    int          sew_bytes;
    int          lmul_code;
    int          vl;
    int          vstart;
    logic        masked;
    logic        vta;
    logic        vma;
    logic        use_scalar;
    logic [63:0] scalar;
    int          vs1;
    int          vs2;
    int          vd_old;
    int          v0;
  } inst_t;

  typedef struct {
    vreg_t       regs[MaxGroup];
    int          nregs;
    logic        scalar_valid;
    logic [63:0] scalar;
  } result_t;

  // --------------------------------------------------------------------------
  // Group geometry
  // --------------------------------------------------------------------------

  function automatic int group_regs(int lmul_code);
    case (lmul_code)
      1:       return 2;
      2:       return 4;
      3:       return 8;
      default: return 1;
    endcase
  endfunction

  // Eighths of a register, so fractional groups stay integer
  function automatic int lmul_eighths(int lmul_code);
    case (lmul_code)
      0:       return 8;
      1:       return 16;
      2:       return 32;
      3:       return 64;
      5:       return 1;
      6:       return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int vlmax(int sew_bytes, int lmul_code);
    return (RegBytes / sew_bytes) * lmul_eighths(lmul_code) / 8;
  endfunction

  // --------------------------------------------------------------------------
  // Element access
  // --------------------------------------------------------------------------

  function automatic logic [63:0] get_elem(const ref vreg_t vrf[NumRegs], input int base,
                                           input int width, input int index);
    int          byte_addr = index * width;
    logic [63:0] value = '0;
    for (int b = 0; b < width; b++) begin
      value[8*b+:8] = vrf[base+(byte_addr+b)/RegBytes][8*((byte_addr+b)%RegBytes)+:8];
    end
    return value;
  endfunction

  function automatic void set_elem(ref vreg_t regs[MaxGroup], input int width, input int index,
                                   input logic [63:0] value);
    int byte_addr = index * width;
    for (int b = 0; b < width; b++) begin
      regs[(byte_addr+b)/RegBytes][8*((byte_addr+b)%RegBytes)+:8] = value[8*b+:8];
    end
  endfunction

  function automatic logic get_bit(const ref vreg_t vrf[NumRegs], input int reg_index,
                                   input int index);
    return vrf[reg_index][index];
  endfunction

  function automatic logic [63:0] truncate(logic [63:0] value, int width);
    return (width == 8) ? value : value & ((64'd1 << (8 * width)) - 1);
  endfunction

  function automatic logic [63:0] sign_extend(logic [63:0] value, int width);
    case (width)
      1:       return {{56{value[7]}}, value[7:0]};
      2:       return {{48{value[15]}}, value[15:0]};
      4:       return {{32{value[31]}}, value[31:0]};
      default: return value;
    endcase
  endfunction

  function automatic logic is_mask_logic(perm_op_e op);
    return op inside {PermMand, PermMnand, PermMandn, PermMxor, PermMor, PermMnor, PermMorn,
                      PermMxnor};
  endfunction

  function automatic logic is_fp_reduction(perm_op_e op);
    return op inside {PermFredusum, PermFredosum, PermFredmin, PermFredmax, PermFwredusum,
                      PermFwredosum};
  endfunction

  function automatic logic is_reduction(perm_op_e op);
    return is_fp_reduction(op) ||
        (op inside {PermRedsum, PermRedand, PermRedor, PermRedxor, PermRedminu, PermRedmin,
                    PermRedmaxu, PermRedmax, PermWredsumu, PermWredsum});
  endfunction

  // Destination written as a single mask register
  function automatic logic mask_dest(perm_op_e op);
    return is_mask_logic(op) || (op inside {PermMsbf, PermMsif, PermMsof});
  endfunction

  function automatic logic scalar_only(perm_op_e op);
    return op inside {PermCpop, PermFirst, PermMvXS, PermFmvFS};
  endfunction

  // Registers of the destination the instruction writes
  function automatic int dest_regs(const ref inst_t inst);
    if (mask_dest(inst.op) || is_reduction(inst.op)) return 1;
    if (inst.op inside {PermMvSX, PermFmvSF}) return 1;
    return group_regs(inst.lmul_code);
  endfunction

  // --------------------------------------------------------------------------
  // Reference execution
  // --------------------------------------------------------------------------

  // FP reductions take element 0 from the SoftFloat case file. The rest of
  // the register is tail.
  function automatic result_t fp_reduction_result(
      const ref vreg_t vrf[NumRegs], const ref inst_t inst, input logic [63:0] element0);
    result_t result;
    int      accb = (inst.op inside {PermFwredusum, PermFwredosum}) ? 8 : inst.sew_bytes;
    result.nregs        = 1;
    result.scalar_valid = 1'b0;
    result.scalar       = '0;
    for (int r = 0; r < MaxGroup; r++) result.regs[r] = (r == 0) ? vrf[inst.vd_old] : '0;
    set_elem(result.regs, accb, 0, truncate(element0, accb));
    if (inst.vta) begin
      for (int i = 1; i < RegBytes / accb; i++) set_elem(result.regs, accb, i, truncate('1, accb));
    end
    return result;
  endfunction

  function automatic result_t execute(const ref vreg_t vrf[NumRegs], const ref inst_t inst);
    result_t        result;
    int             sewb = inst.sew_bytes;
    int             max = vlmax(sewb, inst.lmul_code);
    int             nregs = dest_regs(inst);
    int             capacity;
    logic    [63:0] ones = truncate('1, sewb);
    logic    [63:0] scalar_elem;

    result.nregs        = nregs;
    result.scalar_valid = 1'b0;
    result.scalar       = '0;
    for (int r = 0; r < MaxGroup; r++) begin
      result.regs[r] = (r < nregs) ? vrf[inst.vd_old+r] : '0;
    end

    // NaN-boxing of FP32 scalars
    scalar_elem = truncate(inst.scalar, sewb);
    if ((inst.op inside {PermFslide1up, PermFslide1down, PermFmvSF}) && (sewb == 4) &&
        (inst.scalar[63:32] != 32'hffff_ffff)) begin
      scalar_elem = 64'h7fc0_0000;
    end

    // Mask results
    if (mask_dest(inst.op) || (inst.op inside {PermCpop, PermFirst})) begin
      automatic logic seen = 1'b0;
      automatic int   count = 0;
      automatic int   first = -1;
      for (int i = 0; i < 8 * RegBytes; i++) begin
        automatic logic active = !inst.masked || get_bit(vrf, inst.v0, i);
        automatic logic src = get_bit(vrf, inst.vs2, i);
        automatic logic other = get_bit(vrf, inst.vs1, i);
        automatic logic value;
        if (i < inst.vstart) continue;
        if (i >= inst.vl) begin
          result.regs[0][i] = 1'b1;
          continue;
        end
        if (!active) begin
          if (inst.vma) result.regs[0][i] = 1'b1;
          continue;
        end
        case (inst.op)
          PermMand:  value = src & other;
          PermMnand: value = !(src & other);
          PermMandn: value = src & !other;
          PermMxor:  value = src ^ other;
          PermMor:   value = src | other;
          PermMnor:  value = !(src | other);
          PermMorn:  value = src | !other;
          PermMxnor: value = !(src ^ other);
          PermMsbf:  value = !seen && !src;
          PermMsif:  value = !seen;
          PermMsof:  value = !seen && src;
          default:   value = 1'b0;
        endcase
        if (src) begin
          count++;
          if (first < 0) first = i;
          seen = 1'b1;
        end
        result.regs[0][i] = value;
      end
      if (inst.op == PermCpop) begin
        result.scalar_valid = 1'b1;
        result.scalar       = 64'(count);
      end else if (inst.op == PermFirst) begin
        result.scalar_valid = 1'b1;
        result.scalar       = 64'(signed'(first));
      end
      return result;
    end

    // Scalar reads of element 0
    if (inst.op inside {PermMvXS, PermFmvFS}) begin
      result.scalar_valid = 1'b1;
      result.scalar       = get_elem(vrf, inst.vs2, sewb, 0);
      if (inst.op == PermFmvFS && sewb == 4) begin
        result.scalar = {32'hffff_ffff, result.scalar[31:0]};
      end else begin
        result.scalar = sign_extend(result.scalar, sewb);
      end
      return result;
    end

    // Reductions write element 0 and treat the rest as tail
    if (is_reduction(inst.op)) begin
      automatic int          accb = (inst.op inside {PermWredsumu, PermWredsum}) ? 2 * sewb : sewb;
      automatic logic [63:0] acc = get_elem(vrf, inst.vs1, accb, 0);
      for (int i = 0; i < inst.vl; i++) begin
        automatic logic [63:0] e = get_elem(vrf, inst.vs2, sewb, i);
        if (inst.masked && !get_bit(vrf, inst.v0, i)) continue;
        case (inst.op)
          PermRedsum: acc = acc + e;
          PermWredsumu: acc = acc + e;
          PermWredsum: acc = acc + sign_extend(e, sewb);
          PermRedand: acc = acc & e;
          PermRedor: acc = acc | e;
          PermRedxor: acc = acc ^ e;
          PermRedminu: if (e < truncate(acc, sewb)) acc = e;
          PermRedmaxu: if (e > truncate(acc, sewb)) acc = e;
          PermRedmin: if ($signed(sign_extend(e, sewb)) < $signed(sign_extend(acc, sewb))) acc = e;
          PermRedmax: if ($signed(sign_extend(e, sewb)) > $signed(sign_extend(acc, sewb))) acc = e;
          default: ;
        endcase
      end
      set_elem(result.regs, accb, 0, truncate(acc, accb));
      if (inst.vta) begin
        for (int i = 1; i < RegBytes / accb; i++)
        set_elem(result.regs, accb, i, truncate('1, accb));
      end
      return result;
    end

    // Element results over the destination group
    capacity = nregs * RegBytes / sewb;
    begin
      automatic int count = 0;
      automatic int packed_count = 0;
      automatic logic [63:0] value;
      for (int i = 0; i < capacity; i++) begin
        automatic logic active = !inst.masked || get_bit(vrf, inst.v0, i);
        if (inst.op == PermCompress) break;
        if (i < inst.vstart) continue;
        if (i >= inst.vl || ((inst.op inside {PermMvSX, PermFmvSF}) && i > 0)) begin
          if (inst.vta) set_elem(result.regs, sewb, i, ones);
          continue;
        end
        // Elements below the slide offset keep their old value
        if (inst.op == PermSlideup && 64'(i) < inst.scalar) continue;
        if (!active) begin
          if (inst.vma) set_elem(result.regs, sewb, i, ones);
          continue;
        end
        case (inst.op)
          PermSlideup: value = get_elem(vrf, inst.vs2, sewb, i - int'(inst.scalar));
          PermSlidedown: begin
            if (inst.scalar >= 64'(max) || 64'(i) + inst.scalar >= 64'(max)) value = '0;
            else value = get_elem(vrf, inst.vs2, sewb, i + int'(inst.scalar));
          end
          PermSlide1up, PermFslide1up: begin
            value = (i == 0) ? scalar_elem : get_elem(vrf, inst.vs2, sewb, i - 1);
          end
          PermSlide1down, PermFslide1down: begin
            value = (i == inst.vl - 1) ? scalar_elem : get_elem(vrf, inst.vs2, sewb, i + 1);
          end
          PermMvSX, PermFmvSF: value = scalar_elem;
          PermId: value = truncate(64'(i), sewb);
          PermIota: value = truncate(64'(count), sewb);
          PermRgather, PermRgatherei16: begin
            automatic logic [63:0] index;
            if (inst.op == PermRgatherei16) index = get_elem(vrf, inst.vs1, 2, i);
            else if (inst.use_scalar) index = inst.scalar;
            else index = get_elem(vrf, inst.vs1, sewb, i);
            value = (index >= 64'(max)) ? '0 : get_elem(vrf, inst.vs2, sewb, int'(index));
          end
          default: value = 'x;
        endcase
        set_elem(result.regs, sewb, i, value);
      end

      // viota.m counts the active set bits below each element
      if (inst.op == PermIota) begin
        count = 0;
        for (int i = 0; i < capacity; i++) begin
          automatic logic active = !inst.masked || get_bit(vrf, inst.v0, i);
          if (i >= inst.vl) break;
          if (active) begin
            set_elem(result.regs, sewb, i, truncate(64'(count), sewb));
            if (get_bit(vrf, inst.vs2, i)) count++;
          end
        end
      end

      // vcompress.vm packs the selected elements and leaves the rest as tail
      if (inst.op == PermCompress) begin
        for (int i = 0; i < inst.vl; i++) begin
          if (get_bit(vrf, inst.vs1, i)) begin
            set_elem(result.regs, sewb, packed_count, get_elem(vrf, inst.vs2, sewb, i));
            packed_count++;
          end
        end
        if (inst.vta) begin
          for (int i = packed_count; i < capacity; i++) set_elem(result.regs, sewb, i, ones);
        end
      end
    end
    return result;
  endfunction

endpackage
