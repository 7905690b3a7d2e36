"""Commits, guarded commits and rollbacks of one tracking channel, block by block."""

from copy import deepcopy
from dataclasses import dataclass, replace

from . import regs
from .code import (RATE_SAME, WINDOW_LEAD, BankSwitch, CodeGenerator, convert_code_word, first_switch_period,
                   period_before, rate_change, switch_advance, switched_window, target_period, target_sec)
from .engine import DUMP, NUM_SUMS, Burst, BurstSwitch, EngineState, chips_advanced, dump_sample, run_burst
from .loop import SOURCE_BIT_SYNC
from .meas import StateImage, observable, propagate
from .ring import BLOCK_MASK, TICK_MASK, block_before

WINDOW_ADVANCE_MASK = 0xFF

# RCFG registers, channel window offsets
GUARD_CFG = 0xE0
SNAP_CMD = 0xE4
RCFG_STATE = 0xE8
TARGET = 0xEC
RESULT = 0xF0
DECIDE_PERIOD = 0xF4
ROLLBACK_LO = 0xF8
ROLLBACK_HI = 0xFC

CMD_STOP = 1 << 0
CMD_COMMIT = 1 << 1
CMD_GUARDED = 1 << 2

OUTCOME_NONE = 0
OUTCOME_COMMITTED = 1
OUTCOME_PASSED = 2
OUTCOME_ROLLED_BACK = 3
OUTCOME_ABORTED = 4
CAUSE_STOP = 1
CAUSE_OVERRUN = 2
CAUSE_TIME_LOST = 3
CAUSE_BAND_LOST = 4

STATUS_TRACKING = 2
STATUS_HALTED = 3
STATUS_BANK = 1 << 3
STATUS_ENGINE = 1 << 4
STATUS_PENDING = 1 << 5
STATUS_GUARD = 1 << 6
STATUS_OVERRUN = 1 << 8
STATUS_TIME_LOST = 1 << 9
STATUS_BAND_LOST = 1 << 10
STATUS_DONE = 1 << 11
STATUS_ABORTED = 1 << 12
STATUS_ROLLBACK = 1 << 13
STATUS_PASSED = 1 << 14
# Loss of lock (bit 15) is left out of the checked mask: it follows the loop, not the commit.
STATUS_CHECKED = 0x7F7F
# Sticky STATUS cause of each halt cause; a stop sets none
HALT_STATUS = {CAUSE_STOP: 0, CAUSE_OVERRUN: STATUS_OVERRUN, CAUSE_TIME_LOST: STATUS_TIME_LOST,
               CAUSE_BAND_LOST: STATUS_BAND_LOST}


def loss_status(band, loss):
    """Sticky STATUS causes of a channel on a band halted by a time lost (a ring.Loss)."""
    return STATUS_TIME_LOST | (STATUS_BAND_LOST if band in loss.bands else 0)


@dataclass
class ChannelConfig:
    """One bank of a channel: scheduler part, code generator part and loop part."""

    engine: int
    mode: int
    spacing: int
    code: object
    loop: object

    @property
    def boc(self):
        return self.mode == regs.SIG_BOC11


@dataclass
class CommitPlan:
    """A commit stamped for block B_eff with the shadow bank it makes active."""

    block: int
    config: ChannelConfig
    guarded: bool = False
    guard_len: int = 4
    guard_to_ring: bool = False


@dataclass
class CommitReport:
    """What the model predicts for one commit, as the registers show it at the end."""

    stamp: int
    p0: int = None
    target: int = None
    sec: int = None
    rate: int = RATE_SAME
    switch_block: int = None
    switch_sample: int = None
    complete_block: int = None
    outcome: int = OUTCOME_NONE
    cause: int = 0
    counted: int = 0
    decide_period: int = None
    decide_block: int = None
    rollback_block: int = None
    image: StateImage = None
    loop_image: object = None

    @property
    def guarded(self):
        return self.image is not None

    def last_block(self):
        """The block in which the commit's last step happened, or None while it runs."""
        if self.rollback_block is not None:
            return self.rollback_block
        if self.guarded:
            return self.decide_block
        return self.complete_block

    def finished(self):
        return self.outcome != OUTCOME_NONE

    def result_word(self):
        return (self.outcome | (self.cause << 4) | (int(self.guarded) << 8)
                | ((self.counted & 0xFF) << 16 if self.guarded and self.outcome != OUTCOME_COMMITTED else 0))


def full_init(image, car_fw, code_fw):
    """Loop init with the full flag: the image's state with the sums and both history flags cleared."""
    state = deepcopy(image)
    state.acc, state.cnt, state.acc_ok = [0] * 10, 0, False
    state.prev_ok = False
    state.sign_ok = False
    state.last_car, state.last_code = car_fw & 0xFFFFFFFF, code_fw & 0xFFFFFFFF
    return state


class CommitRun:
    """Runs one channel of a Chain with its commits; the result joins the chain's runs like any other."""

    def __init__(self, chain, plan, result):
        self.chain = chain
        self.plan = plan
        self.result = result
        self.loop = chain.loop
        self.chan = plan.chan
        self.bank = plan.bank
        self.config = ChannelConfig(plan.engine, plan.mode, plan.spacing, plan.code, plan.loop)
        self.generator = CodeGenerator(plan.code, chain.ram)
        self.reports = []
        self.pending = None
        self.guard = None
        self.rollback_at = None
        self.sticky = 0
        self.engines = []

    # Arming at B_eff
    def arm(self, commit, state, car_fw, code_fw):
        chan = self.chan
        report = CommitReport(stamp=commit.block & BLOCK_MASK)
        old_loop = self.config.loop
        new_loop = commit.config.loop
        loop_state = self.loop.states[chan]
        start, old_length = self.loop.integration_grid(loop_state, old_loop)
        new_length = new_loop.integration
        if new_loop.bit_source == SOURCE_BIT_SYNC and not loop_state.bs_found:
            new_length = 1
        length = self.generator.config.length
        report.p0 = first_switch_period(state.code, state.code_frac, code_fw, length)
        report.target = target_period(report.p0, start, old_length, new_length)
        old_sec_len = self.generator.config.sec_len
        sec_before = (state.code.sec + ((report.target - 1 - state.code.period) & 0xFFFFFFFF)) % old_sec_len
        report.sec = target_sec(old_sec_len, commit.config.code.sec_len, sec_before, report.target)
        report.rate = rate_change(self.config.mode, commit.config.mode)
        new_bank = 1 - self.bank
        self.loop.banks[chan][new_bank] = replace(new_loop)
        generator = CodeGenerator(commit.config.code, self.chain.ram)
        if commit.guarded:
            report.image = self.guard_image(state, car_fw, code_fw, commit)
            report.loop_image = deepcopy(loop_state)
        self.pending = (commit, report, generator, BankSwitch(report.target, report.sec))
        self.reports.append(report)

    def guard_image(self, state, car_fw, code_fw, commit):
        """The prompt is two chips ahead of the base, found in the active bank even when it enters p_t."""
        base = state.code
        chip, period, sec = base.chip + WINDOW_LEAD, base.period, base.sec
        if chip >= self.generator.config.length:
            chip -= self.generator.config.length
            period = (period + 1) & 0xFFFFFFFF
            sec = (sec + 1) % self.generator.config.sec_len
        return StateImage(t_src=(512 * commit.block) & TICK_MASK, car_phase=state.car_phase,
                          car_cycles=state.car_cycles, chip=chip, code_frac=state.code_frac, period=period, sec=sec,
                          car_fw=car_fw, code_fw=code_fw, next_epoch=state.next_epoch)

    # One burst
    def burst(self, block, state, car_fw, code_fw, latch, latch_off, samples):
        if self.pending is None:
            advance = chips_advanced(state.code_frac, code_fw) & WINDOW_ADVANCE_MASK
            window = self.generator.window(state.code, advance)
            return Burst(self.chan, self.bank, block & BLOCK_MASK, state, car_fw, code_fw, self.config.spacing,
                         self.config.boc, latch, latch_off, window, samples)
        commit, report, generator, switch = self.pending
        new = commit.config
        # The rate change rides only on bursts up to the switch dump; later ones already run at the new rate.
        rate = report.rate if report.switch_block is None else RATE_SAME
        sw = BurstSwitch(1 - self.bank, new.spacing, new.boc, rate, convert_code_word(code_fw, rate))
        probe_window = switched_window(self.generator, generator, state.code, 0, switch)
        probe = Burst(self.chan, self.bank, block & BLOCK_MASK, state, car_fw, code_fw, self.config.spacing,
                      self.config.boc, latch, latch_off, probe_window, samples, sw)
        split = dump_sample(probe)
        if probe_window.switched and split >= 0 and rate != RATE_SAME:
            _, advance = switch_advance(state.code_frac, code_fw, sw.code_fw, split)
        else:
            advance = chips_advanced(state.code_frac, code_fw)
        window = switched_window(self.generator, generator, state.code, advance & WINDOW_ADVANCE_MASK, switch)
        return replace(probe, window=window)

    def complete(self, block):
        commit, report, generator, _ = self.pending
        self.bank = 1 - self.bank
        self.loop.active[self.chan] = self.bank
        if not commit.guarded:
            self.loop.banks[self.chan][1 - self.bank] = replace(self.loop.banks[self.chan][self.bank])
        self.old = (self.config, self.generator)
        self.config = commit.config
        self.generator = generator
        report.complete_block = block
        report.outcome = OUTCOME_COMMITTED
        self.sticky |= STATUS_DONE
        if commit.guarded:
            self.guard = (commit, report)
        self.pending = None

    # Guard watch on every dump of the new bank
    def watch(self, block, event, answer):
        commit, report = self.guard
        if event.bank != self.bank or not answer.complete:
            return
        report.counted += 1
        if not self.loop.states[self.chan].phase_lock:
            report.decide_period, report.decide_block = event.period, block
            report.rollback_block = (block + 1) & BLOCK_MASK
            self.rollback_at = block + 1
            return
        if report.counted == commit.guard_len:
            report.decide_period, report.decide_block = event.period, block
            report.outcome = OUTCOME_PASSED
            self.sticky |= STATUS_PASSED
            self.loop.banks[self.chan][1 - self.bank] = replace(self.loop.banks[self.chan][self.bank])
            self.guard = None

    def rollback(self, block, state):
        commit, report = self.guard
        image = report.image
        self.config, self.generator = self.old
        self.bank = 1 - self.bank
        self.loop.active[self.chan] = self.bank
        self.loop.banks[self.chan][1 - self.bank] = replace(self.loop.banks[self.chan][self.bank])
        moved = propagate(image, block)
        base = self.generator.seek(image.chip, image.sec, image.period, moved.advance)
        self.result.starts.append((block, self.generator.advance(base.period, base.chip, base.sec, WINDOW_LEAD)[0]))
        self.loop.states[self.chan] = full_init(report.loop_image, image.car_fw, image.code_fw)
        report.outcome = OUTCOME_ROLLED_BACK
        self.sticky |= STATUS_ROLLBACK
        self.guard = None
        self.rollback_at = None
        return (EngineState(moved.car_cycles, moved.car_phase, moved.code_frac, base, (0,) * NUM_SUMS,
                            state.next_epoch, True), image.car_fw, image.code_fw)

    def halt(self, cause, block, unarmed=()):
        """A halt ends the pending commit, armed or not, and the open guard window.

        A stop at a block comes after the burst of the block before it has been issued. When that burst or an
        earlier one held the switch dump, the switching burst was issued before the halt, and the commit
        completes instead: a plain one reports the commit, and a guarded one ends the guard window that opens
        with it."""
        self.sticky |= HALT_STATUS[cause]
        if self.pending and self.pending[1].switch_block is not None:
            self.complete(block)
        self.reports += unarmed
        for report in self.reports:
            if report is self.pending_report() or (self.guard and report is self.guard[1]) or report in unarmed:
                report.outcome = OUTCOME_ABORTED
                report.cause = cause
                self.sticky |= STATUS_ABORTED
        if self.guard:
            self.loop.banks[self.chan][1 - self.bank] = replace(self.loop.banks[self.chan][self.bank])
        self.pending = None
        self.guard = None

    def pending_report(self):
        return self.pending[1] if self.pending else None

    # Whole channel
    def run(self, state, car_fw, code_fw, final):
        chain, plan, result = self.chain, self.plan, self.result
        commits = sorted(plan.commits, key=lambda item: item.block)
        for block in range(plan.block, final + 1):
            state, car_fw, code_fw = chain.at_block(plan, block, state, car_fw, code_fw)
            if self.rollback_at == block:
                state, car_fw, code_fw = self.rollback(block, state)
            while commits and commits[0].block == block:
                self.arm(commits.pop(0), state, car_fw, code_fw)
            tick = chain.grid.tick(state.next_epoch)
            latch = (tick >> 9) == (block & BLOCK_MASK)
            if block_before(tick >> 9, block & BLOCK_MASK):
                raise ValueError(f"channel {self.chan} missed epoch {state.next_epoch} at tick {tick}")
            samples, two_bit = chain.block_samples(plan.band, block)
            burst = replace(self.burst(block, state, car_fw, code_fw, latch, tick & 511 if latch else 0, samples),
                            two_bit=two_bit)
            outcome = run_burst(burst)
            state = outcome.writeback.state
            if outcome.writeback.sw_dump:
                report = self.pending_report()
                report.switch_block, report.switch_sample = block, outcome.dump_sample
            for event in outcome.events:
                answer = self.loop.event(event)
                if event.kind == DUMP:
                    result.dumps.append((block, outcome.dump_sample, event.period))
                    chain.trace.append(f"D {event.chan} {event.period} {int(event.partial)} "
                                       + " ".join(f"{value & 0xFFFFFF:x}" for value in event.sums))
                    if answer.update is not None:
                        car_fw, code_fw = answer.update.car_fw, answer.update.code_fw
                        chain.trace.append(f"U {event.chan} {car_fw:x} {code_fw:x}")
                    if self.guard and self.rollback_at is None:
                        self.watch(block, event, answer)
                else:
                    result.observables[event.epoch] = observable(answer)
                    result.latches.append((block, tick & 511, event.code_period))
                    chain.trace.append(f"L {event.chan} {event.epoch} {event.car_cycles:x} {event.car_phase:x} "
                                       f"{event.code_period} {event.chip} {event.code_frac:x}")
            if self.pending and not period_before(state.code.period, self.pending[3].period):
                self.complete(block)
            self.engines.append(self.config.engine)
            result.last_block = block
        if plan.stop_block is not None and final == plan.stop_block - 1:
            # A commit stamped for the halt's block was accepted before the halt, in the block before it
            unarmed = [CommitReport(stamp=commit.block & BLOCK_MASK) for commit in commits
                       if commit.block <= plan.stop_block]
            self.halt(plan.stop_cause, final, unarmed)
        result.commits = self.reports
        result.final = (state, car_fw, code_fw)
        result.status = self.status(plan.stop_block is not None and final == plan.stop_block - 1)
        return result

    def status(self, halted):
        state = STATUS_HALTED if halted else STATUS_TRACKING
        value = state | (STATUS_BANK if self.bank else 0) | (STATUS_ENGINE if self.config.engine else 0)
        # The guard bit is set from the acceptance of a guarded commit, before its window opens
        guard_open = self.guard or (self.pending and self.pending[0].guarded)
        value |= (STATUS_PENDING if self.pending else 0) | (STATUS_GUARD if guard_open else 0)
        return value | self.sticky
