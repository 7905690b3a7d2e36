#!/usr/bin/env python3
"""Resets of one domain alone placed while a gain word is crossing to the sample domain or waiting there for its
tick, with the gain loops running and a channel tracking in two-bit mode on band 0. Each reset starts a few ticks
after a window end, before the word's tick, so the word must be dropped. Before a core reset the window's new
word differs from the port's, and the port keeps its old word until the resend of word 128. After a sample reset
the port shows 128 until the core's current word is resent. Port changes, records and a gain register access in
the first cycle after each reset."""

import argparse
import copy
import functools
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from agc_reset_scenario import (CHAN, CONFIG, EPOCHS, GAIN_CFG_RESET, GAIN_STATUS_RESET, RESEND,  # noqa: E402
                                RESEND_BACK_WORDS, STATUS_MASK, Band, mid_window, start_phase)
from top_scenario import CYCLES_PER_TICK, EpochGrid, Script  # noqa: E402
from two_bit_scenario import GAIN_EXPECT, make_level_samples, page, save_gain_expect, save_units, \
    truth_ram  # noqa: E402
from lfg_model.gain import RESET_WORD, GainLoop, Write, run_closed_loop  # noqa: E402
from lfg_model.ring import pack_two_bit_words  # noqa: E402

# (domain, length, ticks after the window end); core lengths are core cycles, sample lengths sample cycles. The
# word is decided about two ticks after the window end and its handshake takes about six sample cycles, so the
# first reset of each domain meets the handshake and the others meet the word waiting for its tick.
RESETS = {"core": [("core", 4, 5), ("core", 4, 11), ("core", 3000, 35)],
          "sample": [("sample", 4, 6), ("sample", 200, 12), ("sample", 4, 30)]}
LEAD_TICKS = 64
# The bench stops ring polling for 3,000 core cycles before it asserts a core reset, so the wait ends that much
# earlier
POLL_STOP_TICKS = 3000 // CYCLES_PER_TICK


class CrossingBand(Band):
    """A band whose run may end while a word is still on its way, which the reset then drops."""

    def run_to_reset(self, first_word, reset_tick, writes, port_word, resend_low=None):
        count = reset_tick // 64 - first_word
        values_i = self.values[0][64 * first_word:64 * (first_word + count)]
        values_q = self.values[1][64 * first_word:64 * (first_word + count)]
        run = run_closed_loop(values_i, values_q, self.loop, first_word, writes, port_word, True, self.table)
        dropped = []
        for index, sent in enumerate(sorted(run.sent, key=lambda item: item.apply_tick)):
            if sent.apply_tick > reset_tick:
                dropped.append(sent)
                continue
            if sent.word != self.port:
                kind = RESEND if resend_low is not None and index == 0 else 1
                self.entries.append((kind, resend_low if kind == RESEND else sent.apply_tick, sent.word))
                self.port = sent.word
        self.words = pack_two_bit_words(run.sign_i, run.mag_i, run.sign_q, run.mag_q)
        return run, dropped


def crossing_tick(bands, first_word, after_tick, writes, delay, resend_low=None, change=True):
    """A tick delay ticks after the end of a window, later than after_tick, whose word is not the reset word and,
    with change, differs from the port word of that band then (also not the reset word). Found on copies of the
    bands, each run from its own port word."""
    horizon = after_tick + 40 * 4096
    found = []
    for band in bands:
        probe = copy.deepcopy(band)
        run, _ = probe.run_to_reset(first_word, horizon, writes, band.port, resend_low)
        port = band.port
        for sent in sorted(run.sent, key=lambda item: item.apply_tick):
            moved = sent.word != port and port != RESET_WORD
            if sent.apply_tick - LEAD_TICKS > after_tick and sent.word != RESET_WORD and (moved or not change):
                found.append(sent.apply_tick - LEAD_TICKS + delay)
                break
            port = sent.word
    if not found:
        raise SystemExit(f"no window after tick {after_tick} changes a band's word")
    return min(found)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--domain", choices=sorted(RESETS), required=True)
    resets = RESETS[parser.parse_args().domain]
    out = Path(".")
    seed = int(os.environ.get("LFG_SEED", "1"))
    words, truth, levels, table = make_level_samples(out, seed, 7.0 if resets[0][0] == "sample" else 10.5)
    bands = [CrossingBand(levels[band], table) for band in range(2)]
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

    # Power-up phase up to the first reset
    setup_block = 10
    grid = EpochGrid(first=45_000)
    writes = [Write(setup_block, CONFIG)]
    first_word = 0
    resend_low = None
    reached = EPOCHS
    after = grid.tick(EPOCHS - 1) + 8192
    reset_tick = crossing_tick(bands, first_word, after, writes, resets[0][2], change=resets[0][0] == "core")
    dropped_total = 0
    for band in bands:
        _, dropped = band.run_to_reset(first_word, reset_tick, writes, band.port)
        dropped_total += len(dropped)
    phase(setup_block, grid, full_streams(0), True, setup_block)

    for index, (kind, length, delay) in enumerate(resets):
        last = index == len(resets) - 1
        script.note(f"{kind} reset of {length} cycles at tick {reset_tick}, {delay} ticks after a window end")
        script.add("GT", reset_tick - (POLL_STOP_TICKS if kind == "core" else 0))
        if kind == "core":
            script.add("CG", length, page(0, "GAIN_STATUS"), GAIN_STATUS_RESET, STATUS_MASK)
            script.read(page(1, "GAIN_STATUS"), GAIN_STATUS_RESET, STATUS_MASK)
            script.read(page(0, "GAIN_CFG"), GAIN_CFG_RESET)
            script.read(page(0, "WIDTH"), 0)
            setup_block = reset_tick // 512 + 12
            first_word = reset_tick // 64 + 1
            resend_low = 64 * (reset_tick // 64 - RESEND_BACK_WORDS + 2)
            grid = EpochGrid(first=512 * setup_block + 40_000)
            after = grid.tick(EPOCHS - 1) + 8192
            writes = [Write(setup_block, CONFIG)]
            for band in bands:
                band.loop = GainLoop()
            streams_from = first_word
            script.add("GT", 512 * (setup_block - 4))
            script.add("RD", page(0, "GAIN_TICK_LO"))
            script.add("RD", page(1, "GAIN_TICK_LO"))
        else:
            current = bands[0].loop.word | (1 << 8)
            script.add("PG", length, page(0, "GAIN_STATUS"), current, STATUS_MASK)
            script.read(page(1, "GAIN_STATUS"), bands[1].loop.word | (1 << 8), STATUS_MASK)
            script.add("K", 20_000)
            for band in bands:
                band.sample_reset()
            setup_block = 10
            first_word = 0
            resend_low = None
            grid = EpochGrid(first=48_000, first_index=reached)
            after = grid.tick(grid.first_index + EPOCHS - 1) + 8192
            writes = []
            streams_from = 0
            script.write(0x128, 1)
            script.write(0x10000 + 0x100 * CHAN + 0x04, 1 << 9)

        # The bands' loops run from the restart up to the next reset, or a window past the epochs
        if last:
            next_reset = mid_window(8 * setup_block if kind == "core" else 0, after)
        else:
            next_reset = crossing_tick(bands, first_word, after, writes, resets[index + 1][2], resend_low,
                                       change=resets[index + 1][0] == "core")
        for band in bands:
            band_port = band.port if kind == "core" else RESET_WORD
            _, dropped = band.run_to_reset(first_word, next_reset, writes, band_port, resend_low)
            if not last:
                dropped_total += len(dropped)
        if kind == "core":
            phase(setup_block, grid, full_streams(streams_from), True, setup_block)
            reached = EPOCHS
        else:
            phase(setup_block, grid, full_streams(streams_from), False, 0)
            reached += EPOCHS
        if not last:
            reset_tick = next_reset

    if dropped_total < len(resets):
        raise SystemExit(f"only {dropped_total} words are dropped by {len(resets)} resets")
    script.add("N", 100_000)
    script.save(out / "script.txt")
    save_units(out / "expect.txt", units)
    entries = [(band, kind, tick, word) for band, item in enumerate(bands) for kind, tick, word in item.entries]
    save_gain_expect(out / GAIN_EXPECT, entries)
    for band, item in enumerate(bands):
        print(f"band {band}: port log {item.entries}")
    print(f"scenario: {len(resets)} resets, {dropped_total} words dropped, {len(units)} units expected")


if __name__ == "__main__":
    main()
