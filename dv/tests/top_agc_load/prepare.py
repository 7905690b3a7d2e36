#!/usr/bin/env python3
"""The gain loops of both bands closed through the bench under light load (two channels) and heavy load (all
sixteen channels of the reduced build). The gain words and their ticks must be the model's in both runs, and
so the same, and each run's records the model's."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, copy_samples, gain_runs, make_level_samples, \
    milliseconds_to, two_bit_words  # noqa: E402

SWITCH_BLOCK = 10
# A target of a quarter moves the words some six steps from the reset word, so the ports change often
CONFIG = replace(AUTO, target=0x4000)
RUNS = ("light", "heavy")
SIGNALS = [("L1CA-A", 0, 16384), ("L5-0", 1, 32768), ("L1CA-B", 0, 8192), ("L5-1", 0, 16384), ("E1C", 0, 6554),
           ("L5-0", 0, 16384), ("L5-1", 1, 16384)]


def plans_for(truth, count):
    plans = []
    for chan in range(count):
        name, component, spacing = SIGNALS[chan % len(SIGNALS)]
        extra = {"integration_ms": 4.0, "side_peak": True} if name == "E1C" else {}
        plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=12 + chan, component=component,
                                  spacing=spacing, **extra))
    return plans


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + args.epochs - 1)
    first = args.out / RUNS[0]
    signs, truth, levels, table = make_level_samples(first, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, CONFIG)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    for run, count in zip(RUNS, (2, 16)):
        folder = args.out / run
        if folder != first:
            copy_samples(first, folder)
        print(f"run {run}")
        build(folder, two_bit_words(runs), truth, grid, plans_for(truth, count), args.epochs, bands, runs)


if __name__ == "__main__":
    main()
