#!/usr/bin/env python3
"""Synthesis report summary."""

import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_report(folder, name):
    path = folder / name
    if not path.is_file():
        raise ReportError(f"{name} is missing")
    lines = [line.rstrip("\n") for line in path.read_text().splitlines()]
    return [line for line in lines if line and not line.startswith("#")]


# Totals from report_results
def parse_results(folder):
    wanted = {
        "cells": r"cells (\d+)",
        "registers": r"registers (\d+)",
        "area": r"area ([0-9.]+)",
        "worst": r"worst slack (-?[0-9.]+)",
        "total": r"total negative slack (-?[0-9.]+)",
    }
    found = {}
    for line in read_report(folder, "results.rpt"):
        for key, pattern in wanted.items():
            match = re.fullmatch(pattern, line.strip())
            if match:
                found[key] = float(match.group(1))
    missing = [key for key in wanted if key not in found]
    if missing:
        raise ReportError(f"results.rpt has no line for {', '.join(missing)}")
    return found


# The layout-estimate slack of FLOW-040 in the run log
def parse_estimate(folder):
    for line in read_report(folder, "synth.log"):
        if "[FLOW-040]" not in line:
            continue
        missed = re.search(r"the clock of \d+ ps is missed by (\d+) ps", line)
        met = re.search(r"the clock of \d+ ps is met with (\d+) ps to spare", line)
        if missed:
            return -float(missed.group(1))
        if met:
            return float(met.group(1))
        raise ReportError(f"cannot parse the FLOW-040 line: {line}")
    raise ReportError("synth.log has no FLOW-040 line")


def check_log(folder):
    problems = []
    for line in read_report(folder, "synth.log"):
        if line.startswith("ERROR") or "[SDC-002]" in line:
            problems.append(line)
    if problems:
        raise ReportError("the run log reports errors or constraints that were not applied:\n  "
                          + "\n  ".join(problems))


def parse_groups(folder):
    lines = read_report(folder, "critical_groups.rpt")
    if len(lines) < 2:
        raise ReportError("critical_groups.rpt has no header")
    margin = re.fullmatch(r"margin (-?[0-9.]+)", lines[0])
    header = re.fullmatch(r"critical groups (\d+)", lines[1])
    if not margin or not header:
        raise ReportError(f"critical_groups.rpt: cannot parse the header: {lines[0]} / {lines[1]}")
    groups = []
    for line in lines[2:]:
        match = re.fullmatch(r"group (\S+) ends (\d+) slack (-?[0-9.]+)", line)
        if not match:
            raise ReportError(f"critical_groups.rpt: cannot parse: {line}")
        groups.append({"group": match.group(1), "ends": int(match.group(2)),
                       "slack": float(match.group(3))})
    if len(groups) != int(header.group(1)):
        raise ReportError(f"critical_groups.rpt names {header.group(1)} groups but lists {len(groups)}")
    return float(margin.group(1)), groups


# One block per path from report_checks
def parse_paths(folder):
    paths = []
    current = None
    port_line = re.compile(r"\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+\d+\s+[0-9.]+\s+[0-9.]+\s+\S+ \(port\) \S+")
    cell_line = re.compile(r"\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+\d+\s+[0-9.]+\s+[0-9.]+\s+(\S+ -> \S+)\s+\((\S+)\)\s+\S+")
    for line in read_report(folder, "critical_paths.rpt"):
        if line.startswith("Endpoint "):
            match = re.fullmatch(r"Endpoint (\S+), slack (-?[0-9.]+)", line)
            if not match:
                raise ReportError(f"critical_paths.rpt: cannot parse: {line}")
            current = {"end": match.group(1), "slack": float(match.group(2)), "cells": []}
            paths.append(current)
        elif current is None:
            raise ReportError(f"critical_paths.rpt: line before the first endpoint: {line}")
        elif line.startswith("Startpoint "):
            match = re.fullmatch(r"Startpoint (\S+), (rising|falling) edge of (\S+)", line)
            if not match:
                raise ReportError(f"critical_paths.rpt: cannot parse: {line}")
            current["start"] = match.group(1)
        elif re.match(r"\s+delay\s+time\s+fanout", line):
            continue
        elif re.fullmatch(r"\s*-?[0-9.]+\s+-?[0-9.]+\s+input delay and latency", line):
            continue
        elif port_line.fullmatch(line):
            continue
        elif re.search(r"\s(arrival at|required|slack)\b", line):
            if "slack" in line and not re.fullmatch(r"\s*-?[0-9.]+\s+slack \((violated|met)\)", line):
                raise ReportError(f"critical_paths.rpt: cannot parse: {line}")
        else:
            match = cell_line.match(line)
            if not match:
                raise ReportError(f"critical_paths.rpt: cannot parse: {line}")
            current["cells"].append(match.group(2))
    for path in paths:
        if "start" not in path or not path["cells"]:
            raise ReportError(f"critical_paths.rpt: the path to {path['end']} is incomplete")
    return paths


# Module of each instance, from the RTL's instantiations
def instance_map(rtl_folder):
    modules = {}
    for source in sorted(rtl_folder.rglob("*.sv")):
        text = re.sub(r"//[^\n]*", "", source.read_text())
        for body in re.finditer(r"\bmodule\s+(\w+)(.*?)\bendmodule\b", text, re.S):
            children = {}
            for match in re.finditer(r"\b((?:bw|fakeram7|fakeregfile)_\w+)\s*(#\s*\()?", body.group(2)):
                position = match.end()
                if match.group(2):
                    depth = 1
                    while depth and position < len(body.group(2)):
                        depth += {"(": 1, ")": -1}.get(body.group(2)[position], 0)
                        position += 1
                name = re.match(r"\s*(\w+)\s*\(", body.group(2)[position:])
                if name:
                    children[name.group(1)] = match.group(1)
            modules[body.group(1)] = children
    return modules


def owner(name, top, modules):
    cell = name.split("/")[0]
    parts = [re.sub(r"\[[^\]]*\]", "", part) for part in cell.split(".")]
    module = top
    for part in parts[:-1]:
        module = modules.get(module, {}).get(part, module)
    return module


def strip(name):
    return re.sub(r"\$_[A-Z0-9_]+", "", name)


def main():
    if len(sys.argv) != 4:
        print("usage: synth_summary.py REPORT_DIR RTL_DIR TOP", file=sys.stderr)
        return 2
    folder, rtl_folder, top = Path(sys.argv[1]), Path(sys.argv[2]), sys.argv[3]
    try:
        check_log(folder)
        results = parse_results(folder)
        estimate = parse_estimate(folder)
        margin, groups = parse_groups(folder)
        paths = parse_paths(folder)
    except ReportError as error:
        print(f"synth: {error}", file=sys.stderr)
        return 1
    if len(paths) != len(groups):
        print(f"synth: {len(groups)} critical groups but {len(paths)} paths", file=sys.stderr)
        return 1
    modules = instance_map(rtl_folder)

    # Totals
    lines = [
        f"cells              {int(results['cells'])} ({int(results['registers'])} registers)",
        f"area               {results['area']:.1f} um2",
        f"worst setup slack  {results['worst']:.1f} ps (slow corner, ideal clocks, no repair)",
        f"total neg. slack   {results['total']:.1f} ps",
        f"layout estimate    {estimate:+.0f} ps against the clock",
        f"failing groups     {sum(1 for group in groups if group['slack'] < 0)}",
        f"groups within {margin:.0f} ps {len(groups)}",
    ]

    # Paths within the margin by the module that holds the end
    by_module = {}
    for group, path in zip(groups, paths):
        module = owner(path["end"], top, modules)
        by_module.setdefault(module, []).append((group, path))
    for module in sorted(by_module, key=lambda key: min(g["slack"] for g, _ in by_module[key])):
        lines.append("")
        lines.append(f"{module}")
        for group, path in by_module[module]:
            start_module = owner(path["start"], top, modules)
            lines.append(f"  slack {path['slack']:8.1f}  levels {len(path['cells']) - 1:3d}  "
                         f"ends {group['ends']:6d}  {group['group']}")
            lines.append(f"      from {strip(path['start'])} ({start_module})")
            lines.append(f"      to   {strip(path['end'])}")

    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    print(text, end="")

    # Fail on a missed clock, and on a group list that disagrees with the worst slack
    failing = [group for group in groups if group["slack"] < 0]
    if results["worst"] >= 0 and failing:
        print(f"synth: worst setup slack {results['worst']:.1f} ps, but critical_groups.rpt "
              f"lists {len(failing)} failing groups", file=sys.stderr)
        return 1
    if results["worst"] < 0:
        print(f"synth: the netlist misses the clock at the slow corner, worst setup slack "
              f"{results['worst']:.1f} ps in {len(failing)} failing groups", file=sys.stderr)
        return 1
    print(f"synth: the netlist meets the clock at the slow corner with "
          f"{results['worst']:.1f} ps to spare")
    return 0


if __name__ == "__main__":
    sys.exit(main())
