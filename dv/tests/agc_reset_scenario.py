#!/usr/bin/env python3
"""Resets of one domain alone, short and then long, while a channel tracks in two-bit mode on band 0 and both
gain loops run: core resets of 4 and 3,000 cycles, or sample resets of 4 and 200 sample cycles. Every gain port
change against the specification's tables through the model, records of each phase against the model, and a
gain register access in the first cycle after each reset."""

import argparse
import functools
import os
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from top_scenario import CYCLES_PER_TICK, EpochGrid, OBS_RING_BASE, OBS_RING_SIZE, Script, plan_channel  # noqa
from two_bit_scenario import (AUTO, GAIN_EXPECT, Chain, make_level_samples, page, save_gain_expect,  # noqa
                              save_units, truth_ram)
from lfg_model.gain import RESET_WORD, GainLoop, Write, run_closed_loop  # noqa: E402
from lfg_model.ring import pack_two_bit_words  # noqa: E402

CHAN = 5
EPOCHS = 2
CONFIG = replace(AUTO, target=0x4000)
WINDOW_TICKS = 4096
GAIN_STATUS_RESET = 0x80
GAIN_CFG_RESET = 0x5555_0560
STATUS_MASK = 0x7FF
RESEND = 3
# A core reset's first word w0 lies within the FIFO's eight words before the reset and a few after it
RESEND_BACK_WORDS = 6

RESETS = {"core": [("core", 4), ("core", 3000)], "sample": [("sample", 4), ("sample", 200)]}


class Band:
    """One band's gain loop across the phases, with the port log the front end must write."""

    def __init__(self, values, table):
        self.values = values
        self.table = table
        self.loop = GainLoop()
        self.port = None
        self.entries = []
        self.words = []

    def run(self, first_word, last_tick, writes, port_word, resend_low=None):
        """Runs the loop from first_word up to last_tick, whole words, and logs the port changes it makes."""
        count = last_tick // 64 - first_word
        values_i = self.values[0][64 * first_word:64 * (first_word + count)]
        values_q = self.values[1][64 * first_word:64 * (first_word + count)]
        run = run_closed_loop(values_i, values_q, self.loop, first_word, writes, port_word, True, self.table)
        for index, sent in enumerate(sorted(run.sent, key=lambda item: item.apply_tick)):
            if sent.apply_tick > last_tick:
                raise SystemExit(f"a word for tick {sent.apply_tick} is still waiting at tick {last_tick}")
            if sent.word != self.port:
                kind = RESEND if resend_low is not None and index == 0 else 1
                self.entries.append((kind, resend_low if kind == RESEND else sent.apply_tick, sent.word))
                self.port = sent.word
        self.words = pack_two_bit_words(run.sign_i, run.mag_i, run.sign_q, run.mag_q)
        return run

    def sample_reset(self):
        if self.port != RESET_WORD:
            self.entries.append((0, 0, RESET_WORD))
            self.port = RESET_WORD


def mid_window(start_word, after_tick):
    """A tick half a window into the loop's windows from start_word, after after_tick."""
    tick = 64 * start_word + WINDOW_TICKS // 2
    while tick <= after_tick:
        tick += WINDOW_TICKS
    return tick


def start_phase(script, units, truth, ram, block, grid, streams, ring, widths_from):
    """Width and gain set up at block and the channel started two blocks later, its records expected."""
    plan = plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=block + 2)
    last_index = grid.first_index + EPOCHS - 1
    chain = Chain(streams, ram, grid, [plan], 0, {0: [(widths_from, 2)], 1: [(widths_from, 2)]})
    chain.run((grid.tick(last_index) >> 9) + 1)
    if ring:
        script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.grid(grid)
    script.program_channel(plan)
    script.restore_slot(plan.image)
    if widths_from == block:
        script.add("B", block - 1, 1, 5)
        for band in range(2):
            script.write(page(band, "WIDTH"), 1)
            script.write(page(band, "GAIN_CFG"), CONFIG.registers()[0])
        for band in range(2):
            script.read(page(band, "GAIN_STAMP_LO"), block)
    script.start(plan, chain.runs[CHAN].next_epoch)
    units.extend(chain.epoch_units(last_index))
    script.add("U", len(units), (grid.tick(last_index) - 512 * block + 8192) * CYCLES_PER_TICK)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--domain", choices=sorted(RESETS), required=True)
    resets = RESETS[parser.parse_args().domain]
    out = Path(".")
    seed = int(os.environ.get("LFG_SEED", "1"))
    words, truth, levels, table = make_level_samples(out, seed, 6.0 if resets[0][0] == "sample" else 9.5)
    bands = [Band(levels[band], table) for band in range(2)]
    for band in bands:
        band.entries.append((0, 0, RESET_WORD))
        band.port = RESET_WORD
    script = Script()
    units = []
    ram = truth_ram(truth)

    phase = functools.partial(start_phase, script, units, truth, ram)

    def full_streams(first_word):
        return [[0] * first_word + list(band.words) for band in bands]

    script.add("I")
    script.add("G", 2)

    # Power-up phase, models run ahead to the first reset
    setup_block = 10
    grid = EpochGrid(first=45_000)
    reset_tick = mid_window(8 * setup_block, grid.tick(EPOCHS - 1) + 8192)
    for band in bands:
        band.run(0, reset_tick, [Write(setup_block, CONFIG)], RESET_WORD)
    phase(setup_block, grid, full_streams(0), True, setup_block)
    reached = EPOCHS

    for index, (kind, length) in enumerate(resets):
        last = index == len(resets) - 1
        script.add("GT", reset_tick)
        if kind == "core":
            script.add("CG", length, page(0, "GAIN_STATUS"), GAIN_STATUS_RESET, STATUS_MASK)
            script.read(page(1, "GAIN_STATUS"), GAIN_STATUS_RESET, STATUS_MASK)
            script.read(page(0, "GAIN_CFG"), GAIN_CFG_RESET)
            script.read(page(0, "WIDTH"), 0)
            setup_block = reset_tick // 512 + 12
            first_word = reset_tick // 64 + 1
            low = 64 * (reset_tick // 64 - RESEND_BACK_WORDS + 2)
            grid = EpochGrid(first=512 * setup_block + 40_000)
            end_tick = grid.tick(EPOCHS - 1) + 8192
            next_reset = mid_window(8 * setup_block, end_tick)
            for band in bands:
                band.loop = GainLoop()
                band.run(first_word, next_reset, [Write(setup_block, CONFIG)], RESET_WORD, resend_low=low)
            script.add("GT", 512 * (setup_block - 4))
            script.add("RD", page(0, "GAIN_TICK_LO"))
            script.add("RD", page(1, "GAIN_TICK_LO"))
            phase(setup_block, grid, full_streams(first_word), True, setup_block)
            reached = EPOCHS
        else:
            current = bands[0].loop.word | (1 << 8)
            script.add("PG", length, page(0, "GAIN_STATUS"), current, STATUS_MASK)
            script.read(page(1, "GAIN_STATUS"), bands[1].loop.word | (1 << 8), STATUS_MASK)
            script.add("K", 20_000)
            for band in bands:
                band.sample_reset()
            setup_block = 10
            grid = EpochGrid(first=48_000, first_index=reached)
            end_tick = grid.tick(grid.first_index + EPOCHS - 1) + 8192
            next_reset = mid_window(0, end_tick)
            for band in bands:
                band.run(0, next_reset, [], RESET_WORD)
            script.write(0x128, 1)
            script.write(0x10000 + 0x100 * CHAN + 0x04, 1 << 9)
            phase(setup_block, grid, full_streams(0), False, 0)
            reached += EPOCHS
        if not last:
            reset_tick = next_reset

    script.add("N", 100_000)
    script.save(out / "script.txt")
    save_units(out / "expect.txt", units)
    entries = [(band, kind, tick, word) for band, item in enumerate(bands) for kind, tick, word in item.entries]
    save_gain_expect(out / GAIN_EXPECT, entries)
    for band, item in enumerate(bands):
        print(f"band {band}: port log {item.entries}")
    print(f"scenario: {len(resets)} resets, {len(units)} units expected")


if __name__ == "__main__":
    main()
