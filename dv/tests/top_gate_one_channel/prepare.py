#!/usr/bin/env python3
"""One channel from the sample port to an observable record, in as few blocks as a loop update needs.

L1CA-B makes its partial dump in block 11 and its first full dump in block 91, so the epoch at tick 47,120
falls in block 92, the first block that runs on the updated words. The grid cannot place an epoch less than
one period after it is armed, so this is also about the earliest epoch there can be."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, build, make_samples, milliseconds_for, plan_channel  # noqa: E402


def main():
    args = arguments()
    grid = EpochGrid(first=47120, period=40920)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(grid, args.epochs))
    plans = [plan_channel(truth, "L1CA-B", chan=5, engine=0, block=8)]
    chain = build(args.out, words, truth, grid, plans, args.epochs)

    # The last latch must follow a loop update, or the records show no loop at work
    kinds = [line.split()[0] for line in chain.trace]
    last_latch = max(index for index, kind in enumerate(kinds) if kind == "L")
    if "U" not in kinds[:last_latch]:
        raise SystemExit(f"no loop update before the last latch: {' '.join(kinds)}")


if __name__ == "__main__":
    main()
