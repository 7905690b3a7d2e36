#!/usr/bin/env python3
"""Guarded commits that keep phase lock: each passes after four integrations and frees its slot for the next."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (LOCK_MILLISECONDS, CommitPlan, Scenario, bank_of, build, fast_lock,  # noqa: E402
                           locked_restore)
from lfg_model.rcfg import OUTCOME_PASSED  # noqa: E402

EPOCHS = 17
CHAN = 5
LOCKED_BLOCK = 40


def passed(run, chain):
    outcomes = [report.outcome for report in chain.runs[CHAN].commits]
    if outcomes != [OUTCOME_PASSED, OUTCOME_PASSED]:
        raise SystemExit(f"scenario error: guarded commits end with outcomes {outcomes} in the model, not passes")


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS)
    grid = EpochGrid(first=45000, period=40920)
    plans = [fast_lock(plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=8)),
             plan_channel(truth, "L1CA-B", chan=10, engine=1, block=9)]
    guard = plans[0]

    # The guarded channel goes into phase lock by a restore before the first epoch, in place of a pull-in
    restores = [locked_restore(words, truth, grid, guard, "L1CA-A", LOCKED_BLOCK)]
    commits = {CHAN: [CommitPlan(300, bank_of(guard, spacing=12000), guarded=True, guard_len=4),
                      CommitPlan(800, bank_of(guard, spacing=16384, engine=1), guarded=True, guard_len=4)]}
    scenario = Scenario(grid, plans, EPOCHS, commits, restores=restores, milliseconds=LOCK_MILLISECONDS)
    build(args.out, args.seed, scenario, runs=("with",), check=passed)


if __name__ == "__main__":
    main()
