#!/usr/bin/env python3
"""Sign-off check of a unit layout from the flow's reports."""

import os
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")


def read_figures(report):
    figures = {"untimed": [], "unloaded": [], "constant": [], "arrival": {}}
    for number, line in enumerate(open(report), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "port" and len(words) == 3 and words[1] in ("untimed_max", "untimed_min"):
            figures["untimed"].append(f"{words[2]} ({words[1]})")
            continue
        if words[0] == "port" and len(words) == 4 and words[1] == "arrival":
            try:
                figures["arrival"][words[2]] = float(words[3])
            except ValueError:
                raise ValueError(f"{report}:{number}: '{words[3]}' is not a number") from None
            continue
        if words[0] == "port" and len(words) == 3 and words[1] in ("unloaded", "constant"):
            figures[words[1]].append(words[2])
            continue
        if words[0] == "slack" and len(words) == 4:
            key = f"{words[1]} {words[2]}"
            value = words[3]
        elif words[0] in ("nets", "area", "latency") and len(words) == 3:
            key = f"{words[0]} {words[1]}"
            value = words[2]
        elif words[0] in ("utilization", "cells") and len(words) == 2:
            key = words[0]
            value = words[1]
        else:
            raise ValueError(f"{report}:{number}: cannot parse '{line.strip()}'")
        try:
            figures[key] = float(value)
        except ValueError:
            raise ValueError(f"{report}:{number}: '{value}' is not a number") from None
    return figures


def count_drc(report):
    # The router writes one 'violation type' record per violation
    lines = [line for line in open(report) if line.strip()]
    count = sum(1 for line in lines if re.match(r"\s*violation type", line))
    if lines and count == 0:
        raise ValueError(f"{report}: no violation record found in {len(lines)} lines")
    return count


def check(work_dir):
    unit = os.path.basename(os.path.normpath(work_dir))
    reports = os.path.join(work_dir, "reports", PLATFORM, unit, VARIANT)
    results = os.path.join(work_dir, "results", PLATFORM, unit, VARIANT)
    errors = []
    figures = {}

    # Collect the reports
    needed = {
        "signoff": os.path.join(reports, "6_signoff.rpt"),
        "drc": os.path.join(reports, "5_route_drc.rpt"),
        "repair_drc": os.path.join(reports, "6_hold_route_drc.rpt"),
        "netlist": os.path.join(results, "6_final.v"),
        "layout": os.path.join(results, "6_final.gds"),
    }
    for name, path in needed.items():
        if not os.path.isfile(path):
            errors.append(f"{path} is missing")
    if errors:
        return unit, None, errors

    try:
        figures = read_figures(needed["signoff"])
        figures["drc"] = count_drc(needed["drc"])
        figures["repair drc"] = count_drc(needed["repair_drc"])
    except ValueError as error:
        return unit, None, [str(error)]

    # Check every figure
    expected = [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    expected += ["nets routed", "nets unrouted", "area cells", "area core", "utilization", "cells",
                 "latency clk_top", "latency clk_top_hold"]
    for key in expected:
        if key not in figures:
            errors.append(f"{key} is not in {needed['signoff']}")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures.get(f"{kind} {corner}")
            if slack is not None and slack < 0:
                errors.append(f"negative {kind} slack at {corner}: {slack:.1f} ps")
    if figures.get("nets unrouted", 0) > 0:
        errors.append(f"{figures['nets unrouted']:.0f} nets are not routed")
    if figures.get("nets routed", 0) == 0:
        errors.append("no routed net is reported")
    if figures["untimed"]:
        errors.append(f"{len(figures['untimed'])} ports without a timed path: "
                      + ", ".join(figures["untimed"][:8]))
    if figures["unloaded"]:
        print(f"signoff: {unit}: {len(figures['unloaded'])} inputs that nothing reads, not timed: "
              + ", ".join(figures["unloaded"][:8]))
    if figures["constant"]:
        print(f"signoff: {unit}: {len(figures['constant'])} outputs tied to a constant, not timed: "
              + ", ".join(figures["constant"][:8]))
    if figures["drc"] > 0:
        errors.append(f"{figures['drc']} router DRC violations in {needed['drc']}")
    if figures["repair drc"] > 0:
        errors.append(f"{figures['repair drc']} router DRC violations in {needed['repair_drc']}")
    return unit, figures, errors


def row(unit, figures):
    if figures is None:
        return f"{unit:<20} no figures"
    return (f"{unit:<20} {figures.get('cells', 0):>7.0f} {figures.get('area cells', 0):>9.1f} "
            f"{figures.get('utilization', 0):>5.1f} "
            + " ".join(f"{figures.get(f'{kind} {corner}', float('nan')):>8.1f}"
                       for corner in CORNERS for kind in ("setup", "hold"))
            + f" {figures.get('drc', 0) + figures.get('repair drc', 0):>4.0f}")


def own_tree(work_dir):
    """The unit's own clock tree at WC, as the tree hook printed it last."""
    trees = re.findall(r"clock_tree_latency: \d+ sinks, own tree ([\d.]+) ps at WC",
                       open(os.path.join(work_dir, "flow.log")).read()) \
        if os.path.isfile(os.path.join(work_dir, "flow.log")) else []
    return float(trees[-1]) if trees else None


def first_line(path, default):
    if not os.path.isfile(path):
        return default
    lines = [line.strip() for line in open(path) if line.strip()]
    return lines[0] if lines else default


def synthesis_cells(synth_dir, unit):
    path = os.path.join(synth_dir, unit, "results.rpt")
    if not os.path.isfile(path):
        return None
    for line in open(path):
        words = line.split()
        if words[:1] == ["cells"] and len(words) == 2:
            return float(words[1])
    raise ValueError(f"{path}: no cell count")


RESULTS_BEGIN = ".. begin generated results table"
RESULTS_END = ".. end generated results table"
RESULTS_HEADER = ["Unit", "Cells after synthesis", "Cells after layout", "Cell area (um²)", "Utilization",
                  "Setup WC", "Hold WC", "Setup BC", "Hold BC", "DRC", "Own tree WC", "Routed clk_top",
                  "Routed clk_top_hold", "Sign-off", "Proof", "Reset check"]


def results_rows(pnr_dir, synth_dir):
    """One row of the results table for every unit layout in the build folder."""
    rows = []
    for unit in sorted(os.listdir(pnr_dir)):
        work_dir = os.path.join(pnr_dir, unit)
        if not os.path.isdir(os.path.join(work_dir, "reports")):
            continue
        _, figures, errors = check(work_dir)
        if figures is None:
            finished = os.path.isfile(os.path.join(work_dir, "results", PLATFORM, unit, VARIANT, "6_final.v"))
            rows.append([f"``{unit}``"] + ["none"] * 12 + ["fails" if finished else "no layout"]
                        + ["not run"] * 2)
            continue
        cells = synthesis_cells(synth_dir, unit)
        tree = own_tree(work_dir)
        lec = os.path.join(work_dir, "lec")
        figure = lambda key, form: "none" if figures.get(key) is None else form.format(figures[key])
        figures["drc total"] = figures["drc"] + figures["repair drc"]
        rows.append([f"``{unit}``", "none" if cells is None else f"{cells:,.0f}", figure("cells", "{:,.0f}"),
                     figure("area cells", "{:,.1f}"), figure("utilization", "{:.1f}%")]
                    + [figure(f"{kind} {corner}", "{:.1f}") for corner in CORNERS for kind in ("setup", "hold")]
                    + [figure("drc total", "{:.0f}"), "none" if tree is None else f"{tree:.1f}",
                       figure("latency clk_top", "{:.1f}"), figure("latency clk_top_hold", "{:.1f}"),
                       "fails" if errors else "passes",
                       first_line(os.path.join(lec, "result.txt"), "not run"),
                       first_line(os.path.join(lec, "resets.txt"), "not run")])
    return rows


RESULTS_INTRO = ["The table below is generated by ``syn/check_signoff.py`` at the end of ``make pnr``, from",
                 "every unit layout in the build folder. Slacks, trees and clock latencies are in ps."]


def write_results_table(doc, rows, intro=RESULTS_INTRO):
    """Rewrite the generated results table of the sign-off guide."""
    widths = [max(len(str(item)) for item in column) for column in zip(RESULTS_HEADER, *rows)]
    rule = "  ".join("=" * width for width in widths)
    line = lambda items: "  ".join(item.ljust(width) for item, width in zip(items, widths)).rstrip()
    lines = [RESULTS_BEGIN, ""] + intro + ["", rule, line(RESULTS_HEADER), rule]
    lines += [line(row) for row in rows]
    lines += [rule, "", RESULTS_END]
    text = open(doc).read()
    if text.count(RESULTS_BEGIN) != 1 or text.count(RESULTS_END) != 1:
        raise ValueError(f"{doc} must hold the results table markers once each")
    start = text.index(RESULTS_BEGIN)
    stop = text.index(RESULTS_END) + len(RESULTS_END)
    with open(doc, "w") as handle:
        handle.write(text[:start] + "\n".join(lines) + text[stop:])
    print(f"signoff: results table of {len(rows)} units written to {doc}")


def write_doc(doc, pnr_dir, synth_dir):
    write_results_table(doc, results_rows(pnr_dir, synth_dir))


def main():
    arguments = sys.argv[1:]
    doc = None
    synth_dir = None
    if arguments[:1] == ["--doc"] and len(arguments) >= 3:
        doc, synth_dir = arguments[1], arguments[2]
        arguments = arguments[3:]
    if not arguments:
        print("signoff: expected [--doc DOC SYNTH_DIR] and one or more unit layout folders")
        return 1
    header = (f"{'unit':<20} {'cells':>7} {'area um2':>9} {'util':>5} "
              + " ".join(f"{kind + ' ' + corner:>8}" for corner in CORNERS for kind in ("setup", "hold"))
              + f" {'drc':>4}")
    print(f"signoff: {header}")
    failed = 0
    for work_dir in arguments:
        unit, figures, errors = check(work_dir)
        print(f"signoff: {row(unit, figures)}")
        for error in errors:
            print(f"signoff: {unit}: {error}")
        if errors:
            failed += 1
    passed = len(arguments) - failed
    print(f"signoff: {passed} passed, {failed} failed")
    if doc:
        try:
            write_doc(doc, os.path.dirname(os.path.normpath(arguments[0])), synth_dir)
        except ValueError as error:
            print(f"signoff: {error}")
            return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
