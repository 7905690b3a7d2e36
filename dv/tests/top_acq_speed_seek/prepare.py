#!/usr/bin/env python3
"""Acquisition speed with a seek in progress: the full search of one 1,023-chip code of the speed test, with a
channel start issued just before the search command so that the code generator's third path is seeking the
started channel's 10,230-chip code when the search's code fill begins. The testbench counts core cycles from the
search command to the interrupt against 520,000 and checks the result record against the reference search; a
monitor at the code generator fails the run unless the fill began during the seek."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import REPO, Script, arguments, codes, make_samples, plan_channel, regs, satellite, truth_ram  # noqa

sys.path.insert(0, str(REPO / "dv" / "tests"))

import acq_case  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.meas import propagate  # noqa: E402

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

# The started channel, its block and the core cycles from its SEQ_CMD write to the search command
START_CHANNEL = 9
START_BLOCK = CAPTURE_BLOCK + SNAPSHOT_BLOCKS + 2
SEARCH_DELAY = 300
SNAP_DONE = 1 << 3
SNAP_FAILED = 1 << 4
# A prompt this close to the end of the code makes the seek step register B over 1,200 times
LONG_SEEK_CHIP = 9_800


def long_seek_plan(truth):
    """L5 pilot channel that follows its satellite, with its prompt near the end of the code at the start block."""
    plan = plan_channel(truth, "L5-1", chan=START_CHANNEL, engine=1, block=START_BLOCK, component=1)
    moved = propagate(plan.image, plan.block)
    prompt = (plan.image.chip + moved.advance) % plan.code.length
    if prompt < LONG_SEEK_CHIP:
        sys.exit(f"scenario error: prompt chip {prompt} at block {START_BLOCK} gives a short seek")
    return plan, prompt


def main():
    args = arguments()
    snap_tick = 512 * CAPTURE_BLOCK
    words, truth = make_samples(args.out, args.seed, (snap_tick + 512 * SNAPSHOT_BLOCKS + 8192) / 40920.0)
    config = codes.config_from_dict(satellite(truth, "L1CA-B")["components"][0]["code"])
    chips = np.array(CodeGenerator(config, truth_ram(truth)).primary_chips(), dtype=np.int64)
    cfg = dict(band=0, mode=0, bins=21, count=2046, first=0, coh=1, noncoh=4, shift=0, centre=0, step=STEP,
               tag=0x5400 + (args.seed & 0xFF))
    raw = b"".join(word.to_bytes(16, "little") for word in words[0])
    pairs = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").astype(np.int64)
    stream = pairs[2 * snap_tick: 2 * (snap_tick + 512 * SNAPSHOT_BLOCKS)]
    peaks, noise = acq_case.search(stream[0::2], stream[1::2], chips, cfg)
    beat0, beat1 = acq_case.record(peaks, noise, cfg, 1)
    plan, prompt = long_seek_plan(truth)

    script = Script()
    script.add("I")
    script.add("D", ACQ_RING_BASE, ACQ_RING_SIZE)
    for offset, value in config.registers():
        script.write(regs.channel(CHANNEL, offset), value)
    script.program_channel(plan)
    script.restore_slot(plan.image)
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
    script.write(regs.SNAP_STATUS, SNAP_DONE | SNAP_FAILED)

    # The start goes in first, and the search command follows while the sequencer propagates and seeks
    script.note(f"start of channel {START_CHANNEL} at block {START_BLOCK}, prompt chip {prompt}")
    script.add("B", START_BLOCK - 1, 1, 5)
    script.write(regs.SEQ_CMD, START_CHANNEL)
    script.add("K", SEARCH_DELAY)
    script.add("AS", TARGET_CYCLES, 2 * TARGET_CYCLES)
    script.add("F", f"{beat0:032x}", f"{beat1:032x}", 20000)

    # The start itself completed on its block
    script.add("J", regs.SNAP_STATUS, SNAP_DONE | SNAP_FAILED, SNAP_DONE, 100_000)
    script.read(regs.SEQ_STATUS, START_CHANNEL << 16, 0x7F_011F)
    script.read(regs.SEQ_STAMP_LO, START_BLOCK)
    script.save(args.out / "script.txt")
    (args.out / "expect.txt").write_text("")
    print(f"full search beside a seek to prompt chip {prompt} of channel {START_CHANNEL}, reference peaks "
          f"{[(p['phase'], p['bin']) for p in peaks]}, noise {noise}")


if __name__ == "__main__":
    main()
