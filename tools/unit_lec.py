#!/usr/bin/env python3
"""Equivalence of a routed unit netlist against its RTL."""

import os
import re
import shutil
import subprocess
import sys

CELL_GROUPS = [
    "AO_RVT_SS_nldm_211120.lib.gz",
    "INVBUF_RVT_SS_nldm_220122.lib.gz",
    "OA_RVT_SS_nldm_211120.lib.gz",
    "SEQ_RVT_SS_nldm_220123.lib",
    "SIMPLE_RVT_SS_nldm_211120.lib.gz",
]
MACROS = ["fakeram7_2048x39", "fakeram7_256x32", "fakeregfile_128x64"]
BUDGET_SECONDS = 1800


result_file = None


def fail(message):
    print(f"lec: {message}")
    if result_file:
        with open(result_file, "w") as handle:
            handle.write("not proved\n")
    sys.exit(1)


def sdc_clocks(sdc_file):
    clocks = re.findall(r"create_clock\b.*\[get_ports\s+\{?(\w+)\}?\]", open(sdc_file).read())
    if not clocks:
        fail(f"no clock found in {sdc_file}")
    return clocks


def main():
    if len(sys.argv) != 7:
        fail("expected UNIT FILE_LIST SDC NETLIST STAGES_DIR OUT_DIR")
    unit, file_list, sdc_file, netlist, stages_dir, out_dir = sys.argv[1:]

    # Leave the outcome in a file of its own for the sign-off table
    global result_file
    shutil.rmtree(os.path.realpath(out_dir), ignore_errors=True)
    os.makedirs(os.path.realpath(out_dir))
    result_file = os.path.join(os.path.realpath(out_dir), "result.txt")
    flow_home = os.environ.get("FLOW_HOME", "")
    if not flow_home:
        fail("FLOW_HOME is not set")
    for path in (file_list, sdc_file, netlist, stages_dir):
        if not os.path.exists(path):
            fail(f"{path} is missing")
    lib_dir = os.path.join(flow_home, "platforms/asap7/lib/NLDM")
    libs = [os.path.join(lib_dir, "asap7sc7p5t_" + group) for group in CELL_GROUPS]
    # RAM macros are black boxes on both sides, compared at their pins
    libs += [os.path.join(lib_dir, macro + ".lib") for macro in MACROS]
    for lib in libs:
        if not os.path.exists(lib):
            fail(f"library {lib} is missing")
    clocks = sdc_clocks(sdc_file)

    # The checker refuses inputs in its working folder and paths through links
    out_dir = os.path.realpath(out_dir)
    inputs = os.path.join(out_dir, "in")
    os.makedirs(inputs)
    shutil.copy(netlist, os.path.join(inputs, "net.v"))
    shutil.copytree(stages_dir, os.path.join(inputs, "stages"))

    # Write the RTL reference
    print(f"lec: writing the reference of {unit}")
    command = [os.environ.get("GATESYN", "gatesyn"), "ref", "--top", unit, "--ignore-assertions", "-o", os.path.join(inputs, "ref.v"),
               "--findings", os.path.join(inputs, "ref.findings")]
    for lib in libs:
        command += ["--lib", lib]
    command += ["-F", os.path.abspath(file_list)]
    if subprocess.run(command).returncode != 0:
        fail(f"the reference of {unit} could not be written")

    # Prove from any power-up of the netlist, with no reset assumed
    job = os.path.join(out_dir, "job.yaml")
    quoted = lambda items: "[" + ", ".join(f"'{item}'" for item in items) + "]"
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{unit}'",
        f"verilog_design2_top: '{unit}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {BUDGET_SECONDS}",
        "report_json: 'report.json'",
    ]
    # The reset stage's last flop drives the clears of the whole unit, and the
    # control rule finds no partner of its own for it, so the rule stays off in
    # every unit. syn/check_resets.py checks the clears and clocks instead.
    lines.append("control_rule: off")
    with open(job, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    print(f"lec: proving the routed {unit} against its RTL, clocks {' '.join(clocks)}")
    log_file = os.path.join(out_dir, "lec.log")
    with open(log_file, "w") as log:
        result = subprocess.run([os.environ.get("EQCHECK", "eqcheck"), "--config", "job.yaml"], cwd=out_dir, stdout=log, stderr=subprocess.STDOUT)
    verdicts = [line for line in open(log_file) if "Verdict:" in line]
    verdict = verdicts[-1].split("Verdict:", 1)[1].strip() if verdicts else "no verdict in the log"
    print(f"lec: {unit}: {verdict}")
    if result.returncode != 0 or not verdict.startswith("EQUIVALENT"):
        fail(f"{unit} is not proved equal to its RTL (exit {result.returncode}), see {log_file}")
    with open(result_file, "w") as handle:
        handle.write("proved\n")
    print(f"lec: {unit} proved")


if __name__ == "__main__":
    main()
