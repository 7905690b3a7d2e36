#!/usr/bin/env python3
"""A tracking channel's snapshot, restored 10 ms later into the same channel and then into another channel that
tracks the same satellite on the other engine. Observable and snapshot records against the model, and the
accumulator invariant at every latch of the model's run. The model's records must show the L5 pilot beside them in
phase lock from some epoch to the last with no slip."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, Script, arguments, channel_numbers, check_pilot_lock, lock_smoothing,  # noqa: E402
                          make_samples, milliseconds_for, plan_channel)
from snap_scenario import (OBS_RING_BASE, SNAP_RING_BASE, SNAP_RING_SIZE, Requests, Restore,  # noqa: E402
                           restore_at, run_model, save_expected, snapshot_now, wait_all)

SOURCE = 5
OTHER = 9

# Release 1.0 ran the scenario at full size, with the third channel higher and the snapshot and restores later
FIRST_RELEASE_CHANNELS = {12: 40}
FIRST_RELEASE_DELAY = 400
# Pilot lock smoothed over two integrations, so it shows within the span
LOCK_SHIFT = 1


def main():
    args = arguments(first_release=True)
    chan = channel_numbers(args, FIRST_RELEASE_CHANNELS)
    pilot = chan(12)
    delay = FIRST_RELEASE_DELAY if args.first_release else 0
    snap_block = 400 + delay
    restore_block = 1200 + delay
    other_block = 1300 + delay
    grid = EpochGrid(first=45000, period=40920)
    words, truth = make_samples(args.out, args.seed, milliseconds_for(grid, args.epochs))
    plans = [
        plan_channel(truth, "L1CA-A", chan=SOURCE, engine=0, block=8),
        plan_channel(truth, "L1CA-A", chan=OTHER, engine=1, block=16, source_lead=7000),
        lock_smoothing(plan_channel(truth, "L5-0", chan=pilot, engine=1, block=12, component=1), LOCK_SHIFT),
    ]
    if grid.tick(grid.first_index + args.epochs - 1) < 512 * (other_block + 600):
        sys.exit("scenario error: too few epochs after the restores")

    # Snapshots: the source before the restores, each restored channel just after its restore, and the source
    # again later. Each is stamped for the block planned, or the next one if the sequencer is slow to take it.
    requests = Requests()
    planned = [(SOURCE, snap_block), (SOURCE, restore_block + 2), (OTHER, other_block + 2),
               (SOURCE, other_block + 300)]
    for chan, block in planned:
        requests.add(chan, (block, block + 1))
    restores = [Restore(SOURCE, restore_block, snapshot=(SOURCE, snap_block)),
                Restore(OTHER, other_block, snapshot=(SOURCE, snap_block))]
    last_index = grid.first_index + args.epochs - 1
    chain, units, span = run_model(words, truth, grid, plans, requests, restores, last_index)
    save_expected(args.out, chain, units, requests)
    check_pilot_lock(chain, grid, [pilot])
    image = chain.images[(SOURCE, snap_block)]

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

    script.note(f"snapshot of channel {SOURCE} at block {snap_block}")
    snapshot_now(script, SOURCE, snap_block)
    script.add("SW", 1, 20000)
    script.add("SK", 0, SOURCE)
    script.note(f"restore of channel {SOURCE} at block {restore_block}")
    restore_at(script, chain, SOURCE, restore_block, image)
    snapshot_now(script, SOURCE, restore_block + 2)
    script.note(f"restore of channel {OTHER} at block {other_block} from the same image")
    restore_at(script, chain, OTHER, other_block, image)
    snapshot_now(script, OTHER, other_block + 2)
    snapshot_now(script, SOURCE, other_block + 300)
    script.add("SW", len(planned), 40000)
    for index, (chan, _) in enumerate(planned[1:], 1):
        if chan == OTHER:
            script.add("SK", index, chan)
    wait_all(script, span)
    script.add("SE", 0)
    script.save(args.out / "script.txt")
    print(f"scenario: {len(plans)} channels, epochs {grid.first_index} to {last_index}, "
          f"{len(planned)} snapshots, restores at blocks {restore_block} and {other_block}")


if __name__ == "__main__":
    main()
