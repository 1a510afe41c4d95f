#!/usr/bin/env python3
# =============================================================================
# coverage_verdict.py : coverage verdict from the lcov and Verilator reports
# =============================================================================

import argparse
import re
import sys

SUMMARY_LINE = re.compile(r"^\s*(lines|branches)\.+:\s+([0-9.]+)%\s+\((\d+) of (\d+)")
HIER_RATE = re.compile(r"^\s*covergroup\s*:\s*[0-9.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
GROUP_PREFIX = "__vlAnonCG_"


# =============================================================================
# Line and branch summary of lcov
# =============================================================================

def read_summary(path):
    figures = {}
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = SUMMARY_LINE.match(text)
            if match:
                figures[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    return figures


# =============================================================================
# Cover bins from the hierarchy report of verilator_coverage
# =============================================================================

def read_bins(path):
    """Returns {name: hit} for every bin, a bin being a name of the report
    that has no name below it."""
    rates = {}
    name = None
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            if text.startswith("Design Unit"):
                break
            match = HIER_RATE.match(text)
            if match and name is not None:
                rates[name] = (int(match.group(1)), int(match.group(2)))
                name = None
            elif text.startswith("  ") and not text.startswith("    ") and text.strip():
                name = text.strip()
    bins = {}
    for key, (hit, total) in rates.items():
        if any(other.startswith(key + ".") for other in rates):
            continue
        bins[key.replace(GROUP_PREFIX, "")] = hit == total and total > 0
    return bins


# =============================================================================
# Verdict
# =============================================================================

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description="Coverage verdict from lcov's summary and the cover-bin report.")
    parser.add_argument("--summary", required=True, help="output of lcov --summary")
    parser.add_argument("--bins", required=True, help="output of verilator_coverage --report hier on covergroups")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of missed bins")
    args = parser.parse_args()

    failed = False
    try:
        figures = read_summary(args.summary)
        bins = read_bins(args.bins)
    except OSError as error:
        print(f"FAIL coverage (cannot read a report: {error})")
        return 1
    for kind in ("lines", "branches"):
        if kind not in figures or figures[kind][1] == 0:
            print(f"no {kind} figure in {args.summary}")
            failed = True
    if not bins:
        print(f"no cover bins in {args.bins}")
        failed = True

    missed = sorted(name for name, hit in bins.items() if not hit)
    for name in missed:
        print(f"cover bin never hit: {name}")
    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as handle:
            handle.writelines(f"{name}\n" for name in missed)
    print(f"cover bins: {len(bins) - len(missed)} of {len(bins)} hit")
    failed = failed or bool(missed)

    text = []
    for kind in ("lines", "branches"):
        if kind in figures:
            value = percent(*figures[kind])
            text.append(f"{kind} {value:.1f} % ({figures[kind][0]} of {figures[kind][1]})")
            failed = failed or value < args.goal
    verdict = "FAIL" if failed else "PASS"
    print(f"{verdict} coverage ({', '.join(text) or 'no figures'}, goal {args.goal:.0f} %)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
