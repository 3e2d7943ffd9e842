#!/usr/bin/env python3
# ============================================================================
# control_paths.py : clock and clear paths of a flat netlist
# ============================================================================
#
# Every clock pin must reach the clock port with its edge kept, and every
# asynchronous set or clear pin the reset port, a reset synchronizer output
# or a tie cell, through buffers and inverters alone and with the polarity
# that asserts it in reset. Logic on such a path could pulse, and the
# equivalence proof against the RTL does not look for pulses.

import gzip
import re
import sys
from pathlib import Path

CLOCK_PORT = "clk"
RESET_PORT = "rst_n"
SYNC_OUTPUT = re.compile(r"^u_core\.u_(dp_)?reset_sync\.sync_out\$_DFF_PN0_$")
PASS_CELLS = re.compile(r"^(BUFx|HB\dx|INVx|CKINVDCx)")
INVERTERS = ("INVx", "CKINVDCx")
TIE_VALUES = {"TIEHI": 1, "TIELO": 0}
CONSTANTS = {"1'b0": 0, "1'b1": 1, "1'h0": 0, "1'h1": 1}


class NetlistError(Exception):
    pass


# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------
def read_library(paths):
    cells = {}
    cell = pin = group = None
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt") as handle:
            for line in handle:
                found = re.match(r'\s*cell\s*\(\s*"?(\w+)"?\s*\)', line)
                if found:
                    cell = {"pins": {}, "kind": None}
                    cells[found.group(1)] = cell
                    pin = group = None
                    continue
                if cell is None:
                    continue
                found = re.match(r'\s*pin\s*\(\s*"?(\w+)"?\s*\)', line)
                if found:
                    pin = found.group(1)
                    continue
                found = re.match(r"\s*(ff|latch)\s*\(", line)
                if found:
                    cell["kind"] = group = found.group(1)
                    continue
                found = re.match(r"\s*direction\s*:\s*(\w+)", line)
                if found and pin:
                    cell["pins"][pin] = found.group(1)
                    continue
                found = re.match(r'\s*(clocked_on|enable|clear|preset)\s*:\s*"([^"]*)"', line)
                if found and group:
                    cell[found.group(1)] = found.group(2).strip()
    return cells


def control_pin(function):
    # "!RESETN" is an active-low pin, "CLK" an active-high one
    found = re.fullmatch(r"(!?)\s*(\w+)", function or "")
    if not found:
        raise NetlistError(f"control function '{function}' is not a single pin")
    return found.group(2), 0 if found.group(1) else 1


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------
TOKEN = re.compile(r"""
    (?P<space>\s+) | (?P<line>//[^\n]*) | (?P<block>/\*.*?\*/) |
    (?P<attribute>\(\*.*?\*\)) | (?P<escaped>\\\S+) |
    (?P<number>\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\d+) |
    (?P<name>[A-Za-z_][A-Za-z0-9_$]*) | (?P<mark>[()\[\]{},;.=:#])
""", re.S | re.X)


def tokens(text):
    position = 0
    while position < len(text):
        found = TOKEN.match(text, position)
        if not found:
            raise NetlistError(f"cannot read '{text[position:position + 20]}'")
        position = found.end()
        kind = found.lastgroup
        if kind in ("space", "line", "block", "attribute"):
            continue
        value = found.group()
        yield ("name", value[1:]) if kind == "escaped" else (kind, value)


class Reader:
    def __init__(self, text):
        self.items = list(tokens(text))
        self.index = 0

    def peek(self):
        return self.items[self.index] if self.index < len(self.items) else (None, None)

    def take(self, value=None):
        kind, text = self.peek()
        if kind is None or (value is not None and text != value):
            raise NetlistError(f"expected '{value}' near token {self.index}, found '{text}'")
        self.index += 1
        return text

    def net(self):
        kind, text = self.peek()
        if kind == "number":
            self.take()
            return text
        if kind != "name":
            raise NetlistError(f"expected a net near token {self.index}, found '{text}'")
        name = self.take()
        if self.peek()[1] == "[":
            self.take("[")
            bit = self.take()
            self.take("]")
            name = f"{name}[{bit}]"
        return name


def read_netlist(path):
    reader = Reader(path.read_text())
    inputs, assigns, instances = set(), [], []
    reader.take("module")
    reader.take()
    while reader.take() != ";":
        pass
    while True:
        kind, word = reader.peek()
        if word == "endmodule":
            break
        if word in ("input", "output", "inout", "wire"):
            reader.take()
            names = []
            if reader.peek()[1] == "[":
                while reader.take() != "]":
                    pass
            while True:
                names.append(reader.take())
                if reader.take() == ";":
                    break
            if word == "input":
                inputs.update(names)
        elif word == "assign":
            reader.take()
            target = reader.net()
            reader.take("=")
            source = reader.net()
            reader.take(";")
            assigns.append((target, source))
        elif kind == "name":
            cell = reader.take()
            instance = reader.take()
            pins = {}
            reader.take("(")
            while reader.peek()[1] != ")":
                reader.take(".")
                pin = reader.take()
                reader.take("(")
                pins[pin] = None if reader.peek()[1] == ")" else reader.net()
                reader.take(")")
                if reader.peek()[1] == ",":
                    reader.take(",")
            reader.take(")")
            reader.take(";")
            instances.append((cell, instance, pins))
        else:
            raise NetlistError(f"unexpected '{word}' near token {reader.index}")
    return inputs, assigns, instances


def bus_input(net, inputs):
    return net in inputs or net.split("[")[0] in inputs


# ----------------------------------------------------------------------------
# Check
# ----------------------------------------------------------------------------
def check(netlist, libraries):
    library = read_library(libraries)
    inputs, assigns, instances = read_netlist(netlist)

    unknown = sorted({cell for cell, _, _ in instances if cell not in library})
    if unknown:
        raise NetlistError(f"no library cell for {', '.join(unknown)}")

    # Every driver of every net
    drivers = {}
    for target, source in assigns:
        drivers.setdefault(target, []).append(("assign", source))
    for cell, instance, pins in instances:
        for pin, net in pins.items():
            if net and library[cell]["pins"].get(pin) == "output":
                drivers.setdefault(net, []).append((cell, instance, pin, pins))
    failures = [f"net {net} has {len(found)} drivers" for net, found in drivers.items()
                if len(found) > 1]

    # Source of a net through buffers and inverters, and the inversions
    def trace(net):
        inversions = 0
        for _ in range(10000):
            if net is None:
                return ("open", None), inversions
            if net in CONSTANTS:
                return ("constant", CONSTANTS[net]), inversions
            if bus_input(net, inputs):
                return ("port", net), inversions
            if net not in drivers:
                return ("undriven", net), inversions
            driver = drivers[net][0]
            if driver[0] == "assign":
                net = driver[1]
                continue
            cell, instance, pin, pins = driver
            tie = next((value for prefix, value in TIE_VALUES.items() if cell.startswith(prefix)), None)
            if tie is not None:
                return ("constant", tie), inversions
            if PASS_CELLS.match(cell) and set(pins) >= {"A", "Y"} and pin == "Y":
                inversions += cell.startswith(INVERTERS)
                net = pins["A"]
                continue
            if SYNC_OUTPUT.match(instance) and library[cell]["kind"] == "ff":
                # QN gives the complement of the stored RTL value
                return ("synchronizer", instance), inversions + (pin == "QN")
            return ("logic", f"{cell} {instance}"), inversions
        return ("loop", net), inversions

    clocks = clears = ties = 0
    for cell, instance, pins in instances:
        kind = library[cell]["kind"]
        if kind is None:
            continue
        if kind == "latch":
            failures.append(f"{instance}: latch {cell}")
            continue
        clock_pin, clock_level = control_pin(library[cell].get("clocked_on"))
        (source, name), inversions = trace(pins.get(clock_pin))
        if clock_level != 1:
            failures.append(f"{instance}: {cell} takes the falling edge")
        elif (source, name) != ("port", CLOCK_PORT) or inversions % 2:
            failures.append(f"{instance}.{clock_pin} from {source} {name}, {inversions} inversions")
        else:
            clocks += 1

        # Set and clear pins: asserted while the reset source is 0
        for function in ("clear", "preset"):
            if function not in library[cell]:
                continue
            pin, active = control_pin(library[cell][function])
            (source, name), inversions = trace(pins.get(pin))
            if source == "constant":
                if (name ^ inversions % 2) == active:
                    failures.append(f"{instance}.{pin} held asserted")
                else:
                    ties += 1
                continue
            from_port = (source, name) == ("port", RESET_PORT)
            from_sync = source == "synchronizer" and not SYNC_OUTPUT.match(instance)
            if not (from_port or from_sync):
                failures.append(f"{instance}.{pin} from {source} {name}")
            elif inversions % 2 != active:
                failures.append(f"{instance}.{pin} from {source} {name} with the wrong polarity")
            else:
                clears += 1

    if clocks == 0 and not failures:
        failures.append("no register found")
    return failures, clocks, clears, ties


def main():
    if len(sys.argv) < 4:
        print("usage: control_paths.py NAME NETLIST LIBERTY..", file=sys.stderr)
        return 2
    name, netlist, libraries = sys.argv[1], Path(sys.argv[2]), sys.argv[3:]
    try:
        failures, clocks, clears, ties = check(netlist, libraries)
    except (OSError, UnicodeDecodeError, NetlistError) as error:
        print(f"FAIL control paths {name}: {error}")
        return 1
    if failures:
        shown = "; ".join(failures[:5])
        more = f" and {len(failures) - 5} more" if len(failures) > 5 else ""
        print(f"FAIL control paths {name}: {shown}{more}")
        return 1
    print(f"PASS control paths {name}: {clocks} clock pins from {CLOCK_PORT}, {clears} set and "
          f"clear pins from {RESET_PORT} or a reset synchronizer, {ties} tied inactive, through "
          f"buffers and inverters only")
    return 0


if __name__ == "__main__":
    sys.exit(main())
