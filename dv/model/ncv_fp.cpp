// ============================================================================
// ncv_fp.cpp
// Correctly rounded FP32 and FP64 arithmetic
// ============================================================================

#include "ncv_fp.h"

#include <optional>

namespace ncv {
namespace {

using u128 = unsigned __int128;

// ----------------------------------------------------------------------------
// Format parameters and unpacking
// ----------------------------------------------------------------------------

struct Params {
  int exp_bits;
  int frac_bits;
  int bias() const { return (1 << (exp_bits - 1)) - 1; }
  uint64_t exp_mask() const { return (1ull << exp_bits) - 1; }
  uint64_t frac_mask() const { return (1ull << frac_bits) - 1; }
  uint64_t canonical_nan() const { return frac_bits == 23 ? kCanonicalNan32 : kCanonicalNan64; }
};

Params params(FpFormat fmt) { return fmt == FpFormat::F32 ? Params{8, 23} : Params{11, 52}; }

enum class Class { Zero, Finite, Inf, Nan };

struct Unpacked {
  bool     sign;
  Class    cls;
  int64_t  exp;  // value is sig * 2^exp
  uint64_t sig;
  bool     snan;
};

Unpacked unpack(const Params &p, uint64_t a) {
  Unpacked u{};
  uint64_t frac = a & p.frac_mask();
  uint64_t e    = (a >> p.frac_bits) & p.exp_mask();
  u.sign        = (a >> (p.frac_bits + p.exp_bits)) & 1;
  if (e == p.exp_mask()) {
    u.cls  = frac ? Class::Nan : Class::Inf;
    u.snan = frac && !((frac >> (p.frac_bits - 1)) & 1);
  } else if (e == 0) {
    u.cls = frac ? Class::Finite : Class::Zero;
    u.sig = frac;
    u.exp = 1 - p.bias() - p.frac_bits;
  } else {
    u.cls = Class::Finite;
    u.sig = frac | (1ull << p.frac_bits);
    u.exp = int64_t(e) - p.bias() - p.frac_bits;
  }
  return u;
}

uint64_t pack_zero(const Params &p, bool sign) {
  return uint64_t(sign) << (p.frac_bits + p.exp_bits);
}

uint64_t pack_inf(const Params &p, bool sign) {
  return pack_zero(p, sign) | (p.exp_mask() << p.frac_bits);
}

uint64_t pack_max(const Params &p, bool sign) {
  return pack_zero(p, sign) | ((p.exp_mask() - 1) << p.frac_bits) | p.frac_mask();
}

int msb128(u128 x) {
  uint64_t hi = uint64_t(x >> 64);
  if (hi) return 127 - __builtin_clzll(hi);
  return 63 - __builtin_clzll(uint64_t(x));
}

// ----------------------------------------------------------------------------
// Rounding
// ----------------------------------------------------------------------------

// Keeps the top `keep` bits of a normalized significand (bit 127 set) and
// rounds. keep may be zero or negative for results far below the subnormals.
u128 round_bits(u128 sig, int keep, bool sign, unsigned rm, bool &inexact) {
  u128 q;
  bool round_bit;
  bool sticky;
  if (keep <= 0) {
    q         = 0;
    round_bit = (keep == 0) && ((sig >> 127) & 1);
    sticky    = (keep == 0) ? ((sig << 1) != 0) : (sig != 0);
  } else if (keep >= 128) {
    q         = sig;
    round_bit = false;
    sticky    = false;
  } else {
    q         = sig >> (128 - keep);
    u128 rest = sig << keep;
    round_bit = (rest >> 127) & 1;
    sticky    = (rest << 1) != 0;
  }
  inexact  = round_bit || sticky;
  bool inc = false;
  switch (rm) {
    case RM_RNE: inc = round_bit && (sticky || (q & 1)); break;
    case RM_RTZ: inc = false; break;
    case RM_RDN: inc = inexact && sign; break;
    case RM_RUP: inc = inexact && !sign; break;
    case RM_RMM: inc = round_bit; break;
    case RM_ODD:
      if (inexact) q |= 1;
      break;
    default: break;
  }
  return q + (inc ? 1 : 0);
}

// Rounds sign * sig * 2^exp (sig nonzero) into the format. Tininess is
// detected after rounding, as RISC-V specifies.
uint64_t round_pack(const Params &p, bool sign, u128 sig, int64_t exp, unsigned rm,
                    unsigned &flags) {
  int shift = 127 - msb128(sig);
  sig <<= shift;
  exp -= shift;

  const int     prec  = p.frac_bits + 1;
  const int64_t emin  = 1 - p.bias();
  const int64_t emax  = p.bias();
  int64_t       e_top = exp + 127;
  bool          inexact;

  if (e_top >= emin) {
    u128 q = round_bits(sig, prec, sign, rm, inexact);
    if (q >> prec) {
      q >>= 1;
      e_top++;
    }
    if (e_top > emax) {
      flags |= FF_OF | FF_NX;
      bool to_inf = rm == RM_RNE || rm == RM_RMM || (rm == RM_RDN && sign) ||
                    (rm == RM_RUP && !sign);
      if (rm == RM_ODD) to_inf = false;
      return to_inf ? pack_inf(p, sign) : pack_max(p, sign);
    }
    if (inexact) flags |= FF_NX;
    uint64_t biased = uint64_t(e_top + p.bias());
    return pack_zero(p, sign) | (biased << p.frac_bits) | (uint64_t(q) & p.frac_mask());
  }

  // Tininess with an unbounded exponent range
  bool ignored;
  u128 unbounded = round_bits(sig, prec, sign, rm, ignored);
  bool tiny      = !((unbounded >> prec) && e_top + 1 >= emin);

  int  keep = prec - int(emin - e_top);
  u128 q    = round_bits(sig, keep, sign, rm, inexact);
  if (inexact) {
    flags |= FF_NX;
    if (tiny) flags |= FF_UF;
  }
  return pack_zero(p, sign) | uint64_t(q);
}

// ----------------------------------------------------------------------------
// Fused multiply-add core
// ----------------------------------------------------------------------------

uint64_t fma_core(FpFormat fmt, uint64_t a, uint64_t b, uint64_t c, bool has_c, unsigned rm,
                  unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  Unpacked     ub = unpack(p, b);
  Unpacked     uc = has_c ? unpack(p, c) : Unpacked{false, Class::Zero, 0, 0, false};

  bool any_snan = ua.snan || ub.snan || uc.snan;
  if (ua.cls == Class::Nan || ub.cls == Class::Nan) {
    if (any_snan) flags |= FF_NV;
    return p.canonical_nan();
  }
  bool prod_inf  = ua.cls == Class::Inf || ub.cls == Class::Inf;
  bool prod_zero = ua.cls == Class::Zero || ub.cls == Class::Zero;
  if (prod_inf && prod_zero) {
    flags |= FF_NV;
    return p.canonical_nan();
  }
  if (uc.cls == Class::Nan) {
    if (uc.snan) flags |= FF_NV;
    return p.canonical_nan();
  }

  bool psign = ua.sign ^ ub.sign;
  if (prod_inf) {
    if (uc.cls == Class::Inf && uc.sign != psign) {
      flags |= FF_NV;
      return p.canonical_nan();
    }
    return pack_inf(p, psign);
  }
  if (uc.cls == Class::Inf) return pack_inf(p, uc.sign);
  if (prod_zero) {
    if (!has_c) return pack_zero(p, psign);
    if (uc.cls == Class::Zero) {
      bool sign = (psign == uc.sign) ? psign : (rm == RM_RDN);
      return pack_zero(p, sign);
    }
    return c;
  }

  u128    psig = u128(ua.sig) * ub.sig;
  int64_t pexp = ua.exp + ub.exp;
  if (uc.cls == Class::Zero) return round_pack(p, psign, psig, pexp, rm, flags);

  // Align both terms at bit 125 and add with a sticky bit
  int pshift = 125 - msb128(psig);
  psig <<= pshift;
  pexp -= pshift;
  u128    csig   = u128(uc.sig);
  int     cshift = 125 - msb128(csig);
  csig <<= cshift;
  int64_t cexp   = uc.exp - cshift;

  bool    big_sign   = psign;
  u128    big        = psig;
  int64_t big_exp    = pexp;
  bool    small_sign = uc.sign;
  u128    small      = csig;
  int64_t dist       = pexp - cexp;
  if (cexp > pexp) {
    big_sign   = uc.sign;
    big        = csig;
    big_exp    = cexp;
    small_sign = psign;
    small      = psig;
    dist       = cexp - pexp;
  }
  if (dist >= 127) {
    small = small != 0;
  } else if (dist > 0) {
    bool sticky = (small & ((u128(1) << dist) - 1)) != 0;
    small       = (small >> dist) | u128(sticky);
  }

  u128 sum;
  bool sign;
  if (big_sign == small_sign) {
    sum  = big + small;
    sign = big_sign;
  } else if (big >= small) {
    sum  = big - small;
    sign = big_sign;
  } else {
    sum  = small - big;
    sign = small_sign;
  }
  if (sum == 0) return pack_zero(p, rm == RM_RDN);
  return round_pack(p, sign, sum, big_exp, rm, flags);
}

uint64_t one(FpFormat fmt) {
  return fmt == FpFormat::F32 ? 0x3f800000ull : 0x3ff0000000000000ull;
}

// Orders non-NaN values, with -0 equal to +0
int64_t order_key(const Params &p, uint64_t a) {
  uint64_t magnitude = a & ((1ull << (p.frac_bits + p.exp_bits)) - 1);
  bool     sign      = (a >> (p.frac_bits + p.exp_bits)) & 1;
  return sign ? -int64_t(magnitude) : int64_t(magnitude);
}

}  // namespace

// ----------------------------------------------------------------------------
// Public operations
// ----------------------------------------------------------------------------

bool fp_is_nan(FpFormat fmt, uint64_t a) { return unpack(params(fmt), a).cls == Class::Nan; }

bool fp_is_snan(FpFormat fmt, uint64_t a) { return unpack(params(fmt), a).snan; }

uint64_t fp_negate(FpFormat fmt, uint64_t a) {
  const Params p = params(fmt);
  return a ^ (1ull << (p.frac_bits + p.exp_bits));
}

uint64_t fp_fma(FpFormat fmt, uint64_t a, uint64_t b, uint64_t c, unsigned rm, unsigned &flags) {
  return fma_core(fmt, a, b, c, true, rm, flags);
}

uint64_t fp_mul(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  return fma_core(fmt, a, b, 0, false, rm, flags);
}

uint64_t fp_add(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  return fma_core(fmt, a, one(fmt), b, true, rm, flags);
}

uint64_t fp_sub(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  return fma_core(fmt, a, one(fmt), fp_negate(fmt, b), true, rm, flags);
}

uint64_t fp_min(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  Unpacked     ub = unpack(p, b);
  if (ua.snan || ub.snan) flags |= FF_NV;
  if (ua.cls == Class::Nan && ub.cls == Class::Nan) return p.canonical_nan();
  if (ua.cls == Class::Nan) return b;
  if (ub.cls == Class::Nan) return a;
  if (ua.cls == Class::Zero && ub.cls == Class::Zero) return ua.sign ? a : b;
  return order_key(p, a) < order_key(p, b) ? a : b;
}

uint64_t fp_max(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  Unpacked     ub = unpack(p, b);
  if (ua.snan || ub.snan) flags |= FF_NV;
  if (ua.cls == Class::Nan && ub.cls == Class::Nan) return p.canonical_nan();
  if (ua.cls == Class::Nan) return b;
  if (ub.cls == Class::Nan) return a;
  if (ua.cls == Class::Zero && ub.cls == Class::Zero) return ua.sign ? b : a;
  return order_key(p, a) > order_key(p, b) ? a : b;
}

bool fp_eq(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  Unpacked     ub = unpack(p, b);
  if (ua.snan || ub.snan) flags |= FF_NV;
  if (ua.cls == Class::Nan || ub.cls == Class::Nan) return false;
  return order_key(p, a) == order_key(p, b);
}

bool fp_lt(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags) {
  const Params p = params(fmt);
  if (unpack(p, a).cls == Class::Nan || unpack(p, b).cls == Class::Nan) {
    flags |= FF_NV;
    return false;
  }
  return order_key(p, a) < order_key(p, b);
}

bool fp_le(FpFormat fmt, uint64_t a, uint64_t b, unsigned &flags) {
  const Params p = params(fmt);
  if (unpack(p, a).cls == Class::Nan || unpack(p, b).cls == Class::Nan) {
    flags |= FF_NV;
    return false;
  }
  return order_key(p, a) <= order_key(p, b);
}

unsigned fp_class(FpFormat fmt, uint64_t a) {
  const Params p         = params(fmt);
  Unpacked     u         = unpack(p, a);
  bool         subnormal = u.cls == Class::Finite && ((a >> p.frac_bits) & p.exp_mask()) == 0;
  switch (u.cls) {
    case Class::Inf: return u.sign ? 1u << 0 : 1u << 7;
    case Class::Zero: return u.sign ? 1u << 3 : 1u << 4;
    case Class::Nan: return u.snan ? 1u << 8 : 1u << 9;
    default: break;
  }
  if (subnormal) return u.sign ? 1u << 2 : 1u << 5;
  return u.sign ? 1u << 1 : 1u << 6;
}

uint64_t fp_widen(uint64_t a, unsigned &flags) {
  const Params narrow = params(FpFormat::F32);
  const Params wide   = params(FpFormat::F64);
  Unpacked     u      = unpack(narrow, a);
  switch (u.cls) {
    case Class::Nan:
      if (u.snan) flags |= FF_NV;
      return kCanonicalNan64;
    case Class::Inf: return pack_inf(wide, u.sign);
    case Class::Zero: return pack_zero(wide, u.sign);
    default: break;
  }
  unsigned exact_flags = 0;
  return round_pack(wide, u.sign, u128(u.sig), u.exp, RM_RNE, exact_flags);
}

// ----------------------------------------------------------------------------
// Divide, square root and converts
// ----------------------------------------------------------------------------

uint64_t fp_div(FpFormat fmt, uint64_t a, uint64_t b, unsigned rm, unsigned &flags) {
  const Params p    = params(fmt);
  Unpacked     ua   = unpack(p, a);
  Unpacked     ub   = unpack(p, b);
  bool         sign = ua.sign ^ ub.sign;
  if (ua.cls == Class::Nan || ub.cls == Class::Nan) {
    if (ua.snan || ub.snan) flags |= FF_NV;
    return p.canonical_nan();
  }
  if ((ua.cls == Class::Inf && ub.cls == Class::Inf) ||
      (ua.cls == Class::Zero && ub.cls == Class::Zero)) {
    flags |= FF_NV;
    return p.canonical_nan();
  }
  if (ua.cls == Class::Inf) return pack_inf(p, sign);
  if (ub.cls == Class::Inf) return pack_zero(p, sign);
  if (ua.cls == Class::Zero) return pack_zero(p, sign);
  if (ub.cls == Class::Zero) {
    flags |= FF_DZ;
    return pack_inf(p, sign);
  }

  // Normalized significands, then a quotient with 60 extra bits and a sticky bit
  int     shift_a  = 63 - msb128(ua.sig) - 10;
  int     shift_b  = 63 - msb128(ub.sig) - 10;
  u128    dividend = u128(ua.sig << shift_a) << 60;
  u128    divisor  = u128(ub.sig << shift_b);
  u128    quotient = dividend / divisor;
  bool    sticky   = (dividend % divisor) != 0;
  int64_t exp      = (ua.exp - shift_a) - (ub.exp - shift_b) - 60 - 1;
  return round_pack(p, sign, (quotient << 1) | u128(sticky), exp, rm, flags);
}

uint64_t fp_sqrt(FpFormat fmt, uint64_t a, unsigned rm, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  if (ua.cls == Class::Nan) {
    if (ua.snan) flags |= FF_NV;
    return p.canonical_nan();
  }
  if (ua.cls == Class::Zero) return a;
  if (ua.sign) {
    flags |= FF_NV;
    return p.canonical_nan();
  }
  if (ua.cls == Class::Inf) return a;

  // sqrt(sig x 2^exp) with exp made even, on a 126-bit radicand
  u128    radicand = ua.sig;
  int64_t exp      = ua.exp;
  int     shift    = 125 - msb128(radicand);
  if ((exp - shift) & 1) shift--;
  radicand <<= shift;
  exp -= shift;
  u128 root = 0;
  for (int bit = 62; bit >= 0; bit--) {
    u128 trial = root | (u128(1) << bit);
    if (trial * trial <= radicand) root = trial;
  }
  bool sticky = root * root != radicand;
  return round_pack(p, false, (root << 1) | u128(sticky), exp / 2 - 1, rm, flags);
}

uint64_t fp_narrow(uint64_t a, unsigned rm, unsigned &flags) {
  const Params wide   = params(FpFormat::F64);
  const Params narrow = params(FpFormat::F32);
  Unpacked     u      = unpack(wide, a);
  switch (u.cls) {
    case Class::Nan:
      if (u.snan) flags |= FF_NV;
      return kCanonicalNan32;
    case Class::Inf: return pack_inf(narrow, u.sign);
    case Class::Zero: return pack_zero(narrow, u.sign);
    default: break;
  }
  return round_pack(narrow, u.sign, u128(u.sig), u.exp, rm, flags);
}

uint64_t fp_from_int(FpFormat fmt, uint64_t value, unsigned bits, bool is_signed, unsigned rm,
                     unsigned &flags) {
  const Params p     = params(fmt);
  uint64_t     mask  = bits >= 64 ? ~0ull : (1ull << bits) - 1;
  value &= mask;
  bool sign = is_signed && ((value >> (bits - 1)) & 1);
  uint64_t magnitude = sign ? ((~value + 1) & mask) : value;
  if (magnitude == 0) return pack_zero(p, false);
  return round_pack(p, sign, u128(magnitude), 0, rm, flags);
}

uint64_t fp_to_int(FpFormat fmt, uint64_t a, unsigned bits, bool is_signed, unsigned rm,
                   unsigned &flags) {
  const Params p       = params(fmt);
  Unpacked     u       = unpack(p, a);
  uint64_t     mask    = bits >= 64 ? ~0ull : (1ull << bits) - 1;
  uint64_t     max_pos = is_signed ? (mask >> 1) : mask;
  uint64_t     min_neg = is_signed ? ((mask >> 1) + 1) : 0;  // as a two's complement pattern
  if (u.cls == Class::Nan || (u.cls == Class::Inf && !u.sign)) {
    flags |= FF_NV;
    return max_pos;
  }
  if (u.cls == Class::Inf) {
    flags |= FF_NV;
    return min_neg & mask;
  }
  if (u.cls == Class::Zero) return 0;

  // Round the magnitude to an integer with the sign's direction
  u128 magnitude;
  bool inexact = false;
  if (u.exp >= 0) {
    if (u.exp > 70) {
      magnitude = ~u128(0);
    } else {
      magnitude = u128(u.sig) << u.exp;
    }
  } else {
    int  shift = int(-u.exp);
    u128 sig   = u128(u.sig);
    u128 q     = shift >= 128 ? 0 : sig >> shift;
    u128 rest  = shift >= 128 ? sig : sig - (q << shift);
    bool round_bit = shift >= 1 && shift <= 127 && ((rest >> (shift - 1)) & 1);
    bool sticky    = shift >= 1 && shift <= 127 ? (rest & ((u128(1) << (shift - 1)) - 1)) != 0
                                                : rest != 0;
    if (shift > 127) round_bit = false;
    inexact  = round_bit || sticky;
    bool inc = false;
    switch (rm) {
      case RM_RNE: inc = round_bit && (sticky || (q & 1)); break;
      case RM_RDN: inc = inexact && u.sign; break;
      case RM_RUP: inc = inexact && !u.sign; break;
      case RM_RMM: inc = round_bit; break;
      default: break;
    }
    magnitude = q + (inc ? 1 : 0);
  }

  // Range check on the rounded value
  if (u.sign) {
    u128 limit = is_signed ? u128(min_neg) : 0;
    if (magnitude > limit) {
      flags |= FF_NV;
      return min_neg & mask;
    }
    if (inexact) flags |= FF_NX;
    return uint64_t(-magnitude) & mask;
  }
  if (magnitude > u128(max_pos)) {
    flags |= FF_NV;
    return max_pos;
  }
  if (inexact) flags |= FF_NX;
  return uint64_t(magnitude);
}

// ----------------------------------------------------------------------------
// Reciprocal and reciprocal square-root estimates
// ----------------------------------------------------------------------------

namespace {

// Seven-bit lookup tables of the V specification, vfrec7 and vfrsqrt7
const uint8_t kRec7[128] = {
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
     99,  97,  96,  94,  93,  91,  90,  88,  87,  85,  84,  83,  81,  80,  79,  77,
     76,  75,  74,  72,  71,  70,  69,  68,  66,  65,  64,  63,  62,  61,  60,  59,
     58,  57,  56,  55,  54,  53,  52,  51,  50,  49,  48,  47,  46,  45,  44,  43,
     42,  41,  40,  40,  39,  38,  37,  36,  35,  35,  34,  33,  32,  31,  31,  30,
     29,  28,  28,  27,  26,  25,  25,  24,  23,  23,  22,  21,  21,  20,  19,  19,
     18,  17,  17,  16,  15,  15,  14,  14,  13,  12,  12,  11,  11,  10,   9,   9,
      8,   8,   7,   7,   6,   5,   5,   4,   4,   3,   3,   2,   2,   1,   1,   0,
};

// Index {exponent LSB, six significand MSBs}
const uint8_t kRsqrt7[128] = {
     52,  51,  50,  48,  47,  46,  44,  43,  42,  41,  40,  39,  38,  36,  35,  34,
     33,  32,  31,  30,  30,  29,  28,  27,  26,  25,  24,  23,  23,  22,  21,  20,
     19,  19,  18,  17,  16,  16,  15,  14,  14,  13,  12,  12,  11,  10,  10,   9,
      9,   8,   7,   7,   6,   6,   5,   4,   4,   3,   3,   2,   2,   1,   1,   0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100,  99,  97,  96,  95,  93,  92,  91,  90,  88,  87,  86,  85,  84,  83,  82,
     80,  79,  78,  77,  76,  75,  74,  73,  72,  71,  70,  70,  69,  68,  67,  66,
     65,  64,  63,  63,  62,  61,  60,  59,  59,  58,  57,  56,  56,  55,  54,  53,
};

// Normalized exponent and significand of a nonzero finite value
void normalize_estimate(const Params &p, uint64_t a, int64_t &exp, uint64_t &sig) {
  uint64_t frac  = a & p.frac_mask();
  uint64_t field = (a >> p.frac_bits) & p.exp_mask();
  if (field) {
    exp = int64_t(field);
    sig = frac;
    return;
  }
  int leading = __builtin_clzll(frac) - (64 - p.frac_bits);
  exp         = -leading;
  sig         = (frac << (1 - exp)) & p.frac_mask();
}

}  // namespace

uint64_t fp_rec7(FpFormat fmt, uint64_t a, unsigned rm, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  switch (ua.cls) {
    case Class::Nan:
      if (ua.snan) flags |= FF_NV;
      return p.canonical_nan();
    case Class::Inf: return pack_zero(p, ua.sign);
    case Class::Zero:
      flags |= FF_DZ;
      return pack_inf(p, ua.sign);
    default: break;
  }
  int64_t  exp;
  uint64_t sig;
  normalize_estimate(p, a, exp, sig);
  int64_t out_exp = 2 * int64_t(p.bias()) - 1 - exp;
  if (out_exp > 2 * int64_t(p.bias())) {
    flags |= FF_OF | FF_NX;
    bool to_inf = ua.sign ? (rm == RM_RDN || rm == RM_RNE || rm == RM_RMM)
                          : (rm == RM_RUP || rm == RM_RNE || rm == RM_RMM);
    return to_inf ? pack_inf(p, ua.sign) : pack_max(p, ua.sign);
  }
  uint64_t out_sig = uint64_t(kRec7[sig >> (p.frac_bits - 7)]) << (p.frac_bits - 7);
  if (out_exp <= 0) {
    out_sig = ((1ull << p.frac_bits) | out_sig) >> (1 - out_exp);
    out_exp = 0;
  }
  return pack_zero(p, ua.sign) | (uint64_t(out_exp) << p.frac_bits) | out_sig;
}

uint64_t fp_rsqrt7(FpFormat fmt, uint64_t a, unsigned &flags) {
  const Params p  = params(fmt);
  Unpacked     ua = unpack(p, a);
  if (ua.cls == Class::Nan) {
    if (ua.snan) flags |= FF_NV;
    return p.canonical_nan();
  }
  if (ua.cls == Class::Zero) {
    flags |= FF_DZ;
    return pack_inf(p, ua.sign);
  }
  if (ua.sign) {
    flags |= FF_NV;
    return p.canonical_nan();
  }
  if (ua.cls == Class::Inf) return pack_zero(p, false);
  int64_t  exp;
  uint64_t sig;
  normalize_estimate(p, a, exp, sig);
  unsigned index   = unsigned(((exp & 1) << 6) | int64_t(sig >> (p.frac_bits - 6)));
  int64_t  out_exp = (3 * int64_t(p.bias()) - 1 - exp) / 2;
  uint64_t out_sig = uint64_t(kRsqrt7[index]) << (p.frac_bits - 7);
  return (uint64_t(out_exp) << p.frac_bits) | out_sig;
}

// ----------------------------------------------------------------------------
// Reduction tree
// ----------------------------------------------------------------------------

uint64_t fp_reduce_tree(FpFormat fmt, FpReduceOp op, uint64_t scalar,
                        const std::vector<uint64_t> &elements, const std::vector<bool> &active,
                        unsigned rm, unsigned &flags) {
  using Partial          = std::optional<uint64_t>;
  constexpr unsigned kSlots = 4;
  const unsigned     words  = fmt == FpFormat::F32 ? 8 : 4;

  auto combine = [&](uint64_t a, uint64_t b) {
    switch (op) {
      case FpReduceOp::Min: return fp_min(fmt, a, b, flags);
      case FpReduceOp::Max: return fp_max(fmt, a, b, flags);
      default: return fp_add(fmt, a, b, rm, flags);
    }
  };

  // An empty side passes the other through unrounded
  auto node = [&](const Partial &a, const Partial &b) -> Partial {
    if (a && b) return combine(*a, *b);
    return a ? a : b;
  };

  // Partial sums, the first element of a word stored as it is
  Partial partial[kSlots][8];
  for (size_t i = 0; i < elements.size(); i++) {
    if (!active[i]) continue;
    size_t   group = i / words;
    unsigned word  = unsigned(i % words);
    Partial &slot  = partial[group % kSlots][word];
    slot           = slot ? combine(*slot, elements[i]) : elements[i];
  }

  // Slots, then lanes, then the halves of lane 0
  Partial result[8];
  for (unsigned w = 0; w < words; w++) {
    Partial low  = node(partial[0][w], partial[1][w]);
    Partial high = node(partial[2][w], partial[3][w]);
    result[w]    = node(low, high);
  }
  if (words == 8)
    for (unsigned w = 0; w < 4; w++) result[w] = node(result[w], result[w + 4]);
  for (unsigned w = 0; w < 2; w++) result[w] = node(result[w], result[w + 2]);
  result[0] = node(result[0], result[1]);

  return result[0] ? combine(scalar, *result[0]) : scalar;
}

}  // namespace ncv
