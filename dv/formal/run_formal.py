#!/usr/bin/env python3
"""Run the SymbiYosys proofs of dv/formal and report each one as it finishes."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

# Proofs in the order they are reported
#   sby:     the .sby file in this folder
#   task:    the task of that file to run, whose mode and depth are reported
#   limit:   wall-clock limit in seconds, after which the proof fails
PROOFS = [
    {"name": "free_list", "sby": "free_list.sby", "task": "kind", "limit": 300},
    {"name": "free_list_cover", "sby": "free_list.sby", "task": "cover", "limit": 300},
    {"name": "slice_order", "sby": "slice_order.sby", "task": "bmc", "limit": 400},
    {"name": "slice_order_cover", "sby": "slice_order.sby", "task": "cover", "limit": 300},
    {"name": "closure", "sby": "closure.sby", "task": "kind", "limit": 300},
    {"name": "closure_cover", "sby": "closure.sby", "task": "cover", "limit": 300},
]

# Commands every proof needs, and the solvers named by the engines
TOOLS = ["sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2", "bitwuzla"]


def progress(message):
    print(f"formal: {message}", flush=True)


def check_tools():
    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    for tool in missing:
        progress(f"{tool} is not on PATH")
    if "yosys" not in missing:
        result = subprocess.run(["yosys", "-q", "-p", "help read_slang"], capture_output=True,
                                text=True, stdin=subprocess.DEVNULL)
        if result.returncode != 0:
            progress("yosys has no read_slang command")
            missing.append("read_slang")
    return not missing


def option(sby, task, name):
    """Value of an option for one task of a .sby file, or None."""
    value = None
    section = None
    for line in (HERE / sby).read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section != "[options]":
            continue
        match = re.match(rf"(?:(\w+):\s*)?{name}\s+(\S+)$", line)
        if match and match.group(1) in (None, task):
            value = match.group(2)
    return value


def run_proof(proof, build):
    folder = build / proof["name"]
    shutil.rmtree(folder, ignore_errors=True)
    build.mkdir(parents=True, exist_ok=True)
    depth = option(proof["sby"], proof["task"], "depth")
    mode = option(proof["sby"], proof["task"], "mode")
    log = build / f"{proof['name']}.log"
    progress(f"{proof['name']}: started ({mode}, depth {depth}, limit {proof['limit']} s)")
    started = time.monotonic()
    command = ["sby", "-f", "-d", str(folder), proof["sby"], proof["task"]]
    with log.open("w") as handle:
        # A session of its own, so a time-out also ends the solvers that sby started
        process = subprocess.Popen(command, cwd=HERE, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            process.wait(timeout=proof["limit"])
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            timed_out = True
    seconds = time.monotonic() - started
    text = log.read_text(errors="replace")
    status = re.findall(r"DONE \((\w+), rc=\d+\)", text)
    failed = [line.split("summary:", 1)[1].strip() for line in text.splitlines()
              if "summary:" in line and ("failed assertion" in line or "unreached cover" in line)]
    if timed_out:
        outcome = f"failed, no answer within {proof['limit']} s"
    elif process.returncode == 0 and status and status[-1] == "PASS":
        if mode == "bmc":
            outcome = f"passed, no counterexample to depth {depth}"
        elif mode == "cover":
            outcome = f"passed, every cover reached within depth {depth}"
        else:
            outcome = "proved"
    elif status and status[-1] == "FAIL":
        outcome = "failed, counterexample found"
    elif status:
        outcome = f"failed, {status[-1].lower()}"
    else:
        outcome = "failed, sby gave no result"
    progress(f"{proof['name']}: {outcome} in {seconds:.0f} s, log in {log.relative_to(ROOT)}")
    for line in failed:
        progress(f"{proof['name']}: {line}")
    return outcome.startswith("proved") or outcome.startswith("passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="proofs to run, all by default")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"),
                        help="folder for the proof runs")
    parser.add_argument("--jobs", type=int, default=3, help="proofs run at once")
    args = parser.parse_args()

    if not check_tools():
        progress("0 passed, 1 failed")
        return 1

    chosen = [proof for proof in PROOFS if not args.names or proof["name"] in args.names]
    unknown = set(args.names) - {proof["name"] for proof in PROOFS}
    for name in sorted(unknown):
        progress(f"no proof named {name}")
    build = Path(args.build).resolve()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda proof: run_proof(proof, build), chosen))
    passed = sum(results)
    failed = len(results) - passed + len(unknown)
    progress(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
