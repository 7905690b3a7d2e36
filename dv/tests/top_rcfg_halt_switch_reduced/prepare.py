#!/usr/bin/env python3
"""A CMD stop against the switching burst of a plain commit, then a snapshot of the halted channel and a start
of the channel from that snapshot, in the reduced build.

The commit is stamped so that its switch dump falls in the last samples of its block, where the commit would
complete only at the next burst's write-back. The stop is written as soon as the writer has completed the
switching burst's block, so it takes effect while that burst is in flight and before the next one is issued.
The commit must then complete: the new bank is active, RESULT reports the commit, and the snapshot record holds
the halted channel's context with the new bank. The channel is started again from the snapshot's image, and its
records after the start are checked against the model."""

import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script,  # noqa: E402
                          arguments, make_samples, plan_channel, regs, save_units, truth_ram)
from rcfg_scenario import bank_of  # noqa: E402
from snap_scenario import SNAP_RING_BASE, SNAP_RING_SIZE, snapshot_now  # noqa: E402
from lfg_model.code import CodeGenerator  # noqa: E402
from lfg_model.ring import tick_before  # noqa: E402
from lfg_model.rcfg import (CMD_COMMIT, CMD_STOP, OUTCOME_COMMITTED, RCFG_STATE, RESULT, STATUS_BANK,  # noqa: E402
                            STATUS_CHECKED, STATUS_DONE, TARGET, CommitPlan)
from lfg_model.snapshot import STATE_HALTED, Restore, SnapshotChain, snapshot_image, snapshot_record  # noqa: E402

CHAN = 5
NEW_SPACING = 12000
# A switch dump this close to the block's end leaves the next window base in the period before p_t
LATE_SAMPLES = 60
# Blocks from the last epoch of the first grid to the earliest stop, from the stop to the snapshot and start,
# and from the start to the first epoch of the second grid
GRID_MARGIN = 20
SNAP_AFTER = 6
START_AFTER = 12
EPOCH_AFTER = 4
FIRST_EPOCHS = 2
SECOND_EPOCHS = 2
EPOCH_CTRL = 0x400
STICKY = 0x7F00
RCFG_BUSY = 0xFFF
UNIT_WAIT = 600_000


class JoinedGrid:
    """The first grid up to its last epoch, then the second, which is armed well before the stop because its
    first epoch must lie a period ahead of the writer when it is armed."""

    def __init__(self, one, last_one, two):
        self.one, self.last_one, self.two = one, last_one, two
        self.first_index = one.first_index

    def tick(self, index):
        return self.one.tick(index) if index <= self.last_one else self.two.tick(index)

    def first_at_or_after(self, tick):
        index = self.first_index
        while tick_before(self.tick(index), tick):
            index += 1
        return index


def late_switch(dumps, earliest):
    """The first dump at or after block earliest in the last samples of its block, with the stamp that makes it
    the switch dump of a 1 ms commit (two blocks after the dump before it)."""
    previous = None
    for block, sample, _ in dumps:
        if previous is not None and block >= earliest and sample >= 512 - LATE_SAMPLES and previous + 2 < block:
            return previous + 2, block
        previous = block
    raise SystemExit(f"no dump in the last {LATE_SAMPLES} samples of a block after block {earliest}")


def main():
    args = arguments()
    grid_one = EpochGrid(first=45000, period=40920)
    last_one = grid_one.first_index + FIRST_EPOCHS - 1
    earliest = (grid_one.tick(last_one) >> 9) + GRID_MARGIN
    words, truth = make_samples(args.out, args.seed, 16.0)
    ram = truth_ram(truth)
    plan = plan_channel(truth, "L1CA-A", chan=CHAN, engine=0, block=8)
    new = bank_of(plan, spacing=NEW_SPACING)

    # The commit and the block of its switching burst, then the run up to the stop
    reference = Chain(words, ram, grid_one, [plan])
    reference.run(earliest + 400)
    stamp, switch = late_switch(reference.runs[CHAN].dumps, earliest)
    free = Chain(words, ram, grid_one, [replace(plan, commits=[CommitPlan(stamp, new)])])
    report = free.run(switch + 4)[CHAN].commits[0]
    if report.switch_block != switch or report.complete_block != switch + 1:
        raise SystemExit(f"commit at block {stamp} does not complete one burst after its switch dump ({report})")
    halt = switch + 1
    restart = halt + START_AFTER
    grid_two = EpochGrid(first=512 * (restart + EPOCH_AFTER), period=40920, first_index=last_one + 1)
    grid = JoinedGrid(grid_one, last_one, grid_two)
    first = Chain(words, ram, grid, [replace(plan, commits=[CommitPlan(stamp, new)], stop_block=halt)])
    run = first.run(halt + 4)[CHAN]
    report = run.commits[0]
    if report.outcome != OUTCOME_COMMITTED or run.status & STATUS_BANK:
        raise SystemExit(f"the model does not complete the commit at the stop ({report}, 0x{run.status:x})")
    units = first.epoch_units(last_one)

    # Snapshot of the halted channel: its last context, with the new bank active, for either block it may be
    # stamped for
    state, car_fw, code_fw = run.final
    generator = CodeGenerator(new.code, ram)
    snap_block = halt + SNAP_AFTER
    images = {block: snapshot_image(generator, state, car_fw, code_fw, block, first.loop.states[CHAN])
              for block in (snap_block, snap_block + 1)}
    lines = [f"Q {len(images)} 1"]
    for block, image in images.items():
        lines += [f"{beat:032x}" for beat in snapshot_record(CHAN, 0, block, image, state=STATE_HALTED, bank=0)]
    (args.out / "snap_expect.txt").write_text("\n".join(lines) + "\n")

    # The channel started again from that image: the start makes the shadow (bank 1, copied forward from the
    # new configuration) active and loads the image's loop state
    image = images[snap_block]
    second = replace(plan, spacing=NEW_SPACING, image=image.state, block=restart, bank=1)
    chain_two = SnapshotChain(words, ram, grid, [second], [Restore(CHAN, restart, image=image)])
    last_two = grid_two.first_index + SECOND_EPOCHS - 1
    last_block = (grid_two.tick(last_two) >> 9) + 1
    chain_two.run(last_block)
    units_two = chain_two.epoch_units(last_two, first_index=grid_two.first_index)
    print(f"model: dump count checked at {first.check_dump_count()} and {chain_two.check_dump_count()} latches")

    script = Script()
    script.add("I")
    script.add("G", 2)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.add("SO", SNAP_RING_BASE, SNAP_RING_SIZE)
    script.grid(grid_one)
    script.start_channels([plan], grid_one)
    script.add("T", grid_one.tick(last_one - 1) + 4096)
    script.write(EPOCH_CTRL, 0)
    script.add("U", len(units), UNIT_WAIT)
    script.read(regs.NEXT_INDEX, grid_two.first_index)
    script.grid(grid_two)

    script.note(f"commit of channel {CHAN} stamped for block {stamp}, switch dump in block {switch}")
    script.program_channel(replace(plan, spacing=NEW_SPACING))
    script.add("CB", CHAN, CMD_COMMIT, stamp, 0)
    script.note(f"stop of channel {CHAN} once block {switch} is complete")
    script.add("B", halt, 0, 1)
    script.write(regs.channel(CHAN, regs.CMD), CMD_STOP)
    script.add("K", 4000)
    script.read(regs.channel(CHAN, regs.STATUS), run.status, STATUS_CHECKED)
    if run.status & (STATUS_CHECKED & ~0x7F) != STATUS_DONE:
        raise SystemExit(f"model status 0x{run.status:x} after the stop")
    script.read(regs.channel(CHAN, RESULT), report.result_word())
    script.read(regs.channel(CHAN, TARGET), report.target)
    script.read(regs.channel(CHAN, RCFG_STATE), 0, RCFG_BUSY)
    script.read(regs.channel(CHAN, regs.SPACING), NEW_SPACING)
    script.write(regs.channel(CHAN, regs.STATUS), STICKY)

    script.note(f"snapshot of halted channel {CHAN} at block {snap_block}")
    snapshot_now(script, CHAN, snap_block)
    script.add("SW", 1, 20000)
    script.read(regs.channel(CHAN, RCFG_STATE), 0, RCFG_BUSY)

    script.note(f"start of channel {CHAN} from the snapshot at block {restart}")
    script.restore_slot(image)
    script.start(second, chain_two.runs[CHAN].next_epoch)
    script.add("N", (grid_two.tick(last_two) - 512 * restart + 8192) * CYCLES_PER_TICK)
    script.read(regs.channel(CHAN, regs.STATUS), 0x2 | STATUS_BANK, STATUS_CHECKED)
    script.add("SE", 0)
    script.save(args.out / "script.txt")
    save_units(args.out / "expect.txt", units + units_two)
    (args.out / "model_trace.txt").write_text("\n".join(first.trace + chain_two.trace) + "\n")
    print(f"scenario: commit stamped {stamp}, target {report.target}, switch dump in block {switch} at sample "
          f"{report.switch_sample}, stop at block {halt}, snapshot at {snap_block}, start at {restart}, "
          f"{len(units) + len(units_two)} epochs")


if __name__ == "__main__":
    main()
