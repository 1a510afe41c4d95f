#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : binary16 test vectors from SoftFloat
# =============================================================================

import argparse
import random

import softfloatpy as sf

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RM_ROD = 8

# Operation codes shared with chv_fp16_check.sv
OPS = {
    "add": 0, "sub": 1, "mul": 2, "fma": 3,
    "min": 4, "max": 5, "sgnj": 6, "sgnjn": 7, "sgnjx": 8,
    "feq": 9, "flt": 10, "fle": 11, "class": 12,
    "f2i16": 13, "f2u16": 14, "i162f": 15, "u162f": 16,
    "f2i32": 17, "f2u32": 18, "i82f": 19, "u82f": 20,
    "f2f32": 21, "f322f": 22, "f2i8": 23, "f2u8": 24,
    "i322f": 25, "u322f": 26,
}

NV = 0x10

SPECIAL16 = [
    0x0000, 0x8000, 0x0001, 0x8001, 0x0002, 0x03FF, 0x83FF, 0x0200, 0x0400, 0x8400, 0x0401,
    0x3C00, 0xBC00, 0x3C01, 0x3BFF, 0x3800, 0x3E00, 0x4000, 0xC000, 0x4200, 0x7BFF, 0xFBFF,
    0x7BFE, 0x7800, 0x1400, 0x0C00, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7E55, 0x7C01, 0xFC01,
    0x7D00, 0x5BFF, 0x57FF, 0x5800, 0x3555, 0xD3FF,
]


def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def f32(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def start(rm):
    sf.set_rounding_mode(rm)
    sf.set_exception_flags(0)


def is_nan16(a):
    return (a & 0x7C00) == 0x7C00 and (a & 0x03FF) != 0


def is_snan16(a):
    return is_nan16(a) and not (a & 0x0200)


def order_key(a):
    return -(a & 0x7FFF) - 1 if a & 0x8000 else a


def min_max(a, b, want_max):
    flags = NV if (is_snan16(a) or is_snan16(b)) else 0
    if is_nan16(a) and is_nan16(b):
        return 0x7E00, flags
    if is_nan16(a):
        return b, flags
    if is_nan16(b):
        return a, flags
    if want_max:
        return (a if order_key(a) >= order_key(b) else b), flags
    return (a if order_key(a) <= order_key(b) else b), flags


def classify(a):
    sign = a >> 15
    exponent = (a >> 10) & 0x1F
    fraction = a & 0x3FF
    if is_nan16(a):
        return 1 << (8 if is_snan16(a) else 9)
    if exponent == 0x1F:
        return 1 << (0 if sign else 7)
    if exponent == 0 and fraction == 0:
        return 1 << (3 if sign else 4)
    if exponent == 0:
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def to_narrow_integer(a, width, signed, rm):
    """SoftFloat converts to 32 bits; the narrow range check keeps only NV when it saturates."""
    start(rm)
    if signed:
        value = f16(a).to_i32(rm, True).to_int()
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    else:
        value = f16(a).to_ui32(rm, True).to_int()
        low, high = 0, (1 << width) - 1
    flags = sf.get_exception_flags()
    if value > high:
        return high & 0xFFFFFFFF, NV
    if value < low:
        return low & 0xFFFFFFFF, NV
    return value & 0xFFFFFFFF, flags


def random16(rng):
    choice = rng.random()
    if choice < 0.5:
        return rng.getrandbits(16)
    if choice < 0.75:
        # small exponents for subnormal and underflow cases
        return (rng.getrandbits(1) << 15) | (rng.randrange(0, 6) << 10) | rng.getrandbits(10)
    if choice < 0.9:
        # near one, for cancellation
        return (rng.getrandbits(1) << 15) | (rng.randrange(13, 18) << 10) | rng.getrandbits(10)
    return rng.choice(SPECIAL16)


def random32_float(rng):
    choice = rng.random()
    if choice < 0.2:
        return rng.getrandbits(32)
    if choice < 0.9:
        # exponents around the binary16 range
        exponent = rng.randrange(127 - 30, 127 + 18)
        return (rng.getrandbits(1) << 31) | (exponent << 23) | rng.getrandbits(23)
    return rng.choice([0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                       0xFFA00000, 0x477FE000, 0x477FF000, 0x477FEFFF, 0x33800000, 0x33000000,
                       0x33000001, 0x38800000, 0x387FC000, 0x387FE000, 0x00000001, 0x7F7FFFFF])


def random_int(rng, width):
    choice = rng.random()
    if choice < 0.6:
        return rng.getrandbits(width)
    if choice < 0.9:
        return rng.getrandbits(rng.randrange(1, width + 1))
    top = (1 << width) - 1
    return rng.choice([0, 1, top, top >> 1, (top >> 1) + 1, 2049, 4097, 65504, 65520, 65519, 65535]) & top


def write(out, op, rm, a, b, c, result, flags):
    out.write(f"{OPS[op]:x} {rm:x} {a:x} {b:x} {c:x} {result:x} {flags:x}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=1500)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)

    pairs = [(a, b) for a in SPECIAL16 for b in SPECIAL16]
    pairs += [(random16(rng), random16(rng)) for _ in range(args.count)]
    singles = SPECIAL16 + [random16(rng) for _ in range(args.count)]

    with open(args.out, "w") as out:
        # add, sub, mul
        for rm_index, rm in enumerate(ROUNDING):
            for a, b in pairs:
                for op, function in (("add", sf.f16_add), ("sub", sf.f16_sub), ("mul", sf.f16_mul)):
                    start(rm)
                    result = bits_of(function(f16(a), f16(b)))
                    write(out, op, rm_index, a, b, 0, result, sf.get_exception_flags())

        # fused multiply-add, random triples and exact cancellations
        for rm_index, rm in enumerate(ROUNDING):
            for _ in range(4 * args.count):
                a, b, c = random16(rng), random16(rng), random16(rng)
                if rng.random() < 0.3:
                    start(sf.RoundingMode.NEAR_EVEN)
                    c = bits_of(sf.f16_mul(f16(a), f16(b))) ^ 0x8000
                start(rm)
                result = bits_of(sf.f16_mul_add(f16(a), f16(b), f16(c)))
                write(out, "fma", rm_index, a, b, c, result, sf.get_exception_flags())

        # exact operations
        for a, b in pairs:
            for op, want_max in (("min", False), ("max", True)):
                result, flags = min_max(a, b, want_max)
                write(out, op, 0, a, b, 0, result, flags)
            write(out, "sgnj", 0, a, b, 0, (a & 0x7FFF) | (b & 0x8000), 0)
            write(out, "sgnjn", 0, a, b, 0, (a & 0x7FFF) | (~b & 0x8000), 0)
            write(out, "sgnjx", 0, a, b, 0, a ^ (b & 0x8000), 0)
            for op, function in (("feq", sf.f16_eq), ("flt", sf.f16_lt), ("fle", sf.f16_le)):
                start(sf.RoundingMode.NEAR_EVEN)
                result = int(function(f16(a), f16(b)))
                write(out, op, 0, a, b, 0, result, sf.get_exception_flags())
        for a in singles:
            write(out, "class", 0, a, 0, 0, classify(a), 0)

        # binary16 to integer
        for rm_index, rm in enumerate(ROUNDING):
            for a in singles:
                for op, width, signed in (("f2i16", 16, True), ("f2u16", 16, False), ("f2i32", 32, True),
                                          ("f2u32", 32, False), ("f2i8", 8, True), ("f2u8", 8, False)):
                    result, flags = to_narrow_integer(a, width, signed, rm)
                    write(out, op, rm_index, a, 0, 0, result, flags)

        # integer to binary16
        for rm_index, rm in enumerate(ROUNDING):
            for _ in range(args.count):
                for op, width, signed in (("i162f", 16, True), ("u162f", 16, False), ("i322f", 32, True),
                                          ("u322f", 32, False), ("i82f", 8, True), ("u82f", 8, False)):
                    value = random_int(rng, width)
                    start(rm)
                    if signed:
                        number = value - (1 << width) if value >> (width - 1) else value
                        result = bits_of(sf.i32_to_f16(sf.Int32.from_int(number)))
                    else:
                        result = bits_of(sf.ui32_to_f16(sf.UInt32.from_int(value)))
                    write(out, op, rm_index, value, 0, 0, result, sf.get_exception_flags())

        # binary16 to binary32
        for a in singles:
            start(sf.RoundingMode.NEAR_EVEN)
            result = int.from_bytes(sf.f16_to_f32(f16(a)).to_bytes(), "big")
            write(out, "f2f32", 0, a, 0, 0, result, sf.get_exception_flags())

        # binary32 to binary16, round to odd from the truncated result and its NX flag
        floats = [random32_float(rng) for _ in range(4 * args.count)]
        for rm_index, rm in enumerate(ROUNDING):
            for a in floats:
                start(rm)
                result = bits_of(sf.f32_to_f16(f32(a)))
                write(out, "f322f", rm_index, a, 0, 0, result, sf.get_exception_flags())
        for a in floats:
            start(sf.RoundingMode.MIN_MAG)
            result = bits_of(sf.f32_to_f16(f32(a)))
            flags = sf.get_exception_flags()
            if flags & 0x1 and not is_nan16(result):
                result |= 1
            write(out, "f322f", RM_ROD, a, 0, 0, result, flags)


if __name__ == "__main__":
    main()
