#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one drawn fault to a copied RTL file
# ============================================================================
"""Replaces the code of one line, keeping its indentation. Exits 1 when the
line no longer holds the drawn text."""

import sys


def main():
    path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.read().split("\n")
    code = lines[number - 1].split("//")[0]
    if code.strip() != old:
        return 1
    lines[number - 1] = code[:len(code) - len(code.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
