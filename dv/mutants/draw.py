#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for the mutant table
# ============================================================================
"""Draws lines with shuf from the given RTL files and appends faults to the
table. Rows already in the table are kept; a new draw only adds rows."""

import argparse
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Fault operators, tried in this order on a drawn line
# ----------------------------------------------------------------------------
OPERATORS = [
    ("eq-to-ne", re.compile(r"==(?!=)"), "!="),
    ("ne-to-eq", re.compile(r"!=(?!=)"), "=="),
    ("ge-to-gt", re.compile(r">=(?!=)"), ">"),
    ("and-to-or", re.compile(r" & "), " | "),
    ("or-to-and", re.compile(r" \| "), " & "),
    ("land-to-lor", re.compile(r" && "), " || "),
    ("lor-to-land", re.compile(r" \|\| "), " && "),
    ("plus-to-minus", re.compile(r"(?<=[a-z0-9_\])]) \+ (?=[a-z({])"), " - "),
    ("minus-to-plus", re.compile(r"(?<=[a-z0-9_\])]) - (?=[a-z({])"), " + "),
    ("drop-not", re.compile(r"!(?=[\w(])"), ""),
    ("drop-invert", re.compile(r"~(?=[\w(])"), ""),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("xor-to-xnor", re.compile(r" \^ "), " ~^ "),
    ("ashr-to-lshr", re.compile(r">>>"), ">>"),
]

UNITS = [
    ("ingress", r"lq_ingress"),
    ("ffe", r"lq_ffe"),
    ("coef", r"lq_coef"),
    ("decision", r"lq_(slicer|out)"),
    ("dfe", r"lq_dfe"),
    ("adapt", r"lq_adapt"),
    ("timing", r"lq_timing"),
    ("seq", r"lq_seq"),
    ("monitor", r"lq_monitor"),
    ("control", r"lq_(regs|core|reset_sync|eq_)"),
]

CONTROL_WORDS = re.compile(
    r"valid|pending|busy|los|commit|count|state|enable|_en\b|ready|err|"
    r"strobe|tag|cold|done|start|clear|window|phase|wr\b|sel|carry|reset|psel|"
    r"penable|pwrite|irq|gate|rst")

SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|"
                  r"endmodule|`|\.|\)|\(|end|begin|always|generate|genvar|"
                  r"integer|function|endfunction|case|default)")


def candidates(path):
    rows = []
    in_function = False
    in_sink = False
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            line = text.rstrip("\n")
            # Elaboration-time code holds no logic to break
            if re.match(r"^\s*function\b", line):
                in_function = True
            if re.match(r"^\s*endfunction\b", line):
                in_function = False
                continue
            # Nets kept only to quiet the unused-signal lint drive nothing
            if re.search(r"lint_off UNUSEDSIGNAL", line):
                in_sink = True
            if re.search(r"lint_on UNUSEDSIGNAL", line):
                in_sink = False
                continue
            if in_function or in_sink or not line.strip() or SKIP.match(line):
                continue
            if "for (" in line or "localparam" in line:
                continue
            code = line.split("//")[0]
            for name, pattern, new in OPERATORS:
                if pattern.search(code):
                    mutated = pattern.sub(new, code, count=1)
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind, name, code.strip(),
                                 mutated.strip()))
                    break
    return rows


def unit_of(path):
    name = path.rsplit("/", 1)[-1]
    for unit in UNITS:
        if re.match(unit[1], name):
            return unit[0]
    return name


def shuffled(items, seed):
    text = "\n".join(str(i) for i in range(len(items)))
    with tempfile.NamedTemporaryFile() as source:
        source.write((seed + "\n").encode() * 4096)
        source.flush()
        order = subprocess.run(["shuf", "--random-source=" + source.name],
                               input=text, capture_output=True, text=True,
                               check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", action="append", default=[],
                        help="PATTERN=TARGET: catching test for matching files")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    tests = [item.split("=", 1) for item in args.test]
    existing = []
    try:
        with open(args.table) as handle:
            existing = [l.rstrip("\n").split("\t") for l in handle
                        if l.strip() and not l.startswith("#")]
    except FileNotFoundError:
        pass
    taken = {(row[1], row[2]) for row in existing[1:]}
    numbers = [int(row[0][1:]) for row in existing[1:] if row[0][1:].isdigit()]
    next_id = max(numbers, default=0) + 1

    pool = [c for f in args.files for c in candidates(f)]
    pool = [c for c in pool if (c[0], str(c[1])) not in taken]
    order = shuffled(pool, args.seed)

    # Pairs of one control and one data line, taken from the units in turn
    units = []
    for row in order:
        if unit_of(row[0]) not in units:
            units.append(unit_of(row[0]))
    queues = {(u, k): [r for r in order if unit_of(r[0]) == u and r[2] == k]
              for u in units for k in ("control", "data")}
    picked = []
    turn = 0
    while len(picked) < args.count and any(queues.values()):
        unit = units[(turn // 2) % len(units)]
        kind = ("control", "data")[turn % 2]
        queue = queues[(unit, kind)] or queues[(unit, ("data", "control")[turn % 2])]
        if queue:
            picked.append(queue.pop(0))
        turn += 1

    out = open(args.table, "a")
    if not existing:
        out.write("# Deliberate test bugs: each row is a one-line fault applied "
                  "to a copy of rtl/ by dv/mutants/run.sh, never to the product.\n")
        out.write("id\tfile\tline\tclass\toperator\told\tnew\ttest\n")
    for path, number, kind, name, old, new in picked:
        target = next((t for p, t in tests if re.search(p, path)), "tb_test")
        out.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{name}\t{old}"
                  f"\t{new}\t{target}\n")
        next_id += 1
    out.close()
    return 0


if __name__ == "__main__":
    sys.exit(main())
