#!/usr/bin/env python3
"""A core reset alone and a sample reset alone while a channel logs at 1 kHz, with an APB access in the first
cycle after each reset ends. Records before and after each reset are checked against the model."""

import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, Chain, EpochGrid, OBS_RING_BASE, OBS_RING_SIZE, Script,  # noqa: E402
                          make_samples, plan_channel, save_units, truth_ram)

CHAN = 5
EPOCHS = 3
CORE_RESET_TICK = 150_000
SAMPLE_RESET_TICK = 300_000
TIME_STATUS = 0x014
ERROR_STATUS = 0x128
GRID_STATUS = 0x414
CHANNEL_STATUS = 0x10000 + 0x100 * CHAN + 0x04
STATE_HALTED = 3
CAUSE_TIME_LOST = 1 << 9


def phase(script, words, truth, grid, block, units, ring=True):
    """Ring, grid, channel and start; returns the expected units of the phase."""
    plan = plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=block)
    last_index = grid.first_index + EPOCHS - 1
    chain = Chain(words, truth_ram(truth), grid, [plan])
    chain.run((grid.tick(last_index) >> 9) + 1)
    if ring:
        script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.grid(grid)
    script.program_channel(plan)
    script.restore_slot(plan.image)
    script.start(plan, chain.runs[CHAN].next_epoch)
    expected = chain.epoch_units(last_index)
    units += expected
    script.add("U", len(units), (grid.tick(last_index) - 512 * block + 8192) * CYCLES_PER_TICK)
    return expected


def main():
    out = Path(".")
    seed = int(os.environ.get("LFG_SEED", "1"))
    words, truth = make_samples(out, seed, (SAMPLE_RESET_TICK + 50_000) / 40920.0)
    script = Script()
    units = []

    script.add("I")
    phase(script, words, truth, EpochGrid(first=45_000), 8, units)

    # Core reset alone: receiver time runs on, registers and channels return to reset
    script.add("T", CORE_RESET_TICK)
    script.add("C", 20, seed % 4)
    for address, value in ((0x008, 0), (0x400, 0), (0x418, 0), (0x314, 0), (0x30C, 0), (CHANNEL_STATUS, 0),
                           (ERROR_STATUS, 0)):
        script.read(address, value)
    script.add("T", CORE_RESET_TICK + 2048)
    script.read(TIME_STATUS, 1, 0x3)
    grid = EpochGrid(first=CORE_RESET_TICK + 2048 + 46_000)
    phase(script, words, truth, grid, ((CORE_RESET_TICK + 2048) >> 9) + 12, units)

    # Sample reset alone: time is lost, the channel halts, the tick restarts from zero
    script.add("T", SAMPLE_RESET_TICK)
    script.add("P", 8)
    script.add("K", 20_000)
    script.read(ERROR_STATUS, 1, 0x1)
    script.read(CHANNEL_STATUS, STATE_HALTED | CAUSE_TIME_LOST, 0x207)
    script.read(GRID_STATUS, 0x4, 0x6)
    script.read(0x400, 0)
    script.write(ERROR_STATUS, 1)
    script.write(CHANNEL_STATUS, CAUSE_TIME_LOST)
    script.add("T", 2048)
    script.read(TIME_STATUS, 1, 0x3)
    reached = EPOCHS
    script.read(0x418, reached)
    phase(script, words, truth, EpochGrid(first=48_000, first_index=reached), 10, units, ring=False)

    script.add("N", 100_000)
    script.save(out / "script.txt")
    save_units(out / "expect.txt", units)
    print(f"scenario: three phases, {len(units)} units expected")


if __name__ == "__main__":
    main()
