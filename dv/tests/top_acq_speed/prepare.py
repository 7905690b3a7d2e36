#!/usr/bin/env python3
"""Acquisition speed at the top level: capture, then a full search of one 1,023-chip code over 2,046 half-chip
phases and 21 bins of 500 Hz with 1 ms coherent and 4 noncoherent integration. The testbench counts core cycles
from the search command to the acquisition interrupt, code fill included, against 520,000; the result record is
checked against the reference search."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import REPO, Script, arguments, codes, make_samples, regs, satellite, truth_ram  # noqa: E402

sys.path.insert(0, str(REPO / "dv" / "tests"))

import acq_case  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402

ACQ_RING_BASE = 0x80_0001_0000
ACQ_RING_SIZE = 0x1000
TARGET_CYCLES = 520_000
CAPTURE_BLOCK = 2
SNAPSHOT_BLOCKS = 320
CHANNEL = 7
STEP = 52480
CYCLES_PER_TICK = 11
STATUS_DONE = 1 << 0
STATE_VALID = 1 << 0
STATE_CAPTURING = 1 << 1


def reference_search(args, tag):
    """Samples, the searched code and the reference search of the snapshot taken at CAPTURE_BLOCK."""
    snap_tick = 512 * CAPTURE_BLOCK
    words, truth = make_samples(args.out, args.seed, (snap_tick + 512 * SNAPSHOT_BLOCKS + 8192) / 40920.0)
    config = codes.config_from_dict(satellite(truth, "L1CA-B")["components"][0]["code"])
    chips = np.array(CodeGenerator(config, truth_ram(truth)).primary_chips(), dtype=np.int64)
    cfg = dict(band=0, mode=0, bins=21, count=2046, first=0, coh=1, noncoh=4, shift=0, centre=0, step=STEP,
               tag=tag + (args.seed & 0xFF))
    raw = b"".join(word.to_bytes(16, "little") for word in words[0])
    pairs = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").astype(np.int64)
    stream = pairs[2 * snap_tick: 2 * (snap_tick + 512 * SNAPSHOT_BLOCKS)]
    peaks, noise = acq_case.search(stream[0::2], stream[1::2], chips, cfg)
    return truth, config, cfg, peaks, noise


def load_code(script, config):
    script.add("I")
    script.add("D", ACQ_RING_BASE, ACQ_RING_SIZE)
    for offset, value in config.registers():
        script.write(regs.channel(CHANNEL, offset), value)


def capture_and_arm(script, cfg):
    """Capture from CAPTURE_BLOCK, then the search registers with the done interrupt enabled."""
    snap_tick = 512 * CAPTURE_BLOCK
    script.add("B", CAPTURE_BLOCK - 1, 1, 5)
    script.write(regs.ACQ_CMD, 1)
    script.add("J", regs.ACQ_STATE, STATE_VALID | STATE_CAPTURING, STATE_VALID,
               (snap_tick + 512 * SNAPSHOT_BLOCKS + 4096) * CYCLES_PER_TICK)
    script.write(regs.ACQ_SEARCH_CFG, CHANNEL << 8)
    script.write(regs.ACQ_DOPPLER_CENTRE, 0)
    script.write(regs.ACQ_DOPPLER_STEP, STEP)
    script.write(regs.ACQ_BINS, cfg["bins"])
    script.write(regs.ACQ_PHASE_FIRST, 0)
    script.write(regs.ACQ_PHASE_COUNT, cfg["count"])
    script.write(regs.ACQ_INTEGRATION, 0x041)
    script.write(regs.ACQ_TAG, cfg["tag"])
    script.write(regs.ACQ_STATUS, 0x7F)
    script.write(regs.ACQ_ENABLE, STATUS_DONE)


def timed_search(script, peaks, noise, cfg):
    """Search time against the target and the result record."""
    beat0, beat1 = acq_case.record(peaks, noise, cfg, 1)
    script.add("AS", TARGET_CYCLES, 2 * TARGET_CYCLES)
    script.add("F", f"{beat0:032x}", f"{beat1:032x}", 20000)


def main():
    args = arguments()
    _, config, cfg, peaks, noise = reference_search(args, 0x5300)

    script = Script()
    load_code(script, config)
    capture_and_arm(script, cfg)
    timed_search(script, peaks, noise, cfg)
    script.save(args.out / "script.txt")
    (args.out / "expect.txt").write_text("")
    print(f"full search, reference peaks {[(p['phase'], p['bin']) for p in peaks]}, noise {noise}")


if __name__ == "__main__":
    main()
