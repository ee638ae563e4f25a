// ============================================================================
// ncv_fp.h
// Correctly rounded FP32 and FP64 arithmetic
// ============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace ncv {

// ----------------------------------------------------------------------------
// Formats, rounding modes and flags
// ----------------------------------------------------------------------------

enum class FpFormat { F32, F64 };

enum RoundingMode : unsigned {
  RM_RNE = 0,
  RM_RTZ = 1,
  RM_RDN = 2,
  RM_RUP = 3,
  RM_RMM = 4,
  RM_ODD = 8,  // round to odd, internal to the narrowing convert
};

enum FpFlag : unsigned {
  FF_NX = 1u << 0,
  FF_UF = 1u << 1,
  FF_OF = 1u << 2,
  FF_DZ = 1u << 3,
  FF_NV = 1u << 4,
};

constexpr uint64_t kCanonicalNan32 = 0x7fc00000ull;
constexpr uint64_t kCanonicalNan64 = 0x7ff8000000000000ull;

// ----------------------------------------------------------------------------
// Operations
// ----------------------------------------------------------------------------

// Operands and results are raw bit patterns in the low bits. NaN results are
// always the canonical NaN, as RISC-V requires.
uint64_t fp_add(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t fp_sub(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t fp_mul(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t fp_fma(FpFormat fmt, uint64_t a, uint64_t b, uint64_t c, unsigned rm, unsigned &flags);

uint64_t fp_min(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags);
uint64_t fp_max(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags);
bool     fp_eq(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags);
bool     fp_lt(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags);
bool     fp_le(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags);
unsigned fp_class(FpFormat fmt, uint64_t a);

// Exact FP32 to FP64 conversion used by the widening operations.
uint64_t fp_widen(uint64_t a, unsigned &flags);

uint64_t fp_div(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags);
uint64_t fp_sqrt(FpFormat fmt, uint64_t a, unsigned rm, unsigned &flags);

// Seven-bit estimates of vfrec7 and vfrsqrt7
uint64_t fp_rec7(FpFormat fmt, uint64_t a, unsigned rm, unsigned &flags);
uint64_t fp_rsqrt7(FpFormat fmt, uint64_t a, unsigned &flags);

// FP64 to FP32, rm may be RM_ODD for vfncvt.rod.f.f.w
uint64_t fp_narrow(uint64_t a, unsigned rm, unsigned &flags);

// Integer of `bits` bits (signed or not) to FP, and FP to integer with the
// RISC-V saturation rules
uint64_t fp_from_int(FpFormat fmt, uint64_t value, unsigned bits, bool is_signed, unsigned rm,
                     unsigned &flags);
uint64_t fp_to_int(FpFormat fmt, uint64_t a, unsigned bits, bool is_signed, unsigned rm,
                   unsigned &flags);

// ----------------------------------------------------------------------------
// Reduction tree of the permutation unit
// ----------------------------------------------------------------------------

enum class FpReduceOp { Sum, Min, Max };

// Four slots of one beat each, words of the format's width, a fixed fold and
// vs1[0] last. Elements are in index order, already widened for vfwredusum.
uint64_t fp_reduce_tree(FpFormat fmt, FpReduceOp op, uint64_t scalar,
                        const std::vector<uint64_t> &elements, const std::vector<bool> &active,
                        unsigned rm, unsigned &flags);

bool     fp_is_nan(FpFormat fmt, uint64_t a);
bool     fp_is_snan(FpFormat fmt, uint64_t a);
uint64_t fp_negate(FpFormat fmt, uint64_t a);

}  // namespace ncv
