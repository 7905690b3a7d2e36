"""Two-bit scenarios of the top-level tests: level files, the gain loop closed through the bench front end,
width and gain writes at stamped blocks, and the gain port words and ticks the model expects."""

import json
import math
import shutil
import subprocess
import sys
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, REPO, Chain, Script, lfg_samples,  # noqa: F401
                          load_samples, lock_marks, lock_smoothing, regs, save_units, truth_ram)
from lfg_model.frontend import LEVEL_SCALE, load_levels, load_threshold_table, threshold_table
from lfg_model.gain import GAIN_CFG_RESET, MODE_AUTO, RESET_WORD, GainConfig, GainLoop, Write, run_closed_loop
from lfg_model.rcfg import CMD_COMMIT
from lfg_model.ring import BLOCK_MASK, SAMPLES_PER_BLOCK, pack_words

SAMPLE_RATE = 40.92e6
GAIN_EXPECT = "gain_expect.txt"
GAIN_MODEL = "gain_model.txt"
SAMPLE_FILES = ("band0.hex", "band1.hex", "band0_levels.hex", "band1_levels.hex", "gain_threshold.hex",
                "truth.json")
AUTO = GainConfig.from_registers(GAIN_CFG_RESET | MODE_AUTO)

def page(band, name):
    return regs.BAND_PAGE_BASE + regs.BAND_PAGE_STRIDE * band + regs.BAND_PAGE_REGS[name]


def make_level_samples(out, seed, milliseconds, steps=()):
    """Sign files, level files and the threshold table; returns sign words, truth, levels per band and table."""
    out = Path(out)
    command = [sys.executable, str(REPO / "dv" / "gen" / "lfg_samples.py"), "--seed", str(seed), "--ms",
               f"{milliseconds:.3f}", "--out", str(out), "--levels"]
    for tick, step_db, band in steps:
        command += ["--step", f"{tick}:{step_db}" + ("" if band is None else f":{band}")]
    subprocess.run(command, check=True)
    words, truth = load_samples(out)
    levels = [load_levels(out / f"band{band}_levels.hex") for band in range(2)]
    table = load_threshold_table(out / "gain_threshold.hex")
    return words, truth, levels, table


def make_level_samples_at(out, seed, milliseconds, cn0, steps=()):
    """The generator's files for its own scenario with some satellites moved to another C/N0 (name to dB-Hz).

    The codes, data bits and noise are those of the same seed, because the C/N0 only scales the signal. Returns
    what make_level_samples returns."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(seed)
    satellites, ram = lfg_samples.default_scenario(rng)
    for item in satellites:
        item["cn0"] = cn0.get(item["name"], item["cn0"])
    samples = math.ceil(milliseconds * 1e-3 * SAMPLE_RATE / SAMPLES_PER_BLOCK) * SAMPLES_PER_BLOCK
    streams, levels = lfg_samples.generate_streams(satellites, ram, samples, seed, steps)
    for band, (sign_i, sign_q) in enumerate(streams):
        (out / f"band{band}.hex").write_text("".join(f"{word:032x}\n" for word in pack_words(sign_i, sign_q)))
        words = lfg_samples.level_words(*levels[band])
        (out / f"band{band}_levels.hex").write_text("".join(f"{word:08x}\n" for word in words))
    (out / "gain_threshold.hex").write_text("".join(f"{value:05x}\n" for value in threshold_table()))
    record = {"seed": seed, "sample_rate": SAMPLE_RATE, "samples": samples,
              "satellites": lfg_samples.truth(satellites, ram), "level_scale": LEVEL_SCALE,
              "level_steps": [{"tick": tick, "db": step_db, "band": band} for tick, step_db, band in steps]}
    (out / "truth.json").write_text(json.dumps(record, indent=1) + "\n")
    words, truth = load_samples(out)
    levels = [load_levels(out / f"band{band}_levels.hex") for band in range(2)]
    return words, truth, levels, load_threshold_table(out / "gain_threshold.hex")


def lock_held(marks, before_tick, until_tick):
    """Why the records do not show phase lock set before before_tick and held with no slip up to until_tick, or
    None when they do."""
    locked = [mark for mark in marks if mark[2] and mark[1] < before_tick]
    if not locked:
        return f"no phase lock before tick {before_tick}"
    span = [mark for mark in marks if locked[0][1] <= mark[1]]
    if span[-1][1] < until_tick:
        return f"no record at or after tick {until_tick}"
    bad = [mark for mark in span if not mark[2] or mark[3] != locked[0][3]]
    if bad:
        return f"lock {bad[0][2]} and {bad[0][3]} slips at epoch {bad[0][0]}"
    return None


def copy_samples(source, target):
    target.mkdir(parents=True, exist_ok=True)
    for name in SAMPLE_FILES:
        shutil.copy(Path(source) / name, target / name)


def milliseconds_to(tick):
    return (tick + 3 * SAMPLES_PER_BLOCK) / 40920.0 + 0.1


@dataclass
class GainWrite:
    """Gain registers written while block - 1 fills, with the configuration they leave in force."""

    block: int
    config: GainConfig
    cfg: bool = True
    limit: bool = False
    manual: bool = False
    delay: int = 0
    at_sample: int = None

    def lines(self, script, band):
        cfg, limit, manual = self.config.registers()
        if self.cfg:
            script.write(page(band, "GAIN_CFG"), cfg)
        if self.limit:
            script.write(page(band, "GAIN_LIMIT"), limit)
        if self.manual:
            script.write(page(band, "GAIN_MANUAL"), manual)


@dataclass
class Band:
    """What software does to one band's width and gain pages, each at its B_eff."""

    gain: list = field(default_factory=list)
    widths: list = field(default_factory=list)


def gain_runs(levels, table, bands, first_word=0, loops=None, port_words=None, restart=True):
    """The closed loop of each band over its whole level file."""
    runs = []
    for band, (values_i, values_q) in enumerate(levels):
        loop = GainLoop() if loops is None else loops[band]
        writes = [Write(item.block, item.config) for item in bands[band].gain]
        port = RESET_WORD if port_words is None else port_words[band]
        runs.append(run_closed_loop(values_i, values_q, loop, first_word, writes, port, restart, table))
    return runs


def port_changes(run, initial=RESET_WORD, last_tick=None):
    """(tick, word) of every change of the port, from the words sent and their apply ticks."""
    changes = []
    current = initial
    for sent in sorted(run.sent, key=lambda item: item.apply_tick):
        if last_tick is not None and sent.apply_tick > last_tick:
            break
        if sent.word != current:
            changes.append((sent.apply_tick, sent.word))
            current = sent.word
    return changes


def save_gain_expect(path, entries):
    """Expected port log: band, running, tick and word per line, as the front end writes its log."""
    lines = [f"{band} {running} {tick} {word}" for band, running, tick, word in entries]
    Path(path).write_text("\n".join(lines) + "\n")


def save_gain_model(path, runs, offset=0):
    """Words sent (S band decided word apply_tick) and windows (M band last_word count word) of each band, for
    the compare step's check of logged register reads."""
    lines = []
    for band, run in enumerate(runs):
        lines += [f"S {band} {sent.decided + offset} {sent.word} {sent.apply_tick + 64 * offset}"
                  for sent in run.sent]
        lines += [f"M {band} {window.last_word + offset} {window.count} {window.word}" for window in run.windows]
    Path(path).write_text("\n".join(lines) + "\n")


def power_up_entries(runs):
    """The reset word at power-up, then every change the model predicts."""
    entries = []
    for band, run in enumerate(runs):
        entries.append((band, 0, 0, RESET_WORD))
        entries += [(band, 1, tick, word) for tick, word in port_changes(run)]
    return entries


def two_bit_words(runs):
    return [list(run.sample_words()) for run in runs]


def widths_of(bands):
    return {band: list(item.widths) for band, item in enumerate(bands)}


def gain_window_summary(run, count=4):
    words = [window.word for window in run.windows]
    return f"{len(run.windows)} windows, {len(run.sent)} words sent, last words {words[-count:]}"


class Events:
    """Script lines placed by block: width and gain writes, starts and commits, each while block - 1 fills."""

    def __init__(self):
        self.items = []

    def add(self, block, order, before, during):
        """before runs ahead of the wait for the block, during after it."""
        self.items.append((block, order, len(self.items), before, during))

    def emit(self, script):
        for block, _, _, before, during in sorted(self.items, key=lambda item: item[:3]):
            before(script)
            during(script)


def gain_events(events, bands, reads=True):
    for band, item in enumerate(bands):
        for write in item.gain:
            def during(script, band=band, write=write):
                if write.at_sample is not None:
                    script.add("GT", write.at_sample)
                else:
                    script.add("B", (write.block - 1) & BLOCK_MASK, 1, 5)
                if write.delay:
                    script.add("K", write.delay)
                write.lines(script, band)
                if reads:
                    script.read(page(band, "GAIN_STAMP_LO"), write.block & 0xFFFFFFFF)
            events.add(write.block, 1, lambda script: None, during)
        for block, width in item.widths:
            def during(script, band=band, block=block, width=width):
                script.add("B", (block - 1) & BLOCK_MASK, 1, 5)
                script.write(page(band, "WIDTH"), 1 if width == 2 else 0)
                if reads:
                    script.read(page(band, "WIDTH_STAMP_LO"), block & 0xFFFFFFFF)
            events.add(block, 0, lambda script: None, during)


def start_events(events, plans, chain):
    for plan in plans:
        def before(script, plan=plan):
            script.restore_slot(plan.image)

        def during(script, plan=plan):
            script.start(plan, chain.runs[plan.chan].next_epoch)
        events.add(plan.block, 2, before, during)


def commit_events(events, plans):
    """Commits of the plans: the shadow bank is written ahead, the commit while block - 1 fills."""
    for plan in plans:
        for commit in plan.commits:
            def before(script, plan=plan, commit=commit):
                shadow = replace(plan, engine=commit.config.engine, mode=commit.config.mode,
                                 spacing=commit.config.spacing, code=commit.config.code, loop=commit.config.loop)
                script.program_channel(shadow)

            def during(script, plan=plan, commit=commit):
                script.add("CB", plan.chan, CMD_COMMIT, commit.block & BLOCK_MASK, 0)
            events.add(commit.block, 3, before, during)


def build(out, words, truth, grid, plans, epochs, bands, runs, extra_events=None, record_file=None,
          apb_gap=2, final=None, with_commits=True):
    """Runs the model on the two-bit words and writes script.txt, expect.txt and gain_expect.txt."""
    out = Path(out)
    ram = truth_ram(truth)
    if not with_commits:
        plans = [replace(plan, commits=[]) for plan in plans]
    last_index = grid.first_index + epochs - 1
    last_tick = grid.tick(last_index)
    last_block = min(len(words[0]) // 8 - 1, (last_tick >> 9) + 1)
    chain = Chain(words, ram, grid, plans, 0, widths_of(bands))
    chain.run(last_block)
    print(f"dumps equal the periods elapsed at {chain.check_dump_count()} latches")
    units = chain.epoch_units(last_index)
    save_units(out / "expect.txt", units)
    (out / "model_trace.txt").write_text("\n".join(chain.trace) + "\n")
    save_gain_expect(out / GAIN_EXPECT, power_up_entries(runs))
    save_gain_model(out / GAIN_MODEL, runs)

    script = Script()
    script.add("I")
    script.add("G", apb_gap)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    if record_file:
        script.add("RF", record_file)
    script.grid(grid)
    loaded = set()
    for plan in plans:
        codes_used = [plan.code] + [commit.config.code for commit in plan.commits]
        for code in codes_used:
            if code.source and code.mem_base not in loaded:
                script.load_code_ram(ram, code)
                loaded.add(code.mem_base)
        script.program_channel(plan)
    events = Events()
    gain_events(events, bands)
    start_events(events, plans, chain)
    commit_events(events, plans)
    if extra_events:
        extra_events(events, chain)
    events.emit(script)
    script.add("N", ((last_tick - 512 * min(plan.block for plan in plans)) + 8192) * CYCLES_PER_TICK)
    if final:
        final(script, chain)
    script.save(out / "script.txt")
    for band, run in enumerate(runs):
        print(f"band {band}: {gain_window_summary(run)}, {len(port_changes(run))} port changes")
    print(f"scenario: {len(plans)} channels, epochs {grid.first_index} to {last_index}, last tick {last_tick}, "
          f"{sum(len(unit[2]) for unit in units)} beats expected")
    return chain
