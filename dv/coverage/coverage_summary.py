#!/usr/bin/env python3
# ============================================================================
# coverage_summary.py : code coverage and cover points against their limits
# ============================================================================
"""Line and branch coverage of the RTL files from the lcov data of each
variant and of both merged, and the cover points from the coverage data of
every test. Exits 1 below the limit, when a cover point is missed or its
named test does not reach it, or when the data, a table or a source file
cannot be read."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def function_lines(text, name):
    lines = text.splitlines()
    header = re.compile(r"^\s*function\b.*\b" + re.escape(name) + r"\s*;")
    for start, line in enumerate(lines):
        if header.search(line):
            for end in range(start, len(lines)):
                if re.match(r"^\s*endfunction\b", lines[end]):
                    return set(range(start + 1, end + 2))
    return set()


def text_lines(text, wanted):
    return {number for number, line in enumerate(text.splitlines(), start=1)
            if line.strip() == wanted}


# Each row names a file, the variant it holds for (both or one of the
# variants, whose name is part of its configurations' names), a scope and a
# reason. The scope is a constant function ("function NAME"),
# one source line given by its text ("line TEXT"), or one arm of the
# branches on such a line ("branch ARM TEXT"), so a row follows its line
# when the file changes.
class Exclusions:
    def __init__(self, path, root, variants):
        self.rows = []
        for number, row in enumerate(Path(path).read_text().splitlines(), start=1):
            if not row.strip() or row.startswith("#"):
                continue
            fields = row.split("\t")
            if len(fields) != 4 or not fields[3].strip():
                raise ValueError(f"{path}:{number}: want file, variant, scope and reason")
            source, variant, scope, _ = fields
            if variant != "both" and variant not in variants:
                raise ValueError(f"{path}:{number}: unknown variant '{variant}'")
            text = (root / source).read_text()
            kind, _, argument = scope.partition(" ")
            arm = None
            if kind == "function":
                found = function_lines(text, argument.strip())
            elif kind in ("line", "branch"):
                if kind == "branch":
                    arm, _, argument = argument.partition(" ")
                found = text_lines(text, argument.strip())
                if len(found) > 1:
                    raise ValueError(f"{path}:{number}: line text found {len(found)} times "
                                     f"in {source}")
            else:
                raise ValueError(f"{path}:{number}: unknown scope '{scope}'")
            if not found:
                raise ValueError(f"{path}:{number}: '{scope}' not found in {source}")
            self.rows.append((number, variant, source, found, arm))

    # Rows of one variant: whole lines, and single arms keyed by line
    def select(self, config):
        lines = {}
        arms = {}
        for number, variant, source, found, arm in self.rows:
            if variant != "both" and variant not in config:
                continue
            for line in found:
                if arm is None:
                    lines[(source, line)] = number
                else:
                    arms[(source, line, arm)] = number
        return lines, arms


# ----------------------------------------------------------------------------
# Lines and branches
# ----------------------------------------------------------------------------
def read_info(path, files):
    lines = defaultdict(int)
    branches = defaultdict(int)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            match = re.search(r"(rtl/[^/]+\.v)$", text[3:])
            source = match.group(1) if match and fnmatch.fnmatch(match.group(1), files) else None
        elif source and text.startswith("DA:"):
            number, hits = text[3:].split(",")[:2]
            lines[(source, int(number))] += int(hits)
        elif source and text.startswith("BRDA:"):
            number, block, branch, hits = text[5:].split(",")
            count = 0 if hits == "-" else int(hits)
            branches[(source, int(number), block, branch)] += count
    return lines, branches


def code_summary(label, lines, branches, excluded, limit, report, problems, per_file=False):
    if not lines:
        print(f"FAIL coverage {label}: no RTL lines")
        return 1

    # An excluded line or arm that runs is not unreachable, so its row is wrong
    whole, arms = excluded
    for key, hits in lines.items():
        if key in whole and hits > 0:
            problems.add(f"exclusion row {whole[key]} covers {key[0]}:{key[1]}, "
                         f"which ran {hits} times in {label}")
    for key, hits in branches.items():
        arm = (key[0], key[1], key[3])
        if arm in arms and hits > 0:
            problems.add(f"exclusion row {arms[arm]} covers {key[0]}:{key[1]} {key[3]}, "
                         f"which ran {hits} times in {label}")
    lines = {key: hits for key, hits in lines.items() if key not in whole}
    branches = {key: hits for key, hits in branches.items()
                if key[:2] not in whole and (key[0], key[1], key[3]) not in arms}

    status = 0
    for name, points in (("line", lines), ("branch", branches)):
        hit = sum(1 for hits in points.values() if hits > 0)
        total = len(points)
        percent = 100.0 * hit / total if total else 0.0
        verdict = "PASS" if total and percent >= limit else "FAIL"
        status |= verdict == "FAIL"
        print(f"{verdict} coverage {label} {name} {percent:.1f} % ({hit} of {total}, "
              f"limit {limit:.0f} %)")

    # Figures of each file, for information only
    if per_file:
        for source in sorted({key[0] for key in lines}):
            figures = []
            for name, points in (("line", lines), ("branch", branches)):
                counts = [hits for key, hits in points.items() if key[0] == source]
                hit = sum(1 for hits in counts if hits > 0)
                percent = 100.0 * hit / len(counts) if counts else 100.0
                figures.append(f"{name} {percent:.1f} % ({hit} of {len(counts)})")
            print(f"INFO coverage {label} {source} " + ", ".join(figures))

    report.append(f"# {label}: missed lines and branches")
    for key, hits in sorted(lines.items()):
        if hits == 0:
            report.append(f"line {key[0]}:{key[1]}")
    for key, hits in sorted(branches.items()):
        if hits == 0:
            report.append(f"branch {key[0]}:{key[1]} {key[3]}")
    return status


# ----------------------------------------------------------------------------
# Cover points
# ----------------------------------------------------------------------------
def read_points(path):
    """User points of one data file as (checker.name, count)."""
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            continue
        keys = {}
        for field in match.group(1).split("\x01"):
            key, _, value = field.partition("\x02")
            keys[key] = value
        if keys.get("t") != "user":
            continue
        # A parameterized checker's page carries a suffix such as __L14
        checker = keys.get("page", "").rpartition("/")[2].partition("__")[0]
        points.append((f"{checker}.{keys.get('o', '?')}", int(match.group(2))))
    return points


def read_named_tests(path):
    named = {}
    for number, row in enumerate(Path(path).read_text().splitlines(), start=1):
        if not row.strip() or row.startswith("#"):
            continue
        fields = row.split("\t")
        if len(fields) != 2:
            raise ValueError(f"{path}:{number}: want cover point and test")
        named[fields[0]] = fields[1].strip()
    return named


def cover_summary(data, configs, named, report):
    hits = {}
    tests = {}
    ran = {}
    for config in configs:
        hits[config] = defaultdict(int)
        tests[config] = defaultdict(set)
        ran[config] = set()
        for path in sorted((data / config / "data").glob("*/*.dat")):
            ran[config].add(path.parent.name)
            for name, count in read_points(path):
                hits[config][name] += count
                if count:
                    tests[config][name].add(path.parent.name)

    status = 0
    names = sorted({name for config in configs for name in hits[config]})
    for config in configs:
        points = hits[config]
        missed = sorted(name for name, count in points.items() if count == 0)
        verdict = "PASS" if points and not missed else "FAIL"
        status |= verdict == "FAIL"
        print(f"{verdict} cover points {config} {len(points) - len(missed)} of {len(points)}"
              + (": missed " + ", ".join(missed) if missed else ""))

    # A point counts as hit when every variant that has it hits it
    merged = sum(1 for name in names
                 if all(hits[config][name] for config in configs if name in hits[config]))
    complete = all(hits[config] for config in configs)
    verdict = "PASS" if complete and names and merged == len(names) else "FAIL"
    status |= verdict == "FAIL"
    print(f"{verdict} cover points merged {merged} of {len(names)}")

    # The test written for a point must reach it wherever both exist
    if not names:
        return 1
    for name in names:
        if name not in named:
            print(f"FAIL cover points: no test named for {name}")
            status = 1
    for name, test in sorted(named.items()):
        if name not in names:
            print(f"FAIL cover points: {name} of the test table is not in the data")
            status = 1
            continue
        if not any(test in ran[config] for config in configs):
            print(f"FAIL cover points: {test}, named for {name}, ran in no variant")
            status = 1
        for config in configs:
            if name in hits[config] and test in ran[config] and test not in tests[config][name]:
                print(f"FAIL cover points {config}: {test} does not reach {name}")
                status = 1

    report.append("# cover points: hits and tests per variant")
    for name in names:
        for config in configs:
            if name in hits[config]:
                report.append(f"{name} {config} {hits[config][name]} "
                              + (" ".join(sorted(tests[config][name])) or "-"))
    return status


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("infos", nargs="*", help="variant=lcov file, one per variant")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--data", required=True, help="folder with data/<test>/*.dat per variant")
    parser.add_argument("--configs", required=True, help="variants whose cover points count")
    parser.add_argument("--tests", required=True, help="table of cover points and their tests")
    parser.add_argument("--report", required=True)
    parser.add_argument("--root", default=".", help="checkout that holds the RTL")
    parser.add_argument("--files", default="rtl/*.v", help="RTL files counted, as a pattern")
    parser.add_argument("--variants", default="ffe dfe", help="variant names of the exclusions")
    parser.add_argument("--per-file", action="store_true", help="print the figures of each file")
    args = parser.parse_args()

    exclusions = Exclusions(args.exclude, Path(args.root), args.variants.split())
    configs = args.configs.split()
    report = []
    problems = set()
    status = 0

    # The merged figure is the union of the variants, point by point. The
    # simulator's own merge keeps the two tops apart and counts a line twice.
    merged_lines = defaultdict(int)
    merged_branches = defaultdict(int)
    infos = dict(item.partition("=")[::2] for item in args.infos)
    for config in configs:
        if config not in infos:
            print(f"FAIL coverage {config}: no lcov data")
            status = 1
            continue
        lines, branches = read_info(infos[config], args.files)
        for key, hits in lines.items():
            merged_lines[key] += hits
        for key, hits in branches.items():
            merged_branches[key] += hits
        status |= code_summary(config, lines, branches, exclusions.select(config), args.limit,
                               report, problems, args.per_file)

    # Only rows for both variants apply to the union
    if len(infos) == len(configs):
        status |= code_summary("merged", merged_lines, merged_branches,
                               exclusions.select("merged"), args.limit, report, problems,
                               args.per_file)
    else:
        print("FAIL coverage merged: a variant has no lcov data")
        status = 1

    for problem in sorted(problems):
        print(f"FAIL coverage exclusions: {problem}")
        status = 1

    status |= cover_summary(Path(args.data), configs, read_named_tests(args.tests), report)

    Path(args.report).write_text("\n".join(report) + "\n")
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        sys.exit(1)
