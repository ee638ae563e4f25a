// ============================================================================
// ialu_model.h
// Element-level model of the integer unit instructions
// ============================================================================

#pragma once

#include "lane_common.h"

// Operation codes in the order of the shared package enumerations
enum AluOpcode {
  AluAdd, AluSub, AluRsub, AluAnd, AluOr, AluXor, AluSll, AluSrl, AluSra, AluMinu, AluMin,
  AluMaxu, AluMax, AluMseq, AluMsne, AluMsltu, AluMslt, AluMsleu, AluMsle, AluMsgtu, AluMsgt,
  AluAdc, AluMadc, AluSbc, AluMsbc, AluMerge, AluMv, AluMvWhole, AluWaddu, AluWadd, AluWsubu,
  AluWsub, AluZext, AluSext, AluNsrl, AluNsra, AluSaddu, AluSadd, AluSsubu, AluSsub, AluAaddu,
  AluAadd, AluAsubu, AluAsub, AluSsrl, AluSsra, AluNclipu, AluNclip, AluOpCount
};

enum MulOpcode {
  MulMul, MulMulh, MulMulhu, MulMulhsu, MulSmul, MulWmul, MulWmulu, MulWmulsu, MulMacc, MulNmsac,
  MulMadd, MulNmsub, MulWmaccu, MulWmacc, MulWmaccsu, MulWmaccus, MulDivu, MulDiv, MulRemu,
  MulRem, MulOpCount
};

// Operand shapes relative to SEW
enum Shape { ShapeNormal, ShapeMaskDest, ShapeWiden, ShapeWidenWide, ShapeExt, ShapeNarrow,
             ShapeWhole };

inline bool alu_mask_is_data(unsigned op) {
  return op == AluAdc || op == AluSbc || op == AluMadc || op == AluMsbc || op == AluMerge;
}

inline Shape alu_shape(unsigned op, bool wide_vs2) {
  if (op >= AluMseq && op <= AluMsgt) return ShapeMaskDest;
  if (op == AluMadc || op == AluMsbc) return ShapeMaskDest;
  if (op >= AluWaddu && op <= AluWsub) return wide_vs2 ? ShapeWidenWide : ShapeWiden;
  if (op == AluZext || op == AluSext) return ShapeExt;
  if (op == AluNsrl || op == AluNsra || op == AluNclipu || op == AluNclip) return ShapeNarrow;
  if (op == AluMvWhole) return ShapeWhole;
  return ShapeNormal;
}

inline Shape mul_shape(unsigned op) {
  if ((op >= MulWmul && op <= MulWmulsu) || (op >= MulWmaccu && op <= MulWmaccus)) {
    return ShapeWiden;
  }
  return ShapeNormal;
}

// ----------------------------------------------------------------------------
// ALU elements
// ----------------------------------------------------------------------------

// a is vs2, b is vs1 or the scalar, at their own EEWs; w is SEW in bits
inline uint64_t alu_element(unsigned op, unsigned w, uint64_t a, uint64_t b, unsigned m,
                            bool carry_in, unsigned vxrm, unsigned ext_factor, bool &sat) {
  sat = false;
  uint64_t wm = width_mask(w);
  i128 sa = sext(a, w);
  i128 sb = sext(b, w);
  unsigned sh = static_cast<unsigned>(b & (w - 1));
  switch (op) {
    case AluAdd: return (a + b) & wm;
    case AluSub: return (a - b) & wm;
    case AluRsub: return (b - a) & wm;
    case AluAnd: return a & b;
    case AluOr: return a | b;
    case AluXor: return a ^ b;
    case AluSll: return (a << sh) & wm;
    case AluSrl: return a >> sh;
    case AluSra: return static_cast<uint64_t>(sa >> sh) & wm;
    case AluMinu: return a < b ? a : b;
    case AluMin: return sa < sb ? a : b;
    case AluMaxu: return a > b ? a : b;
    case AluMax: return sa > sb ? a : b;
    case AluMseq: return a == b;
    case AluMsne: return a != b;
    case AluMsltu: return a < b;
    case AluMslt: return sa < sb;
    case AluMsleu: return a <= b;
    case AluMsle: return sa <= sb;
    case AluMsgtu: return a > b;
    case AluMsgt: return sa > sb;
    case AluAdc: return (a + b + m) & wm;
    case AluSbc: return (a - b - m) & wm;
    case AluMadc: {
      u128 sum = static_cast<u128>(a) + b + (carry_in ? m : 0);
      return static_cast<uint64_t>(sum >> w) & 1;
    }
    case AluMsbc: return static_cast<i128>(a) - static_cast<i128>(b) - (carry_in ? m : 0) < 0;
    case AluMerge: return m ? b : a;
    case AluMv: return b;
    case AluMvWhole: return a;
    case AluZext: return get_elem(a, w >> ext_factor, 0);
    case AluSext: return static_cast<uint64_t>(sext(a, w >> ext_factor)) & wm;
    default: break;
  }

  // Widening: w is the wide width, operands arrive already extended
  if (op >= AluWaddu && op <= AluWsub) {
    return (op == AluWaddu || op == AluWadd) ? (a + b) & wm : (a - b) & wm;
  }

  // Narrowing shifts: w is the narrow width, a is 2w bits wide
  if (op == AluNsrl || op == AluNsra || op == AluNclipu || op == AluNclip) {
    unsigned ww = 2 * w;
    unsigned nsh = static_cast<unsigned>(b & (ww - 1));
    i128 v = op == AluNsra || op == AluNclip ? static_cast<i128>(sext(a, ww)) : static_cast<i128>(a);
    if (op == AluNsrl || op == AluNsra) return static_cast<uint64_t>(v >> nsh) & wm;
    v = (v >> nsh) + round_increment(static_cast<u128>(v), nsh, vxrm);
    i128 umax = static_cast<i128>(wm);
    i128 smax = static_cast<i128>(width_mask(w - 1));
    if (op == AluNclipu && v > umax) { v = umax; sat = true; }
    if (op == AluNclip && v > smax) { v = smax; sat = true; }
    if (op == AluNclip && v < -smax - 1) { v = -smax - 1; sat = true; }
    return static_cast<uint64_t>(v) & wm;
  }

  // Fixed point at SEW
  i128 umax = static_cast<i128>(wm);
  i128 smax = static_cast<i128>(width_mask(w - 1));
  i128 smin = -smax - 1;
  i128 v = 0;
  switch (op) {
    case AluSaddu: v = static_cast<i128>(a) + b; if (v > umax) { v = umax; sat = true; } break;
    case AluSsubu: v = static_cast<i128>(a) - b; if (v < 0) { v = 0; sat = true; } break;
    case AluSadd:
    case AluSsub:
      v = op == AluSadd ? sa + sb : sa - sb;
      if (v > smax) { v = smax; sat = true; }
      if (v < smin) { v = smin; sat = true; }
      break;
    case AluAaddu: v = static_cast<i128>(a) + b; break;
    case AluAadd: v = sa + sb; break;
    case AluAsubu: v = static_cast<i128>(a) - b; break;
    case AluAsub: v = sa - sb; break;
    case AluSsrl: v = static_cast<i128>(a); break;
    case AluSsra: v = sa; break;
    default: break;
  }
  if (op >= AluAaddu && op <= AluAsub) v = (v >> 1) + round_increment(static_cast<u128>(v), 1, vxrm);
  if (op == AluSsrl || op == AluSsra) v = (v >> sh) + round_increment(static_cast<u128>(v), sh, vxrm);
  return static_cast<uint64_t>(v) & wm;
}

// ----------------------------------------------------------------------------
// MUL elements
// ----------------------------------------------------------------------------

// a is vs2, b is vs1 or the scalar, c the old destination element; for
// widening forms w is SEW and the result and c are 2w bits wide
inline uint64_t mul_element(unsigned op, unsigned w, uint64_t a, uint64_t b, uint64_t c,
                            unsigned vxrm, bool &sat) {
  sat = false;
  uint64_t wm = width_mask(w);
  i128 sa = sext(a, w), sb = sext(b, w);
  i128 ua = static_cast<i128>(a), ub = static_cast<i128>(b);
  auto low = [&](i128 x) { return static_cast<uint64_t>(static_cast<u128>(x)) & wm; };
  auto high = [&](i128 x) { return static_cast<uint64_t>(static_cast<u128>(x) >> w) & wm; };
  uint64_t wwm = width_mask(2 * w);
  auto wide = [&](i128 x) { return static_cast<uint64_t>(static_cast<u128>(x)) & wwm; };
  switch (op) {
    case MulMul: return low(ua * ub);
    case MulMulh: return high(sa * sb);
    case MulMulhu: return static_cast<uint64_t>((static_cast<u128>(a) * b) >> w) & wm;
    case MulMulhsu: return static_cast<uint64_t>((static_cast<u128>(sa) * static_cast<u128>(ub)) >> w) & wm;
    case MulSmul: {
      i128 p = sa * sb;
      i128 v = (p >> (w - 1)) + round_increment(static_cast<u128>(p), w - 1, vxrm);
      i128 smax = static_cast<i128>(width_mask(w - 1));
      if (v > smax) { v = smax; sat = true; }
      return low(v);
    }
    case MulWmul: return wide(sa * sb);
    case MulWmulu: return wide(ua * ub);
    case MulWmulsu: return wide(sa * ub);
    case MulMacc: return low(static_cast<i128>(c) + ua * ub);
    case MulNmsac: return low(static_cast<i128>(c) - ua * ub);
    case MulMadd: return low(static_cast<i128>(a) + static_cast<i128>(c) * ub);
    case MulNmsub: return low(static_cast<i128>(a) - static_cast<i128>(c) * ub);
    case MulWmaccu: return wide(static_cast<i128>(c) + ua * ub);
    case MulWmacc: return wide(static_cast<i128>(c) + sa * sb);
    case MulWmaccsu: return wide(static_cast<i128>(c) + sb * ua);
    case MulWmaccus: return wide(static_cast<i128>(c) + ub * sa);
    case MulDivu: return b == 0 ? wm : a / b;
    case MulRemu: return b == 0 ? a : a % b;
    case MulDiv:
      if (sb == 0) return wm;
      if (sa == -static_cast<i128>(width_mask(w - 1)) - 1 && sb == -1) return a;
      return low(sa / sb);
    case MulRem:
      if (sb == 0) return a;
      if (sa == -static_cast<i128>(width_mask(w - 1)) - 1 && sb == -1) return 0;
      return low(sa % sb);
    default: return 0;
  }
}
