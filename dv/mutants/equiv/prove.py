#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original unit with a miter and SymbiYosys."""

import argparse
import csv
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "equiv"

# Proof settings per row
#   unequal:   flops, matched by cell name and output, that the two copies may hold unequal
#   converge:  cycles after a reset from which the unequal flops must agree as well
#   helper:    formal-only checks of the unequal flops, added inside the generated miter, and
#              any assumption on the inputs that they need
#   cut:       signals whose copies are proved equal, after which both copies read the original
#   harness:   a complete hand-written miter, used instead of the generated one
#   undefined: "zero" to read undefined bits as zero
#   slang:     extra read_slang options for the miter, such as a diagnostic kept as a warning
#   casts:     the type of each enum input, which the miter's plain vector cannot drive unconverted
PROOFS = {
    "14": {
        "top": "bw_slice_table_slots",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_slice_table_pkg.sv"],
        "undefined": "zero",
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "17": {
        "top": "bw_hit_router",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_rr_arb2.sv",
                  "rtl/bw_hit_router_pkg.sv", "rtl/bw_hit_router_window.sv",
                  "rtl/bw_hit_router_heads.sv", "rtl/bw_hit_router_skid.sv",
                  "rtl/bw_hit_router_target.sv", "rtl/bw_hit_router_stages.sv"],
        "unequal": [r"gold\.started_q\b", r"gold\.item_s1\[\d\]\.started\b",
                    r"gold\.u_stages\.item_s[23]\[\d\]\.prerun\b"],
        "casts": {"cfg_st_arm_policy": "bw_pkg::policy_e"},
        "helper": "router_started.sv",
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "20": {
        "top": "bw_page_assembly",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_page_assembly_wrq.sv"],
        "unequal": [r"gold\.walk_slot_q\b", r"gold\.walk_match_s2\b"],
        "cut": ["walk_finalize", "push_data", "slot_trunc_d"],
        "helper": "page_assembly_walk.sv",
        "depth": 2,
        "engine": "abc pdr",
    },
    "64": {
        "top": "bw_page_assembly",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_page_assembly_wrq.sv"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "78": {
        "top": "bw_watermark",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "slang": ["-Wno-error=index-oob"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "93": {
        "top": "bw_buffer_mgr_release",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_fifo.sv"],
        "slang": ["-Wno-error=index-oob"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "80": {
        "top": "bw_admission",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "slang": ["-Wno-error=index-oob"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "22": {
        "top": "bw_link_rx",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_crc16.sv",
                  "rtl/sim_models/fakeregfile_128x64.sv", "rtl/bw_ram_2p.sv",
                  "rtl/bw_link_rx_fifo.sv"],
        "unequal": [r"gold\.(accepted_update_q|accepted_time_q|behind_held_s4|capture_idle_bad_s5)\b"],
        "helper": "link_rx_accepted_update.sv",
        "depth": 4,
        "engine": "smtbmc yices",
    },
    "25": {
        "top": "bw_config_validate",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "harness": "config_validate_outcome.sv",
        "unequal": [r"."],
        "depth": 3,
        "engine": "smtbmc yices",
    },
    "43": {
        "top": "bw_watermark",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "harness": "watermark_oldest_reset.sv",
        "unequal": [r"gold\.(oldest_q|id_s[123]|ticks_s1|mask_s1|before_pick_s1|beyond_pick_s1|"
                    r"offset_s1|"
                    r"ready_s2|live_s2|all_ready_s3|any_live_s3|close_id_s4)\b"],
        "depth": 2,
        "engine": "smtbmc bitwuzla",
    },
    "59": {
        "top": "bw_watermark",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "harness": "watermark_forecast_load.sv",
        "unequal": [r"gold\.(fc_end_s1|fc_newest_s1|end_left_s2|depth_low_s2|depth_high_s2|end_cycles_s3|"
                    r"depth_cycles_s3|fc_waiting_s3|end_term_s4|lead_term_s4|end_group_s5|"
                    r"lead_group_s5|end_max_s6|lead_min_s6|forecast_s7)\b"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "53": {
        "top": "bw_formatter_walk",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_formatter_pkg.sv", "rtl/bw_fifo.sv"],
        "harness": "formatter_walk_chase_reset.sv",
        "unequal": [r"gold\.(chase_q|tag_push_data_q|u_tags\.g_head\.head_q)\b"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "61": {
        "top": "bw_formatter",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_formatter_pkg.sv",
                  "rtl/bw_fifo.sv", "rtl/bw_crc32.sv",
                  "rtl/bw_formatter_pairs.sv", "rtl/bw_formatter_walk.sv",
                  "rtl/bw_formatter_filter.sv", "rtl/bw_formatter_emit.sv"],
        "harness": "formatter_request_default.sv",
        "unequal": [r"gold\.(fmt_bm_req|req_spare_q)\b"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "62": {
        "top": "bw_formatter_walk",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_formatter_pkg.sv", "rtl/bw_fifo.sv"],
        "unequal": [r"gold\.next_missing_stale_q\b"],
        "converge": 1,
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "66": {
        "top": "bw_hit_router_target",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv", "rtl/bw_hit_router_pkg.sv"],
        "unequal": [r"gold\.(target_id_q|match_q)\b"],
        "casts": {"cfg_st_arm_policy": "bw_pkg::policy_e"},
        "helper": "router_target_id.sv",
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "70": {
        "top": "bw_uplink_sched_slice",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "harness": "uplink_slice_last.sv",
        "unequal": [r"gold\.slot_last_q\b"],
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "39": {
        "top": "bw_trigger_matcher",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "unequal": [r"gold\.cursor_q\b"],
        "helper": "matcher_cursor_reset.sv",
        "depth": 2,
        "engine": "smtbmc yices",
    },
    "40": {
        "top": "bw_trigger_matcher",
        "files": ["rtl/bw_pkg.sv", "rtl/bw_reset_stage.sv"],
        "unequal": [r"gold\.last_end_room_q\b"],
        "helper": "matcher_end_room_reset.sv",
        "depth": 2,
        "engine": "smtbmc yices",
    },
}

FLOP_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe",
              "$dffsr", "$dffsre"}
ASYNC_FLOPS = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}


def progress(message):
    print(f"prove: {message}", flush=True)


def read_row(row_id):
    with TABLE.open(newline="") as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if row["id"] == row_id:
                return row
    sys.exit(f"prove: no row {row_id} in {TABLE.relative_to(ROOT)}")


def run(command, log, cwd, timeout=None):
    # Run in a session of its own so that a time-out also stops the solvers sby started
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            return None


def make_mutant(row, setup, folder):
    """Copy the unit's file, apply the row and rename the module."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            sys.exit(f"prove: line of row {row['id']} not found in {row['file']}")
        number = found[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    top = setup["top"]
    source, count = re.subn(rf"\bmodule\s+{top}\b", f"module {top}_mutant", "".join(lines))
    if count != 1:
        sys.exit(f"prove: module {top} not found in {row['file']}")
    mutant = folder / f"{top}_mutant.sv"
    mutant.write_text(source)
    progress(f"mutant written to {mutant.relative_to(ROOT)} (line {number}: {row['new']})")
    return mutant


def unit_ports(row, setup, folder):
    """Names, directions and widths of the unit's ports, read back from Yosys."""
    files = [str(ROOT / name) for name in setup["files"]] + [str(ROOT / row["file"])]
    script = f"read_slang {' '.join(files)} --top {setup['top']}; write_json ports.json"
    if run(["yosys", "-q", "-p", script], folder / "ports.log", folder) != 0:
        sys.exit(f"prove: Yosys could not read {setup['top']}, see {folder / 'ports.log'}")
    module = json.loads((folder / "ports.json").read_text())["modules"][setup["top"]]
    return [(name, port["direction"], len(port["bits"])) for name, port in module["ports"].items()]


def write_miter(row, setup, folder, ports):
    """A wrapper with both copies on the same inputs and their outputs compared."""
    top = setup["top"]
    inputs = [port for port in ports if port[1] == "input" and port[0] != "clk"]
    outputs = [port for port in ports if port[1] == "output"]
    text = ["module equiv_miter (", "    input logic clk"]
    text += [f",\n    input logic [{width - 1}:0] {name}" for name, _, width in inputs]
    text += [");", ""]
    for name, _, width in outputs:
        text.append(f"  logic [{width - 1}:0] gold_{name};")
        text.append(f"  logic [{width - 1}:0] gate_{name};")
    for instance, module in (("gold", top), ("gate", f"{top}_mutant")):
        connections = ["      .clk(clk)"]
        casts = setup.get("casts", {})
        connections += [f"      .{name}({casts[name]}'({name}))" if name in casts else
                        f"      .{name}({name})" for name, _, _ in inputs]
        connections += [f"      .{name}({instance}_{name})" for name, _, _ in outputs]
        text += ["", f"  {module} {instance} (", ",\n".join(connections), "  );"]
    converge = setup.get("converge", 255)
    text += [
        "",
        "  logic started_q = 1'b0;",
        "  logic [7:0] since_reset_q = '0;",
        "  (* keep *) logic first_cycle;",
        "  (* keep *) logic converged;",
        "",
        "  always_ff @(posedge clk) begin",
        "    started_q <= 1'b1;",
        "    if (!rst_n) since_reset_q <= 8'd1;",
        "    else if (since_reset_q != 8'hff) since_reset_q <= since_reset_q + 8'd1;",
        "  end",
        "",
        "  assign first_cycle = !started_q;",
        f"  assign converged = rst_n && since_reset_q > 8'd{converge};",
        "",
        "  always_comb begin",
        "    if (first_cycle) assume (!rst_n);",
    ]
    text += [f"    assert (gold_{name} == gate_{name});" for name, _, _ in outputs]
    text.append("  end")
    if setup.get("helper"):
        text += ["", (HERE / setup["helper"]).read_text().rstrip()]
    text += ["", "endmodule", ""]
    miter = folder / "equiv_miter.sv"
    miter.write_text("\n".join(text))
    return miter


def parse_flops(lines):
    """Every flop cell of a flat RTLIL module: first and last line, type, name, D and Q."""
    flops = []
    cell = None
    for number, line in enumerate(lines):
        words = line.split()
        if words[:1] == ["cell"]:
            # Take the cell's attribute lines with it, or a removed cell leaves them dangling
            first = number
            while first > 0 and lines[first - 1].split()[:1] == ["attribute"]:
                first -= 1
            cell = {"first": first, "type": words[1], "name": words[2]}
        elif words[:1] == ["end"] and cell:
            if cell["type"] in FLOP_TYPES and "Q" in cell:
                cell["last"] = number
                flops.append(cell)
            cell = None
        elif cell and words[:1] == ["connect"] and words[1] in ("\\D", "\\Q"):
            cell[words[1][1:]] = line.split(words[1], 1)[1].strip()
    return flops


def equality_cells(index, left, right, enable, kind, widths):
    equal = f"$equiv_eq_{kind}_{index}"
    width = sigspec_width(left, widths)
    return [
        f"  wire {equal}",
        f"  cell $eq $equiv_eq_cell_{kind}_{index}",
        "    parameter \\A_SIGNED 0",
        "    parameter \\B_SIGNED 0",
        f"    parameter \\A_WIDTH {width}",
        f"    parameter \\B_WIDTH {width}",
        "    parameter \\Y_WIDTH 1",
        f"    connect \\A {left}",
        f"    connect \\B {right}",
        f"    connect \\Y {equal}",
        "  end",
        f"  cell ${'assume' if kind == 'init' else 'assert'} $equiv_{kind}_{index}",
        f"    connect \\A {equal}",
        f"    connect \\EN {enable}",
        "  end",
    ]


def cut_signals(lines, names, widths):
    """Feed the mutant's readers of each named signal from the original's copy, and assert the
    two copies equal. The mutant's own driver stays in place for that check."""
    outputs = ("\\Y", "\\Q")
    cells = []
    for index, name in enumerate(names):
        gate = re.compile(rf"\\gate\.{re.escape(name)}(?=\s|$)")
        for number, line in enumerate(lines):
            words = line.split()
            if words[:1] != ["connect"]:
                continue
            if line.startswith("    ") and words[1] not in outputs:
                lines[number] = line[:line.index(words[1]) + len(words[1])] + \
                    gate.sub(f"\\\\gold.{name}", line[line.index(words[1]) + len(words[1]):])
            elif not line.startswith("    "):
                driven = line.index(words[1]) + len(words[1])
                lines[number] = line[:driven] + gate.sub(f"\\\\gold.{name}", line[driven:])
        cells += equality_cells(index, f"\\gold.{name}", f"\\gate.{name}", "1'1", "cut", widths)
    return cells


def add_pair_checks(rtlil, setup):
    """Pair the flops of the two copies. A pair that must always hold equal values is merged
    into the original's flop, and its two next-state values are asserted equal, which proves
    the merge by induction and lets Yosys share all logic the mutant does not reach. The
    registers a mutant may leave unequal stay apart, start equal where they have no reset,
    and are checked after convergence or by the helper."""
    lines = rtlil.read_text().splitlines()
    widths = signal_widths(lines)
    flops = parse_flops(lines)
    gate_flops = {flop["Q"]: flop for flop in flops if "\\gate." in flop["Q"]}
    unequal = setup.get("unequal", [])
    converge = setup.get("converge")
    cells = []
    removed = set()
    merged = apart = 0
    for index, flop in enumerate(flops):
        if "\\gold." not in flop["Q"]:
            continue
        partner = gate_flops.get(flop["Q"].replace("\\gold.", "\\gate."))
        if not partner or partner["type"] != flop["type"]:
            sys.exit(f"prove: no partner for flop {flop['Q']}")
        label = flop["name"] + " " + flop["Q"]
        if not any(re.search(pattern, label) for pattern in unequal):
            removed.update(range(partner["first"], partner["last"] + 1))
            cells.append(f"  connect {partner['Q']} {flop['Q']}")
            cells += equality_cells(index, flop["D"], partner["D"], "1'1", "next", widths)
            merged += 1
            continue
        apart += 1
        if flop["type"] not in ASYNC_FLOPS:
            cells += equality_cells(index, flop["Q"], partner["Q"], "\\first_cycle", "init", widths)
        if converge is not None:
            cells += equality_cells(index, flop["Q"], partner["Q"], "\\converged", "state", widths)
    if setup.get("cut"):
        cells += cut_signals(lines, setup["cut"], widths)
        progress(f"cut at {', '.join(setup['cut'])}")
    progress(f"{merged + apart} flop pairs: {merged} merged, {apart} kept apart")
    kept = [line for number, line in enumerate(lines) if number not in removed]
    return kept, cells


def signal_widths(lines):
    widths = {}
    for line in lines:
        words = line.split()
        if words[:1] == ["wire"]:
            width = 1
            if "width" in words:
                width = int(words[words.index("width") + 1])
            widths[words[-1]] = width
    return widths


def sigspec_width(signal, widths):
    total = 0
    for part in re.findall(r"(\\\S+|\$\S+)(?:\s+\[(\d+)(?::(\d+))?\])?|(\d+)'[01xz]+", signal):
        name, high, low, constant = part
        if constant:
            total += int(constant)
        elif high and low:
            total += int(high) - int(low) + 1
        elif high:
            total += 1
        else:
            total += widths[name]
    return total


def build_rtlil(row, setup, folder, mutant, miter):
    files = [str(ROOT / name) for name in setup["files"]] + [str(ROOT / row["file"]), str(mutant),
                                                            str(miter)]
    undefined = "setundef -zero; " if setup.get("undefined") == "zero" else ""
    options = "".join(f" {option}" for option in setup.get("slang", []))
    # The harness is read from a copy, so its includes are looked up beside the original
    script = (f"read_slang {' '.join(files)} -I {HERE} --top equiv_miter{options}; "
              f"hierarchy -top equiv_miter; proc; flatten; memory; {undefined}opt_clean; "
              f"write_rtlil flat.il")
    progress("elaborating the miter")
    if run(["yosys", "-q", "-p", script], folder / "elaborate.log", folder) != 0:
        sys.exit(f"prove: elaboration failed, see {folder / 'elaborate.log'}")
    flat = folder / "flat.il"
    lines, cells = add_pair_checks(flat, setup)
    text = "\n".join(cells)
    end = max(index for index, line in enumerate(lines) if line.strip() == "end")
    checked = folder / "miter.il"
    checked.write_text("\n".join(lines[:end] + [text] + lines[end:]) + "\n")
    return checked


def harness_rtlil(row, setup, folder, mutant):
    miter = folder / "equiv_miter.sv"
    shutil.copyfile(HERE / setup["harness"], miter)
    return build_rtlil(row, setup, folder, mutant, miter)


def write_sby(setup, folder, rtlil):
    mode = "prove"
    engine = setup["engine"]
    text = f"""[options]
mode {mode}
depth {setup['depth']}

[engines]
{engine}

[script]
read_rtlil {rtlil.name}
prep -top equiv_miter

[files]
{rtlil.name}
"""
    sby = folder / "equiv.sby"
    sby.write_text(text)
    return sby


def prove(row_id, timeout):
    row = read_row(row_id)
    if row_id not in PROOFS:
        sys.exit(f"prove: no proof set up for row {row_id}")
    setup = PROOFS[row_id]
    folder = WORK / row_id
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    progress(f"row {row_id}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}'")

    mutant = make_mutant(row, setup, folder)
    if setup.get("harness"):
        rtlil = harness_rtlil(row, setup, folder, mutant)
    else:
        ports = unit_ports(row, setup, folder)
        progress(f"{setup['top']}: {len(ports)} ports")
        miter = write_miter(row, setup, folder, ports)
        rtlil = build_rtlil(row, setup, folder, mutant, miter)
    sby = write_sby(setup, folder, rtlil)

    progress(f"running sby ({setup['engine']}, depth {setup['depth']}, limit {timeout} s)")
    started = time.monotonic()
    code = run(["sby", "-f", sby.name], folder / "sby.log", folder, timeout)
    seconds = time.monotonic() - started
    log = (folder / "sby.log").read_text(errors="replace")
    status = re.findall(r"DONE \((\w+), rc=\d+\)", log)
    if code is None:
        outcome = "undecided (time-out)"
    elif status and status[-1] == "PASS":
        outcome = "proved"
    elif status and status[-1] == "FAIL":
        outcome = "failed"
    else:
        outcome = f"undecided ({status[-1] if status else 'no result'})"
    progress(f"row {row_id}: {outcome} in {seconds:.0f} s, log in {(folder / 'sby.log').relative_to(ROOT)}")
    for line in log.splitlines():
        if "failed" in line.lower() and ("assert" in line.lower() or "trace" in line.lower()):
            progress(line.strip())
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="+", help="row ids from mutants.tsv")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit per proof in s")
    args = parser.parse_args()
    outcomes = {row_id: prove(row_id, args.timeout) for row_id in args.ids}
    for row_id, outcome in outcomes.items():
        progress(f"summary: row {row_id} {outcome}")
    return 0 if all(outcome == "proved" for outcome in outcomes.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
