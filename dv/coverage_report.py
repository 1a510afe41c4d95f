#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover-point figures
# =============================================================================

import argparse
import os
import re
import sys
from collections import defaultdict

BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

# Files grouped under the unit that owns them
UNIT_ALIASES = {
    "fma16": "fpu",
    "div": "mul",
    "ram": "vrf",
    "decode": "issue",
    "trap": "issue",
    "sync": "top",
    "fifo": "lsu",
}


# =============================================================================
# Coverage data
# =============================================================================

def read_points(path):
    """Returns {(file, line, column, kind): count} summed over instances."""
    points = defaultdict(int)
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            page = fields.get("page", "")
            if not page.startswith(("v_line/", "v_branch/")):
                continue
            spans = fields.get("S", fields.get("l", "0"))
            key = (fields.get("f", ""), int(fields.get("l", "0")), int(fields.get("n", "0")),
                   fields.get("o", ""), spans)
            points[key] += int(match.group(2))
    return points


def span_lines(spans):
    lines = set()
    for part in spans.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


# =============================================================================
# Exclusions
# =============================================================================

def read_waivers(path):
    """Entries 'file | source text | reason', '*' standing for every file."""
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3 or not all(fields):
                sys.exit(f"{path}:{number}: expected 'file | source text | reason'")
            waivers.append({"file": fields[0], "text": fields[1], "reason": fields[2],
                            "where": f"{path}:{number}", "hits": 0})
    return waivers


def find_line(source, text, start, where):
    found = [number for number, line in enumerate(source, 1) if number > start and text in line]
    if len(found) > 1 and start == 0:
        sys.exit(f"{where}: '{text}' matches lines {found}, add an anchor with '>>'")
    return found[0] if found else None


def waived_lines(source, waiver):
    """Lines of the source that the waiver names. 'anchor >> text' names the
    first line holding text after the line holding anchor. A waiver on a
    conditional compilation directive covers the whole region to its `endif,
    in every place it occurs."""
    text = waiver["text"]
    if text.startswith(("`ifdef", "`ifndef")):
        lines = set()
        depth = 0
        for number, line in enumerate(source, 1):
            stripped = line.strip()
            if depth == 0 and text in line:
                depth = 1
                lines.add(number)
            elif depth > 0:
                lines.add(number)
                if stripped.startswith(("`ifdef", "`ifndef")):
                    depth += 1
                elif stripped.startswith("`endif"):
                    depth -= 1
        return lines

    start = 0
    if " >> " in text:
        anchor, text = text.split(" >> ", 1)
        start = find_line(source, anchor, 0, waiver["where"])
        if start is None:
            return set()
    number = find_line(source, text, start, waiver["where"])
    return {number} if number else set()


def ends_in_return(source, line):
    """Arm whose body is a return statement. Verilator 5.052 places the
    counter of such an arm after the return, so it always reads zero."""
    here = source[line - 1] if line <= len(source) else ""
    after = source[line].strip() if line < len(source) else ""
    return "return" in here or (here.rstrip().endswith("begin") and after.startswith("return"))


# =============================================================================
# Figures
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(name):
    word = name[len("chv_"):] if name.startswith("chv_") else name
    word = word.split(".")[0].split("_")[0]
    return UNIT_ALIASES.get(word, word)


def figures(points, rtl_dir, waivers):
    rtl_dir = os.path.realpath(rtl_dir)
    by_file = defaultdict(dict)
    for (path, line, column, kind, spans), count in points.items():
        real = os.path.realpath(path)
        if os.path.dirname(real) != rtl_dir:
            continue
        by_file[os.path.basename(real)][(line, column, kind, spans)] = count

    results = {}
    for name, file_points in sorted(by_file.items()):
        with open(os.path.join(rtl_dir, name), encoding="utf-8", errors="replace") as handle:
            source = handle.read().split("\n")
        excluded = set()
        for waiver in waivers:
            if waiver["file"] in ("*", name):
                lines = waived_lines(source, waiver)
                hit = {key for key in file_points if key[0] in lines}
                waiver["hits"] += len(hit)
                excluded |= hit

        line_hits = {}
        branch_total = branch_hit = 0
        missed = []
        for key, count in file_points.items():
            if key in excluded:
                continue
            line, _, kind, spans = key
            for number in span_lines(spans) | {line}:
                line_hits[number] = line_hits.get(number, False) or count > 0
            if kind in BRANCH_KINDS:
                branch_total += 1
                branch_hit += count > 0
            if count == 0:
                missed.append((line, kind, ends_in_return(source, line)))
        results[name] = {
            "lines": len(line_hits),
            "lines_hit": sum(line_hits.values()),
            "branches": branch_total,
            "branches_hit": branch_hit,
            "missed": sorted(set(missed)),
        }
    return results


# =============================================================================
# Cover points of the testbench
# =============================================================================

def read_cover_counts(logs):
    """Sums the 'cover:' counters of every log. A counter name is every word
    up to its number, with spaces turned into underscores."""
    counts = defaultdict(int)
    for path in logs:
        with open(path, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if not text.startswith("cover:"):
                    continue
                words = []
                for token in text[len("cover:"):].split():
                    if token.isdigit():
                        counts["_".join(words)] += int(token)
                        words = []
                    else:
                        words.append(token)
    return counts


# =============================================================================
# Report
# =============================================================================

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--point", action="append", default=[])
    parser.add_argument("--missed", help="file for the list of unhit points")
    parser.add_argument("logs", nargs="*")
    args = parser.parse_args()

    waivers = read_waivers(args.waivers)
    results = figures(read_points(args.data), args.rtl, waivers)

    print(f"{'file':<24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, result in results.items():
        print(f"{name:<24} {result['lines_hit']:>6}/{result['lines']:<6} "
              f"{percent(result['lines_hit'], result['lines']):>7.1f} "
              f"{result['branches_hit']:>6}/{result['branches']:<6} "
              f"{percent(result['branches_hit'], result['branches']):>8.1f}")
        total = units[unit_of(name)]
        total[0] += result["lines_hit"]
        total[1] += result["lines"]
        total[2] += result["branches_hit"]
        total[3] += result["branches"]

    print()
    print(f"{'unit':<24} {'lines':>13} {'line %':>7} {'branches':>13} {'branch %':>8}")
    for unit, total in sorted(units.items()):
        print(f"{unit:<24} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>7.1f} "
              f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>8.1f}")

    lines_hit = sum(result["lines_hit"] for result in results.values())
    lines = sum(result["lines"] for result in results.values())
    branches_hit = sum(result["branches_hit"] for result in results.values())
    branches = sum(result["branches"] for result in results.values())
    line_percent = percent(lines_hit, lines)
    branch_percent = percent(branches_hit, branches)
    print(f"{'total':<24} {lines_hit:>6}/{lines:<6} {line_percent:>7.1f} "
          f"{branches_hit:>6}/{branches:<6} {branch_percent:>8.1f}")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            for name, result in results.items():
                for line, kind, returns in result["missed"]:
                    remark = " (ends in return, never counted)" if returns else ""
                    handle.write(f"{name}:{line}: {kind}{remark}\n")

    returns = sum(1 for result in results.values() for point in result["missed"] if point[2])
    print(f"{returns} unhit points are arms ending in return, which Verilator never counts")

    print()
    for waiver in waivers:
        if waiver["hits"] == 0:
            print(f"warning: {waiver['where']}: exclusion matches no coverage point")

    failed = False
    counts = read_cover_counts(args.logs)
    for name in sorted(counts):
        print(f"cover: {name.replace('_', ' ')} {counts[name]}")
    for name in args.point:
        if counts.get(name, 0) == 0:
            print(f"cover point never hit: {name.replace('_', ' ')}")
            failed = True

    print()
    if line_percent < args.goal or branch_percent < args.goal:
        failed = True
    verdict = "FAIL" if failed else "PASS"
    print(f"{verdict} coverage (lines {line_percent:.1f} %, branches {branch_percent:.1f} %, "
          f"goal {args.goal:.0f} %)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
