#!/usr/bin/env python3
"""Draw one-line RTL faults into mutants.tsv and run each against its test."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "waiver"]
COPIED = ["Makefile", "rtl", "dv", "tools", "lint"]

# Fault operators, tried in this order: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("inc-to-dec", r"\+ 1\b", "- 1"),
    ("dec-to-inc", r"- 1\b", "+ 1"),
    ("lt-to-le", r"(?<![<=!>])<(?![<=])", "<="),
    ("gt-to-ge", r"(?<![-=>])>(?![>=])", ">="),
    ("ge-to-gt", r">=", ">"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("fill-one-to-zero", r"'1\b", "'0"),
    ("drop-not", r"!(?!=)", ""),
]

# Waiver texts: a proof of equivalence, or a survivor listed as a known issue until it has one
PROOF_PREFIX = "equivalent:"
KNOWN_PREFIX = "known issue:"
MAX_PLAIN_WAIVERS = 2

CONTROL_WORDS = re.compile(
    r"\b(if|case|unique|priority)\b|state|valid|ready|accept|grant|req|\ben\b|push|pop|full|empty"
)
SKIPPED = re.compile(r"^\s*(//|localparam|parameter|import|`|\$|module|endmodule|input|output)")


def progress(message):
    print(f"mutants: {message}", flush=True)


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open(newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    for row in rows:
        row["waiver"] = row.get("waiver") or ""
    return rows


def append_rows(rows):
    new_file = not TABLE.exists()
    with TABLE.open("a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        if new_file:
            writer.writeheader()
        writer.writerows(rows)


def unit_files(unit):
    files = sorted((ROOT / "rtl").glob(f"bw_{unit}.sv")) + sorted((ROOT / "rtl").glob(f"bw_{unit}_*.sv"))
    return [path.relative_to(ROOT).as_posix() for path in files]


def strip_comment(text):
    return text.split("//", 1)[0]


def matches(code):
    """Every (operator index, match) that applies to one line of code."""
    found = []
    for index, (_, pattern, _) in enumerate(OPERATORS):
        for match in re.finditer(pattern, code):
            found.append((index, match))
    return found


def classify(path):
    """Split the mutable lines of a file into control lines and the rest."""
    control, other = [], []
    depth = 0
    in_block = False
    for number, text in enumerate((ROOT / path).read_text().splitlines(), start=1):
        code = strip_comment(text)
        if re.search(r"\balways_(ff|comb)\b", code):
            in_block = True
            depth = 0
        opened = len(re.findall(r"\bbegin\b", code))
        closed = len(re.findall(r"\bend\b", code))
        mutable = code.strip() and not SKIPPED.match(code) and matches(code)
        if mutable:
            if in_block and CONTROL_WORDS.search(code):
                control.append(number)
            else:
                other.append(number)
        if in_block:
            depth += opened - closed
            if depth <= 0 and (closed or code.rstrip().endswith(";")):
                in_block = False
    return control, other


def random_source(seed):
    """A fixed byte stream for shuf, made from the seed."""
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"random-{seed}.bin"
    with path.open("wb") as handle:
        for block in range(32768):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
    return path


def shuffled(items, source):
    if not items:
        return []
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def pick(seed, path, number, choices):
    digest = hashlib.sha256(f"{seed}:{path}:{number}".encode()).hexdigest()
    return choices[int(digest, 16) % len(choices)]


def mutate(seed, path, number):
    text = (ROOT / path).read_text().splitlines()[number - 1]
    code = strip_comment(text)
    index, match = pick(seed, path, number, matches(code))
    _, _, replacement = OPERATORS[index]
    new = code[: match.start()] + replacement + code[match.end():] + text[len(code):]
    return text.strip(), new.strip()


def changed_lines(path, revision):
    """Line numbers of a file that were added or changed since a revision."""
    result = subprocess.run(
        ["git", "diff", "--unified=0", revision, "--", path],
        cwd=ROOT,
        capture_output=True,
        text=True,
        check=True,
    )
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(start, start + count))
    return numbers


def draw(args):
    rows = read_table()
    taken = {(row["file"], int(row["line"])) for row in rows}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    source = random_source(args.seed)
    added = []
    for unit in args.unit:
        files = unit_files(unit)
        if not files:
            sys.exit(f"mutants: no RTL files for unit {unit}")
        control, other = [], []
        for path in files:
            file_control, file_other = classify(path)
            if args.changed_since:
                changed = changed_lines(path, args.changed_since)
                file_control = [number for number in file_control if number in changed]
                file_other = [number for number in file_other if number in changed]
            control += [f"{path}:{number}" for number in file_control if (path, number) not in taken]
            other += [f"{path}:{number}" for number in file_other if (path, number) not in taken]
        wanted_control = args.count // 2
        picks = shuffled(control, source)[:wanted_control]
        picks += shuffled(other, source)[: args.count - len(picks)]
        progress(f"{unit}: {len(picks)} lines from {len(control)} control and {len(other)} other")
        for item in picks:
            path, number = item.rsplit(":", 1)
            old, new = mutate(args.seed, path, int(number))
            added.append(
                {
                    "id": str(next_id),
                    "unit": unit,
                    "file": path,
                    "line": number,
                    "old": old,
                    "new": new,
                    "test": args.test,
                    "waiver": "",
                }
            )
            next_id += 1
    append_rows(added)
    progress(f"added {len(added)} rows to {TABLE.relative_to(ROOT)}")


def apply_row(row, folder):
    """Write the fault into the copy; returns an error text or None."""
    target = folder / row["file"]
    if not target.exists():
        return "file gone"
    lines = target.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        found = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return "line gone"
        progress(f"mutant {row['id']}: line moved from {number} to {found[0]}")
        number = found[0]
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return None


def run_row(row, args):
    folder = WORK / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, folder / name)
        elif source.exists():
            shutil.copy2(source, folder / name)
    problem = apply_row(row, folder)
    if problem:
        return problem
    command = [
        "make",
        "-C",
        str(folder),
        "test",
        f"TESTS=^{re.escape(row['test'])}$",
        "JOBS=1",
        f"TEST_TIMEOUT={args.timeout}",
    ]
    log = folder / "mutant.log"
    try:
        with log.open("w") as handle:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                           stdin=subprocess.DEVNULL, timeout=args.timeout + 60, check=False)
    except subprocess.TimeoutExpired:
        return "time-out"
    result = folder / "build" / "test" / row["test"] / "result"
    if not result.exists():
        return "build error"
    outcome = result.read_text().strip()
    return {"failed": "killed", "passed": "survived", "timeout": "time-out"}.get(outcome, "build error")


def run(args):
    rows = read_table()
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        progress(f"no rows to run in {TABLE.relative_to(ROOT)}")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    def run_one(numbered):
        count, row = numbered
        progress(f"[{count}/{len(rows)}] mutant {row['id']} {row['file']}:{row['line']} against {row['test']}")
        started = time.monotonic()
        outcome = run_row(row, args)
        progress(f"mutant {row['id']}: {outcome} ({time.monotonic() - started:.0f} s)")
        return row, outcome

    # Run rows side by side, each in its own copy
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_one, enumerate(rows, start=1)))
    with (WORK / "results.tsv").open("w") as handle:
        handle.write("id\tunit\ttest\toutcome\twaiver\n")
        for row, outcome in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['test']}\t{outcome}\t{row['waiver']}\n")
    killed = sum(outcome == "killed" for _, outcome in results)
    survived = [row for row, outcome in results if outcome == "survived"]
    known = [row for row in survived if row["waiver"].startswith(KNOWN_PREFIX)]
    waived = [row for row in survived if row["waiver"] and row not in known]
    plain_waivers = [row for row in waived if not row["waiver"].startswith(PROOF_PREFIX)]
    other = len(results) - killed - len(survived)
    for row in survived:
        note = f" ({row['waiver']})" if row["waiver"] else ""
        progress(f"survivor {row['id']}: {row['file']}:{row['line']} {row['new']}{note}")
    if len(plain_waivers) > MAX_PLAIN_WAIVERS:
        progress(f"{len(plain_waivers)} rows are waived without a proof, more than {MAX_PLAIN_WAIVERS}")
    progress(f"{killed} killed, {len(survived)} survived ({len(waived)} waived, "
             f"{len(known)} known issues), {other} neither")
    unwaived = len(survived) - len(waived) - len(known)
    return 0 if other == 0 and unwaived == 0 and len(plain_waivers) <= MAX_PLAIN_WAIVERS else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw", help="add rows for named units")
    draw_parser.add_argument("--unit", action="append", required=True,
                             help="unit name, as in rtl/bw_<unit>.sv (repeatable)")
    draw_parser.add_argument("--count", type=int, required=True, help="rows per unit")
    draw_parser.add_argument("--seed", required=True, help="seed of the shuf random source")
    draw_parser.add_argument("--test", required=True, help="test name from dv/tests.list")
    draw_parser.add_argument("--changed-since", metavar="REV",
                             help="draw only from lines added or changed since this revision")
    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--ids", help="comma-separated row ids (default: all)")
    run_parser.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 1)),
                            help="rows run side by side")
    run_parser.add_argument("--timeout", type=int, default=int(os.environ.get("MUTANT_TIMEOUT", "600")),
                            help="wall-clock limit per test in seconds")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
