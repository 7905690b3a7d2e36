#!/usr/bin/env python3
"""Guarded commits that keep phase lock: each passes after four integrations and frees its slot for the next."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, fast_lock  # noqa: E402

EPOCHS = 36


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    grid = EpochGrid(first=45000, period=40920)
    plans = [fast_lock(plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8)),
             plan_channel(truth, "L1CA-B", chan=17, engine=1, block=9)]
    guard = plans[0]
    commits = {5: [CommitPlan(1800, bank_of(guard, spacing=12000), guarded=True, guard_len=4),
                   CommitPlan(2300, bank_of(guard, spacing=16384, engine=1), guarded=True, guard_len=4)]}
    build(args.out, args.seed, Scenario(grid, plans, EPOCHS, commits), runs=("with",))


if __name__ == "__main__":
    main()
