#!/usr/bin/env python3
"""A guarded commit to a wrong code loses phase lock, rolls back in hardware and tracks on from the guard image.
The model's records must show the L5 pilot beside it in phase lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, check_pilot_lock, codes, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, fast_lock  # noqa: E402

EPOCHS = 36
WRONG_CODE_SEED = 99
PILOT = 62


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    grid = EpochGrid(first=45000, period=40920)
    plans = [fast_lock(plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8)),
             plan_channel(truth, "L1CA-B", chan=17, engine=1, block=9),
             fast_lock(plan_channel(truth, "L5-0", chan=PILOT, engine=0, block=10, component=1))]
    wrong = codes.gold_config(np.random.default_rng(WRONG_CODE_SEED))
    commits = {5: [CommitPlan(1800, bank_of(plans[0], code=wrong), guarded=True, guard_len=20)]}
    build(args.out, args.seed, Scenario(grid, plans, EPOCHS, commits), runs=("with",),
          check=lambda run, chain: check_pilot_lock(chain, grid, [PILOT]))


if __name__ == "__main__":
    main()
