#!/usr/bin/env python3
"""Isolation pair at full load: 96 channels, 48 per engine, with one channel of each change kind committing.

The model predicts every epoch header and the records of the changed channels. The compare step then holds
the records of the other 86 channels bit for bit against the run without the commits."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel, regs  # noqa: E402
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, component_bank, loop_gains  # noqa: E402

SIGNALS = (("L1CA-A", 0), ("L5-0", 0), ("L1CA-B", 0), ("L5-1", 1), ("L5-0", 1), ("L5-1", 0))
CHANNELS = 96
FIRST_START_BLOCK = 20
EPOCHS = 10


def scenario(truth):
    grid = EpochGrid(first=45000, period=40920)
    plans = []
    for chan in range(CHANNELS):
        name, component = SIGNALS[(chan // 2) % len(SIGNALS)]
        plans.append(plan_channel(truth, name, chan=chan, engine=chan % 2, block=FIRST_START_BLOCK + chan,
                                  component=component))
    plan = {item.chan: item for item in plans}
    commits = {
        # Migration from engine 0 to engine 1 and back under full load
        0: [CommitPlan(200, bank_of(plan[0], engine=1)), CommitPlan(420, bank_of(plan[0], engine=0))],
        # BPSK 10.23 data to pilot
        2: [CommitPlan(210, component_bank(truth, plan[2], "L5-0", 1))],
        # Chip rate and code length up, 1.023 to 10.23 Mchip/s
        5: [CommitPlan(220, component_bank(truth, plan[5], "L5-1", 0))],
        # Loop bandwidth
        17: [CommitPlan(230, bank_of(plan[17], loop=loop_gains(plan[17].loop, "bpsk1", 1.0, pll_hz=5.0)))],
        # Loop order
        34: [CommitPlan(240, bank_of(plan[34], loop=loop_gains(plan[34].loop, "bpsk10", 1.0, order=1)))],
        # Integration time 1 to 2 ms
        51: [CommitPlan(250, bank_of(plan[51], loop=loop_gains(plan[51].loop, "bpsk10", 2.0)))],
        # Chip rate down with a 1,023-chip code
        68: [CommitPlan(260, component_bank(truth, plan[68], "L1CA-B", 0))],
        # BOC(1,1) with a new spacing, a wider loop and the other engine in one commit
        85: [CommitPlan(270, bank_of(plan[85], mode=regs.SIG_BOC11, spacing=6554, engine=0,
                                     loop=loop_gains(plan[85].loop, "bpsk1", 1.0, pll_hz=15.0)))],
        # Code change on a 10.23 Mchip/s pilot
        90: [CommitPlan(280, component_bank(truth, plan[90], "L5-0", 1))],
    }
    return Scenario(grid, plans, EPOCHS, commits, header_only=True, apb_gap=1)


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    build(args.out, args.seed, scenario(truth))


if __name__ == "__main__":
    main()
