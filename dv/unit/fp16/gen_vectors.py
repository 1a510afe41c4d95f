#!/usr/bin/env python3
# =============================================================================
# gen_vectors.py : FP16 unit test vectors from SoftFloat
# =============================================================================
"""Write instruction vectors for chv_fpu_tb.

Each line holds one instruction with its operands and the expected
destination registers and fflags. Element results come from softfloatpy,
and the reductions follow the fixed association orders of the unit.
"""

import argparse
import random

import softfloatpy as sf

# fpu_op_e order in chv_pkg
OPS = [
    "ADD", "SUB", "RSUB", "MUL",
    "MACC", "NMACC", "MSAC", "NMSAC",
    "MADD", "NMADD", "MSUB", "NMSUB",
    "MIN", "MAX", "SGNJ", "SGNJN", "SGNJX",
    "MFEQ", "MFNE", "MFLT", "MFLE", "MFGT", "MFGE",
    "CLASS",
    "REDOSUM", "REDUSUM", "REDMIN", "REDMAX",
    "CVT_XU_F", "CVT_X_F", "CVT_F_XU", "CVT_F_X",
    "CVT_RTZ_XU_F", "CVT_RTZ_X_F",
    "WCVT_F_F", "WCVT_XU_F", "WCVT_X_F", "WCVT_F_XU", "WCVT_F_X",
    "WCVT_RTZ_XU_F", "WCVT_RTZ_X_F",
    "NCVT_F_F", "NCVT_ROD_F_F", "NCVT_XU_F", "NCVT_X_F",
    "NCVT_F_XU", "NCVT_F_X", "NCVT_RTZ_XU_F", "NCVT_RTZ_X_F",
]
OP_CODE = {name: i for i, name in enumerate(OPS)}

RM = [sf.RoundingMode.NEAR_EVEN, sf.RoundingMode.MIN_MAG, sf.RoundingMode.MIN,
      sf.RoundingMode.MAX, sf.RoundingMode.NEAR_MAX_MAG]

# fflags bits: NV DZ OF UF NX
NV = 16
QNAN16 = 0x7E00

ARITH = ["ADD", "SUB", "RSUB", "MUL"]
MACC = ["MACC", "NMACC", "MSAC", "NMSAC", "MADD", "NMADD", "MSUB", "NMSUB"]
SIDE = ["MIN", "MAX", "SGNJ", "SGNJN", "SGNJX", "CLASS"]
CMP = ["MFEQ", "MFNE", "MFLT", "MFLE", "MFGT", "MFGE"]
RED = ["REDOSUM", "REDUSUM", "REDMIN", "REDMAX"]
CVT16 = ["CVT_XU_F", "CVT_X_F", "CVT_F_XU", "CVT_F_X", "CVT_RTZ_XU_F", "CVT_RTZ_X_F"]
WIDEN16 = ["WCVT_F_F", "WCVT_XU_F", "WCVT_X_F", "WCVT_RTZ_XU_F", "WCVT_RTZ_X_F"]
WIDEN8 = ["WCVT_F_XU", "WCVT_F_X"]
NARROW16 = ["NCVT_F_F", "NCVT_ROD_F_F", "NCVT_F_XU", "NCVT_F_X"]
NARROW8 = ["NCVT_XU_F", "NCVT_X_F", "NCVT_RTZ_XU_F", "NCVT_RTZ_X_F"]
SCALAR_FORMS = ARITH + MACC + ["MIN", "MAX", "SGNJ", "SGNJN", "SGNJX"] + CMP
SCALAR_ONLY = ["RSUB", "MFGT", "MFGE"]


# ---------------------------------------------------------------------------
# SoftFloat helpers
# ---------------------------------------------------------------------------

def h(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def s(bits):
    return sf.Float32.from_bytes(bits.to_bytes(4, "big"))


def hb(value):
    return int.from_bytes(value.to_bytes(), "big")


def run(rm, func, *args):
    sf.set_rounding_mode(RM[rm])
    sf.set_exception_flags(0)
    result = func(*args)
    return result, int(sf.get_exception_flags())


def is_nan16(x):
    return (x & 0x7C00) == 0x7C00 and (x & 0x3FF) != 0


def is_snan16(x):
    return is_nan16(x) and not (x & 0x200)


def f16_add(a, b, rm):
    r, fl = run(rm, sf.f16_add, h(a), h(b))
    return hb(r), fl


def f16_fma(x, y, z, rm):
    r, fl = run(rm, sf.f16_mul_add, h(x), h(y), h(z))
    return hb(r), fl


def neg(x):
    return x ^ 0x8000


def fma_op(op, a, b, c, rm):
    if op == "ADD":
        return f16_add(a, b, rm)
    if op == "SUB":
        r, fl = run(rm, sf.f16_sub, h(a), h(b))
        return hb(r), fl
    if op == "RSUB":
        r, fl = run(rm, sf.f16_sub, h(b), h(a))
        return hb(r), fl
    if op == "MUL":
        r, fl = run(rm, sf.f16_mul, h(a), h(b))
        return hb(r), fl
    # vd = +-(vs1 * vs2) +- vd, or +-(vs1 * vd) +- vs2
    x, y, z = (b, a, c) if op in ("MACC", "NMACC", "MSAC", "NMSAC") else (b, c, a)
    neg_prod = op in ("NMACC", "NMSAC", "NMADD", "NMSUB")
    neg_add = op in ("NMACC", "MSAC", "NMADD", "MSUB")
    if neg_prod:
        x = neg(x) if not is_nan16(x) else x
    if neg_add:
        z = neg(z) if not is_nan16(z) else z
    return f16_fma(x, y, z, rm)


def key16(x):
    return (0x7FFF - (x & 0x7FFF)) if x & 0x8000 else (0x8000 + (x & 0x7FFF))


def min_max(op, a, b):
    fl = NV if (is_snan16(a) or is_snan16(b)) else 0
    if is_nan16(a) and is_nan16(b):
        return QNAN16, fl
    if is_nan16(a):
        return b, fl
    if is_nan16(b):
        return a, fl
    if op in ("MIN", "REDMIN"):
        return (a if key16(a) < key16(b) else b), fl
    return (b if key16(a) < key16(b) else a), fl


def classify(a):
    sign = a >> 15
    exp = (a >> 10) & 0x1F
    frac = a & 0x3FF
    if exp == 0x1F and frac:
        return 1 << 9 if frac & 0x200 else 1 << 8
    if exp == 0x1F:
        return 1 << (0 if sign else 7)
    if exp == 0 and frac == 0:
        return 1 << (3 if sign else 4)
    if exp == 0:
        return 1 << (2 if sign else 5)
    return 1 << (1 if sign else 6)


def compare(op, a, b):
    if op == "MFEQ":
        r, fl = run(0, sf.f16_eq, h(a), h(b))
    elif op == "MFNE":
        r, fl = run(0, sf.f16_eq, h(a), h(b))
        r = not r
    elif op == "MFLT":
        r, fl = run(0, sf.f16_lt, h(a), h(b))
    elif op == "MFLE":
        r, fl = run(0, sf.f16_le, h(a), h(b))
    elif op == "MFGT":
        r, fl = run(0, sf.f16_lt, h(b), h(a))
    else:
        r, fl = run(0, sf.f16_le, h(b), h(a))
    return int(bool(r)), fl


def to_int(a, rm, bits, signed):
    func = sf.f16_to_i32 if signed else sf.f16_to_ui32
    r, fl = run(rm, func, h(a), RM[rm], True)
    value = r.to_int() if hasattr(r, "to_int") else int(r)
    if bits < 32:
        high = (1 << (bits - 1)) - 1 if signed else (1 << bits) - 1
        low = -(1 << (bits - 1)) if signed else 0
        # Out of the narrow range: saturate with NV only
        if value > high:
            value, fl = high, NV
        elif value < low:
            value, fl = low, NV
    return value & ((1 << bits) - 1), fl


def from_int(value, bits, signed, rm):
    if signed and value & (1 << (bits - 1)):
        value -= 1 << bits
    if signed:
        r, fl = run(rm, sf.i32_to_f16, sf.Int32.from_int(value))
    else:
        r, fl = run(rm, sf.ui32_to_f16, sf.UInt32.from_int(value))
    return hb(r), fl


def f32_to_f16(a, rm, odd):
    if not odd:
        r, fl = run(rm, sf.f32_to_f16, s(a))
        return hb(r), fl
    # Round to odd: truncate, then set the LSB of an inexact finite result
    r, fl = run(1, sf.f32_to_f16, s(a))
    bits = hb(r)
    if (fl & 1) and (bits & 0x7C00) != 0x7C00:
        bits |= 1
    return bits, fl


def f16_to_f32(a):
    r, fl = run(0, sf.f16_to_f32, h(a))
    return int.from_bytes(r.to_bytes(), "big"), fl


# ---------------------------------------------------------------------------
# Reductions in the fixed orders
# ---------------------------------------------------------------------------

def reduce(op, scalar, elems, rm):
    """elems: list of (index, value) of active elements in index order."""
    flags = 0
    if op == "REDOSUM":
        acc = scalar
        for _, v in elems:
            acc, fl = f16_add(acc, v, rm)
            flags |= fl
        return acc, flags
    if op == "REDUSUM":
        part = [None] * 8
        for i, v in elems:
            k = i % 8
            if part[k] is None:
                part[k] = v
            else:
                part[k], fl = f16_add(part[k], v, rm)
                flags |= fl

        def plus(x, y):
            nonlocal flags
            if x is None:
                return y
            if y is None:
                return x
            r, fl = f16_add(x, y, rm)
            flags |= fl
            return r

        tree = plus(plus(plus(part[0], part[1]), plus(part[2], part[3])),
                    plus(plus(part[4], part[5]), plus(part[6], part[7])))
        return plus(scalar, tree), flags
    # With no active element vs1[0] is copied as it is, a NaN included, and
    # raises no flag (RVV 1.0, floating-point max and min reductions)
    if not elems:
        return scalar, 0
    acc = scalar
    flags = NV if is_snan16(scalar) else 0
    for _, v in elems:
        acc, fl = min_max(op, acc, v)
        flags |= fl
    if is_nan16(acc):
        acc = QNAN16
    return acc, flags


# ---------------------------------------------------------------------------
# Operand values
# ---------------------------------------------------------------------------

SPECIAL16 = [0x0000, 0x8000, 0x0001, 0x8001, 0x03FF, 0x83FF, 0x0400, 0x8400, 0x3C00, 0xBC00,
             0x7BFF, 0xFBFF, 0x7C00, 0xFC00, 0x7E00, 0xFE00, 0x7C01, 0x7D55, 0xFD00, 0x3555,
             0x3BFF, 0x3C01, 0x0200, 0x1400, 0x7800, 0x5BFF, 0xD800, 0x5640]


def rand16(rng):
    pick = rng.random()
    if pick < 0.3:
        return rng.choice(SPECIAL16)
    if pick < 0.45:
        return rng.randrange(0, 0x400) | (rng.randrange(2) << 15)
    if pick < 0.6:
        # Values near each other for cancellation
        return rng.choice([0x3C00, 0x4000, 0x4200, 0x3800]) + rng.randrange(-4, 5)
    if pick < 0.7:
        # Integers for the conversions
        r, _ = run(0, sf.i32_to_f16, sf.Int32.from_int(rng.randrange(-300, 300)))
        return hb(r)
    return rng.randrange(0, 0x10000)


def rand32f(rng):
    pick = rng.random()
    if pick < 0.2:
        return rng.choice([0, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001,
                           0x477FE000, 0x477FF000, 0x477FEFFF, 0x38800000, 0x33800000,
                           0x33000001, 0x387FC000, 0x387FE000, 0x00000001, 0x3F800001])
    if pick < 0.6:
        # Inside or near the binary16 range
        exp = rng.randrange(96, 146)
        return (rng.randrange(2) << 31) | (exp << 23) | rng.randrange(0, 1 << 23)
    return rng.randrange(0, 1 << 32)


def rand32i(rng):
    pick = rng.random()
    if pick < 0.4:
        return rng.randrange(-70000, 70000) & 0xFFFFFFFF
    if pick < 0.5:
        return rng.choice([0, 1, 0xFFFFFFFF, 0x80000000, 0x7FFFFFFF, 65504, 65519, 65520, 2048,
                           2049, 4097, 0xFFFF0010])
    return rng.randrange(0, 1 << 32)


# ---------------------------------------------------------------------------
# Instructions
# ---------------------------------------------------------------------------

def get(reg, idx, bits):
    return (reg >> (idx * bits)) & ((1 << bits) - 1)


def put(reg, idx, bits, value):
    mask = ((1 << bits) - 1) << (idx * bits)
    return (reg & ~mask) | ((value << (idx * bits)) & mask)


def make_instr(rng, op, rm, fixed=None):
    """fixed: lmul, vl, vm, v0 and vs1[0] of a directed case."""
    sew = 8 if op in WIDEN8 + NARROW8 else 16
    if fixed:
        lmul, vl, vm = fixed["lmul"], fixed["vl"], fixed["vm"]
    else:
        lmul = rng.choice([1, 2]) if op not in RED else rng.choice([1, 2])
        vlmax = (128 // sew) * lmul
        vl = rng.randrange(0, vlmax + 1) if rng.random() < 0.2 else rng.randrange(1, vlmax + 1)
    vstart = 0
    if not fixed and op not in RED and rng.random() < 0.25 and vl > 0:
        vstart = rng.randrange(0, vl + 1)
    if not fixed:
        vm = 1 if rng.random() < 0.6 else 0
    src1_vec = 1
    if op in SCALAR_ONLY:
        src1_vec = 0
    elif op in SCALAR_FORMS and rng.random() < 0.35:
        src1_vec = 0
    scalar = rand16(rng)

    v0 = fixed["v0"] if fixed else rng.getrandbits(128)
    vs1 = 0
    vs2 = 0
    vd = rng.getrandbits(512)
    if op in WIDEN16 or op in WIDEN8:
        src_bits = sew
    elif op in NARROW16 or op in NARROW8:
        src_bits = 2 * sew
    else:
        src_bits = 16
    for i in range(512 // 16):
        vs1 = put(vs1, i, 16, rand16(rng))
    if fixed:
        vs1 = put(vs1, 0, 16, fixed["vs1_0"])
    for i in range(512 // src_bits):
        if src_bits == 16:
            value = rand16(rng) if op not in ("CVT_F_XU", "CVT_F_X") else rng.getrandbits(16)
        elif src_bits == 32:
            value = rand32f(rng) if op in ("NCVT_F_F", "NCVT_ROD_F_F") else rand32i(rng)
        else:
            value = rng.getrandbits(8)
        vs2 = put(vs2, i, src_bits, value)
    for i in range(512 // 16):
        if rng.random() < 0.3:
            vd = put(vd, i, 16, rand16(rng))

    expect = vd
    flags = 0

    def active(i):
        return i >= vstart and i < vl and (vm or (v0 >> i) & 1)

    if op in RED:
        elems = [(i, get(vs2, i, 16)) for i in range(vl) if active(i)]
        if vl > 0:
            res, flags = reduce(op, get(vs1, 0, 16), elems, rm)
            expect = put(expect, 0, 16, res)
    elif op in CMP:
        for i in range(vl):
            if active(i):
                r, fl = compare(op, get(vs2, i, 16),
                                get(vs1, i, 16) if src1_vec else scalar)
                expect = put(expect, i, 1, r)
                flags |= fl
    else:
        for i in range(vl):
            if not active(i):
                continue
            a = get(vs2, i, src_bits)
            b = get(vs1, i, 16) if src1_vec else scalar
            if op in ARITH + MACC:
                r, fl = fma_op(op, a, b, get(vd, i, 16), rm)
                dbits = 16
            elif op in ("MIN", "MAX"):
                r, fl = min_max(op, a, b)
                dbits = 16
            elif op == "SGNJ":
                r, fl, dbits = (a & 0x7FFF) | (b & 0x8000), 0, 16
            elif op == "SGNJN":
                r, fl, dbits = (a & 0x7FFF) | (~b & 0x8000), 0, 16
            elif op == "SGNJX":
                r, fl, dbits = a ^ (b & 0x8000), 0, 16
            elif op == "CLASS":
                r, fl, dbits = classify(a), 0, 16
            elif op in ("CVT_XU_F", "CVT_X_F", "CVT_RTZ_XU_F", "CVT_RTZ_X_F"):
                r, fl = to_int(a, 1 if "RTZ" in op else rm, 16, "_X_" in op)
                dbits = 16
            elif op in ("CVT_F_XU", "CVT_F_X"):
                r, fl = from_int(a, 16, op == "CVT_F_X", rm)
                dbits = 16
            elif op == "WCVT_F_F":
                r, fl = f16_to_f32(a)
                dbits = 32
            elif op in ("WCVT_XU_F", "WCVT_X_F", "WCVT_RTZ_XU_F", "WCVT_RTZ_X_F"):
                r, fl = to_int(a, 1 if "RTZ" in op else rm, 32, "_X_" in op)
                dbits = 32
            elif op in WIDEN8:
                r, fl = from_int(a, 8, op == "WCVT_F_X", rm)
                dbits = 16
            elif op in ("NCVT_F_F", "NCVT_ROD_F_F"):
                r, fl = f32_to_f16(a, rm, op == "NCVT_ROD_F_F")
                dbits = 16
            elif op in ("NCVT_F_XU", "NCVT_F_X"):
                r, fl = from_int(a, 32, op == "NCVT_F_X", rm)
                dbits = 16
            else:
                r, fl = to_int(a, 1 if "RTZ" in op else rm, 8, "_X_" in op)
                dbits = 8
            expect = put(expect, i, dbits, r)
            flags |= fl

    fields = [OP_CODE[op], rm, sew, lmul, vl, vstart, vm, src1_vec]
    text = " ".join(str(f) for f in fields)
    text += " %04x %032x %0128x %0128x %0128x %0128x %02x" % (scalar, v0, vs1, vs2, vd, expect,
                                                              flags)
    return text


# Min and max reductions with NaN and other values in vs1[0], with no active
# element (every element masked off, and vl 0) and with exactly one
NAN_SCALARS = [0x7D00, 0xFD55, 0x7C01, 0x7E01, 0xFF80, 0x7E00, 0x3C00, 0x8000]


def directed(rng):
    lines = []
    for op in ["REDMIN", "REDMAX"]:
        for scalar in NAN_SCALARS:
            lmul = rng.choice([1, 2])
            vl = rng.randrange(1, 8 * lmul + 1)
            one = rng.randrange(vl)
            cases = [(lmul, vl, 0, 0), (2, 16, 0, 0), (2, 1, 0, 0), (lmul, 0, 0, 0),
                     (lmul, 0, 1, 0), (lmul, vl, 0, 1 << one)]
            for lmul, vl, vm, v0 in cases:
                fixed = {"lmul": lmul, "vl": vl, "vm": vm, "v0": v0, "vs1_0": scalar}
                lines.append(make_instr(rng, op, rng.randrange(5), fixed))
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=20, help="instructions per op and mode")
    parser.add_argument("--out", default="fp16_vectors.txt")
    args = parser.parse_args()

    rng = random.Random(args.seed)
    lines = []
    for op in OPS:
        for rm in range(5):
            for _ in range(args.count):
                lines.append(make_instr(rng, op, rm))
    rng.shuffle(lines)
    lines += directed(rng)
    with open(args.out, "w") as out:
        out.write("%d\n" % len(lines))
        for line in lines:
            out.write(line + "\n")


if __name__ == "__main__":
    main()
