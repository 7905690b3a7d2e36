#!/usr/bin/env python3
"""Band 1's gain word driven to MAX and then to MIN while band 0 runs at its default target inside its limits.
GAIN_STATUS of both bands, ERROR_STATUS bits 6 and 7 and the error interrupt are read at points in mid-window,
where the model's word is settled, before and after the W1C clears. Records and gain words against the model."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel, regs  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, make_level_samples, milliseconds_to, \
    page  # noqa: E402

EPOCHS = 2
MINIMUM = 116
MAXIMUM = 140
SETUP_BLOCK = 10
LOW_BLOCK = 30
READ_BLOCKS = (28, 56)
IRQ_ERROR = 1 << 5
MODE_FIELD = 0x300
WORD_FIELD = 0xFF
STICKY = 0x7 << 16
AT_MINIMUM = 1 << 17
AT_MAXIMUM = 1 << 18
STATUS_MASK = 0x7FFFF
LIMIT_BITS = [1 << bit for bit in regs.GAIN_LIMIT_ERROR_BITS]


def band1_writes():
    high = replace(AUTO, target=0xF000, shift=3, minimum=MINIMUM, maximum=MAXIMUM)
    low = replace(high, target=0x0800)
    return [GainWrite(SETUP_BLOCK, high, limit=True), GainWrite(LOW_BLOCK, low)]


def state_at(run, tick, since=0):
    """Word of the last window ending a word or more before tick, the sticky flags of the windows since the last
    clear, and whether a window ends within two words of tick (then the read would race the update)."""
    word = 128
    minimum = maximum = racing = False
    for window in run.windows:
        end = 64 * (window.last_word + 1)
        if end + 64 <= tick:
            word = window.word
            if end > since:
                minimum |= window.at_minimum
                maximum |= window.at_maximum
        elif end <= tick + 128:
            racing = True
    return word, minimum, maximum, racing


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_tick = max(grid.tick(grid.first_index + EPOCHS - 1), 512 * (READ_BLOCKS[-1] + 4))
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(SETUP_BLOCK, AUTO)]),
             Band(gain=band1_writes(), widths=[(SETUP_BLOCK, 2)])]
    runs = gain_runs(levels, table, bands)

    # Expected status from the model at each read point; the scenario must show the limits it is about
    expected = []
    since = 0
    for block in READ_BLOCKS:
        tick = 512 * block
        reads = []
        for band, run in enumerate(runs):
            word, minimum, maximum, racing = state_at(run, tick, since)
            if racing:
                raise SystemExit(f"band {band}: a window ends close to the read at tick {tick}")
            reads.append((word, minimum, maximum))
        expected.append((block, reads))
        since = tick
    print(f"model: band 1 {expected[0][1][1]} at block {READ_BLOCKS[0]}, {expected[1][1][1]} at block "
          f"{READ_BLOCKS[1]}; band 0 {expected[0][1][0]} and {expected[1][1][0]}")
    if expected[0][1][1] != (MAXIMUM, False, True) or expected[1][1][1] != (MINIMUM, True, False):
        raise SystemExit("band 1 does not sit at MAX and then at MIN at the reads")
    if any(reads[0][1] or reads[0][2] for _, reads in expected):
        raise SystemExit("band 0 reaches a limit")

    def checks(events, chain):
        def enable(script):
            script.write(regs.ERROR_ENABLE, LIMIT_BITS[0] | LIMIT_BITS[1])
            script.add("IQ", 0, IRQ_ERROR)
        events.add(SETUP_BLOCK - 1, 5, lambda script: None, enable)

        for block, reads in expected:
            def check(script, block=block, reads=reads):
                script.add("GT", 512 * block)
                error_bits = 0
                for band, (word, minimum, maximum) in enumerate(reads):
                    status = word | (1 << 8) | (AT_MINIMUM if minimum else 0) | (AT_MAXIMUM if maximum else 0)
                    script.read(page(band, "GAIN_STATUS"), status, STATUS_MASK)
                    if minimum or maximum:
                        error_bits |= LIMIT_BITS[band]
                script.read(regs.ERROR_STATUS, error_bits, LIMIT_BITS[0] | LIMIT_BITS[1])
                script.add("IQ", IRQ_ERROR if error_bits else 0, IRQ_ERROR)

                # Clears in mid-window, so no window ends before the reads after them
                script.write(page(1, "GAIN_STATUS"), STICKY)
                script.write(regs.ERROR_STATUS, LIMIT_BITS[1])
                script.read(page(1, "GAIN_STATUS"), reads[1][0] | (1 << 8), STATUS_MASK)
                script.read(regs.ERROR_STATUS, 0, LIMIT_BITS[0] | LIMIT_BITS[1])
                script.add("IQ", 0, IRQ_ERROR)
            events.add(block, 5, lambda script: None, check)

    plans = [plan_channel(truth, "L5-0", chan=9, engine=0, block=12, component=1, spacing=32768)]
    build(args.out, [list(run.sample_words()) for run in runs], truth, grid, plans, EPOCHS, bands, runs,
          extra_events=checks)


if __name__ == "__main__":
    main()
