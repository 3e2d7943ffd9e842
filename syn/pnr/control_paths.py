#!/usr/bin/env python3
# ============================================================================
# control_paths.py : clock and clear paths of a flat netlist
# ============================================================================
#
# Every clock pin must reach the clock port, and every asynchronous set or
# clear pin the reset port, a reset synchronizer output or a tie cell, through
# buffers and inverters alone. Logic on such a path could pulse, and the
# equivalence proof against the RTL does not look for pulses.

import gzip
import re
import sys
from pathlib import Path

CLOCK_PORT = "clk"
RESET_PORT = "rst_n"
SYNC_OUTPUTS = re.compile(r"u_(dp_)?reset_sync\.sync_out\b")
CLEAR_PINS = ("SETN", "RESETN")
PASS_CELLS = re.compile(r"^(BUF|HB\d|INV|CKINVDC)")
TIE_CELLS = re.compile(r"^TIE(HI|LO)")


def read_directions(libraries):
    directions = {}
    cell = None
    pin = None
    for library in libraries:
        opener = gzip.open if library.endswith(".gz") else open
        with opener(library, "rt") as handle:
            for line in handle:
                found = re.match(r'\s*cell\s*\(\s*"?([\w]+)"?\s*\)', line)
                if found:
                    cell = found.group(1)
                    directions[cell] = {}
                    continue
                found = re.match(r'\s*pin\s*\(\s*"?([\w]+)"?\s*\)', line)
                if found:
                    pin = found.group(1)
                    continue
                found = re.match(r"\s*direction\s*:\s*(\w+)", line)
                if found and cell and pin:
                    directions[cell][pin] = found.group(1)
    return directions


def read_netlist(path):
    text = path.read_text()
    text = re.sub(r"//[^\n]*", "", text)
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    inputs = set()
    for declaration in re.finditer(r"\binput\s+(?:wire\s+)?(?:\[[^\]]*\]\s*)?([^;]+);", text):
        for name in declaration.group(1).split(","):
            inputs.add(name.strip())
    assigns = {}
    for found in re.finditer(r"\bassign\s+(\S+)\s*=\s*([^;]+);", text):
        assigns[found.group(1)] = found.group(2).strip()
    instances = []
    pattern = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((\s*\..*?)\)\s*;", re.S | re.M)
    for found in pattern.finditer(text):
        cell, name, body = found.group(1), found.group(2).lstrip("\\"), found.group(3)
        if cell in ("module", "input", "output", "wire", "assign"):
            continue
        pins = {pin: net.strip() for pin, net in re.findall(r"\.(\w+)\s*\(([^()]*)\)", body)}
        instances.append((cell, name, pins))
    return inputs, assigns, instances


def main():
    if len(sys.argv) < 4:
        print("usage: control_paths.py NAME NETLIST LIBERTY..", file=sys.stderr)
        return 2
    name, netlist, libraries = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    try:
        directions = read_directions(libraries)
        inputs, assigns, instances = read_netlist(netlist)
    except (OSError, UnicodeDecodeError) as error:
        print(f"FAIL control paths {name}: {error}")
        return 1

    # Driver of every net
    drivers = {}
    unknown = set()
    for cell, instance, pins in instances:
        if cell not in directions:
            unknown.add(cell)
            continue
        for pin, net in pins.items():
            if directions[cell].get(pin) == "output" and net:
                drivers[net] = (cell, instance, pins)
    if unknown:
        print(f"FAIL control paths {name}: no library cell for {', '.join(sorted(unknown))}")
        return 1

    def trace(net):
        inversions = 0
        for _ in range(10000):
            if net in ("1'b1", "1'b0", "1'h1", "1'h0"):
                return "tie", inversions
            if net in assigns:
                net = assigns[net]
                continue
            if net in inputs:
                return f"port {net}", inversions
            if net not in drivers:
                return f"undriven net {net}", inversions
            cell, instance, pins = drivers[net]
            if TIE_CELLS.match(cell):
                return "tie", inversions
            if PASS_CELLS.match(cell) and "A" in pins:
                inversions += cell.startswith(("INV", "CKINVDC"))
                net = pins["A"]
                continue
            if SYNC_OUTPUTS.search(instance):
                return "synchronizer", inversions
            return f"{cell} {instance}", inversions
        return f"loop at {net}", inversions

    # Clock and clear pins of every register
    failures = []
    clocks = clears = ties = 0
    for cell, instance, pins in instances:
        if not cell.startswith("DFF"):
            continue
        if cell.startswith("DFFL"):
            failures.append(f"{instance}: {cell} takes the falling edge")
        source, inversions = trace(pins.get("CLK", ""))
        if source != f"port {CLOCK_PORT}" or inversions % 2:
            failures.append(f"{instance}.CLK from {source}, {inversions} inversions")
        else:
            clocks += 1
        for pin in CLEAR_PINS:
            if pin not in pins:
                continue
            source, _ = trace(pins[pin])
            if source == "tie":
                ties += 1
            elif source in (f"port {RESET_PORT}", "synchronizer"):
                clears += 1
            else:
                failures.append(f"{instance}.{pin} from {source}")

    if failures:
        shown = "; ".join(failures[:5])
        more = f" and {len(failures) - 5} more" if len(failures) > 5 else ""
        print(f"FAIL control paths {name}: {shown}{more}")
        return 1
    if clocks == 0:
        print(f"FAIL control paths {name}: no register found")
        return 1
    print(f"PASS control paths {name}: {clocks} clock pins from {CLOCK_PORT}, {clears} set and "
          f"clear pins from {RESET_PORT} or a reset synchronizer, {ties} tied, through "
          f"buffers and inverters only")
    return 0


if __name__ == "__main__":
    sys.exit(main())
