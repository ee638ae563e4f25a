#!/usr/bin/env python3
# ============================================================================
# gen_fpu_misc_cases.py
# FP misc and conversion lane vectors from SoftFloat
# ============================================================================
"""Writes dv/tests/cases/fpu_misc_ops.txt and dv/tests/cases/fpu_misc_cvt.txt.

Each line of fpu_misc_ops.txt is one lane operation of ncv_fpu_misc:

    misc op fmt rm a b select result mask flags_lo flags_hi

Each line of fpu_misc_cvt.txt is one lane operation of ncv_fpu_cvt:

    cvt op sew rm a result flags_lo flags_hi

op is the fpu_op_e name without its prefix. fmt is d (one FP64) or s (two
FP32, the high one in bits 63:32). sew is the instruction SEW in bits.
Operands and results are 64-bit hex words, select and mask hold one bit per
element in hex, and the flags are the fflags bits {NV, DZ, OF, UF, NX} in hex.
Lane layouts of the conversions follow ncv_fpu_cvt: a narrow source or result
element sits in the low half of the lane, a pair of elements in the low and
high halves, and a pair of 16-bit elements in bits 15:0 and 31:16.

Compares, conversions and rounding come from SoftFloat (softfloatpy) with
tininess detected after rounding. Min, max, sign injection, class and merge
follow IEEE 754-2019 and the RISC-V F extension as written below, and the
estimates follow RISC-V V extension 1.0, sections 13.9 and 13.10, with the
tables of those sections copied here. A 16-bit integer result is the 32-bit
conversion clamped to the 16-bit range, with only invalid raised when it
clamps, as IEEE 754 requires of an out-of-range conversion. Round to odd is
the round-towards-zero result with its lsb set when inexact.

Run from the repository root with softfloatpy installed:

    python3 dv/tests/gen_fpu_misc_cases.py
"""

import os
import random

import softfloatpy as sf

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RM_RTZ = 1

FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, 4),
    (sf.ExceptionFlag.INFINITE, 3),
    (sf.ExceptionFlag.OVERFLOW, 2),
    (sf.ExceptionFlag.UNDERFLOW, 1),
    (sf.ExceptionFlag.INEXACT, 0),
]
NV = 0x10
DZ = 0x08
OF = 0x04
NX = 0x01

# RISC-V V extension 1.0, section 13.10
REC7_TABLE = [
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
    99, 97, 96, 94, 93, 91, 90, 88, 87, 85, 84, 83, 81, 80, 79, 77,
    76, 75, 74, 72, 71, 70, 69, 68, 66, 65, 64, 63, 62, 61, 60, 59,
    58, 57, 56, 55, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45, 44, 43,
    42, 41, 40, 40, 39, 38, 37, 36, 35, 35, 34, 33, 32, 31, 31, 30,
    29, 28, 28, 27, 26, 25, 25, 24, 23, 23, 22, 21, 21, 20, 19, 19,
    18, 17, 17, 16, 15, 15, 14, 14, 13, 12, 12, 11, 11, 10, 9, 9,
    8, 8, 7, 7, 6, 5, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
]

# RISC-V V extension 1.0, section 13.9, indexed by {exponent lsb, six MSBs}
RSQRT7_TABLE = [
    52, 51, 50, 48, 47, 46, 44, 43, 42, 41, 40, 39, 38, 36, 35, 34,
    33, 32, 31, 30, 30, 29, 28, 27, 26, 25, 24, 23, 23, 22, 21, 20,
    19, 19, 18, 17, 16, 16, 15, 14, 14, 13, 12, 12, 11, 10, 10, 9,
    9, 8, 7, 7, 6, 6, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100, 99, 97, 96, 95, 93, 92, 91, 90, 88, 87, 86, 85, 84, 83, 82,
    80, 79, 78, 77, 76, 75, 74, 73, 72, 71, 70, 70, 69, 68, 67, 66,
    65, 64, 63, 63, 62, 61, 60, 59, 59, 58, 57, 56, 56, 55, 54, 53,
]


# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

class Format:
    def __init__(self, name, exp_bits, man_bits, cls):
        self.name = name
        self.exp_bits = exp_bits
        self.man_bits = man_bits
        self.width = 1 + exp_bits + man_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.cls = cls
        self.exp_max = (1 << exp_bits) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.canonical_nan = (self.exp_max << man_bits) | (1 << (man_bits - 1))

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | man

    def fields(self, bits):
        return (bits >> (self.width - 1),
                (bits >> self.man_bits) & self.exp_max,
                bits & ((1 << self.man_bits) - 1))

    def is_nan(self, bits):
        _, exp, man = self.fields(bits)
        return exp == self.exp_max and man != 0

    def is_snan(self, bits):
        return self.is_nan(bits) and not (bits >> (self.man_bits - 1)) & 1

    def value(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def specials(self):
        m = self.man_bits
        top = 1 << (m - 1)
        full = (1 << m) - 1
        values = [
            self.pack(0, 0, 0),
            self.pack(0, 0, 1),
            self.pack(0, 0, full),
            self.pack(0, 0, top),
            self.pack(0, 0, top >> 1),
            self.pack(0, 0, (top >> 1) - 1),
            self.pack(0, 1, 0),
            self.pack(0, 1, full),
            self.pack(0, self.bias, 0),
            self.pack(0, self.bias, top),
            self.pack(0, self.bias - 1, full),
            self.pack(0, self.exp_max - 2, 0),
            self.pack(0, self.exp_max - 1, full),
            self.pack(0, self.exp_max - 1, 0),
            self.pack(0, self.exp_max, 0),
            self.pack(0, self.exp_max, top),
            self.pack(0, self.exp_max, 1),
            self.pack(0, self.exp_max, top | 5),
        ]
        return values + [v | self.sign_bit for v in values]

    def random_value(self, rng, exp_lo=0, exp_hi=None):
        hi = self.exp_max if exp_hi is None else exp_hi
        exp = rng.randint(max(0, exp_lo), min(self.exp_max, hi))
        style = rng.randrange(4)
        if style == 0:
            man = rng.getrandbits(self.man_bits)
        elif style == 1:
            run = rng.randint(1, self.man_bits)
            man = ((1 << run) - 1) << rng.randint(0, self.man_bits - run)
        elif style == 2:
            man = rng.getrandbits(self.man_bits) & ~((1 << rng.randint(0, self.man_bits)) - 1)
        else:
            man = (1 << self.man_bits) - 1 - rng.getrandbits(rng.randint(1, 4))
        return self.pack(rng.getrandbits(1), exp, man & ((1 << self.man_bits) - 1))


FP64 = Format("d", 11, 52, sf.Float64)
FP32 = Format("s", 8, 23, sf.Float32)


def raised_flags():
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & int(flag):
            flags |= 1 << bit
    return flags


def to_bits(value):
    return int.from_bytes(value.to_bytes(), "big")


# ----------------------------------------------------------------------------
# Misc reference
# ----------------------------------------------------------------------------

COMPARES = {
    # op: (function of (fmt, a, b) giving the SoftFloat call, negate)
    "Mfeq": (lambda f, a, b: (f"f{f.width}_eq", a, b), False),
    "Mfne": (lambda f, a, b: (f"f{f.width}_eq", a, b), True),
    "Mflt": (lambda f, a, b: (f"f{f.width}_lt", a, b), False),
    "Mfle": (lambda f, a, b: (f"f{f.width}_le", a, b), False),
    "Mfgt": (lambda f, a, b: (f"f{f.width}_lt", b, a), False),
    "Mfge": (lambda f, a, b: (f"f{f.width}_le", b, a), False),
}


def ref_compare(fmt, op, a, b):
    call, negate = COMPARES[op]
    name, x, y = call(fmt, a, b)
    sf.set_exception_flags(0)
    result = bool(getattr(sf, name)(fmt.value(x), fmt.value(y)))
    return int(result != negate), raised_flags()


def ref_min_max(fmt, op, a, b):
    flags = NV if fmt.is_snan(a) or fmt.is_snan(b) else 0
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.canonical_nan, flags
    if fmt.is_nan(a):
        return b, flags
    if fmt.is_nan(b):
        return a, flags
    a_less = bool(getattr(sf, f"f{fmt.width}_lt_quiet")(fmt.value(a), fmt.value(b)))
    b_less = bool(getattr(sf, f"f{fmt.width}_lt_quiet")(fmt.value(b), fmt.value(a)))
    if not a_less and not b_less:
        # Equal values: only the zeros differ, and -0 counts as the smaller
        a_less = bool(a & fmt.sign_bit) and not b & fmt.sign_bit
        b_less = bool(b & fmt.sign_bit) and not a & fmt.sign_bit
    if op == "Min":
        return (b if b_less else a), flags
    return (b if a_less else a), flags


def ref_class(fmt, a):
    sign, exp, man = fmt.fields(a)
    if exp == fmt.exp_max:
        if man == 0:
            return 1 << (0 if sign else 7)
        return 1 << (8 if fmt.is_snan(a) else 9)
    if exp == 0:
        if man == 0:
            return 1 << (3 if sign else 4)
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def normalize_estimate(fmt, a):
    """Normalized exponent and fraction of a nonzero finite value."""
    _, exp, man = fmt.fields(a)
    if exp != 0:
        return exp, man
    zeros = fmt.man_bits - man.bit_length()
    frac = (man << (zeros + 1)) & ((1 << fmt.man_bits) - 1)
    return -zeros, frac


def ref_rec7(fmt, a, rm):
    sign, exp, man = fmt.fields(a)
    sign_bits = sign << (fmt.width - 1)
    if fmt.is_nan(a):
        return fmt.canonical_nan, NV if fmt.is_snan(a) else 0
    if exp == fmt.exp_max:
        return sign_bits, 0
    if exp == 0 and man == 0:
        return sign_bits | fmt.pack(0, fmt.exp_max, 0), DZ
    norm_exp, frac = normalize_estimate(fmt, a)
    out_exp = 2 * fmt.bias - 1 - norm_exp
    if out_exp > 2 * fmt.bias:
        to_inf = rm in (0, 4) or (rm == 2 and sign) or (rm == 3 and not sign)
        big = fmt.pack(0, fmt.exp_max, 0) if to_inf else fmt.pack(0, fmt.exp_max - 1,
                                                                   (1 << fmt.man_bits) - 1)
        return sign_bits | big, OF | NX
    out_frac = REC7_TABLE[frac >> (fmt.man_bits - 7)] << (fmt.man_bits - 7)
    if out_exp < 1:
        out_frac = ((1 << fmt.man_bits) | out_frac) >> (1 - out_exp)
        out_exp = 0
    return sign_bits | fmt.pack(0, out_exp, out_frac), 0


def ref_rsqrt7(fmt, a):
    sign, exp, man = fmt.fields(a)
    if fmt.is_nan(a):
        return fmt.canonical_nan, NV if fmt.is_snan(a) else 0
    if exp == 0 and man == 0:
        return (sign << (fmt.width - 1)) | fmt.pack(0, fmt.exp_max, 0), DZ
    if sign:
        return fmt.canonical_nan, NV
    if exp == fmt.exp_max:
        return 0, 0
    norm_exp, frac = normalize_estimate(fmt, a)
    index = ((norm_exp & 1) << 6) | (frac >> (fmt.man_bits - 6))
    out_exp = (3 * fmt.bias - 1 - norm_exp) // 2
    return fmt.pack(0, out_exp, RSQRT7_TABLE[index] << (fmt.man_bits - 7)), 0


def ref_misc(fmt, op, rm, a, b, select):
    """One element; returns (result bits, mask bit, flags)."""
    sign = fmt.sign_bit
    body = a & (sign - 1)
    if op in COMPARES:
        mask, flags = ref_compare(fmt, op, a, b)
        return 0, mask, flags
    if op in ("Min", "Max"):
        result, flags = ref_min_max(fmt, op, a, b)
        return result, 0, flags
    if op == "Sgnj":
        return (b & sign) | body, 0, 0
    if op == "Sgnjn":
        return (~b & sign) | body, 0, 0
    if op == "Sgnjx":
        return ((a ^ b) & sign) | body, 0, 0
    if op == "Class":
        return ref_class(fmt, a), 0, 0
    if op == "Merge":
        return (b if select else a), 0, 0
    if op == "Mv":
        return b, 0, 0
    if op == "Rec7":
        result, flags = ref_rec7(fmt, a, rm)
        return result, 0, flags
    if op == "Rsqrt7":
        result, flags = ref_rsqrt7(fmt, a)
        return result, 0, flags
    raise ValueError(op)


def check_spec_examples():
    """The worked examples of the estimate sections."""
    assert ref_rsqrt7(FP32, 0x00718abc) == (0x5f080000, 0)
    assert ref_rsqrt7(FP32, 0x7f765432) == (0x1f820000, 0)
    assert ref_rec7(FP32, 0x00718abc, 0) == (0x7e900000, 0)
    assert ref_rec7(FP32, 0x7f765432, 0) == (0x00214000, 0)


def misc_line(op, fmt, rm, elems):
    """elems is a list of (a, b, select), one per element, low first."""
    a_word = b_word = result_word = 0
    select_bits = mask_bits = 0
    flags = []
    for index, (a, b, select) in enumerate(elems):
        result, mask, elem_flags = ref_misc(fmt, op, rm, a, b, select)
        shift = index * 32
        a_word |= a << shift
        b_word |= b << shift
        result_word |= result << shift
        select_bits |= select << index
        mask_bits |= mask << index
        flags.append(elem_flags)
    flags += [0] * (2 - len(flags))
    return (f"misc {op} {fmt.name} {rm} {a_word:016x} {b_word:016x} {select_bits:x} "
            f"{result_word:016x} {mask_bits:x} {flags[0]:02x} {flags[1]:02x}")


BINARY_OPS = ["Min", "Max", "Sgnj", "Sgnjn", "Sgnjx", "Mfeq", "Mfne", "Mflt", "Mfle", "Mfgt",
              "Mfge"]


def misc_operand_pairs(fmt, rng, count):
    specials = fmt.specials()
    pairs = []
    for _ in range(count):
        style = rng.randrange(5)
        if style == 0:
            pairs.append((rng.choice(specials), rng.choice(specials)))
        elif style == 1:
            a = fmt.random_value(rng)
            pairs.append((a, a))
        elif style == 2:
            # Same binade, differing only low in the fraction
            a = fmt.random_value(rng)
            pairs.append((a, a ^ rng.getrandbits(rng.randint(1, 8))))
        elif style == 3:
            a = fmt.random_value(rng)
            pairs.append((a, a ^ fmt.sign_bit))
        else:
            pairs.append((fmt.random_value(rng), fmt.random_value(rng)))
    return pairs


def misc_lines(rng):
    lines = []
    for op in BINARY_OPS:
        for fmt in (FP64, FP32):
            elems_per_line = 1 if fmt is FP64 else 2
            pairs = misc_operand_pairs(fmt, rng, 48 * elems_per_line)
            for start in range(0, len(pairs), elems_per_line):
                group = [(a, b, 0) for a, b in pairs[start:start + elems_per_line]]
                lines.append(misc_line(op, fmt, rng.randrange(5), group))

    for fmt in (FP64, FP32):
        elems_per_line = 1 if fmt is FP64 else 2
        specials = fmt.specials()
        # Every special through the unary ops, then random and subnormal
        # values, with each rounding mode on the tiny subnormals
        unary = specials + [fmt.random_value(rng) for _ in range(24)]
        unary += [fmt.pack(rng.getrandbits(1), 0,
                           rng.getrandbits(fmt.man_bits) >> rng.randint(0, 8))
                  for _ in range(16)]
        tiny = [fmt.pack(sign, 0, man) for sign in (0, 1)
                for man in (1, 3, (1 << (fmt.man_bits - 2)) - 1, 1 << (fmt.man_bits - 2))]
        for op in ("Class", "Rec7", "Rsqrt7"):
            values = list(unary)
            rng.shuffle(values)
            for start in range(0, len(values), elems_per_line):
                group = [(a, 0, 0) for a in values[start:start + elems_per_line]]
                lines.append(misc_line(op, fmt, rng.randrange(5), group))
        for rm in range(5):
            for start in range(0, len(tiny), elems_per_line):
                group = [(a, 0, 0) for a in tiny[start:start + elems_per_line]]
                lines.append(misc_line("Rec7", fmt, rm, group))
        # Large normals give subnormal reciprocals
        for exp in (fmt.exp_max - 1, fmt.exp_max - 2, fmt.exp_max - 3):
            for start in range(0, 4, elems_per_line):
                group = [(fmt.pack(rng.getrandbits(1), exp, rng.getrandbits(fmt.man_bits)), 0, 0)
                         for _ in range(elems_per_line)]
                lines.append(misc_line("Rec7", fmt, rng.randrange(5), group))
        for op in ("Merge", "Mv"):
            for _ in range(12):
                group = [(rng.choice(specials + [fmt.random_value(rng)]), fmt.random_value(rng),
                          rng.getrandbits(1)) for _ in range(elems_per_line)]
                lines.append(misc_line(op, fmt, rng.randrange(5), group))
    return lines


# ----------------------------------------------------------------------------
# Conversion reference
# ----------------------------------------------------------------------------

class IntType:
    def __init__(self, bits, signed):
        self.bits = bits
        self.signed = signed
        self.mask = (1 << bits) - 1
        self.low = -(1 << (bits - 1)) if signed else 0
        self.high = (1 << (bits - 1)) - 1 if signed else self.mask

    def to_signed(self, raw):
        if self.signed and raw >> (self.bits - 1):
            return raw - (1 << self.bits)
        return raw


def float_to_int(fmt, bits, dst, rm):
    """SoftFloat conversion to a 16, 32 or 64-bit integer."""
    value = fmt.value(bits)
    call_bits = 32 if dst.bits == 16 else dst.bits
    name = f"f{fmt.width}_to_{'i' if dst.signed else 'ui'}{call_bits}"
    sf.set_exception_flags(0)
    raw = to_bits(getattr(sf, name)(value, ROUNDING[rm], True))
    flags = raised_flags()
    result = IntType(call_bits, dst.signed).to_signed(raw)
    if dst.bits == 16 and not dst.low <= result <= dst.high:
        result = dst.high if result > dst.high else dst.low
        flags = NV
    return result & dst.mask, flags


def int_to_float(raw, src, fmt, rm):
    value = src.to_signed(raw & src.mask)
    call_bits = 64 if src.bits == 64 else 32
    prefix = "i" if src.signed else "ui"
    converted = getattr(sf, f"{prefix}{call_bits}_to_f{fmt.width}")
    arg = getattr(sf, f"{'Int' if src.signed else 'UInt'}{call_bits}").from_int(value)
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = to_bits(converted(arg))
    return result, raised_flags()


def float_to_float(src, bits, dst, rm, odd=False):
    name = f"f{src.width}_to_f{dst.width}"
    sf.set_rounding_mode(ROUNDING[RM_RTZ if odd else rm])
    sf.set_exception_flags(0)
    result = to_bits(getattr(sf, name)(src.value(bits)))
    flags = raised_flags()
    if odd and flags & NX and not dst.is_nan(result):
        result |= 1
    return result, flags


# Each conversion: op -> (shape, kind, signed, rtz)
CONVERSIONS = {
    "CvtXuF": ("single", "f2i", False, False),
    "CvtXF": ("single", "f2i", True, False),
    "CvtRtzXuF": ("single", "f2i", False, True),
    "CvtRtzXF": ("single", "f2i", True, True),
    "CvtFXu": ("single", "i2f", False, False),
    "CvtFX": ("single", "i2f", True, False),
    "WcvtXuF": ("widen", "f2i", False, False),
    "WcvtXF": ("widen", "f2i", True, False),
    "WcvtRtzXuF": ("widen", "f2i", False, True),
    "WcvtRtzXF": ("widen", "f2i", True, True),
    "WcvtFXu": ("widen", "i2f", False, False),
    "WcvtFX": ("widen", "i2f", True, False),
    "WcvtFF": ("widen", "f2f", False, False),
    "NcvtXuF": ("narrow", "f2i", False, False),
    "NcvtXF": ("narrow", "f2i", True, False),
    "NcvtRtzXuF": ("narrow", "f2i", False, True),
    "NcvtRtzXF": ("narrow", "f2i", True, True),
    "NcvtFXu": ("narrow", "i2f", False, False),
    "NcvtFX": ("narrow", "i2f", True, False),
    "NcvtFF": ("narrow", "f2f", False, False),
    "NcvtRodFF": ("narrow", "f2f", False, False),
}

# SEWs built for each shape and kind (FP16 and 8-bit integers are not)
SEWS = {
    ("single", "f2i"): (32, 64),
    ("single", "i2f"): (32, 64),
    ("widen", "f2i"): (32,),
    ("widen", "i2f"): (16, 32),
    ("widen", "f2f"): (32,),
    ("narrow", "f2i"): (16, 32),
    ("narrow", "i2f"): (32,),
    ("narrow", "f2f"): (32,),
}


def fp_of(bits):
    return FP64 if bits == 64 else FP32


def widths(shape, sew):
    """Source and destination element widths."""
    if shape == "widen":
        return sew, 2 * sew
    if shape == "narrow":
        return 2 * sew, sew
    return sew, sew


def ref_convert(op, sew, rm, value):
    shape, kind, signed, rtz = CONVERSIONS[op]
    src_bits, dst_bits = widths(shape, sew)
    mode = RM_RTZ if rtz else rm
    if kind == "f2i":
        return float_to_int(fp_of(src_bits), value, IntType(dst_bits, signed), mode)
    if kind == "i2f":
        return int_to_float(value, IntType(src_bits, signed), fp_of(dst_bits), mode)
    return float_to_float(fp_of(src_bits), value, fp_of(dst_bits), mode, op == "NcvtRodFF")


def elements_per_lane(shape, sew):
    src_bits, dst_bits = widths(shape, sew)
    return 2 if max(src_bits, dst_bits) == 32 else 1


def cvt_line(op, sew, rm, values):
    shape, _, _, _ = CONVERSIONS[op]
    src_bits, dst_bits = widths(shape, sew)
    a_word = result_word = 0
    flags = []
    for index, value in enumerate(values):
        result, elem_flags = ref_convert(op, sew, rm, value)
        a_word |= value << (index * src_bits if src_bits == 16 else index * 32)
        result_word |= result << (index * dst_bits if dst_bits == 16 else index * 32)
        flags.append(elem_flags)
    flags += [0] * (2 - len(flags))
    return f"cvt {op} {sew} {rm} {a_word:016x} {result_word:016x} {flags[0]:02x} {flags[1]:02x}"


def float_sources(fmt, rng, count):
    """Specials, integer boundaries and random values around the integer range."""
    values = list(fmt.specials())
    boundaries = []
    for bits in (16, 32, 64):
        for edge in (1 << (bits - 1), 1 << bits):
            boundaries += [edge, edge - 1, edge + 1, -edge, -edge - 1, -edge + 1]
    halves = [0.5, 1.5, 2.5, 3.5, -0.5, -1.5, -2.5, 0.25, 0.75, -0.75, 32767.5, -32768.5,
              65535.5, 2147483647.5, -2147483648.5, 4294967295.5]
    edges = []
    for number in boundaries + halves:
        sf.set_rounding_mode(ROUNDING[0])
        bits = to_bits(fmt.cls.from_float(float(number)))
        edges += [bits, bits + 1, bits - 1]
    values += rng.sample(edges, count // 3)
    while len(values) < count:
        values.append(fmt.random_value(rng, fmt.bias - 3, fmt.bias + 66))
    return [v & ((1 << fmt.width) - 1) for v in values]


def int_sources(bits, rng, count):
    mask = (1 << bits) - 1
    values = [0, 1, mask, mask - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1, (1 << (bits - 1)) + 1]
    for run in (24, 25, 26, 53, 54, 55):
        if run < bits:
            values += [(1 << run) - 1, (1 << run) + 1, (1 << run) + 3, ((1 << run) | 1) << 2]
    while len(values) < count:
        width = rng.randint(1, bits)
        value = rng.getrandbits(width)
        if rng.randrange(2):
            value = (-value) & mask
        values.append(value)
    return [v & mask for v in values]


def narrowing_float_sources(rng, count):
    """FP64 values around the FP32 range limits and tininess edge."""
    values = list(FP64.specials())
    for exp in (FP64.bias + 127, FP64.bias + 128, FP64.bias - 126, FP64.bias - 127,
                FP64.bias - 149, FP64.bias - 150, FP64.bias - 151):
        fractions = (0, (1 << 52) - 1, ((1 << 23) - 1) << 29, ((1 << 24) - 1) << 28,
                     1 << 28, (1 << 28) | 1, (1 << 29) - 1)
        values += [FP64.pack(sign, exp, man & ((1 << 52) - 1)) for sign in (0, 1)
                   for man in fractions]
    while len(values) < count:
        values.append(FP64.random_value(rng, FP64.bias - 160, FP64.bias + 130))
    return values


def cvt_lines(rng):
    lines = []
    for op, (shape, kind, _, _) in CONVERSIONS.items():
        for sew in SEWS[(shape, kind)]:
            src_bits, _ = widths(shape, sew)
            per_lane = elements_per_lane(shape, sew)
            if kind == "i2f":
                values = int_sources(src_bits, rng, 56 * per_lane)
            elif kind == "f2f" and src_bits == 64:
                values = narrowing_float_sources(rng, 160)
            else:
                values = float_sources(fp_of(src_bits), rng, 64 * per_lane)
            rng.shuffle(values)
            for start in range(0, len(values), per_lane):
                group = values[start:start + per_lane]
                if len(group) < per_lane:
                    group.append(values[0])
                lines.append(cvt_line(op, sew, rng.randrange(5), group))
    return lines


def main():
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    check_spec_examples()
    rng = random.Random(20261)
    os.makedirs(CASES_DIR, exist_ok=True)
    outputs = [("fpu_misc_ops.txt", misc_lines(rng)), ("fpu_misc_cvt.txt", cvt_lines(rng))]
    for name, lines in outputs:
        with open(os.path.join(CASES_DIR, name), "w") as out:
            out.write("\n".join(lines) + "\n")
        print(f"{name}: {len(lines)} lines")


if __name__ == "__main__":
    main()
