#!/usr/bin/env python3
# ============================================================================
# gen_fpu_cases.py
# Lane FMA sweep vectors from Berkeley SoftFloat
# ============================================================================
"""Writes dv/tests/cases/fpu_*.txt from softfloatpy.

fpu_fma_*.txt drive the lane FMA.
Each line is one lane operation of the FMA:

    fmt rm np na a b c result flags_lo flags_hi

fmt is d (one FP64) or s (two FP32 packed in the 64-bit word, high half
first), rm is the frm encoding, np and na negate the product and the
addend, operands and result are 64-bit hex words and the flags are the
fflags bits {NV, DZ, OF, UF, NX} in hex (flags_hi is 00 for FP64).
The result is -(a*b) when np is set, plus c or -c, rounded once. NaN
results are the RISC-V canonical NaN and tininess is detected after
rounding.

fpu_unit_*.txt drive ncv_fpu with whole instructions, one record per line:

    insn op sew vs2_eew lmul vd_emul vd_mask vl vstart masked vta vma
         use_scalar scalar frm vd_preg0..7
    beat egrp first last vs1 vs1_poison vs2 vs2_poison vd vd_poison mask
         mask_poison
    write preg beat data poison last
    status exc cause exc_elem fflags

op is the fpu_op_e name without its prefix, sew, vs2_eew, lmul and vd_emul
are the vtype encodings, beats are 256-bit hex words with lane 3 first, poison is a
4-bit lane mask in hex and mask holds the 32 mask bits of the beat. The
insn line is followed by the beats the issue sequencer sends and then by the
writes and the status the unit must produce, in order. Expected elements
follow the V 1.0 policies: prestart elements keep the old value, tail and
masked-off elements keep it or become all ones as vta and vma say.

Run from the repository root with softfloatpy installed:

    python3 dv/tests/gen_fpu_cases.py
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


class Format:
    def __init__(self, name, exp_bits, man_bits, cls, fma):
        self.name = name
        self.exp_bits = exp_bits
        self.man_bits = man_bits
        self.width = 1 + exp_bits + man_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.cls = cls
        self.fma = fma
        self.exp_max = (1 << exp_bits) - 1
        self.canonical_nan = (self.exp_max << man_bits) | (1 << (man_bits - 1))

    def pack(self, sign, exp, man):
        return (sign << (self.width - 1)) | (exp << self.man_bits) | man

    def is_nan(self, bits):
        exp = (bits >> self.man_bits) & self.exp_max
        return exp == self.exp_max and (bits & ((1 << self.man_bits) - 1)) != 0

    def specials(self):
        m = self.man_bits
        top = 1 << (m - 1)
        full = (1 << m) - 1
        values = [
            self.pack(0, 0, 0),                      # zero
            self.pack(0, 0, 1),                      # smallest subnormal
            self.pack(0, 0, full),                   # largest subnormal
            self.pack(0, 0, top),                    # mid subnormal
            self.pack(0, 1, 0),                      # smallest normal
            self.pack(0, 1, full),
            self.pack(0, self.bias, 0),              # one
            self.pack(0, self.bias, top),            # 1.5
            self.pack(0, self.bias - 1, full),       # just below one
            self.pack(0, self.bias + 1, 1),
            self.pack(0, self.exp_max - 1, full),    # largest normal
            self.pack(0, self.exp_max - 1, 0),
            self.pack(0, self.exp_max, 0),           # infinity
            self.pack(0, self.exp_max, top),         # quiet NaN
            self.pack(0, self.exp_max, 1),           # signaling NaN
            self.pack(0, self.exp_max, top | 5),     # quiet NaN, payload
        ]
        return values + [v | (1 << (self.width - 1)) for v in values]

    def random_value(self, rng, exp_lo=None, exp_hi=None):
        lo = 0 if exp_lo is None else max(0, exp_lo)
        hi = self.exp_max - 1 if exp_hi is None else min(self.exp_max - 1, exp_hi)
        exp = rng.randint(lo, hi)
        style = rng.randrange(4)
        if style == 0:
            man = rng.getrandbits(self.man_bits)
        elif style == 1:
            # long runs of ones or zeros stress carries and sticky
            run = rng.randint(1, self.man_bits)
            man = ((1 << run) - 1) << rng.randint(0, self.man_bits - run)
        elif style == 2:
            man = rng.getrandbits(self.man_bits) & ~((1 << rng.randint(0, self.man_bits)) - 1)
        else:
            man = (1 << self.man_bits) - 1 - rng.getrandbits(rng.randint(1, 4))
        return self.pack(rng.getrandbits(1), exp, man & ((1 << self.man_bits) - 1))


FP64 = Format("d", 11, 52, sf.Float64, sf.f64_mul_add)
FP32 = Format("s", 8, 23, sf.Float32, sf.f32_mul_add)


def reference(fmt, rm, negate_product, negate_addend, a, b, c):
    """One FMA through SoftFloat; returns (result bits, fflags)."""
    sign = 1 << (fmt.width - 1)
    if negate_product:
        a ^= sign
    if negate_addend:
        c ^= sign
    nbytes = fmt.width // 8
    ops = [fmt.cls.from_bytes(x.to_bytes(nbytes, "big")) for x in (a, b, c)]
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = int.from_bytes(fmt.fma(*ops).to_bytes(), "big")
    raised = sf.get_exception_flags()
    flags = 0
    for flag, bit in FLAG_BITS:
        if raised & int(flag):
            flags |= 1 << bit
    if fmt.is_nan(result):
        result = fmt.canonical_nan
    return result, flags


def line_double(rm, negate_product, negate_addend, a, b, c):
    result, flags = reference(FP64, rm, negate_product, negate_addend, a, b, c)
    return (f"d {rm} {negate_product:d} {negate_addend:d} {a:016x} {b:016x} {c:016x} "
            f"{result:016x} {flags:02x} 00")


def line_single(rm, negate_product, negate_addend, low, high):
    """low and high are (a, b, c) triples of FP32 bit patterns."""
    low_result, low_flags = reference(FP32, rm, negate_product, negate_addend, *low)
    high_result, high_flags = reference(FP32, rm, negate_product, negate_addend, *high)
    words = [(high[k] << 32) | low[k] for k in range(3)]
    result = (high_result << 32) | low_result
    return (f"s {rm} {negate_product:d} {negate_addend:d} {words[0]:016x} {words[1]:016x} "
            f"{words[2]:016x} {result:016x} {low_flags:02x} {high_flags:02x}")


# ----------------------------------------------------------------------------
# Operand sets
# ----------------------------------------------------------------------------

def special_triples(fmt, rng, count):
    values = fmt.specials()
    triples = []
    for a in values:
        for b in values:
            triples.append((a, b, rng.choice(values)))
    rng.shuffle(triples)
    return triples[:count]


def subnormal_triples(fmt, rng, count):
    """Products and sums that land around the underflow threshold."""
    triples = []
    near = fmt.bias // 2
    for _ in range(count):
        kind = rng.randrange(4)
        if kind == 0:
            # product straddling the smallest normal, small addend
            ea = rng.randint(1, fmt.bias)
            eb = rng.randint(max(0, fmt.bias - ea - fmt.man_bits - 2), fmt.bias - ea + 2)
            a = fmt.random_value(rng, ea, ea)
            b = fmt.random_value(rng, eb, eb)
            c = fmt.random_value(rng, 0, 2) if rng.randrange(2) else 0
        elif kind == 1:
            # subnormal operands
            a = fmt.random_value(rng, 0, 0)
            b = fmt.random_value(rng, fmt.bias - 4, fmt.bias + fmt.man_bits + 4)
            c = fmt.random_value(rng, 0, 1)
        elif kind == 2:
            # cancellation into the subnormal range
            a = fmt.random_value(rng, near, near + 2)
            b = fmt.random_value(rng, fmt.bias - near - 2, fmt.bias - near)
            prod, _ = reference(fmt, rng.randrange(5), 0, 0, a, b, 0)
            c = prod ^ (1 << (fmt.width - 1)) ^ rng.getrandbits(3)
        else:
            # tiny products with no addend: round to zero or the smallest subnormal
            a = fmt.random_value(rng, 0, 3)
            b = fmt.random_value(rng, 0, fmt.bias - 1)
            c = rng.choice([0, 1 << (fmt.width - 1), 1, (1 << (fmt.width - 1)) | 1])
        triples.append((a, b, c))
    return triples


def random_triples(fmt, rng, count):
    triples = []
    for _ in range(count):
        kind = rng.randrange(5)
        if kind == 0:
            a, b, c = (fmt.random_value(rng) for _ in range(3))
        elif kind == 1:
            # exponents close together
            e = rng.randint(fmt.bias - 20, fmt.bias + 20)
            a = fmt.random_value(rng, e - 3, e + 3)
            b = fmt.random_value(rng, fmt.bias - 3, fmt.bias + 3)
            c = fmt.random_value(rng, e - fmt.man_bits - 4, e + fmt.man_bits + 4)
        elif kind == 2:
            # near cancellation
            a = fmt.random_value(rng, fmt.bias - 10, fmt.bias + 10)
            b = fmt.random_value(rng, fmt.bias - 10, fmt.bias + 10)
            prod, _ = reference(fmt, 0, 0, 0, a, b, 0)
            c = prod ^ (1 << (fmt.width - 1))
            c ^= rng.getrandbits(rng.randint(0, 6))
        elif kind == 3:
            # overflow region
            a = fmt.random_value(rng, fmt.exp_max - 3, fmt.exp_max - 1)
            b = fmt.random_value(rng, fmt.bias - 1, fmt.bias + 2)
            c = fmt.random_value(rng, fmt.exp_max - 3, fmt.exp_max - 1)
        else:
            # addend far above or far below the product
            a = fmt.random_value(rng, fmt.bias - 5, fmt.bias + 5)
            b = fmt.random_value(rng, fmt.bias - 5, fmt.bias + 5)
            shift = rng.choice([1, -1]) * rng.randint(fmt.man_bits, 3 * fmt.man_bits + 12)
            c = fmt.random_value(rng, fmt.bias + shift - 1, fmt.bias + shift + 1)
        triples.append((a, b, c))
    return triples


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------

def write_double(name, triples, rng, every_mode):
    lines = []
    for a, b, c in triples:
        modes = range(5) if every_mode else [rng.randrange(5)]
        np_, na = rng.getrandbits(1), rng.getrandbits(1)
        for rm in modes:
            lines.append(line_double(rm, np_, na, a, b, c))
    write(name, lines)


def write_single(name, triples, rng, every_mode):
    lines = []
    for k in range(0, len(triples) - 1, 2):
        modes = range(5) if every_mode else [rng.randrange(5)]
        np_, na = rng.getrandbits(1), rng.getrandbits(1)
        for rm in modes:
            lines.append(line_single(rm, np_, na, triples[k], triples[k + 1]))
    write(name, lines)


def write(name, lines):
    path = os.path.join(CASES_DIR, name)
    with open(path, "w", encoding="ascii") as out:
        out.write("\n".join(lines) + "\n")
    print(f"{path}: {len(lines)} lines")


# ----------------------------------------------------------------------------
# Instruction sequences for ncv_fpu
# ----------------------------------------------------------------------------

# fpu_op_e name: (form, widening, negate product, negate addend)
FMA_OPS = {
    "Add": ("add", False, 0, 0), "Sub": ("add", False, 0, 1), "Rsub": ("add", False, 1, 0),
    "Mul": ("mul", False, 0, 0),
    "Macc": ("macc", False, 0, 0), "Nmacc": ("macc", False, 1, 1),
    "Msac": ("macc", False, 0, 1), "Nmsac": ("macc", False, 1, 0),
    "Madd": ("madd", False, 0, 0), "Nmadd": ("madd", False, 1, 1),
    "Msub": ("madd", False, 0, 1), "Nmsub": ("madd", False, 1, 0),
    "Wadd": ("add", True, 0, 0), "Wsub": ("add", True, 0, 1), "Wmul": ("mul", True, 0, 0),
    "Wmacc": ("macc", True, 0, 0), "Wnmacc": ("macc", True, 1, 1),
    "Wmsac": ("macc", True, 0, 1), "Wnmsac": ("macc", True, 1, 0),
}

# Ops the unit does not execute: (name, mask destination)
OTHER_OPS = []

VLEN = 512
BEAT = 256
EW_CODE = {32: 2, 64: 3}
LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 0.5: 7}
CAUSE_ILLEGAL = 2
CAUSE_HW_ERROR = 19


def widen_value(bits):
    """Exact FP32 to FP64 as a bit pattern (sNaN stays signaling)."""
    sign = bits >> 31
    exp = (bits >> 23) & 0xFF
    man = bits & 0x7FFFFF
    if exp == 0xFF:
        return (sign << 63) | (0x7FF << 52) | (man << 29)
    if exp == 0 and man == 0:
        return sign << 63
    if exp == 0:
        shift = 0
        while not man & 0x800000:
            man <<= 1
            shift += 1
        return (sign << 63) | ((897 - shift) << 52) | ((man & 0x7FFFFF) << 29)
    return (sign << 63) | ((exp + 896) << 52) | (man << 29)


def boxed_single(scalar):
    return scalar & 0xFFFFFFFF if scalar >> 32 == 0xFFFFFFFF else 0x7FC00000


def fp_element(fmt, rng):
    if rng.randrange(8) == 0:
        return rng.choice(fmt.specials())
    e = rng.randint(fmt.bias - 6, fmt.bias + 6) if rng.randrange(3) else None
    return fmt.random_value(rng, e, e)


def pack_elements(values, eew, count_beats):
    """Group of elements at eew bits into a list of 256-bit beats."""
    beats = [0] * count_beats
    per_beat = BEAT // eew
    for index, value in enumerate(values):
        beats[index // per_beat] |= value << (eew * (index % per_beat))
    return beats


def random_instruction(rng, other=None):
    if other:
        name, mask_dest = other
        form = None
        widen = False
        sew = rng.choice([32, 64])
    else:
        name = rng.choice(list(FMA_OPS))
        form, widen, _, _ = FMA_OPS[name]
        mask_dest = False
        sew = 32 if widen else rng.choice([32, 64])
    wide_vs2 = widen and form == "add" and rng.randrange(2) == 1
    lmuls = [1, 2, 4] if widen else [1, 2, 4, 8]
    if sew == 32:
        lmuls = lmuls + [0.5]
    lmul = rng.choice(lmuls)
    vlmax = int(lmul * VLEN // sew)
    vl = rng.choice([vlmax, rng.randint(1, vlmax)])
    vstart = rng.randint(0, vl - 1) if rng.randrange(4) == 0 else 0
    insn = {
        "name": name, "form": form, "widen": widen, "wide_vs2": wide_vs2, "sew": sew,
        "lmul": lmul, "vl": vl, "vstart": vstart, "mask_dest": mask_dest,
        "masked": rng.randrange(2), "vta": rng.randrange(2), "vma": rng.randrange(2),
        "use_scalar": rng.randrange(3) == 0, "frm": rng.randrange(5),
        "poison": rng.randrange(6) == 0,
    }
    fmt = FP32 if sew == 32 else FP64
    insn["scalar"] = fp_element(FP64, rng) if sew == 64 else (
        (0xFFFFFFFF << 32) | fp_element(FP32, rng) if rng.randrange(6) else
        rng.getrandbits(64) & ~(1 << 63))
    dest_eew = 2 * sew if widen else sew
    dest_regs = max(1, int(lmul * (2 if widen else 1)))
    insn["dest_eew"] = dest_eew
    insn["dest_regs"] = 1 if mask_dest else dest_regs
    insn["groups"] = 2 * max(1, dest_regs if not mask_dest else int(max(1, lmul)))
    elems = insn["groups"] * BEAT // dest_eew if not mask_dest else insn["groups"] * BEAT // sew
    src_fmt = FP32 if widen else fmt
    insn["vs1"] = [fp_element(src_fmt, rng) for _ in range(elems)]
    vs2_fmt = FP64 if wide_vs2 else src_fmt
    insn["vs2"] = [fp_element(vs2_fmt, rng) for _ in range(elems)]
    dest_fmt = FP64 if dest_eew == 64 else FP32
    insn["vd"] = [fp_element(dest_fmt, rng) for _ in range(elems)]
    insn["mask"] = rng.getrandbits(elems)
    return insn


def write_unit(name, count, rng):
    lines = []
    preg_pool = list(range(64))
    insns = [random_instruction(rng) for _ in range(count)]
    for other in OTHER_OPS:
        insns.insert(rng.randrange(len(insns)), random_instruction(rng, other))
    for insn in insns:
        lines += unit_records(insn, rng, rng.sample(preg_pool, 8))
    write(name, lines)


def unit_records(insn, rng, vd_preg):
    sew, widen = insn["sew"], insn["widen"]
    dest_eew = insn["dest_eew"]
    groups = insn["groups"]
    per_group = BEAT // dest_eew if not insn["mask_dest"] else BEAT // sew
    src_eew = sew
    vs2_eew = 64 if insn["wide_vs2"] else src_eew
    dest_fmt = FP64 if dest_eew == 64 else FP32
    known = insn["form"] is not None

    # Source beats as the sequencer reads them
    src_beats = groups * src_eew // dest_eew if known else groups
    vs1_beats = pack_elements(insn["vs1"], src_eew, max(groups, src_beats))
    vs2_beats = pack_elements(insn["vs2"], vs2_eew, max(groups, src_beats))
    vd_beats = pack_elements(insn["vd"], dest_eew, groups)
    poison = {}
    if insn["poison"]:
        for _ in range(rng.randint(1, 3)):
            poison[(rng.choice(["vs1", "vs2", "vd"]), rng.randrange(groups), rng.randrange(4))] = 1
    mask_poison_group = rng.randrange(groups) if insn["poison"] and rng.randrange(3) == 0 else -1

    def lane_poison(operand, beat):
        return sum(1 << lane for lane in range(4) if poison.get((operand, beat, lane)))

    def word_poisoned(operand, element, eew):
        bit = element * eew
        return bool(poison.get((operand, bit // BEAT, (bit % BEAT) // 64)))

    scalar = insn["scalar"]
    scalar_single = boxed_single(scalar)
    records = []
    insn_line = (f"insn {insn['name']} {EW_CODE[sew]} {EW_CODE[vs2_eew]} {LMUL_CODE[insn['lmul']]} "
                 f"{LMUL_CODE[insn['lmul'] * (2 if widen else 1)]} "
                 f"{int(insn['mask_dest'])} "
                 f"{insn['vl']} {insn['vstart']} {insn['masked']} {insn['vta']} {insn['vma']} "
                 f"{int(insn['use_scalar'])} {scalar:016x} {insn['frm']} "
                 + " ".join(str(p) for p in vd_preg))
    records.append(insn_line)

    for g in range(groups):
        src_beat = g * src_eew // dest_eew if known else g
        vs2_beat = g * vs2_eew // dest_eew if known else g
        records.append(
            f"beat {g} {int(g == 0)} {int(g == groups - 1)} "
            f"{vs1_beats[src_beat]:064x} {lane_poison('vs1', src_beat):x} "
            f"{vs2_beats[vs2_beat]:064x} {lane_poison('vs2', vs2_beat):x} "
            f"{vd_beats[g]:064x} {lane_poison('vd', g):x} "
            f"{(insn['mask'] >> (g * per_group)) & ((1 << per_group) - 1):08x} "
            f"{int(g == mask_poison_group)}")

    if not known:
        dest_beats = 2 * insn["dest_regs"]
        for g in range(min(groups, dest_beats)):
            records.append(f"write {vd_preg[g // 2]} {g % 2} {(1 << BEAT) - 1:064x} 0 "
                           f"{int(g == dest_beats - 1)}")
        records.append(f"status 1 {CAUSE_ILLEGAL} 0 00")
        return records

    # Expected destination, element by element
    _, _, negate_product, negate_addend = FMA_OPS[insn["name"]]
    form = insn["form"]
    flags = 0
    first_poison = None
    write_poison = [0] * groups
    dest = []
    for i in range(groups * per_group):
        g = i // per_group
        old = insn["vd"][i]
        in_body = insn["vstart"] <= i < insn["vl"]
        mask_on = not insn["masked"] or (insn["mask"] >> i) & 1
        active = in_body and mask_on
        src_poison = False
        if active:
            if insn["use_scalar"]:
                s1 = scalar if sew == 64 else scalar_single
                p1 = False
            else:
                s1 = insn["vs1"][i]
                p1 = word_poisoned("vs1", i, src_eew)
            s2 = insn["vs2"][i]
            p2 = word_poisoned("vs2", i, vs2_eew)
            if widen:
                s1 = widen_value(s1)
                if not insn["wide_vs2"]:
                    s2 = widen_value(s2)
            one = 0x3FF0000000000000 if dest_eew == 64 else 0x3F800000
            pd = word_poisoned("vd", i, dest_eew)
            if form == "add":
                a, b, c, src_poison = s2, one, s1, p1 or p2
            elif form == "mul":
                sign = ((s2 ^ s1) >> (dest_eew - 1)) & 1
                a, b, c, src_poison = s2, s1, sign << (dest_eew - 1), p1 or p2
            elif form == "macc":
                a, b, c, src_poison = s1, s2, old, p1 or p2 or pd
            else:
                a, b, c, src_poison = s1, old, s2, p1 or p2 or pd
            value, raised = reference(dest_fmt, insn["frm"], negate_product, negate_addend, a, b, c)
            flags |= raised
            element_poison = src_poison
        else:
            ones = (not in_body and i >= insn["vl"] and insn["vta"]) or \
                   (in_body and not mask_on and insn["vma"])
            value = (1 << dest_eew) - 1 if ones else old
            element_poison = (not ones) and word_poisoned("vd", i, dest_eew)
        if in_body and insn["masked"] and g == mask_poison_group:
            element_poison = True
        if element_poison:
            lane = (i % per_group) * dest_eew // 64
            write_poison[g] |= 1 << lane
            if first_poison is None:
                first_poison = i
        dest.append(value)

    dest_beats = pack_elements(dest, dest_eew, groups)
    for g in range(groups):
        records.append(f"write {vd_preg[g // 2]} {g % 2} {dest_beats[g]:064x} {write_poison[g]:x} "
                       f"{int(g == groups - 1)}")
    if first_poison is not None:
        # A hardware error outside memory reports element 0
        records.append(f"status 1 {CAUSE_HW_ERROR} 0 {flags:02x}")
    else:
        records.append(f"status 0 0 0 {flags:02x}")
    return records


def main():
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(20261220)

    write_double("fpu_fma_f64_special.txt", special_triples(FP64, rng, 400), rng, False)
    write_double("fpu_fma_f64_subnormal.txt", subnormal_triples(FP64, rng, 100), rng, True)
    write_double("fpu_fma_f64_random.txt", random_triples(FP64, rng, 120), rng, True)

    write_single("fpu_fma_f32_special.txt", special_triples(FP32, rng, 800), rng, False)
    write_single("fpu_fma_f32_subnormal.txt", subnormal_triples(FP32, rng, 200), rng, True)
    write_single("fpu_fma_f32_random.txt", random_triples(FP32, rng, 240), rng, True)

    write_unit("fpu_unit_random.txt", 40, rng)


if __name__ == "__main__":
    main()
