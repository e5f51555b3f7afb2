#!/usr/bin/env python3
"""Binary32 test vectors from softfloatpy for the model's FP self-test."""
import random
import sys

import softfloatpy as sf

MODES = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
         sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

SPECIAL = [0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x7F800000, 0xFF800000,
           0x7FC00000, 0x7F800001, 0x00000001, 0x807FFFFF, 0x00800000, 0x7F7FFFFF,
           0xFF7FFFFF, 0x3F000000, 0x4B000000, 0x4F000000, 0xCF000000, 0x4F800000,
           0x34000000, 0x33800000, 0x00400000]


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def operand(rng):
    pick = rng.random()
    if pick < 0.15:
        return rng.choice(SPECIAL)
    if pick < 0.3:
        # near-equal magnitudes to exercise cancellation and ties
        return (rng.randrange(0x3F000000, 0x40800000) & ~0xF) | rng.choice([0, 1, 8])
    if pick < 0.4:
        return rng.randrange(0, 0x01000000) | (rng.getrandbits(1) << 31)
    return rng.getrandbits(32)


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 2000
    rng = random.Random(20261220)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    out = sys.stdout
    ops = ["add", "sub", "mul", "div", "sqrt", "fma", "f2i", "f2u", "i2f", "u2f"]
    for op in ops:
        for rm_index, mode in enumerate(MODES):
            sf.set_rounding_mode(mode)
            for _ in range(count):
                a, b, c = operand(rng), operand(rng), operand(rng)
                if op in ("i2f", "u2f"):
                    a = rng.choice([rng.getrandbits(32), rng.getrandbits(24), rng.getrandbits(12),
                                    0x80000000, 0xFFFFFFFF, 0x7FFFFFFF])
                sf.set_exception_flags(0)
                if op == "add":
                    r = bits(sf.f32_add(f32(a), f32(b)))
                elif op == "sub":
                    r = bits(sf.f32_sub(f32(a), f32(b)))
                elif op == "mul":
                    r = bits(sf.f32_mul(f32(a), f32(b)))
                elif op == "div":
                    r = bits(sf.f32_div(f32(a), f32(b)))
                elif op == "sqrt":
                    r = bits(sf.f32_sqrt(f32(a)))
                elif op == "fma":
                    r = bits(sf.f32_mul_add(f32(a), f32(b), f32(c)))
                elif op == "f2i":
                    r = sf.f32_to_i32(f32(a), mode, True).to_int() & 0xFFFFFFFF
                elif op == "f2u":
                    r = sf.f32_to_ui32(f32(a), mode, True).to_int() & 0xFFFFFFFF
                elif op == "i2f":
                    value = a - (1 << 32) if a & 0x80000000 else a
                    r = bits(sf.i32_to_f32(sf.Int32.from_int(value)))
                else:
                    r = bits(sf.ui32_to_f32(sf.UInt32.from_int(a)))
                flags = int(sf.get_exception_flags())
                out.write(f"{op} {rm_index} {a:08x} {b:08x} {c:08x} {r:08x} {flags:02x}\n")


if __name__ == "__main__":
    main()
