#!/usr/bin/env python3
"""Line, branch and cover-point figures per RTL unit from the coverage data of a coverage run."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

from run import known_failures

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
COVERAGE = REPO / "build" / "coverage"
KNOWN_UNCOVERED = REPO / "dv" / "tests" / "known_uncovered.txt"
TARGET = 90.0

# Checkers, binds and the macros' simulation models are not design code
EXCLUDED_UNITS = ("macros",)
EXCLUDED_SUFFIXES = ("_checker.sv", "_bind.sv")


class ReportError(Exception):
    pass


def parse_point(line, number):
    """One 'C' line of a Verilator coverage file: its fields and count."""
    if not line.startswith("C '") or "' " not in line:
        raise ReportError(f"line {number}: not a coverage point: {line[:80]}")
    key, count = line[3:].rsplit("' ", 1)
    fields = {}
    for pair in key.split("\x01"):
        if not pair:
            continue
        if "\x02" not in pair:
            raise ReportError(f"line {number}: field without a value: {pair[:40]}")
        name, value = pair.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "t"):
        if name not in fields:
            raise ReportError(f"line {number}: no '{name}' field")
    try:
        return fields, int(count)
    except ValueError:
        raise ReportError(f"line {number}: count is not a number: {count}") from None


def line_set(fields):
    """The source lines a point stands for, from its S field or else its own line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(path):
    """The unit folder of a counted RTL file, or None for a file outside the count."""
    try:
        relative = Path(path).resolve().relative_to(RTL)
    except ValueError:
        return None
    if len(relative.parts) < 2 or relative.parts[0] in EXCLUDED_UNITS:
        return None
    if relative.name.endswith(EXCLUDED_SUFFIXES):
        return None
    return relative.parts[0]


def test_of(data):
    """The test name of a data file, named test_sSEED.dat or test_sSEED_RUN.dat"""
    match = re.match(r"(.+?)_s\d+(_[^_]+)?\.dat$", data.name)
    if not match:
        raise ReportError(f"data file {data.name} is not named test_sSEED.dat")
    return match.group(1)


def sole_points(runs):
    """Cover points that the runs of one test alone hit, by test"""
    tests = defaultdict(set)
    for run in runs:
        test = test_of(run)
        for number, text in enumerate(run.read_text(errors="replace").splitlines(), 1):
            if "t\x02user" not in text:
                continue
            fields, count = parse_point(text, number)
            if fields["t"] == "user" and count:
                tests[fields.get("o", "")].add(test)
    sole = defaultdict(list)
    for name, hitters in tests.items():
        if len(hitters) == 1:
            sole[next(iter(hitters))].append(name)
    return sole


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, default=COVERAGE / "data", help="folder of per-run .dat files")
    parser.add_argument("--without", nargs="+", default=[], metavar="TEST",
                        help="leave these tests' data out, to see what the figures depend on; the merged files "
                        "then go to build/coverage/without")
    parser.add_argument("--sole", action="store_true", help="also list the cover points that one test alone hits")
    args = parser.parse_args()

    runs = sorted(args.data.glob("*.dat"))
    if not runs:
        raise ReportError(f"no coverage data in {args.data}")
    output = COVERAGE
    if args.without:
        left = [run for run in runs if test_of(run) in args.without]
        missing = sorted(set(args.without) - {test_of(run) for run in left})
        if missing:
            raise ReportError(f"no data of {' '.join(missing)} to leave out")
        runs = [run for run in runs if run not in left]
        output = COVERAGE / "without"
        output.mkdir(parents=True, exist_ok=True)
        print(f"coverage: {len(left)} data files of {' '.join(args.without)} left out")

    # Merge and annotate with Verilator's own tool
    merged = output / "merged.dat"
    for command in (["verilator_coverage", "--write", str(merged)],
                    ["verilator_coverage", "--write-info", str(output / "coverage.info")],
                    ["verilator_coverage", "--annotate", str(output / "annotated")]):
        source = [str(run) for run in runs] if command[1] == "--write" else [str(merged)]
        result = subprocess.run(command + source, capture_output=True, text=True)
        if result.returncode != 0:
            raise ReportError(f"{' '.join(command[:2])} exited {result.returncode}: {result.stderr.strip()}")

    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for number, text in enumerate(merged.read_text(errors="replace").splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields, count = parse_point(text, number)
        kind = fields["t"]
        if kind == "user":
            name = fields.get("o", "")
            if name in ("", "cover"):
                raise ReportError(f"line {number}: cover point at {fields['f']}:{fields['l']} has no label")
            covers[name] += count
            continue
        if kind not in ("line", "branch"):
            raise ReportError(f"line {number}: unexpected point type {kind}")
        unit = unit_of(fields["f"])
        if unit is None:
            continue
        source = Path(fields["f"]).resolve().relative_to(REPO)
        if kind == "line":
            for line in line_set(fields):
                lines[(unit, source, line)] = max(lines[(unit, source, line)], count)
        else:
            branches[(unit, source, int(fields["l"]), fields.get("n", ""), fields.get("o", ""))] += count

    units = sorted({key[0] for key in lines} | {key[0] for key in branches})
    # Every unit with its own file list must have data. The interfaces and the package have no list and
    # appear only where they hold code.
    missing = sorted(path.name for path in RTL.iterdir()
                     if path.is_dir() and path.name not in EXCLUDED_UNITS and path.name not in units
                     and (path / f"{path.name}.f").is_file())
    status = 0
    print(f"coverage: {len(runs)} data files merged")
    print(f"{'unit':12} {'lines':>15} {'branches':>15}")
    for unit in units:
        line_total = sum(1 for key in lines if key[0] == unit)
        line_hit = sum(1 for key, count in lines.items() if key[0] == unit and count)
        branch_total = sum(1 for key in branches if key[0] == unit)
        branch_hit = sum(1 for key, count in branches.items() if key[0] == unit and count)
        line_pct = 100.0 * line_hit / line_total if line_total else 100.0
        branch_pct = 100.0 * branch_hit / branch_total if branch_total else 100.0
        verdict = "meets" if line_pct >= TARGET and branch_pct >= TARGET else "BELOW"
        if verdict != "meets":
            status = 1
        print(f"{unit:12} {line_hit:5}/{line_total:<5} {line_pct:5.1f}% {branch_hit:5}/{branch_total:<5} "
              f"{branch_pct:5.1f}%  {verdict} {TARGET:.0f}%")
    for unit in missing:
        print(f"{unit:12} no coverage data")
        status = 1

    # Points never reached, for the reader
    with open(output / "uncovered.txt", "w") as handle:
        for (unit, source, line), count in sorted(lines.items()):
            if not count:
                handle.write(f"line    {source}:{line}\n")
        for (unit, source, line, column, kind), count in sorted(branches.items()):
            if not count:
                handle.write(f"branch  {source}:{line}:{column} {kind}\n")
    print(f"coverage: points never reached are listed in {(output / 'uncovered.txt').relative_to(REPO)}")

    known = known_failures(KNOWN_UNCOVERED)
    print(f"{'cover point':40} {'hits':>10}")
    for name in sorted(covers):
        count = covers[name]
        if count:
            state = "  hit, but listed as known: take it off the list" if name in known else ""
        elif name in known:
            state = f"  known: {known[name]}"
        else:
            state = "  NEVER HIT"
            status = 1
        print(f"{name:40} {count:10}{state}")
    for name in sorted(set(known) - set(covers)):
        print(f"{name:40} {'absent':>10}  listed as known but not in the data")
        status = 1
    if not covers:
        print("coverage: no cover points in the data")
        status = 1

    if args.sole:
        for test, names in sorted(sole_points(runs).items()):
            print(f"coverage: {test} alone hits {' '.join(sorted(names))}")

    print("coverage: " + ("passed" if status == 0 else "FAILED"))
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ReportError as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        sys.exit(1)
