#!/usr/bin/env python3
"""Isolation pair at full load in two-bit mode with both gain loops automatic: the changes of the one-bit pair,
with the gain port words and ticks of each run against the model."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (Chain, EpochGrid, Script, arguments, header_units, milliseconds_for,  # noqa: E402
                          save_headers, truth_ram)
from rcfg_scenario import ready_blocks, write_script  # noqa: E402
from top_iso_full.prepare import EPOCHS, scenario  # noqa: E402
from two_bit_scenario import (AUTO, GAIN_EXPECT, GAIN_MODEL, Band, Events, GainWrite, copy_samples,  # noqa: E402
                              gain_events, gain_runs, gain_window_summary, make_level_samples, port_changes,
                              power_up_entries, save_gain_expect, save_gain_model, two_bit_words, widths_of)

# Both bands switch before any channel is programmed, as in the two-bit throughput case
SWITCH_BLOCK = 4

# Input level steps (tick, dB, band) among the commits, so the gain words move by about 24 steps while the
# channels change
STEPS = ((120_000, 6.0, 0), (160_000, -6.0, 1))
RUNS = ("with", "without")


def run_model(words, truth, current, widths, with_commits):
    """The changed channels only, on two-bit words; the compare step holds the others between the runs."""
    plans = [replace(plan, commits=current.commits.get(plan.chan, []) if with_commits else [])
             for plan in current.plans]
    last_index = current.grid.first_index + current.epochs - 1
    last_tick = current.grid.tick(last_index)
    last_block = min(len(words[0]) // 8 - 1, (last_tick >> 9) + 1)
    checked = [plan for plan in plans if plan.chan in current.commits]
    chain = Chain(words, truth_ram(truth), current.grid, checked, 0, widths)
    chain.run(last_block)
    print(f"dumps equal the periods elapsed at {chain.check_dump_count()} latches")
    return chain, plans, last_index, last_tick


def switch_lines(bands):
    """Width and gain writes of both bands, each read back for its stamp."""
    script = Script()
    events = Events()
    gain_events(events, bands)
    events.emit(script)
    return script.lines


def splice(path, lines):
    """Places the lines right after the record file line, ahead of the grid and the channels."""
    script = path.read_text().splitlines()
    at = next(index for index, line in enumerate(script) if line.startswith("RF ")) + 1
    path.write_text("\n".join(script[:at] + lines + script[at:]) + "\n")


def main():
    args = arguments()
    first = args.out / RUNS[0]
    milliseconds = milliseconds_for(EpochGrid(first=45000, period=40920), EPOCHS)
    _, truth, levels, table = make_level_samples(first, args.seed, milliseconds, STEPS)
    current = scenario(truth)
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    widths = widths_of(bands)
    gains = gain_runs(levels, table, bands)
    words = two_bit_words(gains)
    ready = ready_blocks(run_model(words, truth, current, widths, True)[0], current)

    for run in RUNS:
        folder = args.out / run
        if folder != first:
            copy_samples(first, folder)
        with_commits = run == "with"
        chain, plans, last_index, last_tick = run_model(words, truth, current, widths, with_commits)
        members = [replace(plan, stop_block=None) for plan in plans]
        save_headers(folder / "expect.txt", header_units(current.grid, members, current.grid.first_index,
                                                         last_index, dict(chain.runs)))
        (folder / "model_trace.txt").write_text("\n".join(chain.trace) + "\n")
        write_script(folder / "script.txt", current, chain, plans, last_tick, truth, with_commits, ready)
        splice(folder / "script.txt", switch_lines(bands))
        save_gain_expect(folder / GAIN_EXPECT, power_up_entries(gains))
        save_gain_model(folder / GAIN_MODEL, gains)
        for chan, result in sorted(chain.runs.items()):
            for report in getattr(result, "commits", []):
                print(f"{run}: channel {chan} stamp {report.stamp} target {report.target} switch block "
                      f"{report.switch_block} sample {report.switch_sample} complete {report.complete_block} "
                      f"outcome {report.outcome}")
    for band, run in enumerate(gains):
        print(f"band {band}: {gain_window_summary(run)}, {len(port_changes(run))} port changes")


if __name__ == "__main__":
    main()
