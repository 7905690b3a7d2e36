#!/usr/bin/env python3
"""Isolation pair: loop bandwidth, loop order and integration time change on three of six channels. In both runs
the model's records must show the three pilots in phase lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, arguments, channel_numbers, check_pilot_lock, lock_smoothing,  # noqa: E402
                          make_samples, plan_channel)
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, loop_gains  # noqa: E402

EPOCHS = 22

# Release 1.0 ran the pair at full size on these channels, over more epochs
FIRST_RELEASE_CHANNELS = {5: 17, 8: 40, 11: 62, 15: 95, 13: 70}
FIRST_RELEASE_EPOCHS = 30
# Pilot lock smoothed over two integrations, so even the 4 ms E1C pilot shows it within the span
LOCK_SHIFT = 1


def scenario(truth, chan, epochs):
    grid = EpochGrid(first=45000, period=40920)
    plans = [
        plan_channel(truth, "L1CA-A", chan=3, engine=0, block=8),
        plan_channel(truth, "L1CA-B", chan=chan(5), engine=1, block=9, spacing=8192),
        lock_smoothing(plan_channel(truth, "E1C", chan=chan(8), engine=1, block=10, spacing=6554, integration_ms=4.0,
                                    side_peak=True), LOCK_SHIFT),
        lock_smoothing(plan_channel(truth, "L5-0", chan=chan(11), engine=0, block=12, component=1, spacing=32768),
                       LOCK_SHIFT),
        lock_smoothing(plan_channel(truth, "L5-1", chan=chan(15), engine=1, block=14, component=1), LOCK_SHIFT),
        plan_channel(truth, "L5-0", chan=chan(13), engine=1, block=16, component=0),
    ]
    by_chan = {plan.chan: plan for plan in plans}
    narrow = bank_of(by_chan[3], loop=loop_gains(by_chan[3].loop, "bpsk1", 1.0, pll_hz=5.0))
    first_order = bank_of(by_chan[chan(11)], loop=loop_gains(by_chan[chan(11)].loop, "bpsk10", 1.0, order=1))
    longer = bank_of(by_chan[chan(13)], loop=loop_gains(by_chan[chan(13)].loop, "bpsk10", 10.0))
    commits = {
        3: [CommitPlan(400, narrow)],
        chan(11): [CommitPlan(700, first_order)],
        chan(13): [CommitPlan(560, longer)],
    }
    return Scenario(grid, plans, epochs, commits)


def main():
    args = arguments(first_release=True)
    words, truth = make_samples(args.out / "with", args.seed, 0.01)
    epochs = FIRST_RELEASE_EPOCHS if args.first_release else EPOCHS
    current = scenario(truth, channel_numbers(args, FIRST_RELEASE_CHANNELS), epochs)
    build(args.out, args.seed, current, check=lambda run, chain: check_pilot_lock(chain, current.grid))


if __name__ == "__main__":
    main()
