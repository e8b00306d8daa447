#!/usr/bin/env python3
"""Budget check of the signals between laid-out units."""

import argparse
import os
import re
import subprocess
import sys

PLATFORM = "asap7"
VARIANT = "base"
BEGIN_MARK = ".. begin generated budget table"
END_MARK = ".. end generated budget table"

# Commands of a unit's constraints that the budget reader evaluates. Every
# other command stops the reader, so nothing in a constraints file is skipped.
BUDGET_READER = r"""
set budgets {}
proc get_ports {patterns} { return [list ports $patterns] }
proc get_clocks {patterns} { return [list clocks $patterns] }
proc create_clock {args} {}
proc set_clock_latency {args} {}
proc set_clock_groups {args} {}
proc get_cells {patterns} { return [list cells $patterns] }
proc set_false_path {args} {}
proc set_max_delay {args} {}
proc set_output_delay {args} {}
proc set_input_delay {args} {
  global budgets
  set target [lindex $args end]
  if {[lindex $target 0] ne "ports"} {
    error "set_input_delay on something other than ports: $target"
  }
  if {"-max" in $args || !("-min" in $args)} {
    set delay [lindex $args end-1]
    foreach pattern [lindex $target 1] {
      lappend budgets [list $pattern $delay [expr {"-add_delay" in $args}]]
    }
  }
}
set ::env(UNIT_SDC_DIR) [lindex $argv 0]
source [lindex $argv 1]
foreach budget $budgets {
  puts "budget [join $budget { }]"
}
puts "wire_allowance $unit_wire_allowance"
"""


def fail(message):
    print(f"budgets: {message}")
    sys.exit(1)


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", "", text)


def read_file_list(file_list):
    folder = os.path.dirname(file_list)
    files = []
    for line in open(file_list):
        line = line.strip()
        if line and not line.startswith(("#", "//", "+", "-")):
            files.append(os.path.join(folder, line))
    return files


def index_sources(files):
    """Map each module and package to its file."""
    owners = {}
    for path in files:
        for _, name in re.findall(r"^\s*(module|package)\s+(\w+)", strip_comments(open(path).read()), re.M):
            owners[name] = path
    return owners


def source_closure(module, owners):
    """Every file that a module's RTL depends on."""
    pending = [module]
    seen = set()
    while pending:
        name = pending.pop()
        if name in seen or name not in owners:
            continue
        seen.add(name)
        text = strip_comments(open(owners[name]).read())
        pending += re.findall(r"\b(\w+)::", text)
        pending += re.findall(r"\b(bw_\w+)\b", text)
    return {owners[name] for name in seen}


def header_ports(header):
    """Port directions from a header with one port a line."""
    ports = {}
    for direction, name in re.findall(r"^\s*(input|output)\b.*?(\w+)\s*,?\s*$", header, re.M):
        ports[name] = direction
    return ports


def port_directions(path, module):
    text = strip_comments(open(path).read())
    header = re.search(rf"\bmodule\s+{module}\b.*?\);", text, re.S)
    if not header:
        fail(f"no port list for {module} in {path}")
    directions = header_ports(header.group(0))
    if not directions:
        fail(f"no ports found for {module} in {path}")
    return directions


def read_top(path, top):
    """Instances with their port maps, the assigns and the top's own ports."""
    text = strip_comments(open(path).read())
    body_start = re.search(rf"\bmodule\s+{top}\b.*?\);", text, re.S)
    if not body_start:
        fail(f"no module {top} in {path}")
    top_ports = header_ports(body_start.group(0))
    body = text[body_start.end():]
    instances = []
    for match in re.finditer(r"^\s*(bw_\w+)\s+(?:#\s*\(.*?\)\s*)?(u_\w+)\s*\((.*?)\);", body, re.M | re.S):
        module, name, ports = match.groups()
        connections = {}
        for item in [part.strip() for part in ports.split(",") if part.strip()]:
            port = re.fullmatch(r"\.(\w+)\s*\((.*)\)", item, re.S)
            if not port:
                fail(f"cannot read the connection '{item}' of {name} in {path}")
            connections[port.group(1)] = " ".join(port.group(2).split())
        instances.append((module, name, connections))
    assigns = {}
    for lhs, rhs in re.findall(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;", body, re.M):
        assigns[signal_name(lhs, path)] = signal_name(rhs, path)
    return top_ports, instances, assigns


def signal_name(expression, path):
    """The top-level signal of a port connection, with its bit or field select dropped."""
    match = re.fullmatch(r"(\w+)(\s*\[[^\]]*\]|\.\w+)*", expression)
    if not match:
        fail(f"cannot map the expression '{expression}' in {path} to one signal")
    return match.group(1)


def read_budgets(sdc, sdc_dir):
    result = subprocess.run(["tclsh", "/dev/stdin", sdc_dir, sdc], input=BUDGET_READER,
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"cannot read the input budgets of {sdc}: {result.stderr.strip()}")
    budgets = []
    allowance = None
    for line in result.stdout.splitlines():
        words = line.split()
        if words[:1] == ["budget"] and len(words) == 4:
            budgets.append((words[1], float(words[2]), words[3] == "1"))
        elif words[:1] == ["wire_allowance"] and len(words) == 2:
            allowance = float(words[1])
        else:
            fail(f"unexpected line '{line}' while reading {sdc}")
    return budgets, allowance


def input_budget(budgets, port):
    """The maximum input delay of a port. A later match replaces an earlier one
    unless it was added, as in the constraints themselves."""
    found = None
    for pattern, delay, added in budgets:
        if re.fullmatch(glob_to_regex(pattern), port) or re.fullmatch(glob_to_regex(pattern), port + "[0]"):
            found = max(found, delay) if (added and found is not None) else delay
    return found


def glob_to_regex(pattern):
    return "".join(".*" if char == "*" else "." if char == "?" else re.escape(char) for char in pattern)


def read_layout(unit, pnr_dir, synth_dir, sources):
    """Latest arrival per output port, or the reason that there is none."""
    report = os.path.join(pnr_dir, unit, "reports", PLATFORM, unit, VARIANT, "6_signoff.rpt")
    netlist = os.path.join(synth_dir, unit, f"{unit}.v")
    if not os.path.isfile(report) or not os.path.isfile(netlist):
        return None, "no layout"
    newest = max(os.path.getmtime(path) for path in sources)
    if os.path.getmtime(netlist) < newest or os.path.getmtime(report) < os.path.getmtime(netlist):
        return None, "layout older than its RTL or constraints"
    arrivals = {}
    constants = set()
    for number, line in enumerate(open(report), 1):
        words = line.split()
        if words[:2] == ["port", "arrival"]:
            if len(words) != 4:
                fail(f"{report}:{number}: cannot parse '{line.strip()}'")
            base = re.sub(r"\[\d+\]$", "", words[2])
            arrivals[base] = max(arrivals.get(base, float("-inf")), float(words[3]))
        elif words[:2] == ["port", "constant"] and len(words) == 3:
            constants.add(re.sub(r"\[\d+\]$", "", words[2]))
    if not arrivals:
        return None, "no output arrivals in its report"
    return (arrivals, constants), None


BUDGET_INTRO = ["The table below is generated by ``syn/check_budgets.py`` in ``make pnr``. Times are",
                "in ps at WC."]


def write_doc(doc, rows, allowance, intro=BUDGET_INTRO):
    header = ["Signal", "Driver", "Arrival", "Receiver", "Budget", "Margin"]
    cells = [[f"``{row['signal']}``", f"``{row['driver']}``", row["arrival_text"],
              f"``{row['receiver']}``", f"{row['budget']:.0f}", row["margin_text"]] for row in rows]
    widths = [max(len(line[column]) for line in cells + [header]) for column in range(len(header))]
    rule = "  ".join("=" * width for width in widths)
    line = lambda items: "  ".join(item.ljust(width) for item, width in zip(items, widths)).rstrip()
    lines = [BEGIN_MARK, ""] + intro + ["", rule, line(header), rule]
    lines += [line(item) for item in cells]
    lines += [rule, "", END_MARK]
    text = open(doc).read()
    if text.count(BEGIN_MARK) != 1 or text.count(END_MARK) != 1:
        fail(f"{doc} must hold exactly one pair of budget table marks")
    start = text.index(BEGIN_MARK)
    end = text.index(END_MARK) + len(END_MARK)
    open(doc, "w").write(text[:start] + "\n".join(lines) + text[end:])
    print(f"budgets: table of {len(rows)} signals written to {doc} (wire allowance {allowance:.0f} ps)")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", default="bw_tsb_top")
    parser.add_argument("--file-list", default="rtl/bw_tsb.f")
    parser.add_argument("--syn-dir", default="syn")
    parser.add_argument("--pnr-dir", default="build/pnr")
    parser.add_argument("--synth-dir", default="build/synth-units")
    parser.add_argument("--units", default="", help="check only the signals of these units")
    parser.add_argument("--doc", help="write the table into this document")
    options = parser.parse_args()

    # Read the top and the ports of every module it holds
    files = read_file_list(options.file_list)
    owners = index_sources(files)
    if options.top not in owners:
        fail(f"{options.top} is not in {options.file_list}")
    top_ports, instances, assigns = read_top(owners[options.top], options.top)
    print(f"budgets: {len(instances)} instances in {options.top}")
    syn_dir = os.path.abspath(options.syn_dir)
    units = {module for module, _, _ in instances if os.path.isfile(os.path.join(syn_dir, f"{module}.sdc"))}
    directions = {module: port_directions(owners[module], module) for module, _, _ in instances}

    # Find the driver and the receivers of every signal
    drivers = {}
    receivers = {}
    errors = []
    for module, name, connections in instances:
        for port, direction in directions[module].items():
            if port not in connections:
                errors.append(f"{name}.{port} is not connected in {options.top}")
        for port, expression in connections.items():
            if port not in directions[module]:
                errors.append(f"{name}.{port} is not a port of {module}")
                continue
            signal = signal_name(expression, owners[options.top])
            end = (module, port)
            if directions[module][port] == "output":
                drivers.setdefault(signal, set()).add(end)
            else:
                receivers.setdefault(signal, set()).add(end)
    for alias, signal in assigns.items():
        if alias in drivers:
            errors.append(f"{alias} has both an assign and a driving port")
        elif signal in drivers:
            drivers[alias] = drivers[signal]
        else:
            errors.append(f"the assign to {alias} reads {signal}, which no port drives")
    for signal, ends in receivers.items():
        if signal not in drivers and top_ports.get(signal) != "input":
            errors.append(f"{signal} reaches {', '.join(f'{m}.{p}' for m, p in sorted(ends))} but has no driver")
        if len({module for module, _ in drivers.get(signal, ())}) > 1:
            errors.append(f"{signal} has drivers in more than one module")

    # Read every unit's input budgets and layout
    budgets = {}
    allowance = None
    for unit in sorted(units):
        budgets[unit], allowance = read_budgets(os.path.join(syn_dir, f"{unit}.sdc"), syn_dir)
    if allowance is None:
        fail("no wire allowance in the port budgets")
    layouts = {}
    for unit in sorted(units):
        sources = source_closure(unit, owners)
        sources |= {os.path.join(syn_dir, f"{unit}.sdc"), os.path.join(syn_dir, "port_budgets.tcl")}
        layouts[unit] = read_layout(unit, options.pnr_dir, options.synth_dir, sources)
        if layouts[unit][1]:
            print(f"budgets: {unit}: {layouts[unit][1]}, so its outputs have no valid arrival")

    # Compare the driver's arrival with the receiver's budget
    selected = set(options.units.split()) or units
    for unit in selected - units:
        errors.append(f"{unit} is not a laid-out unit of {options.top}")
    rows = []
    for signal in sorted(receivers):
        for driver_module, driver_port in sorted(drivers.get(signal, ())):
            for receiver_module, receiver_port in sorted(receivers[signal]):
                if driver_module not in units or receiver_module not in units or driver_module == receiver_module:
                    continue
                budget = input_budget(budgets[receiver_module], receiver_port)
                row = {"signal": signal, "driver": f"{driver_module}.{driver_port}",
                       "receiver": f"{receiver_module}.{receiver_port}", "budget": budget}
                checked = driver_module in selected or receiver_module in selected
                if budget is None:
                    errors.append(f"{row['receiver']} has no maximum input delay")
                    continue
                layout, reason = layouts[driver_module]
                if reason:
                    row["arrival_text"], row["margin_text"] = "none", reason
                    if checked:
                        errors.append(f"{signal}: {row['driver']} has no valid arrival ({reason})")
                elif driver_port in layout[1] and driver_port not in layout[0]:
                    row["arrival_text"], row["margin_text"] = "constant", "no path"
                elif driver_port not in layout[0]:
                    row["arrival_text"], row["margin_text"] = "none", "not in the report"
                    if checked:
                        errors.append(f"{signal}: {row['driver']} has no arrival in its report")
                else:
                    arrival = layout[0][driver_port]
                    margin = budget - arrival
                    row["arrival_text"], row["margin_text"] = f"{arrival:.1f}", f"{margin:.1f}"
                    if checked and margin < allowance:
                        errors.append(f"{signal}: {row['driver']} arrives at {arrival:.1f} ps, "
                                      f"{margin:.1f} ps before the budget of {row['receiver']}, "
                                      f"less than the {allowance:.0f} ps wire allowance")
                rows.append(row)

    # Name the signals that meet a cell of the top itself, which the top's own
    # constraints time
    for signal in sorted(set(drivers) | set(receivers)):
        modules = {module for module, _ in drivers.get(signal, set()) | receivers.get(signal, set())}
        if modules & units and modules - units:
            print(f"budgets: {signal} meets {', '.join(sorted(modules - units))} of the top, not checked here")

    # Report
    print(f"budgets: {'signal':<28} {'driver':<40} {'arrival':>8} {'receiver':<40} {'budget':>6} margin")
    for row in rows:
        print(f"budgets: {row['signal']:<28} {row['driver']:<40} {row['arrival_text']:>8} "
              f"{row['receiver']:<40} {row['budget']:>6.0f} {row['margin_text']}")
    if options.doc:
        write_doc(options.doc, rows, allowance)
    for error in errors:
        print(f"budgets: {error}")
    print(f"budgets: {len(rows)} signals between units, {len(errors)} failures")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
