#!/usr/bin/env python3
"""A commit that lengthens the integration of a 45 dB-Hz channel restored into tracking with signal present.

The channel runs 1 ms integrations with a C/N0 window of eight, and the commit switches it to 2 ms. The model
must show signal present in every record, and the estimate of the last 1 ms window in every record until the
first window of 2 ms integrations closes, 16 periods after the target period. The testbench compares every
record with the model."""

import math
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (LOCK_BLOCK, LOCK_MILLISECONDS, CommitPlan, Scenario, bank_of, build,  # noqa: E402
                           fast_lock, locked_restore)
from lfg_model.loop import LOCK_SIGNAL  # noqa: E402
from lfg_model.rcfg import OUTCOME_COMMITTED  # noqa: E402
from lfg_model.snapshot import unpack_loop  # noqa: E402
from lfg_model.top import loop_config  # noqa: E402

CN0 = {"L1CA-B": 45.0}
CHAN = 5
LOCKED_BLOCK = 40
COMMIT_BLOCK = 900
BLOCKS_PER_MS = 80
WINDOW = 3
NEW_MS = 2
# Epochs after the new window closes
TAIL_EPOCHS = 3


def longer(loop):
    """The same loop on 2 ms integrations, with the C/N0 shift and offset of that length."""
    base = loop_config("bpsk1", loop.component, NEW_MS, 20)
    offset = round(-10 * math.log10(NEW_MS * 1e-3) * 256)
    return replace(base, lock_shift=loop.lock_shift, cn0_window=loop.cn0_window, cn0_offset=offset)


def check(run, chain):
    channel = chain.runs[CHAN]
    reports = channel.commits
    if [report.outcome for report in reports] != [OUTCOME_COMMITTED]:
        raise SystemExit(f"scenario error: commit outcomes {[report.outcome for report in reports]} in the model")
    target = reports[0].target
    close = target + (1 << WINDOW) * NEW_MS - 1
    records = sorted(channel.observables.items())
    marks = "".join(str(record["lock"] >> 1 & 1) for _, record in records)
    print(f"model: channel {CHAN} target period {target}, switch block {reports[0].switch_block}, first 2 ms "
          f"window closes at period {close}; signal present by epoch {marks}")
    print("model: C/N0 by epoch " + " ".join(f"{record['period']}:{record['cn0'] / 256:.2f}"
                                             for _, record in records))
    cleared = [epoch for epoch, record in records if not record["lock"] & LOCK_SIGNAL]
    if cleared:
        raise SystemExit(f"scenario error: signal present clear in the records of epochs {cleared}")

    # A record latched in period p follows the dumps up to period p - 1
    before = [record for _, record in records if record["period"] <= target]
    held = [record for _, record in records if target < record["period"] <= close]
    after = [record for _, record in records if record["period"] > close + 1]
    if not before or not held or len(after) < TAIL_EPOCHS - 1:
        raise SystemExit(f"scenario error: {len(before)} records before the switch, {len(held)} up to the close and "
                         f"{len(after)} after it")
    value = before[-1]["cn0"]
    moved = [record["period"] for record in held if record["cn0"] != value]
    if moved:
        raise SystemExit(f"scenario error: the estimate changes in periods {moved} before the new window closes")
    if after[0]["cn0"] == value:
        raise SystemExit(f"scenario error: no new estimate after period {close}")
    print(f"model: C/N0 {value / 256:.2f} dB-Hz held in {len(held)} records, then {after[0]['cn0'] / 256:.2f} dB-Hz")


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS, CN0)
    grid = EpochGrid(first=45000, period=40920)
    plan = fast_lock(plan_channel(truth, "L1CA-B", chan=CHAN, engine=0, block=8))
    plan = replace(plan, loop=replace(plan.loop, cn0_window=WINDOW))

    restores = [locked_restore(words, truth, grid, plan, "L1CA-B", LOCKED_BLOCK)]
    image = unpack_loop(restores[0].image.loop)
    if not image.signal_present or not image.phase_lock:
        raise SystemExit(f"scenario error: the model's run has signal present {image.signal_present} and phase "
                         f"lock {image.phase_lock} at block {LOCK_BLOCK}")
    commits = {CHAN: [CommitPlan(COMMIT_BLOCK, bank_of(plan, loop=longer(plan.loop)))]}
    # The switch lies about two periods after the commit's block, and the first 2 ms window closes 16 periods later
    epochs = COMMIT_BLOCK // BLOCKS_PER_MS + 2 + (1 << WINDOW) * NEW_MS + TAIL_EPOCHS
    scenario = Scenario(grid, [plan], epochs, commits, restores=restores, milliseconds=LOCK_MILLISECONDS, cn0=CN0)
    build(args.out, args.seed, scenario, runs=("with",), check=check)


if __name__ == "__main__":
    main()
