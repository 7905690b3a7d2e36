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

from top_scenario import (REPO, EpochGrid, MODE_NAMES, Script, codes, loop_config, make_samples, regs,  # noqa: E402
                          satellite, truth_ram)
from snap_scenario import (OBS_RING_BASE, SNAP_RING_BASE, SNAP_RING_SIZE, Requests, run_model,  # noqa: E402
                           save_expected, wait_all)
from rcfg_scenario import status_reads  # noqa: E402

sys.path.insert(0, str(REPO / "dv" / "tests"))

import acq_case  # noqa: E402
import lfg_samples  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.engine import signed  # noqa: E402
from lfg_model.loop import (LOCK_BIT_PHASE, LOCK_PHASE, SOURCE_BIT_SYNC, SOURCE_SECONDARY,  # noqa: E402
                            gain_register)
from lfg_model.rcfg import CMD_GUARDED, GUARD_CFG, OUTCOME_PASSED, ChannelConfig, CommitPlan  # noqa: E402
from lfg_model.records import SNAP_HANDOVER  # noqa: E402
from lfg_model.ring import BLOCK_MASK  # noqa: E402
from lfg_model.snapshot import STATE_STARTING, handover_image  # noqa: E402
from lfg_model.top import ChannelPlan  # noqa: E402

ACQ_RING_BASE = 0x80_0001_0000
ACQ_RING_SIZE = 0x1000
CMD_CAPTURE = 1
CMD_SEARCH = 2
STATUS_DONE = 1 << 0
STATUS_HANDOVER = 1 << 3
STATE_VALID = 1 << 0
STATE_CAPTURING = 1 << 1
AID_CENTRE = 1 << 20
AID_PHASE = 1 << 21
SAMPLE_RATE = 40.92e6
CYCLES_PER_TICK = 11
STEP = 52480

SNAPSHOT_BLOCKS = 320
NONCOHERENT = 4
CAPTURE_BLOCK = 2
SEARCH_LIMIT = 2_000_000

FIRST = dict(name="L1CA-A", component=0, chan=4, engine=0, block=470, bins=21, count=2046, code_nom=0x0666_6666,
             aid=(10894, 24), narrow_ms=10, guard_len=4)
SECOND = dict(name="L5-1", component=1, chan=13, engine=1, block=520, bins=5, count=1024, code_nom=0x4000_0000,
              aid=(9118, 20), narrow_ms=4, guard_len=2)
# Wide loop for pull-in from a 500 Hz bin, as the handover test starts it
WIDE_PLL_HZ = 50.0
WIDE_FLL_HZ = 60.0
WIDE_FLL_RATE_HZ = 20.0
# Phase lock below 22.5 degrees of mean phase error, loss above 33.75, in 2^-16 cycle
LOCK_ON = 0x1000
LOCK_OFF = 0x1800
BIT_SYNC_THRESHOLD = 2
WINDOW_OFFSET = 37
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


def sign_bits(words, first, count):
    raw = b"".join(word.to_bytes(16, "little") for word in words)
    pairs = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").astype(np.int64)
    stream = pairs[2 * first: 2 * (first + count)]
    return stream[0::2], stream[1::2]


def truth_cell(item, component, tick, length, centre, bins):
    """Half-chip phase and the bin nearest the true Doppler at a tick."""
    start = lfg_samples.nco_start(item, component, tick)
    phase = 2 * (start["chip"] + start["code_frac"] / 2 ** 32)
    doppler_word = item["doppler"] / SAMPLE_RATE * 2 ** 32
    index = int(round((doppler_word - signed(centre, 32)) / STEP))
    return phase % (2 * length), max(-(bins // 2), min(bins // 2, index))


def check_truth(peak, phase, bin_index, length):
    distance = abs(peak["phase"] - phase)
    distance = min(distance, 2 * length - distance)
    if distance > 1.0 or peak["bin"] != bin_index:
        sys.exit(f"scenario error: reference search misses the truth, peak {peak['phase']} bin {peak['bin']}, "
                 f"truth {phase:.2f} bin {bin_index}")
    print(f"best peak {peak['phase']} bin {peak['bin']}, truth {phase:.2f} half chips bin {bin_index}")


def wide_loop(mode, component, periods_per_bit):
    """Third-order 50 Hz PLL with FLL assist at 1 ms, the loop section's gains, bit sync on a data component."""
    base = loop_config(mode, component, 1.0, periods_per_bit)
    u = 2 ** 24 / SAMPLE_RATE
    t = 1e-3
    w = WIDE_PLL_HZ / 0.7845
    v = WIDE_FLL_HZ / 0.53
    v_rate = WIDE_FLL_RATE_HZ / 0.53
    source = SOURCE_BIT_SYNC if periods_per_bit else SOURCE_SECONDARY
    return replace(base, pll_k1=gain_register(2.4 * w * u), pll_k2=gain_register(1.1 * w * w * t * u),
                   pll_k3=gain_register(min(w ** 3 * t * t * u * 2 ** 16, 65535.0)),
                   fll_k1=gain_register(1.414 * v * u), fll_k2=gain_register(v_rate * v_rate * t * u * 2 ** 16),
                   lock_on=LOCK_ON, lock_off=LOCK_OFF, bit_source=source, bs_threshold=BIT_SYNC_THRESHOLD)


def narrow_loop(wide, mode, component, periods_per_bit, integration_ms):
    """10 Hz third-order PLL without FLL, DLL and C/N0 settings for the integration, lock levels kept."""
    base = loop_config(mode, component, integration_ms, periods_per_bit)
    offset = int(round(-10 * np.log10(integration_ms * 1e-3) * 256))
    return replace(base, fll_k1=(0, 0), fll_k2=(0, 0), lock_on=wide.lock_on, lock_off=wide.lock_off,
                   bit_source=wide.bit_source, bs_threshold=wide.bs_threshold, cn0_offset=offset)


def plan_for(truth, side, image):
    item = satellite(truth, side["name"])
    part = item["components"][side["component"]]
    config = codes.config_from_dict(part["code"])
    component = 0 if part["periods_per_bit"] else 1
    loop = wide_loop(item["mode"], component, part["periods_per_bit"])
    return ChannelPlan(chan=side["chan"], band=item["band"], engine=side["engine"], mode=MODE_NAMES[item["mode"]],
                       spacing=16384, code=config, loop=loop, image=image, block=side["block"]), config, item, part


def search_registers(script, cfg, chan, aid_bits=0):
    script.write(regs.ACQ_SEARCH_CFG, cfg["band"] | (cfg["mode"] << 2) | (chan << 8) | aid_bits)
    script.write(regs.ACQ_DOPPLER_CENTRE, cfg["centre"])
    script.write(regs.ACQ_DOPPLER_STEP, cfg["step"])
    script.write(regs.ACQ_BINS, cfg["bins"])
    script.write(regs.ACQ_PHASE_FIRST, cfg["first"])
    script.write(regs.ACQ_PHASE_COUNT, cfg["count"])
    script.write(regs.ACQ_INTEGRATION, cfg["coh"] | (cfg["noncoh"] << 4) | (cfg["shift"] << 8))
    script.write(regs.ACQ_TAG, cfg["tag"])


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
    bits = sign_bits(words[0], snap_tick, 512 * SNAPSHOT_BLOCKS)
    peaks1, noise1 = acq_case.search(*bits, first_chips, cfg1)
    record1 = acq_case.record(peaks1, noise1, cfg1, 1)
    check_truth(peaks1[0], *truth_cell(first_item, FIRST["component"], snap_tick, 1023, 0, cfg1["bins"]), 1023)
    searches = [(FIRST, cfg1, record1, 0, args.band == "l1")]
    sides = [(FIRST, first_plan, peaks1[0], first_part)] if args.band == "l1" else []

    # L5 pilot: window aided from the L1 best peak, placed off the truth by WINDOW_OFFSET half chips
    if args.band == "l5":
        second_plan, second_config, second_item, second_part = plan_for(truth, SECOND, None)
        second_chips = np.array(CodeGenerator(second_config, ram).primary_chips(), dtype=np.int64)
        span = 2 * second_config.length
        target_word = second_item["doppler"] / SAMPLE_RATE * 2 ** 32
        car_ratio = int(round(2 ** 30 * target_word / signed(peaks1[0]["word"], 32)))
        centre = ((signed(peaks1[0]["word"], 32) * car_ratio) >> 30) & 0xFFFFFFFF
        true_phase, _ = truth_cell(second_item, SECOND["component"], snap_tick, second_config.length, centre,
                                   SECOND["bins"])
        code_ratio = 10 << 16
        offset = int(round(true_phase)) + WINDOW_OFFSET - ((peaks1[0]["phase"] * code_ratio) >> 16)
        offset = (offset + span // 2) % span - span // 2
        first_phase = (((peaks1[0]["phase"] * code_ratio) >> 16) + offset - (SECOND["count"] >> 1)) % span
        cfg2 = dict(band=1, mode=2, bins=SECOND["bins"], count=SECOND["count"], first=first_phase, coh=1,
                    noncoh=NONCOHERENT, shift=0, centre=centre, step=STEP, tag=cfg1["tag"] + 1,
                    aid=(car_ratio, code_ratio, offset, centre, first_phase))
        bits = sign_bits(words[1], snap_tick, 512 * SNAPSHOT_BLOCKS)
        peaks2, noise2 = acq_case.search(*bits, second_chips, cfg2)
        record2 = acq_case.record(peaks2, noise2, cfg2, 1)
        check_truth(peaks2[0], *truth_cell(second_item, SECOND["component"], snap_tick, second_config.length,
                                           centre, SECOND["bins"]), second_config.length)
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
    script.add("I")
    script.add("O", OBS_RING_BASE, 0x1_0000)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.add("D", ACQ_RING_BASE, ACQ_RING_SIZE)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)
    if args.band == "l5":
        for offset, value in first_config.registers():
            script.write(regs.channel(FIRST["chan"], offset), value)
    script.note("capture from block 2")
    script.add("B", CAPTURE_BLOCK - 1, 1, 5)
    script.write(regs.ACQ_CMD, CMD_CAPTURE)
    script.add("J", regs.ACQ_STATE, STATE_VALID | STATE_CAPTURING, STATE_VALID,
               (snap_tick + 512 * SNAPSHOT_BLOCKS + 4096) * CYCLES_PER_TICK)
    script.read(regs.ACQ_SNAP_TICK_LO, snap_tick)

    # Each search, then the handover of its best peak, since a handover takes the last result. The L1 result
    # only aids the L5 search when the L5 pilot is handed over.
    for side, cfg, record, aid_bits, handed_over in searches:
        script.note(f"search on band {cfg['band']}")
        if aid_bits:
            car_ratio, code_ratio, offset, centre, first_phase = cfg["aid"]
            script.write(regs.ACQ_AID_CAR_RATIO, car_ratio)
            script.write(regs.ACQ_AID_CODE_RATIO, code_ratio)
            script.write(regs.ACQ_AID_CODE_OFFSET, offset & 0xFFFF)
        search_registers(script, cfg, side["chan"], aid_bits)
        script.write(regs.ACQ_STATUS, STATUS_DONE | STATUS_HANDOVER)
        script.write(regs.ACQ_CMD, CMD_SEARCH)
        script.add("J", regs.ACQ_STATUS, STATUS_DONE, STATUS_DONE, SEARCH_LIMIT)
        script.add("F", f"{record[0]:032x}", f"{record[1]:032x}", 20000)
        if aid_bits:
            script.read(regs.ACQ_USED_CENTRE, centre)
            script.read(regs.ACQ_USED_FIRST, first_phase)
        if not handed_over:
            continue
        script.note(f"handover of peak 1 into channel {side['chan']} at block {side['block']}")
        script.write(regs.ACQ_HO_CODE_NOM, side["code_nom"])
        script.write(regs.ACQ_HO_AID, side["aid"][0] | (side["aid"][1] << 16))
        script.write(regs.ACQ_HO_PERIOD, 0)
        script.add("B", side["block"] - 1, 1, 5)
        script.write(regs.ACQ_HANDOVER, side["chan"])
        script.add("J", regs.ACQ_STATUS, STATUS_HANDOVER, STATUS_HANDOVER, 200_000)
        script.read(regs.channel(side["chan"], regs.STAMP_LO), side["block"])
        script.read(regs.channel(side["chan"], regs.NEXT_EPOCH), chain.runs[side["chan"]].next_epoch)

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
