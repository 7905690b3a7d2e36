#!/usr/bin/env python3
"""Handover, pull-in and narrowing by guarded commits, on L1 or on an aided L5 pilot.

A 4 ms capture and a full search of an L1 C/A code over 2,046 half-chip phases and 21 bins, each cell 1 ms four
times. For L1 the best peak is handed over into a channel. For L5 a pilot window of 1,024 phases, aided from the
L1 result, follows, and its best peak is handed over instead. The channel then follows the pull-in rule of the
loop processor's specification. It pulls in on a 50 Hz second-order PLL with FLL assist, drops the FLL by a
guarded commit once the model shows phase lock, and after a further run of phase lock narrows to a 10 Hz
third-order PLL without FLL by a second guarded commit. The L5 pilot's period numbering follows its secondary
code from the handover on, so its narrowing commit also lengthens the integration to 4 ms. The L1 channel runs
bit sync, and a third guarded commit lengthens its integration to 20 ms once the model shows the bit phase.

Expected values: the reference search for each result record, the model for the handover snapshot record, every
observable record, each commit's target period and guard outcome. The scenario fails in the model, before any
simulation, unless every guard passes, the channel holds phase lock at every epoch from the narrowing guard's
decision on, no cycle slips, signal present is set in every record after each commit, and the run covers at
least NARROW_EPOCHS epochs after that decision and, on L1, TWENTY_MS_INTEGRATIONS integrations of 20 ms.

The test runs at full size. In the reduced build's 1 ms snapshot the reference search of the L5 pilot window
misses the truth, and the L1 scenario has not been tried at the reduced size under this rule."""

import argparse
import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (EpochGrid, MODE_NAMES, Script, codes, loop_config, make_samples, regs,  # noqa: E402
                          satellite, truth_ram)
from snap_scenario import Requests, run_model, save_expected, wait_all  # noqa: E402
from rcfg_scenario import READY_MARGIN, status_reads  # noqa: E402
from top_handover.prepare import (AID_CENTRE, AID_PHASE, CAPTURE_BLOCK, LOCK_OFF, LOCK_ON, SAMPLE_RATE,  # noqa: E402
                                  STEP, aided_window, capture, handover_steps, reference_search, rings_and_banks,
                                  search_steps)

from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.loop import (LOCK_BIT_PHASE, LOCK_PHASE, LOCK_SIGNAL, SOURCE_BIT_SYNC, SOURCE_SECONDARY,  # noqa: E402
                            gain_register)
from lfg_model.rcfg import CMD_GUARDED, GUARD_CFG, OUTCOME_PASSED, ChannelConfig, CommitPlan  # noqa: E402
from lfg_model.records import SNAP_HANDOVER  # noqa: E402
from lfg_model.ring import BLOCK_MASK, TICK_MASK  # noqa: E402
from lfg_model.snapshot import STATE_STARTING, handover_image  # noqa: E402
from lfg_model.top import ChannelPlan  # noqa: E402

NONCOHERENT = 4
SEARCH_LIMIT = 2_000_000

# Pull-in on a 50 Hz second-order PLL with a first-order FLL, which leaves R at the zero of the loop init
PULL_IN_PLL_HZ = 50.0
PULL_IN_FLL_HZ = 30.0
FIRST = dict(name="L1CA-A", component=0, chan=4, engine=0, block=470, bins=21, count=2046, code_nom=0x0666_6666,
             aid=(10894, 24), narrow_ms=1)
SECOND = dict(name="L5-1", component=1, chan=13, engine=1, block=520, bins=5, count=1024, code_nom=0x4000_0000,
              aid=(9118, 20), narrow_ms=4)
BIT_SYNC_THRESHOLD = 2
# Epochs of steady phase lock before the FLL is dropped and before the loop is narrowed
LOCKED_EPOCHS = 3
SETTLED_EPOCHS = 20
# Guard lengths in integrations, and what the run covers after the narrowing guard's decision
GUARD_LEN = 2
NARROW_GUARD_LEN = 4
NARROW_EPOCHS = 200
TWENTY_MS_INTEGRATIONS = 10
TAIL_EPOCHS = 2
MAX_EPOCHS = 460
# Blocks after the handover in which the script writes the shadow bank
SETTLE_BLOCKS = 4
BLOCKS_PER_MS = 80


def arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--band", choices=("l1", "l5"), default="l1",
                        help="hand over and narrow the L1 channel, or the L5 pilot after both searches")
    return parser.parse_args()


def second_order(loop, pll_hz, fll_hz):
    """Second-order PLL gains with a first-order FLL from the loop section's table (fll_hz 0 leaves it out)."""
    u = 2 ** 24 / SAMPLE_RATE
    w = pll_hz / 0.53
    return replace(loop, order=2, pll_k1=gain_register(1.414 * w * u), pll_k2=gain_register(w * w * 1e-3 * u),
                   pll_k3=(0, 0), fll_k1=gain_register(4 * fll_hz * u) if fll_hz else (0, 0), fll_k2=(0, 0))


def narrow_loop(wide, mode, component, periods_per_bit, integration_ms):
    """10 Hz third-order PLL without FLL, DLL and C/N0 settings for the integration, lock levels kept."""
    base = loop_config(mode, component, integration_ms, periods_per_bit)
    offset = int(round(-10 * np.log10(integration_ms * 1e-3) * 256))
    return replace(base, fll_k1=(0, 0), fll_k2=(0, 0), lock_on=wide.lock_on, lock_off=wide.lock_off,
                   bit_source=wide.bit_source, bs_threshold=wide.bs_threshold, cn0_offset=offset)


def plan_for(truth, side):
    """A channel on the pull-in loop with the handover test's lock levels, with bit sync on a data component and
    the secondary code on a pilot."""
    item = satellite(truth, side["name"])
    part = item["components"][side["component"]]
    config = codes.config_from_dict(part["code"])
    pilot = 0 if part["periods_per_bit"] else 1
    source = SOURCE_BIT_SYNC if part["periods_per_bit"] else SOURCE_SECONDARY
    loop = second_order(loop_config(item["mode"], pilot, 1.0, part["periods_per_bit"]), PULL_IN_PLL_HZ,
                        PULL_IN_FLL_HZ)
    loop = replace(loop, lock_on=LOCK_ON, lock_off=LOCK_OFF, bit_source=source, bs_threshold=BIT_SYNC_THRESHOLD)
    plan = ChannelPlan(chan=side["chan"], band=item["band"], engine=side["engine"], mode=MODE_NAMES[item["mode"]],
                       spacing=16384, code=config, loop=loop, image=None, block=side["block"])
    return plan, config, item, part


def lock_block(grid, run, first_index, count):
    """Epoch and block that end the first count epochs of phase lock from first_index on."""
    indices = sorted(index for index in run.observables if index >= first_index)
    for position in range(len(indices)):
        window = indices[position:position + count]
        if len(window) == count and all(run.observables[item]["lock"] & LOCK_PHASE for item in window):
            return window[-1], grid.tick(window[-1]) >> 9
    return None, None


def flags_by_epoch(run):
    return "".join(str(run.observables[index]["lock"] & 7) for index in sorted(run.observables))


def passed(run, count):
    """Decision block of each of the first count commits, which must all have passed."""
    blocks = []
    for report in run.commits[:count]:
        if report.outcome != OUTCOME_PASSED:
            sys.exit(f"scenario error: a guard ends with outcome {report.outcome} in the model, lock flags by epoch "
                     f"{flags_by_epoch(run)}")
        blocks.append(report.decide_block)
    return blocks


def signal_present_after_commits(grid, run, chan, last_index):
    """Stops the scenario unless signal present is set in every record from the first one after each commit's
    switch dump on. A commit made before the channel ever had signal present is checked from the record where
    it first sets."""
    indices = [index for index in sorted(run.observables) if index <= last_index]
    for position, report in enumerate(run.commits):
        after = [index for index in indices if grid.tick(index) >> 9 > report.switch_block]
        earlier = [index for index in indices if grid.tick(index) >> 9 <= report.switch_block]
        start = after[0] if after else None
        if not any(run.observables[index]["lock"] & LOCK_SIGNAL for index in earlier):
            start = next((index for index in after if run.observables[index]["lock"] & LOCK_SIGNAL), None)
            print(f"channel {chan}: no signal present before commit {position}, checked from epoch {start}, where "
                  f"it first sets")
        if start is None:
            sys.exit(f"scenario error: channel {chan} has no record with signal present after commit {position}")
        clear = [index for index in after if index >= start and not run.observables[index]["lock"] & LOCK_SIGNAL]
        print(f"channel {chan}: commit {position} switches in block {report.switch_block}, signal present checked "
              f"in epochs {start} to {after[-1]}, clear in {len(clear)}")
        if clear:
            sys.exit(f"scenario error: channel {chan} has signal present clear at epochs {clear} after commit "
                     f"{position} in the model")


def main():
    args = arguments()
    snap_tick = 512 * CAPTURE_BLOCK
    # One sample file for both bands' runs, since its noise depends on its length
    side = FIRST if args.band == "l1" else SECOND
    grid = EpochGrid(first=512 * side["block"] + 20_000, period=40920)
    last_tick = EpochGrid(first=512 * FIRST["block"] + 20_000, period=40920).tick(MAX_EPOCHS - 1)
    last_possible = grid.epochs_until(last_tick)[-1][0]
    words, truth = make_samples(args.out, args.seed, (last_tick + 4096) / 40920.0 + 0.1)
    ram = truth_ram(truth)

    # L1: full search
    first_plan, first_config, first_item, first_part = plan_for(truth, FIRST)
    first_chips = np.array(CodeGenerator(first_config, ram).primary_chips(), dtype=np.int64)
    cfg1 = dict(band=0, mode=0, bins=FIRST["bins"], count=FIRST["count"], first=0, coh=1, noncoh=NONCOHERENT,
                shift=0, centre=0, step=STEP, tag=0x4e00 + (args.seed & 0xFF))
    peaks1, _, record1 = reference_search(words[0], snap_tick, first_chips, cfg1, first_item, FIRST["component"],
                                          1023)
    searches = [(FIRST, cfg1, record1, 0, args.band == "l1")]
    plan, part, peak = first_plan, first_part, peaks1[0]

    # L5 pilot: window aided from the L1 best peak, placed off the truth by the handover test's offset
    if args.band == "l5":
        plan, second_config, second_item, part = plan_for(truth, SECOND)
        second_chips = np.array(CodeGenerator(second_config, ram).primary_chips(), dtype=np.int64)
        aid = aided_window(second_item, second_config, SECOND, peaks1[0], snap_tick)
        _, _, _, centre, first_phase = aid
        cfg2 = dict(band=1, mode=2, bins=SECOND["bins"], count=SECOND["count"], first=first_phase, coh=1,
                    noncoh=NONCOHERENT, shift=0, centre=centre, step=STEP, tag=cfg1["tag"] + 1, aid=aid)
        peaks2, _, record2 = reference_search(words[1], snap_tick, second_chips, cfg2, second_item,
                                              SECOND["component"], second_config.length)
        searches.append((SECOND, cfg2, record2, AID_CENTRE | AID_PHASE, True))
        peak = peaks2[0]
    plan.image = handover_image(snap_tick, peak["phase"], peak["word"], side["code_nom"], side["aid"])
    requests = Requests()
    requests.add(side["chan"], [side["block"]], source=SNAP_HANDOVER, state=STATE_STARTING)
    item = satellite(truth, side["name"])

    def bank(loop):
        return ChannelConfig(plan.engine, plan.mode, plan.spacing, plan.code, loop)

    def model(commits, last_index=last_possible):
        chain, units, span = run_model(words, truth, grid, [replace(plan, commits=commits)], requests, [], last_index)
        return chain, chain.runs[plan.chan], units, span

    def stamp_after_lock(run, after_block, count, what):
        index, block = lock_block(grid, run, grid.first_at_or_after(512 * after_block), count)
        if index is None:
            sys.exit(f"scenario error: channel {plan.chan} holds phase lock for {count} epochs nowhere after block "
                     f"{after_block} ({what}), lock flags by epoch {flags_by_epoch(run)}")
        return index, block

    # Pull-in, then the FLL dropped by a guarded commit once phase lock has held
    _, run, _, _ = model([])
    index, block = stamp_after_lock(run, side["block"], LOCKED_EPOCHS, "pull-in")
    settled = second_order(plan.loop, PULL_IN_PLL_HZ, 0)
    commits = [CommitPlan(max(block, side["block"] + SETTLE_BLOCKS) + 2, bank(settled), guarded=True,
                          guard_len=GUARD_LEN)]
    print(f"channel {plan.chan}: phase lock held from epoch {index - LOCKED_EPOCHS + 1} on the pull-in loop, FLL "
          f"dropped by a commit stamped for block {commits[0].block}")

    # Narrowing once phase lock has held on the PLL alone
    _, run, _, _ = model(commits)
    decided = passed(run, 1)[0]
    index, block = stamp_after_lock(run, decided, SETTLED_EPOCHS, "without FLL")
    narrow = narrow_loop(plan.loop, item["mode"], plan.loop.component, part["periods_per_bit"], side["narrow_ms"])
    commits.append(CommitPlan(max(block, decided + READY_MARGIN + 2) + 2, bank(narrow), guarded=True,
                              guard_len=NARROW_GUARD_LEN))
    print(f"channel {plan.chan}: phase lock held up to epoch {index} without FLL, narrowing commit stamped for block "
          f"{commits[1].block} at {side['narrow_ms']} ms")

    # L1: 20 ms integration once bit sync has the bit phase
    chain, run, _, _ = model(commits)
    narrowed = passed(run, 2)[1]
    last_index = grid.first_at_or_after(512 * (narrowed + 1)) + NARROW_EPOCHS
    if part["periods_per_bit"]:
        known = [index for index in sorted(run.observables)
                 if grid.tick(index) >> 9 > narrowed and run.observables[index]["lock"] & LOCK_BIT_PHASE]
        if not known:
            sys.exit(f"scenario error: channel {plan.chan} finds no bit phase after the narrowing, lock flags by epoch "
                     f"{flags_by_epoch(run)}")
        block = grid.tick(known[0]) >> 9
        long_loop = narrow_loop(plan.loop, item["mode"], plan.loop.component, part["periods_per_bit"], 20)
        commits.append(CommitPlan(max(block, narrowed + READY_MARGIN + 2) + 2, bank(long_loop), guarded=True,
                                  guard_len=GUARD_LEN))
        print(f"channel {plan.chan}: bit phase known at epoch {known[0]}, 20 ms commit stamped for block "
              f"{commits[2].block}")
        chain, run, _, _ = model(commits)
        passed(run, 3)
        switch = run.commits[2].switch_block
        integrations_end = grid.first_at_or_after(512 * (switch + TWENTY_MS_INTEGRATIONS * 20 * BLOCKS_PER_MS)) + 1
        last_index = max(last_index, integrations_end)
    last_index += TAIL_EPOCHS
    if last_index > last_possible:
        sys.exit(f"scenario error: epoch {last_index} lies beyond the sample file's {last_possible}")
    for report in run.commits:
        print(f"channel {plan.chan}: target period {report.target}, switch dump block {report.switch_block} sample "
              f"{report.switch_sample}, guard passed at period {report.decide_period} in block {report.decide_block}")

    # The model with every commit, to the end of the checked span
    chain, run, units, span_ticks = model(commits, last_index)
    save_expected(args.out, chain, units, requests)
    observables = run.observables
    first_checked = grid.first_at_or_after(512 * (narrowed + 1))
    unlocked = [index for index in range(first_checked, last_index + 1) if not observables[index]["lock"] & LOCK_PHASE]
    slips = sorted({record["slips"] for record in observables.values()})
    last_block = grid.tick(last_index) >> 9
    # The target period starts an integration of both lengths, so every twentieth period from it ends one
    long_ends = [period for block, _, period in run.dumps
                 if len(run.commits) > 2 and block <= last_block and period >= run.commits[2].target
                 and (period + 1 - run.commits[2].target) % 20 == 0]
    print(f"channel {plan.chan}: epochs {first_checked} to {last_index} after the narrowing guard, slip counts {slips}, "
          f"C/N0 {observables[last_index]['cn0'] / 256:.1f} dB-Hz at the last epoch")
    print(f"channel {plan.chan}: lock flags by epoch {flags_by_epoch(run)}")
    if unlocked:
        sys.exit(f"scenario error: channel {plan.chan} has no phase lock at epochs {unlocked} in the model")
    if slips != [0]:
        sys.exit(f"scenario error: channel {plan.chan} slips in the model")
    if last_index - first_checked < NARROW_EPOCHS:
        sys.exit(f"scenario error: only {last_index - first_checked} epochs after the narrowing guard")
    signal_present_after_commits(grid, run, plan.chan, last_index)
    if len(run.commits) > 2:
        integrations = len(long_ends)
        print(f"channel {plan.chan}: {integrations} integrations of 20 ms after the switch")
        if integrations < TWENTY_MS_INTEGRATIONS:
            sys.exit(f"scenario error: only {integrations} integrations of 20 ms")

    # Script: rings, grid, the channel's shadow bank with the pull-in loop, then the capture
    script = Script()
    rings_and_banks(script, grid, [plan])
    if args.band == "l5":
        for offset, value in first_config.registers():
            script.write(regs.channel(FIRST["chan"], offset), value)
    capture(script, snap_tick)

    # Each search, then the handover of its best peak, since a handover takes the last result. The L1 result
    # only aids the L5 search when the L5 pilot is handed over.
    for searched, cfg, record, aid_bits, handed_over in searches:
        script.note(f"search on band {cfg['band']}")
        search_steps(script, cfg, record, searched["chan"], SEARCH_LIMIT, aid_bits, cfg.get("aid"))
        if handed_over:
            handover_steps(script, searched, run.next_epoch)

    # The first bank goes into the shadow once the start has copied its active bank there. Each later bank waits
    # until the guard before it has passed and the active bank has been copied forward.
    for position, commit in enumerate(commits):
        if position:
            script.add("T", (512 * (run.commits[position - 1].decide_block + READY_MARGIN)) & TICK_MASK)
        script.program_channel(replace(plan, loop=commit.config.loop))
        script.write(regs.channel(plan.chan, GUARD_CFG), commit.guard_len)
        script.add("CB", plan.chan, CMD_GUARDED, commit.block & BLOCK_MASK, 0)

    wait_all(script, span_ticks)
    script.add("SW", 1, 100_000)
    script.add("SE", 0)
    status_reads(script, run, plan, True)
    script.save(args.out / "script.txt")
    print(f"scenario: handover at block {side['block']}, commits stamped for blocks "
          f"{[commit.block for commit in commits]}, epochs {grid.first_index} to {last_index}, last tick "
          f"{grid.tick(last_index)}")


if __name__ == "__main__":
    main()
