#!/usr/bin/env python3
"""Code changes whose target period starts in the last 80 samples of a block.

The switch burst then holds old-period samples whose early taps reach chip 0 of the new period, and the window
base of the next burst still lies in the old period, so the commit completes one burst later."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from rcfg_scenario import (Chain, CommitPlan, Scenario, build_late, component_bank, late_stamp, replace,  # noqa: E402
                           run_model, truth_ram)

EPOCHS = 16
LATE = 80


def scenario(words, truth):
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8),
             plan_channel(truth, "L5-0", chan=13, engine=1, block=9, component=1),
             plan_channel(truth, "L1CA-B", chan=10, engine=1, block=10)]
    last_block = (grid.tick(EPOCHS - 1) >> 9) + 1
    reference = Chain(words, truth_ram(truth), grid, plans[:2]).run(last_block)
    other_code = component_bank(truth, plans[0], "L1CA-B", 0, spacing=12000)
    pilot_code = component_bank(truth, plans[1], "L5-1", 1)
    commits = {5: [CommitPlan(late_stamp(reference[5].dumps, 300, LATE), other_code)],
               13: [CommitPlan(late_stamp(reference[13].dumps, 300, LATE), pilot_code)]}
    first = Scenario(grid, plans, EPOCHS, commits)

    # The second commit of channel 5 changes back to its own code, placed on the model's dumps after the first
    chain, _, _, _ = run_model(words, truth, first, True)
    done = chain.runs[5].commits[0].complete_block
    own_code = component_bank(truth, plans[0], "L1CA-A", 0)
    commits[5].append(CommitPlan(late_stamp(chain.runs[5].dumps, done + 4, LATE), own_code))
    return replace(first, commits=commits)


def main():
    args = arguments()
    build_late(args.out, args.seed, scenario, LATE)


if __name__ == "__main__":
    main()
