#!/usr/bin/env python3
"""Acquisition through the top level: code over APB, capture, a small search around L1CA-A, result record."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import REPO, make_samples, satellite, truth_ram  # noqa: E402

sys.path.insert(0, str(REPO / "dv" / "tests"))

import acq_case  # noqa: E402
from lfg_model import codes, regs  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.top import Script  # noqa: E402

ACQ_RING_BASE = 0x80_0001_0000
ACQ_RING_SIZE = 0x1000
ACQ_CMD = 0x600
ACQ_STATE = 0x604
SNAP_TICK_LO = 0x608
SNAP_TICK_HI = 0x60C
SEARCH_CFG = 0x610
DOPPLER_CENTRE = 0x614
DOPPLER_STEP = 0x618
BINS = 0x61C
PHASE_FIRST = 0x620
PHASE_COUNT = 0x624
INTEGRATION = 0x628
TAG = 0x62C
RESULT0 = 0x680
CMD_CAPTURE = 1
CMD_SEARCH = 2
STATUS_DONE = 1 << 0
STATUS_DROPPED = 1 << 1
STATUS_CAPTURED = 1 << 4
STATE_VALID = 1 << 0
STATE_CAPTURING = 1 << 1
SNAPSHOT_BLOCKS = 320
CAPTURE_BLOCK = 2
CHANNEL = 5
STEP = 52480
CYCLES_PER_TICK = 11


def sign_bits(words, first, count):
    """I and Q sign bits of samples first to first + count - 1 (I in bit 2k, Q in bit 2k + 1 of a word)."""
    raw = b"".join(word.to_bytes(16, "little") for word in words)
    pairs = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").astype(np.int64)
    stream = pairs[2 * first: 2 * (first + count)]
    return stream[0::2], stream[1::2]


def arguments():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--capture-status", action="store_true",
                        help="also require ACQ_STATUS bit 4 once the capture is complete")
    return parser.parse_args()


def main():
    args = arguments()
    snap_tick = 512 * CAPTURE_BLOCK
    snap_samples = 512 * SNAPSHOT_BLOCKS
    words, truth = make_samples(args.out, args.seed, (snap_tick + snap_samples + 8192) / 40920.0)
    item = satellite(truth, "L1CA-A")
    config = codes.config_from_dict(item["components"][0]["code"])
    chips = np.array(CodeGenerator(config, truth_ram(truth)).primary_chips(), dtype=np.int64)
    assert len(chips) == 1023

    # Search three bins and 64 phases around the truth at T_snap
    span = 2 * len(chips)
    time = snap_tick / acq_case.SAMPLE_RATE
    true_phase = int(round(2 * (item["code_phase"] + 1.023e6 * time))) % span
    centre_bins = int(round(item["doppler"] / 500.0))
    cfg = dict(band=0, mode=0, bins=3, count=64, first=(true_phase - 32) % span, coh=1, noncoh=4, shift=0,
               centre=centre_bins * STEP, step=STEP, tag=0x6a00 + (args.seed & 0xFF))
    bits_i, bits_q = sign_bits(words[0], snap_tick, snap_samples)
    peaks, noise = acq_case.search(bits_i, bits_q, chips, cfg)
    beat0, beat1 = acq_case.record(peaks, noise, cfg, 1)
    print(f"truth phase {true_phase} bin 0, reference peaks "
          f"{[(p['phase'], p['bin'], p['power']) for p in peaks]} noise {noise}")

    # The reference must find the truth, or the case itself is wrong
    distance = abs(peaks[0]["phase"] - true_phase)
    if peaks[0]["bin"] != 0 or min(distance, span - distance) > 1:
        sys.exit("reference search misses the satellite")

    script = Script()
    script.add("I")
    script.add("D", ACQ_RING_BASE, ACQ_RING_SIZE)
    for offset, value in config.registers():
        script.write(regs.channel(CHANNEL, offset), value)

    script.note("capture from block 2")
    script.add("B", CAPTURE_BLOCK - 1, 1, 5)
    script.write(ACQ_CMD, CMD_CAPTURE)
    script.add("J", ACQ_STATE, STATE_VALID | STATE_CAPTURING, STATE_VALID,
               (snap_tick + snap_samples + 4096) * CYCLES_PER_TICK)
    script.read(ACQ_STATE, 0x0001_0001, 0x00FF_0027)
    if args.capture_status:
        script.read(regs.ACQ_STATUS, STATUS_CAPTURED, STATUS_CAPTURED)
    script.read(regs.ACQ_STATUS, 0, STATUS_DONE)
    script.read(SNAP_TICK_LO, snap_tick)
    script.read(SNAP_TICK_HI, 0)

    script.note("search")
    script.write(SEARCH_CFG, CHANNEL << 8)
    script.write(DOPPLER_CENTRE, cfg["centre"])
    script.write(DOPPLER_STEP, STEP)
    script.write(BINS, cfg["bins"])
    script.write(PHASE_FIRST, cfg["first"])
    script.write(PHASE_COUNT, cfg["count"])
    script.write(INTEGRATION, cfg["coh"] | (cfg["noncoh"] << 4) | (cfg["shift"] << 8))
    script.write(TAG, cfg["tag"])
    script.write(ACQ_CMD, CMD_SEARCH)
    script.add("J", regs.ACQ_STATUS, STATUS_DONE, STATUS_DONE, 400000)
    script.add("F", f"{beat0:032x}", f"{beat1:032x}", 20000)
    script.read(ACQ_STATE, 0x0101_0009, 0x01FF_070F)
    script.read(regs.ACQ_STATUS, STATUS_DONE, STATUS_DONE | STATUS_DROPPED)
    value = beat0 | (beat1 << 128)
    for index in range(8):
        script.read(RESULT0 + 4 * index, (value >> (32 * index)) & 0xFFFFFFFF)
    script.save(args.out / "script.txt")
    (args.out / "expect.txt").write_text("")


if __name__ == "__main__":
    main()
