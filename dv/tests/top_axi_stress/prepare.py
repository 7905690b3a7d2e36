#!/usr/bin/env python3
"""AXI stress with every channel logging at 1 kHz: a 5 ms stall of the write channels with no epoch dropped,
then an error response in the middle of an epoch, the stopped ring, its counters and pointer, and the
restart.

The model predicts the records of a few channels in every epoch; the headers of all epochs are checked, and
the ring reader checks the framing of every record."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script,  # noqa: E402
                          header_unit, make_samples, plan_channel, regs, save_headers, truth_ram)

SIGNALS = (("L1CA-A", 0), ("L5-0", 0), ("L1CA-B", 0), ("L5-1", 1), ("L5-0", 1), ("L5-1", 0))
FIRST_START_BLOCK = 20
FIRST_EPOCH = 45_000
PERIOD = 40_920
STALL_CYCLES = 2_250_000
STALL_LEAD = 2_000
STALL_CHECK_BEFORE_END = 10_000
BEAT_BYTES = 16
BURST_BYTES = 16 * BEAT_BYTES
STALL_EPOCH = 1
ERROR_EPOCH = 7
STATE_TRACKING = 2

OBS_CTRL = regs.ring(0, "CTRL")
OBS_STATUS = regs.ring(0, "STATUS")
OBS_WR_PTR = regs.ring(0, "WR_PTR")
OBS_DROPS = regs.ring(0, "DROPS")
ERROR_OBS_AXI = 1 << 3
EPOCH_DROPPED = 1 << 1


def plans_for(truth, channels):
    plans = []
    for chan in range(channels):
        name, component = SIGNALS[(chan // 2) % len(SIGNALS)]
        plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=FIRST_START_BLOCK + chan,
                                  component=component))
    return plans


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, default=96)
    parser.add_argument("--checked", type=int, default=6, help="channels whose records the model predicts")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    grid = EpochGrid(first=FIRST_EPOCH, period=PERIOD)
    refused = ERROR_EPOCH + 1
    resumed = ERROR_EPOCH + 2
    last_index = resumed + 1
    last_tick = grid.tick(last_index)
    words, truth = make_samples(args.out, args.seed, (last_tick + 8 * 512) / 40920.0 + 0.1)
    plans = plans_for(truth, args.channels)
    last_start = FIRST_START_BLOCK + args.channels - 1
    if 512 * last_start >= grid.tick(STALL_EPOCH):
        sys.exit("scenario error: the stall must begin with every channel tracking")

    # Model records of channels spread over both engines, both bands and the signal types
    step = args.channels // args.checked + 1
    checked = [plan for plan in plans if plan.chan % step == 0][:args.checked]
    chain = Chain(words, truth_ram(truth), grid, checked)
    runs = chain.run((last_tick >> 9) + 1)

    # Expected units: every epoch up to the one hit by the error, then the one after the refused epoch,
    # whose header counts that drop
    units = [header_unit(grid, plans, index, 0, runs) for index in range(grid.first_index, ERROR_EPOCH)]
    units += [header_unit(grid, plans, index, 1, runs) for index in (resumed, last_index)]
    save_headers(args.out / "expect.txt", units)

    offset = 0
    for unit in units[:ERROR_EPOCH - grid.first_index]:
        offset = (offset + BEAT_BYTES * unit[2]) % OBS_RING_SIZE
    error_offset = offset
    # The sixth burst of the unit, unless a 4 KB boundary or the ring end splits it earlier
    error_address = OBS_RING_BASE + (error_offset + 5 * BURST_BYTES + BEAT_BYTES) % OBS_RING_SIZE
    final_offset = error_offset
    for unit in units[ERROR_EPOCH - grid.first_index:]:
        final_offset = (final_offset + BEAT_BYTES * unit[2]) % OBS_RING_SIZE

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.grid(grid)
    script.start_channels(plans, grid)

    # Stall from shortly before an epoch tick, so five epochs are reached in the stall and hold their slots
    # at its end
    stall_tick = grid.tick(STALL_EPOCH) - STALL_LEAD
    script.add("T", stall_tick)
    script.note(f"AXI stall of {STALL_CYCLES} cycles from tick {stall_tick}")
    script.add("L", STALL_CYCLES)
    script.add("K", STALL_CYCLES - STALL_CHECK_BEFORE_END)
    script.read(regs.GRID_STATUS, 0x51, 0xF7)
    script.add("K", STALL_CHECK_BEFORE_END)
    script.add("A", 70, 70, 6)
    script.add("U", ERROR_EPOCH - grid.first_index, 1_000_000)
    script.read(0x428, 0)
    script.read(OBS_DROPS, 0)

    # Error response in the middle of an epoch: that epoch is dropped, the ring stops at its start
    script.note(f"error on the burst at {error_address:#x}, epoch {ERROR_EPOCH} at ring offset {error_offset:#x}")
    script.add("V", error_address)
    script.add("T", grid.tick(ERROR_EPOCH) + 20_000)
    script.read(OBS_CTRL, 0)
    script.read(OBS_STATUS, 0x2)
    script.read(OBS_WR_PTR, error_offset)
    script.read(OBS_DROPS, 1)
    script.read(0x428, 0)
    script.read(regs.ERROR_STATUS, ERROR_OBS_AXI)
    script.read(regs.EPOCH_STATUS, EPOCH_DROPPED, EPOCH_DROPPED)

    # The next epoch is offered to the stopped ring and dropped
    script.add("T", grid.tick(refused) + 20_000)
    script.read(OBS_WR_PTR, error_offset)
    script.read(OBS_DROPS, 2)
    script.read(0x428, 1)

    # Restart: writing resumes at the published pointer
    script.write(OBS_CTRL, 1)
    script.read(OBS_STATUS, 0x1, 0x3)
    script.write(regs.ERROR_STATUS, ERROR_OBS_AXI)
    script.read(regs.ERROR_STATUS, 0)
    script.add("N", (last_tick - grid.tick(refused) + 8192) * CYCLES_PER_TICK)
    script.read(OBS_WR_PTR, final_offset)
    script.read(OBS_STATUS, 0x1)
    script.read(OBS_DROPS, 2)
    script.read(0x428, 1)
    script.read(regs.TIME_STATUS, 0x1, 0x3)
    for plan in plans:
        script.read(regs.channel(plan.chan, regs.STATUS), STATE_TRACKING, 0x0707)
    script.save(args.out / "script.txt")
    print(f"scenario: {args.channels} channels, records of {[plan.chan for plan in checked]} predicted, "
          f"stall from tick {stall_tick}, error in epoch {ERROR_EPOCH} at {error_address:#x}, "
          f"{len(units)} units expected, last tick {last_tick}")


if __name__ == "__main__":
    main()
