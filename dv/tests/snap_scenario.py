"""Snapshot, restore and handover steps of the top-level tests, with the model's expected snapshot records."""

from pathlib import Path

from top_scenario import CYCLES_PER_TICK, OBS_RING_BASE, TICK_MASK, regs, save_units, truth_ram  # noqa: F401

from lfg_model.snapshot import Restore, Snapshot, SnapshotChain, snapshot_record

SNAP_RING_BASE = 0x80_0002_0000
SNAP_RING_SIZE = 0x4000
SNAP_CMD = 0xE4
RCFG_STATE = 0xE8
SNAP_QUEUED = 1 << 4


class Requests:
    """Snapshot requests in the order the script makes them, each with its candidate blocks."""

    def __init__(self):
        self.items = []

    def add(self, chan, blocks, arrives=True, **header):
        self.items.append((chan, list(blocks), arrives, header))
        return len(self.items) - 1

    def model_requests(self):
        wanted = {(chan, block) for chan, blocks, _, _ in self.items for block in blocks}
        return [Snapshot(chan, block) for chan, block in sorted(wanted)]

    def save(self, path, chain):
        lines = []
        for chan, blocks, arrives, header in self.items:
            lines.append(f"Q {len(blocks)} {int(arrives)}")
            for block in blocks:
                beats = snapshot_record(chan, header.get("source", 0), block, chain.images[(chan, block)],
                                        **{key: value for key, value in header.items() if key != "source"})
                lines += [f"{beat:032x}" for beat in beats]
        Path(path).write_text("\n".join(lines) + "\n")


def write_image(script, image):
    for index, value in enumerate(image.words()):
        script.write(regs.RESTORE_SLOT + 4 * index, value)


def snapshot_now(script, chan, block):
    """Software snapshot asked early in block - 1, so that it is stamped for block when the sequencer is idle."""
    script.add("B", block - 1, 1, 5)
    script.write(regs.channel(chan, SNAP_CMD), 1)


def restore_at(script, chain, chan, block, image):
    """Restore of a tracking channel stamped for block, keeping its next epoch index."""
    write_image(script, image)
    script.add("B", block - 1, 1, 5)
    script.add("S", chan, 1, block, chain.grid.first_at_or_after((512 * block) & TICK_MASK))


def run_model(words, truth, grid, plans, requests, restores, last_index, first_block=0):
    """Runs the chain with the snapshots and restores; returns it with its expected epoch units."""
    last_tick = grid.tick(last_index)
    span = (last_tick - 512 * first_block) & TICK_MASK
    last_block = first_block + min(len(words[0]) // 8 - 1, (span >> 9) + 1)
    chain = SnapshotChain(words, truth_ram(truth), grid, plans, requests.model_requests() + list(restores),
                          first_block)
    chain.run(last_block)
    return chain, chain.epoch_units(last_index), span


def save_expected(out, chain, units, requests):
    save_units(out / "expect.txt", units)
    requests.save(out / "snap_expect.txt", chain)
    (out / "model_trace.txt").write_text("\n".join(chain.trace) + "\n")
    checked = chain.check_invariant()
    print(f"accumulator invariant holds at {checked} latches, dumps equal the periods elapsed at "
          f"{chain.check_dump_count()}")
    return checked


def wait_all(script, span):
    script.add("N", (span + 4096) * CYCLES_PER_TICK)

