#!/usr/bin/env python3
# =============================================================================
# chv_spike.py : commit-by-commit comparison against the reference simulator
# =============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))

# =============================================================================
# Settings
# =============================================================================

ISA          = "rv32im_zicsr_zve32x_zvl128b"
CODE_SIZE    = 0x8000
MEMORY_SIZE  = 0x10000
CODE_OFFSET  = 0x80000000
MEMORY_MAP   = "-m0x8000:0x8000,0x80000000:0x9000"
ECALL        = 0x00000073
HINT_MASK    = 0x000fffff
HINT_LOW     = 0x00002013
MAX_COMMITS  = 20000000
CSR_NAMES    = {"vstart": "vstart", "vl": "vl", "vtype": "vtype", "vxrm": "vxrm", "vxsat": "vxsat"}
TOOL_PREFIX  = os.environ.get("RISCV_PREFIX", "riscv64-unknown-elf-")


class SetupError(Exception):
    pass


class Commit:
    def __init__(self, pc, instr):
        self.pc = pc
        self.instr = instr
        self.xregs = {}
        self.vregs = {}
        self.mem = {}
        self.csrs = {}

    def where(self):
        return "pc 0x%08x instr 0x%08x" % (self.pc, self.instr)


# =============================================================================
# Image and program file
# =============================================================================

def read_image(path):
    memory = bytearray(MEMORY_SIZE)
    addr = 0
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("@"):
                addr = int(line[1:], 16)
                continue
            for token in line.split():
                memory[addr % MEMORY_SIZE] = int(token, 16)
                addr += 1
    return memory


def run_tool(command):
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        raise SetupError("cannot run %s: %s" % (command[0], error))
    if result.returncode != 0:
        raise SetupError("%s failed:\n%s" % (" ".join(command), result.stderr))


def build_elf(memory, work):
    os.makedirs(work, exist_ok=True)
    code_bin = os.path.join(work, "code.bin")
    data_bin = os.path.join(work, "data.bin")
    with open(code_bin, "wb") as handle:
        handle.write(memory[:CODE_SIZE])
    with open(data_bin, "wb") as handle:
        handle.write(memory[CODE_SIZE:])

    objects = []
    for name, section in ((code_bin, ".code"), (data_bin, ".data")):
        obj = name[:-4] + ".o"
        command = [TOOL_PREFIX + "objcopy", "-I", "binary", "-O", "elf32-littleriscv", "-B", "riscv"]
        if section != ".data":
            command += ["--rename-section", ".data=%s,alloc,load,contents,code" % section]
        run_tool(command + [name, obj])
        objects.append(obj)

    boot = os.path.join(work, "boot.o")
    run_tool([TOOL_PREFIX + "gcc", "-march=rv32im_zicsr", "-mabi=ilp32", "-c",
              os.path.join(HERE, "chv_spike_boot.S"), "-o", boot])
    elf = os.path.join(work, "program.elf")
    run_tool([TOOL_PREFIX + "ld", "-m", "elf32lriscv", "--no-warn-rwx-segments", "-T",
              os.path.join(HERE, "chv_spike.ld"), boot] + objects + ["-o", elf])
    return elf


# =============================================================================
# Reference simulator log
# =============================================================================

SPIKE_LINE = re.compile(r"core\s+\d+:\s+\d+\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")
VECTOR_CONFIG = re.compile(r"^(e\d+|mf?\d+|l\d+)$")


def relocate(value):
    if CODE_OFFSET <= value < CODE_OFFSET + CODE_SIZE:
        return value - CODE_OFFSET
    return value


def parse_spike_line(match):
    commit = Commit(relocate(int(match.group(1), 16)), int(match.group(2), 16))
    tokens = match.group(3).split()
    k = 0
    while k < len(tokens):
        token = tokens[k]
        if token == "mem":
            addr = int(tokens[k + 1], 16)
            if k + 2 < len(tokens) and tokens[k + 2].startswith("0x"):
                text = tokens[k + 2][2:]
                for byte in range(len(text) // 2):
                    commit.mem[addr + byte] = int(text[len(text) - 2 * byte - 2:len(text) - 2 * byte], 16)
                k += 3
            else:
                k += 2
        elif re.match(r"^x\d+$", token):
            number = int(token[1:])
            if number != 0:
                commit.xregs[number] = int(tokens[k + 1], 16)
            k += 2
        elif re.match(r"^v\d+$", token):
            commit.vregs[int(token[1:])] = int(tokens[k + 1], 16)
            k += 2
        elif re.match(r"^c\d+_\w+$", token):
            name = token.split("_", 1)[1]
            if name in CSR_NAMES:
                commit.csrs[CSR_NAMES[name]] = int(tokens[k + 1], 16)
            k += 2
        elif VECTOR_CONFIG.match(token):
            k += 1
        else:
            k += 2
    return commit


# The testbench core treats slti x0, x0, N as its own no-op and logs nothing
def is_hint(instr):
    return (instr & HINT_MASK) == HINT_LOW and (instr >> 20) != 0


def spike_command():
    spike = os.environ.get("SPIKE", "spike")
    if shutil.which(spike) is None:
        raise SetupError("reference simulator '%s' not found" % spike)
    return spike


TRACE_LINE = re.compile(r"core\s+\d+:\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)\s+(.*)")


# The instruction trace runs alongside the commit log because trapping
# instructions, the final ecall included, leave no commit line.
#
# The instruction limit is far above the program length because every trap
# uses up a whole scheduling slice of the limit (5000 instructions) there.
def run_spike(elf, work):
    command = [spike_command(), "-l", "--log-commits", "--isa=" + ISA, MEMORY_MAP,
               "--instructions=%d" % MAX_COMMITS, elf]
    raw_path = os.path.join(work, "spike.log")
    commits = []
    disassembly = {}
    started = False
    finished = False
    process = subprocess.Popen(command, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    with open(raw_path, "w") as raw:
        for line in process.stderr:
            raw.write(line)
            trace = TRACE_LINE.match(line)
            if trace:
                pc = relocate(int(trace.group(1), 16))
                disassembly[pc] = trace.group(3).strip()
                if started and pc < CODE_SIZE and int(trace.group(2), 16) == ECALL:
                    finished = True
                    break
                continue
            match = SPIKE_LINE.match(line)
            if not match:
                continue
            commit = parse_spike_line(match)
            started = started or commit.pc == 0
            if started and not is_hint(commit.instr):
                commits.append(commit)
    process.kill()
    process.wait()
    if not started:
        raise SetupError("reference simulator never reached the program, see %s" % raw_path)
    if not finished:
        raise SetupError("reference simulator stopped before ecall after %d commits, see %s"
                         % (len(commits), raw_path))
    return commits, disassembly


# =============================================================================
# Testbench log
# =============================================================================

def read_commits(path):
    commits = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) < 2:
                continue
            commit = Commit(int(fields[0], 16), int(fields[1], 16))
            if commit.instr == ECALL:
                break
            for field in fields[2:]:
                name, value = field.split("=")
                if name[0] == "x":
                    if int(name[1:]) != 0:
                        commit.xregs[int(name[1:])] = int(value, 16)
                elif name[0] == "v" and name[1:].isdigit():
                    commit.vregs[int(name[1:])] = int(value, 16)
                elif name[0] == "m":
                    commit.mem[int(name[1:], 16)] = int(value, 16)
                elif name in CSR_NAMES.values():
                    commit.csrs[name] = int(value, 16)
            commits.append(commit)
    return commits


# =============================================================================
# Comparison
# =============================================================================

class State:
    def __init__(self, memory):
        self.xregs = {}
        self.vregs = {}
        self.mem = bytearray(memory)

    def apply(self, commit):
        self.xregs.update(commit.xregs)
        self.vregs.update(commit.vregs)
        for addr, value in commit.mem.items():
            self.mem[addr % MEMORY_SIZE] = value


def hex_of(value, digits):
    return "unknown" if value is None else "0x%0*x" % (digits, value)


# A write named by one side only is checked against the other side's register
# or memory contents, which then must be unchanged. An x value may also be a
# code address, which differs by the code relocation.
def compare_commit(index, expected, got, ref_state, dut_state):
    if (expected.pc, expected.instr) != (got.pc, got.instr):
        return "commit %d: expected %s, got %s" % (index, expected.where(), got.where())

    ref_state.apply(expected)
    dut_state.apply(got)
    problems = []
    for number in sorted(set(expected.xregs) | set(got.xregs)):
        want = ref_state.xregs.get(number, 0)
        have = dut_state.xregs.get(number, 0)
        if want != have and relocate(want) != have:
            problems.append("x%d expected %s got %s" % (number, hex_of(want, 8), hex_of(have, 8)))
    for number in sorted(set(expected.vregs) | set(got.vregs)):
        want = ref_state.vregs.get(number)
        have = dut_state.vregs.get(number)
        if want is not None and have is not None and want != have:
            problems.append("v%d expected %s got %s" % (number, hex_of(want, 32), hex_of(have, 32)))
    for addr in sorted(set(expected.mem) | set(got.mem)):
        want = ref_state.mem[addr % MEMORY_SIZE]
        have = dut_state.mem[addr % MEMORY_SIZE]
        if want != have:
            problems.append("mem 0x%08x expected 0x%02x got 0x%02x" % (addr, want, have))
    for name in sorted(set(expected.csrs) & set(got.csrs)):
        if expected.csrs[name] != got.csrs[name]:
            problems.append("%s expected 0x%x got 0x%x" % (name, expected.csrs[name], got.csrs[name]))
    if problems:
        return "commit %d: %s: %s" % (index, got.where(), "; ".join(problems))
    return None


def compare(memory, reference, testbench):
    ref_state = State(memory)
    dut_state = State(memory)
    for index, (expected, got) in enumerate(zip(reference, testbench)):
        problem = compare_commit(index, expected, got, ref_state, dut_state)
        if problem:
            return problem, got.pc
    if len(reference) != len(testbench):
        index = min(len(reference), len(testbench))
        extra = reference[index] if len(reference) > index else testbench[index]
        side = "testbench log ends" if len(reference) > index else "reference ends"
        return "commit %d: %s, other side continues with %s" % (index, side, extra.where()), extra.pc
    return None, None


# =============================================================================
# Main
# =============================================================================

def main():
    parser = argparse.ArgumentParser(description="Compare a testbench commit log with the reference simulator.")
    parser.add_argument("image", help="start image of the run (objcopy verilog format)")
    parser.add_argument("commits", nargs="?", help="testbench commit log; without it only the reference log is written")
    parser.add_argument("--work", default="build/spike/work", help="folder for the program file and logs")
    args = parser.parse_args()

    try:
        memory = read_image(args.image)
        elf = build_elf(memory, args.work)
        reference, disassembly = run_spike(elf, args.work)
    except (SetupError, OSError) as error:
        print("ERROR %s" % error)
        return 2

    with open(os.path.join(args.work, "reference.log"), "w") as handle:
        for commit in reference:
            fields = ["x%d=%08x" % item for item in sorted(commit.xregs.items())]
            fields += ["v%d=%032x" % item for item in sorted(commit.vregs.items())]
            fields += ["m%08x=%02x" % item for item in sorted(commit.mem.items())]
            fields += ["%s=%x" % item for item in sorted(commit.csrs.items())]
            handle.write("%08x %08x %s\n" % (commit.pc, commit.instr, " ".join(fields)))

    if args.commits is None:
        print("%d reference commits" % len(reference))
        return 0

    try:
        testbench = read_commits(args.commits)
    except (OSError, ValueError) as error:
        print("ERROR cannot read %s: %s" % (args.commits, error))
        return 2
    problem, pc = compare(memory, reference, testbench)
    if problem:
        print("MISMATCH %s (%s)" % (problem, disassembly.get(pc, "not executed by the reference")))
        return 1
    print("%d commits match" % len(reference))
    return 0


if __name__ == "__main__":
    sys.exit(main())
