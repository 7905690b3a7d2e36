#!/usr/bin/env python3
"""Chip-rate changes whose target period starts in the last 80 samples of a block, up and down.

The switch burst carries the second code word from the switch dump on, so whether its write-back completes the
commit depends on how far the rest of the block moves the base at the new rate."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from rcfg_scenario import (Chain, CommitPlan, Scenario, build_late, component_bank, late_stamp, replace,  # noqa: E402
                           run_model, truth_ram)

EPOCHS = 16
LATE = 80
# Offsets the code-change test already takes
TAKEN = (462, 502, 511)


def scenario(words, truth):
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, "L1CA-B", chan=3, engine=1, block=8),
             plan_channel(truth, "L5-1", chan=13, engine=0, block=9),
             plan_channel(truth, "L1CA-A", chan=10, engine=0, block=10)]
    last_block = (grid.tick(EPOCHS - 1) >> 9) + 1
    reference = Chain(words, truth_ram(truth), grid, plans[:2]).run(last_block)
    up = component_bank(truth, plans[0], "L5-0", 0)
    down = component_bank(truth, plans[1], "L1CA-A", 0, spacing=24576)
    first_up = late_stamp(reference[3].dumps, 300, LATE, TAKEN)
    first_down = late_stamp(reference[13].dumps, 300, LATE, TAKEN)
    commits = {3: [CommitPlan(first_up, up)], 13: [CommitPlan(first_down, down)]}
    first = Scenario(grid, plans, EPOCHS, commits)

    # Channel 3 goes back down to its own code and rate, on another late offset
    chain, _, _, _ = run_model(words, truth, first, True)
    report = chain.runs[3].commits[0]
    own_code = component_bank(truth, plans[0], "L1CA-B", 0)
    commits[3].append(CommitPlan(late_stamp(chain.runs[3].dumps, report.complete_block + 4, LATE,
                                            TAKEN + (report.switch_sample,)), own_code))
    return replace(first, commits=commits)


def main():
    args = arguments()
    build_late(args.out, args.seed, scenario, LATE, rate_change=True)


if __name__ == "__main__":
    main()
