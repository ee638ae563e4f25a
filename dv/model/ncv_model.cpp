// ============================================================================
// ncv_model.cpp
// Execution of vector instructions on architectural state
// ============================================================================

#include "ncv_model.h"

#include <algorithm>
#include <vector>

#include "ncv_fp.h"

namespace ncv {

using i128 = __int128;
using u128 = unsigned __int128;

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

namespace {

uint64_t width_mask(unsigned bits) { return bits >= 64 ? ~0ull : (1ull << bits) - 1; }

int64_t sext(uint64_t value, unsigned bits) {
  if (bits >= 64) return int64_t(value);
  uint64_t sign = 1ull << (bits - 1);
  value &= width_mask(bits);
  return int64_t((value ^ sign) - sign);
}

// Rounding increment for a right shift by d under vxrm
uint64_t round_increment(u128 value, unsigned d, unsigned vxrm) {
  if (d == 0) return 0;
  bool half = (value >> (d - 1)) & 1;
  bool rest = d >= 2 && (value & ((u128(1) << (d - 1)) - 1)) != 0;
  bool lsb  = (value >> d) & 1;
  switch (vxrm & 3) {
    case 0: return half;
    case 1: return half && (rest || lsb);
    case 2: return 0;
    default: return !lsb && (half || rest);
  }
}

FpFormat fp_format(unsigned bits) { return bits == 32 ? FpFormat::F32 : FpFormat::F64; }

// A scalar FP operand at SEW 32 must be NaN-boxed, else it reads as the
// canonical NaN
uint64_t unbox(uint64_t value, unsigned bits) {
  if (bits == 64) return value;
  if ((value >> 32) != 0xffffffffull) return kCanonicalNan32;
  return value & 0xffffffffull;
}

}  // namespace

// ----------------------------------------------------------------------------
// Execution context
// ----------------------------------------------------------------------------

struct Model::Context {
  const Request &request;
  Completion    &completion;
  unsigned       sew      = 8;
  unsigned       vlmax    = 0;
  uint64_t       vl       = 0;
  uint64_t       vstart   = 0;
  bool           vta      = false;
  bool           vma      = false;

  // Sources are read from this copy, so a destination that overlaps a
  // source never feeds later elements
  std::array<std::array<uint8_t, kVlenb>, kNumVregs> old{};

  Context(const Request &r, Completion &c) : request(r), completion(c) {}

  uint64_t src(unsigned reg, unsigned eew, unsigned index) const {
    unsigned bytes  = eew / 8;
    unsigned offset = index * bytes;
    unsigned r      = reg + offset / kVlenb;
    unsigned b      = offset % kVlenb;
    uint64_t value  = 0;
    for (unsigned k = 0; k < bytes; k++) value |= uint64_t(old[r][b + k]) << (8 * k);
    return value;
  }

  bool src_mask(unsigned reg, unsigned index) const {
    return (old[reg][index / 8] >> (index % 8)) & 1;
  }
};

Model::Model() {}

uint64_t Model::element(unsigned reg, unsigned eew, unsigned index) const {
  unsigned bytes  = eew / 8;
  unsigned offset = index * bytes;
  unsigned r      = reg + offset / kVlenb;
  unsigned b      = offset % kVlenb;
  uint64_t value  = 0;
  for (unsigned k = 0; k < bytes; k++) value |= uint64_t(vreg_[r][b + k]) << (8 * k);
  return value;
}

void Model::set_element(unsigned reg, unsigned eew, unsigned index, uint64_t value) {
  unsigned bytes  = eew / 8;
  unsigned offset = index * bytes;
  unsigned r      = reg + offset / kVlenb;
  unsigned b      = offset % kVlenb;
  for (unsigned k = 0; k < bytes; k++) {
    vreg_[r][b + k]     = uint8_t(value >> (8 * k));
    agnostic_[r][b + k] = false;
  }
}

bool Model::mask_bit(unsigned reg, unsigned index) const {
  return (vreg_[reg][index / 8] >> (index % 8)) & 1;
}

void Model::write_mask_bit(unsigned reg, unsigned index, bool value) {
  uint8_t &byte = vreg_[reg][index / 8];
  byte          = uint8_t((byte & ~(1u << (index % 8))) | (unsigned(value) << (index % 8)));
}

void Model::write_agnostic(unsigned reg, unsigned eew, unsigned index) {
  unsigned bytes  = eew / 8;
  unsigned offset = index * bytes;
  unsigned r      = reg + offset / kVlenb;
  unsigned b      = offset % kVlenb;
  for (unsigned k = 0; k < bytes; k++) {
    if (policy == AgnosticPolicy::AllOnes) {
      vreg_[r][b + k]     = 0xff;
      agnostic_[r][b + k] = false;
    } else {
      agnostic_[r][b + k] = true;
    }
  }
}

// Mask bits are checked per byte, so an agnostic mask bit marks its byte
void Model::write_agnostic_mask(unsigned reg, unsigned index) {
  if (policy == AgnosticPolicy::AllOnes) {
    write_mask_bit(reg, index, true);
  } else {
    agnostic_[reg][index / 8] = true;
  }
}

bool Model::byte_matches(unsigned reg, unsigned index, uint8_t seen) const {
  if (seen == vreg_[reg][index]) return true;
  if (!agnostic_[reg][index]) return false;

  // A byte holding agnostic mask bits may mix old bits with ones
  uint8_t old = vreg_[reg][index];
  return (seen | old) == seen && ((seen ^ old) & old) == 0;
}

// ----------------------------------------------------------------------------
// Top-level execute
// ----------------------------------------------------------------------------

Completion Model::execute(const Request &request, Memory &memory) {
  Completion completion;
  Decoded    d = decode(request.insn, request.vtype, request.frm);

  // An injected fault applies to this instruction only
  int64_t  fault_element = inject_fault_element;
  unsigned fault_cause   = inject_fault_cause;
  bool     fault_data    = inject_fault_data;
  inject_fault_element   = -1;
  inject_fault_data      = false;

  // Illegal encodings report vstart 0 and leave the CSR alone
  if (!d.legal || (d.requires_vstart0 && request.vstart != 0)) {
    completion.exception = true;
    completion.cause     = CAUSE_ILLEGAL_INSN;
    completion.vstart    = 0;
    completion.reason    = !d.legal ? d.reason : "vstart must be zero";
    return completion;
  }
  if (!d.modeled) {
    completion.modeled = false;
    completion.reason  = d.name + " is not modeled";
    return completion;
  }

  Context c(request, completion);
  c.old    = vreg_;
  c.vl     = request.vl;
  c.vstart = request.vstart;
  if (d.uses_vtype || !request.vtype.vill()) {
    c.sew   = request.vtype.sew();
    c.vta   = request.vtype.vta();
    c.vma   = request.vtype.vma();
    c.vlmax = (request.vtype.vill() || request.vtype.vsew() > 3 || request.vtype.vlmul() == 4)
                  ? 0
                  : vlmax(request.vtype);
  }

  switch (d.kind) {
    case Kind::IntArith: exec_int(d, c); break;
    case Kind::FpArith: exec_fp(d, c); break;
    case Kind::Load: exec_load(d, c, memory, fault_element, fault_cause, fault_data); break;
    case Kind::Store: exec_store(d, c, memory, fault_element, fault_cause, fault_data); break;
    default: break;
  }

  fflags |= completion.fflags;
  vxsat = vxsat || completion.vxsat;
  return completion;
}

// ----------------------------------------------------------------------------
// Integer and fixed point
// ----------------------------------------------------------------------------

void Model::exec_int(const Decoded &d, Context &c) {
  const unsigned f6     = d.funct6;
  const unsigned f3     = d.funct3;
  const bool     opm    = f3 == 2 || f3 == 6;
  const bool     vv     = f3 == 0 || f3 == 2;
  const bool     vi     = f3 == 3;
  const unsigned sew    = c.sew;
  const uint64_t m      = width_mask(sew);
  const unsigned vxrm   = c.request.vxrm;
  const uint64_t simm   = uint64_t(sext(d.vs1, 5));
  const uint64_t uimm   = d.vs1;
  const uint64_t xval   = c.request.rs1;
  auto           active = [&](unsigned i) { return d.vm || c.src_mask(0, i); };

  // Whole-register move ignores vl and vtype
  if (f3 == 3 && f6 == 0x27) {
    unsigned eew   = d.dst.eew;
    unsigned total = d.nf * kVlen / eew;
    for (unsigned i = unsigned(c.vstart); i < total; i++)
      set_element(d.dst.reg, eew, i, c.src(d.src2.reg, eew, i));
    return;
  }

  // Scalar results are returned whatever vl is
  if (opm && f6 == 0x10 && vv) {
    c.completion.has_scalar = true;
    if (d.vs1 == 0) {
      c.completion.scalar = uint64_t(sext(c.src(d.vs2, sew, 0), sew));
      return;
    }
    int64_t  first = -1;
    uint64_t count = 0;
    for (unsigned i = 0; i < c.vl; i++) {
      if (active(i) && c.src_mask(d.vs2, i)) {
        count++;
        if (first < 0) first = i;
      }
    }
    c.completion.scalar = d.vs1 == 0x10 ? count : uint64_t(first);
    return;
  }

  if (c.vl == 0 || c.vstart >= c.vl) return;

  // Operand of the vector-scalar and immediate forms
  auto scalar_op = [&](bool unsigned_imm) -> uint64_t {
    if (vi) return (unsigned_imm ? uimm : simm) & m;
    return xval & m;
  };

  // Generic element loop over a destination group
  auto run = [&](unsigned eew, unsigned regs, bool masked_by_v0, auto compute) {
    unsigned total = regs * kVlen / eew;
    for (unsigned i = unsigned(c.vstart); i < total; i++) {
      if (i >= c.vl) {
        if (c.vta) write_agnostic(d.dst.reg, eew, i);
      } else if (masked_by_v0 && !active(i)) {
        if (c.vma) write_agnostic(d.dst.reg, eew, i);
      } else {
        set_element(d.dst.reg, eew, i, compute(i) & width_mask(eew));
      }
    }
  };

  auto mask_run = [&](bool masked_by_v0, auto compute) {
    for (unsigned i = unsigned(c.vstart); i < kVlen; i++) {
      if (i >= c.vl) {
        write_agnostic_mask(d.dst.reg, i);
      } else if (masked_by_v0 && !active(i)) {
        if (c.vma) write_agnostic_mask(d.dst.reg, i);
      } else {
        write_mask_bit(d.dst.reg, i, compute(i));
      }
    }
  };

  const unsigned regs = d.dst.used ? d.dst.regs : 1;
  auto a  = [&](unsigned i) { return c.src(d.vs2, sew, i); };
  auto b  = [&](unsigned i) -> uint64_t { return vv ? c.src(d.vs1, sew, i) : scalar_op(false); };
  auto bu = [&](unsigned i) -> uint64_t { return vv ? c.src(d.vs1, sew, i) : scalar_op(true); };
  bool sat = false;

  // ------------------------------------------------------------------------
  // OPIVV, OPIVX, OPIVI
  // ------------------------------------------------------------------------
  if (!opm) {
    switch (f6) {
      case 0x00: run(sew, regs, true, [&](unsigned i) { return a(i) + b(i); }); return;
      case 0x02: run(sew, regs, true, [&](unsigned i) { return a(i) - b(i); }); return;
      case 0x03: run(sew, regs, true, [&](unsigned i) { return b(i) - a(i); }); return;
      case 0x04: run(sew, regs, true, [&](unsigned i) { return std::min(a(i), b(i)); }); return;
      case 0x05:
        run(sew, regs, true, [&](unsigned i) {
          return uint64_t(std::min(sext(a(i), sew), sext(b(i), sew)));
        });
        return;
      case 0x06: run(sew, regs, true, [&](unsigned i) { return std::max(a(i), b(i)); }); return;
      case 0x07:
        run(sew, regs, true, [&](unsigned i) {
          return uint64_t(std::max(sext(a(i), sew), sext(b(i), sew)));
        });
        return;
      case 0x09: run(sew, regs, true, [&](unsigned i) { return a(i) & b(i); }); return;
      case 0x0a: run(sew, regs, true, [&](unsigned i) { return a(i) | b(i); }); return;
      case 0x0b: run(sew, regs, true, [&](unsigned i) { return a(i) ^ b(i); }); return;
      case 0x0c: {
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          uint64_t index = vv ? c.src(d.vs1, sew, i) : (vi ? uimm : xval);
          return index >= c.vlmax ? 0 : c.src(d.vs2, sew, unsigned(index));
        });
        return;
      }
      case 0x0e: {
        if (vv) {
          run(sew, regs, true, [&](unsigned i) -> uint64_t {
            uint64_t index = c.src(d.vs1, 16, i);
            return index >= c.vlmax ? 0 : c.src(d.vs2, sew, unsigned(index));
          });
          return;
        }
        // vslideup leaves elements below the offset untouched
        uint64_t offset = vi ? uimm : xval;
        unsigned total  = regs * kVlen / sew;
        for (unsigned i = unsigned(c.vstart); i < total; i++) {
          if (i >= c.vl) {
            if (c.vta) write_agnostic(d.vd, sew, i);
          } else if (i < offset) {
            continue;
          } else if (!active(i)) {
            if (c.vma) write_agnostic(d.vd, sew, i);
          } else {
            set_element(d.vd, sew, i, c.src(d.vs2, sew, unsigned(i - offset)));
          }
        }
        return;
      }
      case 0x0f: {
        uint64_t offset = vi ? uimm : xval;
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          uint64_t from = i + offset;
          return (offset >= c.vlmax || from >= c.vlmax) ? 0 : c.src(d.vs2, sew, unsigned(from));
        });
        return;
      }
      case 0x10:
        run(sew, regs, false,
            [&](unsigned i) { return a(i) + b(i) + uint64_t(c.src_mask(0, i)); });
        return;
      case 0x12:
        run(sew, regs, false,
            [&](unsigned i) { return a(i) - b(i) - uint64_t(c.src_mask(0, i)); });
        return;
      case 0x11:
      case 0x13: {
        mask_run(false, [&](unsigned i) {
          u128 carry = d.vm ? 0 : c.src_mask(0, i);
          if (f6 == 0x11) return ((u128(a(i)) + b(i) + carry) >> sew) != 0;
          return u128(a(i)) < u128(b(i)) + carry;
        });
        return;
      }
      case 0x17:
        if (d.vm) {
          run(sew, regs, false, [&](unsigned i) { return b(i); });
        } else {
          run(sew, regs, false, [&](unsigned i) { return c.src_mask(0, i) ? b(i) : a(i); });
        }
        return;
      case 0x18: mask_run(true, [&](unsigned i) { return a(i) == b(i); }); return;
      case 0x19: mask_run(true, [&](unsigned i) { return a(i) != b(i); }); return;
      case 0x1a: mask_run(true, [&](unsigned i) { return a(i) < b(i); }); return;
      case 0x1b: mask_run(true, [&](unsigned i) { return sext(a(i), sew) < sext(b(i), sew); }); return;
      case 0x1c: mask_run(true, [&](unsigned i) { return a(i) <= b(i); }); return;
      case 0x1d: mask_run(true, [&](unsigned i) { return sext(a(i), sew) <= sext(b(i), sew); }); return;
      case 0x1e: mask_run(true, [&](unsigned i) { return a(i) > b(i); }); return;
      case 0x1f: mask_run(true, [&](unsigned i) { return sext(a(i), sew) > sext(b(i), sew); }); return;
      case 0x20:
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          u128 sum = u128(a(i)) + b(i);
          if (sum > m) {
            sat = true;
            return m;
          }
          return uint64_t(sum);
        });
        break;
      case 0x21:
      case 0x23:
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          i128 x   = sext(a(i), sew);
          i128 y   = sext(b(i), sew);
          i128 r   = f6 == 0x21 ? x + y : x - y;
          i128 max = (i128(1) << (sew - 1)) - 1;
          i128 min = -(i128(1) << (sew - 1));
          if (r > max) r = max, sat = true;
          if (r < min) r = min, sat = true;
          return uint64_t(r);
        });
        break;
      case 0x22:
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          if (a(i) < b(i)) {
            sat = true;
            return 0;
          }
          return a(i) - b(i);
        });
        break;
      case 0x25: run(sew, regs, true, [&](unsigned i) { return a(i) << (bu(i) & (sew - 1)); }); return;
      case 0x27:
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          i128 product = i128(sext(a(i), sew)) * sext(b(i), sew);
          i128 r       = (product >> (sew - 1)) + i128(round_increment(u128(product), sew - 1, vxrm));
          i128 max     = (i128(1) << (sew - 1)) - 1;
          i128 min     = -(i128(1) << (sew - 1));
          if (r > max) r = max, sat = true;
          if (r < min) r = min, sat = true;
          return uint64_t(r);
        });
        break;
      case 0x28: run(sew, regs, true, [&](unsigned i) { return a(i) >> (bu(i) & (sew - 1)); }); return;
      case 0x29:
        run(sew, regs, true,
            [&](unsigned i) { return uint64_t(sext(a(i), sew) >> (bu(i) & (sew - 1))); });
        return;
      case 0x2a:
        run(sew, regs, true, [&](unsigned i) {
          unsigned shift = bu(i) & (sew - 1);
          return (a(i) >> shift) + round_increment(a(i), shift, vxrm);
        });
        return;
      case 0x2b:
        run(sew, regs, true, [&](unsigned i) {
          unsigned shift = bu(i) & (sew - 1);
          int64_t  x     = sext(a(i), sew);
          return uint64_t(x >> shift) + round_increment(u128(i128(x)), shift, vxrm);
        });
        return;
      case 0x2c:
      case 0x2d:
      case 0x2e:
      case 0x2f: {
        const unsigned wide = sew * 2;
        run(sew, regs, true, [&](unsigned i) -> uint64_t {
          uint64_t src   = c.src(d.vs2, wide, i);
          unsigned shift = bu(i) & (wide - 1);
          if (f6 == 0x2c) return src >> shift;
          if (f6 == 0x2d) return uint64_t(sext(src, wide) >> shift);
          if (f6 == 0x2e) {
            u128 r = u128(src >> shift) + round_increment(src, shift, vxrm);
            if (r > m) {
              sat = true;
              return m;
            }
            return uint64_t(r);
          }
          int64_t x   = sext(src, wide);
          i128    r   = i128(x >> shift) + i128(round_increment(u128(i128(x)), shift, vxrm));
          i128    max = (i128(1) << (sew - 1)) - 1;
          i128    min = -(i128(1) << (sew - 1));
          if (r > max) r = max, sat = true;
          if (r < min) r = min, sat = true;
          return uint64_t(r);
        });
        break;
      }
      case 0x30:
      case 0x31: {
        const unsigned wide = sew * 2;
        uint64_t       acc  = c.src(d.vs1, wide, 0);
        for (unsigned i = unsigned(c.vstart); i < c.vl; i++) {
          if (!active(i)) continue;
          acc += f6 == 0x30 ? a(i) : uint64_t(sext(a(i), sew));
        }
        set_element(d.vd, wide, 0, acc & width_mask(wide));
        if (c.vta)
          for (unsigned i = 1; i < kVlen / wide; i++) write_agnostic(d.vd, wide, i);
        return;
      }
      default: return;
    }
    c.completion.vxsat = sat;
    return;
  }

  // ------------------------------------------------------------------------
  // OPMVV, OPMVX
  // ------------------------------------------------------------------------
  if (f6 <= 0x07) {
    uint64_t acc = c.src(d.vs1, sew, 0);
    for (unsigned i = unsigned(c.vstart); i < c.vl; i++) {
      if (!active(i)) continue;
      uint64_t x = a(i);
      switch (f6) {
        case 0: acc = (acc + x) & m; break;
        case 1: acc &= x; break;
        case 2: acc |= x; break;
        case 3: acc ^= x; break;
        case 4: acc = std::min(acc, x); break;
        case 5: acc = sext(x, sew) < sext(acc, sew) ? x : acc; break;
        case 6: acc = std::max(acc, x); break;
        default: acc = sext(x, sew) > sext(acc, sew) ? x : acc; break;
      }
    }
    set_element(d.vd, sew, 0, acc);
    if (c.vta)
      for (unsigned i = 1; i < kVlen / sew; i++) write_agnostic(d.vd, sew, i);
    return;
  }

  auto sa = [&](unsigned i) { return i128(sext(a(i), sew)); };
  auto sb = [&](unsigned i) { return i128(sext(b(i), sew)); };

  switch (f6) {
    case 0x08:
      run(sew, regs, true, [&](unsigned i) {
        u128 sum = u128(a(i)) + b(i);
        return uint64_t(sum >> 1) + round_increment(sum, 1, vxrm);
      });
      return;
    case 0x09:
      run(sew, regs, true, [&](unsigned i) {
        i128 sum = sa(i) + sb(i);
        return uint64_t(sum >> 1) + round_increment(u128(sum), 1, vxrm);
      });
      return;
    case 0x0a:
      run(sew, regs, true, [&](unsigned i) {
        u128 diff = u128(a(i)) - b(i);
        return uint64_t(i128(diff) >> 1) + round_increment(diff, 1, vxrm);
      });
      return;
    case 0x0b:
      run(sew, regs, true, [&](unsigned i) {
        i128 diff = sa(i) - sb(i);
        return uint64_t(diff >> 1) + round_increment(u128(diff), 1, vxrm);
      });
      return;
    case 0x0e:
      run(sew, regs, true, [&](unsigned i) { return i == 0 ? xval : c.src(d.vs2, sew, i - 1); });
      return;
    case 0x0f:
      run(sew, regs, true, [&](unsigned i) -> uint64_t {
        if (i + 1 == c.vl) return xval;
        return i + 1 < c.vlmax ? c.src(d.vs2, sew, i + 1) : 0;
      });
      return;
    case 0x10: {  // vmv.s.x
      // Element 0 and the tail below vstart are prestart elements, so a
      // restarted move leaves them alone.
      if (c.vstart == 0) set_element(d.vd, sew, 0, xval & m);
      if (c.vta)
        for (unsigned i = std::max(1u, unsigned(c.vstart)); i < kVlen / sew; i++)
          write_agnostic(d.vd, sew, i);
      return;
    }
    case 0x12: {
      unsigned factor = d.vs1 <= 3 ? 8 : (d.vs1 <= 5 ? 4 : 2);
      unsigned narrow = sew / factor;
      bool     sign   = d.vs1 & 1;
      run(sew, regs, true, [&](unsigned i) {
        uint64_t x = c.src(d.vs2, narrow, i);
        return sign ? uint64_t(sext(x, narrow)) : x;
      });
      return;
    }
    case 0x14: {
      if (d.vs1 == 0x11) {
        run(sew, regs, true, [&](unsigned i) { return uint64_t(i); });
        return;
      }
      if (d.vs1 == 0x10) {
        std::vector<uint64_t> prefix(c.vl + 1, 0);
        for (unsigned i = 0; i < c.vl; i++)
          prefix[i + 1] = prefix[i] + ((active(i) && c.src_mask(d.vs2, i)) ? 1 : 0);
        run(sew, regs, true, [&](unsigned i) { return prefix[i]; });
        return;
      }
      bool seen = false;
      for (unsigned i = 0; i < kVlen; i++) {
        if (i >= c.vl) {
          write_agnostic_mask(d.vd, i);
        } else if (!active(i)) {
          if (c.vma) write_agnostic_mask(d.vd, i);
        } else {
          bool bit   = c.src_mask(d.vs2, i);
          bool value = false;
          if (d.vs1 == 1) value = !seen && !bit;
          if (d.vs1 == 2) value = !seen && bit;
          if (d.vs1 == 3) value = !seen;
          seen = seen || bit;
          write_mask_bit(d.vd, i, value);
        }
      }
      return;
    }
    case 0x17: {
      unsigned packed = 0;
      for (unsigned i = 0; i < c.vl; i++)
        if (c.src_mask(d.vs1, i)) set_element(d.vd, sew, packed++, c.src(d.vs2, sew, i));
      if (c.vta)
        for (unsigned i = packed; i < regs * kVlen / sew; i++) write_agnostic(d.vd, sew, i);
      return;
    }
    default: break;
  }

  if (f6 >= 0x18 && f6 <= 0x1f) {
    mask_run(false, [&](unsigned i) {
      bool x = c.src_mask(d.vs2, i);
      bool y = c.src_mask(d.vs1, i);
      switch (f6) {
        case 0x18: return x && !y;
        case 0x19: return x && y;
        case 0x1a: return x || y;
        case 0x1b: return x != y;
        case 0x1c: return x || !y;
        case 0x1d: return !(x && y);
        case 0x1e: return !(x || y);
        default: return x == y;
      }
    });
    return;
  }

  // Multiply, divide and multiply-add
  auto old_dst = [&](unsigned i) { return c.src(d.vd, sew, i); };
  switch (f6) {
    case 0x20:
      run(sew, regs, true, [&](unsigned i) { return b(i) == 0 ? m : a(i) / b(i); });
      return;
    case 0x21:
      run(sew, regs, true, [&](unsigned i) -> uint64_t {
        if (b(i) == 0) return m;
        if (sb(i) == -1 && sa(i) == -(i128(1) << (sew - 1))) return a(i);
        return uint64_t(sa(i) / sb(i));
      });
      return;
    case 0x22:
      run(sew, regs, true, [&](unsigned i) { return b(i) == 0 ? a(i) : a(i) % b(i); });
      return;
    case 0x23:
      run(sew, regs, true, [&](unsigned i) -> uint64_t {
        if (b(i) == 0) return a(i);
        if (sb(i) == -1) return 0;
        return uint64_t(sa(i) % sb(i));
      });
      return;
    case 0x24:
      run(sew, regs, true, [&](unsigned i) { return uint64_t((u128(a(i)) * b(i)) >> sew); });
      return;
    case 0x25: run(sew, regs, true, [&](unsigned i) { return a(i) * b(i); }); return;
    case 0x26:
      run(sew, regs, true, [&](unsigned i) { return uint64_t((sa(i) * i128(b(i))) >> sew); });
      return;
    case 0x27:
      run(sew, regs, true, [&](unsigned i) { return uint64_t((sa(i) * sb(i)) >> sew); });
      return;
    case 0x29: run(sew, regs, true, [&](unsigned i) { return b(i) * old_dst(i) + a(i); }); return;
    case 0x2b: run(sew, regs, true, [&](unsigned i) { return a(i) - b(i) * old_dst(i); }); return;
    case 0x2d: run(sew, regs, true, [&](unsigned i) { return b(i) * a(i) + old_dst(i); }); return;
    case 0x2f: run(sew, regs, true, [&](unsigned i) { return old_dst(i) - b(i) * a(i); }); return;
    default: break;
  }

  // Widening
  const unsigned wide   = sew * 2;
  auto           wa     = [&](unsigned i) { return c.src(d.vs2, wide, i); };
  auto           old_wd = [&](unsigned i) { return c.src(d.vd, wide, i); };
  auto           zb     = [&](unsigned i) { return u128(b(i)); };
  auto           za     = [&](unsigned i) { return u128(a(i)); };
  switch (f6) {
    case 0x30: run(wide, regs, true, [&](unsigned i) { return uint64_t(za(i) + zb(i)); }); return;
    case 0x31: run(wide, regs, true, [&](unsigned i) { return uint64_t(sa(i) + sb(i)); }); return;
    case 0x32: run(wide, regs, true, [&](unsigned i) { return uint64_t(za(i) - zb(i)); }); return;
    case 0x33: run(wide, regs, true, [&](unsigned i) { return uint64_t(sa(i) - sb(i)); }); return;
    case 0x34: run(wide, regs, true, [&](unsigned i) { return wa(i) + uint64_t(zb(i)); }); return;
    case 0x35: run(wide, regs, true, [&](unsigned i) { return wa(i) + uint64_t(sb(i)); }); return;
    case 0x36: run(wide, regs, true, [&](unsigned i) { return wa(i) - uint64_t(zb(i)); }); return;
    case 0x37: run(wide, regs, true, [&](unsigned i) { return wa(i) - uint64_t(sb(i)); }); return;
    case 0x38: run(wide, regs, true, [&](unsigned i) { return uint64_t(za(i) * zb(i)); }); return;
    case 0x3a: run(wide, regs, true, [&](unsigned i) { return uint64_t(sa(i) * i128(zb(i))); }); return;
    case 0x3b: run(wide, regs, true, [&](unsigned i) { return uint64_t(sa(i) * sb(i)); }); return;
    case 0x3c:
      run(wide, regs, true, [&](unsigned i) { return uint64_t(za(i) * zb(i)) + old_wd(i); });
      return;
    case 0x3d:
      run(wide, regs, true, [&](unsigned i) { return uint64_t(sa(i) * sb(i)) + old_wd(i); });
      return;
    case 0x3e:
      run(wide, regs, true,
          [&](unsigned i) { return uint64_t(i128(zb(i)) * sa(i)) + old_wd(i); });
      return;
    case 0x3f:
      run(wide, regs, true,
          [&](unsigned i) { return uint64_t(sb(i) * i128(za(i))) + old_wd(i); });
      return;
    default: return;
  }
}

// ----------------------------------------------------------------------------
// Floating point
// ----------------------------------------------------------------------------

void Model::exec_fp(const Decoded &d, Context &c) {
  const unsigned f6     = d.funct6;
  const bool     vv     = d.funct3 == 1;
  const unsigned sew    = c.sew;
  const FpFormat fmt    = fp_format(sew);
  const unsigned rm     = c.request.frm;
  const uint64_t scalar = unbox(c.request.rs1, sew);
  unsigned      &flags  = c.completion.fflags;
  auto           active = [&](unsigned i) { return d.vm || c.src_mask(0, i); };

  if (f6 == 0x10 && vv) {  // vfmv.f.s
    uint64_t value = c.src(d.vs2, sew, 0);
    c.completion.has_scalar = true;
    c.completion.scalar     = sew == 32 ? (value | 0xffffffff00000000ull) : value;
    return;
  }
  if (c.vl == 0 || c.vstart >= c.vl) return;

  const unsigned regs = d.dst.regs;
  auto run = [&](unsigned eew, bool masked_by_v0, auto compute) {
    unsigned total = regs * kVlen / eew;
    for (unsigned i = unsigned(c.vstart); i < total; i++) {
      if (i >= c.vl) {
        if (c.vta) write_agnostic(d.vd, eew, i);
      } else if (masked_by_v0 && !active(i)) {
        if (c.vma) write_agnostic(d.vd, eew, i);
      } else {
        set_element(d.vd, eew, i, compute(i) & width_mask(eew));
      }
    }
  };
  auto mask_run = [&](auto compute) {
    for (unsigned i = unsigned(c.vstart); i < kVlen; i++) {
      if (i >= c.vl) {
        write_agnostic_mask(d.vd, i);
      } else if (!active(i)) {
        if (c.vma) write_agnostic_mask(d.vd, i);
      } else {
        write_mask_bit(d.vd, i, compute(i));
      }
    }
  };

  auto a   = [&](unsigned i) { return c.src(d.vs2, sew, i); };
  auto b   = [&](unsigned i) { return vv ? c.src(d.vs1, sew, i) : scalar; };
  auto acc = [&](unsigned i) { return c.src(d.vd, sew, i); };
  auto neg = [&](uint64_t x) { return fp_negate(fmt, x); };
  const uint64_t sign_bit = 1ull << (sew - 1);

  switch (f6) {
    case 0x00: run(sew, true, [&](unsigned i) { return fp_add(fmt, a(i), b(i), rm, flags); }); return;
    case 0x02: run(sew, true, [&](unsigned i) { return fp_sub(fmt, a(i), b(i), rm, flags); }); return;
    case 0x27: run(sew, true, [&](unsigned i) { return fp_sub(fmt, b(i), a(i), rm, flags); }); return;
    case 0x24: run(sew, true, [&](unsigned i) { return fp_mul(fmt, a(i), b(i), rm, flags); }); return;
    case 0x04: run(sew, true, [&](unsigned i) { return fp_min(fmt, a(i), b(i), flags); }); return;
    case 0x06: run(sew, true, [&](unsigned i) { return fp_max(fmt, a(i), b(i), flags); }); return;
    case 0x08:
      run(sew, true, [&](unsigned i) { return (a(i) & ~sign_bit) | (b(i) & sign_bit); });
      return;
    case 0x09:
      run(sew, true, [&](unsigned i) { return (a(i) & ~sign_bit) | (~b(i) & sign_bit); });
      return;
    case 0x0a: run(sew, true, [&](unsigned i) { return a(i) ^ (b(i) & sign_bit); }); return;
    case 0x0e:
      run(sew, true, [&](unsigned i) { return i == 0 ? scalar : c.src(d.vs2, sew, i - 1); });
      return;
    case 0x0f:
      run(sew, true, [&](unsigned i) -> uint64_t {
        if (i + 1 == c.vl) return scalar;
        return i + 1 < c.vlmax ? c.src(d.vs2, sew, i + 1) : 0;
      });
      return;
    case 0x10:  // vfmv.s.f
      if (c.vstart == 0) set_element(d.vd, sew, 0, scalar);
      if (c.vta)
        for (unsigned i = std::max(1u, unsigned(c.vstart)); i < kVlen / sew; i++)
          write_agnostic(d.vd, sew, i);
      return;
    case 0x13:
      if (d.vs1 == 0x00) {
        run(sew, true, [&](unsigned i) { return fp_sqrt(fmt, a(i), rm, flags); });
      } else if (d.vs1 == 0x04) {
        run(sew, true, [&](unsigned i) { return fp_rsqrt7(fmt, a(i), flags); });
      } else if (d.vs1 == 0x05) {
        run(sew, true, [&](unsigned i) { return fp_rec7(fmt, a(i), rm, flags); });
      } else {
        run(sew, true, [&](unsigned i) { return uint64_t(fp_class(fmt, a(i))); });
      }
      return;
    case 0x20: run(sew, true, [&](unsigned i) { return fp_div(fmt, a(i), b(i), rm, flags); }); return;
    case 0x21: run(sew, true, [&](unsigned i) { return fp_div(fmt, b(i), a(i), rm, flags); }); return;
    case 0x12: {
      const unsigned kind = d.vs1;
      const unsigned mode = (kind == 6 || kind == 7 || kind == 14 || kind == 15 || kind == 22 ||
                             kind == 23)
                                ? unsigned(RM_RTZ)
                                : rm;
      const bool is_signed = kind & 1;
      if (kind < 8) {
        run(sew, true, [&](unsigned i) {
          if (kind == 2 || kind == 3) return fp_from_int(fmt, a(i), sew, is_signed, mode, flags);
          return fp_to_int(fmt, a(i), sew, is_signed, mode, flags);
        });
      } else if (kind < 16) {
        run(sew * 2, true, [&](unsigned i) -> uint64_t {
          if (kind == 10 || kind == 11)
            return fp_from_int(fp_format(sew * 2), a(i), sew, is_signed, mode, flags);
          if (kind == 12) return fp_widen(a(i), flags);
          return fp_to_int(fmt, a(i), sew * 2, is_signed, mode, flags);
        });
      } else {
        run(sew, true, [&](unsigned i) -> uint64_t {
          uint64_t wide = c.src(d.vs2, sew * 2, i);
          if (kind == 20) return fp_narrow(wide, rm, flags);
          if (kind == 21) return fp_narrow(wide, RM_ODD, flags);
          if (kind == 18 || kind == 19) return fp_from_int(fmt, wide, sew * 2, is_signed, mode, flags);
          return fp_to_int(fp_format(sew * 2), wide, sew, is_signed, mode, flags);
        });
      }
      return;
    }
    // Ordered sums in element order, the rest through the unit's fold
    case 0x01:
    case 0x03:
    case 0x05:
    case 0x07:
    case 0x31:
    case 0x33: {
      const bool     widen  = f6 >= 0x30;
      const unsigned width  = widen ? 64 : sew;
      const FpFormat accfmt = fp_format(width);
      uint64_t       result = c.src(d.vs1, width, 0);
      std::vector<uint64_t> elements;
      std::vector<bool>     taken;
      for (unsigned i = unsigned(c.vstart); i < c.vl; i++) {
        bool     on    = active(i);
        uint64_t value = on && widen ? fp_widen(a(i), flags) : a(i);
        if (f6 == 0x03 || f6 == 0x33) {
          if (on) result = fp_add(accfmt, result, value, rm, flags);
        } else {
          elements.push_back(value);
          taken.push_back(on);
        }
      }
      if (f6 == 0x01 || f6 == 0x31)
        result = fp_reduce_tree(accfmt, FpReduceOp::Sum, result, elements, taken, rm, flags);
      if (f6 == 0x05) result = fp_reduce_tree(fmt, FpReduceOp::Min, result, elements, taken, rm, flags);
      if (f6 == 0x07) result = fp_reduce_tree(fmt, FpReduceOp::Max, result, elements, taken, rm, flags);
      set_element(d.vd, width, 0, result);
      if (c.vta)
        for (unsigned i = 1; i < kVlen / width; i++) write_agnostic(d.vd, width, i);
      return;
    }
    case 0x17:
      if (d.vm) {
        run(sew, false, [&](unsigned) { return scalar; });
      } else {
        run(sew, false, [&](unsigned i) { return c.src_mask(0, i) ? scalar : a(i); });
      }
      return;
    case 0x18: mask_run([&](unsigned i) { return fp_eq(fmt, a(i), b(i), flags); }); return;
    case 0x19: mask_run([&](unsigned i) { return fp_le(fmt, a(i), b(i), flags); }); return;
    case 0x1b: mask_run([&](unsigned i) { return fp_lt(fmt, a(i), b(i), flags); }); return;
    case 0x1c: mask_run([&](unsigned i) { return !fp_eq(fmt, a(i), b(i), flags); }); return;
    case 0x1d: mask_run([&](unsigned i) { return fp_lt(fmt, b(i), a(i), flags); }); return;
    case 0x1f: mask_run([&](unsigned i) { return fp_le(fmt, b(i), a(i), flags); }); return;

    // vd = +-(vs1 x vd) +- vs2 and vd = +-(vs1 x vs2) +- vd
    case 0x28: run(sew, true, [&](unsigned i) { return fp_fma(fmt, b(i), acc(i), a(i), rm, flags); }); return;
    case 0x29:
      run(sew, true, [&](unsigned i) { return fp_fma(fmt, neg(b(i)), acc(i), neg(a(i)), rm, flags); });
      return;
    case 0x2a: run(sew, true, [&](unsigned i) { return fp_fma(fmt, b(i), acc(i), neg(a(i)), rm, flags); }); return;
    case 0x2b: run(sew, true, [&](unsigned i) { return fp_fma(fmt, neg(b(i)), acc(i), a(i), rm, flags); }); return;
    case 0x2c: run(sew, true, [&](unsigned i) { return fp_fma(fmt, b(i), a(i), acc(i), rm, flags); }); return;
    case 0x2d:
      run(sew, true, [&](unsigned i) { return fp_fma(fmt, neg(b(i)), a(i), neg(acc(i)), rm, flags); });
      return;
    case 0x2e: run(sew, true, [&](unsigned i) { return fp_fma(fmt, b(i), a(i), neg(acc(i)), rm, flags); }); return;
    case 0x2f: run(sew, true, [&](unsigned i) { return fp_fma(fmt, neg(b(i)), a(i), acc(i), rm, flags); }); return;
    default: break;
  }

  // Widening at SEW 32, operands converted exactly to FP64
  const FpFormat wfmt = FpFormat::F64;
  auto wa   = [&](unsigned i) { return fp_widen(a(i), flags); };
  auto wb   = [&](unsigned i) { return fp_widen(b(i), flags); };
  auto wide = [&](unsigned i) { return c.src(d.vs2, 64, i); };
  auto wacc = [&](unsigned i) { return c.src(d.vd, 64, i); };
  auto wneg = [&](uint64_t x) { return fp_negate(wfmt, x); };
  switch (f6) {
    case 0x30: run(64, true, [&](unsigned i) { uint64_t x = wa(i); return fp_add(wfmt, x, wb(i), rm, flags); }); return;
    case 0x32: run(64, true, [&](unsigned i) { uint64_t x = wa(i); return fp_sub(wfmt, x, wb(i), rm, flags); }); return;
    case 0x34: run(64, true, [&](unsigned i) { return fp_add(wfmt, wide(i), wb(i), rm, flags); }); return;
    case 0x36: run(64, true, [&](unsigned i) { return fp_sub(wfmt, wide(i), wb(i), rm, flags); }); return;
    case 0x38: run(64, true, [&](unsigned i) { uint64_t x = wa(i); return fp_mul(wfmt, x, wb(i), rm, flags); }); return;
    case 0x3c:
      run(64, true, [&](unsigned i) { uint64_t x = wb(i); return fp_fma(wfmt, x, wa(i), wacc(i), rm, flags); });
      return;
    case 0x3d:
      run(64, true, [&](unsigned i) {
        uint64_t x = wb(i);
        return fp_fma(wfmt, wneg(x), wa(i), wneg(wacc(i)), rm, flags);
      });
      return;
    case 0x3e:
      run(64, true, [&](unsigned i) { uint64_t x = wb(i); return fp_fma(wfmt, x, wa(i), wneg(wacc(i)), rm, flags); });
      return;
    case 0x3f:
      run(64, true, [&](unsigned i) { uint64_t x = wb(i); return fp_fma(wfmt, wneg(x), wa(i), wacc(i), rm, flags); });
      return;
    default: return;
  }
}

// ----------------------------------------------------------------------------
// Loads and stores
// ----------------------------------------------------------------------------

namespace {

// Address and register position of one element field
struct Access {
  uint64_t address;
  unsigned bytes;
};

}  // namespace

// Effective length, element width and field layout shared by loads and stores
struct MemoryShape {
  uint64_t evl;
  unsigned eew;
  unsigned regs_per_field;
};

static MemoryShape memory_shape(const Decoded &d, uint64_t vl, unsigned sew) {
  MemoryShape shape{};
  const Operand &data = d.kind == Kind::Store ? d.src3 : d.dst;
  shape.eew            = data.eew;
  shape.regs_per_field = data.regs;
  if (d.whole) {
    shape.evl = uint64_t(data.regs) * kVlen / data.eew;
  } else if (d.mask) {
    shape.evl = (vl + 7) / 8;
  } else {
    shape.evl = vl;
  }
  (void)sew;
  return shape;
}

static Access field_access(const Decoded &d, const Request &r, const MemoryShape &shape,
                           uint64_t index_value, unsigned i, unsigned field) {
  uint64_t bytes = shape.eew / 8;
  uint64_t base  = r.rs1;
  uint64_t addr;
  if (d.indexed) {
    addr = base + index_value + field * bytes;
  } else if (d.mop == 2) {
    addr = base + uint64_t(i) * r.rs2 + field * bytes;
  } else {
    addr = base + (uint64_t(i) * d.nf + field) * bytes;
  }
  return Access{addr, unsigned(bytes)};
}

void Model::exec_load(const Decoded &d, Context &c, Memory &memory, int64_t fault_element,
                      unsigned fault_cause, bool fault_data) {
  MemoryShape shape = memory_shape(d, c.vl, c.sew);
  if (c.vstart >= shape.evl) return;
  auto active = [&](unsigned i) { return d.vm || c.src_mask(0, i); };

  // An uncorrectable load buffer word has already arrived, so the load
  // writes its whole destination and reports the error afterwards
  bool     late_error   = fault_data && fault_element >= 0;
  uint64_t late_element = late_error ? uint64_t(fault_element) : 0;
  if (late_error) fault_element = -1;

  // Elements in order, each segment translated whole before it is loaded
  uint64_t                           fault_at = shape.evl;
  unsigned                           cause    = 0;
  std::vector<std::vector<uint64_t>> loaded(d.nf, std::vector<uint64_t>(shape.evl, 0));
  for (unsigned i = unsigned(c.vstart); i < shape.evl; i++) {
    if (!active(i)) continue;
    uint64_t index_value = d.indexed ? c.src(d.src2.reg, d.src2.eew, i) : 0;
    if (int64_t(i) == fault_element) cause = fault_cause;
    for (unsigned f = 0; f < d.nf && !cause; f++) {
      Access access = field_access(d, c.request, shape, index_value, i, f);
      cause         = memory.check(access.address, access.bytes, false);
    }
    if (cause) {
      fault_at = i;
      break;
    }
    for (unsigned f = 0; f < d.nf; f++) {
      Access   access = field_access(d, c.request, shape, index_value, i, f);
      uint64_t value  = 0;
      for (unsigned k = 0; k < access.bytes; k++)
        value |= uint64_t(memory.read8(access.address + k)) << (8 * k);
      loaded[f][i] = value;
    }
  }

  // A hardware error traps even past element 0 of a fault-only-first load
  bool trimmed = cause && d.ff && fault_at > 0 && cause != CAUSE_HARDWARE_ERROR;
  if (cause && !trimmed) {
    c.completion.exception = true;
    c.completion.cause     = cause;
    c.completion.vstart    = fault_at;
  }
  if (trimmed) {
    c.completion.vl_trimmed = true;
    c.completion.vl         = fault_at;
  }
  if (!cause && late_error && late_element >= c.vstart && late_element < shape.evl) {
    c.completion.exception = true;
    c.completion.cause     = fault_cause;
    c.completion.vstart    = late_element;
  }

  // Elements at or past a fault keep their old value, tail included
  unsigned per_reg = kVlen / shape.eew;
  unsigned total   = shape.regs_per_field * per_reg;
  if (d.mask) total = per_reg;
  for (unsigned f = 0; f < d.nf; f++) {
    unsigned reg = d.dst.reg + f * shape.regs_per_field;
    for (unsigned i = unsigned(c.vstart); i < total; i++) {
      if (cause && i >= fault_at) break;
      if (i >= shape.evl) {
        if (d.mask || c.vta) write_agnostic(reg, shape.eew, i);
      } else if (!active(i)) {
        if (c.vma) write_agnostic(reg, shape.eew, i);
      } else {
        set_element(reg, shape.eew, i, loaded[f][i]);
      }
    }
  }
}

void Model::exec_store(const Decoded &d, Context &c, Memory &memory, int64_t fault_element,
                       unsigned fault_cause, bool fault_data) {
  MemoryShape shape = memory_shape(d, c.vl, c.sew);
  if (c.vstart >= shape.evl) return;
  auto active = [&](unsigned i) { return d.vm || c.src_mask(0, i); };

  for (unsigned i = unsigned(c.vstart); i < shape.evl; i++) {
    if (!active(i)) continue;
    uint64_t index_value = d.indexed ? c.src(d.src2.reg, d.src2.eew, i) : 0;
    bool     injected    = int64_t(i) == fault_element;
    unsigned cause       = injected && !fault_data ? fault_cause : 0;
    for (unsigned f = 0; f < d.nf && !cause; f++) {
      Access access = field_access(d, c.request, shape, index_value, i, f);
      cause         = memory.check(access.address, access.bytes, true);
    }
    if (!cause && injected) cause = fault_cause;
    if (cause) {
      c.completion.exception = true;
      c.completion.cause     = cause;
      c.completion.vstart    = i;
      return;
    }
    for (unsigned f = 0; f < d.nf; f++) {
      Access   access = field_access(d, c.request, shape, index_value, i, f);
      unsigned reg    = d.src3.reg + f * shape.regs_per_field;
      uint64_t value  = c.src(reg, shape.eew, i);
      for (unsigned k = 0; k < access.bytes; k++)
        memory.write8(access.address + k, uint8_t(value >> (8 * k)));
    }
  }
}

}  // namespace ncv
