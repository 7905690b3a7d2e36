#!/usr/bin/env python3
"""Input level steps of +6 dB and then -6 dB on both bands at the default gain settings, both bands two-bit,
under three channels at 45 dB-Hz: L1CA-B moved to 45 dB-Hz, and the data and pilot components of L5-1, moved
to 48 dB-Hz, so each is at 45 dB-Hz. Records, gain words and ticks against the model, and the magnitude fraction
in intervals of 512 words from each step for the settling check. The model's records must show every channel in
phase lock before the first step and held with no slip to the end."""

import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, plan_channel  # noqa: E402
from two_bit_scenario import AUTO, Band, GainWrite, build, gain_runs, lock_held, lock_marks, lock_smoothing, \
    make_level_samples_at, milliseconds_to, two_bit_words  # noqa: E402
from lfg_model.gain import interval_fractions, settling  # noqa: E402

CN0 = {"L1CA-B": 45.0, "L5-1": 48.0}
INTERVAL = 32768
# Each step is followed by 14 intervals, the last starting 10.4 ms after it, as the settling check reads them
UP_TICK = 10 * INTERVAL
DOWN_TICK = UP_TICK + 14 * INTERVAL
END_TICK = DOWN_TICK + 14 * INTERVAL
STEP_DB = 6.0
SWITCH_BLOCK = 10
# Lock smoothed over two integrations, so it is set within the 8 ms before the first step
LOCK_SHIFT = 1
CHANNELS = [("L1CA-B", dict(chan=2, engine=1, block=13)),
            ("L5-1", dict(chan=10, engine=0, block=16, component=0, spacing=32768)),
            ("L5-1", dict(chan=11, engine=1, block=17, component=1, spacing=32768))]


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    epochs = next(index for index in range(100) if grid.tick(index) > END_TICK) + 1
    steps = [(UP_TICK, STEP_DB, None), (DOWN_TICK, -STEP_DB, None)]
    signs, truth, levels, table = make_level_samples_at(args.out, args.seed, milliseconds_to(grid.tick(epochs - 1)),
                                                        CN0, steps)
    bands = [Band(gain=[GainWrite(SWITCH_BLOCK, AUTO)], widths=[(SWITCH_BLOCK, 2)]) for _ in range(2)]
    runs = gain_runs(levels, table, bands)
    plans = [lock_smoothing(plan_channel(truth, name, **where), LOCK_SHIFT) for name, where in CHANNELS]
    chain = build(args.out, two_bit_words(runs), truth, grid, plans, epochs, bands, runs)

    # What the model predicts, for the compare step and as a check that the scenario shows what it must
    target = AUTO.target / 65536
    model = {"target": target, "steps": [[tick, step_db] for tick, step_db, _ in steps], "intervals": {}}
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

    locked_from = {}
    failures = []
    for chan, run in sorted(chain.runs.items()):
        marks = lock_marks(run, grid)
        print(f"model: channel {chan} lock " + "".join(str(mark[2]) for mark in marks) + f", slips {marks[-1][3]}")
        reason = lock_held(marks, UP_TICK, END_TICK)
        if reason:
            failures.append(f"channel {chan}: {reason}")
        else:
            locked_from[chan] = next(mark[0] for mark in marks if mark[2])
    if failures:
        raise SystemExit("the model does not hold phase lock through the steps: " + "; ".join(failures))
    model["locked_from"] = locked_from
    (Path(args.out) / "agc_model.json").write_text(json.dumps(model) + "\n")


if __name__ == "__main__":
    main()
