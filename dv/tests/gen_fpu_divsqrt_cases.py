#!/usr/bin/env python3
# ============================================================================
# gen_fpu_divsqrt_cases.py
# FP divide and square-root lane vectors from SoftFloat
# ============================================================================
"""Writes dv/tests/cases/fpu_divsqrt_special.txt, fpu_divsqrt_f64.txt and
fpu_divsqrt_f32.txt.

Each line is one lane operation of ncv_fpu_divsqrt:

    op fmt rm a b result flags_lo flags_hi

op is the fpu_op_e name without its prefix (Div, Rdiv or Sqrt). fmt is d
(one FP64) or s (two FP32, the high one in bits 63:32). a holds the vs2
elements and b the vs1 elements, so Div gives a / b, Rdiv gives b / a and
Sqrt gives sqrt(a) with b ignored. Words are hex, and the flags are the
fflags bits {NV, DZ, OF, UF, NX} in hex per element.

Results and flags come from SoftFloat (softfloatpy) with tininess detected
after rounding. NaN results are replaced by the RISC-V canonical NaN.

Run from the repository root with softfloatpy installed:

    python3 dv/tests/gen_fpu_divsqrt_cases.py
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

FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, 4),
    (sf.ExceptionFlag.INFINITE, 3),
    (sf.ExceptionFlag.OVERFLOW, 2),
    (sf.ExceptionFlag.UNDERFLOW, 1),
    (sf.ExceptionFlag.INEXACT, 0),
]
NX = 0x01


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
        self.man_mask = (1 << man_bits) - 1
        self.canonical_nan = (self.exp_max << man_bits) | (1 << (man_bits - 1))

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | (man & self.man_mask)

    def is_nan(self, bits):
        return (bits >> self.man_bits) & self.exp_max == self.exp_max and bits & self.man_mask

    def value(self, bits):
        return self.cls.from_bytes(bits.to_bytes(self.width // 8, "big"))

    def bits(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def specials(self):
        m = self.man_bits
        top = 1 << (m - 1)
        values = [
            self.pack(0, 0, 0),
            self.pack(0, 0, 1),
            self.pack(0, 0, self.man_mask),
            self.pack(0, 0, top | 3),
            self.pack(0, 1, 0),
            self.pack(0, self.bias, 0),
            self.pack(0, self.bias, top),
            self.pack(0, self.exp_max - 1, self.man_mask),
            self.pack(0, self.exp_max, 0),
            self.pack(0, self.exp_max, top),
            self.pack(0, self.exp_max, 1),
            self.pack(0, self.exp_max, top | 5),
        ]
        return values + [v | self.sign_bit for v in values]

    def random_man(self, rng):
        style = rng.randrange(4)
        if style == 0:
            return rng.getrandbits(self.man_bits)
        if style == 1:
            run = rng.randint(1, self.man_bits)
            return ((1 << run) - 1) << rng.randint(0, self.man_bits - run)
        if style == 2:
            return rng.getrandbits(self.man_bits) & ~((1 << rng.randint(0, self.man_bits)) - 1)
        return self.man_mask - rng.getrandbits(rng.randint(1, 4))

    def random_value(self, rng, exp_lo=0, exp_hi=None, sign=None):
        hi = self.exp_max - 1 if exp_hi is None else exp_hi
        exp = rng.randint(max(0, exp_lo), min(self.exp_max - 1, hi))
        if sign is None:
            sign = rng.getrandbits(1)
        return self.pack(sign, exp, self.random_man(rng))


FP64 = Format("d", 11, 52, sf.Float64)
FP32 = Format("s", 8, 23, sf.Float32)


# ----------------------------------------------------------------------------
# Reference
# ----------------------------------------------------------------------------

def raised_flags():
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & int(flag):
            flags |= 1 << bit
    return flags


def ref_op(fmt, op, rm, a, b):
    """One element; returns (result bits, flags)."""
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    if op == "Sqrt":
        value = getattr(sf, f"f{fmt.width}_sqrt")(fmt.value(a))
    elif op == "Div":
        value = getattr(sf, f"f{fmt.width}_div")(fmt.value(a), fmt.value(b))
    else:
        value = getattr(sf, f"f{fmt.width}_div")(fmt.value(b), fmt.value(a))
    result = fmt.bits(value)
    flags = raised_flags()
    if fmt.is_nan(result):
        result = fmt.canonical_nan
    return result, flags


def ref_mul(fmt, rm, a, b):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    value = getattr(sf, f"f{fmt.width}_mul")(fmt.value(a), fmt.value(b))
    return fmt.bits(value), raised_flags()


def lane_line(op, fmt, rm, elems):
    """elems is a list of (a, b), one per element, low first."""
    a_word = b_word = result_word = 0
    flags = []
    for index, (a, b) in enumerate(elems):
        result, elem_flags = ref_op(fmt, op, rm, a, b)
        shift = 32 * index
        a_word |= a << shift
        b_word |= b << shift
        result_word |= result << shift
        flags.append(elem_flags)
    if len(flags) == 1:
        flags.append(0)
    return (f"{op} {fmt.name} {rm} {a_word:016x} {b_word:016x} {result_word:016x} "
            f"{flags[0]:x} {flags[1]:x}")


def lines_of(op, fmt, rng, pairs):
    """Packs operand pairs into lines, two per line for FP32."""
    per_lane = 1 if fmt is FP64 else 2
    lines = []
    for start in range(0, len(pairs), per_lane):
        group = pairs[start:start + per_lane]
        while len(group) < per_lane:
            group.append(pairs[0])
        lines.append(lane_line(op, fmt, rng.randrange(5), group))
    return lines


# ----------------------------------------------------------------------------
# Operand sets
# ----------------------------------------------------------------------------

def special_pairs(fmt, rng):
    values = fmt.specials()
    pairs = [(a, b) for a in values for b in values]
    rng.shuffle(pairs)
    return pairs


def random_pairs(fmt, rng, count):
    return [(fmt.random_value(rng), fmt.random_value(rng)) for _ in range(count)]


def subnormal_pairs(fmt, rng, count):
    """Subnormal operands, and quotients near and below the normal range."""
    pairs = []
    for _ in range(count):
        style = rng.randrange(3)
        if style == 0:
            pairs.append((fmt.random_value(rng, 0, 0), fmt.random_value(rng)))
        elif style == 1:
            pairs.append((fmt.random_value(rng), fmt.random_value(rng, 0, 0)))
        else:
            a = fmt.random_value(rng, 1, fmt.bias)
            a_exp = (a >> fmt.man_bits) & fmt.exp_max
            # Quotient exponent from one binade above the normal range down
            # to below the smallest subnormal
            target = rng.randint(-fmt.man_bits - 2, 1)
            b_exp = a_exp - target
            if b_exp >= fmt.exp_max:
                b_exp = fmt.exp_max - 1
            pairs.append((a, fmt.pack(rng.getrandbits(1), b_exp, fmt.random_man(rng))))
    return pairs


def tiny_edge_pairs(fmt, rng, count):
    """Quotients on the smallest normal or a few of its ulps away.

    The dividend starts as the exact product of the smallest normal and a
    divisor above one and is moved by a few ulps.
    """
    pairs = []
    smallest = fmt.pack(0, 1, 0)
    for _ in range(count):
        b = fmt.pack(0, rng.randint(fmt.bias + 1, fmt.bias + 24), rng.getrandbits(fmt.man_bits))
        exact, _ = ref_mul(fmt, 0, smallest, b)
        a = exact + rng.choice([0, 0, 0, -1, 1, 2])
        sign = rng.getrandbits(1)
        pairs.append((a | (sign << (fmt.width - 1)), b | (rng.getrandbits(1) << (fmt.width - 1))))
    return pairs


def tie_pairs(fmt, rng, count):
    """Exact quotients halfway between two subnormals.

    Quotients of normal results are never ties, so ties come from dividing
    an odd multiple of half the smallest subnormal by a power of two.
    """
    pairs = []
    for _ in range(count):
        odd = 2 * rng.getrandbits(rng.randint(1, fmt.man_bits // 2)) + 1
        shift = rng.randint(1, 40)
        # odd * 2^(shift - 1) smallest subnormals, exact in the format
        units = odd << (shift - 1)
        top = units.bit_length() - 1
        if top < fmt.man_bits:
            a = fmt.pack(rng.getrandbits(1), 0, units)
        else:
            a = fmt.pack(rng.getrandbits(1), top - fmt.man_bits + 1, units >> (top - fmt.man_bits))
        b = fmt.pack(rng.getrandbits(1), fmt.bias + shift, 0)
        pairs.append((a, b))
    return pairs


def overflow_pairs(fmt, rng, count):
    """Quotients at and past the top of the range."""
    pairs = []
    for _ in range(count):
        a = fmt.random_value(rng, fmt.exp_max - 4, fmt.exp_max - 1)
        b = fmt.random_value(rng, fmt.bias - 3, fmt.bias + 1)
        if rng.randrange(3) == 0:
            a = fmt.random_value(rng, fmt.bias, fmt.exp_max - 1)
            b = fmt.random_value(rng, 0, 0)
        pairs.append((a, b))
    return pairs


def exact_pairs(fmt, rng, count):
    """Quotients with few significant bits, so the remainder is zero."""
    pairs = []
    while len(pairs) < count:
        q = fmt.pack(rng.getrandbits(1), rng.randint(fmt.bias - 20, fmt.bias + 20),
                     rng.getrandbits(6) << (fmt.man_bits - 6))
        b = fmt.pack(rng.getrandbits(1), rng.randint(1, fmt.exp_max - 1),
                     rng.getrandbits(12) << (fmt.man_bits - 12))
        a, flags = ref_mul(fmt, 0, q, b)
        if flags == 0 and not fmt.is_nan(a) and (a >> fmt.man_bits) & fmt.exp_max != fmt.exp_max:
            pairs.append((a, b))
    return pairs


def sqrt_operands(fmt, rng, count):
    values = []
    for _ in range(count):
        style = rng.randrange(5)
        if style == 0:
            values.append(fmt.random_value(rng, 0, 0, sign=0))
        elif style == 1:
            # Squares of short significands are exact
            root = fmt.pack(0, rng.randint(fmt.bias // 2 + 2, fmt.bias + fmt.bias // 2 - 2),
                            rng.getrandbits(fmt.man_bits // 2 - 1) << (fmt.man_bits // 2 + 1))
            values.append(ref_mul(fmt, 0, root, root)[0])
        elif style == 2:
            values.append(fmt.random_value(rng, fmt.exp_max - 3, fmt.exp_max - 1, sign=0))
        else:
            values.append(fmt.random_value(rng, sign=0 if rng.randrange(8) else 1))
    return [(value, fmt.random_value(rng)) for value in values]


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------

def special_lines(rng):
    lines = []
    for fmt in (FP64, FP32):
        lines += lines_of("Div", fmt, rng, special_pairs(fmt, rng))
        sqrt_pairs = [(a, fmt.random_value(rng)) for a in fmt.specials() for _ in range(5)]
        lines += lines_of("Sqrt", fmt, rng, sqrt_pairs)
    return lines


def format_lines(fmt, rng, scale):
    lines = []
    lines += lines_of("Div", fmt, rng, random_pairs(fmt, rng, 500 * scale))
    lines += lines_of("Div", fmt, rng, subnormal_pairs(fmt, rng, 250 * scale))
    lines += lines_of("Div", fmt, rng, tiny_edge_pairs(fmt, rng, 150 * scale))
    lines += lines_of("Div", fmt, rng, tie_pairs(fmt, rng, 100 * scale))
    lines += lines_of("Div", fmt, rng, overflow_pairs(fmt, rng, 100 * scale))
    lines += lines_of("Div", fmt, rng, exact_pairs(fmt, rng, 100 * scale))
    lines += lines_of("Rdiv", fmt, rng, random_pairs(fmt, rng, 60 * scale))
    lines += lines_of("Sqrt", fmt, rng, sqrt_operands(fmt, rng, 400 * scale))
    return lines


def main():
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(20262)
    os.makedirs(CASES_DIR, exist_ok=True)
    outputs = [
        ("fpu_divsqrt_special.txt", special_lines(rng)),
        ("fpu_divsqrt_f64.txt", format_lines(FP64, rng, 1)),
        ("fpu_divsqrt_f32.txt", format_lines(FP32, rng, 2)),
    ]
    for name, lines in outputs:
        with open(os.path.join(CASES_DIR, name), "w") as out:
            out.write("\n".join(lines) + "\n")
        print(f"{name}: {len(lines)} lines")


if __name__ == "__main__":
    main()
