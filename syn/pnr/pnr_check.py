#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass criteria of one routed layout
# ============================================================================

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


def read_signoff(path):
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if not fields:
            continue
        if len(fields) != 3:
            raise ValueError(f"{path.name}:{number}: cannot parse '{line}'")
        name, corner, value = fields
        try:
            figures[(name, corner)] = float(value)
        except ValueError:
            raise ValueError(f"{path.name}:{number}: '{value}' is not a number") from None
    return figures


def count_violations(path):
    return sum(1 for line in path.read_text().splitlines()
               if re.match(r"\s*violation type:", line))


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_check.py NAME REPORTS_DIR", file=sys.stderr)
        return 2
    name, reports = sys.argv[1], Path(sys.argv[2])
    failures = []

    # Timing, routing and size from the final report
    try:
        figures = read_signoff(reports / "6_signoff.rpt")
    except (OSError, ValueError) as error:
        print(f"FAIL layout {name}: {error}")
        return 1
    wanted = [(check, corner) for corner in CORNERS for check in CHECKS]
    wanted += [("unrouted", "all"), ("cells", "all"), ("area", "all")]
    missing = [f"{check} {corner}" for check, corner in wanted if (check, corner) not in figures]
    if missing:
        print(f"FAIL layout {name}: no figure for {', '.join(missing)}")
        return 1
    for corner in CORNERS:
        for check in CHECKS:
            if figures[(check, corner)] < 0:
                failures.append(f"{check} slack {figures[(check, corner)]:.1f} ps at {corner}")
    if figures[("unrouted", "all")] != 0:
        failures.append(f"{figures[('unrouted', 'all')]:.0f} unrouted nets")

    # Router violations
    try:
        violations = count_violations(reports / "5_route_drc.rpt")
    except OSError as error:
        print(f"FAIL layout {name}: {error}")
        return 1
    if violations:
        failures.append(f"{violations} router DRC violations")

    summary = (f"cells {figures[('cells', 'all')]:.0f}, area {figures[('area', 'all')]:.1f} um2, "
               + ", ".join(f"{check} {corner} {figures[(check, corner)]:.1f} ps"
                           for corner in CORNERS for check in CHECKS)
               + f", DRC {violations}, unrouted {figures[('unrouted', 'all')]:.0f}")
    if failures:
        print(f"FAIL layout {name}: {'; '.join(failures)} ({summary})")
        return 1
    print(f"PASS layout {name}: {summary}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
