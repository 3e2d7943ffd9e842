#!/usr/bin/env python3
# ============================================================================
# list_flops.py : flip-flops of chosen units, read by synthesis
# ============================================================================
"""Writes every flip-flop bit of the named units, as instance path, variable
and bit ranges, and a Verilator configuration that makes those variables
readable. Usage: list_flops.py FILELIST TOP LANES OUT.txt OUT.vlt UNIT..."""

import json
import os
import re
import subprocess
import sys
import tempfile

FLOP_TYPES = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
              "$dffsr", "$dffsre")
ARRAY_INDEX = re.compile(r"^(.*?)((?:\[\d+\])+)$")


def read_filelist(path):
    files = []
    includes = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            if line.startswith("+incdir+"):
                includes.append(line[len("+incdir+"):])
            else:
                files.append(line)
    return files, includes


def base_name(module):
    if module.startswith("$paramod"):
        return module.split("\\")[1]
    return module


def elaborate(files, includes, top, lanes, json_path):
    script = "\n".join([
        "read_verilog " + " ".join("-I" + inc for inc in includes) + " " + " ".join(files),
        "hierarchy -check -top %s -chparam LANES %d" % (top, lanes),
        "proc",
        "select -set ff t:$*dff* t:$*dlatch* t:$mem* t:$sr",
        "select -set prim t:$* t:$paramod* %d",
        "select -set inst c:* @prim %d",
        "select -set keep @ff @ff %x:+[Q] %u @inst %u",
        "delete w:* c:* %u @keep %d",
        "write_json " + json_path,
    ])
    with tempfile.NamedTemporaryFile("w", suffix=".ys", delete=False) as handle:
        handle.write(script + "\n")
        script_path = handle.name
    try:
        subprocess.run(["yosys", "-q", "-s", script_path], check=True)
    finally:
        os.unlink(script_path)


def bit_names(module):
    names = {}
    for name, net in module["netnames"].items():
        if net["hide_name"]:
            continue
        for position, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                names.setdefault(bit, (name, position))
    return names


def collect(design, module_name, path, flops, modules_seen, problems):
    module = design["modules"][module_name]
    names = bit_names(module)
    unit_name = base_name(module_name)
    for cell_name, cell in sorted(module["cells"].items()):
        kind = cell["type"]
        if kind in design["modules"]:
            collect(design, kind, path + "." + cell_name, flops, modules_seen, problems)
            continue
        if kind not in FLOP_TYPES:
            problems.append("%s: %s is a %s, not a flip-flop" % (path, cell_name, kind))
            continue
        for bit in cell["connections"]["Q"]:
            if bit not in names:
                problems.append("%s: %s drives a net without a name" % (path, cell_name))
                continue
            name, position = names[bit]
            scope, _, var = name.rpartition(".")
            full_scope = path + ("." + scope if scope else "")
            index = "-"
            match = ARRAY_INDEX.match(var)
            if match:
                var = match.group(1)
                index = match.group(2).strip("[]").replace("][", ",")
            flops.setdefault((full_scope, var, index), set()).add(position)
            modules_seen.add((unit_name, var))


def ranges(positions):
    ordered = sorted(positions)
    out = []
    start = previous = ordered[0]
    for position in ordered[1:]:
        if position != previous + 1:
            out.append("%d:%d" % (start, previous))
            start = position
        previous = position
    out.append("%d:%d" % (start, previous))
    return ",".join(out)


def main():
    if len(sys.argv) < 7:
        sys.exit(__doc__)
    filelist, top, lanes, out_list, out_vlt = sys.argv[1:6]
    units = set(sys.argv[6:])
    files, includes = read_filelist(filelist)

    with tempfile.TemporaryDirectory() as work:
        json_path = os.path.join(work, "flops.json")
        elaborate(files, includes, top, int(lanes), json_path)
        with open(json_path) as handle:
            design = json.load(handle)

    # Instances of the units, found from the top down
    tops = [name for name, module in design["modules"].items()
            if module.get("attributes", {}).get("top") or base_name(name) == top]
    if len(tops) != 1:
        sys.exit("list_flops: top %s not found" % top)
    found = []

    def walk(module_name, path):
        for cell_name, cell in sorted(design["modules"][module_name]["cells"].items()):
            kind = cell["type"]
            if kind not in design["modules"]:
                continue
            if base_name(kind) in units:
                found.append((kind, (path + "." if path else "") + cell_name))
            else:
                walk(kind, (path + "." if path else "") + cell_name)

    walk(tops[0], "")
    missing = units - {base_name(kind) for kind, _ in found}
    if missing:
        sys.exit("list_flops: no instance of " + " ".join(sorted(missing)))

    flops = {}
    modules_seen = set()
    problems = []
    for kind, path in found:
        collect(design, kind, path, flops, modules_seen, problems)
    if problems:
        sys.exit("list_flops: " + "\n".join(problems))

    bits = sum(len(positions) for positions in flops.values())
    with open(out_list, "w") as handle:
        handle.write("# %s LANES=%s, units %s, %d flip-flop bits\n" % (top, lanes, " ".join(sorted(units)), bits))
        for (scope, var, index), positions in sorted(flops.items()):
            handle.write("%s %s %s %s\n" % (scope, var, index, ranges(positions)))
    with open(out_vlt, "w") as handle:
        handle.write("`verilator_config\n")
        for unit, var in sorted(modules_seen):
            handle.write('public_flat_rw -module "%s" -var "%s"\n' % (unit, var))
    print("%s: %d flip-flop bits in %d variables" % (out_list, bits, len(flops)))


if __name__ == "__main__":
    main()
