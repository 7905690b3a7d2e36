#!/usr/bin/env python3
"""One channel on band 0 and engine 0, L1 C/A-like BPSK with data, records at 1 kHz."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, build, make_samples, milliseconds_for, plan_channel  # noqa: E402


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(grid, args.epochs))
    plans = [plan_channel(truth, "L1CA-A", chan=5, engine=0, block=8)]
    build(args.out, words, truth, grid, plans, args.epochs)


if __name__ == "__main__":
    main()
