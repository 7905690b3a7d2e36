#!/usr/bin/env python3
"""Both bands in two-bit mode with the gain loop automatic, five channels with data bits and secondary codes,
records at 1 kHz over AXI against the model and the gain port words against the model's. The model's records
must show the L5 pilot in phase lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, check_pilot_lock, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, lock_smoothing, make_level_samples, \
    milliseconds_to, two_bit_words  # noqa: E402

SWITCH_BLOCK = 10
# Lock smoothed over two integrations on the L5 pilot, so it shows within 8 ms. The E1C pilot integrates 4 ms and
# has too few integrations in the span to be checked.
LOCK_SHIFT = 1
PILOT = 9


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + args.epochs - 1)
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [
        plan_channel(truth, "L1CA-A", chan=1, engine=0, block=12),
        plan_channel(truth, "L1CA-B", chan=2, engine=1, block=13, spacing=8192),
        plan_channel(truth, "E1C", chan=3, engine=1, block=14, spacing=6554, integration_ms=4.0, side_peak=True),
        lock_smoothing(plan_channel(truth, "L5-0", chan=PILOT, engine=0, block=15, component=1, spacing=32768),
                       LOCK_SHIFT),
        plan_channel(truth, "L5-1", chan=10, engine=1, block=16, component=0),
    ]
    chain = build(args.out, two_bit_words(runs), truth, grid, plans, args.epochs, bands, runs)
    check_pilot_lock(chain, grid, [PILOT])


if __name__ == "__main__":
    main()
