#!/usr/bin/env python3
"""Both bands switched from one-bit to two-bit and back, 800 blocks apart, under three channels at 45 dB-Hz with
the gain loops automatic: L1CA-B moved to 45 dB-Hz, and the data and pilot components of L5-1, moved to 48 dB-Hz,
so each is at 45 dB-Hz. Records (C/N0 and lock flags included) and gain words against the model; the model's
records must show every channel in phase lock before the first switch and held with no slip to the end."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, lock_held, lock_marks, lock_smoothing, \
    make_level_samples_at, milliseconds_to, two_bit_words  # noqa: E402

CN0 = {"L1CA-B": 45.0, "L5-1": 48.0}
GAIN_BLOCK = 10
UP_BLOCK = 720
DOWN_BLOCK = UP_BLOCK + 800
# Lock smoothed over two integrations. The channels pull in and set it 4 to 8 ms after the start, well before
# the first switch
LOCK_SHIFT = 1
CN0_WINDOW = 2
AFTER_TICKS = 5 * 40920
CHANNELS = [("L1CA-B", dict(chan=1, engine=0, block=12)),
            ("L5-1", dict(chan=10, engine=1, block=16, component=0, spacing=32768)),
            ("L5-1", dict(chan=11, engine=0, block=17, component=1, spacing=32768))]


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + args.epochs - 1)
    if last_tick < 512 * DOWN_BLOCK + AFTER_TICKS:
        raise SystemExit("the epochs end too soon after the second switch")
    signs, truth, levels, table = make_level_samples_at(args.out, args.seed, milliseconds_to(last_tick), CN0)
    bands = [Band(gain=[GainWrite(GAIN_BLOCK, AUTO)], widths=[(UP_BLOCK, 2), (DOWN_BLOCK, 1)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = []
    for name, where in CHANNELS:
        plan = lock_smoothing(plan_channel(truth, name, **where), LOCK_SHIFT)
        plans.append(replace(plan, loop=replace(plan.loop, cn0_window=CN0_WINDOW)))
    chain = build(args.out, two_bit_words(runs), truth, grid, plans, args.epochs, bands, runs)

    failures = []
    for chan, run in sorted(chain.runs.items()):
        marks = lock_marks(run, grid)
        cn0 = [obs["cn0"] / 256 for _, obs in sorted(run.observables.items())]
        print(f"model: channel {chan} lock " + "".join(str(mark[2]) for mark in marks)
              + f", slips {marks[-1][3]}, C/N0 " + " ".join(f"{value:.1f}" for value in cn0))
        reason = lock_held(marks, 512 * UP_BLOCK, 512 * DOWN_BLOCK + AFTER_TICKS)
        if reason:
            failures.append(f"channel {chan}: {reason}")
    if failures:
        raise SystemExit("the model does not hold phase lock through the switches: " + "; ".join(failures))


if __name__ == "__main__":
    main()
