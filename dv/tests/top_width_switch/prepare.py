#!/usr/bin/env python3
"""Both bands switched from one-bit to two-bit and back, 800 blocks apart (the shortest interval allowed), while
four channels track with the gain loops automatic. One channel integrates 10 ms, so its integrations straddle
each switch. Records, C/N0 and lock flags included, and the gain words against the model; the model's records
must show the 1 ms channels (L1CA-A at 48 dB-Hz, L1CA-B at 44 dB-Hz and the L5-1 pilot at 42 dB-Hz) locked
through both switches with no slip. The 10 ms channel is left out, because its indicator needs about 50 ms to
come down from a start and the span is 24 ms."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, make_level_samples, milliseconds_to, \
    two_bit_words  # noqa: E402

GAIN_BLOCK = 10
UP_BLOCK = 720
DOWN_BLOCK = UP_BLOCK + 800
# Lock smoothed over two integrations and C/N0 over four, so both show within the span
LOCK_SHIFT = 1
CN0_WINDOW = 2
LOCK_CHECKED = (1, 2, 11)


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + args.epochs - 1)
    if last_tick < 512 * DOWN_BLOCK + 4 * 40920:
        raise SystemExit("the epochs end too soon after the second switch")
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(GAIN_BLOCK, AUTO)], widths=[(UP_BLOCK, 2), (DOWN_BLOCK, 1)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [
        plan_channel(truth, "L1CA-A", chan=1, engine=0, block=12),
        plan_channel(truth, "L1CA-B", chan=2, engine=1, block=13, spacing=8192),
        plan_channel(truth, "L5-1", chan=10, engine=1, block=16, component=0, integration_ms=10.0),
        plan_channel(truth, "L5-1", chan=11, engine=0, block=17, component=1, spacing=32768),
    ]
    plans = [replace(plan, loop=replace(plan.loop, lock_shift=LOCK_SHIFT, cn0_window=CN0_WINDOW)) for plan in plans]
    chain = build(args.out, two_bit_words(runs), truth, grid, plans, args.epochs, bands, runs)

    switches = (512 * UP_BLOCK, 512 * DOWN_BLOCK)
    for chan, run in sorted(chain.runs.items()):
        marks = [(epoch, grid.tick(epoch), obs["lock"] & 1, obs["slips"], obs["cn0"] / 256)
                 for epoch, obs in sorted(run.observables.items())]
        print(f"model: channel {chan} lock " + "".join(str(mark[2]) for mark in marks)
              + f", slips {marks[-1][3]}, C/N0 " + " ".join(f"{mark[4]:.1f}" for mark in marks))
        if chan not in LOCK_CHECKED:
            continue
        before = [mark for mark in marks if mark[1] < switches[0] and mark[2]]
        if not before:
            raise SystemExit(f"channel {chan}: no phase lock before the first switch")
        after = [mark for mark in marks if mark[1] >= before[0][1]]
        if any(not mark[2] or mark[3] != before[0][3] for mark in after):
            raise SystemExit(f"channel {chan}: the model loses lock or slips across the switches")


if __name__ == "__main__":
    main()
