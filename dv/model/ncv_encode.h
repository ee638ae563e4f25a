// ============================================================================
// ncv_encode.h
// Encoders for vector instruction words
// ============================================================================

#pragma once

#include <cstdint>

namespace ncv {
namespace enc {

enum Funct3 : unsigned {
  IVV = 0,
  FVV = 1,
  MVV = 2,
  IVI = 3,
  IVX = 4,
  FVF = 5,
  MVX = 6,
};

enum Mop : unsigned {
  UNIT      = 0,
  INDEX_UNORD = 1,
  STRIDED   = 2,
  INDEX_ORD = 3,
};

// Width field for an element width in bits
inline unsigned width_of(unsigned eew) {
  switch (eew) {
    case 8: return 0;
    case 16: return 5;
    case 32: return 6;
    default: return 7;
  }
}

inline uint32_t opv(unsigned funct6, unsigned funct3, unsigned vd, unsigned vs2, unsigned vs1,
                    bool vm = true) {
  return (funct6 << 26) | (unsigned(vm) << 25) | (vs2 << 20) | (vs1 << 15) | (funct3 << 12) |
         (vd << 7) | 0x57u;
}

inline uint32_t load(unsigned eew, unsigned vd, unsigned rs1, Mop mop = UNIT, unsigned rs2_vs2 = 0,
                     bool vm = true, unsigned nf = 1) {
  return ((nf - 1) << 29) | (unsigned(mop) << 26) | (unsigned(vm) << 25) | (rs2_vs2 << 20) |
         (rs1 << 15) | (width_of(eew) << 12) | (vd << 7) | 0x07u;
}

inline uint32_t store(unsigned eew, unsigned vs3, unsigned rs1, Mop mop = UNIT,
                      unsigned rs2_vs2 = 0, bool vm = true, unsigned nf = 1) {
  return ((nf - 1) << 29) | (unsigned(mop) << 26) | (unsigned(vm) << 25) | (rs2_vs2 << 20) |
         (rs1 << 15) | (width_of(eew) << 12) | (vs3 << 7) | 0x27u;
}

// Unit-stride variants selected by lumop
constexpr unsigned kLumopWhole = 0x08;
constexpr unsigned kLumopMask  = 0x0b;
constexpr unsigned kLumopFirst = 0x10;

inline uint32_t load_ff(unsigned eew, unsigned vd, unsigned rs1, bool vm = true) {
  return load(eew, vd, rs1, UNIT, kLumopFirst, vm);
}

inline uint32_t load_whole(unsigned eew, unsigned vd, unsigned rs1, unsigned regs) {
  return load(eew, vd, rs1, UNIT, kLumopWhole, true, regs);
}

inline uint32_t store_whole(unsigned vs3, unsigned rs1, unsigned regs) {
  return store(8, vs3, rs1, UNIT, kLumopWhole, true, regs);
}

}  // namespace enc
}  // namespace ncv
