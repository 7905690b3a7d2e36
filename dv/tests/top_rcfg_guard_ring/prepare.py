#!/usr/bin/env python3
"""A guarded commit with GUARD_CFG bit 8 set: its guard snapshot also goes to the snapshot ring, and the record is
checked against the model's guard image, with the header of a guard snapshot."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, arguments, make_samples, plan_channel  # noqa: E402
from rcfg_scenario import (LOCK_MILLISECONDS, CommitPlan, Scenario, bank_of, build, fast_lock,  # noqa: E402
                           locked_restore)
from snap_scenario import SNAP_RING_BASE, SNAP_RING_SIZE  # noqa: E402

from lfg_model.records import SNAP_GUARD  # noqa: E402
from lfg_model.snapshot import Image, pack_loop, snapshot_record  # noqa: E402
from lfg_model.top import ACTIVE_AFTER_START  # noqa: E402

EPOCHS = 11
CHAN = 5
LOCKED_BLOCK = 40
SNAP_WAIT_CYCLES = 40000


def main():
    args = arguments()
    words, truth = make_samples(args.out / "with", args.seed, LOCK_MILLISECONDS)
    grid = EpochGrid(first=45000, period=40920)
    plans = [fast_lock(plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=8)),
             plan_channel(truth, "L1CA-B", chan=10, engine=1, block=9)]

    # The guarded channel goes into phase lock by a restore before the first epoch, in place of a pull-in
    restores = [locked_restore(words, truth, grid, plans[0], "L1CA-A", LOCKED_BLOCK)]
    commits = {CHAN: [CommitPlan(300, bank_of(plans[0], spacing=12000), guarded=True, guard_len=4,
                                 guard_to_ring=True)]}
    scenario = Scenario(grid, plans, EPOCHS, commits, restores=restores, milliseconds=LOCK_MILLISECONDS)
    chains = {}
    build(args.out, args.seed, scenario, runs=("with",), check=chains.__setitem__)

    # The first guarded commit of the channel takes slot 0, and the context is read with the commit pending and
    # the guard window open, in the bank that the start made active and the restore kept
    report = chains["with"].runs[CHAN].commits[0]
    image = Image(report.image, pack_loop(report.loop_image))
    beats = snapshot_record(CHAN, SNAP_GUARD, report.stamp, image, bank=ACTIVE_AFTER_START, pending=1,
                            guard_open=1, guard_slot=0)
    folder = args.out / "with"
    (folder / "snap_expect.txt").write_text("Q 1 1\n" + "".join(f"{beat:032x}\n" for beat in beats))

    # Snapshot ring set up with the observable ring, and the record checked at the end
    lines = (folder / "script.txt").read_text().splitlines()
    ring = next(index for index, line in enumerate(lines) if line.startswith("O "))
    lines.insert(ring + 1, f"SO {SNAP_RING_BASE:x} {SNAP_RING_SIZE:x}")
    lines += [f"SW 1 {SNAP_WAIT_CYCLES:x}", "SE 0"]
    (folder / "script.txt").write_text("\n".join(lines) + "\n")
    print(f"guard snapshot of channel {CHAN} for block {report.stamp} expected on the snapshot ring")


if __name__ == "__main__":
    main()
