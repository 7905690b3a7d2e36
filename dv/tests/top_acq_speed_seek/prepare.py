#!/usr/bin/env python3
"""Acquisition speed with a seek in progress: the full search of one 1,023-chip code of the speed test, with a
channel start issued just before the search command so that the code generator's third path is seeking the
started channel's 10,230-chip code when the search's code fill begins. The testbench counts core cycles from the
search command to the interrupt against 520,000 and checks the result record against the reference search; a
monitor at the code generator fails the run unless the fill began during the seek."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import Script, arguments, plan_channel, regs  # noqa: E402
from top_acq_speed.prepare import (CAPTURE_BLOCK, SNAPSHOT_BLOCKS, capture_and_arm, load_code,  # noqa: E402
                                   reference_search, timed_search)

from lfg_model.meas import propagate  # noqa: E402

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
    truth, config, cfg, peaks, noise = reference_search(args, 0x5400)
    plan, prompt = long_seek_plan(truth)

    script = Script()
    load_code(script, config)
    script.program_channel(plan)
    script.restore_slot(plan.image)
    capture_and_arm(script, cfg)
    script.write(regs.SNAP_STATUS, SNAP_DONE | SNAP_FAILED)

    # The start goes in first, and the search command follows while the sequencer propagates and seeks
    script.note(f"start of channel {START_CHANNEL} at block {START_BLOCK}, prompt chip {prompt}")
    script.add("B", START_BLOCK - 1, 1, 5)
    script.write(regs.SEQ_CMD, START_CHANNEL)
    script.add("K", SEARCH_DELAY)
    timed_search(script, peaks, noise, cfg)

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
