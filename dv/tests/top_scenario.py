"""Scenarios of the top-level tests: sample files, register script and expected records from the model."""

import argparse
import os
import subprocess
import sys
from dataclasses import replace
from pathlib import Path

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[2]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "gen"))

from lfg_model import codes, records, regs  # noqa: E402
from lfg_model.meas import EpochGrid  # noqa: E402
from lfg_model.loop import COMPONENT_PILOT  # noqa: E402
from lfg_model.top import (Chain, ChannelPlan, MODE_NAMES, Script, load_samples, loop_config,  # noqa: E402
                           save_units, truth_image, truth_ram)
from lfg_model.ring import TICK_MASK, tick_before  # noqa: E402
import lfg_samples  # noqa: E402

OBS_RING_BASE = 0x80_0000_0000
OBS_RING_SIZE = 0x1_0000
CYCLES_PER_TICK = 11


def arguments(first_release=False):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--epochs", type=int, default=20)
    parser.add_argument("--seed", type=int, default=int(os.environ.get("LFG_SEED", "1")))
    parser.add_argument("--out", type=Path, default=Path("."))
    if first_release:
        parser.add_argument("--first-release", action="store_true",
                            help="release 1.0's form at full size, with its channel numbers and spans")
    return parser.parse_args()


def channel_numbers(args, first_release):
    """The scenario's channel numbers, or release 1.0's where --first-release asks for them."""
    table = first_release if getattr(args, "first_release", False) else {}
    return lambda number: table.get(number, number)


def make_samples(out, seed, milliseconds, cn0=None):
    """The generator's files; cn0 moves satellites (name to dB-Hz) to another C/N0."""
    command = [sys.executable, str(REPO / "dv" / "gen" / "lfg_samples.py"), "--seed", str(seed), "--ms",
               f"{milliseconds:.3f}", "--out", str(out)]
    for name, value in (cn0 or {}).items():
        command += ["--cn0", f"{name}:{value}"]
    subprocess.run(command, check=True)
    return load_samples(out)


def satellite(truth, name):
    return next(item for item in truth["satellites"] if item["name"] == name)


def plan_channel(truth, name, chan, engine, block, component=0, spacing=16384, integration_ms=1.0,
                 source_lead=20000, side_peak=False):
    """A channel on one component of a satellite, started on a block from an image taken earlier."""
    item = satellite(truth, name)
    part = item["components"][component]
    config = codes.config_from_dict(part["code"])
    pilot = 0 if part["periods_per_bit"] else 1
    loop = loop_config(item["mode"], pilot, integration_ms, part["periods_per_bit"], side_peak)
    image = truth_image(item, component, max(0, 512 * block - source_lead), lfg_samples.nco_start)
    return ChannelPlan(chan=chan, band=item["band"], engine=engine, mode=MODE_NAMES[item["mode"]],
                       spacing=spacing, code=config, loop=loop, image=image, block=block)


def lock_smoothing(plan, lock_shift):
    return replace(plan, loop=replace(plan.loop, lock_shift=lock_shift))


def lock_marks(run, grid):
    """(epoch, tick, phase lock, slips) of every record of a channel in the model."""
    return [(epoch, grid.tick(epoch), obs["lock"] & 1, obs["slips"]) for epoch, obs in sorted(run.observables.items())]


def lock_to_end(marks):
    """Why the records do not show phase lock from some epoch to the last with no slip, or None when they do."""
    first = next((number for number, mark in enumerate(marks) if mark[2]), None)
    if first is None:
        return "no phase lock"
    bad = [mark for mark in marks[first:] if not mark[2] or mark[3] != marks[first][3]]
    if bad:
        return f"lock {bad[0][2]} and {bad[0][3]} slips at epoch {bad[0][0]}"
    return None


def check_pilot_lock(chain, grid, chans=None):
    """Stops the scenario unless the model's records of every pilot channel (or of chans) show phase lock from
    some epoch to the last with no slip. The testbench compares the design's lock fields to these records."""
    if chans is None:
        chans = [chan for chan, run in chain.runs.items() if run.plan.loop.component == COMPONENT_PILOT]
    if not chans or any(chan not in chain.runs for chan in chans):
        raise SystemExit(f"scenario error: pilot channels {chans} are not all in the model's runs")
    runs = {chan: chain.runs[chan] for chan in chans}
    failures = []
    for chan, run in sorted(runs.items()):
        marks = lock_marks(run, grid)
        print(f"model: pilot channel {chan} lock " + "".join(str(mark[2]) for mark in marks)
              + f", slips {marks[-1][3] if marks else None}")
        reason = lock_to_end(marks) if marks else "no records"
        if reason:
            failures.append(f"channel {chan}: {reason}")
    if failures:
        raise SystemExit("the model shows no held phase lock on the pilots: " + "; ".join(failures))


def build(out, words, truth, grid, plans, epochs, ring_size=OBS_RING_SIZE, extra=None, first_block=0):
    """Runs the model and writes script.txt and expect.txt; returns the chain.

    The sample files start at block first_block of receiver time (see Chain)."""
    ram = truth_ram(truth)
    last_index = grid.first_index + epochs - 1
    last_tick = grid.tick(last_index)
    span = (last_tick - 512 * first_block) & TICK_MASK
    last_block = first_block + min(len(words[0]) // 8 - 1, (span >> 9) + 1)
    chain = Chain(words, ram, grid, plans, first_block)
    chain.run(last_block)
    print(f"dumps equal the periods elapsed at {chain.check_dump_count()} latches")
    units = chain.epoch_units(last_index)
    save_units(out / "expect.txt", units)
    (out / "model_trace.txt").write_text("\n".join(chain.trace) + "\n")

    script = Script()
    script.add("I")
    script.add("O", OBS_RING_BASE, ring_size)
    script.grid(grid)
    loaded = set()
    for plan in plans:
        if plan.code.source and plan.code.mem_base not in loaded:
            script.load_code_ram(ram, plan.code)
            loaded.add(plan.code.mem_base)
        script.program_channel(plan)
    if extra:
        extra(script, chain)
    for plan in sorted(plans, key=lambda item: item.block):
        script.restore_slot(plan.image)
        script.start(plan, chain.runs[plan.chan].next_epoch)
    script.add("N", (span + 4096) * CYCLES_PER_TICK)
    script.save(out / "script.txt")
    print(f"scenario: {len(plans)} channels, epochs {grid.first_index} to {last_index}, last tick {last_tick}, "
          f"{sum(len(u[2]) for u in units)} beats expected")
    return chain


def milliseconds_for(grid, epochs):
    return (grid.tick(grid.first_index + epochs - 1) + 3 * 512) / 40920.0 + 0.1


def header_unit(grid, plans, index, drops=0, runs=None):
    """Expected header of one epoch, for runs whose records the model predicts for a few channels only.

    Members are the channels whose first block starts at or before the epoch tick, as in the model's epoch
    units, with tick comparisons modulo 2^48. Records of the channels in runs are listed by their position in
    the unit."""
    tick = grid.tick(index)
    members = sorted(plan.chan for plan in plans if not tick_before(tick, (512 * plan.block) & TICK_MASK))
    mask = sum(1 << chan for chan in members)
    header = records.EPOCH_HEADER.encode(count=len(members), tick=tick, epoch=index, drops=drops, mask=mask)
    checked = []
    for position, chan in enumerate(members):
        if runs and chan in runs:
            checked.append((position, records.OBSERVABLE.encode(**runs[chan].observables[index])))
    return index, tick, 2 + 2 * len(members), header, checked


def header_units(grid, plans, first_index, last_index, runs=None):
    return [header_unit(grid, plans, index, 0, runs) for index in range(first_index, last_index + 1)]


def save_headers(path, units):
    """Header-only expectations: the unit length and the two header beats, then each listed record."""
    lines = []
    for _, _, length, header, checked in units:
        lines.append(f"H {length}")
        lines += [f"{beat:032x}" for beat in header]
        for position, beats in checked:
            lines.append(f"C {position}")
            lines += [f"{beat:032x}" for beat in beats]
    Path(path).write_text("\n".join(lines) + "\n")
