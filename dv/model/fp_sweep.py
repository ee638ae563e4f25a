#!/usr/bin/env python3
# ============================================================================
# fp_sweep.py
# SoftFloat operand sweep for the model's FP routines
# ============================================================================
"""Writes one line per case: op format rm a b c result flags (hex).

The results come from Berkeley SoftFloat through softfloatpy, so they are
independent of the C++ model that fp_check compares against them.
"""

import random
import sys

import softfloatpy as sf

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]

FLAG_BITS = [
    (sf.ExceptionFlag.INEXACT, 1),
    (sf.ExceptionFlag.UNDERFLOW, 2),
    (sf.ExceptionFlag.OVERFLOW, 4),
    (sf.ExceptionFlag.INFINITE, 8),
    (sf.ExceptionFlag.INVALID, 16),
]

FORMATS = {
    "f32": (sf.Float32, 4, 8, 23),
    "f64": (sf.Float64, 8, 11, 52),
}


def special_operand(rng, exp_bits, frac_bits):
    sign = rng.getrandbits(1) << (exp_bits + frac_bits)
    emax = (1 << exp_bits) - 1
    kind = rng.randrange(8)
    if kind == 0:
        return sign
    if kind == 1:
        return sign | rng.randrange(1, 1 << frac_bits)
    if kind == 2:
        return sign | (emax << frac_bits)
    if kind == 3:
        return sign | (emax << frac_bits) | rng.randrange(1, 1 << frac_bits)
    if kind == 4:
        return sign | (1 << frac_bits) | rng.getrandbits(frac_bits)
    if kind == 5:
        return sign | ((emax - 1) << frac_bits) | rng.getrandbits(frac_bits)
    exponent = rng.randrange(1, emax)
    return sign | (exponent << frac_bits) | rng.getrandbits(frac_bits)


def near_operand(rng, exp_bits, frac_bits, base):
    bias = (1 << (exp_bits - 1)) - 1
    exponent = (base >> frac_bits) & ((1 << exp_bits) - 1)
    shift = rng.randrange(0, frac_bits + 4)
    exponent = min(max(exponent - shift + rng.randrange(-2, 3), 1), 2 * bias)
    sign = rng.getrandbits(1) << (exp_bits + frac_bits)
    return sign | (exponent << frac_bits) | rng.getrandbits(frac_bits)


def near_integer(rng, exp_bits, frac_bits, bits):
    bias = (1 << (exp_bits - 1)) - 1
    exponent = bias + rng.randrange(-2, bits + 2)
    sign = rng.getrandbits(1) << (exp_bits + frac_bits)
    return sign | (exponent << frac_bits) | rng.getrandbits(frac_bits)


def to_flags(raw):
    return sum(bit for flag, bit in FLAG_BITS if raw & flag)


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 20000
    rng = random.Random(int(sys.argv[2]) if len(sys.argv) > 2 else 1)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    for _ in range(count):
        fmt = rng.choice(list(FORMATS))
        cls, size, exp_bits, frac_bits = FORMATS[fmt]
        rm = rng.randrange(5)
        op = rng.choice(["add", "sub", "mul", "fma", "div", "sqrt", "f2i", "i2f", "narrow"])
        if rng.random() < 0.3:
            a = special_operand(rng, exp_bits, frac_bits)
            b = special_operand(rng, exp_bits, frac_bits)
            c = special_operand(rng, exp_bits, frac_bits)
        else:
            a = special_operand(rng, exp_bits, frac_bits)
            b = near_operand(rng, exp_bits, frac_bits, a)
            c = near_operand(rng, exp_bits, frac_bits, a)
        x, y, z = (cls.from_bytes(v.to_bytes(size, "big")) for v in (a, b, c))
        sf.set_rounding_mode(ROUNDING[rm])
        sf.set_exception_flags(0)
        if op in ("f2i", "i2f"):
            bits = rng.choice([32, 64])
            signed = rng.random() < 0.5
            op = f"{op}_{'s' if signed else 'u'}{bits}"
        if op.startswith("f2i"):
            if rng.random() < 0.5:
                a = near_integer(rng, exp_bits, frac_bits, bits)
                x = cls.from_bytes(a.to_bytes(size, "big"))
            name = f"{fmt}_to_{'i' if op[4] == 's' else 'ui'}{bits}"
            r = getattr(sf, name)(x, ROUNDING[rm], True)
            flags = to_flags(sf.get_exception_flags())
            result = r.to_int() & ((1 << bits) - 1)
            print(f"{op} {fmt} {rm} {a:x} 0 0 {result:x} {flags:x}")
            continue
        if op.startswith("i2f"):
            a = rng.getrandbits(bits) >> rng.randrange(bits)
            itype = getattr(sf, f"{'Int' if op[4] == 's' else 'UInt'}{bits}")
            value = a - (1 << bits) if op[4] == "s" and a >> (bits - 1) else a
            r = getattr(sf, f"{'i' if op[4] == 's' else 'ui'}{bits}_to_{fmt}")(itype.from_int(value))
            flags = to_flags(sf.get_exception_flags())
            result = int.from_bytes(r.to_bytes(), "big")
            print(f"{op} {fmt} {rm} {a:x} 0 0 {result:x} {flags:x}")
            continue
        if op == "narrow":
            cls, size, exp_bits, frac_bits = FORMATS["f64"]
            a = special_operand(rng, exp_bits, frac_bits)
            if rng.random() < 0.5:
                a = (a & ~(0x7ff << 52)) | (rng.randrange(1023 - 160, 1023 + 140) << 52)
            r = sf.f64_to_f32(cls.from_bytes(a.to_bytes(8, "big")))
            flags = to_flags(sf.get_exception_flags())
            result = int.from_bytes(r.to_bytes(), "big")
            print(f"narrow f64 {rm} {a:x} 0 0 {result:x} {flags:x}")
            continue
        if op == "div":
            r = cls.div(x, y)
        elif op == "sqrt":
            if rng.random() < 0.7:
                a &= ~(1 << (exp_bits + frac_bits))
                x = cls.from_bytes(a.to_bytes(size, "big"))
            r = cls.sqrt(x)
        elif op == "add":
            r = cls.add(x, y)
        elif op == "sub":
            r = cls.sub(x, y)
        elif op == "mul":
            r = cls.mul(x, y)
        else:
            r = cls.mul_add(x, y, z)
        flags = to_flags(sf.get_exception_flags())
        result = int.from_bytes(r.to_bytes(), "big")
        print(f"{op} {fmt} {rm} {a:x} {b:x} {c:x} {result:x} {flags:x}")


if __name__ == "__main__":
    main()
