#!/usr/bin/env python3
"""Channels on both engines and both bands: BPSK 1.023 data, BOC(1,1) pilot and BPSK 10.23 pilot with secondary codes."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, arguments, build, channel_numbers, make_samples, milliseconds_for,  # noqa: E402
                          plan_channel)


# Release 1.0 ran this scenario at full size on these channels
FIRST_RELEASE_CHANNELS = {5: 17, 8: 40, 11: 62, 15: 95, 13: 70}


def main():
    args = arguments(first_release=True)
    chan = channel_numbers(args, FIRST_RELEASE_CHANNELS)
    grid = EpochGrid(first=47000, period=40920, frac=0x4000_0000)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(grid, args.epochs))
    plans = [
        plan_channel(truth, "L1CA-A", chan=3, engine=0, block=8),
        plan_channel(truth, "L1CA-B", chan=chan(5), engine=1, block=9, spacing=8192),
        plan_channel(truth, "E1C", chan=chan(8), engine=1, block=10, spacing=6554, integration_ms=4.0, side_peak=True),
        plan_channel(truth, "L5-0", chan=chan(11), engine=0, block=12, component=1, spacing=32768),
        plan_channel(truth, "L5-1", chan=chan(15), engine=1, block=14, component=1, spacing=16384),
        plan_channel(truth, "L5-0", chan=chan(13), engine=1, block=16, component=0, spacing=16384),
    ]
    build(args.out, words, truth, grid, plans, args.epochs)


if __name__ == "__main__":
    main()
