#!/usr/bin/env python3
"""Event order at the top level: dumps early, mid and late in a block, a latch on a dump sample and on the
sample after one, and a channel started long after the others while they log at 1 kHz. Under light load the
model's records must show the L5 pilot in phase lock from some epoch to the last with no slip."""

import argparse
import os
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (Chain, EpochGrid, build, check_pilot_lock, lock_smoothing, make_samples,  # noqa: E402
                          plan_channel, truth_ram)

NAMES = ("L1CA-A", "L1CA-B", "E1C", "L5-0", "L5-1")
FIRST_MIN = 46000
PERIOD_MIN = 40920
# The L5 channel and the late one, high in the channel range of each build size
HIGH_CHANNELS = {"light": (13, 14), "full": (33, 50)}
# Under light load the L5 pilot's lock is smoothed over two integrations, so it shows within 8 epochs. The full
# load runs 6 epochs, too few for it, and is left as it was.
LOCK_SHIFT = 1


def plans_for(truth, load):
    """Light load is four channels; full load adds channels on both engines up to 96."""
    # Programming 96 channels takes several blocks before the first start
    shift = 12 if load == "full" else 0
    high, late = HIGH_CHANNELS[load]
    plans = [
        plan_channel(truth, "L1CA-A", chan=1, engine=0, block=8 + shift),
        plan_channel(truth, "L1CA-B", chan=2, engine=1, block=9 + shift),
        plan_channel(truth, "L5-0", chan=high, engine=0, block=10 + shift, component=1),
    ]
    if load == "full":
        chan = 0
        block = 11 + shift
        while len(plans) < 95:
            if chan in (1, 2, high, late):
                chan += 1
                continue
            name = NAMES[chan % len(NAMES)]
            plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=block,
                                      component=1 if name.startswith("L5") else 0,
                                      integration_ms=4.0 if name == "E1C" else 1.0))
            chan += 1
            block += 1
    return plans


def dump_ticks(run):
    return [512 * block + sample for block, sample, _ in run.dumps if sample >= 0]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--epochs", type=int, default=8)
    parser.add_argument("--load", choices=("light", "full"), default="light")
    parser.add_argument("--busy-limit", type=int, default=0, help="report engine busy and lag against a limit")
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    # The grid period can reach two code periods, so the file covers that
    milliseconds = (FIRST_MIN + (args.epochs + 2) * 2 * PERIOD_MIN) / 40920.0
    words, truth = make_samples(args.out, args.seed, milliseconds)
    plans = plans_for(truth, args.load)
    pilot = HIGH_CHANNELS["light"][0]
    if args.load == "light":
        plans = [lock_smoothing(plan, LOCK_SHIFT) if plan.chan == pilot else plan for plan in plans]

    # Dumps do not depend on the epoch grid, so a first pass finds their ticks
    probe = EpochGrid(first=10 ** 9, period=PERIOD_MIN)
    chain = Chain(words, truth_ram(truth), probe, [plan for plan in plans if plan.chan in (1, 2)])
    last_block = len(words[0]) // 8 - 1
    runs = chain.run(last_block)
    first = next(tick for tick in dump_ticks(runs[1]) if tick >= FIRST_MIN)
    second = next(tick for tick in dump_ticks(runs[2]) if tick + 1 - first >= PERIOD_MIN)
    grid = EpochGrid(first=first, period=second + 1 - first)
    print(f"epoch 0 on the dump of channel 1 at tick {first}, epoch 1 one sample after the dump of channel 2 at "
          f"tick {second}, period {grid.period}")

    # A late channel joins after four epochs
    late_block = (grid.tick(3) >> 9) + 2
    plans.append(plan_channel(truth, "L1CA-A", chan=HIGH_CHANNELS[args.load][1], engine=1, block=late_block))

    chain = build(args.out, words, truth, grid, plans, args.epochs)
    if args.load == "light":
        check_pilot_lock(chain, grid, [pilot])
    if args.busy_limit:
        script = (args.out / "script.txt").read_text().splitlines()
        last_start = max(index for index, line in enumerate(script) if line.startswith("S "))
        script.insert(last_start + 1, "W 1018 3 f")
        script.append(f"Y {args.busy_limit:x}")
        (args.out / "script.txt").write_text("\n".join(script) + "\n")

    positions = {"early": 0, "mid": 0, "late": 0}
    for run in chain.runs.values():
        for block, sample, _ in run.dumps:
            if 0 <= sample < 64:
                positions["early"] += 1
            elif 192 <= sample < 320:
                positions["mid"] += 1
            elif sample >= 448:
                positions["late"] += 1
    print(f"dump positions in the block: {positions}")
    if min(positions.values()) == 0:
        sys.exit("scenario error: a dump position class is empty")


if __name__ == "__main__":
    main()
