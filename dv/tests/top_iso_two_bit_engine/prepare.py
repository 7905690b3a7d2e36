#!/usr/bin/env python3
"""Isolation in two-bit mode with both gain loops automatic, under commits that move the prefetch schedule: one
channel changes engine, spacing, loop order, bandwidth and integration time in one commit, and another moves to
the other engine. Run with and without the commits; the other five channels' records identical, and each run's
records and gain port words against the model. In each run the model's records must show the L5 pilot in phase
lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, check_pilot_lock, plan_channel  # noqa: E402
from rcfg_scenario import CommitPlan, bank_of, loop_gains  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, copy_samples, gain_runs, lock_smoothing, \
    make_level_samples, milliseconds_to, two_bit_words  # noqa: E402

GAIN_BLOCK = 10
RUNS = ("with", "without")
# Lock smoothed over two integrations on the L5 pilot, so it shows within 8 ms. The E1C pilot integrates 4 ms and
# has too few integrations in the span to be checked.
LOCK_SHIFT = 1
PILOT = 9


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + args.epochs - 1)
    first = args.out / RUNS[0]
    signs, truth, levels, table = make_level_samples(first, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(GAIN_BLOCK, AUTO)], widths=[(GAIN_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [
        plan_channel(truth, "L1CA-A", chan=1, engine=0, block=12),
        plan_channel(truth, "L1CA-B", chan=2, engine=1, block=13, spacing=8192),
        plan_channel(truth, "E1C", chan=3, engine=1, block=14, spacing=6554, integration_ms=4.0, side_peak=True),
        plan_channel(truth, "L1CA-A", chan=6, engine=0, block=15, spacing=12000),
        lock_smoothing(plan_channel(truth, "L5-0", chan=PILOT, engine=0, block=16, component=1, spacing=32768),
                       LOCK_SHIFT),
        plan_channel(truth, "L5-1", chan=10, engine=1, block=17, component=0),
        plan_channel(truth, "L1CA-B", chan=12, engine=0, block=18),
    ]
    moved = plans[0]
    moved.commits.append(CommitPlan(120, bank_of(moved, engine=1, spacing=8192,
                                                 loop=loop_gains(moved.loop, "bpsk1", 2.0, pll_hz=15.0, order=2))))
    swapped = plans[3]
    swapped.commits.append(CommitPlan(140, bank_of(swapped, engine=1)))
    for run in RUNS:
        folder = args.out / run
        if folder != first:
            copy_samples(first, folder)
        print(f"run {run}")
        chain = build(folder, two_bit_words(runs), truth, grid, plans, args.epochs, bands, runs,
                      record_file="records.txt", with_commits=run == "with")
        check_pilot_lock(chain, grid, [PILOT])


if __name__ == "__main__":
    main()
