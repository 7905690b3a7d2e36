#!/usr/bin/env python3
"""Restores while an engine change migrates a channel. Software commits the change, a restore of that channel
asked while the commit is pending is refused (cause 1), a restore of a channel on the new engine is taken
before the switch, and once the commit has completed the refused restore is asked again and acts at its own
B_eff on the new engine. Records of both channels against the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, Script, arguments, make_samples, milliseconds_for, plan_channel, regs  # noqa: E402
from snap_scenario import (OBS_RING_BASE, SNAP_RING_BASE, SNAP_RING_SIZE, Requests, Restore,  # noqa: E402
                           restore_at, run_model, save_expected, snapshot_now, wait_all, write_image)

from lfg_model.rcfg import ChannelConfig, CommitPlan  # noqa: E402

CHANNEL = 13
BYSTANDER = 14
SNAP_BLOCK = 300
COMMIT_BLOCK = 600
RESTORE_BLOCK = 900
BYSTANDER_SNAP_BLOCK = 400
BYSTANDER_RESTORE_BLOCK = 625
CMD_COMMIT = 1 << 1
COMMIT_DONE = 1 << 11
TARGET = 0xEC
CAUSE_REFUSED = 1
NEW_ENGINE = 1
COMMITTED_BANK = 0


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(grid, args.epochs))
    plans = [
        plan_channel(truth, "L1CA-A", chan=CHANNEL, engine=0, block=8),
        plan_channel(truth, "L1CA-B", chan=BYSTANDER, engine=1, block=10),
    ]
    if grid.tick(grid.first_index + args.epochs - 1) < 512 * (RESTORE_BLOCK + 400):
        sys.exit("scenario error: too few epochs after the restore")

    source = plans[0]
    source.commits = [CommitPlan(COMMIT_BLOCK, ChannelConfig(NEW_ENGINE, source.mode, source.spacing, source.code,
                                                             source.loop))]
    requests = Requests()
    requests.add(CHANNEL, (SNAP_BLOCK, SNAP_BLOCK + 1))
    requests.add(BYSTANDER, (BYSTANDER_SNAP_BLOCK, BYSTANDER_SNAP_BLOCK + 1))
    requests.add(CHANNEL, (RESTORE_BLOCK + 2, RESTORE_BLOCK + 3), bank=COMMITTED_BANK)
    changes = [Restore(CHANNEL, RESTORE_BLOCK, snapshot=(CHANNEL, SNAP_BLOCK)),
               Restore(BYSTANDER, BYSTANDER_RESTORE_BLOCK, snapshot=(BYSTANDER, BYSTANDER_SNAP_BLOCK))]
    last_index = grid.first_index + args.epochs - 1
    chain, units, span = run_model(words, truth, grid, plans, requests, changes, last_index)
    save_expected(args.out, chain, units, requests)
    report = chain.runs[CHANNEL].commits[0]
    switch = report.target
    if report.complete_block is None or report.complete_block >= RESTORE_BLOCK - 2:
        sys.exit("scenario error: the commit must complete well before the restore")
    if report.switch_block is None or report.switch_block <= BYSTANDER_RESTORE_BLOCK:
        sys.exit("scenario error: the bystander's restore must act while the commit is pending")

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, 0x1_0000)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)
    for plan in sorted(plans, key=lambda item: item.block):
        script.restore_slot(plan.image)
        script.start(plan, chain.runs[plan.chan].next_epoch)
    snapshot_now(script, CHANNEL, SNAP_BLOCK)
    snapshot_now(script, BYSTANDER, BYSTANDER_SNAP_BLOCK)
    script.add("SW", 2, 20000)

    script.note(f"engine change of channel {CHANNEL} stamped for block {COMMIT_BLOCK}, target period {switch}")
    script.write(regs.channel(CHANNEL, regs.CFG), regs.sched_cfg(source.band, NEW_ENGINE, source.mode))
    script.add("B", COMMIT_BLOCK - 1, 1, 5)
    script.write(regs.channel(CHANNEL, regs.CMD), CMD_COMMIT)
    script.read(regs.channel(CHANNEL, regs.STAMP_LO), COMMIT_BLOCK)
    write_image(script, chain.images[(CHANNEL, SNAP_BLOCK)])
    script.note("restore while the commit is pending")
    script.add("SR", CHANNEL, 1, CAUSE_REFUSED)
    script.note(f"restore of channel {BYSTANDER} on the new engine at block {BYSTANDER_RESTORE_BLOCK}")
    restore_at(script, chain, BYSTANDER, BYSTANDER_RESTORE_BLOCK, chain.images[(BYSTANDER, BYSTANDER_SNAP_BLOCK)])
    script.read(regs.channel(CHANNEL, regs.STATUS), 1 << 5, 1 << 5)
    script.add("J", regs.channel(CHANNEL, regs.STATUS), COMMIT_DONE, COMMIT_DONE, 1_500_000)
    script.read(regs.channel(CHANNEL, regs.STATUS), 2 | (NEW_ENGINE << 4), 0x3F)
    script.read(regs.channel(CHANNEL, TARGET), switch)

    script.note(f"restore on the new engine at block {RESTORE_BLOCK}")
    restore_at(script, chain, CHANNEL, RESTORE_BLOCK, chain.images[(CHANNEL, SNAP_BLOCK)])
    snapshot_now(script, CHANNEL, RESTORE_BLOCK + 2)
    script.add("SW", 3, 40000)
    wait_all(script, span)
    script.add("SE", 0)
    script.read(regs.channel(CHANNEL, regs.STATUS), 2 | (NEW_ENGINE << 4), 0x073F)
    script.save(args.out / "script.txt")
    print(f"scenario: commit at block {COMMIT_BLOCK}, target period {switch}, switch dump in block "
          f"{report.switch_block}, complete in block {report.complete_block}, restores at blocks "
          f"{BYSTANDER_RESTORE_BLOCK} and {RESTORE_BLOCK}")


if __name__ == "__main__":
    main()
