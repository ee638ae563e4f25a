#!/usr/bin/env python3
# ============================================================================
# gen_fpu_unit_cases.py
# ncv_fpu instruction vectors for misc and convert ops
# ============================================================================
"""Writes dv/tests/cases/fpu_unit_misc.txt, fpu_unit_mixed.txt and fpu_unit_divsqrt.txt.

The records are those of dv/tests/gen_fpu_cases.py (insn, beat, write,
status). The lmul field of an insn line holds the vs2 EMUL and vd_emul the
destination EMUL. Beats follow the operand stream contract of ncv_pkg: the
widest non-mask EEW of the op sets E elements per group, each operand
beat is the one of its own group holding element g * E, and beats past an
operand group arrive as zeros.

Element results come from the SoftFloat-based lane references in
dv/tests/gen_fpu_misc_cases.py and dv/tests/gen_fpu_cases.py. The policy
rules are those of RISC-V V extension 1.0, section 3.4.3, with agnostic
elements written as ones. A mask destination is always tail-agnostic, so
every mask bit past vl is one, and vfmerge takes every body element. A
compare writes its mask beat 1 (all tail) first and beat 0 last.

fpu_unit_misc.txt holds misc and convert ops only. fpu_unit_mixed.txt
interleaves them with FMA ops, which checks that beats of ops with
different pipe latencies leave in program order. fpu_unit_divsqrt.txt
interleaves vfdiv, vfrdiv and vfsqrt with the other ops. Their elements
come from SoftFloat directly, with a NaN result replaced by the canonical
NaN. It also holds ops at SEW 16, which no FPU pipe executes. The unit
writes ones to each beat of their destination and reports cause 2.

Run from the repository root with softfloatpy installed:

    python3 dv/unit/fpu/gen_fpu_unit_cases.py
"""

import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests"))

import softfloatpy as sf  # noqa: E402

import gen_fpu_cases as fma_cases  # noqa: E402
import gen_fpu_misc_cases as lane  # noqa: E402

CASES_DIR = os.path.join(ROOT, "dv", "tests", "cases")

VLEN = 512
BEAT = 256
EW_CODE = {16: 1, 32: 2, 64: 3}
LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 0.25: 6, 0.5: 7}
CAUSE_ILLEGAL = 2
CAUSE_HW_ERROR = 19

UNARY_MISC = ["Class", "Rec7", "Rsqrt7"]
BINARY_MISC = ["Min", "Max", "Sgnj", "Sgnjn", "Sgnjx", "Mfeq", "Mfne", "Mflt", "Mfle"]
SCALAR_MISC = ["Mfgt", "Mfge", "Merge", "Mv"]
MISC_OPS = UNARY_MISC + BINARY_MISC + SCALAR_MISC
CVT_OPS = list(lane.CONVERSIONS)
DIVSQRT_OPS = ["Div", "Rdiv", "Sqrt"]


def nregs(emul):
    return max(1, int(emul))


def log2(value):
    return value.bit_length() - 1


def pack(values, eew, count_beats):
    beats = [0] * count_beats
    per_beat = BEAT // eew
    for index, value in enumerate(values):
        beats[index // per_beat] |= value << (eew * (index % per_beat))
    return beats


# ----------------------------------------------------------------------------
# Element sources
# ----------------------------------------------------------------------------

def float_value(fmt, rng):
    if rng.randrange(6) == 0:
        return rng.choice(fmt.specials())
    exp = rng.randint(fmt.bias - 4, fmt.bias + 4) if rng.randrange(3) else None
    if exp is None:
        return fmt.random_value(rng)
    return fmt.random_value(rng, exp, exp)


def source_pool(name, sew, rng):
    """Values a convert takes as its source, or None for misc ops."""
    if name not in lane.CONVERSIONS:
        return None
    shape, kind, _, _ = lane.CONVERSIONS[name]
    src_bits, _ = lane.widths(shape, sew)
    if kind == "i2f":
        return lane.int_sources(src_bits, rng, 96)
    if kind == "f2f" and src_bits == 64:
        return lane.narrowing_float_sources(rng, 160)
    return lane.float_sources(lane.fp_of(src_bits), rng, 96)


def ref_divsqrt(fmt, name, rm, a, b):
    """vfdiv is vs2 / vs1, vfrdiv is the scalar over vs2, vfsqrt is of vs2."""
    sf.set_rounding_mode(lane.ROUNDING[rm])
    sf.set_exception_flags(0)
    if name == "Sqrt":
        value = getattr(sf, f"f{fmt.width}_sqrt")(fmt.value(a))
    else:
        dividend, divisor = (a, b) if name == "Div" else (b, a)
        value = getattr(sf, f"f{fmt.width}_div")(fmt.value(dividend), fmt.value(divisor))
    result = lane.to_bits(value)
    if fmt.is_nan(result):
        result = fmt.canonical_nan
    return result, lane.raised_flags()


def boxed(scalar):
    return scalar & 0xFFFFFFFF if scalar >> 32 == 0xFFFFFFFF else 0x7FC00000


# ----------------------------------------------------------------------------
# Instructions
# ----------------------------------------------------------------------------

def new_instruction(rng, name):
    if name in lane.CONVERSIONS:
        shape, kind, _, _ = lane.CONVERSIONS[name]
        sew = rng.choice(lane.SEWS[(shape, kind)])
        src_eew, dst_eew = lane.widths(shape, sew)
        has_vs1 = False
        use_scalar = False
        has_vs2 = True
    else:
        shape = "mask" if name in lane.COMPARES else "single"
        sew = rng.choice([32, 64])
        src_eew, dst_eew = sew, (None if shape == "mask" else sew)
        binary = name in BINARY_MISC or name == "Div"
        use_scalar = name in SCALAR_MISC or name == "Rdiv" or (binary and rng.randrange(3) == 0)
        has_vs1 = binary and not use_scalar
        has_vs2 = name != "Mv"

    lmuls = [1, 2, 4] if shape in ("widen", "narrow") else [1, 2, 4, 8]
    lmuls += [f for f in (0.25, 0.5) if f >= sew / 64]
    lmul = rng.choice(lmuls)
    vlmax = int(lmul * VLEN // sew)
    vl = rng.choice([vlmax, rng.randint(1, vlmax)])
    vstart = rng.randint(0, vl - 1) if rng.randrange(4) == 0 else 0

    if name == "Mv":
        masked = 0
    elif name == "Merge":
        masked = 1
    else:
        masked = rng.randrange(2)

    if sew == 64:
        scalar = float_value(lane.FP64, rng)
    elif rng.randrange(6):
        scalar = (0xFFFFFFFF << 32) | float_value(lane.FP32, rng)
    else:
        scalar = rng.getrandbits(64) & ~(1 << 63)

    return {
        "name": name, "shape": shape, "sew": sew, "lmul": lmul, "src_eew": src_eew,
        "dst_eew": dst_eew, "has_vs1": has_vs1, "has_vs2": has_vs2, "use_scalar": use_scalar,
        "vl": vl, "vstart": vstart, "masked": masked, "vta": rng.randrange(2),
        "vma": rng.randrange(2), "scalar": scalar, "frm": rng.randrange(5),
        "poison": rng.randrange(6) == 0,
    }


def records(insn, rng, vd_preg):
    name, shape, sew, lmul = insn["name"], insn["shape"], insn["sew"], insn["lmul"]
    src_eew, dst_eew = insn["src_eew"], insn["dst_eew"]
    mask_dest = shape == "mask"

    # Operand groups: name -> (eew, emul)
    operands = {}
    if insn["has_vs2"]:
        operands["vs2"] = (src_eew, lmul * src_eew / sew)
    if insn["has_vs1"]:
        operands["vs1"] = (sew, lmul)
    if not mask_dest:
        operands["vd"] = (dst_eew, lmul * dst_eew / sew)
    widest = max(eew for eew, _ in operands.values())
    groups = 2 * max(nregs(emul) for eew, emul in operands.values() if eew == widest)
    if not mask_dest:
        groups = max(groups, 2 * nregs(operands["vd"][1]) * (widest // dst_eew))
    per_group = BEAT // widest
    total = groups * per_group

    # Register contents
    pool = source_pool(name, sew, rng)
    src_fmt = lane.fp_of(src_eew) if src_eew in (32, 64) else None
    values = {}
    for operand, (eew, emul) in operands.items():
        count = 2 * nregs(emul) * BEAT // eew
        if operand == "vd":
            values[operand] = [rng.getrandbits(eew) for _ in range(count)]
        elif pool is not None:
            values[operand] = [rng.choice(pool) for _ in range(count)]
        else:
            values[operand] = []
            for _ in range(count):
                if operand == "vs1" and values["vs2"] and rng.randrange(4) == 0:
                    values[operand].append(values["vs2"][len(values[operand])])
                else:
                    values[operand].append(float_value(src_fmt, rng))
    beats = {op: pack(values[op], eew, 2 * nregs(emul)) for op, (eew, emul) in operands.items()}
    old_mask = rng.getrandbits(VLEN)
    v0 = rng.getrandbits(VLEN)

    poison = set()
    if insn["poison"]:
        choices = list(operands) + (["vd"] if mask_dest else [])
        for _ in range(rng.randint(1, 3)):
            operand = rng.choice(choices)
            beat = 0 if mask_dest and operand == "vd" else rng.randrange(2 * nregs(lmul * 2))
            poison.add((operand, beat, rng.randrange(4)))
    v0_poison_lane = rng.randrange(4) if insn["poison"] and rng.randrange(3) == 0 else -1

    def word_poisoned(operand, element, eew):
        bit = element * eew
        return (operand, bit // BEAT, (bit % BEAT) // 64) in poison

    def lane_poison(operand, beat):
        return sum(1 << k for k in range(4) if (operand, beat, k) in poison)

    # Stream beats
    lines = []
    vs2_emul = operands["vs2"][1] if "vs2" in operands else lmul
    vd_emul = 1 if mask_dest else operands["vd"][1]
    vs2_eew = src_eew if insn["has_vs2"] else sew
    lines.append(
        f"insn {name} {EW_CODE[sew]} {EW_CODE[vs2_eew]} {LMUL_CODE[vs2_emul]} "
        f"{LMUL_CODE[vd_emul]} {int(mask_dest)} {insn['vl']} {insn['vstart']} {insn['masked']} "
        f"{insn['vta']} {insn['vma']} {int(insn['use_scalar'])} {insn['scalar']:016x} "
        f"{insn['frm']} " + " ".join(str(p) for p in vd_preg))

    def stream(operand, g):
        if operand not in operands:
            return 0, 0
        eew, emul = operands[operand]
        shift = log2(widest // eew)
        index = g >> shift
        if index >= min(((groups - 1) >> shift) + 1, 2 * nregs(emul)):
            return 0, 0
        return beats[operand][index], lane_poison(operand, index)

    for g in range(groups):
        vs1, vs1_poison = stream("vs1", g)
        vs2, vs2_poison = stream("vs2", g)
        if mask_dest:
            vd, vd_poison = old_mask & ((1 << BEAT) - 1), lane_poison("vd", 0)
        else:
            vd, vd_poison = stream("vd", g)
        if insn["masked"]:
            mask = (v0 >> (g * per_group)) & ((1 << per_group) - 1)
            mask_poison = int((g * per_group) // 64 == v0_poison_lane)
        else:
            mask, mask_poison = 0xFFFFFFFF, 0
        lines.append(f"beat {g} {int(g == 0)} {int(g == groups - 1)} {vs1:064x} {vs1_poison:x} "
                     f"{vs2:064x} {vs2_poison:x} {vd:064x} {vd_poison:x} {mask:08x} {mask_poison}")

    # Expected elements
    fmt = lane.fp_of(sew) if sew in (32, 64) else None
    scalar = insn["scalar"] if sew == 64 else boxed(insn["scalar"])
    flags = 0
    first_poison = None
    results = []
    element_poison = []
    for i in range(total):
        in_body = insn["vstart"] <= i < insn["vl"]
        mask_bit = (v0 >> i) & 1
        mask_on = not insn["masked"] or mask_bit
        active = in_body and (mask_on or name == "Merge")
        if mask_dest:
            old = (old_mask >> i) & 1
            old_poisoned = ("vd", 0, i // 64) in poison
            ones_value = 1
        else:
            old = values["vd"][i]
            old_poisoned = word_poisoned("vd", i, dst_eew)
            ones_value = (1 << dst_eew) - 1
        poisoned = False
        if active:
            a = values["vs2"][i] if insn["has_vs2"] else 0
            b = values["vs1"][i] if insn["has_vs1"] else (scalar if insn["use_scalar"] else 0)
            poisoned = (insn["has_vs2"] and word_poisoned("vs2", i, src_eew)) or \
                       (insn["has_vs1"] and word_poisoned("vs1", i, sew))
            if name in lane.CONVERSIONS:
                value, raised = lane.ref_convert(name, sew, insn["frm"], a)
            elif name in DIVSQRT_OPS:
                value, raised = ref_divsqrt(fmt, name, insn["frm"], a, b)
            else:
                value, bit, raised = lane.ref_misc(fmt, name, insn["frm"], a, b, mask_bit)
                if mask_dest:
                    value = bit
            flags |= raised
        else:
            ones = (not in_body and i >= insn["vl"] and (insn["vta"] or mask_dest)) or \
                   (in_body and not mask_on and insn["vma"])
            value = ones_value if ones else old
            poisoned = not ones and old_poisoned
        if in_body and insn["masked"] and (i // 64) == v0_poison_lane:
            poisoned = True
        if poisoned and first_poison is None:
            first_poison = i
        results.append(value)
        element_poison.append(poisoned)

    # Destination writes
    if mask_dest:
        data = (1 << BEAT) - 1
        write_poison = 0
        for i, value in enumerate(results):
            data = (data & ~(1 << i)) | (value << i)
            if element_poison[i]:
                write_poison |= 1 << (i // 64)
        lines.append(f"write {vd_preg[0]} 1 {(1 << BEAT) - 1:064x} 0 0")
        lines.append(f"write {vd_preg[0]} 0 {data:064x} {write_poison:x} 1")
    else:
        dest_beats = groups // 2 if shape == "narrow" else groups
        data = pack(results, dst_eew, dest_beats)
        write_poison = [0] * dest_beats
        for i, poisoned in enumerate(element_poison):
            if poisoned:
                bit = i * dst_eew
                write_poison[bit // BEAT] |= 1 << ((bit % BEAT) // 64)
        for d in range(dest_beats):
            lines.append(f"write {vd_preg[d // 2]} {d % 2} {data[d]:064x} {write_poison[d]:x} "
                         f"{int(d == dest_beats - 1)}")

    if first_poison is not None:
        # A hardware error outside memory reports element 0
        lines.append(f"status 1 {CAUSE_HW_ERROR} 0 {flags:02x}")
    else:
        lines.append(f"status 0 0 0 {flags:02x}")
    return lines


def unexecuted_records(rng, name, mask_dest, lmul, vd_preg):
    """An FP op at SEW 16 with every destination beat all ones and cause 2."""
    groups = 2 * lmul
    lines = [f"insn {name} {EW_CODE[16]} {EW_CODE[16]} {LMUL_CODE[lmul]} "
             f"{LMUL_CODE[1 if mask_dest else lmul]} {int(mask_dest)} {16 * lmul} 0 0 1 1 0 "
             f"{rng.getrandbits(64):016x} 0 " + " ".join(str(p) for p in vd_preg)]
    for g in range(groups):
        words = " ".join(f"{rng.getrandbits(BEAT):064x} 0" for _ in range(3))
        lines.append(f"beat {g} {int(g == 0)} {int(g == groups - 1)} {words} ffffffff 0")
    dest_beats = 2 if mask_dest else groups
    for d in range(dest_beats):
        lines.append(f"write {vd_preg[d // 2]} {d % 2} {(1 << BEAT) - 1:064x} 0 "
                     f"{int(d == dest_beats - 1)}")
    lines.append(f"status 1 {CAUSE_ILLEGAL} 0 00")
    return lines


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------

def write(name, lines):
    with open(os.path.join(CASES_DIR, name), "w") as out:
        out.write("\n".join(lines) + "\n")
    print(f"{name}: {len(lines)} lines")


def main():
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(20261220)
    pregs = list(range(64))

    # Every misc and convert op four times, in random order
    names = (MISC_OPS + CVT_OPS) * 4
    rng.shuffle(names)
    lines = []
    for name in names:
        lines += records(new_instruction(rng, name), rng, rng.sample(pregs, 8))
    write("fpu_unit_misc.txt", lines)

    # FMA, misc and convert ops back to back
    lines = []
    for _ in range(60):
        vd_preg = rng.sample(pregs, 8)
        if rng.randrange(3) == 0:
            insn = fma_cases.random_instruction(rng)
            lines += fma_cases.unit_records(insn, rng, vd_preg)
        else:
            lines += records(new_instruction(rng, rng.choice(MISC_OPS + CVT_OPS)), rng, vd_preg)
    write("fpu_unit_mixed.txt", lines)

    # Divide and square root among the others
    lines = []
    for index in range(40):
        vd_preg = rng.sample(pregs, 8)
        if index % 2 == 0:
            name = DIVSQRT_OPS[(index // 2) % 3]
            lines += records(new_instruction(rng, name), rng, vd_preg)
        elif rng.randrange(3) == 0:
            lines += fma_cases.unit_records(fma_cases.random_instruction(rng), rng, vd_preg)
        else:
            lines += records(new_instruction(rng, rng.choice(MISC_OPS + CVT_OPS)), rng, vd_preg)
    for name, mask_dest, lmul in (("Add", False, 1), ("Min", False, 2), ("Mfeq", True, 2)):
        lines += unexecuted_records(rng, name, mask_dest, lmul, rng.sample(pregs, 8))
    write("fpu_unit_divsqrt.txt", lines)


if __name__ == "__main__":
    main()
