#!/usr/bin/env python3
"""Band 0's gain word driven to MAX and to MIN with the GAIN_STATUS flags and the error interrupt, then frozen,
a manual word written in frozen mode and manual mode (case modes), or a manual word that arrives late because
the core clock is held across its tick (case late). Band 0 stays one-bit, so its channel's records do not depend
on the late word's tick."""

import argparse
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, plan_channel, regs  # noqa: E402
from two_bit_scenario import (AUTO, GAIN_EXPECT, Band, GainWrite, build, gain_runs, make_level_samples,  # noqa
                              milliseconds_to, page, power_up_entries, save_gain_expect, two_bit_words)
from lfg_model.gain import MODE_FROZEN, MODE_MANUAL  # noqa: E402

EPOCHS = 2
MINIMUM = 116
MAXIMUM = 140
FROZEN_BLOCK = 60
STORED_BLOCK = 66
MANUAL_BLOCK = 72
LATE_BLOCK = 20
HOLD_TICKS = 220
IRQ_ERROR = 1 << 5
STICKY = 0x7 << 16
LATE = 1 << 16
PENDING = 1 << 10
AT_MINIMUM = 1 << 17
AT_MAXIMUM = 1 << 18
BAND0_LIMIT = 1 << regs.GAIN_LIMIT_ERROR_BITS[0]


def late_writes():
    manual = replace(AUTO, mode=MODE_MANUAL, manual=100)
    return [GainWrite(10, manual, manual=True), GainWrite(LATE_BLOCK, replace(manual, manual=90), cfg=False,
                                                          manual=True)]


def writes():
    high = replace(AUTO, target=0xF000, shift=3, minimum=MINIMUM, maximum=MAXIMUM)
    low = replace(high, target=0x0800)
    frozen = replace(low, mode=MODE_FROZEN)
    stored = replace(frozen, manual=100)
    manual = replace(stored, mode=MODE_MANUAL)
    return [
        GainWrite(10, high, limit=True),
        GainWrite(30, low),
        GainWrite(FROZEN_BLOCK, frozen),
        GainWrite(STORED_BLOCK, stored, cfg=False, manual=True),
        GainWrite(MANUAL_BLOCK, manual),
    ]


def late_checks(events, chain):
    late_tick = 512 * LATE_BLOCK + 64

    def hold(script):
        script.write(regs.ERROR_ENABLE, BAND0_LIMIT)
        script.read(page(0, "GAIN_STATUS"), 100 | PENDING, 0x7FFFF)
        script.add("GT", late_tick - 96)
        script.add("CH", HOLD_TICKS)
    events.add(LATE_BLOCK, 5, lambda script: None, hold)

    def late(script):
        script.add("GT", late_tick + 1024)
        script.read(page(0, "GAIN_STATUS"), 90 | LATE, 0x7FFFF)
        script.read(page(0, "GAIN_TICK_LO"), late_tick)
        script.add("IQ", 0, IRQ_ERROR)
        script.write(page(0, "GAIN_STATUS"), STICKY)
        script.read(page(0, "GAIN_STATUS"), 90, 0x7FFFF)
    events.add(LATE_BLOCK + 2, 5, lambda script: None, late)


def checks(events, chain):
    def at(block, action):
        events.add(block, 5, lambda script: None, action)

    def interrupts_off(script):
        script.write(regs.ERROR_ENABLE, BAND0_LIMIT)
        script.add("IQ", 0, IRQ_ERROR)
    at(9, interrupts_off)

    def at_maximum(script):
        script.add("GT", 512 * 28)
        script.read(page(0, "GAIN_STATUS"), MAXIMUM | (1 << 8) | AT_MAXIMUM, 0x7FFFF)
        script.read(regs.ERROR_STATUS, BAND0_LIMIT, BAND0_LIMIT)
        script.add("IQ", IRQ_ERROR, IRQ_ERROR)
        script.write(page(0, "GAIN_STATUS"), STICKY)
        script.write(regs.ERROR_STATUS, BAND0_LIMIT)
    at(28, at_maximum)

    def at_minimum(script):
        script.add("GT", 512 * (FROZEN_BLOCK - 2))
        script.read(page(0, "GAIN_STATUS"), MINIMUM | (1 << 8) | AT_MINIMUM, 0x7FFFF)
        script.read(regs.ERROR_STATUS, BAND0_LIMIT, BAND0_LIMIT)
        script.add("IQ", IRQ_ERROR, IRQ_ERROR)
    at(FROZEN_BLOCK - 2, at_minimum)

    def frozen(script):
        script.add("GT", 512 * (FROZEN_BLOCK + 2))
        script.write(page(0, "GAIN_STATUS"), STICKY)
        script.write(regs.ERROR_STATUS, BAND0_LIMIT)
        script.read(page(0, "GAIN_STATUS"), MINIMUM | (2 << 8), 0x7FFFF)
        script.add("IQ", 0, IRQ_ERROR)
        script.add("RD", page(0, "GAIN_TICK_LO"))
    at(FROZEN_BLOCK + 2, frozen)

    def manual_written_frozen(script):
        script.add("GT", 512 * (STORED_BLOCK + 2))
        script.read(page(0, "GAIN_STATUS"), MINIMUM | (2 << 8), 0x7FFFF)
        script.read(page(0, "GAIN_MANUAL"), 100)
        script.read(page(0, "GAIN_TICK_LO"), 512 * STORED_BLOCK + 64)
    at(STORED_BLOCK + 2, manual_written_frozen)

    def manual(script):
        script.add("GT", 512 * (MANUAL_BLOCK + 2))
        script.read(page(0, "GAIN_STATUS"), 100, 0x7FFFF)
    at(MANUAL_BLOCK + 2, manual)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=("modes", "late"), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()
    last_block = MANUAL_BLOCK if args.case == "modes" else LATE_BLOCK
    grid = EpochGrid(first=45000, period=40920)
    last_tick = max(grid.tick(grid.first_index + EPOCHS - 1), 512 * (last_block + 4))
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=writes() if args.case == "modes" else late_writes()), Band()]
    runs = gain_runs(levels, table, bands)
    plans = [plan_channel(truth, "L1CA-A", chan=4, engine=0, block=12)]
    build(args.out, two_bit_words(runs), truth, grid, plans, EPOCHS, bands, runs,
          extra_events=checks if args.case == "modes" else late_checks)

    # The word of the late write reaches the port on the edge after it enters the sample domain, which the model
    # places only within the hold
    late_tick = 512 * LATE_BLOCK + 64
    entries = []
    for band, running, tick, word in power_up_entries(runs):
        if args.case == "late" and band == 0 and running and tick == late_tick:
            running = 2
        entries.append((band, running, tick, word))
    if args.case == "late" and not any(entry[1] == 2 for entry in entries):
        raise SystemExit("the model sends no port change at the late write")
    levels_seen = sorted({word for band, _, _, word in entries if band == 0})
    if args.case == "modes" and (MINIMUM not in levels_seen or MAXIMUM not in levels_seen):
        raise SystemExit(f"band 0 never reaches both limits: words {levels_seen}")
    save_gain_expect(Path(args.out) / GAIN_EXPECT, entries)


if __name__ == "__main__":
    main()
