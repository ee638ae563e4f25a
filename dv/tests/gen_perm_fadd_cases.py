#!/usr/bin/env python3
# ============================================================================
# gen_perm_fadd_cases.py
# Permutation unit FP adder and reduction vectors
# ============================================================================
"""Writes dv/tests/cases/perm_fadd_*.txt and perm_fred.txt from softfloatpy.

perm_fadd_f64.txt and perm_fadd_f32.txt drive the beat-wide adder of the
permutation unit, one element operation per line:

    fmt op rm a b a_present b_present result result_present flags

fmt is d (FP64) or s (FP32), op is add, min or max, rm is the frm encoding,
operands and result are hex words of the element width and flags are the
fflags bits {NV, DZ, OF, UF, NX} in hex. An absent operand takes no part:
the other one passes unchanged with no flag. Lines come in runs of four (d)
or eight (s) with one fmt, op and rm, the elements of one beat.

perm_fred.txt holds whole FP reductions for the unit testbench, one record
per line:

    op sew lmul vl masked vta frm vs1 flags result v0 vs2_0 .. vs2_{n-1}

op is the perm_op_e name without its prefix, sew is 32 or 64, lmul is the
vlmul encoding, vs1 is element 0 of vs1 (64-bit hex, the low half for
SEW 32 sums), v0 and the n registers of the vs2 group are 512-bit hex words,
most significant byte first. result is element 0 of vd. The expected value
follows the summation order of section 6.1 of doc/microarchitecture.rst,
computed here with SoftFloat. NaN results are the RISC-V canonical NaN and
tininess is detected after rounding.

Run from the repository root with softfloatpy installed:

    python3 dv/tests/gen_perm_fadd_cases.py
"""

import os
import random

import softfloatpy as sf

CASES_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "cases")

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,     # frm 0 RNE
    sf.RoundingMode.MIN_MAG,       # frm 1 RTZ
    sf.RoundingMode.MIN,           # frm 2 RDN
    sf.RoundingMode.MAX,           # frm 3 RUP
    sf.RoundingMode.NEAR_MAX_MAG,  # frm 4 RMM
]

FLAG_BITS = [
    (sf.ExceptionFlag.INVALID, 4),
    (sf.ExceptionFlag.INFINITE, 3),
    (sf.ExceptionFlag.OVERFLOW, 2),
    (sf.ExceptionFlag.UNDERFLOW, 1),
    (sf.ExceptionFlag.INEXACT, 0),
]

NV = 0x10
VLEN = 512
LANES = 4


# ----------------------------------------------------------------------------
# Formats
# ----------------------------------------------------------------------------

class Format:
    def __init__(self, name, exp_bits, man_bits, cls, add):
        self.name = name
        self.exp_bits = exp_bits
        self.man_bits = man_bits
        self.width = 1 + exp_bits + man_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.exp_max = (1 << exp_bits) - 1
        self.sign_bit = 1 << (self.width - 1)
        self.cls = cls
        self.add_call = add
        self.canonical_nan = (self.exp_max << man_bits) | (1 << (man_bits - 1))

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | man

    def is_nan(self, bits):
        exp = (bits >> self.man_bits) & self.exp_max
        return exp == self.exp_max and (bits & ((1 << self.man_bits) - 1)) != 0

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
            self.pack(0, 1, 0),
            self.pack(0, 1, full),
            self.pack(0, 2, 1),
            self.pack(0, self.bias, 0),
            self.pack(0, self.bias, 1),
            self.pack(0, self.bias, top),
            self.pack(0, self.bias - 1, full),
            self.pack(0, self.bias + m + 1, 0),
            self.pack(0, self.exp_max - 1, full),
            self.pack(0, self.exp_max - 1, 0),
            self.pack(0, self.exp_max, 0),
            self.pack(0, self.exp_max, top),
            self.pack(0, self.exp_max, 1),
            self.pack(0, self.exp_max, top | 5),
        ]
        return values + [v | self.sign_bit for v in values]

    def random_value(self, rng, exp_lo=0, exp_hi=None):
        hi = self.exp_max - 1 if exp_hi is None else exp_hi
        exp = rng.randint(max(0, exp_lo), min(self.exp_max - 1, hi))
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


FP64 = Format("d", 11, 52, sf.Float64, sf.f64_add)
FP32 = Format("s", 8, 23, sf.Float32, sf.f32_add)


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
# Reference operations
# ----------------------------------------------------------------------------

def ref_add(fmt, rm, a, b):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = to_bits(fmt.add_call(fmt.value(a), fmt.value(b)))
    flags = raised_flags()
    if fmt.is_nan(result):
        result = fmt.canonical_nan
    return result, flags


def ref_min_max(fmt, op, a, b):
    flags = NV if fmt.is_snan(a) or fmt.is_snan(b) else 0
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.canonical_nan, flags
    if fmt.is_nan(a):
        return b, flags
    if fmt.is_nan(b):
        return a, flags
    sf.set_exception_flags(0)
    lt = getattr(sf, f"f{fmt.width}_lt_quiet")
    a_less = bool(lt(fmt.value(a), fmt.value(b)))
    b_less = bool(lt(fmt.value(b), fmt.value(a)))
    if not a_less and not b_less:
        a_less = bool(a & fmt.sign_bit) and not b & fmt.sign_bit
        b_less = bool(b & fmt.sign_bit) and not a & fmt.sign_bit
    if op == "min":
        return (b if b_less else a), flags
    return (b if a_less else a), flags


def ref_node(fmt, op, rm, a, b):
    """One tree node; None is an operand with no active element behind it."""
    if a is None:
        return b, 0
    if b is None:
        return a, 0
    if op == "add":
        return ref_add(fmt, rm, a, b)
    return ref_min_max(fmt, op, a, b)


def ref_widen(bits):
    """FP32 to FP64, exact; a signalling NaN raises NV."""
    sf.set_exception_flags(0)
    result = to_bits(sf.f32_to_f64(FP32.value(bits)))
    flags = raised_flags()
    if FP64.is_nan(result):
        result = FP64.canonical_nan
    return result, flags


# ----------------------------------------------------------------------------
# Adder sweep
# ----------------------------------------------------------------------------

def operand_pairs(fmt, rng, count):
    specials = fmt.specials()
    pairs = [(a, b) for a in specials for b in specials]
    rng.shuffle(pairs)
    pairs = pairs[:count // 4]
    while len(pairs) < count:
        kind = rng.randrange(6)
        if kind == 0:
            a, b = fmt.random_value(rng), fmt.random_value(rng)
        elif kind == 1:
            # near cancellation
            a = fmt.random_value(rng, 1)
            exp = (a >> fmt.man_bits) & fmt.exp_max
            b = (fmt.random_value(rng, exp - 1, exp + 1) & ~fmt.sign_bit) | \
                ((a ^ fmt.sign_bit) & fmt.sign_bit)
            if rng.randrange(3) == 0:
                b = (a ^ fmt.sign_bit) ^ rng.getrandbits(rng.randint(1, 6))
        elif kind == 2:
            # subnormal range
            a = fmt.random_value(rng, 0, 2)
            b = fmt.random_value(rng, 0, 3)
        elif kind == 3:
            # around overflow
            a = fmt.random_value(rng, fmt.exp_max - 3, fmt.exp_max - 1)
            b = fmt.random_value(rng, fmt.exp_max - 4, fmt.exp_max - 1)
        elif kind == 4:
            # exponent differences around the guard bits
            a = fmt.random_value(rng, 4, fmt.exp_max - 4)
            exp = (a >> fmt.man_bits) & fmt.exp_max
            gap = min(exp, rng.randint(0, fmt.man_bits + 5))
            b = fmt.random_value(rng, exp - gap, exp - gap)
        else:
            a = fmt.random_value(rng, fmt.bias - 20, fmt.bias + 20)
            b = fmt.random_value(rng, fmt.bias - 20, fmt.bias + 20)
        if rng.randrange(2):
            a, b = b, a
        pairs.append((a & ((1 << fmt.width) - 1), b & ((1 << fmt.width) - 1)))
    return pairs


def adder_lines(fmt, rng, count):
    per_beat = 4 if fmt is FP64 else 8
    digits = fmt.width // 4
    lines = []
    pairs = operand_pairs(fmt, rng, count)
    for start in range(0, len(pairs) - per_beat + 1, per_beat):
        op = rng.choice(["add", "add", "add", "min", "max"])
        rm = rng.randrange(5)
        for a, b in pairs[start:start + per_beat]:
            pa = int(rng.randrange(12) != 0)
            pb = int(rng.randrange(12) != 0)
            result, flags = ref_node(fmt, op, rm, a if pa else None, b if pb else None)
            present = int(result is not None)
            result = 0 if result is None else result
            lines.append(f"{fmt.name} {op} {rm} {a:0{digits}x} {b:0{digits}x} {pa} {pb} "
                         f"{result:0{digits}x} {present} {flags:02x}")
    return lines


# ----------------------------------------------------------------------------
# Reductions
# ----------------------------------------------------------------------------

OPS = {
    # name: (kind, widening)
    "Fredusum": ("unordered", False),
    "Fredosum": ("ordered", False),
    "Fredmin": ("min", False),
    "Fredmax": ("max", False),
    "Fwredusum": ("unordered", True),
    "Fwredosum": ("ordered", True),
}

LMUL_EIGHTHS = {0: 8, 1: 16, 2: 32, 3: 64, 5: 1, 6: 2, 7: 4}


def reduce_reference(op, sew, rm, vl, active, elems, scalar):
    """Element 0 of vd and the flags, in the order of the design document."""
    kind, widening = OPS[op]
    fmt = FP64 if (sew == 64 or widening) else FP32
    flags = 0
    values = []
    for i in range(vl):
        if not active[i]:
            values.append(None)
            continue
        value = elems[i]
        if widening:
            value, raised = ref_widen(value)
            flags |= raised
        values.append(value)

    if kind == "ordered":
        acc = scalar
        for value in values:
            if value is not None:
                acc, raised = ref_add(fmt, rm, acc, value)
                flags |= raised
        return acc, flags

    node_op = "add" if kind == "unordered" else kind
    words = 8 if (sew == 32 and not widening) else 4
    slots = [[None] * words for _ in range(4)]
    for i, value in enumerate(values):
        if value is None:
            continue
        group, word = divmod(i, words)
        slot = group % 4
        slots[slot][word], raised = ref_node(fmt, node_op, rm, slots[slot][word], value)
        flags |= raised

    def combine(left, right):
        nonlocal flags
        out = []
        for x, y in zip(left, right):
            value, raised = ref_node(fmt, node_op, rm, x, y)
            flags |= raised
            out.append(value)
        return out

    q0 = combine(slots[0], slots[1])
    q1 = combine(slots[2], slots[3])
    tree = combine(q0, q1)
    while len(tree) > 1:
        half = len(tree) // 2
        tree = combine(tree[:half], tree[half:])
    result, raised = ref_node(fmt, node_op, rm, scalar, tree[0])
    flags |= raised
    return result, flags


def reduction_values(fmt, rng, style, count):
    if style == "near":
        base = rng.randint(fmt.bias - 8, fmt.bias + 8)
        return [fmt.random_value(rng, base - 12, base + 12) for _ in range(count)]
    if style == "wide":
        return [fmt.random_value(rng, fmt.bias - 60, fmt.bias + 60) for _ in range(count)]
    if style == "tiny":
        return [fmt.random_value(rng, 0, 3) for _ in range(count)]
    if style == "huge":
        return [fmt.random_value(rng, fmt.exp_max - 3, fmt.exp_max - 1) for _ in range(count)]
    specials = fmt.specials()
    return [rng.choice(specials) if rng.randrange(4) == 0 else
            fmt.random_value(rng, fmt.bias - 10, fmt.bias + 10) for _ in range(count)]


def reduction_record(rng, op):
    kind, widening = OPS[op]
    sew = 32 if widening else rng.choice([32, 64])
    codes = [code for code, eighths in LMUL_EIGHTHS.items() if sew * 8 <= 64 * eighths]
    lmul = rng.choice(codes)
    eighths = LMUL_EIGHTHS[lmul]
    vlmax = VLEN * eighths // 8 // sew
    vl = vlmax if rng.randrange(4) == 0 else rng.randint(1, vlmax)
    masked = rng.randrange(2)
    vta = rng.randrange(2)
    rm = rng.randrange(5)
    nregs = max(1, eighths // 8)
    elems_per_reg = VLEN // sew

    fmt = FP64 if sew == 64 else FP32
    style = rng.choice(["near", "near", "wide", "tiny", "huge", "special"])
    elems = reduction_values(fmt, rng, style, nregs * elems_per_reg)

    mask_style = rng.randrange(4)
    if mask_style == 0:
        v0 = 0
    elif mask_style == 1:
        v0 = (1 << VLEN) - 1
    else:
        v0 = rng.getrandbits(VLEN)
    active = [(not masked) or bool((v0 >> i) & 1) for i in range(vl)]

    acc_fmt = FP64 if (sew == 64 or widening) else FP32
    if rng.randrange(6) == 0:
        scalar = rng.choice(acc_fmt.specials())
    else:
        scalar = acc_fmt.random_value(rng, acc_fmt.bias - 10, acc_fmt.bias + 10)
    result, flags = reduce_reference(op, sew, rm, vl, active, elems, scalar)

    regs = []
    for r in range(nregs):
        word = 0
        for k in range(elems_per_reg):
            word |= elems[r * elems_per_reg + k] << (sew * k)
        regs.append(f"{word:0128x}")
    digits = acc_fmt.width // 4
    return (f"{op} {sew} {lmul} {vl} {masked} {vta} {rm} {scalar:016x} {flags:02x} "
            f"{result:0{digits}x} {v0:0128x} " + " ".join(regs))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def write(name, lines):
    path = os.path.join(CASES_DIR, name)
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{path}: {len(lines)} lines")


def main():
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(20250611)
    write("perm_fadd_f64.txt", adder_lines(FP64, rng, 4000))
    write("perm_fadd_f32.txt", adder_lines(FP32, rng, 4000))
    records = []
    for op in OPS:
        records += [reduction_record(rng, op) for _ in range(50)]
    rng.shuffle(records)
    write("perm_fred.txt", records)


if __name__ == "__main__":
    main()
