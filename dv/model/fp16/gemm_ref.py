#!/usr/bin/env python3
# =============================================================================
# gemm_ref.py : FP16 GEMM layer reference from SoftFloat
# =============================================================================

import argparse
import subprocess
import sys

import softfloatpy as sf

MEMORY_SIZE = 0x10000
TOOL_PREFIX = "riscv64-unknown-elf-"

# =============================================================================
# Layers
# =============================================================================

# Matrix shapes as rows and columns of halves, stored row-major. The forward
# layer is Y = X W + b over a batch of 32, and the backward layer is the
# feature-major input gradient dX^T = W dY^T.
LAYERS = {
    "fwd": {
        "steps":  24,
        "rows":   32,
        "cols":   32,
        "left":   ("inputs", 32, 24),
        "right":  ("weights", 24, 32),
        "bias":   ("bias", 1, 32),
        "result": "outputs",
    },
    "bwd": {
        "steps":  32,
        "rows":   24,
        "cols":   32,
        "left":   ("weights", 24, 32),
        "right":  ("gradients", 32, 32),
        "bias":   None,
        "result": "results",
    },
}


# =============================================================================
# Program and image files
# =============================================================================

def read_program(path):
    """Start image in the Verilog hex format of objcopy."""
    memory = bytearray(MEMORY_SIZE)
    addr = 0
    with open(path, encoding="ascii") as handle:
        for line in handle:
            for token in line.split():
                if token.startswith("@"):
                    addr = int(token[1:], 16)
                else:
                    memory[addr % MEMORY_SIZE] = int(token, 16)
                    addr += 1
    return memory


def read_final(path):
    """Final memory written by the testbench, one 32-bit word per line."""
    memory = bytearray(MEMORY_SIZE)
    with open(path, encoding="ascii") as handle:
        words = [line.strip() for line in handle if line.strip()]
    if len(words) != MEMORY_SIZE // 4:
        sys.exit(f"ERROR {path}: {len(words)} words, expected {MEMORY_SIZE // 4}")
    for index, text in enumerate(words):
        memory[4 * index:4 * index + 4] = int(text, 16).to_bytes(4, "little")
    return memory


def read_symbols(elf):
    try:
        result = subprocess.run([TOOL_PREFIX + "nm", elf], capture_output=True, text=True, check=True)
    except (OSError, subprocess.CalledProcessError) as error:
        sys.exit(f"ERROR cannot read the symbols of {elf}: {error}")
    symbols = {}
    for line in result.stdout.splitlines():
        fields = line.split()
        if len(fields) == 3:
            symbols[fields[2]] = int(fields[0], 16)
    return symbols


def half_at(memory, addr):
    return int.from_bytes(memory[addr:addr + 2], "little")


def matrix(memory, base, rows, cols):
    return [[half_at(memory, base + 2 * (row * cols + col)) for col in range(cols)] for row in range(rows)]


# =============================================================================
# Arithmetic
# =============================================================================

def f16(bits):
    return sf.Float16.from_bytes(bits.to_bytes(2, "big"))


def bits_of(value):
    return int.from_bytes(value.to_bytes(), "big")


def layer(spec, left, right, bias):
    """Every output is one accumulator walked in step order, each step a fused
    multiply-add with one rounding. Without a bias the first step is a plain
    multiply, as the kernel's vfmul.vf."""
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_exception_flags(0)
    result = []
    for row in range(spec["rows"]):
        values = []
        for col in range(spec["cols"]):
            if bias is not None:
                acc = f16(bias[0][col])
                first = 0
            else:
                acc = sf.f16_mul(f16(right[0][col]), f16(left[row][0]))
                first = 1
            for step in range(first, spec["steps"]):
                acc = sf.f16_mul_add(f16(left[row][step]), f16(right[step][col]), acc)
            values.append(bits_of(acc))
        result.append(values)
    return result, sf.get_exception_flags()


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Check an FP16 GEMM kernel's outputs against SoftFloat.")
    parser.add_argument("layer", choices=sorted(LAYERS))
    parser.add_argument("elf", help="kernel program, for its data symbols")
    parser.add_argument("program", help="start image in Verilog hex")
    parser.add_argument("image", help="final memory of the run (+IMAGE_OUT)")
    parser.add_argument("--show", type=int, default=8, help="mismatches to print")
    args = parser.parse_args()

    spec = LAYERS[args.layer]
    symbols = read_symbols(args.elf)
    needed = [spec["left"][0], spec["right"][0], spec["result"], "status"]
    if spec["bias"]:
        needed.append(spec["bias"][0])
    missing = [name for name in needed if name not in symbols]
    if missing:
        sys.exit(f"ERROR {args.elf} has no symbol {', '.join(missing)}")

    try:
        start = read_program(args.program)
        final = read_final(args.image)
    except (OSError, ValueError) as error:
        sys.exit(f"ERROR {error}")

    left = matrix(start, symbols[spec["left"][0]], spec["left"][1], spec["left"][2])
    right = matrix(start, symbols[spec["right"][0]], spec["right"][1], spec["right"][2])
    bias = matrix(start, symbols[spec["bias"][0]], 1, spec["bias"][2]) if spec["bias"] else None
    expected, flags = layer(spec, left, right, bias)

    base = symbols[spec["result"]]
    mismatches = 0
    for row in range(spec["rows"]):
        for col in range(spec["cols"]):
            got = half_at(final, base + 2 * (row * spec["cols"] + col))
            want = expected[row][col]
            if got != want:
                mismatches += 1
                if mismatches <= args.show:
                    print(f"MISMATCH {args.layer} output [{row}][{col}] expected 0x{want:04x} got 0x{got:04x}")

    status = int.from_bytes(final[symbols["status"]:symbols["status"] + 4], "little")
    if status != flags:
        print(f"MISMATCH {args.layer} fflags after the kernel expected 0x{flags:02x} got 0x{status:02x}")
        mismatches += 1

    outputs = spec["rows"] * spec["cols"]
    if mismatches:
        print(f"FAIL gemm reference {args.layer}: {mismatches} mismatches in {outputs} outputs and fflags")
        return 1
    print(f"PASS gemm reference {args.layer}: {outputs} outputs and fflags 0x{flags:02x} match")
    return 0


if __name__ == "__main__":
    sys.exit(main())
