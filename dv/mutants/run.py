#!/usr/bin/env python3
"""Apply each mutant of dv/mutants/mutants.tsv to its own copy of the tree and run its test there."""

import argparse
import importlib.util
import os
import re
import shutil
import signal
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import jobs  # noqa: E402

REPO = Path(__file__).resolve().parent.parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
WORK = REPO / "build" / "mutants"
TESTS = REPO / "dv" / "tests"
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


def builds(root, unit, test, log, label):
    """Elaborate the unit's RTL in the copy with slang, so that a build error is never a kill."""
    config = runner(root).read_config(root / "dv" / "tests" / test)
    interfaces = sorted(str(path.relative_to(root)) for path in (root / "rtl" / "if").glob("*.sv"))
    command = ["slang", "--quiet", "--allow-toplevel-iface-ports", "-f", "rtl/common/common.f",
               "-f", "rtl/macros/macros.f", "rtl/pkg/lfg_pkg.sv", *interfaces, "-f", f"rtl/{unit}/{unit}.f"]
    if config["config"] == "reduced":
        command.append("+define+LFG_REDUCED")
    log.unlink(missing_ok=True)
    started = time.monotonic()
    code, _, cpu = jobs.run(command, cwd=root, log=log)
    jobs.record("mutants", f"{label} elaborate", cpu, time.monotonic() - started,
                "passed" if code == 0 else f"exit {code}")
    return code == 0


def run_test(root, test, timeout, log, label):
    """Run one test in the copy, a seed at a time, up to the first failing seed; returns (state, detail).
    The copy keeps its own simulator cache, so that the seeds after the first share one build."""
    cfg = root / "dv" / "tests" / test / "test.cfg"
    text = cfg.read_text()
    config = runner(root).read_config(root / "dv" / "tests" / test)
    limit = min(timeout, int(float(config["timeout"])))
    text = re.sub(r"^\s*(timeout|seeds)\s*=.*$", "", text, flags=re.M).rstrip("\n")
    (root / "dv" / "tests" / "known_failures.txt").unlink(missing_ok=True)
    env = dict(os.environ, LFG_CPU_CLASS="mutants", LFG_CPU_LABEL=f"{label} ", LFG_CPU_LEDGER=str(jobs.LEDGER))
    slowest = 0.0
    for seed in config["seeds"].split():
        cfg.write_text(f"{text}\ntimeout = {limit}\nseeds = {seed}\n")
        started = time.monotonic()
        try:
            code, timed_out, _ = jobs.run([sys.executable, "dv/run.py", "-j", "1", test], cwd=root, env=env,
                                          log=log, timeout=limit * 4 + 120)
        finally:
            trim_logs(root)
        if timed_out:
            return "timeout", f"seed {seed}: the runner did not finish", slowest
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
        if code != 0 or not passes:
            return "error", f"seed {seed}: runner exited {code} with no result line", slowest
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


def drop_cache(root):
    """A copy's simulator builds serve no later copy, since the cache keys them by path"""
    shutil.rmtree(root / "build" / "sim-cache", ignore_errors=True)


def baseline(units, test, timeout):
    """The test unmutated in a copy of its own, after the RTL of every unit that has rows on it elaborates"""
    root = WORK / "baseline" / test
    copy_tree(root)
    for unit in units:
        log = root / f"build_{unit}.log"
        if not builds(root, unit, test, log, f"baseline {test} {unit}"):
            return test, "error", f"the unmutated sources do not elaborate, see {log.relative_to(REPO)}", 0
    state, detail, slowest = run_test(root, test, timeout, root / "test.log", "baseline")
    drop_cache(root)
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
    if not builds(root, row["unit"], row["test"], root / "build.log", row["id"]):
        return row, "build-error", f"see {(root / 'build.log').relative_to(REPO)}"
    state, detail, _ = run_test(root, row["test"], limit, root / "test.log", row["id"])
    drop_cache(root)
    if state == "passed":
        return row, "survived", detail
    return row, state, detail


def test_costs():
    """CPU seconds of the first seed of each test, with its preparation and comparison, from the ledger of an
    earlier make test or make check. The latest entry of each job counts."""
    latest = {}
    if jobs.LEDGER.is_file():
        entries, _ = jobs.read_ledger(jobs.LEDGER)
        for kind, name, cpu, _, _ in entries:
            if kind == "test" and cpu is not None:
                latest[name] = cpu
    costs = {}
    for name, cpu in latest.items():
        words = name.split()
        if len(words) >= 2 and words[1] == "s1":
            costs[words[0]] = costs.get(words[0], 0.0) + cpu
    return costs


def readers(path):
    """Every test of the CI list whose file list reads the given RTL file"""
    own = runner(REPO)
    target = (REPO / path).resolve()
    ci, _ = own.listed(own.CI_LIST)
    found = []
    for folder in sorted(TESTS / name for name in ci):
        try:
            config = own.read_config(folder)
            words = own.source_words(config, folder.name)
        except own.ConfigError:
            continue
        if str(target) in words:
            found.append(folder.name)
    return found


def find_cheaper(row, timeout, every, slots, workers, named=()):
    """Run one row against the tests that read its file and cost less than its own test. A test kills it only
    where the same test passes unmutated."""
    costs = test_costs()
    own_cost = costs.get(row["test"])
    if own_cost is None and not (every or named):
        print(f"mutants: no CPU time of {row['test']} in {jobs.LEDGER}; run make test first, or give --every")
        return 1
    known = runner(REPO).known_failures()
    candidates = [test for test in readers(row["file"]) if test != row["test"] and test not in known]
    if named:
        candidates = [test for test in candidates if test in named]
    elif not every:
        candidates = [test for test in candidates if costs.get(test, float("inf")) < own_cost]
    candidates.sort(key=lambda test: costs.get(test, float("inf")))
    if not candidates:
        print(f"mutants: no test cheaper than {row['test']} reads {row['file']}")
        return 0
    print(f"mutants: {row['id']} against {len(candidates)} tests: {' '.join(candidates)}", flush=True)

    def one(test):
        token = slots.acquire()
        try:
            _, state, detail, slowest = baseline([row["unit"]], test, timeout)
            if state != "passed":
                return test, "error", f"does not pass unmutated: {detail}"
            limit = min(timeout, int(60 + 10 * slowest))
            root = WORK / f"{row['id']}-{test}"
            copy_tree(root)
            problem = apply(root, row)
            if problem:
                return test, "error", problem
            if not builds(root, row["unit"], test, root / "build.log", row["id"]):
                return test, "build-error", f"see {(root / 'build.log').relative_to(REPO)}"
            state, detail, _ = run_test(root, test, limit, root / "test.log", row["id"])
            drop_cache(root)
            return test, "survived" if state == "passed" else state, detail
        finally:
            slots.release(token)

    with ThreadPoolExecutor(max_workers=max(1, workers)) as pool:
        outcomes = list(pool.map(one, candidates))

    # What each run of the fault cost, from the jobs that the copies filed
    spent = {}
    entries, _ = jobs.read_ledger(jobs.LEDGER)
    for kind, name, cpu, _, _ in entries:
        words = name.split()
        if kind == "mutants" and len(words) >= 2 and words[0] == row["id"] and cpu is not None:
            spent[words[1]] = spent.get(words[1], 0.0) + cpu
    for test, state, detail in outcomes:
        cost = f"test {costs[test]:.1f} s" if test in costs else "test CPU time unknown"
        print(f"{state.upper():11} {row['id']} by {test} ({cost}, this run {spent.get(test, 0.0):.1f} s): {detail}",
              flush=True)
    killers = sorted((spent.get(test, 0.0), test) for test, state, _ in outcomes if state == "killed")
    if killers:
        print(f"mutants: the cheapest run seen to kill {row['id']} was {killers[0][1]} ({killers[0][0]:.1f} s)")
    else:
        print(f"mutants: no other test was seen to kill {row['id']}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("select", nargs="*", help="mutant ids or unit names (default: every row)")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, jobs.cores() // 2))
    parser.add_argument("--timeout", type=int, default=300, help="wall-clock seconds per seed at most")
    parser.add_argument("--find-cheaper", metavar="ID",
                        help="run one row against every test that reads its file and costs less CPU time than "
                        "its own test, by the ledger of an earlier make test, and name those that kill it")
    parser.add_argument("--every", action="store_true",
                        help="with --find-cheaper, try every test that reads the file, whatever it costs")
    parser.add_argument("--tests", nargs="+", default=[],
                        help="with --find-cheaper, try these tests, of those that read the file")
    args = parser.parse_args()

    if args.find_cheaper:
        for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
            signal.signal(number, jobs.stop_all)
        chosen = [row for row in read_rows() if row["id"] == args.find_cheaper]
        if not chosen:
            print(f"mutants: no row {args.find_cheaper}")
            return 1
        return find_cheaper(chosen[0], args.timeout, args.every, jobs.Slots(), args.jobs, args.tests)

    rows = [row for row in read_rows() if not args.select or row["id"] in args.select or
            row["unit"] in args.select]
    if not rows:
        print("mutants: no rows selected")
        print("0 passed, 1 failed")
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, jobs.stop_all)

    # A fault's test must run in CI, where a later change to the RTL is checked against it
    own = runner(REPO)
    ci, _ = own.listed(own.CI_LIST)
    outside = [row for row in rows if row["test"] not in ci and not row["note"].startswith("waived:")]
    for row in outside:
        print(f"NOT-IN-CI   {row['id']} {row['unit']:11} {row['test']} is not in the CI list", flush=True)

    units = {}
    for row in rows:
        if not row["note"].startswith("waived:"):
            units.setdefault(row["test"], set()).add(row["unit"])
    slots = jobs.Slots()

    def in_slot(function, *arguments):
        token = slots.acquire()
        try:
            return function(*arguments)
        finally:
            slots.release(token)

    # Each test's rows start as soon as its own baseline has passed, the slowest tests first
    good = {}
    results = []
    waiting = []
    limits = {test: float(own.read_config(TESTS / test)["timeout"]) if (TESTS / test / "test.cfg").is_file()
              else 0.0 for test in units}
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baselines = [pool.submit(in_slot, baseline, sorted(units[test]), test, args.timeout)
                     for test in sorted(units, key=lambda test: -limits[test])]
        for row in rows:
            if row["note"].startswith("waived:"):
                results.append(pool.submit(mutant, row, args.timeout, good))
        for done in as_completed(baselines):
            test, state, detail, slowest = done.result()
            if state == "passed":
                good[test] = slowest
            else:
                print(f"BASELINE   {test}: {state}, {detail}", flush=True)
            waiting += [pool.submit(in_slot, mutant, row, args.timeout, good) for row in rows
                        if row["test"] == test and not row["note"].startswith("waived:")]
        results = [future.result() for future in results + waiting]
    order = {row["id"]: index for index, row in enumerate(rows)}
    results.sort(key=lambda result: order[result[0]["id"]])

    passed = 0
    failed = len(outside)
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
