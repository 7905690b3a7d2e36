#!/usr/bin/env python3
"""Run every task of the proofs in dv/formal, the longest first, as many at once as there are job slots."""

import argparse
import os
import re
import signal
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import jobs  # noqa: E402

REPO = Path(__file__).resolve().parent.parent.parent
FORMAL = REPO / "dv" / "formal"
WORK = REPO / "build" / "formal"


def tasks_of(proof):
    """The tasks of a .sby file as (file, task) pairs, with task None for a file without a tasks section."""
    section = None
    tasks = []
    for line in proof.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text.startswith("["):
            section = text
            continue
        if section == "[tasks]" and text:
            tasks.append(text.split()[0].rstrip(":"))
    return [(proof.stem, task) for task in tasks] or [(proof.stem, None)]


def label(proof, task):
    return f"{proof}.{task}" if task else proof


def prove(proof, task):
    """One task with sby in its own folder; returns (passed, log)."""
    name = label(proof, task)
    log = WORK / f"{name}.log"
    log.unlink(missing_ok=True)
    # Each task gets a prefix of its own, because sby keeps one status database under a shared prefix and
    # two tasks of one file started together race on it
    command = ["sby", "-f", "--prefix", str(WORK / name), f"{proof}.sby"] + ([task] if task else [])
    started = time.monotonic()
    try:
        code, _, cpu = jobs.run(command, cwd=FORMAL, log=log, env=dict(os.environ, TMPDIR="/tmp"), own_group=True)
    except OSError as error:
        log.write_text(f"formal: sby could not start: {error}\n")
        jobs.record("formal", name, None, time.monotonic() - started, "not started")
        return False, log
    jobs.record("formal", name, cpu, time.monotonic() - started, "passed" if code == 0 else f"exit {code}")
    return code == 0, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=jobs.cores())
    parser.add_argument("--first", default="", help="tasks to start before the rest, in this order, "
                        "named file.task (or file alone for a file without tasks)")
    parser.add_argument("select", nargs="*", help="proof files or file.task names (default: every task)")
    args = parser.parse_args()

    everything = [pair for proof in sorted(FORMAL.glob("*.sby")) for pair in tasks_of(proof)]
    if args.select:
        everything = [pair for pair in everything if pair[0] in args.select or label(*pair) in args.select]
    if not everything:
        print("formal: no proofs found in dv/formal")
        return 1
    first = args.first.split()
    rank = {name: index for index, name in enumerate(first)}
    pending = sorted(everything, key=lambda pair: (rank.get(label(*pair), len(first)), label(*pair)))

    WORK.mkdir(parents=True, exist_ok=True)
    for number in (signal.SIGINT, signal.SIGTERM, signal.SIGHUP):
        signal.signal(number, jobs.stop_all)
    slots = jobs.Slots()
    results = {}
    lock = threading.Lock()

    def worker():
        while True:
            with lock:
                if not pending:
                    return
                proof, task = pending.pop(0)
            token = slots.acquire()
            try:
                outcome = prove(proof, task)
            finally:
                slots.release(token)
            with lock:
                results[(proof, task)] = outcome
            print(f"formal: {label(proof, task)} {'PASS' if outcome[0] else 'FAIL'}", flush=True)

    threads = [threading.Thread(target=worker) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    # Every task once more in file order, with the engines' answers from sby's log
    status = 0
    done = re.compile(r"\[([^\]]*)\] DONE \((\w+)")
    for pair in everything:
        passed, log = results.get(pair, (False, None))
        if passed:
            print(f"formal: {label(*pair)} PASS")
        else:
            status = 1
            where = log.relative_to(REPO) if log else "no log"
            print(f"formal: {label(*pair)} FAIL, see {where}")
        if log and log.is_file():
            for match in done.finditer(log.read_text(errors="replace")):
                print(f"formal:   {match.group(1).rsplit('/', 1)[-1]} {match.group(2)}")
    return status


if __name__ == "__main__":
    sys.exit(main())
