#!/usr/bin/env python3
"""Core resets placed on AXI events of an epoch's burst while a channel logs at 1 kHz: address offered,
address accepted, beats part sent and response outstanding. Each reset is followed by a ring write in its
first cycle and the ring registers at reset, and the records after each restart are checked against the
model."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, Chain, EpochGrid, OBS_RING_BASE, OBS_RING_SIZE, Script,  # noqa: E402
                          make_samples, plan_channel, save_units, truth_ram)

CHAN = 5
RESET_CYCLES = 20
# Points in the order of the resets, as the bench numbers them
POINTS = (1, 2, 3, 0)
FIRST_EPOCH_TICK = 45_000
# The epoch's burst is written a few blocks after its tick, well inside this lead
WRITE_LEAD = 20_000
START_LEAD_BLOCKS = 12
GRID_LEAD = 46_000
LAST_EPOCHS = 2
FIRST_WRITE = 0x5A5A_5A50
RING0 = 0x300
EPOCH_STATUS = 0x100
TIME_STATUS = 0x014
ERROR_STATUS = 0x128
CHANNEL_STATUS = 0x10000 + 0x100 * CHAN + 0x04


def phase(script, words, truth, grid, block, epochs, units):
    """Ring, grid, channel and start; returns the tick of the first epoch after the phase's own."""
    plan = plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=block)
    last_index = grid.first_index + epochs - 1
    chain = Chain(words, truth_ram(truth), grid, [plan])
    chain.run((grid.tick(last_index) >> 9) + 1)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.grid(grid)
    script.program_channel(plan)
    script.restore_slot(plan.image)
    script.start(plan, chain.runs[CHAN].next_epoch)
    units += chain.epoch_units(last_index)
    script.add("U", len(units), (grid.tick(last_index) - 512 * block + 8192) * CYCLES_PER_TICK)
    return grid.tick(last_index + 1)


def after_reset(script):
    """The write of the first cycle reads back, and everything else is at reset."""
    script.read(RING0 + 0x00, FIRST_WRITE)
    for offset in range(0x04, 0x28, 4):
        script.read(RING0 + offset, 0)
    for address in (EPOCH_STATUS, ERROR_STATUS, CHANNEL_STATUS, 0x400, 0x418):
        script.read(address, 0)
    script.add("IQ", 0, 0x3F)


def main():
    out = Path(".")
    seed = int(os.environ.get("LFG_SEED", "1"))

    # Each phase logs one epoch, and the next epoch's burst meets the reset
    phases = []
    first, block = FIRST_EPOCH_TICK, 8
    for point in POINTS:
        resume = EpochGrid(first=first).tick(1) + WRITE_LEAD
        phases.append((point, first, block, resume))
        first, block = resume + GRID_LEAD, (resume >> 9) + START_LEAD_BLOCKS
    last_grid = EpochGrid(first=first)
    end_tick = last_grid.tick(LAST_EPOCHS - 1) + 8192
    words, truth = make_samples(out, seed, end_tick / 40920.0)

    script = Script()
    units = []
    script.add("I")
    for point, first_tick, start_block, resume in phases:
        next_tick = phase(script, words, truth, EpochGrid(first=first_tick), start_block, 1, units)
        script.note(f"reset on AXI point {point} in the burst of the epoch at tick {next_tick}")
        script.add("XR", point, RESET_CYCLES, RING0, FIRST_WRITE)
        after_reset(script)
        script.add("T", resume)
        script.read(TIME_STATUS, 1, 0x3)
    phase(script, words, truth, last_grid, block, LAST_EPOCHS, units)

    script.add("N", 100_000)
    script.save(out / "script.txt")
    save_units(out / "expect.txt", units)
    print(f"scenario: {len(POINTS)} resets on AXI events, {len(units)} units expected, last tick {end_tick}")


if __name__ == "__main__":
    main()
