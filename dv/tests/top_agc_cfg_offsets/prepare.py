#!/usr/bin/env python3
"""Gain register writes of band 0 at several cycle offsets within their blocks, two of them in the last word of a
window, while one channel tracks in two-bit mode. Gain words and ticks, stamps and the logged GAIN_STATUS,
GAIN_COUNT and GAIN_TICK_LO reads against the model."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, make_level_samples, milliseconds_to, \
    page, two_bit_words  # noqa: E402

EPOCHS = 6


def writes():
    """Windows of 64 words restart at each write, so the writes at blocks 26 and 74 (16 and 8 blocks after the
    write before) come while the last word of a window is captured."""
    lower = replace(AUTO, target=0x4000)
    faster = replace(lower, shift=4)
    shorter = replace(faster, window=5, target=0x5555)
    limited = replace(shorter, minimum=126, maximum=129, manual=140)
    longer = replace(limited, window=6, shift=5)
    return [
        GainWrite(10, AUTO),
        GainWrite(26, lower, at_sample=512 * 26 - 8),
        GainWrite(37, faster, delay=0),
        GainWrite(49, shorter, at_sample=512 * 48 + 64 * 4 + 17, delay=23),
        GainWrite(61, limited, cfg=False, limit=True, manual=True, at_sample=512 * 60 + 64 * 6 + 30, delay=5),
        GainWrite(74, longer, at_sample=512 * 74 - 24, delay=111),
    ]


def reads(events, chain):
    """GAIN_STATUS, GAIN_COUNT and GAIN_TICK_LO of band 0 half a block and two blocks after each write."""
    for write in writes()[1:]:
        for block, words in ((write.block, 4), (write.block + 2, 2)):
            def during(script, block=block, words=words):
                script.add("GT", 512 * block + 64 * words)
                for name in ("GAIN_STATUS", "GAIN_COUNT", "GAIN_TICK_LO"):
                    script.add("RD", page(0, name))
            events.add(block, 5, lambda script: None, during)


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = grid.tick(grid.first_index + EPOCHS - 1)
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=writes(), widths=[(10, 2)]), Band()]
    runs = gain_runs(levels, table, bands)
    plans = [plan_channel(truth, "L1CA-A", chan=4, engine=0, block=12)]
    build(args.out, two_bit_words(runs), truth, grid, plans, EPOCHS, bands, runs, extra_events=reads)


if __name__ == "__main__":
    main()
