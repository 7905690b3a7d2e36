#!/usr/bin/env python3
"""Input level steps of +6 dB and then -6 dB on both bands at the default gain settings, both bands two-bit, with
a channel on band 0 at 48 dB-Hz and a pilot channel on band 1 at 47 dB-Hz, whose phase lock and slip counts are
checked. Phase lock of 45 dB-Hz channels through the steps is the subject of top_agc_step_45. Records, gain
words and ticks against the model, and the magnitude fraction that the front end returns, in intervals of 512
words from each step, for the compare step."""

import json
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, make_level_samples, milliseconds_to, \
    two_bit_words  # noqa: E402
from lfg_model.gain import interval_fractions, settling  # noqa: E402

INTERVAL = 32768
# Each step is followed by 14 intervals, the last starting 10.4 ms after it. Phase lock sets about 6 ms after
# the start with the lock indicator smoothed over two integrations.
UP_TICK = 10 * INTERVAL
DOWN_TICK = UP_TICK + 14 * INTERVAL
END_TICK = DOWN_TICK + 14 * INTERVAL
STEP_DB = 6.0
SWITCH_BLOCK = 10
LOCK_SHIFT = 1
CHANNELS = {2: "L1CA-A", 10: "L5-0"}
LOCK_CHECKED = (2, 10)


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    epochs = next(index for index in range(100) if grid.tick(index) > END_TICK) + 1
    steps = [(UP_TICK, STEP_DB, None), (DOWN_TICK, -STEP_DB, None)]
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(grid.tick(epochs - 1)),
                                                     steps)
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [
        plan_channel(truth, CHANNELS[2], chan=2, engine=1, block=13),
        plan_channel(truth, CHANNELS[10], chan=10, engine=0, block=16, component=1, spacing=32768),
    ]
    plans = [replace(plan, loop=replace(plan.loop, lock_shift=LOCK_SHIFT)) for plan in plans]
    chain = build(args.out, two_bit_words(runs), truth, grid, plans, epochs, bands, runs)

    # What the model predicts, for the compare step and as a check that the scenario shows what it must
    target = AUTO.target / 65536
    model = {"target": target, "steps": [], "intervals": {}}
    for band, run in enumerate(runs):
        fractions = interval_fractions(run, 0, INTERVAL // 64)
        model["intervals"][band] = [[start, round(fraction * 2 * INTERVAL)] for start, fraction in fractions]
        for tick, step_db, _ in steps:
            after = [item for item in interval_fractions(run, tick, INTERVAL // 64) if item[0] < tick + 14 * INTERVAL]
            settled = settling(after, tick, target)
            print(f"model: band {band} step {step_db:+.0f} dB settles {settled} ticks after the step, "
                  f"last fraction {after[-1][1]:.4f}")
            if settled is None:
                raise SystemExit("the model's loop does not settle")
    model["steps"] = [[tick, step_db] for tick, step_db, _ in steps]
    locked_before = {}
    for chan, run in chain.runs.items():
        if chan not in LOCK_CHECKED:
            continue
        marks = [(epoch, grid.tick(epoch), obs["lock"] & 1, obs["slips"]) for epoch, obs in
                 sorted(run.observables.items())]
        locked = [mark for mark in marks if mark[2]]
        if not locked or locked[0][1] >= UP_TICK:
            raise SystemExit(f"channel {chan}: no phase lock before the first step: {marks}")
        after = [mark for mark in marks if mark[1] >= locked[0][1]]
        if any(not mark[2] or mark[3] != after[0][3] for mark in after):
            raise SystemExit(f"channel {chan}: the model loses lock or slips: {marks}")
        locked_before[chan] = locked[0][0]
    model["locked_from"] = locked_before
    (Path(args.out) / "agc_model.json").write_text(json.dumps(model) + "\n")


if __name__ == "__main__":
    main()
