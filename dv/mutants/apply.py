#!/usr/bin/env python3
# ============================================================================
# apply.py : apply one drawn fault to a copied RTL file
# ============================================================================
"""Replaces the code of one line, keeping its indentation. A line that has
moved since the draw is found again by its text when exactly one line of the
file holds it, with white space folded. Exits 1 when the drawn text is gone or ambiguous."""

import sys


def main():
    path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.read().split("\n")

    def code_of(index):
        return lines[index].split("//")[0]

    # Alignment may change when a file is formatted again
    def same(index):
        return code_of(index).split() == old.split()

    if number > len(lines) or not same(number - 1):
        matches = [i for i in range(len(lines)) if same(i)]
        if len(matches) != 1:
            return 1
        number = matches[0] + 1
    code = code_of(number - 1)
    lines[number - 1] = code[:len(code) - len(code.lstrip())] + new
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
