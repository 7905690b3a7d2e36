#!/usr/bin/env python3
"""Width switches stamped for the same block as other channel requests on that band, about 4 ms into tracking
so that the C/N0 windows are part filled. Band 0 goes two-bit at block 320, where a loop bandwidth commit of
channel 1, a start of channel 3 and a software snapshot of channel 2 are stamped too. Band 1 goes two-bit at
block 324, where channel 9 is restored from its own one-bit snapshot of block 24. Both gain loops run.
Observable and snapshot records, stamps and gain words against the model."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, EpochGrid, Script, arguments, \
    plan_channel, truth_ram  # noqa: E402
from rcfg_scenario import CommitPlan, bank_of, loop_gains  # noqa: E402
from snap_scenario import SNAP_RING_BASE, SNAP_RING_SIZE, Requests, Restore, SnapshotChain, restore_at, \
    save_expected, snapshot_now  # noqa: E402
from two_bit_scenario import AUTO, GAIN_EXPECT, GAIN_MODEL, Band, Events, GainWrite, gain_events, gain_runs, \
    make_level_samples, milliseconds_to, power_up_entries, save_gain_expect, save_gain_model, two_bit_words, \
    widths_of  # noqa: E402
from lfg_model.rcfg import CMD_COMMIT  # noqa: E402
from lfg_model.ring import BLOCK_MASK  # noqa: E402

GAIN_BLOCK = 10
BAND0_SWITCH = 320
BAND1_SWITCH = 324
SOURCE_SNAP = 24
COMMITTED = 1
SNAPPED = 2
STARTED = 3
RESTORED = 9
EPOCHS = 8

# Order of the requests inside one block. The start goes ahead of the snapshot, which holds the sequencer until
# its block begins, and the restore goes last because it completes only after the channel has parked.
WIDTH_ORDER = 0
START_ORDER = 2
COMMIT_ORDER = 3
SNAPSHOT_ORDER = 4
RESTORE_ORDER = 5


def main():
    args = arguments()
    grid = EpochGrid(first=45000, period=40920)
    last_index = grid.first_index + EPOCHS - 1
    last_tick = grid.tick(last_index)
    signs, truth, levels, table = make_level_samples(args.out, args.seed, milliseconds_to(last_tick))
    bands = [Band(gain=[GainWrite(GAIN_BLOCK, AUTO)], widths=[(BAND0_SWITCH, 2)]),
             Band(gain=[GainWrite(GAIN_BLOCK, AUTO)], widths=[(BAND1_SWITCH, 2)])]
    runs = gain_runs(levels, table, bands)
    words = two_bit_words(runs)

    # Lock over two integrations and C/N0 over two, so the window restart shows within the span
    plans = [
        plan_channel(truth, "L1CA-A", chan=COMMITTED, engine=0, block=12),
        plan_channel(truth, "L1CA-B", chan=SNAPPED, engine=1, block=13, spacing=8192),
        plan_channel(truth, "L1CA-A", chan=STARTED, engine=1, block=BAND0_SWITCH, source_lead=7000),
        plan_channel(truth, "L5-0", chan=RESTORED, engine=0, block=16, component=1, spacing=32768),
        plan_channel(truth, "L5-1", chan=10, engine=1, block=17, component=0),
    ]
    plans = [replace(plan, loop=replace(plan.loop, lock_shift=1, cn0_window=1)) for plan in plans]
    committed = plans[0]
    narrow = bank_of(committed, loop=replace(loop_gains(committed.loop, "bpsk1", 1.0, pll_hz=5.0),
                                             lock_shift=1, cn0_window=1))
    committed.commits.append(CommitPlan(BAND0_SWITCH, narrow))

    requests = Requests()
    requests.add(RESTORED, (SOURCE_SNAP,))
    requests.add(SNAPPED, (BAND0_SWITCH,))
    restores = [Restore(RESTORED, BAND1_SWITCH, snapshot=(RESTORED, SOURCE_SNAP))]
    chain = SnapshotChain(words, truth_ram(truth), grid, plans, requests.model_requests() + restores)
    chain.widths = widths_of(bands)
    chain.run(min(len(words[0]) // 8 - 1, (last_tick >> 9) + 1))
    units = chain.epoch_units(last_index)
    save_expected(args.out, chain, units, requests)
    save_gain_expect(args.out / GAIN_EXPECT, power_up_entries(runs))
    save_gain_model(args.out / GAIN_MODEL, runs)

    script = Script()
    script.add("I")
    script.add("G", 2)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)

    events = Events()
    gain_events(events, bands)
    for plan in plans:
        def before(script, plan=plan):
            script.restore_slot(plan.image)

        def during(script, plan=plan):
            script.start(plan, chain.runs[plan.chan].next_epoch)
        events.add(plan.block, START_ORDER, before, during)

    def shadow(script):
        script.program_channel(replace(committed, loop=narrow.loop))

    def commit(script):
        script.add("CB", COMMITTED, CMD_COMMIT, BAND0_SWITCH & BLOCK_MASK, 0)
    events.add(BAND0_SWITCH, COMMIT_ORDER, shadow, commit)
    events.add(SOURCE_SNAP, SNAPSHOT_ORDER, lambda script: None,
               lambda script: snapshot_now(script, RESTORED, SOURCE_SNAP))
    events.add(BAND0_SWITCH, SNAPSHOT_ORDER, lambda script: None,
               lambda script: snapshot_now(script, SNAPPED, BAND0_SWITCH))
    events.add(BAND1_SWITCH, RESTORE_ORDER, lambda script: None,
               lambda script: restore_at(script, chain, RESTORED, BAND1_SWITCH,
                                         chain.images[(RESTORED, SOURCE_SNAP)]))
    events.emit(script)

    script.add("N", (last_tick - 512 * 12 + 8192) * CYCLES_PER_TICK)
    script.add("SW", 2, 40000)
    script.add("SK", 1, SNAPPED)
    script.add("SE", 0)
    script.save(args.out / "script.txt")

    for chan, run in sorted(chain.runs.items()):
        marks = [(obs["lock"] & 1, obs["slips"], obs["cn0"] / 256) for _, obs in sorted(run.observables.items())]
        print(f"model: channel {chan} lock " + "".join(str(mark[0]) for mark in marks)
              + f", slips {marks[-1][1]}, C/N0 " + " ".join(f"{mark[2]:.1f}" for mark in marks))
    hits = {name: count for name, count in chain.loop.hits.items() if "width" in name or "C/N0" in name}
    print(f"model: {hits}")
    if not hits.get("C/N0 step skipped after a width switch"):
        raise SystemExit("no integration is left out of a C/N0 window by a width switch in the model")
    if any(run.observables[last_index]["slips"] for run in chain.runs.values()):
        raise SystemExit("a channel slips in the model")
    print(f"scenario: {len(plans)} channels, epochs {grid.first_index} to {last_index}, last tick {last_tick}, "
          f"{sum(len(unit[2]) for unit in units)} beats expected")


if __name__ == "__main__":
    main()
