#!/usr/bin/env python3
"""Tracking and epochs through the wrap of the 48-bit tick counter.

Receiver time starts a given number of blocks before 2^48, so sample n of the files is at tick
TickStart + n modulo 2^48. Two channels start before the wrap, a third starts after it from an image whose
source tick is before it, and the epoch grid runs across it at 1 kHz. Records must equal the model's, and
time must never be lost."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (OBS_RING_BASE, EpochGrid, Script, build, make_samples, milliseconds_for,  # noqa: E402
                          plan_channel, regs)
from lfg_model.ring import BLOCK_MASK, TICK_MASK  # noqa: E402

TICK_WRAP = 1 << 48
FIRST_OFFSET = 45_000
PERIOD = 40_920
STATE_TRACKING = 2
STATUS_STATE_AND_CAUSES = 0x0707


def shifted(plan, first_block):
    """A plan made on file ticks, moved to receiver time."""
    plan.block += first_block
    plan.image.t_src = (plan.image.t_src + 512 * first_block) & TICK_MASK
    return plan


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--epochs", type=int, default=6)
    parser.add_argument("--wrap-blocks", type=int, default=200, help="blocks from TickStart to the wrap")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    tick_start = TICK_WRAP - 512 * args.wrap_blocks
    first_block = tick_start >> 9
    grid = EpochGrid(first=(tick_start + FIRST_OFFSET) & TICK_MASK, period=PERIOD)
    file_grid = EpochGrid(first=FIRST_OFFSET, period=PERIOD)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(file_grid, args.epochs))

    # The late channel's image is taken 20,000 ticks before its first block, before the wrap
    late_block = args.wrap_blocks + 6
    plans = [
        shifted(plan_channel(truth, "L1CA-A", chan=7, engine=0, block=8), first_block),
        shifted(plan_channel(truth, "L5-0", chan=12, engine=1, block=9, component=1), first_block),
        shifted(plan_channel(truth, "L1CA-B", chan=15, engine=1, block=late_block), first_block),
    ]
    late = plans[-1]
    if not (late.image.t_src > tick_start and (late.block & BLOCK_MASK) < first_block):
        sys.exit("scenario error: the late channel must start after the wrap from a source before it")

    chain = build(args.out, words, truth, grid, plans, args.epochs, first_block=first_block)
    ticks = [grid.tick(index) for index in range(grid.first_index, grid.first_index + args.epochs)]
    wrapped = sum(1 for tick in ticks if tick < tick_start)
    if wrapped == 0 or wrapped == len(ticks):
        sys.exit("scenario error: the epochs do not straddle the wrap")

    # Time stays valid through the wrap and no channel or epoch is lost
    script = Script()
    script.lines = (args.out / "script.txt").read_text().splitlines()
    script.read(regs.TIME_STATUS, 0x1, 0x3)
    script.read(regs.ERROR_STATUS, 0)
    script.read(regs.GRID_STATUS, 0x1, 0x7)
    script.read(0x428, 0)
    for plan in plans:
        script.read(regs.channel(plan.chan, regs.STATUS), STATE_TRACKING, STATUS_STATE_AND_CAUSES)
    script.save(args.out / "script.txt")
    print(f"tick start {tick_start:#x}, epoch ticks {', '.join(f'{tick:#x}' for tick in ticks)}, "
          f"{wrapped} after the wrap; late channel {late.chan} on block {late.block & BLOCK_MASK:#x} "
          f"from source tick {late.image.t_src:#x}; {len(chain.runs)} channels")


if __name__ == "__main__":
    main()
