#!/usr/bin/env python3
# ============================================================================
# coverage_summary.py : line and branch coverage of the RTL from lcov data
# ============================================================================
"""Reads the lcov file written by verilator_coverage, keeps the RTL files
(rtl/*.v, not the bound checkers), drops the lines listed in the exclusion
table, and prints line and branch coverage against the limit. Exits 1 below
the limit, or when the data is missing or unreadable."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path


def read_exclusions(path):
    excluded = set()
    for number, text in enumerate(Path(path).read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not fields[2].strip():
            raise ValueError(f"{path}:{number}: want file, line and reason")
        excluded.add((fields[0], int(fields[1])))
    return excluded


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("info")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--report", help="write the missed lines and branches here")
    args = parser.parse_args()

    excluded = read_exclusions(args.exclude)
    lines = defaultdict(int)
    branches = defaultdict(int)
    source = None
    for text in Path(args.info).read_text().splitlines():
        if text.startswith("SF:"):
            path = text[3:]
            match = re.search(r"(rtl/[^/]+\.v)$", path)
            source = match.group(1) if match else None
        elif source and text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            if (source, int(number)) not in excluded:
                lines[(source, int(number))] += int(hits)
        elif source and text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            if (source, int(number)) not in excluded:
                count = 0 if hits == "-" else int(hits)
                branches[(source, int(number), block, branch)] += count

    if not lines:
        print("FAIL coverage: no RTL lines in " + args.info)
        return 1

    status = 0
    for name, points in (("line", lines), ("branch", branches)):
        hit = sum(1 for hits in points.values() if hits > 0)
        total = len(points)
        percent = 100.0 * hit / total if total else 0.0
        verdict = "PASS" if total and percent >= args.limit else "FAIL"
        status |= verdict == "FAIL"
        print(f"{verdict} coverage {name} {percent:.1f} % ({hit} of {total}, "
              f"limit {args.limit:.0f} %)")

    if args.report:
        with open(args.report, "w") as report:
            for key, hits in sorted(lines.items()):
                if hits == 0:
                    report.write(f"line {key[0]}:{key[1]}\n")
            for key, hits in sorted(branches.items()):
                if hits == 0:
                    report.write(f"branch {key[0]}:{key[1]} {key[3]}\n")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
