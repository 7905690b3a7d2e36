#!/usr/bin/env python3
"""A guarded commit to a wrong code loses phase lock, rolls back in hardware and tracks on from the guard image."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, codes, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (LOCK_MILLISECONDS, CommitPlan, Scenario, bank_of, build, fast_lock,  # noqa: E402
                           locked_restore)
from lfg_model.rcfg import OUTCOME_ROLLED_BACK  # noqa: E402

EPOCHS = 17
WRONG_CODE_SEED = 99
CHAN = 5
LOCKED_BLOCK = 40


def rolled_back(run, chain):
    outcomes = [report.outcome for report in chain.runs[CHAN].commits]
    if outcomes != [OUTCOME_ROLLED_BACK]:
        raise SystemExit(f"scenario error: the guarded commit ends with outcomes {outcomes} in the model, "
                         "not a rollback")


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS)
    grid = EpochGrid(first=45000, period=40920)
    plans = [fast_lock(plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=8)),
             plan_channel(truth, "L1CA-B", chan=10, engine=1, block=9),
             plan_channel(truth, "L5-0", chan=13, engine=0, block=10, component=1)]
    wrong = codes.gold_config(np.random.default_rng(WRONG_CODE_SEED))

    # The guarded channel goes into phase lock by a restore before the first epoch, in place of a pull-in
    restores = [locked_restore(words, truth, grid, plans[0], "L1CA-A", LOCKED_BLOCK)]
    commits = {CHAN: [CommitPlan(300, bank_of(plans[0], code=wrong), guarded=True, guard_len=20)]}
    scenario = Scenario(grid, plans, EPOCHS, commits, restores=restores, milliseconds=LOCK_MILLISECONDS)
    build(args.out, args.seed, scenario, runs=("with",), check=rolled_back)


if __name__ == "__main__":
    main()
