#!/usr/bin/env python3
"""Snapshot requests during a 5 ms AXI stall with every channel logging at 1 kHz. Six requests at once and a
seventh fill the snapshot ring's staging buffer (seven 9-beat records of its 64 beats), the two after them are
dropped and counted, no channel overruns and the observable ring loses no epoch.

The model predicts the snapshot records and the records of the snapshotted channels; every epoch header is
checked, and the ring reader checks the framing of every record."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, EpochGrid, Script,  # noqa: E402
                          header_unit, make_samples, plan_channel, regs, save_headers)
from snap_scenario import (RCFG_STATE, SNAP_QUEUED, SNAP_RING_BASE, SNAP_RING_SIZE, Requests,  # noqa: E402
                           run_model, snapshot_now)

SIGNALS = (("L1CA-A", 0), ("L5-0", 0), ("L1CA-B", 0), ("L5-1", 1), ("L5-0", 1), ("L5-1", 0))
FIRST_START_BLOCK = 20
FIRST_EPOCH = 45_000
PERIOD = 40_920
STALL_CYCLES = 2_250_000
STALL_LEAD = 2_000
STALL_CHECK_BEFORE_END = 10_000
STALL_EPOCH = 1
LAST_EPOCH = 9
STAGING_BEATS = 64
STAGING_UNITS = 8
RECORD_BEATS = 9
BATCH_BLOCK = 200
BATCH_SLACK = 14
SINGLE_BLOCKS = (260, 280, 300)
SNAPSHOTTED = (0, 11, 22, 33, 44, 55, 66, 77, 88)
STATE_TRACKING = 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    grid = EpochGrid(first=FIRST_EPOCH, period=PERIOD)
    last_tick = grid.tick(LAST_EPOCH)
    words, truth = make_samples(args.out, args.seed, (last_tick + 8 * 512) / 40920.0 + 0.1)
    plans = []
    for chan in range(96):
        name, component = SIGNALS[(chan // 2) % len(SIGNALS)]
        plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=FIRST_START_BLOCK + chan,
                                  component=component))
    stall_tick = grid.tick(STALL_EPOCH) - STALL_LEAD
    stall_end_block = (stall_tick + STALL_CYCLES // CYCLES_PER_TICK) >> 9
    if 512 * (FIRST_START_BLOCK + 95) >= stall_tick or SINGLE_BLOCKS[-1] + 20 >= stall_end_block:
        sys.exit("scenario error: the requests must fall inside the stall, with every channel tracking")

    # Staging space decides which records survive: a unit is taken while its beats fit and fewer than eight
    # units wait. Nothing leaves the staging buffer during the stall, and the ring itself has room for all.
    requests = Requests()
    batch = [requests.add(chan, range(BATCH_BLOCK + 1, BATCH_BLOCK + 1 + BATCH_SLACK)) for chan in SNAPSHOTTED[:6]]
    used_beats = 0
    used_units = 0
    for index, chan in enumerate(SNAPSHOTTED):
        fits = used_beats + RECORD_BEATS <= STAGING_BEATS and used_units < STAGING_UNITS
        if fits:
            used_beats += RECORD_BEATS
            used_units += 1
        if index >= 6:
            requests.add(chan, range(SINGLE_BLOCKS[index - 6], SINGLE_BLOCKS[index - 6] + 2), arrives=fits)
        elif not fits:
            sys.exit("scenario error: the first six records must fit")
    drops = sum(1 for item in requests.items if not item[2])
    if SNAP_RING_SIZE - 16 < RECORD_BEATS * 16 * len(requests.items):
        sys.exit("scenario error: the snapshot ring must not be the limit")

    checked = [plan for plan in plans if plan.chan in SNAPSHOTTED]
    chain, _, _ = run_model(words, truth, grid, checked, requests, [], LAST_EPOCH)
    requests.save(args.out / "snap_expect.txt", chain)
    units = [header_unit(grid, plans, index, 0, chain.runs) for index in range(grid.first_index, LAST_EPOCH + 1)]
    save_headers(args.out / "expect.txt", units)
    print(f"accumulator invariant holds at {chain.check_invariant()} latches")

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)
    for plan in plans:
        script.restore_slot(plan.image)
        script.start(plan, grid.first_at_or_after(512 * plan.block))

    script.add("T", stall_tick)
    script.note(f"AXI stall of {STALL_CYCLES} cycles from tick {stall_tick}")
    script.add("L", STALL_CYCLES)
    script.note(f"six snapshot requests in block {BATCH_BLOCK}")
    script.add("B", BATCH_BLOCK, 1, 5)
    for chan in SNAPSHOTTED[:6]:
        script.write(regs.channel(chan, 0xE4), 1)
    for chan in SNAPSHOTTED[:6]:
        script.add("J", regs.channel(chan, RCFG_STATE), SNAP_QUEUED, 0, 200_000)
    for index, chan in enumerate(SNAPSHOTTED[6:]):
        script.note(f"snapshot request {7 + index} on channel {chan}")
        snapshot_now(script, chan, SINGLE_BLOCKS[index])
        script.add("J", regs.channel(chan, RCFG_STATE), SNAP_QUEUED, 0, 200_000)
    script.read(regs.ring(1, "DROPS"), drops)
    script.read(regs.ring(1, "WR_PTR"), 0)
    script.add("T", stall_tick + STALL_CYCLES // CYCLES_PER_TICK - STALL_CHECK_BEFORE_END // CYCLES_PER_TICK)
    script.read(regs.GRID_STATUS, 0x51, 0xF7)
    script.add("K", 2 * STALL_CHECK_BEFORE_END)
    script.add("A", 70, 70, 6)
    script.add("SW", len(requests.items) - drops, 400_000)
    script.add("N", (last_tick - stall_tick + 8192) * CYCLES_PER_TICK)
    script.add("SE", drops)
    for index, chan in enumerate(SNAPSHOTTED):
        if requests.items[index][2]:
            script.add("SK", index, chan)
    script.read(regs.DROPPED, 0)
    script.read(regs.ring(0, "DROPS"), 0)
    for plan in plans:
        script.read(regs.channel(plan.chan, regs.STATUS), STATE_TRACKING, 0x0707)
    script.save(args.out / "script.txt")
    print(f"scenario: 96 channels, snapshots of {list(SNAPSHOTTED)}, {drops} predicted drops, stall from tick "
          f"{stall_tick}, {len(units)} units expected, last tick {last_tick}")


if __name__ == "__main__":
    main()
