#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to its own copy of the tree and run its test there."""

import argparse
import importlib.util
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WORK = REPO / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "note"]
TREE = ["rtl", "dv", "tools", "include", "Makefile"]
MAX_WAIVED = 2


def read_rows():
    rows = []
    for line in TABLE.read_text().splitlines():
        if line.startswith("#") or line.startswith("id\t") or not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: bad table line: {line}")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def copy_tree(root):
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    for name in TREE:
        source = REPO / name
        if source.is_dir():
            shutil.copytree(source, root / name, ignore=shutil.ignore_patterns("__pycache__", "build"))
        elif source.is_file():
            shutil.copy2(source, root / name)


def runner(root):
    """The copy's own test runner, loaded as a module so that its paths point into the copy."""
    spec = importlib.util.spec_from_file_location(f"runner_{root.name}", root / "dv" / "run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def apply(root, row):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        moved = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        return "does not apply" + (f" (text now at line {moved[0]})" if len(moved) == 1 else "")
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def builds(root, unit, test, log):
    """Elaborate the unit's RTL in the copy with slang, so that a build error is never a kill."""
    config = runner(root).read_config(root / "dv" / "tests" / test)
    interfaces = sorted(str(path.relative_to(root)) for path in (root / "rtl" / "if").glob("*.sv"))
    command = ["slang", "--quiet", "--allow-toplevel-iface-ports", "-f", "rtl/common/common.f",
               "-f", "rtl/macros/macros.f", "rtl/pkg/lfg_pkg.sv", *interfaces, "-f", f"rtl/{unit}/{unit}.f"]
    if config["config"] == "reduced":
        command.append("+define+LFG_REDUCED")
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=root)
    return result.returncode == 0


def run_test(root, test, timeout, log):
    """Run one test in the copy, a seed at a time, up to the first failing seed; returns (state, detail)."""
    cfg = root / "dv" / "tests" / test / "test.cfg"
    text = cfg.read_text()
    config = runner(root).read_config(root / "dv" / "tests" / test)
    limit = min(timeout, int(float(config["timeout"])))
    text = re.sub(r"^\s*(timeout|seeds)\s*=.*$", "", text, flags=re.M).rstrip("\n")
    (root / "dv" / "tests" / "known_failures.txt").unlink(missing_ok=True)
    slowest = 0.0
    for seed in config["seeds"].split():
        cfg.write_text(f"{text}\ntimeout = {limit}\nseeds = {seed}\n")
        started = time.monotonic()
        try:
            with open(log, "a") as handle:
                result = subprocess.run([sys.executable, "dv/run.py", "-j", "1", test], cwd=root,
                                        stdout=handle, stderr=subprocess.STDOUT, timeout=limit * 4 + 120)
        except subprocess.TimeoutExpired:
            return "timeout", f"seed {seed}: the runner did not finish", slowest
        finally:
            trim_logs(root)
        slowest = max(slowest, time.monotonic() - started)
        lines = log.read_text().splitlines()
        failures = [line.split(None, 1)[1] for line in lines if line.startswith("FAIL")]
        # Stimulus preparation and a time-out say nothing of the design
        for failure in failures:
            if "timed out" in failure or "did not finish" in failure:
                return "timeout", failure, slowest
            if "prepare" in failure:
                return "error", failure, slowest
        if failures:
            return "killed", failures[0], slowest
        passes = [line for line in lines if line.startswith("PASS") and f" s{seed} " in line]
        if result.returncode != 0 or not passes:
            return "error", f"seed {seed}: runner exited {result.returncode} with no result line", slowest
    return "passed", f"seeds {config['seeds']} passed", slowest


def trim_logs(root, keep=1 << 20):
    """Cut a flooded simulation log to its first and last megabyte, to spare the disk."""
    for path in (root / "build" / "tests").glob("*/s*/sim.log"):
        if path.stat().st_size > 8 * keep:
            with open(path, "rb") as handle:
                head = handle.read(keep)
                handle.seek(-keep, os.SEEK_END)
                tail = handle.read()
            path.write_bytes(head + b"\n[log cut by the mutant runner]\n" + tail)


def baseline(unit, test, timeout):
    # Rows of two units can share a test, and each pair needs its own copy
    root = WORK / "baseline" / unit / test
    copy_tree(root)
    log = root / "test.log"
    if not builds(root, unit, test, root / "build.log"):
        where = (root / "build.log").relative_to(REPO)
        return test, "error", f"the unmutated sources do not elaborate, see {where}", 0
    state, detail, slowest = run_test(root, test, timeout, log)
    return test, state, detail, slowest


def mutant(row, timeout, good):
    """Apply one row to its own copy and run its test; a hang is cut at ten times the unmutated run."""
    note = row["note"]
    if note.startswith("waived:"):
        return row, "waived", note[len("waived:"):].strip()
    if row["test"] not in good:
        return row, "error", f"{row['test']} does not pass unmutated"
    limit = min(timeout, int(60 + 10 * good[row["test"]]))
    root = WORK / row["id"]
    copy_tree(root)
    problem = apply(root, row)
    if problem:
        return row, "error", problem
    if not builds(root, row["unit"], row["test"], root / "build.log"):
        return row, "build-error", f"see {(root / 'build.log').relative_to(REPO)}"
    state, detail, _ = run_test(root, row["test"], limit, root / "test.log")
    if state == "passed":
        return row, "survived", detail
    return row, state, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("select", nargs="*", help="mutant ids or unit names (default: every row)")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per seed at most")
    args = parser.parse_args()

    rows = [row for row in read_rows() if not args.select or row["id"] in args.select or
            row["unit"] in args.select]
    if not rows:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)

    tests = sorted({(row["unit"], row["test"]) for row in rows if not row["note"].startswith("waived:")})
    good = {}
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, state, detail, slowest in pool.map(lambda pair: baseline(*pair, args.timeout), tests):
            if state == "passed":
                good[test] = slowest
            else:
                print(f"BASELINE   {test}: {state}, {detail}", flush=True)
        results = list(pool.map(lambda row: mutant(row, args.timeout, good), rows))

    passed = failed = 0
    waived = [row["id"] for row in read_rows() if row["note"].startswith("waived:")]
    if len(waived) > MAX_WAIVED:
        print(f"TOO-MANY    {len(waived)} rows waived ({' '.join(waived)}), at most {MAX_WAIVED} may be")
        failed += 1
    for row, state, detail in results:
        where = f"{row['file']}:{row['line']} {row['operator']} ({row['test']})"
        if state in ("killed", "waived"):
            passed += 1
        else:
            failed += 1
        print(f"{state.upper():11} {row['id']} {row['unit']:11} {where}: {detail}", flush=True)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
