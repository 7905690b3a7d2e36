#!/usr/bin/env python3
"""Jobs of a check: their CPU time, as user plus system seconds over each job and its descendants, and the
slots they share with make's jobserver."""

import argparse
import os
import re
import select
import threading
import signal
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
LEDGER = Path(os.environ.get("LFG_CPU_LEDGER", REPO / "build" / "cpu" / "jobs.tsv"))
CLASSES = ("lint", "pytest", "test", "elab", "coverage", "formal", "mutants")
# Process groups of the jobs that run now, for stop_all
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def cores():
    """The cores this process may run on, which taskset can make fewer than the machine has"""
    return len(os.sched_getaffinity(0))


def group_cpu(group):
    """User plus system seconds of every live process of a process group, with the children they have
    reaped. Read from /proc just before the group is killed, since the kill loses what it had not reaped."""
    ticks = os.sysconf("SC_CLK_TCK")
    total = 0
    for entry in Path("/proc").iterdir():
        if not entry.name.isdigit():
            continue
        try:
            fields = (entry / "stat").read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields after the name: state is 0, pgrp 2, utime 11, stime 12, cutime 13, cstime 14
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / ticks


def run(command, cwd=None, log=None, timeout=None, env=None, shell=False, own_group=None):
    """Run a command and wait for it with wait4, so that the CPU time of the command and of every
    descendant it waited for is known. Returns (exit code or None, timed out, CPU seconds). A command with
    a time-out, or with own_group, runs in a process group of its own that stop_all can end, and one cut at
    its time-out reports the CPU its group had used up to the cut."""
    if own_group is None:
        own_group = bool(timeout)
    handle = open(log, "ab") if log else None
    try:
        process = subprocess.Popen(command, cwd=cwd, shell=shell, env=env, start_new_session=own_group,
                                   stdout=handle, stderr=subprocess.STDOUT if handle else None)
    finally:
        if handle:
            handle.close()
    deadline = time.monotonic() + timeout if timeout else None
    if own_group:
        with RUNNING_LOCK:
            RUNNING.add(process.pid)
    try:
        pause = 0.01
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                process.returncode = os.waitstatus_to_exitcode(status)
                # A command ended by a signal may leave children that it never waited for, whose time
                # wait4 does not see, so its CPU time is reported as unknown
                if process.returncode < 0:
                    return process.returncode, False, None
                return process.returncode, False, usage.ru_utime + usage.ru_stime
            if deadline and time.monotonic() > deadline:
                try:
                    used = group_cpu(process.pid)
                except OSError:
                    used = None
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(status)
                return None, True, used
            time.sleep(pause)
            pause = min(0.2, pause * 1.5)
    finally:
        with RUNNING_LOCK:
            RUNNING.discard(process.pid)


def stop_all(signal_number, frame):
    """Signal handler of a runner. Its jobs run in process groups of their own, which a signal to the
    runner does not reach. They get the same signal first, so that a runner among them can stop its own
    jobs, and are killed a few seconds later."""
    with RUNNING_LOCK:
        groups = list(RUNNING)
    for number in (signal_number, signal.SIGKILL):
        for group in groups:
            try:
                os.killpg(group, number)
            except OSError:
                pass
        if number != signal.SIGKILL:
            time.sleep(3)
    # Worker threads would go on to start queued jobs, so the runner leaves at once
    sys.stdout.flush()
    os._exit(128 + signal_number)

class Slots:
    """Job slots. Under make -j a runner holds one slot from make and takes every further one from make's
    jobserver, so that all runners of one make call together run as many jobs as make was given. Outside
    make only the runner's own worker count limits it."""

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.fifo = None
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fifo = os.open(match.group(1), os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                self.fifo = None

    def acquire(self):
        """A slot: the runner's own (an empty token) as soon as it is free, or else a token from make.
        Both are watched, so that a runner whose own slot comes free never waits on make meanwhile."""
        while True:
            with self.lock:
                if self.own_free or self.fifo is None:
                    self.own_free = False
                    return b""
            ready, _, _ = select.select([self.fifo], [], [], 0.2)
            if ready:
                try:
                    token = os.read(self.fifo, 1)
                except (BlockingIOError, InterruptedError):
                    continue
                if token:
                    return token

    def release(self, token):
        if token:
            os.write(self.fifo, token)
        else:
            with self.lock:
                self.own_free = True


def record(kind, name, cpu, wall, state):
    """One line of the ledger, written in one append so that parallel jobs do not mix their lines."""
    LEDGER.parent.mkdir(parents=True, exist_ok=True)
    cpu_text = "-" if cpu is None else f"{cpu:.2f}"
    line = f"{kind}\t{name}\t{cpu_text}\t{wall:.1f}\t{state}\n"
    descriptor = os.open(LEDGER, os.O_WRONLY | os.O_APPEND | os.O_CREAT, 0o644)
    try:
        os.write(descriptor, line.encode())
    finally:
        os.close(descriptor)


def read_ledger(path):
    """Every job of the ledger as (class, name, CPU seconds or None, wall seconds, state)."""
    jobs = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split("\t")
        try:
            if len(fields) != 5:
                raise ValueError("not five fields")
            kind, name, cpu, wall, state = fields
            jobs.append((kind, name, None if cpu == "-" else float(cpu), float(wall), state))
        except ValueError as error:
            problems.append(f"{path}:{number}: {error}: {line[:80]}")
    return jobs, problems


def report(total=None, wall=None, top=10):
    """Total, CPU by class and the largest jobs, as text that pastes into a table."""
    if not LEDGER.is_file():
        print(f"cpu: no ledger at {LEDGER}, so no job reported its CPU time")
        return 1
    jobs, problems = read_ledger(LEDGER)
    known = [job for job in jobs if job[2] is not None]
    unknown = [job for job in jobs if job[2] is None]
    measured = sum(job[2] for job in known)
    print("cpu: CPU time (user plus system) of the check's jobs")
    if total is not None:
        print(f"cpu: total {total:.0f} s ({total / 3600:.2f} h) over all processes, "
              f"{wall:.0f} s of wall clock on {cores()} cores")
    print(f"cpu: {len(jobs)} jobs, {measured:.0f} s ({measured / 3600:.2f} h) reported by the jobs themselves")
    if total is not None:
        print(f"cpu: {total - measured:.0f} s in make and the runners outside any job")
    by_class = defaultdict(lambda: [0, 0.0, 0])
    for kind, _, cpu, _, _ in jobs:
        by_class[kind][0] += 1
        if cpu is None:
            by_class[kind][2] += 1
        else:
            by_class[kind][1] += cpu
    print(f"cpu: {'class':10} {'jobs':>5} {'CPU s':>9} {'share':>6}")
    for kind in sorted(by_class, key=lambda kind: -by_class[kind][1]):
        count, cpu, missing = by_class[kind]
        share = 100.0 * cpu / measured if measured else 0.0
        note = f", {missing} not read" if missing else ""
        print(f"cpu: {kind:10} {count:5} {cpu:9.0f} {share:5.1f}%{note}")
    print(f"cpu: the {min(top, len(known))} largest jobs")
    for kind, name, cpu, job_wall, state in sorted(known, key=lambda job: -job[2])[:top]:
        print(f"cpu: {cpu:9.0f} s {job_wall:8.0f} s wall  {kind:9} {name} ({state})")
    for kind, name, _, job_wall, state in unknown:
        print(f"cpu: CPU NOT READ {kind} {name} ({state}, {job_wall:.0f} s wall)")
    for problem in problems:
        print(f"cpu: unparsed ledger line {problem}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    job = commands.add_parser("job", help="run one command as a job of the ledger and exit with its code")
    job.add_argument("kind", choices=CLASSES)
    job.add_argument("name")
    job.add_argument("--log", type=Path, help="send the command's output to this file")
    job.add_argument("argv", nargs=argparse.REMAINDER)
    total = commands.add_parser("total", help="start a new ledger, run the command, then report")
    total.add_argument("argv", nargs=argparse.REMAINDER)
    commands.add_parser("report", help="report the ledger as it stands")
    args = parser.parse_args()

    argv = getattr(args, "argv", [])
    if argv and argv[0] == "--":
        argv = argv[1:]
    if args.command == "report":
        return report()
    if not argv:
        parser.error("no command given")
    if args.command == "job":
        started = time.monotonic()
        if args.log:
            args.log.parent.mkdir(parents=True, exist_ok=True)
            args.log.unlink(missing_ok=True)
        try:
            code, _, cpu = run(argv, log=args.log)
        except OSError as error:
            print(f"cpu: {args.name} could not start: {error}", file=sys.stderr)
            record(args.kind, args.name, None, time.monotonic() - started, "not started")
            return 127
        record(args.kind, args.name, cpu, time.monotonic() - started, "passed" if code == 0 else f"exit {code}")
        return code if code >= 0 else 128 - code
    LEDGER.parent.mkdir(parents=True, exist_ok=True)
    LEDGER.unlink(missing_ok=True)
    started = time.monotonic()
    # The check's output goes straight through, and make's own children are counted with it
    code, _, cpu = run(argv)
    wall = time.monotonic() - started
    if cpu is None:
        print(f"cpu: total CPU NOT READ, since the check was ended by a signal after {wall:.0f} s")
    report(cpu, wall)
    return code if code >= 0 else 128 - code


if __name__ == "__main__":
    sys.exit(main())
