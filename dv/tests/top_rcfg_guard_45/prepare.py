#!/usr/bin/env python3
"""A guarded commit that narrows the PLL of a 45 dB-Hz channel at 1 ms on one-bit samples, from 10 Hz with FLL
assist to 5 Hz without, at the reset lock levels and smoothing. The guard watches 20 integrations and must pass,
and the channel's records must show phase lock held with no slip from the restore to the end."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import CommitPlan, Scenario, bank_of, build, locked_restore, loop_gains  # noqa: E402
from lfg_model.loop import LOCK_PHASE, LoopConfig  # noqa: E402
from lfg_model.rcfg import OUTCOME_PASSED  # noqa: E402
from lfg_model.snapshot import unpack_loop  # noqa: E402

CN0 = {"L1CA-B": 45.0}
EPOCHS = 30
CHAN = 5
LOCKED_BLOCK = 40
COMMIT_BLOCK = 300
GUARD_LENGTH = 20
# At the reset smoothing the indicator needs about 25 integrations after the pull-in to reach the lock-on level,
# so the guard image is taken from the model's run at 40 ms
LOCK_BLOCK = 3200
LOCK_MILLISECONDS = 512 * (LOCK_BLOCK + 8) / 40920.0


def check(run, chain):
    outcomes = [report.outcome for report in chain.runs[CHAN].commits]
    if outcomes != [OUTCOME_PASSED]:
        raise SystemExit(f"scenario error: the guarded commit ends with outcomes {outcomes} in the model, not a pass")
    marks = [(epoch, obs["lock"] & LOCK_PHASE, obs["slips"])
             for epoch, obs in sorted(chain.runs[CHAN].observables.items())]
    print(f"model: channel {CHAN} lock " + "".join(str(mark[1]) for mark in marks) + f", slips {marks[-1][2]}")
    if len(marks) < EPOCHS or any(not mark[1] or mark[2] != marks[0][2] for mark in marks):
        raise SystemExit(f"scenario error: channel {CHAN} does not hold phase lock in every record: {marks}")


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS, CN0)
    grid = EpochGrid(first=45000, period=40920)
    plans = [plan_channel(truth, "L1CA-B", chan=CHAN, engine=0, block=8),
             plan_channel(truth, "L1CA-A", chan=10, engine=1, block=9)]
    guarded = plans[0]
    reset = LoopConfig()
    if (guarded.loop.lock_shift, guarded.loop.lock_on, guarded.loop.lock_off) != \
            (reset.lock_shift, reset.lock_on, reset.lock_off):
        raise SystemExit("scenario error: the guarded channel is not at the reset lock levels")

    restores = [locked_restore(words, truth, grid, guarded, "L1CA-B", LOCKED_BLOCK, lock_block=LOCK_BLOCK)]
    if not unpack_loop(restores[0].image.loop).phase_lock:
        raise SystemExit(f"scenario error: the model's run is not in phase lock at block {LOCK_BLOCK}")
    narrow = replace(loop_gains(guarded.loop, "bpsk1", 1.0, pll_hz=5.0), fll_k1=(0, 0), fll_k2=(0, 0))
    commits = {CHAN: [CommitPlan(COMMIT_BLOCK, bank_of(guarded, loop=narrow), guarded=True,
                                 guard_len=GUARD_LENGTH)]}
    scenario = Scenario(grid, plans, EPOCHS, commits, restores=restores, milliseconds=LOCK_MILLISECONDS, cn0=CN0)
    build(args.out, args.seed, scenario, runs=("with",), check=check)


if __name__ == "__main__":
    main()
