#!/usr/bin/env python3
"""Clear, set and clock structure of a routed unit netlist."""

import argparse
import gzip
import os
import re
import sys
from collections import Counter

# A reset stage or reset synchronizer instance, and the flops inside it
RESET_FLOP = re.compile(r"(?:^|\.)u_(?:reset_\w+|\w*reset_sync)\.stage_q\b")
STAGE_FLOP = re.compile(r"(?:^|\.)u_reset_\w+\.stage_q\b")

# The reset port of each clock port. The core reset may clear only the flops
# of a reset stage. The APB side of the bridge is cleared straight from
# presetn, which the top's own synchronizer drives on pclk.
RESET_PORTS = {"clk": ("rst_n", True), "pclk": ("presetn", False)}


result_file = None


def record(outcome):
    if result_file:
        with open(result_file, "w") as handle:
            handle.write(outcome + "\n")


def fail(message):
    print(f"resets: {message}")
    record("fails")
    sys.exit(1)


class Cell:
    def __init__(self, name):
        self.name = name
        self.inputs = set()
        self.outputs = {}
        self.clocks = set()
        self.clears = set()
        self.flop = False

    def kind(self):
        """buffer, inverter, tie, flop or logic."""
        if self.flop:
            return "flop"
        if len(self.outputs) != 1:
            return "logic"
        function = (next(iter(self.outputs.values())) or "").replace(" ", "").strip("()")
        if not self.inputs and function in ("0", "1"):
            return "tie"
        if len(self.inputs) == 1:
            pin = next(iter(self.inputs))
            if function == pin:
                return "buffer"
            if function in (f"!{pin}", f"{pin}'", f"!({pin})"):
                return "inverter"
        return "logic"


LIB_TOKEN = re.compile(
    r'(?P<group>[A-Za-z_]\w*)\s*\((?P<args>[^)]*)\)\s*\{'
    r'|(?P<complex>[A-Za-z_]\w*)\s*\([^)]*\)\s*;'
    r'|(?P<attr>[A-Za-z_]\w*)\s*:\s*(?P<value>"[^"]*"|[^;{}]*?)\s*;'
    r'|(?P<close>\})', re.S)


def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = re.sub(r"/\*.*?\*/", " ", handle.read(), flags=re.S)
    text = text.replace("\\\n", " ")
    stack = []
    cell = None
    pin = None
    for token in LIB_TOKEN.finditer(text):
        if token.group("group"):
            kind = token.group("group")
            name = token.group("args").strip().strip('"')
            stack.append(kind)
            if kind == "cell":
                cell = Cell(name)
                cells[name] = cell
            elif kind in ("pin", "bus") and cell is not None and len(stack) == 3:
                pin = name
                cell.outputs.pop(pin, None)
            elif kind in ("ff", "latch") and cell is not None:
                cell.flop = True
        elif token.group("close"):
            if not stack:
                fail(f"unbalanced braces in {path}")
            kind = stack.pop()
            if kind == "cell":
                cell = None
            elif kind in ("pin", "bus") and len(stack) == 2:
                pin = None
        elif token.group("attr") and cell is not None:
            attr = token.group("attr")
            value = token.group("value").strip().strip('"')
            names = set(re.findall(r"[A-Za-z_]\w*", value))
            if attr == "direction" and pin is not None and len(stack) == 3:
                if value == "input":
                    cell.inputs.add(pin)
                elif value in ("output", "inout"):
                    cell.outputs.setdefault(pin, None)
            elif attr == "function" and pin is not None and len(stack) == 3:
                cell.outputs[pin] = value
            elif attr == "clock" and value == "true" and pin is not None:
                cell.clocks.add(pin)
            elif attr in ("clocked_on", "enable") and stack and stack[-1] in ("ff", "latch"):
                cell.clocks |= names
            elif attr in ("clear", "preset") and stack and stack[-1] in ("ff", "latch"):
                cell.clears |= names
    if stack:
        fail(f"unbalanced braces in {path}")


NET = r"(?:\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?|\d+'[bh][0-9a-fA-FxXzZ]+)"


def split_nets(text, where):
    text = text.strip()
    if not text:
        return []
    if text.startswith("{"):
        if not text.endswith("}"):
            fail(f"cannot read the connection '{text}' of {where}")
        text = text[1:-1]
    nets = []
    for part in text.split(","):
        part = part.strip()
        if not re.fullmatch(NET, part):
            fail(f"cannot read the net '{part}' of {where}")
        nets.append(part.rstrip() if not part.startswith("\\") else part)
    return nets


def read_netlist(path, cells):
    text = re.sub(r"//[^\n]*", "", open(path).read())
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    module = re.search(r"\bmodule\s+(\S+)\s*\(.*?\);(.*)\bendmodule\b", text, re.S)
    if not module:
        fail(f"no module in {path}")
    body = module.group(2)
    ports = {}
    instances = {}
    assigns = []
    for statement in re.finditer(r"((?:\\\S+\s|[^;\\])+);", body):
        words = statement.group(1).strip()
        if not words:
            continue
        head = words.split()[0]
        if head in ("input", "output", "inout"):
            match = re.fullmatch(r"(input|output|inout)\s*(?:\[(\d+):(\d+)\])?\s*(\S+)", words)
            if not match:
                fail(f"cannot read the port declaration '{words}' in {path}")
            direction, msb, lsb, name = match.groups()
            if msb is None:
                ports[name] = direction
            else:
                for bit in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                    ports[f"{name}[{bit}]"] = direction
        elif head == "wire":
            continue
        elif head == "assign":
            match = re.fullmatch(rf"assign\s+({NET})\s*=\s*({NET})", words)
            if not match:
                fail(f"cannot read '{words}' in {path}")
            assigns.append((match.group(1), match.group(2)))
        else:
            match = re.fullmatch(r"(\S+)\s+(\\\S+|\S+)\s*\((.*)\)", words, re.S)
            if not match:
                fail(f"cannot read the statement '{words[:80]}' in {path}")
            master, name, pins = match.groups()
            name = name.lstrip("\\")
            if master not in cells:
                fail(f"cell {master} of {name} is in no Liberty file given")
            connections = {}
            for pin in re.finditer(r"\.(\w+)\s*\(((?:\\\S+\s|[^()\\])*)\)", pins):
                connections[pin.group(1)] = split_nets(pin.group(2), name)
            instances[name] = (cells[master], connections)
    return ports, instances, assigns


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--sdc", required=True, help="constraints written with the netlist, for the clock ports")
    parser.add_argument("--liberty", nargs="+", required=True)
    parser.add_argument("--result", help="file that takes the outcome in a few words")
    args = parser.parse_args()
    global result_file
    result_file = args.result
    if result_file and os.path.exists(result_file):
        os.remove(result_file)

    clocks = re.findall(r"create_clock\b.*\[get_ports\s+\{?(\w+)\}?\]", open(args.sdc).read())
    if not clocks:
        fail(f"no clock port in {args.sdc}")
    for clock in clocks:
        if clock not in RESET_PORTS:
            fail(f"no reset port is known for clock {clock}")

    # Read the cells and the netlist
    cells = {}
    for path in args.liberty:
        read_liberty(path, cells)
    print(f"resets: {len(cells)} cells read from {len(args.liberty)} Liberty files")
    ports, instances, assigns = read_netlist(args.netlist, cells)
    print(f"resets: {len(instances)} instances and {len(ports)} port bits in {args.netlist}")

    # Find the one driver of every net
    drivers = {}

    def add_driver(net, driver):
        if net in drivers:
            fail(f"net {net} has two drivers, {drivers[net]} and {driver}")
        drivers[net] = driver

    for port, direction in ports.items():
        if direction == "input":
            add_driver(port, ("port", port))
    for target, source in assigns:
        add_driver(target, ("assign", source))
    for name, (cell, connections) in instances.items():
        for pin, nets in connections.items():
            if pin in cell.outputs:
                for net in nets:
                    add_driver(net, ("cell", name, pin))
            elif pin not in cell.inputs:
                fail(f"pin {pin} of {name} is not a pin of {cell.name}")

    def source(net, where):
        """Follow a net back through buffers and inverters to what drives it."""
        seen = set()
        inversions = 0
        while True:
            if re.fullmatch(r"\d+'[bh]\w+", net):
                return ("constant", net), inversions
            if net in seen:
                fail(f"loop through {net} behind {where}")
            seen.add(net)
            if net not in drivers:
                fail(f"net {net} behind {where} has no driver")
            driver = drivers[net]
            if driver[0] == "port":
                return driver, inversions
            if driver[0] == "assign":
                net = driver[1]
                continue
            cell, connections = instances[driver[1]]
            kind = cell.kind()
            if kind in ("buffer", "inverter"):
                nets = connections.get(next(iter(cell.inputs)), [])
                if len(nets) != 1:
                    fail(f"input of {driver[1]} behind {where} is not connected")
                net = nets[0]
                inversions += kind == "inverter"
                continue
            return ("cell", driver[1], kind), inversions

    # Check every clock, clear and set pin of every flop and macro
    problems = []
    counts = Counter()
    for name, (cell, connections) in sorted(instances.items()):
        for pin in sorted(cell.clocks | cell.clears):
            where = f"{name}/{pin}"
            nets = connections.get(pin)
            if not nets or len(nets) != 1:
                problems.append(f"{where} is not connected")
                continue
            # Take inverters in the clock tree in pairs only, because no flop
            # of the RTL captures on the falling edge
            if pin in cell.clocks:
                origin, inversions = source(nets[0], where)
                if origin[0] == "port" and origin[1] in clocks and inversions % 2 == 0:
                    counts["clock pins"] += 1
                elif origin[0] == "port" and origin[1] in clocks:
                    problems.append(f"clock {where} is inverted in the tree from {origin[1]}")
                else:
                    problems.append(f"clock {where} comes from {origin[1]}, not from a clock port through the tree")
                continue
            origin, _ = source(nets[0], where)
            if origin[0] == "cell" and origin[2] == "tie":
                counts["tied clears and sets"] += 1
            elif origin[0] == "cell" and origin[2] == "flop" and RESET_FLOP.search(origin[1]):
                counts["clears and sets from reset flops"] += 1
            elif origin[0] == "port" and any(origin[1] == reset for reset, _ in RESET_PORTS.values()):
                clock_nets = [connections.get(clock_pin, [""])[0] for clock_pin in cell.clocks]
                clock_ports = {source(net, f"{name} clock")[0][1] for net in clock_nets if net}
                allowed = False
                for clock_port in clock_ports:
                    reset, stages_only = RESET_PORTS.get(clock_port, (None, True))
                    if origin[1] == reset and (not stages_only or STAGE_FLOP.search(name)):
                        allowed = True
                if allowed:
                    counts["clears from reset ports"] += 1
                else:
                    problems.append(f"{where} is cleared straight from {origin[1]}, outside a reset stage")
            else:
                problems.append(f"{where} comes from {origin[1]}, not from a reset flop, reset port or tie cell")

    for label, count in sorted(counts.items()):
        print(f"resets: {count} {label}")
    if not counts["clears and sets from reset flops"] and not counts["clears from reset ports"]:
        problems.append("no clear or set pin comes from a reset flop or port")
    for problem in problems[:20]:
        print(f"resets: {problem}")
    if problems:
        fail(f"{len(problems)} pins break the reset and clock structure")
    print("resets: every clear, set and clock pin has its expected source")
    record("passes")


if __name__ == "__main__":
    main()
