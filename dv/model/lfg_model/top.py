"""Chain runner for the top level: samples, rings, bursts, engine, loops, epochs and records."""

import json
import math
from dataclasses import dataclass, field
from pathlib import Path

from . import codes, regs
from .code import CodeConfig, CodeGenerator, CodeRam, SOURCE_MEMORY, WINDOW_LEAD
from .engine import Burst, EngineState, NUM_SUMS, DUMP, run_burst, chips_advanced
from .loop import LoopConfig, LoopProcessor, gain_register
from .meas import EpochGrid, StateImage, propagate, observable, epoch_unit
from .rcfg import CAUSE_STOP, CommitRun
from .ring import BLOCK_MASK, SIGN_MASK, TICK_MASK, block_before, block_words, tick_before

SAMPLE_RATE = 40.92e6
WINDOW_ADVANCE_MASK = 0xFF
MODE_NAMES = {"bpsk1": regs.SIG_BPSK1, "boc11": regs.SIG_BOC11, "bpsk10": regs.SIG_BPSK10}
ACTIVE_AFTER_START = 1


@dataclass
class ChannelPlan:
    """One channel as software sets it up: configuration, start image and the block it starts on."""

    chan: int
    band: int
    engine: int
    mode: int
    spacing: int
    code: CodeConfig
    loop: LoopConfig
    image: StateImage
    block: int
    stop_block: int = None
    commits: list = field(default_factory=list)
    # A start makes the shadow bank active, which is bank 1 after a reset and the other bank after a halt
    bank: int = ACTIVE_AFTER_START
    stop_cause: int = CAUSE_STOP

    @property
    def boc(self):
        return self.mode == regs.SIG_BOC11


@dataclass
class ChannelRun:
    plan: ChannelPlan
    next_epoch: int = 0
    observables: dict = field(default_factory=dict)
    dumps: list = field(default_factory=list)
    latches: list = field(default_factory=list)
    starts: list = field(default_factory=list)
    last_block: int = -1
    commits: list = field(default_factory=list)
    status: int = None
    # Context and loop words after the last burst, as a snapshot of the halted channel reads them
    final: tuple = None


class Chain:
    """Tracks every planned channel through its blocks; channels never interact, so each runs alone."""

    def __init__(self, band_words, ram, grid, plans, first_block=0, widths=None):
        # Block numbers run on past 2^39 here and are reduced where they meet ticks. The sample files start
        # at block first_block, which is not zero when the tick counter starts elsewhere.
        self.first_block = first_block
        self.band_words = band_words
        # Width switches per band as (B_eff, width); a band is one-bit until its first switch
        self.widths = widths or {}
        self.ram = ram
        self.grid = grid
        self.plans = plans
        self.loop = LoopProcessor()
        self.runs = {}
        self.trace = []

    def run(self, last_block):
        for plan in self.plans:
            self.runs[plan.chan] = self.run_channel(plan, last_block)
        return self.runs

    def run_channel(self, plan, last_block):
        generator = CodeGenerator(plan.code, self.ram)
        moved = propagate(plan.image, plan.block)
        if moved is None:
            raise ValueError(f"channel {plan.chan}: source tick out of range")
        image = plan.image
        base = generator.seek(image.chip, image.sec, image.period, moved.advance)
        next_epoch = self.grid.first_at_or_after((512 * plan.block) & TICK_MASK)
        state = EngineState(moved.car_cycles, moved.car_phase, moved.code_frac, base, (0,) * NUM_SUMS, next_epoch,
                            True)
        self.loop.banks[plan.chan][plan.bank] = plan.loop
        self.loop.active[plan.chan] = plan.bank
        self.loop.init(plan.chan, image.car_fw, image.code_fw)
        car_fw, code_fw = image.car_fw, image.code_fw
        result = ChannelRun(plan, next_epoch)
        result.starts.append((plan.block, prompt_period(generator, base)))
        final = last_block if plan.stop_block is None else min(last_block, plan.stop_block - 1)
        if plan.commits:
            return CommitRun(self, plan, result).run(state, car_fw, code_fw, final)
        for block in range(plan.block, final + 1):
            state, car_fw, code_fw = self.at_block(plan, block, state, car_fw, code_fw)
            tick = self.grid.tick(state.next_epoch)
            latch = (tick >> 9) == (block & BLOCK_MASK)
            if block_before(tick >> 9, block & BLOCK_MASK):
                raise ValueError(f"channel {plan.chan} missed epoch {state.next_epoch} at tick {tick}")
            advance = chips_advanced(state.code_frac, code_fw) & WINDOW_ADVANCE_MASK
            window = generator.window(state.code, advance)
            samples, two_bit = self.block_samples(plan.band, block)
            burst = Burst(plan.chan, plan.bank, block & BLOCK_MASK, state, car_fw, code_fw, plan.spacing,
                          plan.boc, latch, tick & 511 if latch else 0, window, samples, two_bit=two_bit)
            outcome = run_burst(burst)
            state = outcome.writeback.state
            for event in outcome.events:
                answer = self.loop.event(event)
                if event.kind == DUMP:
                    result.dumps.append((block, outcome.dump_sample, event.period))
                    self.trace.append(f"D {event.chan} {event.period} {int(event.partial)} "
                                      + " ".join(f"{value & 0xFFFFFF:x}" for value in event.sums))
                    if answer.update is not None:
                        car_fw, code_fw = answer.update.car_fw, answer.update.code_fw
                        self.trace.append(f"U {event.chan} {car_fw:x} {code_fw:x}")
                else:
                    result.observables[event.epoch] = observable(answer)
                    result.latches.append((block, tick & 511, event.code_period))
                    self.trace.append(f"L {event.chan} {event.epoch} {event.car_cycles:x} {event.car_phase:x} "
                                      f"{event.code_period} {event.chip} {event.code_frac:x}")
            result.last_block = block
        result.final = (state, car_fw, code_fw)
        return result

    def width_at(self, band, block):
        width = 1
        for first, value in sorted(self.widths.get(band, ())):
            if first <= block:
                width = value
        return width

    def block_samples(self, band, block):
        """The eight ring words of a block and its two_bit flag; a one-bit block has its magnitudes cleared."""
        words = block_words(self.band_words[band], block - self.first_block)
        two_bit = int(self.width_at(band, block) == 2)
        if not two_bit:
            words = tuple(word & SIGN_MASK for word in words)
        return words, two_bit

    def at_block(self, plan, block, state, car_fw, code_fw):
        """Context and loop words at the start of a block, where a subclass places its requests."""
        return state, car_fw, code_fw

    def segment_starts(self, chan):
        """Blocks at which the channel's code position was set without dumps, with the prompt period there."""
        return sorted(self.runs[chan].starts)

    def check_dump_count(self):
        """Dumps per channel against the code periods elapsed, at every latch of every channel.

        From the first sample of a start, restore or rollback block up to a latch, the channel must have dumped
        once for every period start the prompt passed. A dump on the start block's sample 0 marks the period
        the prompt is already in, and a dump on the latch sample comes before the latch. Returns the number of
        latches checked."""
        checked = 0
        for chan, run in self.runs.items():
            starts = self.segment_starts(chan)
            for block, offset, period in run.latches:
                begin, first_period = max((start for start in starts if start[0] <= block), default=(None, None))
                if begin is None:
                    raise AssertionError(f"channel {chan}: latch in block {block} before any start")
                dumps = sum(1 for dump_block, sample, _ in run.dumps
                            if (begin, 0) < (dump_block, sample) <= (block, offset))
                elapsed = (period - first_period) & 0xFFFFFFFF
                if dumps != elapsed:
                    raise AssertionError(f"channel {chan}: {dumps} dumps from block {begin} to the latch at block "
                                         f"{block} sample {offset}, {elapsed} periods elapsed")
                checked += 1
        return checked

    def epoch_units(self, last_index, drops=0, first_index=None):
        """Expected epoch units up to last_index, in order; stops at the first one that is not complete."""
        units = []
        index = self.grid.first_index if first_index is None else first_index
        while index <= last_index:
            tick = self.grid.tick(index)
            members = [run for run in self.runs.values()
                       if not tick_before(tick, (512 * run.plan.block) & TICK_MASK)
                       and (run.plan.stop_block is None
                            or tick_before(tick, (512 * run.plan.stop_block) & TICK_MASK))]
            missing = [run.plan.chan for run in members if index not in run.observables]
            if missing:
                raise ValueError(f"epoch {index} at tick {tick} lacks channels {missing}")
            units.append((index, tick, epoch_unit(index, tick, drops, [run.observables[index] for run in members])))
            index += 1
        return units


def prompt_period(generator, base):
    """Period of the prompt at sample 0 of a block, two chips ahead of the window base."""
    return generator.advance(base.period, base.chip, base.sec, WINDOW_LEAD)[0]


# Scenario helpers for the top-level tests
def load_samples(folder):
    """Words of bands 0 and 1, and of band 2 when the folder has it."""
    folder = Path(folder)
    bands = 3 if (folder / "band2.hex").exists() else 2
    words = [[int(line, 16) for line in (folder / f"band{band}.hex").read_text().split()] for band in range(bands)]
    truth = json.loads((folder / "truth.json").read_text())
    return words, truth


def truth_ram(truth):
    """Code RAM holding every memory code of the sample file."""
    ram = CodeRam()
    for satellite in truth["satellites"]:
        for component in satellite["components"]:
            config = codes.config_from_dict(component["code"])
            if config.source == SOURCE_MEMORY:
                ram.load_code(config.mem_base, [int(chip) for chip in component["memory_chips"]])
    return ram


def truth_image(satellite, component_index, t_src, nco_start):
    """Start image that follows a satellite's truth at tick t_src."""
    start = nco_start(satellite, component_index, t_src)
    config = codes.config_from_dict(satellite["components"][component_index]["code"])
    carrier = start["carrier"]
    return StateImage(t_src=t_src, car_phase=carrier & 0xFFFFFFFF, car_cycles=(carrier >> 32) & 0xFFFFFFFF,
                      chip=start["chip"], code_frac=start["code_frac"], period=start["period"] & 0xFFFFFFFF,
                      sec=start["period"] % config.sec_len, car_fw=start["car_fw"], code_fw=start["code_fw"])


def loop_config(mode, component, integration_ms, periods_per_bit, side_peak=False, carrier_hz=None):
    """Third-order 10 Hz PLL, 10 Hz FLL and 1 Hz DLL gains for the integration time.

    The carrier aid assumes L5 for 10.23 Mchip/s and L1 otherwise unless carrier_hz names the band's carrier."""
    period_ms = {"bpsk1": 1.0, "boc11": 4.0, "bpsk10": 1.0}[mode]
    lengths = (1, 2, 4, 5, 10, 20)
    periods = max(1, round(integration_ms / period_ms))
    int_code = lengths.index(periods)
    bit_code = lengths.index(periods_per_bit) if periods_per_bit else 5
    t = periods * period_ms * 1e-3
    u = 2 ** 24 / SAMPLE_RATE
    w = 10.0 / 0.7845
    v = 10.0 / 0.53
    wc = 1.0 / 0.53
    q = 0.375
    if carrier_hz is None:
        carrier_hz = 1176.45e6 if mode == "bpsk10" else 1575.42e6
    chip_rate = 10.23e6 if mode == "bpsk10" else 1.023e6
    config = LoopConfig(
        order=3, component=component, int_code=int_code, bit_code=bit_code, bit_source=0, bit_start=0,
        pll_k1=gain_register(2.4 * w * u), pll_k2=gain_register(1.1 * w * w * t * u),
        pll_k3=gain_register(min(w ** 3 * t * t * u * 2 ** 16, 65535.0)),
        fll_k1=gain_register(1.414 * v * u), fll_k2=gain_register(min(v * v * t * u * 2 ** 16, 65535.0)),
        dll_k1=gain_register(1.414 * wc * q * u * 2), dll_k2=gain_register(wc * wc * t * q * u * 2),
        aid=gain_register(2 ** 8 * chip_rate / carrier_hz), side_peak=side_peak,
        cn0_shift=6 + max(0, math.ceil(math.log2(periods * period_ms))))
    if config.aid[1] < 8:
        config.aid = (config.aid[0] >> (8 - config.aid[1]), 8)
    return config


class Script:
    """Commands for the top-level testbench (see its script reader)."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(f"{w:x}" if isinstance(w, int) else str(w) for w in words))

    def note(self, text):
        self.lines.append(f"M {text}")

    def write(self, address, value, strobe=0xF):
        self.add("W", address, value & 0xFFFFFFFF, strobe)

    def read(self, address, value, mask=0xFFFFFFFF):
        self.add("R", address, value & 0xFFFFFFFF, mask)

    def program_channel(self, plan):
        self.write(regs.channel(plan.chan, regs.CFG), regs.sched_cfg(plan.band, plan.engine, plan.mode))
        self.write(regs.channel(plan.chan, regs.SPACING), plan.spacing)
        for offset, value in plan.code.registers():
            self.write(regs.channel(plan.chan, offset), value)
        for offset, value in plan.loop.registers():
            self.write(regs.channel(plan.chan, offset), value)

    def load_code_ram(self, ram, config):
        words = (config.length + 255) // 256
        for apb_word, value in ram.apb_words(config.mem_base, config.mem_base + words - 1):
            self.write(regs.code_ram(apb_word), value)

    def restore_slot(self, image):
        """Every word of the slot, so nothing of an earlier image (a loop image flag in word 11) stays behind."""
        words = list(image.words())
        words += [0] * (regs.RESTORE_USED_WORDS - len(words))
        for index, value in enumerate(words):
            self.write(regs.RESTORE_SLOT + 4 * index, value)

    def start(self, plan, next_epoch):
        """Stamp while the writer is early in the block before B_eff, so B_eff is known here."""
        self.add("B", (plan.block - 1) & BLOCK_MASK, 1, 5)
        self.add("S", plan.chan, 0, plan.block & BLOCK_MASK, next_epoch)

    def start_channels(self, plans, grid):
        """Every channel programmed, then each started on its block, in block order."""
        for plan in plans:
            self.program_channel(plan)
        for plan in sorted(plans, key=lambda item: item.block):
            self.restore_slot(plan.image)
            self.start(plan, grid.first_at_or_after((512 * plan.block) & TICK_MASK))

    def grid(self, grid, enable=True):
        self.write(0x404, grid.period)
        self.write(0x408, grid.frac)
        self.write(0x40C, grid.first & 0xFFFFFFFF)
        self.write(0x410, grid.first >> 32)
        self.write(0x400, 1 if enable else 0)

    def save(self, path):
        Path(path).write_text("\n".join(self.lines) + "\n")


def save_units(path, units):
    lines = []
    for index, tick, beats in units:
        lines.append(f"U {len(beats)}")
        lines += [f"{beat:032x}" for beat in beats]
    Path(path).write_text("\n".join(lines) + "\n")
