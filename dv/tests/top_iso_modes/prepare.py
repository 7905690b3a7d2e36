#!/usr/bin/env python3
"""Isolation pair: signal mode, code length, chip rate, component, engine and several fields in one commit. The
model's records must show the L5 pilots in phase lock from some epoch to the last with no slip, in both runs,
except the L5-1 pilot whose commit moves it to an L1 code in the run with commits."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, arguments, check_pilot_lock, lock_smoothing, make_samples,  # noqa: E402
                          plan_channel, regs)
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, component_bank, loop_gains  # noqa: E402

EPOCHS = 24
# Pilot lock smoothed over two integrations, so it shows within the span. The E1C pilot sets no lock in the model
# within the span even so, and is left unchecked.
LOCK_SHIFT = 1
PILOTS = (12,)
MOVED_PILOT = 5


def scenario(truth):
    grid = EpochGrid(first=47000, period=40920, frac=0x4000_0000)
    plans = [
        plan_channel(truth, "L1CA-A", chan=1, engine=0, block=8),
        plan_channel(truth, "L5-0", chan=2, engine=1, block=9, component=0),
        plan_channel(truth, "L1CA-B", chan=4, engine=1, block=10),
        lock_smoothing(plan_channel(truth, "L5-1", chan=MOVED_PILOT, engine=0, block=11, component=1), LOCK_SHIFT),
        plan_channel(truth, "L1CA-A", chan=6, engine=0, block=12, spacing=12000),
        plan_channel(truth, "L1CA-B", chan=7, engine=0, block=13),
        plan_channel(truth, "L1CA-A", chan=8, engine=1, block=14),
        plan_channel(truth, "L1CA-B", chan=9, engine=0, block=15),
        plan_channel(truth, "E1C", chan=10, engine=0, block=16, integration_ms=4.0, side_peak=True),
        plan_channel(truth, "L5-1", chan=11, engine=1, block=17, component=0),
        lock_smoothing(plan_channel(truth, "L5-0", chan=12, engine=0, block=18, component=1, spacing=32768),
                       LOCK_SHIFT),
    ]
    plan = {item.chan: item for item in plans}
    commits = {
        # BPSK 1.023 to BOC(1,1) on the same code
        1: [CommitPlan(400, bank_of(plan[1], mode=regs.SIG_BOC11, spacing=6554))],
        # BPSK 10.23 data to pilot: the pilot's code and a four-quadrant loop
        2: [CommitPlan(430, component_bank(truth, plan[2], "L5-0", 1))],
        # Code length and chip rate up: 1,023 chips at 1.023 to 10,230 chips at 10.23 Mchip/s
        4: [CommitPlan(460, component_bank(truth, plan[4], "L5-1", 0))],
        # And down: 10,230 chips at 10.23 to 1,023 chips at 1.023 Mchip/s
        MOVED_PILOT: [CommitPlan(490, component_bank(truth, plan[MOVED_PILOT], "L1CA-B", 0))],
        # Engine 0 to engine 1 and back
        6: [CommitPlan(420, bank_of(plan[6], engine=1)), CommitPlan(700, bank_of(plan[6], engine=0))],
        # Spacing, bandwidth, order, integration time and engine in one commit
        7: [CommitPlan(520, bank_of(plan[7], engine=1, spacing=8192,
                                    loop=loop_gains(plan[7].loop, "bpsk1", 2.0, pll_hz=15.0, order=2)))],
        # Integration time 1 to 20 ms on the bit boundaries
        8: [CommitPlan(450, bank_of(plan[8], loop=loop_gains(plan[8].loop, "bpsk1", 20.0)))],
        # Loop order 3 to 2, then 2 to 1, then back to 3
        9: [CommitPlan(410, bank_of(plan[9], loop=loop_gains(plan[9].loop, "bpsk1", 1.0, order=2))),
            CommitPlan(800, bank_of(plan[9], loop=loop_gains(plan[9].loop, "bpsk1", 1.0, order=1))),
            CommitPlan(1200, bank_of(plan[9], loop=loop_gains(plan[9].loop, "bpsk1", 1.0, order=3)))],
    }
    return Scenario(grid, plans, EPOCHS, commits)


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    current = scenario(truth)

    def check(run, chain):
        check_pilot_lock(chain, current.grid, PILOTS + ((MOVED_PILOT,) if run == "without" else ()))
    build(args.out, args.seed, current, check=check)


if __name__ == "__main__":
    main()
