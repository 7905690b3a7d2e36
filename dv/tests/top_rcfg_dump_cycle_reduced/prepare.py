#!/usr/bin/env python3
"""Commits of the reduced build accepted in the cycle the write-back of the channel's dump burst lands.

The bench times each write from the burst's issue, by the burst length and bus latency that the last commit saw,
so from the second commit of a channel on the acceptance should meet the write-back. The commits and the records
are planned as for any other commit stamped in the block after the dump's."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import Chain, CommitPlan, Scenario, bank_of, build, truth_ram  # noqa: E402

EPOCHS = 5
COMMITS = 2
SPACINGS = (12000, 16384)


def scenario(words, truth):
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8),
             plan_channel(truth, "L1CA-B", chan=12, engine=1, block=9),
             plan_channel(truth, "L5-1", chan=9, engine=1, block=10, component=1)]
    reference = Chain(words, truth_ram(truth), grid, plans[:2]).run((grid.tick(EPOCHS - 1) >> 9) + 1)
    commits = {}
    for plan in plans[:2]:
        dumps = [block for block, _, _ in reference[plan.chan].dumps if block > 50]
        commits[plan.chan] = [CommitPlan(dumps[2 * index] + 2, bank_of(plan, spacing=SPACINGS[index % 2]))
                              for index in range(COMMITS)]
    return Scenario(grid, plans, EPOCHS, commits, on_dump=True)


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, 7.0)
    build(args.out, args.seed, scenario(words, truth), runs=("with",))

    script = (args.out / "with" / "script.txt").read_text().splitlines()
    commits = sum(line.startswith("CW ") for line in script)
    if commits != 2 * COMMITS:
        raise SystemExit(f"script holds {commits} commits on a dump, planned {2 * COMMITS}")


if __name__ == "__main__":
    main()
