#!/usr/bin/env python3
"""One L1 channel with both bands in two-bit mode and both gain loops automatic, from the sample ports to an
observable record, in as few blocks as a loop update needs.

Input steps at tick 8,192, +6 dB on L1 and -6 dB on L5, move the two gain words apart, so the port log has
several changes on each band before the epoch at tick 47,120 (block 92), the earliest epoch after the first loop
update of L1CA-B."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, make_level_samples, milliseconds_to, \
    port_changes, two_bit_words  # noqa: E402
from lfg_model.top import Chain, truth_ram  # noqa: E402

SWITCH_BLOCK = 4
STEP_TICK = 8192
STEP_DB = 6.0


def main():
    args = arguments()
    grid = EpochGrid(first=47120, period=40920)
    last_index = grid.first_index + args.epochs - 1
    last_tick = grid.tick(last_index)
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick),
                                                     [(STEP_TICK, STEP_DB, 0), (STEP_TICK, -STEP_DB, 1)])
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [plan_channel(truth, "L1CA-B", chan=5, engine=0, block=8)]
    words = two_bit_words(runs)
    chain = build(args.out, words, truth, grid, plans, args.epochs, bands, runs)

    # The last latch must follow a loop update, or the records show no loop at work
    kinds = [line.split()[0] for line in chain.trace]
    last_latch = max(index for index, kind in enumerate(kinds) if kind == "L")
    if "U" not in kinds[:last_latch]:
        raise SystemExit(f"no loop update before the last latch: {' '.join(kinds)}")

    # Each gain port must change before the end, and the records must differ from those of one-bit bands
    for band, run in enumerate(runs):
        changes = port_changes(run, last_tick=last_tick)
        if not changes:
            raise SystemExit(f"band {band}: no gain word change by tick {last_tick}")
        print(f"band {band}: first gain change {changes[0]}, {len(changes)} changes by tick {last_tick}")
    one_bit = Chain(words, truth_ram(truth), grid, plans)
    one_bit.run(min(len(words[0]) // 8 - 1, (last_tick >> 9) + 1))
    if one_bit.epoch_units(last_index) == chain.epoch_units(last_index):
        raise SystemExit("the records are the same as with one-bit bands")


if __name__ == "__main__":
    main()
