#!/usr/bin/env python3
# =============================================================================
# draw.py : draws mutant lines and faults per unit
# =============================================================================

import hashlib
import os
import re
import subprocess
import sys

TABLE = "mutants/mutants.tsv"
SCRATCH = "build/mutants"

# =============================================================================
# Units, shares and default tests
# =============================================================================

UNITS = {
    "decode": (["rtl/chv_decode.sv", "rtl/chv_decode_table.sv", "rtl/chv_decode_rows.sv",
                "rtl/chv_decode_pkg.sv"], 3, 2, "test-top-illegal_random_state"),
    "issue":  (["rtl/chv_issue.sv", "rtl/chv_issue_accept.sv", "rtl/chv_issue_csr.sv", "rtl/chv_issue_rq.sv"], 4, 2,
               "test-top-add_basic_random_state"),
    "seq":    (["rtl/chv_sequencer.sv", "rtl/chv_seq_work.sv", "rtl/chv_seq_halt.sv", "rtl/chv_seq_limits.sv"], 4, 2, "test-unit-seq"),
    "vrf":    (["rtl/chv_vrf.sv", "rtl/chv_vrf_bank.sv", "rtl/chv_ram_2r1w.sv"], 2, 1, "test-unit-vrf"),
    "lsu":    (["rtl/chv_lsu.sv", "rtl/chv_lsu_addr.sv", "rtl/chv_lsu_data.sv", "rtl/chv_lsu_write.sv",
               "rtl/chv_lsu_check.sv", "rtl/chv_lsu_queue.sv", "rtl/chv_lsu_elem.sv",
               "rtl/chv_lsu_word_check.sv"], 4, 2, "test-unit-lsu"),
    "alu":    (["rtl/chv_alu.sv", "rtl/chv_alu_pkg.sv", "rtl/chv_alu_slice.sv", "rtl/chv_alu_shift.sv",
               "rtl/chv_alu_red.sv", "rtl/chv_alu_exec.sv", "rtl/chv_write_queue.sv",
               "rtl/chv_unit_events.sv", "rtl/chv_unit_prefix.sv", "rtl/chv_unit_halt.sv"], 4, 2,
               "test-unit-alu"),
    "mul":    (["rtl/chv_mul.sv", "rtl/chv_mul_pkg.sv", "rtl/chv_mul_slice.sv", "rtl/chv_mul_acc.sv",
               "rtl/chv_mul_round.sv", "rtl/chv_mul_beat.sv", "rtl/chv_mul_queue.sv", "rtl/chv_div.sv"], 3, 1,
               "test-unit-mul"),
    "fpu":    (["rtl/chv_fpu.sv", "rtl/chv_fpu_pkg.sv", "rtl/chv_fpu_cmp.sv", "rtl/chv_fpu_cvt.sv",
               "rtl/chv_fpu_red.sv", "rtl/chv_fma16.sv", "rtl/chv_fpu_opnd.sv", "rtl/chv_fpu_out.sv",
               "rtl/chv_fpu_wb.sv"], 3, 1,
               "test-unit-fpu"),
    "perm":   (["rtl/chv_permute.sv", "rtl/chv_permute_pkg.sv", "rtl/chv_permute_exec.sv",
               "rtl/chv_permute_decode.sv", "rtl/chv_trap_ctrl.sv"], 3, 2, "test-unit-perm"),
}

# =============================================================================
# Operators, first applicable one wins
# =============================================================================

OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=", "<"),
    (r">=", ">"),
    (r"(?<![<=])<(?![<=])", "<="),
    (r"(?<![>=\-])>(?![>=])", ">="),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
    (r"(?<![+'])\+(?![+:])", "-"),
    (r"(?<![-'])-(?![-:>])", "+"),
    (r"(?<!&)&(?!&)", "|"),
    (r"(?<!\|)\|(?!\|)", "&"),
    (r"1'b0", "1'b1"),
    (r"1'b1", "1'b0"),
    (r"'0\b", "'1"),
    (r"'1\b", "'0"),
]

CONTROL_WORDS = {
    "valid", "ready", "vld", "rdy", "state", "ptr", "head", "tail", "count", "cnt", "full",
    "empty", "hazard", "stall", "busy", "grant", "gnt", "req", "ack", "kill", "flush", "done",
    "pending", "wait", "push", "pop", "en", "we", "rst", "credit", "commit", "alloc", "fire",
    "hold", "free", "limit",
}

DECLARATION = re.compile(
    r"^\s*(module|package|import|input|output|inout|parameter|localparam|logic|wire|reg|bit|int|"
    r"typedef|genvar|function|task)\b")
USER_DECLARATION = re.compile(r"^\s*[\w:]+\s+(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*[;,]\s*$")
ASSIGNMENT = re.compile(r"^\s*([\w':]+(\s*,\s*[\w':]+)*\s*:(?!:)\s*)?(assign\s+)?\w[\w.:\s]*?(<=|=)(?!=)")


def expression_start(text):
    """Column where the mutable expression of a statement begins."""
    match = ASSIGNMENT.match(masked(text))
    return match.end() if match else 0


def masked(text):
    """The line with brackets, strings and comment blanked out."""
    text = re.sub(r"//.*", lambda m: " " * len(m.group()), text)
    text = re.sub(r'"[^"]*"', lambda m: " " * len(m.group()), text)
    out, depth = [], 0
    for char in text:
        depth += char == "["
        out.append(" " if depth else char)
        depth -= char == "]" and depth > 0
    return "".join(out)


def mutate(text):
    """First applicable operator at its leftmost place, or None."""
    start = expression_start(text)
    body = masked(text)
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(body, start)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def squeezed(text):
    return " ".join(text.split())


def control(text):
    words = set()
    for name in re.findall(r"[A-Za-z_]\w*", masked(text)):
        words.update(name.lower().split("_"))
    return bool(words & CONTROL_WORDS)

# =============================================================================
# Candidate lines
# =============================================================================


def candidates(path):
    rows, skip, in_declaration = [], 0, False
    with open(path) as source:
        for number, text in enumerate(source, 1):
            text = text.rstrip("\n")
            code = masked(text).strip()
            if re.match(r"`ifndef\s+SYNTHESIS", text.strip()) or (skip and text.strip().startswith("`if")):
                skip += 1
            elif skip and text.strip().startswith("`endif"):
                skip -= 1
            if skip or not code or code.startswith(("`", "for ", "for(")):
                continue
            if in_declaration or DECLARATION.match(text) or USER_DECLARATION.match(code):
                in_declaration = not code.endswith(";")
                continue
            new = mutate(text)
            if new is not None:
                rows.append((path, number, "control" if control(text) else "datapath", text, new))
    return rows

# =============================================================================
# Draw
# =============================================================================


def random_source(unit):
    """Fixed byte stream for shuf, so a draw can be repeated."""
    os.makedirs(SCRATCH, exist_ok=True)
    path = os.path.join(SCRATCH, f"random-{unit}")
    with open(path, "wb") as stream:
        for block in range(1 << 14):
            stream.write(hashlib.sha256(f"chv-mutants-{unit}-{block}".encode()).digest())
    return path


def shuffled(items, unit):
    keys = "\n".join(f"{path}:{number}" for path, number, *_ in items)
    order = subprocess.run(["shuf", f"--random-source={random_source(unit)}"], input=keys + "\n",
                           capture_output=True, text=True, check=True).stdout.split()
    by_key = {f"{row[0]}:{row[1]}": row for row in items}
    return [by_key[key] for key in order]


def main(units):
    with open(TABLE) as table:
        rows = [line.rstrip("\n").split("\t") for line in table if line.strip() and not line.startswith("#")]
    header, rows = rows[0], rows[1:]
    taken = {(row[2], row[3]) for row in rows} | {(row[2], squeezed(row[5])) for row in rows}
    next_id = max([int(row[0]) for row in rows] + [0]) + 1

    added = []
    for unit in units:
        files, share, control_share, test = UNITS[unit]
        have = [row for row in rows if row[1] == unit]
        pool = [row for path in files for row in candidates(path)
                if (row[0], str(row[1])) not in taken and (row[0], squeezed(row[3])) not in taken]
        for kind, count in (("control", control_share), ("datapath", share - control_share)):
            count -= sum(row[4] == kind for row in have)
            for path, number, klass, old, new in shuffled([r for r in pool if r[2] == kind], unit)[:max(count, 0)]:
                added.append([str(next_id), unit, path, str(number), klass, old.strip(), new.strip(), test, ""])
                next_id += 1

    with open(TABLE, "a") as table:
        for row in added:
            table.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {TABLE}")


if __name__ == "__main__":
    main(sys.argv[1:] or list(UNITS))
