#!/usr/bin/env python3
"""Eight guard windows open at once: a ninth guarded commit is refused, eight halts inside the windows abort
them and free every slot, and a guarded commit after that is accepted."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (CMD_GUARDED, CommitPlan, Refused, Scenario, Stop, bank_of, build, fast_lock,  # noqa
                           loop_gains, run_model)

EPOCHS = 28
GUARDS = 8
STOP_BLOCK = 1720
GUARD_LEN = 255


def main():
    args = arguments()
    _, truth = make_samples(args.out / "with", args.seed, 0.01)
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, ("L1CA-A", "L1CA-B")[chan % 2], chan=chan, engine=chan % 2, block=8 + chan)
             for chan in range(GUARDS)]
    ninth = fast_lock(plan_channel(truth, "L1CA-A", chan=GUARDS, engine=0, block=8 + GUARDS))
    plans.append(ninth)

    # A 20 ms integration keeps each window open past the halts, whatever the lock state
    commits = {plan.chan: [CommitPlan(200 + 8 * plan.chan, bank_of(plan, loop=loop_gains(plan.loop, "bpsk1", 20.0)),
                                      guarded=True, guard_len=GUARD_LEN)] for plan in plans[:GUARDS]}
    commits[ninth.chan] = [CommitPlan(STOP_BLOCK + 80, bank_of(ninth, spacing=12000), guarded=True, guard_len=4)]
    refused = [Refused(ninth.chan, CMD_GUARDED, 300)]
    stops = [Stop(plan.chan, STOP_BLOCK + 1) for plan in plans[:GUARDS]]
    scenario = Scenario(grid, plans, EPOCHS, commits, stops=stops, refused=refused)

    # Every halt must fall inside an open window
    words, truth = build(args.out, args.seed, scenario, runs=("with",))
    chain, _, _, _ = run_model(words, truth, scenario, True)
    for plan in plans[:GUARDS]:
        report = chain.runs[plan.chan].commits[0]
        if report.complete_block is None or report.complete_block >= STOP_BLOCK:
            raise SystemExit(f"channel {plan.chan}: guard window not open at the halt ({report})")


if __name__ == "__main__":
    main()
