#!/usr/bin/env python3
"""Throughput at full load with both bands in two-bit mode and both gain loops automatic."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script,  # noqa: E402
                          header_units, regs, save_headers, truth_ram)
from top_throughput.prepare import (BUSY_LIMIT, CHANNELS, FIRST_EPOCH, FIRST_START_BLOCK, PERIOD, SIGNALS,  # noqa
                                    plans_for)
from two_bit_scenario import (AUTO, GAIN_EXPECT, GAIN_MODEL, Band, Events, GainWrite, gain_events,  # noqa: E402
                              gain_runs, gain_window_summary, make_level_samples, port_changes, power_up_entries,
                              save_gain_expect, save_gain_model, two_bit_words, widths_of)

# Both bands switch before any channel is programmed, so every channel starts on two-bit samples and the loops
# have run for about 2 ms when the first one starts
SWITCH_BLOCK = 4

# Input level steps (tick, dB, band) inside the measured span, there and back on each band
STEPS = ((200_000, 6.0, 0), (300_000, -6.0, 1), (600_000, -6.0, 0), (700_000, 6.0, 1))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--span-ms", type=float, default=20.0,
                        help="milliseconds of signal measured after the last channel has started")
    parser.add_argument("--checked", type=int, default=CHANNELS, help="channels whose records the model predicts")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    grid = EpochGrid(first=FIRST_EPOCH, period=PERIOD)
    last_start = FIRST_START_BLOCK + CHANNELS - 1
    measure_from = 512 * (last_start + 1)
    measure_until = measure_from + int(args.span_ms * PERIOD)
    last_index = grid.first_at_or_after(measure_until)
    last_tick = grid.tick(last_index)
    milliseconds = (last_tick + 8 * 512) / 40920.0 + 0.1
    _, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds, STEPS)
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    gains = gain_runs(levels, table, bands)
    words = two_bit_words(gains)
    plans = plans_for(truth, SIGNALS["mixed"])

    # Gain port log and the words the loops send
    save_gain_expect(args.out / GAIN_EXPECT, power_up_entries(gains))
    save_gain_model(args.out / GAIN_MODEL, gains)

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    events = Events()
    gain_events(events, bands)
    events.emit(script)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)
    for plan in plans:
        script.restore_slot(plan.image)
        script.start(plan, grid.first_at_or_after(512 * plan.block))

    # Counters run from the first block in which every channel is tracking
    script.add("B", last_start + 1, 0, 7)
    script.write(regs.SCHED_CTRL, 0x3)
    script.note(f"counters cleared in block {last_start + 1}, measuring {args.span_ms} ms in two-bit mode")

    if args.checked >= CHANNELS:
        checked = plans
    else:
        checked = [plan for plan in plans if plan.chan % 17 == 0][:args.checked]
    chain = Chain(words, truth_ram(truth), grid, checked, 0, widths_of(bands))
    runs = chain.run((last_tick >> 9) + 1) if checked else None
    if checked:
        print(f"dumps equal the periods elapsed at {chain.check_dump_count()} latches")
    units = header_units(grid, plans, grid.first_index, last_index, runs)
    save_headers(args.out / "expect.txt", units)
    script.add("U", len(units), (last_tick - measure_from + 8192) * CYCLES_PER_TICK)
    script.add("Z", BUSY_LIMIT, CHANNELS)
    script.read(regs.TIME_STATUS, 0x1, 0x3)
    script.read(regs.ERROR_STATUS, 0)
    script.read(0x428, 0)
    script.read(regs.ring(0, "DROPS"), 0)
    script.save(args.out / "script.txt")
    for band, run in enumerate(gains):
        print(f"band {band}: {gain_window_summary(run)}, {len(port_changes(run))} port changes")
    print(f"scenario: {CHANNELS} channels in two-bit mode from block {SWITCH_BLOCK} ({len(checked)} checked against "
          f"the model) started on blocks {FIRST_START_BLOCK} to {last_start}, {args.span_ms} ms measured from tick "
          f"{measure_from}, epochs {grid.first_index} to {last_index} (last tick {last_tick}), {len(units)} headers "
          f"expected")


if __name__ == "__main__":
    main()
