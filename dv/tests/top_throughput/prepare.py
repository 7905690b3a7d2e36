#!/usr/bin/env python3
"""Throughput at full load: 96 channels with 1 ms integration, 48 per engine on both bands, epochs at 1 kHz.

The model predicts every record of every channel (or of a few channels, with --checked). The testbench checks
every epoch header (index, tick, member count and mask, no drops), those records, the framing of every record,
engine busy and the largest lag from the scheduler's counters, and that no channel overran or stopped
tracking."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script,  # noqa: E402
                          header_units, make_samples, plan_channel, regs, save_headers, truth_ram)

# Signals with a 1 ms code period, so every channel integrates 1 ms: (satellite, component). The fast set has
# every channel at 10.23 Mchip/s, data and pilot, which loads the window generators most.
SIGNALS = {
    "mixed": (("L1CA-A", 0), ("L5-0", 0), ("L1CA-B", 0), ("L5-1", 1), ("L5-0", 1), ("L5-1", 0)),
    "fast": (("L5-0", 0), ("L5-1", 1), ("L5-0", 1), ("L5-1", 0)),
}
CHANNELS = 96
FIRST_START_BLOCK = 20
FIRST_EPOCH = 45_000
PERIOD = 40_920
BUSY_LIMIT = 70


def plans_for(truth, signals):
    """Channel c runs on engine c mod 2; the signals rotate so each engine has every signal of the set."""
    plans = []
    for chan in range(CHANNELS):
        name, component = signals[(chan // 2) % len(signals)]
        plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=FIRST_START_BLOCK + chan,
                                  component=component))
    return plans


def arguments(description, signals=True):
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--span-ms", type=float, default=20.0,
                        help="milliseconds of signal measured after the last channel has started")
    parser.add_argument("--checked", type=int, default=CHANNELS, help="channels whose records the model predicts")
    if signals:
        parser.add_argument("--signals", choices=sorted(SIGNALS), default="mixed",
                            help="mixed bands and chip rates, or every channel at 10.23 Mchip/s")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    return parser.parse_args()


def measured_span(span_ms):
    """Epoch grid, last start block, first measured tick, last epoch and its tick."""
    grid = EpochGrid(first=FIRST_EPOCH, period=PERIOD)
    last_start = FIRST_START_BLOCK + CHANNELS - 1
    measure_from = 512 * (last_start + 1)
    measure_until = measure_from + int(span_ms * PERIOD)
    last_index = grid.first_at_or_after(measure_until)
    return grid, last_start, measure_from, last_index, grid.tick(last_index)


def start_channels(script, grid, plans, last_start, note):
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)
    for plan in plans:
        script.restore_slot(plan.image)
        script.start(plan, grid.first_at_or_after(512 * plan.block))

    # Counters run from the first block in which every channel is tracking
    script.add("B", last_start + 1, 0, 7)
    script.write(regs.SCHED_CTRL, 0x3)
    script.note(f"counters cleared in block {last_start + 1}, {note}")


def checked_plans(plans, count):
    """A subset is channels 0, 17, 34 and so on, which take turns on the engines and the signals."""
    if count >= CHANNELS:
        return plans
    return [plan for plan in plans if plan.chan % 17 == 0][:count]


def final_checks(script, units, last_tick, measure_from):
    """Every header, engine busy and lag, then no time, error or drop left over."""
    script.add("U", len(units), (last_tick - measure_from + 8192) * CYCLES_PER_TICK)
    script.add("Z", BUSY_LIMIT, CHANNELS)
    script.read(regs.TIME_STATUS, 0x1, 0x3)
    script.read(regs.ERROR_STATUS, 0)
    script.read(0x428, 0)
    script.read(regs.ring(0, "DROPS"), 0)


def main():
    args = arguments(__doc__)
    grid, last_start, measure_from, last_index, last_tick = measured_span(args.span_ms)
    words, truth = make_samples(args.out, args.seed, (last_tick + 8 * 512) / 40920.0 + 0.1)
    plans = plans_for(truth, SIGNALS[args.signals])

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    start_channels(script, grid, plans, last_start, f"measuring {args.span_ms} ms")

    checked = checked_plans(plans, args.checked)
    runs = Chain(words, truth_ram(truth), grid, checked).run((last_tick >> 9) + 1) if checked else None
    units = header_units(grid, plans, grid.first_index, last_index, runs)
    save_headers(args.out / "expect.txt", units)
    final_checks(script, units, last_tick, measure_from)
    script.save(args.out / "script.txt")
    print(f"scenario: {CHANNELS} channels ({args.signals} signals, {len(checked)} checked against the model) "
          f"started on blocks {FIRST_START_BLOCK} to {last_start}, "
          f"{args.span_ms} ms measured from tick {measure_from}, epochs {grid.first_index} to {last_index} "
          f"(last tick {last_tick}), {len(units)} headers expected")


if __name__ == "__main__":
    main()
