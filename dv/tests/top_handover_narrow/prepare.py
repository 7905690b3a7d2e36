#!/usr/bin/env python3
"""Handover, pull-in and narrowing by a guarded commit, on L1 or on an aided L5 pilot.

A 4 ms capture and a full search of an L1 C/A code over 2,046 half-chip phases and 21 bins, each cell 1 ms four
times. For L1 the best peak is handed over into a channel. For L5 a pilot window of 1,024 phases, aided from the
L1 result, follows, and its best peak is handed over instead. The channel starts on a wide 50 Hz third-order PLL
with FLL assist, and once the model shows phase lock a guarded commit moves it to a 10 Hz third-order PLL without
FLL. The L5 pilot's period numbering follows its secondary code from the handover on, so its commit also
lengthens the integration. The L1 channel runs bit sync during pull-in, and its commit lengthens the integration
only when the model has found the bit phase by then.

Expected values: the reference search for each result record, the model for the handover snapshot record, every
observable record, the commit's target period and the guard's outcome. The scenario fails in the model, before any
simulation, unless the guard passes, the channel holds phase lock at the last epoch and no cycle slips. The last
epoch is two after the guard's decision.

The test runs at full size. In the reduced build's 1 ms snapshot the reference search of the L5 pilot window
misses the truth, and the L1 channel handed over from the 1 ms result reached no phase lock in 80 epochs of the
model."""

import argparse
import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import EpochGrid, Script, loop_config, make_samples, regs, satellite, truth_ram  # noqa: E402
from snap_scenario import Requests, run_model, save_expected, wait_all  # noqa: E402
from rcfg_scenario import status_reads  # noqa: E402
from top_handover.prepare import (AID_CENTRE, AID_PHASE, CAPTURE_BLOCK, STEP, aided_window, capture,  # noqa: E402
                                  handover_steps, reference_search, rings_and_banks, search_steps)
from top_handover.prepare import plan_for as pull_in_plan  # noqa: E402

from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.loop import LOCK_BIT_PHASE, LOCK_PHASE, SOURCE_BIT_SYNC, SOURCE_SECONDARY  # noqa: E402
from lfg_model.rcfg import CMD_GUARDED, GUARD_CFG, OUTCOME_PASSED, ChannelConfig, CommitPlan  # noqa: E402
from lfg_model.records import SNAP_HANDOVER  # noqa: E402
from lfg_model.ring import BLOCK_MASK  # noqa: E402
from lfg_model.snapshot import STATE_STARTING, handover_image  # noqa: E402

NONCOHERENT = 4
SEARCH_LIMIT = 2_000_000

# Both channels pull in on a wide loop from a 500 Hz bin, a 50 Hz third-order PLL with FLL assist, as the
# handover test starts its L1 channel
WIDE = dict(pll_hz=50.0, fll_hz=60.0, fll_rate_hz=20.0)
FIRST = dict(name="L1CA-A", component=0, chan=4, engine=0, block=470, bins=21, count=2046, code_nom=0x0666_6666,
             aid=(10894, 24), narrow_ms=10, guard_len=4, **WIDE)
SECOND = dict(name="L5-1", component=1, chan=13, engine=1, block=520, bins=5, count=1024, code_nom=0x4000_0000,
              aid=(9118, 20), narrow_ms=4, guard_len=2, **WIDE)
BIT_SYNC_THRESHOLD = 2
# Epochs of steady phase lock in the model before a commit is stamped, and epochs kept after the last guard
LOCKED_EPOCHS = 3
TAIL_EPOCHS = 2
MAX_EPOCHS = 100
# Blocks after the last handover in which the script writes both shadow banks
SETTLE_BLOCKS = 4


def arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--band", choices=("l1", "l5"), default="l1",
                        help="hand over and narrow the L1 channel, or the L5 pilot after both searches")
    return parser.parse_args()


def narrow_loop(wide, mode, component, periods_per_bit, integration_ms):
    """10 Hz third-order PLL without FLL, DLL and C/N0 settings for the integration, lock levels kept."""
    base = loop_config(mode, component, integration_ms, periods_per_bit)
    offset = int(round(-10 * np.log10(integration_ms * 1e-3) * 256))
    return replace(base, fll_k1=(0, 0), fll_k2=(0, 0), lock_on=wide.lock_on, lock_off=wide.lock_off,
                   bit_source=wide.bit_source, bs_threshold=wide.bs_threshold, cn0_offset=offset)


def plan_for(truth, side, image):
    """The handover test's pull-in plan, with bit sync on a data component and the secondary code on a pilot."""
    plan, config = pull_in_plan(truth, side, image)
    item = satellite(truth, side["name"])
    part = item["components"][side["component"]]
    source = SOURCE_BIT_SYNC if part["periods_per_bit"] else SOURCE_SECONDARY
    plan.loop = replace(plan.loop, bit_source=source, bs_threshold=BIT_SYNC_THRESHOLD)
    return plan, config, item, part


def lock_block(grid, run, first_index):
    """Epoch and block that end the first LOCKED_EPOCHS epochs of phase lock in a run without commits."""
    indices = sorted(index for index in run.observables if index >= first_index)
    for position in range(len(indices)):
        window = indices[position:position + LOCKED_EPOCHS]
        if len(window) == LOCKED_EPOCHS and all(run.observables[item]["lock"] & LOCK_PHASE for item in window):
            return window[-1], grid.tick(window[-1]) >> 9
    return None, None


def main():
    args = arguments()
    snap_tick = 512 * CAPTURE_BLOCK
    # One sample file for both bands' runs, since its noise depends on its length
    handed = FIRST if args.band == "l1" else SECOND
    grid = EpochGrid(first=512 * handed["block"] + 20_000, period=40920)
    last_tick = EpochGrid(first=512 * FIRST["block"] + 20_000, period=40920).tick(MAX_EPOCHS - 1)
    last_possible = grid.epochs_until(last_tick)[-1][0]
    words, truth = make_samples(args.out, args.seed, (last_tick + 4096) / 40920.0 + 0.1)
    ram = truth_ram(truth)

    # L1: full search
    first_plan, first_config, first_item, first_part = plan_for(truth, FIRST, None)
    first_chips = np.array(CodeGenerator(first_config, ram).primary_chips(), dtype=np.int64)
    cfg1 = dict(band=0, mode=0, bins=FIRST["bins"], count=FIRST["count"], first=0, coh=1, noncoh=NONCOHERENT,
                shift=0, centre=0, step=STEP, tag=0x4e00 + (args.seed & 0xFF))
    peaks1, _, record1 = reference_search(words[0], snap_tick, first_chips, cfg1, first_item, FIRST["component"],
                                          1023)
    searches = [(FIRST, cfg1, record1, 0, args.band == "l1")]
    sides = [(FIRST, first_plan, peaks1[0], first_part)] if args.band == "l1" else []

    # L5 pilot: window aided from the L1 best peak, placed off the truth by the handover test's offset
    if args.band == "l5":
        second_plan, second_config, second_item, second_part = plan_for(truth, SECOND, None)
        second_chips = np.array(CodeGenerator(second_config, ram).primary_chips(), dtype=np.int64)
        aid = aided_window(second_item, second_config, SECOND, peaks1[0], snap_tick)
        _, _, _, centre, first_phase = aid
        cfg2 = dict(band=1, mode=2, bins=SECOND["bins"], count=SECOND["count"], first=first_phase, coh=1,
                    noncoh=NONCOHERENT, shift=0, centre=centre, step=STEP, tag=cfg1["tag"] + 1, aid=aid)
        peaks2, _, record2 = reference_search(words[1], snap_tick, second_chips, cfg2, second_item,
                                              SECOND["component"], second_config.length)
        searches.append((SECOND, cfg2, record2, AID_CENTRE | AID_PHASE, True))
        sides.append((SECOND, second_plan, peaks2[0], second_part))

    # Handover images, then the model without commits to find phase lock and the bit phase
    for side, plan, peak, _ in sides:
        plan.image = handover_image(snap_tick, peak["phase"], peak["word"], side["code_nom"], side["aid"])
    plans = [plan for _, plan, _, _ in sides]
    requests = Requests()
    for side, _, _, _ in sides:
        requests.add(side["chan"], [side["block"]], source=SNAP_HANDOVER, state=STATE_STARTING)
    chain, _, _ = run_model(words, truth, grid, plans, requests, [], last_possible)

    commits = []
    last_handover = max(side["block"] for side, _, _, _ in sides)
    for side, plan, _, part in sides:
        run = chain.runs[plan.chan]
        lock_index, block = lock_block(grid, run, grid.first_at_or_after(512 * plan.block))
        if lock_index is None:
            flags = "".join(str(run.observables[index]["lock"] & 7) for index in sorted(run.observables))
            sys.exit(f"scenario error: channel {plan.chan} reaches no steady phase lock in {MAX_EPOCHS} epochs, "
                     f"lock flags by epoch {flags}")
        stamp = max(block, last_handover + SETTLE_BLOCKS) + 2
        known = bool(run.observables[lock_index]["lock"] & LOCK_BIT_PHASE)
        integration_ms = side["narrow_ms"] if known else 1
        item = satellite(truth, side["name"])
        loop = narrow_loop(plan.loop, item["mode"], plan.loop.component, part["periods_per_bit"], integration_ms)
        bank = ChannelConfig(plan.engine, plan.mode, plan.spacing, plan.code, loop)
        commits.append(CommitPlan(stamp, bank, guarded=True, guard_len=side["guard_len"]))
        print(f"channel {plan.chan}: phase lock held from epoch {lock_index - LOCKED_EPOCHS + 1}, bit phase "
              f"{'known' if known else 'not known'} there, commit stamped for block {stamp} to a 10 Hz PLL without "
              f"FLL at {integration_ms} ms")

    # The model with the guarded commits, run to a few epochs past the last guard decision
    plans = [replace(plan, commits=[commit]) for plan, commit in zip(plans, commits)]
    chain, _, _ = run_model(words, truth, grid, plans, requests, [], last_possible)
    decide = []
    for plan in plans:
        report = chain.runs[plan.chan].commits[0]
        if report.outcome != OUTCOME_PASSED:
            sys.exit(f"scenario error: channel {plan.chan} guard ends with outcome {report.outcome} in the model")
        decide.append(report.decide_block)
        print(f"channel {plan.chan}: target period {report.target}, switch dump block {report.switch_block} sample "
              f"{report.switch_sample}, guard passed at period {report.decide_period} in block {report.decide_block}")
    last_index = grid.first_at_or_after(512 * (max(decide) + 1)) + TAIL_EPOCHS
    chain, units, span_ticks = run_model(words, truth, grid, plans, requests, [], last_index)
    save_expected(args.out, chain, units, requests)
    for plan in plans:
        observables = chain.runs[plan.chan].observables
        final = observables[last_index]
        slips = {record["slips"] for record in observables.values()}
        print(f"channel {plan.chan}: lock flags {final['lock']:#x} at epoch {last_index}, slip counts "
              f"{sorted(slips)}, C/N0 {final['cn0'] / 256:.1f} dB-Hz")
        flags = "".join(str(observables[index]["lock"] & 7) for index in sorted(observables))
        print(f"channel {plan.chan}: lock flags by epoch {flags}")
        if final["lock"] & 3 != 3:
            sys.exit(f"scenario error: channel {plan.chan} has no phase lock at the last epoch in the model")
        if slips != {0}:
            sys.exit(f"scenario error: channel {plan.chan} slips in the model")

    # Script: rings, grid, the channels' shadow banks with the wide loops, then the capture
    script = Script()
    rings_and_banks(script, grid, plans)
    if args.band == "l5":
        for offset, value in first_config.registers():
            script.write(regs.channel(FIRST["chan"], offset), value)
    capture(script, snap_tick)

    # Each search, then the handover of its best peak, since a handover takes the last result. The L1 result
    # only aids the L5 search when the L5 pilot is handed over.
    for side, cfg, record, aid_bits, handed_over in searches:
        script.note(f"search on band {cfg['band']}")
        search_steps(script, cfg, record, side["chan"], SEARCH_LIMIT, aid_bits, cfg.get("aid"))
        if handed_over:
            handover_steps(script, side, chain.runs[side["chan"]].next_epoch)

    # The narrow banks go into the shadows once every start has copied its active bank there, and each guarded
    # commit is written early in the block before its stamp
    for plan, commit in zip(plans, commits):
        script.program_channel(replace(plan, loop=commit.config.loop))
        script.write(regs.channel(plan.chan, GUARD_CFG), commit.guard_len)
    for plan, commit in sorted(zip(plans, commits), key=lambda pair: pair[1].block):
        script.add("CB", plan.chan, CMD_GUARDED, commit.block & BLOCK_MASK, 0)

    wait_all(script, span_ticks)
    script.add("SW", len(plans), 100_000)
    script.add("SE", 0)
    for plan in plans:
        status_reads(script, chain.runs[plan.chan], plan, True)
    script.save(args.out / "script.txt")
    print(f"scenario: handovers at blocks {[side['block'] for side, _, _, _ in sides]}, commits stamped for blocks "
          f"{[commit.block for commit in commits]}, epochs {grid.first_index} to {last_index}, last tick "
          f"{grid.tick(last_index)}")


if __name__ == "__main__":
    main()
