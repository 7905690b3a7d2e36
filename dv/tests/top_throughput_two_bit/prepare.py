#!/usr/bin/env python3
"""Throughput at full load with both bands in two-bit mode and both gain loops automatic."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import OBS_RING_BASE, OBS_RING_SIZE, Chain, Script, header_units, save_headers, truth_ram  # noqa
from top_throughput.prepare import (CHANNELS, FIRST_START_BLOCK, SIGNALS, arguments, checked_plans,  # noqa: E402
                                    final_checks, measured_span, plans_for, start_channels)
from two_bit_scenario import (AUTO, GAIN_EXPECT, GAIN_MODEL, Band, Events, GainWrite, gain_events,  # noqa: E402
                              gain_runs, gain_window_summary, make_level_samples, port_changes, power_up_entries,
                              save_gain_expect, save_gain_model, two_bit_words, widths_of)

# Both bands switch before any channel is programmed, so every channel starts on two-bit samples and the loops
# have run for about 2 ms when the first one starts
SWITCH_BLOCK = 4

# Input level steps (tick, dB, band) inside the measured span, there and back on each band
STEPS = ((200_000, 6.0, 0), (300_000, -6.0, 1), (600_000, -6.0, 0), (700_000, 6.0, 1))


def main():
    args = arguments(__doc__, signals=False)
    grid, last_start, measure_from, last_index, last_tick = measured_span(args.span_ms)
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
    start_channels(script, grid, plans, last_start, f"measuring {args.span_ms} ms in two-bit mode")

    checked = checked_plans(plans, args.checked)
    chain = Chain(words, truth_ram(truth), grid, checked, 0, widths_of(bands))
    runs = chain.run((last_tick >> 9) + 1) if checked else None
    if checked:
        print(f"dumps equal the periods elapsed at {chain.check_dump_count()} latches")
    units = header_units(grid, plans, grid.first_index, last_index, runs)
    save_headers(args.out / "expect.txt", units)
    final_checks(script, units, last_tick, measure_from)
    script.save(args.out / "script.txt")
    for band, run in enumerate(gains):
        print(f"band {band}: {gain_window_summary(run)}, {len(port_changes(run))} port changes")
    print(f"scenario: {CHANNELS} channels in two-bit mode from block {SWITCH_BLOCK} ({len(checked)} checked against "
          f"the model) started on blocks {FIRST_START_BLOCK} to {last_start}, {args.span_ms} ms measured from tick "
          f"{measure_from}, epochs {grid.first_index} to {last_index} (last tick {last_tick}), {len(units)} headers "
          f"expected")


if __name__ == "__main__":
    main()
