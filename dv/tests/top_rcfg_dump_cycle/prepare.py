#!/usr/bin/env python3
"""Commits accepted around the cycles in which a dump of the channel is made and retires.

Each commit is written while the writer fills the block after the one holding a dump, so the burst of that
block, its dump and the dump's retirement fall in the same few hundred cycles. The delay after the writer enters
the block moves in 8-cycle steps between the commits of two channels. The model's records must show the L5 pilot,
which takes no commit, in phase lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, arguments, check_pilot_lock, lock_smoothing, make_samples,  # noqa: E402
                          plan_channel)
from rcfg_scenario import Chain, CommitPlan, Scenario, bank_of, build, truth_ram  # noqa: E402

EPOCHS = 27
COMMITS = 12
SPACINGS = (12000, 16384)
# Pilot lock smoothed over four integrations, so it shows within the span. Over two, the indicator of this 42 dB-Hz
# pilot crosses the lock-off level once in the model.
LOCK_SHIFT = 2
PILOT = 13
# The commits are placed on the dumps of these samples, and the run takes the same ones
SAMPLE_MILLISECONDS = 34.0


def scenario(words, truth):
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8),
             plan_channel(truth, "L1CA-B", chan=10, engine=1, block=9),
             lock_smoothing(plan_channel(truth, "L5-1", chan=PILOT, engine=1, block=10, component=1), LOCK_SHIFT)]
    reference = Chain(words, truth_ram(truth), grid, plans[:2]).run((grid.tick(EPOCHS - 1) >> 9) + 1)
    commits = {}
    delays = {}
    for offset, plan in enumerate(plans[:2]):
        dumps = [block for block, _, _ in reference[plan.chan].dumps if block > 200]
        commits[plan.chan] = []
        for index in range(COMMITS):
            block = dumps[2 * index]
            config = bank_of(plan, spacing=SPACINGS[index % 2])
            commits[plan.chan].append(CommitPlan(block + 2, config))
            delays[(plan.chan, index)] = 16 * index + 8 * offset
    return Scenario(grid, plans, EPOCHS, commits, delays, milliseconds=SAMPLE_MILLISECONDS)


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, SAMPLE_MILLISECONDS)
    current = scenario(words, truth)
    build(args.out, args.seed, current, runs=("with",),
          check=lambda run, chain: check_pilot_lock(chain, current.grid, [PILOT]))


if __name__ == "__main__":
    main()
