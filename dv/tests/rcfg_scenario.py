"""Reconfiguration scenarios of the top-level tests: commits in the script, expected records and status."""

import shutil
from dataclasses import dataclass, field, replace
from pathlib import Path

from top_scenario import (CYCLES_PER_TICK, OBS_RING_BASE, OBS_RING_SIZE, Chain, EpochGrid, Script, codes,  # noqa
                          header_units, load_samples, loop_config, make_samples, milliseconds_for, plan_channel,
                          regs, satellite, save_headers, save_units, truth_ram)
from lfg_model.code import RATE_SAME
from lfg_model.loop import gain_register
from lfg_model.rcfg import (CMD_COMMIT, CMD_GUARDED, CMD_STOP, DECIDE_PERIOD, GUARD_CFG, OUTCOME_PASSED,
                            OUTCOME_ROLLED_BACK, RCFG_STATE, RESULT, ROLLBACK_HI, ROLLBACK_LO, STATUS_CHECKED,
                            TARGET, ChannelConfig, CommitPlan)
from lfg_model.ring import BLOCK_MASK, TICK_MASK
from lfg_model.snapshot import Image, Restore, Snapshot, SnapshotChain

READY_MARGIN = 2
# Phase lock is set about 17 ms after a start, so a locked start takes its loop state from a model run to here
LOCK_BLOCK = 1500
LOCK_MILLISECONDS = 512 * (LOCK_BLOCK + 8) / 40920.0
LATE_MILLISECONDS = 34.0

SAMPLE_RATE = 40.92e6
RECORD_FILE = "records.txt"


@dataclass
class Stop:
    chan: int
    block: int


@dataclass
class Refused:
    """A commit the block must refuse with PSLVERR, written while the writer is in block - 1."""

    chan: int
    command: int
    block: int


@dataclass
class Scenario:
    grid: EpochGrid
    plans: list
    epochs: int
    commits: dict = field(default_factory=dict)
    delays: dict = field(default_factory=dict)
    stops: list = field(default_factory=list)
    refused: list = field(default_factory=list)
    header_only: bool = False
    apb_gap: int = 2
    on_dump: bool = False
    restores: list = field(default_factory=list)
    milliseconds: float = 0.0
    cn0: dict = field(default_factory=dict)


def bank_of(plan, **changes):
    """The plan's configuration as a bank, with some fields changed."""
    return replace(ChannelConfig(plan.engine, plan.mode, plan.spacing, plan.code, plan.loop), **changes)


def fast_lock(plan):
    """A lock indicator smoothed over four integrations, so phase lock is set about 17 ms after a start."""
    return replace(plan, loop=replace(plan.loop, lock_shift=2))


def loop_gains(config, mode, integration_ms, pll_hz=10.0, order=3):
    """Loop registers for a PLL bandwidth and order, as the loop processor section derives them."""
    period_ms = {"bpsk1": 1.0, "boc11": 4.0, "bpsk10": 1.0}[mode]
    t = integration_ms * 1e-3
    u = 2 ** 24 / SAMPLE_RATE
    if order == 1:
        w = 4 * pll_hz
        gains = dict(pll_k1=gain_register(w * u), pll_k2=(0, 0), pll_k3=(0, 0),
                     fll_k1=gain_register(4 * 10.0 * u), fll_k2=(0, 0))
    elif order == 2:
        w = pll_hz / 0.53
        gains = dict(pll_k1=gain_register(1.414 * w * u), pll_k2=gain_register(w * w * t * u), pll_k3=(0, 0),
                     fll_k1=gain_register(4 * 10.0 * u), fll_k2=(0, 0))
    else:
        w = pll_hz / 0.7845
        v = 10.0 / 0.53
        gains = dict(pll_k1=gain_register(2.4 * w * u), pll_k2=gain_register(1.1 * w * w * t * u),
                     pll_k3=gain_register(min(w ** 3 * t * t * u * 2 ** 16, 65535.0)),
                     fll_k1=gain_register(1.414 * v * u), fll_k2=gain_register(min(v * v * t * u * 2 ** 16, 65535.0)))
    lengths = (1, 2, 4, 5, 10, 20)
    return replace(config, order=order, int_code=lengths.index(max(1, round(integration_ms / period_ms))),
                   **gains)


def component_bank(truth, plan, name, component, **changes):
    """A bank that tracks another signal component (its code and loop), on the plan's band and engine."""
    item = satellite(truth, name)
    part = item["components"][component]
    mode = {"bpsk1": regs.SIG_BPSK1, "boc11": regs.SIG_BOC11, "bpsk10": regs.SIG_BPSK10}[item["mode"]]
    loop = loop_config(item["mode"], 0 if part["periods_per_bit"] else 1, 1.0, part["periods_per_bit"])
    return replace(ChannelConfig(plan.engine, mode, plan.spacing, codes.config_from_dict(part["code"]), loop),
                   **changes)


def late_stamp(dumps, earliest, last_samples, avoid=()):
    """A stamp at or after earliest that makes the first dump after it, one in the last samples of its block and
    not on a sample in avoid, the switch dump."""
    previous = None
    for block, sample, _ in dumps:
        stamp = max(earliest, (previous or 0) + 2)
        if sample >= 512 - last_samples and sample not in avoid and previous is not None and stamp < block:
            return stamp
        previous = block
    raise ValueError("no late dump found")


def run_model(words, truth, scenario, with_commits):
    plans = [replace(plan, commits=scenario.commits.get(plan.chan, []) if with_commits else [])
             for plan in scenario.plans]
    stops = {stop.chan: stop.block for stop in scenario.stops}
    plans = [replace(plan, stop_block=stops.get(plan.chan, plan.stop_block)) for plan in plans]
    last_index = scenario.grid.first_index + scenario.epochs - 1
    last_tick = scenario.grid.tick(last_index)
    last_block = min(len(words[0]) // 8 - 1, (last_tick >> 9) + 1)
    if scenario.restores:
        chain = SnapshotChain(words, truth_ram(truth), scenario.grid, plans, scenario.restores)
    else:
        chain = Chain(words, truth_ram(truth), scenario.grid, plans)
    if scenario.header_only:
        checked = [plan for plan in plans if plan.commits or plan.chan in scenario.commits]
        chain = Chain(words, truth_ram(truth), scenario.grid, checked)
    chain.run(last_block)
    chain.check_dump_count()
    return chain, plans, last_index, last_tick


def write_script(path, scenario, chain, plans, last_tick, truth, with_commits, ready):
    script = Script()
    script.add("I")
    script.add("G", scenario.apb_gap)
    script.add("O", OBS_RING_BASE, OBS_RING_SIZE)
    script.add("RF", RECORD_FILE)
    script.grid(scenario.grid)
    ram = truth_ram(truth)
    loaded = set()

    def load(code):
        if code.source and code.mem_base not in loaded:
            script.load_code_ram(ram, code)
            loaded.add(code.mem_base)

    for plan in plans:
        load(plan.code)
        script.program_channel(plan)
    for plan in sorted(plans, key=lambda item: item.block):
        script.restore_slot(plan.image)
        script.start(plan, scenario.grid.first_at_or_after(512 * plan.block))
    for restore in sorted(scenario.restores, key=lambda item: item.block):
        script.restore_slot(restore.image)
        script.add("B", (restore.block - 1) & BLOCK_MASK, 1, 5)
        script.add("S", restore.chan, 1, restore.block & BLOCK_MASK,
                   scenario.grid.first_at_or_after((512 * restore.block) & TICK_MASK))

    # Commits, refusals and stops in block order. Both runs write the same shadow banks, and only the run with
    # commits issues them.
    events = []
    for chan, commits in scenario.commits.items():
        plan = next(item for item in plans if item.chan == chan)
        for index, commit in enumerate(commits):
            events.append((commit.block, 1, chan, index, plan, commit))
    for item in scenario.refused:
        events.append((item.block, 0, item.chan, 0, None, item))
    for stop in scenario.stops:
        events.append((stop.block, 2, stop.chan, 0, None, stop))
    for block, kind, chan, index, plan, item in sorted(events, key=lambda event: event[:4]):
        if kind == 1:
            # Banked writes answer PSLVERR until the channel's previous commit has ended and been copied forward
            if (chan, index) in ready:
                script.add("T", (512 * ready[(chan, index)]) & TICK_MASK)
            load(item.config.code)
            shadow = replace(plan, engine=item.config.engine, mode=item.config.mode, spacing=item.config.spacing,
                             code=item.config.code, loop=item.config.loop)
            script.program_channel(shadow)
            if item.guarded:
                script.write(regs.channel(chan, GUARD_CFG), item.guard_len | (int(item.guard_to_ring) << 8))
            if with_commits:
                command = CMD_GUARDED if item.guarded else CMD_COMMIT
                if scenario.on_dump:
                    # The bench waits for the dump burst's write-back instead of a delay into the block
                    script.add("CW", chan, command, block & BLOCK_MASK, 0)
                else:
                    script.add("CB", chan, command, block & BLOCK_MASK, scenario.delays.get((chan, index), 0))
        elif kind == 0 and with_commits:
            script.add("B", (block - 1) & BLOCK_MASK, 0, 7)
            script.add("E", regs.channel(chan, regs.CMD), item.command)
        elif kind == 2:
            script.add("B", (block - 1) & BLOCK_MASK, 0, 7)
            script.write(regs.channel(chan, regs.CMD), CMD_STOP)

    script.add("N", ((last_tick - 512 * min(plan.block for plan in plans)) + 8192) * CYCLES_PER_TICK)
    for plan in plans:
        if plan.chan in scenario.commits or any(stop.chan == plan.chan for stop in scenario.stops):
            status_reads(script, chain.runs.get(plan.chan), plan, with_commits)
    script.save(path)


def status_reads(script, run, plan, with_commits):
    """Channel status and reconfiguration registers against the model at the end of the run."""
    chan = plan.chan
    if not with_commits or not run.commits:
        halted = plan.stop_block is not None
        value = (3 if halted else 2) | (1 << 3) | (plan.engine << 4)
        script.read(regs.channel(chan, regs.STATUS), value, STATUS_CHECKED)
        return
    script.read(regs.channel(chan, regs.STATUS), run.status, STATUS_CHECKED)
    last = run.commits[-1]
    script.read(regs.channel(chan, regs.STAMP_LO), last.stamp & 0xFFFFFFFF)
    script.read(regs.channel(chan, regs.STAMP_HI), last.stamp >> 32)
    script.read(regs.channel(chan, TARGET), last.target)
    # RESULT changes only when a commit completes or ends, so a commit still pending leaves the last one's
    finished = [report for report in run.commits if report.finished()]
    script.read(regs.channel(chan, RESULT), finished[-1].result_word() if finished else 0)
    if last.outcome in (OUTCOME_PASSED, OUTCOME_ROLLED_BACK):
        script.read(regs.channel(chan, DECIDE_PERIOD), last.decide_period)
    if last.outcome == OUTCOME_ROLLED_BACK:
        script.read(regs.channel(chan, ROLLBACK_LO), last.rollback_block & 0xFFFFFFFF)
        script.read(regs.channel(chan, ROLLBACK_HI), last.rollback_block >> 32)
    if not run.status & ((1 << 5) | (1 << 6)):
        script.read(regs.channel(chan, RCFG_STATE), 0, 0x7F)


def build(out, seed, scenario, runs=("with", "without"), check=None):
    """Samples, scripts and expected records of each run; a run named without issues no commit. check, if
    given, is called with each run's name and model chain."""
    out = Path(out)
    first = out / runs[0]
    milliseconds = max(milliseconds_for(scenario.grid, scenario.epochs), scenario.milliseconds)
    words, truth = make_samples(first, seed, milliseconds, scenario.cn0)
    ready = ready_blocks(run_model(words, truth, scenario, True)[0], scenario)
    for run in runs:
        folder = out / run
        if folder != first:
            folder.mkdir(parents=True, exist_ok=True)
            for name in ("band0.hex", "band1.hex", "truth.json"):
                shutil.copy(first / name, folder / name)
        with_commits = run != "without"
        chain, plans, last_index, last_tick = run_model(words, truth, scenario, with_commits)
        if scenario.header_only:
            runs_checked = {chan: result for chan, result in chain.runs.items()}
            members = [replace(plan, stop_block=None) for plan in plans]
            save_headers(folder / "expect.txt", header_units(scenario.grid, members, scenario.grid.first_index,
                                                             last_index, runs_checked))
        else:
            save_units(folder / "expect.txt", chain.epoch_units(last_index))
        (folder / "model_trace.txt").write_text("\n".join(chain.trace) + "\n")
        write_script(folder / "script.txt", scenario, chain, plans, last_tick, truth, with_commits, ready)
        for chan, result in sorted(chain.runs.items()):
            for report in getattr(result, "commits", []):
                print(f"{run}: channel {chan} stamp {report.stamp} p0 {report.p0} target {report.target} "
                      f"switch block {report.switch_block} sample {report.switch_sample} "
                      f"complete {report.complete_block} outcome {report.outcome} counted {report.counted} "
                      f"rollback {report.rollback_block}")
        if check:
            check(run, chain)
    return words, truth


def build_late(out, seed, scenario_of, late, rate_change=False):
    """A test whose commits must each switch in the last samples of a block, and change the chip rate if asked."""
    words, truth = make_samples(Path(out) / "with", seed, LATE_MILLISECONDS)
    # The run takes the same samples, so that the switch dumps fall where they were placed
    current = replace(scenario_of(words, truth), milliseconds=LATE_MILLISECONDS)
    chain, _, _, _ = run_model(words, truth, current, True)
    for chan, run in chain.runs.items():
        for report in run.commits:
            if report.switch_sample is None or report.switch_sample < 512 - late:
                raise SystemExit(f"channel {chan}: switch dump at sample {report.switch_sample}, not in the last "
                                 f"{late}")
            if rate_change and report.rate == RATE_SAME:
                raise SystemExit(f"channel {chan}: the commit at block {report.stamp} keeps the chip rate")
    build(out, seed, current, runs=("with",))


def ready_blocks(chain, scenario):
    """For each later commit of a channel, the block from which its shadow bank can be written."""
    ready = {}
    for chan, commits in scenario.commits.items():
        reports = chain.runs[chan].commits
        for index in range(1, len(commits)):
            done = reports[index - 1].last_block()
            if done is None:
                raise ValueError(f"channel {chan}: commit {index - 1} has not ended before commit {index}")
            if done + READY_MARGIN >= commits[index].block - 1:
                raise ValueError(f"channel {chan}: commit {index} stamped too soon after block {done}")
            ready[(chan, index)] = done + READY_MARGIN
    return ready


def locked_restore(words, truth, grid, plan, name, block, component=0, lock_block=LOCK_BLOCK):
    """A restore at block that puts the plan's channel straight into phase lock. The NCO words follow the
    generator's truth there, and the loop state is the one the model's run of the channel holds at lock_block."""
    free = replace(plan, commits=[], stop_block=None)
    chain = SnapshotChain(words, truth_ram(truth), grid, [free], [Snapshot(plan.chan, lock_block)])
    chain.run(lock_block)
    loop = chain.images[(plan.chan, lock_block)].loop
    source = plan_channel(truth, name, chan=plan.chan, engine=plan.engine, block=block, component=component)
    return Restore(plan.chan, block, image=Image(source.image, loop))
