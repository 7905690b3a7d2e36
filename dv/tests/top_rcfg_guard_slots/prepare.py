#!/usr/bin/env python3
"""Eight guard windows open at once: a ninth guarded commit is refused, eight halts inside the windows abort
them and free every slot, and a guarded commit after that is accepted."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (CMD_GUARDED, LOCK_MILLISECONDS, Chain, CommitPlan, Refused, Scenario, Stop,  # noqa
                           bank_of, build, fast_lock, locked_restore, loop_gains, truth_ram)
from lfg_model.rcfg import OUTCOME_ABORTED, OUTCOME_PASSED  # noqa: E402

EPOCHS = 13
GUARDS = 8
STOP_BLOCK = 520
GUARD_LEN = 255
LOCKED_BLOCK = 40


def guarded_commits(plans):
    """A 20 ms integration keeps each window open past the halts, whatever the lock state."""
    return {plan.chan: [CommitPlan(200 + 8 * plan.chan, bank_of(plan, loop=loop_gains(plan.loop, "bpsk1", 20.0)),
                                   guarded=True, guard_len=GUARD_LEN)] for plan in plans}


def on_p0(words, truth, grid, plans):
    """Each channel with a bit start on the p0 of its guarded commit, which makes p0 the target period, so the
    window opens one or two periods after the stamp."""
    commits = guarded_commits(plans)
    probe = [replace(plan, commits=commits[plan.chan]) for plan in plans]
    runs = Chain(words, truth_ram(truth), grid, probe).run(200 + 8 * len(plans) + 2)
    return [replace(plan, loop=replace(plan.loop, bit_start=runs[plan.chan].commits[0].p0 % 20)) for plan in plans]


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS)
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, ("L1CA-A", "L1CA-B")[chan % 2], chan=chan, engine=chan % 2, block=8 + chan)
             for chan in range(GUARDS)]
    plans = on_p0(words, truth, grid, plans)
    ninth = fast_lock(plan_channel(truth, "L1CA-A", chan=GUARDS, engine=0, block=8 + GUARDS))
    plans.append(ninth)

    commits = guarded_commits(plans[:GUARDS])
    commits[ninth.chan] = [CommitPlan(STOP_BLOCK + 80, bank_of(ninth, spacing=12000), guarded=True, guard_len=4)]
    refused = [Refused(ninth.chan, CMD_GUARDED, 300)]
    stops = [Stop(plan.chan, STOP_BLOCK + 1) for plan in plans[:GUARDS]]

    # The ninth channel goes into phase lock by a restore before the first epoch, in place of a pull-in
    restores = [locked_restore(words, truth, grid, ninth, "L1CA-A", LOCKED_BLOCK)]
    scenario = Scenario(grid, plans, EPOCHS, commits, stops=stops, refused=refused, restores=restores,
                        milliseconds=LOCK_MILLISECONDS)

    # Every halt must fall inside an open window, and the commit after them must pass
    def windows_open(run, chain):
        for plan in plans[:GUARDS]:
            report = chain.runs[plan.chan].commits[0]
            if (report.target != report.p0 or report.complete_block is None or report.complete_block >= STOP_BLOCK
                    or report.outcome != OUTCOME_ABORTED):
                raise SystemExit(f"channel {plan.chan}: guard window not open at the halt ({report})")
        outcome = chain.runs[ninth.chan].commits[0].outcome
        if outcome != OUTCOME_PASSED:
            raise SystemExit(f"scenario error: the guarded commit after the halts ends with outcome {outcome}")

    build(args.out, args.seed, scenario, runs=("with",), check=windows_open)


if __name__ == "__main__":
    main()
