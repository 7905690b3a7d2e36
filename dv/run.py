#!/usr/bin/env python3
"""Run the self-checking tests under dv/tests, in the simulator or in Verilator for coverage."""

import argparse
import fcntl
import functools
import hashlib
import itertools
import os
import queue
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import jobs  # noqa: E402

REPO = Path(__file__).resolve().parent.parent
TESTS = REPO / "dv" / "tests"
BUILD = REPO / "build"
KNOWN_FAILURES = TESTS / "known_failures.txt"
NOT_UNDER_COVERAGE = TESTS / "not_under_coverage.txt"
CI_LIST = TESTS / "ci_tests.txt"
RELEASE_LIST = TESTS / "release_tests.txt"
PATH_OPTIONS = ("-v", "-y", "-I")
# Every simulator run of one top and file list takes the build that the first of them left here
SIM_CACHE = BUILD / "sim-cache"
# The planted-fault runner files the jobs of its copies under its own class and name
JOB_CLASS = os.environ.get("LFG_CPU_CLASS", "")
JOB_LABEL = os.environ.get("LFG_CPU_LABEL", "")


class ConfigError(Exception):
    pass


def read_config(test_dir, cfg_name="test.cfg"):
    config = {"seeds": "1", "config": "full", "timeout": "600", "plusargs": "", "prepare": "", "runs": "",
              "compare": ""}
    cfg = test_dir / cfg_name
    for number, line in enumerate(cfg.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        if "=" not in line:
            raise ConfigError(f"{cfg}:{number}: not a key = value line")
        key, value = (part.strip() for part in line.split("=", 1))
        config[key] = value
    for key in ("top", "files"):
        if not config.get(key):
            raise ConfigError(f"{cfg}: no '{key}'")
    if config["config"] not in ("full", "reduced"):
        raise ConfigError(f"{cfg}: config must be full or reduced")
    return config


def flatten(list_file, out, seen):
    """Expand a file list into absolute paths, following nested -f and -F lists."""
    if not list_file.is_file():
        raise ConfigError(f"missing file list {list_file}")
    if list_file in seen:
        raise ConfigError(f"file list {list_file} includes itself")
    seen = seen | {list_file}
    words = []
    for line in list_file.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0]
        words += shlex.split(line)
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F"):
            nested = Path(words[index])
            index += 1
            base = list_file.parent if word == "-F" else REPO
            flatten((base / nested).resolve(), out, seen)
        elif word in PATH_OPTIONS:
            out += [word, str((REPO / words[index]).resolve())]
            index += 1
        elif word.startswith("+incdir+"):
            dirs = word[len("+incdir+"):].split("+")
            out.append("+incdir+" + "+".join(str((REPO / d).resolve()) for d in dirs if d))
        elif word.startswith(("-", "+")):
            out.append(word)
        else:
            path = (REPO / word).resolve()
            if not path.is_file():
                raise ConfigError(f"missing source {word} in {list_file}")
            out.append(str(path))
    return out


def known_failures(path=KNOWN_FAILURES):
    """Test names with their reasons, one a line, name and reason split by a tab."""
    known = {}
    if path.is_file():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition("\t")
                known[name.strip()] = reason.strip()
    return known


def listed(path):
    """Test names of a list, one a line with an optional reason after a tab; returns (names, problems)."""
    names = []
    problems = []
    if not path.is_file():
        return names, [f"no list {path.relative_to(REPO)}"]
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name = line.split("\t", 1)[0].strip()
        if name in names:
            problems.append(f"{name} twice in {path.name} (line {number})")
        else:
            names.append(name)
    return names, problems


def test_lists():
    """The CI list and the release regression list, with every way they fail to hold each test exactly once.
    A test is a folder of dv/tests with a test.cfg or a long.cfg."""
    ci, problems = listed(CI_LIST)
    release, release_problems = listed(RELEASE_LIST)
    problems += release_problems
    folders = {path.name for path in TESTS.iterdir()
               if (path / "test.cfg").is_file() or (path / "long.cfg").is_file()}
    for name in sorted(folders - set(ci) - set(release)):
        problems.append(f"{name} is in neither {CI_LIST.name} nor {RELEASE_LIST.name}")
    for name in sorted(set(ci) & set(release)):
        problems.append(f"{name} is in both {CI_LIST.name} and {RELEASE_LIST.name}")
    for name in ci:
        if not (TESTS / name / "test.cfg").is_file():
            problems.append(f"{name} of {CI_LIST.name} has no test.cfg")
    for name in release:
        if name not in folders:
            problems.append(f"{name} of {RELEASE_LIST.name} has no test.cfg or long.cfg")
    for name in known_failures(NOT_UNDER_COVERAGE):
        if name not in ci:
            problems.append(f"{name} of {NOT_UNDER_COVERAGE.name} is not in {CI_LIST.name}")
    return ci, release, problems


def run_command(command, cwd, log, timeout, env=None, job=None):
    """Run a shell command in its own process group; returns (exit code, timed out). A command named by
    job, a pair of class and name, goes into the ledger of CPU time."""
    started = time.monotonic()
    code, timed_out, cpu = jobs.run(command, cwd=cwd, log=log, timeout=timeout, env=env, shell=True)
    if job:
        state = "timed out" if timed_out else "passed" if code == 0 else f"exit {code}"
        jobs.record(JOB_CLASS or job[0], JOB_LABEL + job[1], cpu, time.monotonic() - started, state)
    return code, timed_out


def make_tool(target, variables):
    assignments = " ".join(f"{key}={shlex.quote(str(value))}" for key, value in variables.items())
    return f"make -s --no-print-directory -C {shlex.quote(str(REPO))} -f tools/tools.mk {target} {assignments}"


def run_one(name, config, seed, binary, deadline):
    """One run of one test; any error in the runner itself counts as a failure of the run."""
    started = time.monotonic()
    try:
        return run_steps(name, config, seed, binary, deadline)
    except Exception as error:
        log = BUILD / ("coverage" if binary else "tests") / name / f"s{seed}" / "run.log"
        return name, seed, False, f"runner error: {error}", time.monotonic() - started, log


def source_words(config, name):
    """The absolute file list of a test, with the reduced build's define in front."""
    words = flatten((TESTS / name / config["files"]).resolve(), [], frozenset())
    if config["config"] == "reduced":
        words.insert(0, "+define+LFG_REDUCED")
    return words


def sources_of(words):
    """Every file a build reads: the listed sources and whatever lies in its include folders."""
    files = [Path(word) for word in words if not word.startswith(("-", "+")) and Path(word).is_file()]
    for word in words:
        if word.startswith("+incdir+"):
            for folder in word[len("+incdir+"):].split("+"):
                files += [path for path in Path(folder).glob("*") if path.is_file()]
    return files


def reusable(binary, files_list, words):
    """An earlier binary serves only if it was built from this file list and its build began after every
    source last changed. The file list is written as the build begins."""
    if not binary.is_file() or not files_list.is_file():
        return False
    if files_list.read_text() != "\n".join(words) + "\n":
        return False
    started = files_list.stat().st_mtime
    return all(path.stat().st_mtime < started for path in sources_of(words))


# A coroutine of the fast code longer than this holds a bench's initial block with its tasks inlined. At -Os the
# compiler spent most of the scheduler bench's build on the one file that held it. We compile such files at -O0,
# but only where they hold at least a third of the fast code, because the same files hold the eval functions,
# and in the top-level bench, where they are a tenth of the code, -O0 saved little of the build and slowed the
# longest of its runs.
LONG_COROUTINE_LINES = 20000
LONG_COROUTINE_SHARE = 1 / 3


def longest_coroutine(source):
    """Lines of the longest coroutine in a generated C++ file. A function starts on a line of its own and ends
    at a closing brace in the first column."""
    longest = 0
    start = None
    with source.open(errors="replace") as text:
        for number, line in enumerate(text):
            if start is None:
                if line.startswith("VlCoroutine ") and line.rstrip().endswith("{"):
                    start = number
            elif line.startswith("}"):
                longest = max(longest, number - start)
                start = None
    return longest


def class_list(classes, variable):
    """The names a Verilator class list assigns to one variable, one a line after the opening line."""
    names = []
    listing = False
    for line in classes.read_text().splitlines():
        if line.startswith(f"{variable} +="):
            listing = True
        elif listing and line.strip().endswith("\\"):
            names.append(line.strip().rstrip("\\").strip())
        else:
            listing = False
    return names


def unoptimised_objects(obj_dir, top):
    """Objects of the fast code that hold a long coroutine, each made a file of its own. Verilator compiles
    small files in groups, one file per group that includes its members, so a member with a long coroutine
    leaves its group and joins the fast classes alone, and the rest of the group keeps its optimisation."""
    classes = obj_dir / f"V{top}_classes.mk"
    fast = class_list(classes, "VM_CLASSES_FAST")

    # Long coroutines and the groups that hold them
    groups = {}
    for name in fast:
        lines = (obj_dir / f"{name}.cpp").read_text(errors="replace").splitlines(keepends=True)
        members = [line.split('"')[1] for line in lines
                   if line.startswith('#include "') and line.rstrip().endswith('.cpp"')]
        groups[name] = (lines, members or [f"{name}.cpp"])
    sizes = {member: (obj_dir / member).stat().st_size for _, members in groups.values() for member in members}
    long_members = {member for member in sizes if longest_coroutine(obj_dir / member) > LONG_COROUTINE_LINES}
    if sum(sizes[member] for member in long_members) < LONG_COROUTINE_SHARE * sum(sizes.values()):
        return []

    # Each long member out of its group
    objects = []
    for name, (lines, members) in groups.items():
        moved = [member for member in members if member in long_members]
        if moved == [f"{name}.cpp"]:
            objects.append(name)
        elif moved:
            kept = [line for line in lines if not any(f'"{member}"' in line for member in moved)]
            (obj_dir / f"{name}.cpp").write_text("".join(kept))
            objects += [Path(member).stem for member in moved]
    with classes.open("a") as text:
        text.write("".join(f"VM_CLASSES_FAST += {name}\n" for name in objects if name not in fast))
    return objects


def shared_runtime(obj_dir, top, make_command, log, deadline):
    """Verilator's runtime library, compiled once for every build whose make compiles it with the same
    commands. The first build to get the lock compiles it into its own folder and leaves a copy, and the others
    take that copy, which make then finds newer than its sources. Returns the CPU seconds spent here, or None
    where they could not be read."""
    names = class_list(obj_dir / f"V{top}_classes.mk", "VM_GLOBAL_FAST")
    names += class_list(obj_dir / f"V{top}_classes.mk", "VM_GLOBAL_SLOW")
    targets = " ".join(f"{name}.o" for name in names)
    if not names:
        return 0.0
    dry = subprocess.run(f"{make_command} -n {targets}", shell=True, capture_output=True, text=True)
    if dry.returncode != 0:
        raise OSError(f"make -n of the runtime library exited {dry.returncode}")
    commands = [line for line in dry.stdout.splitlines() if not line.startswith("make")]
    digest = hashlib.sha1("\n".join(commands).encode()).hexdigest()[:12]
    shared = BUILD / "coverage" / "bin" / f"runtime_{digest}"
    cpu = 0.0
    with open(shared.with_name(shared.name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if all((shared / f"{name}.o").is_file() for name in names):
            for name in names:
                shutil.copy(shared / f"{name}.o", obj_dir / f"{name}.o")
            with log.open("a") as text:
                text.write(f"run.py: runtime library taken from {shared.name}\n")
            return cpu
        code, timed_out, cpu = jobs.run(f"{make_command} {targets}", log=log, timeout=deadline, shell=True)
        if code == 0 and not timed_out:
            shared.mkdir(parents=True, exist_ok=True)
            for name in names:
                shutil.copy(obj_dir / f"{name}.o", shared / f"{name}.o")
    return cpu


def coverage_build(top, words, build_jobs, deadline, reuse=False):
    """Build one Verilator binary with coverage for a top module and file list; returns (binary, reason).

    Verilator writes the C++ first, and its make then compiles it with the objects of long coroutines at -O0
    and without the precompiled header, which was built at -Os and is refused at another level."""
    digest = hashlib.sha1("\n".join([top] + words).encode()).hexdigest()[:10]
    build_dir = BUILD / "coverage" / "bin" / f"{top}_{digest}"
    obj_dir = build_dir / "obj"
    if reuse and reusable(obj_dir / ("V" + top), build_dir / "files.f", words):
        return obj_dir / ("V" + top), ""
    shutil.rmtree(build_dir, ignore_errors=True)
    build_dir.mkdir(parents=True)
    files = build_dir / "files.f"
    files.write_text("\n".join(words) + "\n")
    log = build_dir / "build.log"
    reduced = " reduced" if "+define+LFG_REDUCED" in words else ""
    started = time.monotonic()
    # The simulator's default time unit is 1 ns. Verilator's is 1 ps, under which a clock of #1.111 would
    # round to 1 ps and the two clocks of a bench would lose their ratio.
    verilate = (f"verilator --cc --exe --main --timing --timescale 1ns/1ps --assert --coverage-line "
                f"--coverage-user -Wno-fatal -Wno-lint -Wno-style --x-initial unique --x-assign unique "
                f"--build-jobs {build_jobs} "
                f"-Mdir {shlex.quote(str(obj_dir))} --top-module {top} -f {shlex.quote(str(files))} "
                f"-o {shlex.quote('V' + top)}")
    code, timed_out, cpu = jobs.run(verilate, cwd=build_dir, log=log, timeout=deadline, shell=True)
    if code == 0 and not timed_out:
        try:
            objects = unoptimised_objects(obj_dir, top)
        except OSError as error:
            code = 1
            with log.open("a") as text:
                text.write(f"run.py: cannot read the generated code: {error}\n")
        else:
            (obj_dir / "unoptimised.mk").write_text(
                "".join(f"{name}.o: OPT_FAST = -O0\n{name}.o: VK_PCH_I_FAST =\n" for name in objects))
            with log.open("a") as text:
                text.write(f"run.py: compiled at -O0: {' '.join(objects) or 'none'}\n")
            remaining = max(1.0, deadline - (time.monotonic() - started))
            make_command = f"make -C {shlex.quote(str(obj_dir))} -f V{top}.mk -f unoptimised.mk OPT_SLOW=-O0"
            try:
                runtime_cpu = shared_runtime(obj_dir, top, make_command, log, remaining)
            except OSError as error:
                runtime_cpu = 0.0
                with log.open("a") as text:
                    text.write(f"run.py: runtime library not shared, it is built here: {error}\n")
            code, timed_out, compile_cpu = jobs.run(f"{make_command} -j {build_jobs}", cwd=build_dir, log=log,
                                                    timeout=remaining, shell=True)
            parts = (cpu, runtime_cpu, compile_cpu)
            cpu = None if None in parts else sum(parts)
    state = "timed out" if timed_out else "passed" if code == 0 else f"exit {code}"
    jobs.record(JOB_CLASS or "coverage", f"{JOB_LABEL}build {top}{reduced}", cpu, time.monotonic() - started,
                state)
    binary = obj_dir / ("V" + top)
    if timed_out or code != 0 or not binary.is_file():
        where = log.relative_to(REPO)
        return None, f"Verilator build {'timed out' if timed_out else 'failed'}, see {where}"
    return binary, ""


def shared_list(top, words):
    """The file list of one top and set of sources, at one path for every run that uses it. The simulator
    keys its cache by the command line, list path included, so runs share a build only through this path."""
    digest = hashlib.sha1("\n".join([top] + words).encode()).hexdigest()[:12]
    path = SIM_CACHE / "lists" / f"{top}_{digest}.f"
    text = "\n".join(words) + "\n"
    if not path.is_file() or path.read_text() != text:
        path.parent.mkdir(parents=True, exist_ok=True)
        temporary = path.with_name(f"{path.name}.{os.getpid()}.{threading.get_ident()}")
        temporary.write_text(text)
        os.replace(temporary, path)
    return path


def run_steps(name, config, seed, binary, deadline):
    coverage = binary is not None
    root = BUILD / ("coverage" if coverage else "tests") / name
    run_dir = root / f"s{seed}"
    shutil.rmtree(run_dir, ignore_errors=True)
    run_dir.mkdir(parents=True)
    log = run_dir / "run.log"
    started = time.monotonic()

    def result(ok, reason=""):
        return name, seed, ok, reason, time.monotonic() - started, log

    try:
        words = source_words(config, name)
    except ConfigError as error:
        log.write_text(f"{error}\n")
        return result(False, str(error))
    files = run_dir / "files.f"
    files.write_text("\n".join(words) + "\n")
    timeout = float(config["timeout"])

    kind = "coverage" if coverage else "test"
    if config["prepare"]:
        env = dict(os.environ, LFG_SEED=str(seed), LFG_REPO=str(REPO))
        code, timed_out = run_command(config["prepare"], run_dir, log, timeout, env,
                                      job=(kind, f"{name} s{seed} prepare"))
        if timed_out or code != 0:
            return result(False, "prepare timed out" if timed_out else f"prepare exited {code}")

    def sim_command(plusargs, data):
        if coverage:
            # Every variable starts at zero. Random two-state values at time zero would trip the checkers'
            # guards against unknown enables before the first reset edge, where the simulator has X.
            return (f"{shlex.quote(str(binary))} +verilator+seed+{seed} "
                    f"+verilator+rand+reset+0 +verilator+coverage+file+{data} {plusargs}")
        return make_tool("tool-sim", {"SIM_FILES": shared_list(config["top"], words), "SIM_TOP": config["top"],
                                      "SIM_SEED": seed, "SIM_ARGS": plusargs, "RUN_DIR": run_dir,
                                      "SIM_CACHE": SIM_CACHE})

    # A test with several runs simulates each from its own case folder, and its compare step then judges them
    # together. Every run is simulated even when an earlier one failed, and under coverage each run writes its
    # own data file.
    runs = config["runs"].split() or [""]
    failures = []
    for run in runs:
        sim_log = run_dir / (f"sim_{run}.log" if run else "sim.log")
        plusargs = f"{config['plusargs']} +CASE_DIR={run}" if run else config["plusargs"]
        data = f"coverage_{run}.dat" if run else "coverage.dat"
        code, timed_out = run_command(sim_command(plusargs, data), run_dir, sim_log, timeout,
                                      job=(kind, f"{name} s{seed}{' ' + run if run else ''}"))
        text = sim_log.read_text(errors="replace")
        lines = [line.strip() for line in text.splitlines()]
        label = f"run {run}: " if run else ""
        if timed_out:
            failures.append(f"{label}timed out after {timeout:.0f} s")
        elif code != 0:
            failures.append(f"{label}simulator exited {code}")
        elif any("TEST FAILED" in line for line in lines):
            failures.append(f"{label}TEST FAILED in log")
        elif not any("TEST PASSED" in line for line in lines):
            failures.append(f"{label}no TEST PASSED line")
    if failures:
        return result(False, ", ".join(failures))
    if config["compare"]:
        env = dict(os.environ, LFG_SEED=str(seed), LFG_REPO=str(REPO))
        code, timed_out = run_command(config["compare"], run_dir, log, timeout, env,
                                      job=(kind, f"{name} s{seed} compare"))
        if timed_out or code != 0:
            return result(False, "compare timed out" if timed_out else f"compare exited {code}")
    if coverage:
        for run in runs:
            data = run_dir / (f"coverage_{run}.dat" if run else "coverage.dat")
            if not data.is_file():
                return result(False, f"no coverage data written in {data.name}")
        for run in runs:
            data = run_dir / (f"coverage_{run}.dat" if run else "coverage.dat")
            shutil.copy(data, BUILD / "coverage" / "data" / f"{name}_s{seed}{'_' + run if run else ''}.dat")
    return result(True)


def coverage_runs(selected, workers, slots, reuse=False):
    """Build each distinct top module and file list once, then run its tests on the shared binary.

    Builds and runs share the workers. A run whose binary is ready goes before any build, and among runs and
    among builds the longest expected first, judged by the test timeouts. Yields the outcome of every run as
    it ends."""
    # Only the data of the tests in this run is replaced, so a few tests can be run again on their own
    data_dir = BUILD / "coverage" / "data"
    data_dir.mkdir(parents=True, exist_ok=True)
    for name, _, seed in selected:
        for data in data_dir.glob(f"{name}_s{seed}.dat"):
            data.unlink()
        for data in data_dir.glob(f"{name}_s{seed}_*.dat"):
            data.unlink()
    groups = {}
    for name, config, seed in selected:
        try:
            words = source_words(config, name)
        except ConfigError as error:
            yield name, seed, False, str(error), 0.0, BUILD / "coverage" / name / f"s{seed}" / "run.log"
            continue
        groups.setdefault((config["top"], tuple(words)), []).append((name, config, seed))

    # Verilator compiles one C++ file per build job, and with one job the whole top level is a single file
    # that takes many times longer, so every build gets two. A build holds one job slot all the same, since
    # its two compilers overlap only part of the time.
    build_jobs = 2
    tasks = queue.PriorityQueue()
    outcomes = queue.Queue()
    order = itertools.count()

    def build_then_run(top, words, members):
        try:
            binary, reason = coverage_build(top, list(words), build_jobs, 3600, reuse)
        except Exception as error:
            binary, reason = None, f"runner error in the build: {error}"
        for name, config, seed in members:
            if binary is None:
                log = BUILD / "coverage" / name / f"s{seed}" / "run.log"
                outcomes.put((name, seed, False, reason, 0.0, log))
            else:
                task = functools.partial(run_one, name, config, seed, binary, 1800)
                tasks.put(((0, -float(config["timeout"])), next(order), task, True))

    for (top, words), members in groups.items():
        longest = max(float(config["timeout"]) for _, config, _ in members)
        tasks.put(((1, -longest), next(order), functools.partial(build_then_run, top, words, members), False))

    def worker():
        while True:
            _, _, task, is_run = tasks.get()
            if task is None:
                return
            token = slots.acquire()
            try:
                if is_run:
                    outcomes.put(task())
                else:
                    task()
            except Exception as error:
                print(f"coverage: runner error: {error}", flush=True)
            finally:
                slots.release(token)

    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, workers))]
    for thread in threads:
        thread.start()
    for _ in range(sum(len(members) for members in groups.values())):
        yield outcomes.get()
    for _ in threads:
        tasks.put(((2, 0.0), next(order), None, False))


def simulator_runs(selected, workers, slots):
    """Run every test in the simulator and yield each outcome as it ends.

    Runs of one top module and file list share one build in the simulator's cache. The cheapest run of each
    build goes first and builds it, and the other runs of that build wait for it, so that no two runs build
    the same thing at once. The rest go longest first, judged by the test timeouts."""
    outcomes = queue.Queue()
    order = []
    first = {}
    for name, config, seed in selected:
        try:
            key = (config["top"], tuple(source_words(config, name)))
        except ConfigError as error:
            outcomes.put((name, seed, False, str(error), 0.0, BUILD / "tests" / name / f"s{seed}" / "run.log"))
            continue
        job = (float(config["timeout"]), name, config, seed, key)
        order.append(job)
        if key not in first or job[0] < first[key][0]:
            first[key] = job
    leaders = sorted(first.values(), key=lambda job: job[0])
    rest = sorted((job for job in order if first[job[4]] is not job), key=lambda job: -job[0])
    pending = leaders + rest
    built = set()
    condition = threading.Condition()

    def next_job():
        with condition:
            while pending:
                for index, job in enumerate(pending):
                    if job[4] in built or first[job[4]] is job:
                        return pending.pop(index)
                condition.wait()
            return None

    def worker():
        while True:
            job = next_job()
            if job is None:
                return
            token = slots.acquire()
            try:
                outcomes.put(run_one(job[1], job[2], job[3], None, 1800))
            finally:
                slots.release(token)
                with condition:
                    built.add(job[4])
                    condition.notify_all()

    count = len(order) + outcomes.qsize()
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, workers))]
    for thread in threads:
        thread.start()
    for _ in range(count):
        yield outcomes.get()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tests", nargs="*", help="test names (default: every folder with a test.cfg)")
    parser.add_argument("-j", "--jobs", type=int, default=jobs.cores())
    parser.add_argument("--coverage", action="store_true", help="build and run in Verilator with coverage")
    parser.add_argument("--reuse", action="store_true",
                        help="under coverage, keep a binary built from the same file list after its last source change")
    parser.add_argument("--long", action="store_true",
                        help="run the named tests from their long.cfg, which the default run leaves out")
    parser.add_argument("--release", action="store_true",
                        help="run the release regression list, or the named tests of it, each from its long.cfg "
                        "where it has one")
    args = parser.parse_args()

    if args.long and not args.tests:
        parser.error("--long needs test names")
    if args.release and (args.long or args.coverage):
        parser.error("--release goes with neither --long nor --coverage")
    known = known_failures()
    skipped = known_failures(NOT_UNDER_COVERAGE) if args.coverage else {}
    selected = []
    failed = 0
    passed = 0

    # A run of a whole list first checks that each test is in exactly one list
    names = args.tests
    if not names or args.release:
        ci, release, problems = test_lists()
        for problem in problems:
            print(f"FAIL       test lists: {problem}", flush=True)
        failed += len(problems)
        if args.release:
            outside = [name for name in names if name not in release]
            for name in outside:
                print(f"FAIL       {name}: not in {RELEASE_LIST.name}", flush=True)
            failed += len(outside)
            names = [name for name in names if name in release] if names else release
        elif not names:
            names = ci

    for name in names:
        try:
            cfg_name = "long.cfg" if args.long else "test.cfg"
            if args.release and (TESTS / name / "long.cfg").is_file():
                cfg_name = "long.cfg"
            if not (TESTS / name / cfg_name).is_file():
                raise ConfigError(f"no test named {name}")
            config = read_config(TESTS / name, cfg_name)
            seeds = [int(seed) for seed in config["seeds"].split()]
        except (ConfigError, ValueError) as error:
            print(f"FAIL       {name}: {error}", flush=True)
            failed += 1
            continue
        if name in skipped:
            print(f"NOT RUN    {name} under coverage: {skipped[name]}", flush=True)
            continue
        selected += [(name, config, seed) for seed in seeds]

    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, jobs.stop_all)
    started = time.monotonic()
    slots = jobs.Slots()
    if args.coverage:
        results = coverage_runs(selected, args.jobs, slots, args.reuse)
    else:
        results = simulator_runs(selected, args.jobs, slots)
    for name, seed, ok, reason, seconds, log in results:
        label = f"{name} s{seed}"
        where = log.parent.relative_to(REPO)
        if name in known:
            state = "KNOWN-FAIL now passes" if ok else "KNOWN-FAIL"
            print(f"{state:10} {label} ({seconds:.1f} s) {where}: {known[name]}", flush=True)
        elif ok:
            passed += 1
            print(f"PASS       {label} ({seconds:.1f} s)", flush=True)
        else:
            failed += 1
            print(f"FAIL       {label} ({seconds:.1f} s) {reason}, see {where}", flush=True)

    if args.coverage:
        print(f"coverage runs took {time.monotonic() - started:.0f} s of wall clock on {args.jobs} jobs")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
