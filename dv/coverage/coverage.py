#!/usr/bin/env python3
"""Line and branch coverage of the RTL and the testbench's cover points from Verilator runs."""

import argparse
import fnmatch
import subprocess
import sys
import time
from collections import defaultdict
from os.path import normpath
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TEST_LIST = ROOT / "dv" / "tests.list"
TARGET = 90.0
MEASURED_TYPES = ("line", "branch")
COVER_TYPES = ("user", "covergroup")
ANONYMOUS_GROUP = "__vlAnonCG_"
WORST_SHOWN = 6
UNCOVERED_SHOWN = 4


class CoverageError(Exception):
    pass


def progress(message):
    print(f"coverage: {message}", flush=True)


def data_lines(path):
    """Lines of a list file without comments and blank lines, with their numbers."""
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        text = text.split("#", 1)[0].strip()
        if text:
            yield number, text


def select(args):
    """Copy the selected tests' lines of the test list into the work folder."""
    work = Path(args.work).resolve()
    selection = Path(args.selection)
    if not selection.is_file():
        raise CoverageError(f"no selection file {selection}")

    known = {}
    for _, text in data_lines(TEST_LIST):
        fields = text.split()
        known[fields[0]] = fields

    names = []
    for number, text in data_lines(selection):
        if len(text.split()) != 1:
            raise CoverageError(f"{selection}:{number}: expected one test name, got '{text}'")
        if text not in known:
            raise CoverageError(f"{selection}:{number}: {text} is not in {TEST_LIST.relative_to(ROOT)}")
        if text in names:
            raise CoverageError(f"{selection}:{number}: {text} is listed twice")
        names.append(text)
    if not names:
        raise CoverageError(f"{selection} selects no test")

    # Keep name, file list, top, seed and random-init. A known-issue mark is
    # dropped so that a failing test fails the coverage run.
    work.mkdir(parents=True, exist_ok=True)
    lines = []
    for name in names:
        fields = known[name][:4]
        extra = known[name][4:]
        if extra and extra[0].startswith("random-init="):
            fields.append(extra[0])
        lines.append(" ".join(fields))
    (work / "tests.list").write_text("\n".join(lines) + "\n")
    (work / "selected").write_text("\n".join(names) + "\n")
    (work / "started").write_text(f"{time.time()}\n")
    progress(f"{len(names)} tests selected from {selection}")


def parse_keys(text, source, number):
    """Split one coverage point's key string into its fields."""
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise CoverageError(f"{source}:{number}: cannot parse key '{item}'")
        key, value = item.split("\x02", 1)
        fields[key] = value
    for key in ("f", "l", "t", "page"):
        if key not in fields:
            raise CoverageError(f"{source}:{number}: point without '{key}'")
    return fields


def read_points(path):
    """Coverage points of a .dat file as (fields, count)."""
    lines = path.read_text(errors="strict").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise CoverageError(f"{path}: not a coverage data file")
    points = []
    for number, text in enumerate(lines[1:], start=2):
        if not text.strip() or text.startswith("#"):
            continue
        if not text.startswith("C '"):
            raise CoverageError(f"{path}:{number}: cannot parse '{text[:60]}'")
        quote = text.rfind("'")
        count = text[quote + 1:].strip()
        if quote <= 2 or not count.isdigit():
            raise CoverageError(f"{path}:{number}: cannot parse '{text[:60]}'")
        points.append((parse_keys(text[3:quote], path, number), int(count)))
    return points


def repo_path(name):
    """The file of a point relative to the repository, or None if outside it."""
    path = Path(name)

    # Builds name every source by an absolute path, because the runner passes
    # the file list that way, so a relative one cannot be placed
    if not path.is_absolute():
        raise CoverageError(f"point in '{name}', a relative path")
    path = Path(normpath(path))
    try:
        return path.relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_exclusions(path):
    """Exclusion rows: (target, source text, reason)."""
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise CoverageError(f"{path}:{number}: expected target, text and reason separated by tabs")
        target, source_text, reason = (field.strip() for field in fields)
        if ":" in target:
            file_name, line = target.rsplit(":", 1)
            if not line.isdigit():
                raise CoverageError(f"{path}:{number}: bad line number in '{target}'")
            source = ROOT / file_name
            if not source.is_file():
                raise CoverageError(f"{path}:{number}: no file {file_name}")
            lines = source.read_text().splitlines()
            if int(line) > len(lines) or source_text not in lines[int(line) - 1]:
                raise CoverageError(f"{path}:{number}: line {target} no longer holds '{source_text}'")
        else:
            if source_text != "-":
                raise CoverageError(f"{path}:{number}: a file pattern takes '-' as its text")
            if not any(fnmatch.fnmatch(found.relative_to(ROOT).as_posix(), target) for found in ROOT.glob("rtl/**/*")):
                raise CoverageError(f"{path}:{number}: '{target}' names no RTL file")
        rows.append({"target": target, "reason": reason, "points": 0})
    return rows


def excluded_by(rows, file_name, line):
    for row in rows:
        target = row["target"]
        if ":" in target:
            if target == f"{file_name}:{line}":
                return row
        elif fnmatch.fnmatch(file_name, target):
            return row
    return None


def cover_name(fields):
    """Name of a cover point, the same in every test: group.coverpoint.bin for a
    covergroup bin, the property name for a cover property."""
    if fields["t"] == "covergroup":
        if "h" not in fields:
            raise CoverageError(f"covergroup point without a name in {fields['f']}:{fields['l']}")
        name = fields["h"]
        if name.startswith(ANONYMOUS_GROUP):
            name = name[len(ANONYMOUS_GROUP):]
        return name
    if "o" not in fields:
        raise CoverageError(f"cover property without a name in {fields['f']}:{fields['l']}")
    return fields["o"]


def read_unreached(path):
    """Cover points known not to be reached by the selection: name and reason."""
    rows = {}
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 2 or not all(field.strip() for field in fields):
            raise CoverageError(f"{path}:{number}: expected a point and a reason separated by a tab")
        name, reason = (field.strip() for field in fields)
        if name in rows:
            raise CoverageError(f"{path}:{number}: {name} is listed twice")
        rows[name] = reason
    return rows


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    if not total:
        return "-"
    return f"{hit}/{total} {percent(hit, total):5.1f}%"


def shortfall(label, hit, total):
    value = percent(hit, total)
    if value >= TARGET:
        return f"{label}: {value:.1f}%, target {TARGET:.0f}% met"
    missing = -(-(TARGET * total - 100.0 * hit) // 100.0)
    return f"{label}: {value:.1f}%, below the {TARGET:.0f}% target by {TARGET - value:.1f} points ({int(missing)} more points to cover)"


def report(args):
    work = Path(args.work).resolve()
    tests = work / "test"
    selected = work / "selected"
    if not selected.is_file():
        raise CoverageError(f"{selected} is missing, run the select step first")
    names = selected.read_text().split()

    # Check that every test passed and left its data
    data_files = []
    for name in names:
        result = tests / name / "result"
        outcome = result.read_text().strip() if result.is_file() else "no result"
        if outcome != "passed":
            raise CoverageError(f"{name}: {outcome}, see {tests / name}")
        data = tests / name / "coverage.dat"
        if not data.is_file():
            raise CoverageError(f"{name}: no coverage.dat in {tests / name}")

        # Parse each file here too, because the merge skips lines it cannot read
        read_points(data)
        data_files.append(data)
    progress(f"merging {len(data_files)} data files")

    # Merge with Verilator's own tool, then read the merged file
    merged = work / "merged.dat"
    merged.unlink(missing_ok=True)
    command = ["verilator_coverage", "--write", str(merged), *map(str, data_files)]
    if subprocess.run(command, cwd=work).returncode != 0 or not merged.is_file():
        raise CoverageError("verilator_coverage could not merge the data files")
    info = work / "merged.info"
    if subprocess.run(["verilator_coverage", "--write-info", str(info), str(merged)], cwd=work).returncode != 0:
        raise CoverageError("verilator_coverage could not write the lcov file")

    # Fold instances together, so a point counts as hit if any instance of
    # its module in any test reached it
    counts = defaultdict(int)
    modules = {}
    user_points = defaultdict(int)
    for fields, count in read_points(merged):
        kind = fields["t"]
        if kind not in MEASURED_TYPES:
            if kind not in COVER_TYPES:
                raise CoverageError(f"point of unexpected type '{kind}' in {fields['f']}")
            where = repo_path(fields["f"])
            if where is None or not where.startswith("dv/"):
                continue
            user_points[(cover_name(fields), where, int(fields["l"]))] += count
            continue
        file_name = repo_path(fields["f"])
        if file_name is None or not file_name.startswith("rtl/"):
            continue
        if not (ROOT / file_name).is_file():
            raise CoverageError(f"point in {file_name}, which does not exist")
        # Fold every parameter set of a module into its source module
        module = fields["page"].split("/", 1)[-1].split("__", 1)[0]
        key = (module, file_name, int(fields["l"]), fields.get("n", ""), kind, fields.get("o", ""))
        counts[key] += count
        modules[module] = file_name
    if not counts:
        raise CoverageError("no line or branch point of the RTL in the merged data")

    # Split the points into measured and excluded
    exclusions = read_exclusions(Path(args.exclusions))
    totals = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    uncovered = defaultdict(list)
    for key, count in counts.items():
        module, file_name, line, _, kind, comment = key
        row = excluded_by(exclusions, file_name, line)
        if row:
            row["points"] += 1
            continue
        totals[module][kind][1] += 1
        if count:
            totals[module][kind][0] += 1
        else:
            uncovered[module].append((file_name, line, kind, comment))
    stale = [row["target"] for row in exclusions if not row["points"]]
    if stale:
        raise CoverageError(f"exclusions that match no point: {', '.join(stale)}")

    # Per-module table
    print()
    print(f"{'Module':28} {'File':36} {'Lines':>20} {'Branches':>20}")
    all_lines = [0, 0]
    all_branches = [0, 0]
    for module in sorted(totals):
        lines = totals[module]["line"]
        branches = totals[module]["branch"]
        print(f"{module:28} {modules[module]:36} {figure(*lines):>20} {figure(*branches):>20}")
        for total, part in ((all_lines, lines), (all_branches, branches)):
            total[0] += part[0]
            total[1] += part[1]
    print(f"{'Total':65} {figure(*all_lines):>20} {figure(*all_branches):>20}")

    # Exclusions
    print()
    print("Excluded:")
    for row in exclusions:
        plural = "" if row["points"] == 1 else "s"
        print(f"  {row['target']} ({row['points']} point{plural}): {row['reason']}")

    # Worst modules with a few of their uncovered points
    def score(module):
        hit = sum(totals[module][kind][0] for kind in MEASURED_TYPES)
        total = sum(totals[module][kind][1] for kind in MEASURED_TYPES)
        return percent(hit, total)

    def both(module):
        return f"lines {figure(*totals[module]['line'])}, branches {figure(*totals[module]['branch'])}"

    listing = work / "uncovered.txt"
    with listing.open("w") as handle:
        for module in sorted(uncovered):
            for file_name, line, kind, comment in sorted(uncovered[module]):
                handle.write(f"{module}\t{file_name}:{line}\t{kind}\t{comment}\n")
    print()
    print(f"Worst covered modules (every uncovered point is in {listing.relative_to(ROOT)}):")
    worst = sorted((module for module in uncovered), key=score)[:WORST_SHOWN]
    for module in worst:
        print(f"  {module} ({both(module)})")
        for file_name, line, kind, comment in sorted(uncovered[module])[:UNCOVERED_SHOWN]:
            print(f"    {file_name}:{line} {kind} {comment}")

    # Cover points of the testbench, each hit or listed with the reason it is not
    unreached = read_unreached(Path(args.unreached))
    points = defaultdict(int)
    places = {}
    for (name, where, line), count in user_points.items():
        points[name] += count
        places[name] = f"{where}:{line}"
    print()
    cover_failures = []
    if not points:
        cover_failures.append("the merged data holds no cover point of the testbench")
    hit = sum(1 for count in points.values() if count)
    print(f"Cover points ({hit} of {len(points)} hit):")
    for name in sorted(points):
        count = points[name]
        note = ""
        if not count and name in unreached:
            note = f"  not reached: {unreached[name]}"
        elif not count:
            note = "  NOT REACHED, no reason given"
            cover_failures.append(f"{name} not reached and not in {args.unreached}")
        elif name in unreached:
            note = "  listed as not reached"
            cover_failures.append(f"{name} is hit but listed in {args.unreached}")
        print(f"  {name:52} {count:>9}{note}")
    for name in sorted(set(unreached) - set(points)):
        cover_failures.append(f"{name} in {args.unreached} is not a cover point")
    with (work / "cover_points.txt").open("w") as handle:
        for name in sorted(points):
            handle.write(f"{name}\t{places[name]}\t{points[name]}\n")

    # Summary against the targets
    print()
    started = work / "started"
    if started.is_file():
        elapsed = max(data.stat().st_mtime for data in data_files) - float(started.read_text())
        progress(f"{len(names)} tests built and run in {elapsed / 60:.1f} minutes")
    progress(shortfall("lines", *all_lines))
    progress(shortfall("branches", *all_branches))
    for failure in cover_failures:
        progress(f"cover points: {failure}")
    progress(f"cover points: {hit} of {len(points)} hit, {len(points) - hit} not reached")
    progress(f"merged data in {merged.relative_to(ROOT)}, lcov file in {info.relative_to(ROOT)}")

    # One line per target for the summary of CI, then fail on any miss
    results = [percent(*all_lines) >= TARGET, percent(*all_branches) >= TARGET, not cover_failures]
    progress(f"result: {sum(results)} of {len(results)} targets met")
    if not all(results):
        raise CoverageError("a coverage target is not met")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    select_parser = commands.add_parser("select", help="write the run's test list")
    select_parser.add_argument("selection", help="file with one test name a line")
    select_parser.add_argument("work", help="coverage build folder")
    report_parser = commands.add_parser("report", help="merge the data and report per module")
    report_parser.add_argument("work", help="coverage build folder")
    report_parser.add_argument("exclusions", help="exclusion file")
    report_parser.add_argument("unreached", help="file of cover points not reached, with reasons")
    args = parser.parse_args()
    try:
        if args.command == "select":
            select(args)
        else:
            report(args)
    except (CoverageError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: error: {error}", file=sys.stderr, flush=True)
        sys.exit(1)


if __name__ == "__main__":
    main()
