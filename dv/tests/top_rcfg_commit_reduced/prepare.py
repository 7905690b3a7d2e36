#!/usr/bin/env python3
"""One channel of the reduced build with a loop bandwidth commit, in as few blocks as the change needs.

The commit is stamped two blocks after the start, so its target period is the one after the partial dump and
the channel's first loop update already runs on the new gains. The only epoch falls just after that update, and
the model must show its record changed by the commit."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, loop_gains, run_model  # noqa: E402

CHANNEL = 5
START_BLOCK = 8
COMMIT_BLOCK = 10
TARGET_PERIOD = 1


def scenario(truth):
    # L1CA-B dumps in blocks 11 and 91, so tick 47,120 (block 92) is the first latch after a loop update. The
    # grid cannot place an epoch less than one period after it is armed.
    grid = EpochGrid(first=47120, period=40920)
    plan = plan_channel(truth, "L1CA-B", chan=CHANNEL, engine=0, block=START_BLOCK)
    wider = bank_of(plan, loop=loop_gains(plan.loop, "bpsk1", 1.0, pll_hz=15.0, order=2))
    return Scenario(grid, [plan], 1, {CHANNEL: [CommitPlan(COMMIT_BLOCK, wider)]})


def check_visible(words, truth, current):
    """The commit must land on the planned period and change the record of the epoch."""
    with_commit = run_model(words, truth, current, True)[0].runs[CHANNEL]
    without = run_model(words, truth, current, False)[0].runs[CHANNEL]
    report = with_commit.commits[0]
    if report.target != TARGET_PERIOD or not report.finished():
        raise SystemExit(f"commit target {report.target}, finished {report.finished()}, planned period "
                         f"{TARGET_PERIOD}")
    epoch = current.grid.first_index
    if with_commit.observables[epoch] == without.observables[epoch]:
        raise SystemExit(f"epoch {epoch} is the same with and without the commit")


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    current = scenario(truth)
    words, truth = build(args.out, args.seed, current, runs=("with",))
    check_visible(words, truth, current)


if __name__ == "__main__":
    main()
