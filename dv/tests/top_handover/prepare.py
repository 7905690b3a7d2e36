#!/usr/bin/env python3
"""Acquisition to tracking on both bands. A capture, a full search of an L1 C/A code, a handover into a channel,
then an L5 pilot window search aided from the L1 result and its handover into a second channel.

The reference search of the acquisition section gives each result record, and each result is checked against
the generator's truth (best peak within a half chip of the true code phase, in the bin nearest the true Doppler).
The model then starts each channel from the handover image that the result gives and predicts the source-2
snapshot record and every observable record, and both channels must reach phase lock in the model by the last
epoch. A 500 Hz bin leaves up to 250 Hz of carrier error, so the L1 channel starts with a wide FLL-assisted
third-order PLL. The L5 channel starts from the centre of a window aided onto the true Doppler, where an FLL
only adds noise, so it gets the wide PLL alone."""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (REPO, EpochGrid, MODE_NAMES, Script, arguments, codes, loop_config,  # noqa: E402
                          make_samples, regs, satellite, truth_ram)
from snap_scenario import (OBS_RING_BASE, SNAP_RING_BASE, SNAP_RING_SIZE, Requests, run_model,  # noqa: E402
                           save_expected, wait_all)

sys.path.insert(0, str(REPO / "dv" / "tests"))

import acq_case  # noqa: E402
import lfg_samples  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.engine import signed  # noqa: E402
from lfg_model.loop import gain_register  # noqa: E402
from lfg_model.records import SNAP_HANDOVER  # noqa: E402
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
SNAPSHOT_BLOCKS = 320
CAPTURE_BLOCK = 2
STEP = 52480
CYCLES_PER_TICK = 11
SAMPLE_RATE = 40.92e6

FIRST = dict(name="L1CA-A", component=0, chan=12, engine=0, block=470, bins=21, count=2046, code_nom=0x0666_6666,
             aid=(10894, 24), pll_hz=50.0, fll_hz=60.0, fll_rate_hz=20.0)
SECOND = dict(name="L5-1", component=1, chan=13, engine=1, block=620, bins=5, count=1024, code_nom=0x4000_0000,
              aid=(9118, 20), pll_hz=50.0, fll_hz=0.0, fll_rate_hz=0.0)
# Phase lock below 22.5 degrees of mean phase error, loss above 33.75, in 2^-16 cycle
LOCK_ON = 0x1000
LOCK_OFF = 0x1800
WINDOW_OFFSET = 37


def sign_bits(words, first, count):
    raw = b"".join(word.to_bytes(16, "little") for word in words)
    pairs = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").astype(np.int64)
    stream = pairs[2 * first: 2 * (first + count)]
    return stream[0::2], stream[1::2]


def truth_cell(item, component, tick, length, centre, step, bins):
    """Half-chip phase and the bin nearest the true Doppler at a tick."""
    start = lfg_samples.nco_start(item, component, tick)
    phase = 2 * (start["chip"] + start["code_frac"] / 2 ** 32)
    doppler_word = item["doppler"] / SAMPLE_RATE * 2 ** 32
    index = int(round((doppler_word - signed(centre, 32)) / step))
    return phase % (2 * length), max(-(bins // 2), min(bins // 2, index))


def check_truth(peak, phase, bin_index, length):
    distance = abs(peak["phase"] - phase)
    distance = min(distance, 2 * length - distance)
    if distance > 1.0 or peak["bin"] != bin_index:
        sys.exit(f"scenario error: reference search misses the truth, peak {peak['phase']} bin {peak['bin']}, "
                 f"truth {phase:.2f} bin {bin_index}")
    print(f"best peak {peak['phase']} bin {peak['bin']}, truth {phase:.2f} half chips bin {bin_index}")


def pull_in(loop, pll_hz, fll_hz, fll_rate_hz, integration=1e-3):
    """Third-order PLL gains and FLL assist from the loop section's table, with separate FLL_K1 and FLL_K2
    bandwidths (0 leaves the FLL out)."""
    u = 2 ** 24 / SAMPLE_RATE
    w = pll_hz / 0.7845
    v = fll_hz / 0.53
    v_rate = fll_rate_hz / 0.53
    return replace(
        loop, order=3, pll_k1=gain_register(2.4 * w * u), pll_k2=gain_register(1.1 * w * w * integration * u),
        pll_k3=gain_register(min(w ** 3 * integration ** 2 * u * 2 ** 16, 65535.0)),
        fll_k1=gain_register(1.414 * v * u) if fll_hz else (0, 0),
        fll_k2=gain_register(v_rate * v_rate * integration * u * 2 ** 16) if fll_rate_hz else (0, 0),
        lock_on=LOCK_ON, lock_off=LOCK_OFF)


def plan_for(truth, side, image):
    item = satellite(truth, side["name"])
    part = item["components"][side["component"]]
    config = codes.config_from_dict(part["code"])
    pilot = 0 if part["periods_per_bit"] else 1
    loop = pull_in(loop_config(item["mode"], pilot, 1.0, part["periods_per_bit"]), side["pll_hz"], side["fll_hz"],
                   side["fll_rate_hz"])
    return ChannelPlan(chan=side["chan"], band=item["band"], engine=side["engine"], mode=MODE_NAMES[item["mode"]],
                       spacing=16384, code=config, loop=loop, image=image, block=side["block"]), config


def search_registers(script, cfg, chan, aid_bits=0):
    script.write(regs.ACQ_SEARCH_CFG, cfg["band"] | (cfg["mode"] << 2) | (chan << 8) | aid_bits)
    script.write(regs.ACQ_DOPPLER_CENTRE, cfg["centre"])
    script.write(regs.ACQ_DOPPLER_STEP, cfg["step"])
    script.write(regs.ACQ_BINS, cfg["bins"])
    script.write(regs.ACQ_PHASE_FIRST, cfg["first"])
    script.write(regs.ACQ_PHASE_COUNT, cfg["count"])
    script.write(regs.ACQ_INTEGRATION, cfg["coh"] | (cfg["noncoh"] << 4) | (cfg["shift"] << 8))
    script.write(regs.ACQ_TAG, cfg["tag"])


def reference_search(words, snap_tick, chips, cfg, item, component, length):
    """Reference search of one band's snapshot and its record, with the best peak checked against the truth."""
    bits = sign_bits(words, snap_tick, 512 * SNAPSHOT_BLOCKS)
    peaks, noise = acq_case.search(*bits, chips, cfg)
    record = acq_case.record(peaks, noise, cfg, 1)
    check_truth(peaks[0], *truth_cell(item, component, snap_tick, length, cfg["centre"], STEP, cfg["bins"]), length)
    return peaks, noise, record


def aided_window(item, config, side, peak, snap_tick):
    """Aiding of the L5 window from the L1 best peak, placed WINDOW_OFFSET half chips off the pilot's truth:
    carrier ratio, code ratio, code offset, centre word and first phase."""
    span = 2 * config.length
    target_word = item["doppler"] / SAMPLE_RATE * 2 ** 32
    car_ratio = int(round(2 ** 30 * target_word / signed(peak["word"], 32)))
    centre = ((signed(peak["word"], 32) * car_ratio) >> 30) & 0xFFFFFFFF
    true_phase, _ = truth_cell(item, side["component"], snap_tick, config.length, centre, STEP, side["bins"])
    code_ratio = 10 << 16
    offset = int(round(true_phase)) + WINDOW_OFFSET - ((peak["phase"] * code_ratio) >> 16)
    offset = (offset + span // 2) % span - span // 2
    first_phase = (((peak["phase"] * code_ratio) >> 16) + offset - (side["count"] >> 1)) % span
    return car_ratio, code_ratio, offset, centre, first_phase


def rings_and_banks(script, grid, plans):
    """The three rings, the epoch grid and each channel's shadow bank."""
    script.add("I")
    script.add("O", OBS_RING_BASE, 0x1_0000)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.add("D", ACQ_RING_BASE, ACQ_RING_SIZE)
    script.grid(grid)
    for plan in plans:
        script.program_channel(plan)


def capture(script, snap_tick):
    script.note("capture from block 2")
    script.add("B", CAPTURE_BLOCK - 1, 1, 5)
    script.write(regs.ACQ_CMD, CMD_CAPTURE)
    script.add("J", regs.ACQ_STATE, STATE_VALID | STATE_CAPTURING, STATE_VALID,
               (snap_tick + 512 * SNAPSHOT_BLOCKS + 4096) * CYCLES_PER_TICK)
    script.read(regs.ACQ_SNAP_TICK_LO, snap_tick)


def search_steps(script, cfg, record, chan, limit, aid_bits=0, aid=None):
    """One search and its result record, with the aiding registers and the used centre and first phase when
    aided."""
    if aid_bits:
        car_ratio, code_ratio, offset, centre, first_phase = aid
        script.write(regs.ACQ_AID_CAR_RATIO, car_ratio)
        script.write(regs.ACQ_AID_CODE_RATIO, code_ratio)
        script.write(regs.ACQ_AID_CODE_OFFSET, offset & 0xFFFF)
    search_registers(script, cfg, chan, aid_bits)
    script.write(regs.ACQ_STATUS, STATUS_DONE | STATUS_HANDOVER)
    script.write(regs.ACQ_CMD, CMD_SEARCH)
    script.add("J", regs.ACQ_STATUS, STATUS_DONE, STATUS_DONE, limit)
    script.add("F", f"{record[0]:032x}", f"{record[1]:032x}", 20000)
    if aid_bits:
        script.read(regs.ACQ_USED_CENTRE, centre)
        script.read(regs.ACQ_USED_FIRST, first_phase)


def handover_steps(script, side, next_epoch):
    """Handover of the last result's best peak at the side's block, then its stamp and next epoch."""
    script.note(f"handover of peak 1 into channel {side['chan']} at block {side['block']}")
    script.write(regs.ACQ_HO_CODE_NOM, side["code_nom"])
    script.write(regs.ACQ_HO_AID, side["aid"][0] | (side["aid"][1] << 16))
    script.write(regs.ACQ_HO_PERIOD, 0)
    script.add("B", side["block"] - 1, 1, 5)
    script.write(regs.ACQ_HANDOVER, side["chan"])
    script.add("J", regs.ACQ_STATUS, STATUS_HANDOVER, STATUS_HANDOVER, 200_000)
    script.read(regs.channel(side["chan"], regs.STAMP_LO), side["block"])
    script.read(regs.channel(side["chan"], regs.NEXT_EPOCH), next_epoch)


def main():
    args = arguments()
    snap_tick = 512 * CAPTURE_BLOCK
    grid = EpochGrid(first=512 * FIRST["block"] + 20_000, period=40920)
    last_index = grid.first_index + args.epochs - 1
    words, truth = make_samples(args.out, args.seed, (grid.tick(last_index) + 4096) / 40920.0 + 0.1)
    ram = truth_ram(truth)

    # First band: full search
    first_item = satellite(truth, FIRST["name"])
    first_plan, first_config = plan_for(truth, FIRST, None)
    first_chips = np.array(CodeGenerator(first_config, ram).primary_chips(), dtype=np.int64)
    cfg1 = dict(band=0, mode=0, bins=FIRST["bins"], count=FIRST["count"], first=0, coh=1, noncoh=4, shift=0,
                centre=0, step=STEP, tag=0x4800 + (args.seed & 0xFF))
    peaks1, _, record1 = reference_search(words[0], snap_tick, first_chips, cfg1, first_item, 0, 1023)

    # Second band: window aided from the first band's best peak, onto the L5 pilot's truth
    second_item = satellite(truth, SECOND["name"])
    second_plan, second_config = plan_for(truth, SECOND, None)
    second_chips = np.array(CodeGenerator(second_config, ram).primary_chips(), dtype=np.int64)
    aid = aided_window(second_item, second_config, SECOND, peaks1[0], snap_tick)
    car_ratio, _, offset, centre, first_phase = aid
    cfg2 = dict(band=1, mode=2, bins=SECOND["bins"], count=SECOND["count"], first=first_phase, coh=1, noncoh=4,
                shift=0, centre=centre, step=STEP, tag=cfg1["tag"] + 1)
    peaks2, _, record2 = reference_search(words[1], snap_tick, second_chips, cfg2, second_item,
                                          SECOND["component"], second_config.length)

    # Handover images from the results, then the model from there
    plans = []
    for side, plan, peak in ((FIRST, first_plan, peaks1[0]), (SECOND, second_plan, peaks2[0])):
        plan.image = handover_image(snap_tick, peak["phase"], peak["word"], side["code_nom"], side["aid"])
        plans.append(plan)
    requests = Requests()
    for side in (FIRST, SECOND):
        requests.add(side["chan"], [side["block"]], source=SNAP_HANDOVER, state=STATE_STARTING)
    chain, units, span_ticks = run_model(words, truth, grid, plans, requests, [], last_index)
    save_expected(args.out, chain, units, requests)
    # Both channels hold phase lock and signal present at the last epoch in the model, and the records carry
    # the lock flags that the testbench compares
    for plan in plans:
        observables = chain.runs[plan.chan].observables
        final = observables[last_index]
        first_lock = next((index for index in sorted(observables) if observables[index]["lock"] & 1), None)
        print(f"channel {plan.chan}: lock flags {final['lock']:#x} at epoch {last_index}, phase lock from epoch "
              f"{first_lock}, C/N0 {final['cn0'] / 256:.1f} dB-Hz, phase-lock indicator "
              f"{chain.loop.states[plan.chan].pli}")
        if final["lock"] & 3 != 3:
            sys.exit(f"scenario error: channel {plan.chan} has no phase lock by the last epoch in the model")

    script = Script()
    rings_and_banks(script, grid, plans)
    capture(script, snap_tick)

    for side, cfg, record, aid_bits in ((FIRST, cfg1, record1, 0), (SECOND, cfg2, record2, AID_CENTRE | AID_PHASE)):
        script.note(f"search on band {cfg['band']} for channel {side['chan']}")
        search_steps(script, cfg, record, side["chan"], 1_200_000, aid_bits, aid)
        handover_steps(script, side, chain.runs[side["chan"]].next_epoch)
    wait_all(script, span_ticks)
    script.add("SW", 2, 100_000)
    script.add("SE", 0)
    for plan in plans:
        script.read(regs.channel(plan.chan, regs.STATUS), 2, 0x0707)
    script.save(args.out / "script.txt")
    print(f"scenario: handovers at blocks {FIRST['block']} and {SECOND['block']}, epochs {grid.first_index} to "
          f"{last_index}, aiding ratio {car_ratio}, offset {offset}, window from {first_phase}")


if __name__ == "__main__":
    main()
