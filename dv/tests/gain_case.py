#!/usr/bin/env python3
"""Gain loop test case: sample levels, threshold table, the bench's script and the expected port word per sample.

Every expected value comes from the transaction model's gain loop (lfg_model.gain) and front end
(lfg_model.frontend), walked word by word in the order the bench delivers the words. The walk adds what the
model leaves to the caller: register writes and their stamps, resets of either domain, a time lost, and the
timeline of the port, including which words a reset drops. A case whose outcome would depend on a few cycles
of timing (a word applying within a few ticks of a reset, a late word arriving at its edge) is refused here
rather than guessed.
"""

import argparse
import bisect
import sys
from dataclasses import dataclass
from pathlib import Path
from types import SimpleNamespace

import numpy as np

REPO = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "gen"))

import lfg_samples  # noqa: E402
from lfg_model.frontend import THRESHOLD_TABLE, quantize  # noqa: E402
from lfg_model.gain import (GAIN_CFG_RESET, GAIN_LIMIT_RESET, GAIN_MANUAL_RESET, GainConfig, GainLoop,  # noqa: E402
                            Write, interval_fractions, settling)

TICK_MASK = (1 << 48) - 1
WORD_MASK = (1 << 42) - 1
BLOCK_MASK = (1 << 39) - 1
WORD = 64
BLOCK_WORDS = 8
CORE_PER_TICK = 11

# Band 0 registers; band 1 has the same ones one page up
BAND_PAGE = 0x40
GAIN_CFG = 0x250
GAIN_LIMIT = 0x254
GAIN_MANUAL = 0x258
GAIN_STATUS = 0x25C
GAIN_COUNT = 0x260
GAIN_STAMP_LO = 0x264
GAIN_STAMP_HI = 0x268
GAIN_TICK_LO = 0x26C
GAIN_TICK_HI = 0x270
UNMAPPED = (0x274, 0x278, 0x27C)
STAMPED = (GAIN_CFG, GAIN_LIMIT, GAIN_MANUAL)
READ_ONLY = (GAIN_COUNT, GAIN_STAMP_LO, GAIN_STAMP_HI, GAIN_TICK_LO, GAIN_TICK_HI)

# Script operations, as the bench reads them
OP_WRITE, OP_READ, OP_CORE_RESET, OP_STOP, OP_SMP_RESET, OP_DROP, OP_END = range(1, 8)
ANCHOR_WORD, ANCHOR_STREAM = 0, 1

# Bench timing: a word reaches the core 8 to 40 cycles after its push, and the sample domain sees a core reset
# within three sample cycles
DELIVERY_TICKS = (1, 5)
SEEN_DOWN_TICKS = 4
STATE_READ_OFFSET = 24


@dataclass
class Command:
    epoch: int
    word: int
    offset: int
    op: int
    args: tuple


def merge(old, data, strobe):
    value = 0
    for index in range(4):
        source = data if strobe >> index & 1 else old
        value |= source & (0xFF << 8 * index)
    return value


class Case:
    """A scenario: commands anchored to words (epoch, absolute word number) and sample-domain events."""

    def __init__(self, samples, seed, steps=(), tick_start=0, state_reads=True):
        self.samples = samples
        self.seed = seed
        self.steps = steps
        self.tick_start = tick_start
        self.state_reads = state_reads
        self.clear_flags = False
        self.band = 0
        self.commands = []
        self.smp_resets = []
        self.drops = []
        self.stops = []

    def word(self, local):
        """Absolute word number of epoch-0 word `local` counted from the start."""
        return self.tick_start // WORD + local

    def write(self, epoch, word, offset, addr, data, strobe=0xF):
        self.commands.append(Command(epoch, word, offset, OP_WRITE, (addr, data, strobe)))

    def read(self, epoch, word, offset, addr, mask=0xFFFFFFFF):
        self.commands.append(Command(epoch, word, offset, OP_READ, (addr, mask)))

    def core_reset(self, epoch, word, offset, cycles, restart_word):
        self.commands.append(Command(epoch, word, offset, OP_CORE_RESET, (cycles, restart_word)))

    def stop(self, epoch, word, offset, ticks):
        self.commands.append(Command(epoch, word, offset, OP_STOP, (ticks,)))

    def smp_reset(self, stream, cycles, reads_after=()):
        self.smp_resets.append((stream, cycles, tuple(reads_after)))

    def drop(self, epoch, word):
        self.drops.append((epoch, word))


class Registers:
    """Register file of one band as the specification gives it."""

    def __init__(self):
        self.cfg = GAIN_CFG_RESET
        self.limit = GAIN_LIMIT_RESET
        self.manual = GAIN_MANUAL_RESET
        self.pending = None
        self.stamp = 0
        self.late = False
        self.tick_high = 0

    def config(self):
        return GainConfig.from_registers(self.cfg, self.limit, self.manual)


class Walk:
    """The model walked over the bench's word deliveries, with the port's timeline."""

    def __init__(self, case, values_i, values_q):
        self.case = case
        self.values_i = values_i
        self.values_q = values_q
        self.loop = GainLoop()
        self.regs = Registers()
        self.changes = [(-1 << 62, 128)]
        self.starts = [-1 << 62]
        self.loose = []
        self.script = []
        self.reads = 0
        self.windows = 0
        self.count_skipped = []
        self.uncertain = []
        self.late_unsettled = set()
        self.last_window = None
        self.lost_pending = None
        self.first_block_done = None
        self.swept = set()

    # Port timeline
    def port_at(self, sample):
        index = bisect.bisect_right(self.starts, sample) - 1
        return self.changes[index][1] if index >= 0 else 128

    def add_change(self, start, word):
        self.changes.append((start, word))
        self.changes.sort(key=lambda item: item[0])
        self.starts = [item[0] for item in self.changes]

    def cut(self, first_dropped, replacement=None):
        """Drop every change that would start at or after sample first_dropped, and optionally put a word there."""
        self.changes = [item for item in self.changes if item[0] < first_dropped]
        self.starts = [item[0] for item in self.changes]
        if replacement is not None:
            self.add_change(first_dropped, replacement)

    def expected_port(self):
        result = np.zeros(self.case.samples, dtype=np.int64)
        for start, value in self.changes:
            result[max(start, 0):] = value
        for low, high, old, new in self.loose:
            result[low:high] = old | new << 8 | 1 << 16
        return result

    def port_run(self):
        """The front end's magnitudes over the whole stream under the expected port, as the model's interval
        measure takes them."""
        words = self.expected_port() & 0xFF
        _, mag_i = quantize(self.values_i, words, THRESHOLD_TABLE)
        _, mag_q = quantize(self.values_q, words, THRESHOLD_TABLE)
        return SimpleNamespace(first_word=0, mag_i=mag_i, mag_q=mag_q)

    # Script lines
    def emit(self, op, anchor, a1, a2, offset, p1=0, p2=0, p3=0, p4=0):
        self.script.append((op, anchor, a1, a2, offset, p1, p2, p3, p4))

    def emit_access(self, command, op, addr, data, mask_or_strobe, error):
        self.emit(op, ANCHOR_WORD, command.epoch, command.word & WORD_MASK, command.offset,
                  addr + BAND_PAGE * self.case.band, data, mask_or_strobe, int(error))

    def register_value(self, addr):
        regs = self.regs
        loop = self.loop
        if addr == GAIN_CFG:
            return regs.cfg & 0xFFFF0FF3
        if addr == GAIN_LIMIT:
            return regs.limit & 0xFFFF
        if addr == GAIN_MANUAL:
            return regs.manual & 0xFF
        if addr == GAIN_STATUS:
            return (loop.word | loop.config.mode << 8 | int(regs.pending is not None) << 10
                    | int(regs.late) << 16 | int(loop.sticky_minimum) << 17 | int(loop.sticky_maximum) << 18)
        if addr == GAIN_COUNT:
            return loop.last_count | loop.windows_done << 24
        if addr == GAIN_STAMP_LO:
            return regs.stamp & 0xFFFFFFFF
        if addr == GAIN_STAMP_HI:
            return regs.stamp >> 32
        if addr == GAIN_TICK_LO:
            regs.tick_high = (loop.apply_tick & TICK_MASK) >> 32
            return loop.apply_tick & 0xFFFFFFFF
        if addr == GAIN_TICK_HI:
            return regs.tick_high
        raise ValueError(f"no register at 0x{addr:x}")

    def do_read(self, command, addr, mask):
        known = addr in STAMPED + READ_ONLY + (GAIN_STATUS,)
        if not known:
            self.emit_access(command, OP_READ, addr, 0, 0, True)
            return
        value = self.register_value(addr)
        if addr == GAIN_STATUS and command.word in self.late_unsettled:
            # The late report is still crossing back
            mask &= ~(1 << 16)
        if addr == GAIN_STATUS and (command.epoch, command.word) in self.swept:
            # A clearing write near the window's update: the flag is 1 or 0 by the cycle of the set, which
            # the checker judges
            mask &= ~(7 << 16)
        if addr == GAIN_COUNT and self.loop.windows_done and self.windows_uncertain():
            mask &= 0xFF000000
            self.count_skipped.append(command)
        self.emit_access(command, OP_READ, addr, value, mask, False)
        self.reads += 1

    def windows_uncertain(self):
        """True when the last window's count covers samples that a late word quantized at an unknown gain."""
        if not self.uncertain or self.last_window is None:
            return False
        first, last = self.last_window
        return any(low < last and high > first for low, high in self.uncertain)

    def do_write(self, command, addr, data, strobe, stamp_ok, stamp_block):
        regs = self.regs
        if addr == GAIN_STATUS:
            clear = (data >> 16 & 7) if strobe & 4 else 0
            if command.offset < STATE_READ_OFFSET:
                self.swept.add((command.epoch, command.word))
            regs.late &= not clear & 1
            self.loop.sticky_minimum &= not clear & 2
            self.loop.sticky_maximum &= not clear & 4
            self.emit_access(command, OP_WRITE, addr, data, strobe, False)
            return
        if addr not in STAMPED:
            self.emit_access(command, OP_WRITE, addr, data, strobe, True)
            return
        cfg, limit, manual = regs.cfg, regs.limit, regs.manual
        if addr == GAIN_CFG:
            cfg = merge(cfg, data, strobe)
        elif addr == GAIN_LIMIT:
            limit = merge(limit, data, strobe)
        else:
            manual = merge(manual, data, strobe)
        config = GainConfig.from_registers(cfg, limit, manual)
        if not stamp_ok or config.check():
            self.emit_access(command, OP_WRITE, addr, data, strobe, True)
            return
        regs.cfg, regs.limit, regs.manual = cfg & 0xFFFF0FF3, limit & 0xFFFF, manual & 0xFF
        regs.pending = (stamp_block, config)
        regs.stamp = stamp_block & BLOCK_MASK
        self.emit_access(command, OP_WRITE, addr, data, strobe, False)


def walk(case):
    rng = np.random.default_rng(case.seed)
    values_i = lfg_samples.to_levels(rng.standard_normal(case.samples))
    values_q = lfg_samples.to_levels(rng.standard_normal(case.samples))
    level = np.ones(case.samples)
    for sample, step_db in case.steps:
        level[sample:] *= 10 ** (step_db / 20)
    values_i = lfg_samples.apply_level(values_i, level)
    values_q = lfg_samples.apply_level(values_q, level)

    state = Walk(case, values_i, values_q)

    # Epochs: each sample-domain reset starts a new time base at its last reset edge
    resets = sorted(case.smp_resets)
    bases = [0] + [stream + cycles - 1 for stream, cycles, _ in resets]
    ends = [stream for stream, _, _ in resets] + [case.samples]

    by_anchor = {}
    for command in case.commands:
        by_anchor.setdefault((command.epoch, command.word), []).append(command)
    used = set()

    first = case.tick_start // WORD
    synced = False
    restart_after = (0, first)
    state.first_block_done = None
    expected_next = None
    window_first = None
    stop = None

    for epoch, (base, end) in enumerate(zip(bases, ends)):

        def sample_of(number, base=base):
            return base + (number - first) * WORD

        if epoch:
            # The reset's first edge puts 128 on the port and drops any word still waiting
            stream, cycles, reads_after = resets[epoch - 1]
            state.cut(stream + 1, 128)
            for addr in reads_after:
                state.emit(OP_READ, ANCHOR_STREAM, stream + cycles, 0, 0, addr + BAND_PAGE * case.band,
                           state.register_value(addr), 0xFFFFFFFF, 0)
        for number in range(first, first + (end - base) // WORD):
            if sample_of(number + 1) - 1 >= end:
                break
            key = (epoch, number)
            if key in case.drops:
                continue
            restart = False
            if synced and key != expected_next:
                # Time lost: a pending write takes effect at once, and windows stop
                synced = False
                pending = state.regs.pending
                state.regs.pending = None
                state.lost_pending = pending[1] if pending else None
                state.first_block_done = None
            if not synced:
                if number % BLOCK_WORDS or key < restart_after:
                    continue
                restart = True
                synced = True
            expected_next = (epoch, number + 1)

            # Quantize the word under the port's timeline
            span = range(sample_of(number), sample_of(number + 1))
            ports = np.array([state.port_at(sample) for sample in span])
            _, mag_i = quantize(values_i[span.start:span.stop], ports, THRESHOLD_TABLE)
            _, mag_q = quantize(values_q[span.start:span.stop], ports, THRESHOLD_TABLE)
            count = int(mag_i.sum()) + int(mag_q.sum())

            anchored = sorted(by_anchor.get(key, []), key=lambda item: item.offset)
            for command in anchored:
                used.add(id(command))

            def stamp_now(offset, number=number):
                """stamp_ok and B_eff of a write taken offset cycles after this word's delivery."""
                completed = number // BLOCK_WORDS - 1
                if number % BLOCK_WORDS == BLOCK_WORDS - 1 and offset >= 2:
                    completed += 1
                ok = state.first_block_done is not None and completed >= state.first_block_done
                return ok, completed + 2

            # Writes taken up to the block's completion cycle go with this word's hand-over
            for command in (item for item in anchored if item.offset <= 1):
                if command.op != OP_WRITE:
                    raise ValueError("only writes may sit within a cycle of a word")
                state.do_write(command, *command.args, *stamp_now(command.offset))

            if restart:
                state.loop.restart(number, state.lost_pending)
                state.lost_pending = None
                window_first = number
            write = None
            pending = state.regs.pending
            if pending and number % BLOCK_WORDS == BLOCK_WORDS - 1 and pending[0] == number // BLOCK_WORDS + 1:
                write = Write(pending[0], pending[1])
                state.regs.pending = None
            window, sent = state.loop.take(number, count, write)
            if restart and sent is None:
                state.loop.apply_tick = (number + 2) * WORD
                sent = (state.loop.word, state.loop.apply_tick)
            elif sent is not None:
                sent = (sent.word, sent.apply_tick)
            if window is not None:
                state.windows += 1
                state.last_window = (sample_of(window_first), sample_of(number + 1))
            if window is not None or write is not None:
                window_first = number + 1
            if number % BLOCK_WORDS == BLOCK_WORDS - 1 and state.first_block_done is None:
                state.first_block_done = number // BLOCK_WORDS

            if sent is not None:
                word_sent, apply_tick = sent
                start = sample_of(apply_tick // WORD)
                done = sample_of(number + 1)
                late_word = False
                if stop is not None and done + DELIVERY_TICKS[1] >= stop[0] and done < stop[2] + 2 * WORD:
                    queued = max(0, (done - stop[0]) // WORD + 1)
                    arrival = (stop[1] + DELIVERY_TICKS[0], stop[2] + 10 + 5 * queued)
                    if start - 1 <= arrival[1] + 1:
                        old = state.port_at(start)
                        surely_late = done >= stop[0] and start - 1 < arrival[0] - 1
                        # A word that may or may not be late is only taken where it changes nothing at the
                        # port and a word before it in the same stop was surely late
                        if not surely_late and (old != word_sent or not state.regs.late):
                            raise ValueError(f"word sent at {number} may or may not be late")
                        late_word = True
                        state.loose.append((start, arrival[1] + 2, old, word_sent))
                        if old != word_sent:
                            state.uncertain.append((start, arrival[1] + 2))
                        state.add_change(arrival[1] + 2, word_sent)
                        state.regs.late = True
                        state.late_unsettled |= {number, number + 1}
                if not late_word:
                    state.add_change(start, word_sent)

            # The rest of the word's commands, with reads of the loop's state after a window end
            rest = [item for item in anchored if item.offset > 1]
            # Words that queue behind a stopped clock come four cycles apart, too close for reads between
            done = sample_of(number + 1)
            queued_word = stop is not None and done + DELIVERY_TICKS[1] >= stop[0] and done < stop[2] + 2 * WORD
            if case.state_reads and window is not None and not queued_word:
                taken = {item.offset for item in rest}
                offset = STATE_READ_OFFSET
                for addr in (GAIN_STATUS, GAIN_COUNT, GAIN_TICK_LO, GAIN_TICK_HI):
                    while any(abs(offset - other) < 4 for other in taken):
                        offset += 4
                    rest.append(Command(epoch, number, offset, OP_READ, (addr, 0xFFFFFFFF)))
                    taken.add(offset)
                if case.clear_flags:
                    # Clear the limit flags, so the next window's read shows that window's own
                    while any(abs(offset - other) < 4 for other in taken):
                        offset += 4
                    rest.append(Command(epoch, number, offset, OP_WRITE, (GAIN_STATUS, 0x0006_0000, 0xF)))
                rest.sort(key=lambda item: item.offset)
            for command in rest:
                if command.op == OP_WRITE:
                    state.do_write(command, *command.args, *stamp_now(command.offset))
                elif command.op == OP_READ:
                    if command.offset < STATE_READ_OFFSET and command.args[0] in (GAIN_STATUS, GAIN_COUNT,
                                                                                  GAIN_TICK_LO):
                        raise ValueError("a state read must wait for the word's update")
                    state.do_read(command, *command.args)
                elif command.op == OP_CORE_RESET:
                    cycles, restart_word = command.args
                    # Words the core had sent and the sample domain had not applied are dropped
                    down = sample_of(number + 1) + command.offset // CORE_PER_TICK
                    low, high = down + DELIVERY_TICKS[0], down + DELIVERY_TICKS[1] + SEEN_DOWN_TICKS
                    # A reset shorter than a few sample cycles may pass unseen by the sample domain, and then a
                    # waiting word still applies. Such a case is taken only where that word changes nothing.
                    unseen = cycles < 3 * CORE_PER_TICK
                    for change_start, change_word in state.changes:
                        if low <= change_start - 1 <= high or (unseen and change_start - 1 >= low):
                            if change_word != state.port_at(change_start - 1):
                                raise ValueError(f"word applying at {change_start} is too near the core reset")
                    state.cut(high + 1)
                    reset_end = high + cycles // CORE_PER_TICK + 2
                    if sample_of(restart_word + 1) - 1 <= reset_end:
                        raise ValueError("the restart word is pushed before the core reset ends")
                    if sample_of(restart_word - BLOCK_WORDS + 1) - 1 > reset_end - 2 * SEEN_DOWN_TICKS:
                        raise ValueError("the ring writer would restart on an earlier block")
                    state.loop = GainLoop()
                    state.regs = Registers()
                    state.lost_pending = None
                    synced = False
                    state.first_block_done = None
                    restart_after = (epoch, restart_word)
                    state.emit(OP_CORE_RESET, ANCHOR_WORD, epoch, number & WORD_MASK, command.offset, cycles,
                               epoch, restart_word & WORD_MASK)
                elif command.op == OP_STOP:
                    (ticks,) = command.args
                    begin = sample_of(number + 1) + command.offset // CORE_PER_TICK + DELIVERY_TICKS[0]
                    stop = (begin, begin + ticks, begin + DELIVERY_TICKS[1] + ticks + 1)
                    state.emit(OP_STOP, ANCHOR_WORD, epoch, number & WORD_MASK, command.offset, ticks)

    missing = [command for command in case.commands if id(command) not in used]
    if missing:
        raise ValueError(f"{len(missing)} commands anchored to words that are never delivered, first "
                         f"{missing[0]}")
    for stream, cycles, _ in resets:
        state.emit(OP_SMP_RESET, ANCHOR_STREAM, stream, 0, 0, cycles)
    for epoch, number in case.drops:
        state.emit(OP_DROP, ANCHOR_WORD, epoch, number & WORD_MASK, 0)
    state.emit(OP_END, ANCHOR_STREAM, case.samples, 0, 0)
    return state, values_i, values_q


# Scenarios
def scenario_auto(seed):
    """Automatic mode with short windows, writes at several offsets within a block and in a window's last
    word, limits reached with their flags, frozen mode with a manual word, and the writes that answer
    PSLVERR. Receiver time wraps at 2^48 in the middle."""
    samples = 480 * WORD
    tick_start = (1 << 48) - 200 * WORD
    case = Case(samples, seed, steps=((160 * WORD, 6.0), (300 * WORD, -12.0)), tick_start=tick_start)
    w = case.word

    # Before the first block completes every stamped write is refused
    case.write(0, w(0), 30, GAIN_CFG, 0x5555_0341)
    case.write(0, w(7), 1, GAIN_MANUAL, 0x90)
    case.read(0, w(7), 40, GAIN_CFG)
    # Unmapped, misaligned and read-only offsets
    for index, addr in enumerate(UNMAPPED + (0x251,)):
        case.read(0, w(3), 40 + 8 * index, addr)
        case.write(0, w(4), 40 + 8 * index, addr, 0xFFFFFFFF)
    for index, addr in enumerate(READ_ONLY):
        case.write(0, w(5), 40 + 8 * index, addr, 0)

    # Automatic, N = 2, S = 3, taken mid-block
    case.write(0, w(10), 200, GAIN_CFG, 0x5555_0321)
    case.read(0, w(10), 260, GAIN_STAMP_LO)
    case.read(0, w(10), 280, GAIN_STAMP_HI)
    case.read(0, w(10), 300, GAIN_STATUS)
    # Bad values: mode 3, N of 10 and 15, MIN above MAX after the strobe merge
    case.write(0, w(12), 100, GAIN_CFG, 0x5555_0323)
    case.write(0, w(12), 140, GAIN_CFG, 0x5555_03A1)
    case.write(0, w(12), 180, GAIN_CFG, 0x0000_00F0, 0x1)
    case.write(0, w(12), 220, GAIN_LIMIT, 0x0000_4050)
    case.write(0, w(13), 100, GAIN_LIMIT, 0x0000_0060, 0x1)
    case.write(0, w(14), 100, GAIN_LIMIT, 0x0000_5000, 0x2)
    case.write(0, w(14), 200, GAIN_LIMIT, 0x0000_FF00)

    # TARGET changes at offsets 0 to 3 of a block's last word, which also ends a window
    for index, offset in enumerate((0, 1, 2, 3)):
        case.write(0, w(39 + 16 * index), offset, GAIN_CFG, (0x5000 + 0x400 * index) << 16 | 0x0321)
    # Three registers written while one block fills, sending one word
    case.write(0, w(105), 150, GAIN_LIMIT, 0x8878)
    case.write(0, w(106), 150, GAIN_MANUAL, 0x77)
    case.write(0, w(106), 300, GAIN_CFG, 0x5555_0321)
    case.read(0, w(107), 100, GAIN_LIMIT)
    # The level steps up 6 dB at word 160: the loop hits MIN = 120 and sets the flag
    case.write(0, w(200), 200, GAIN_STATUS, 0x0006_0000, 0x3)
    case.write(0, w(204), 200, GAIN_STATUS, 0x0002_0000, 0x4)
    # Clearing writes swept over the cycles after a window end at the minimum, so that one of them meets the
    # cycle in which the flag sets again
    for index in range(11):
        case.write(0, w(211 + 4 * index), index, GAIN_STATUS, 0x0002_0000)
    # Wider limits, then the level falls 12 dB at word 300 and the loop hits MAX = 0x90
    case.write(0, w(250), 100, GAIN_LIMIT, 0x9050)
    case.write(0, w(340), 100, GAIN_STATUS, 0x0007_0000)
    # Frozen, then a manual word written while frozen, then manual mode
    case.write(0, w(380), 100, GAIN_CFG, 0x5555_0322)
    case.write(0, w(390), 100, GAIN_MANUAL, 0xA0)
    case.write(0, w(420), 100, GAIN_CFG, 0x5555_0320)
    case.read(0, w(430), 100, GAIN_MANUAL)
    # Back to automatic from manual starts from MANUAL * 256 + 128, in the last word of a window
    case.write(0, w(447), 0, GAIN_CFG, 0x5555_0311)
    return case


def scenario_resets(seed):
    """Each reset alone in mid-traffic, short and long, with an access in the first cycle after each, and a
    time lost by a lost word with a write pending."""
    samples = 720 * WORD
    case = Case(samples, seed, steps=((200 * WORD, 6.0),))
    w = case.word
    auto = 0x5555_0321
    case.write(0, w(10), 100, GAIN_CFG, auto)
    # Short core reset of 180 cycles (16 sample cycles) while the word of the window ending at word 63 waits
    # in the sample domain for its tick: the word is dropped. An access comes in the first cycle after.
    case.core_reset(0, w(63), 300, 180, w(64))
    case.read(0, w(63), 480, GAIN_STATUS)
    case.write(0, w(63), 490, GAIN_CFG, auto)
    case.read(0, w(66), 60, GAIN_CFG)
    case.write(0, w(82), 100, GAIN_CFG, auto)
    # Long core reset of 3,000 cycles, also with a word waiting
    case.core_reset(0, w(151), 300, 3000, w(160))
    case.read(0, w(151), 3300, GAIN_COUNT)
    case.write(0, w(170), 100, GAIN_CFG, auto)
    # A write pending when a word is lost: it takes effect at the time lost
    case.write(0, w(250), 100, GAIN_CFG, 0x6000_0321)
    case.drop(0, w(252))
    case.read(0, w(256), 100, GAIN_STATUS)
    # Sample-domain resets, short and long, with a read in the first core cycle after each
    case.smp_reset(330 * WORD + 20, 16, reads_after=(GAIN_STATUS,))
    case.smp_reset(500 * WORD + 30, 300, reads_after=(GAIN_COUNT,))
    return case


def scenario_late(seed):
    """The core clock stops long enough that a manual word decided in the meantime reaches the sample domain
    after its tick: the port takes it on the next edge and GAIN_STATUS bit 16 sets."""
    samples = 200 * WORD
    case = Case(samples, seed)
    w = case.word
    case.write(0, w(10), 100, GAIN_CFG, 0x5555_0320)
    case.write(0, w(20), 100, GAIN_MANUAL, 0x70)
    case.read(0, w(30), 100, GAIN_STATUS)
    # MANUAL = 0x98 stamped for block 8; block 7 completes while the clock is stopped for 200 ticks
    case.write(0, w(60), 100, GAIN_MANUAL, 0x98)
    case.stop(0, w(61), 100, 200)
    case.read(0, w(80), 100, GAIN_STATUS)
    case.write(0, w(82), 100, GAIN_STATUS, 0x0001_0000, 0x4)
    case.read(0, w(84), 100, GAIN_STATUS)
    # A second word sent on time after the stop
    case.write(0, w(100), 100, GAIN_MANUAL, 0x80)
    # A core reset of four cycles, shorter than the crossing's rule, while the sample domain still holds the
    # acknowledge of the word just sent (the same word again, so the port does not depend on whether the
    # sample domain saw the reset). An access comes in the first cycle after.
    case.write(0, w(120), 100, GAIN_MANUAL, 0x80)
    case.core_reset(0, w(127), 40, 4, w(128))
    case.read(0, w(127), 44, GAIN_STATUS)
    case.read(0, w(140), 100, GAIN_TICK_LO)
    return case


def scenario_settle(seed):
    """Automatic mode at the reset's window and shift (N = 6, S = 5), with the input level stepped by +6 dB
    and back by -6 dB, as in the settling target."""
    step_up = 160 * 512
    step_down = 1000 * 512
    samples = 1840 * 512
    case = Case(samples, seed, steps=((step_up, 6.0), (step_down, -6.0)))
    case.write(0, case.word(10), 100, GAIN_CFG, 0x5555_0561)
    case.settle = (step_up, step_down)
    return case


def scenario_burst(seed):
    """Automatic mode with windows of one word and MIN = MAX = 128, so the port never moves while the flags and
    the integrator follow every word. The core clock stops three times, and the words queued meanwhile reach
    the loop four cycles apart, which is the fastest the ring writer writes. Their words are late."""
    samples = 400 * WORD
    case = Case(samples, seed)
    w = case.word
    case.clear_flags = True
    case.write(0, w(10), 100, GAIN_LIMIT, 0x8080)
    case.write(0, w(10), 140, GAIN_CFG, 0x5555_0601)
    for index, first in enumerate((60, 150, 260)):
        case.stop(0, w(first), 100 + 37 * index, 300 + 64 * index)
        case.write(0, w(first + 30), 100, GAIN_STATUS, 0x0001_0000, 0x4)
    return case


def scenario_random(seed):
    """Seeded random register traffic: writes of every gain register with good and bad values under random
    strobes, at random cycles of random words (the cycles of a block's completion included), clearing writes
    and reads, over a level that steps up and down."""
    rng = np.random.default_rng(seed + 7000)
    words = 640
    case = Case(words * WORD, seed, steps=((200 * WORD, 4.0), (420 * WORD, -9.0)))
    w = case.word
    case.write(0, w(9), 100, GAIN_CFG, 0x5555_0321)
    for number in range(12, words - 4):
        if rng.random() > 0.3:
            continue
        offsets = sorted(rng.choice(np.arange(6, 140), size=int(rng.integers(1, 3)), replace=False) * 4)
        if number % BLOCK_WORDS == BLOCK_WORDS - 1 and rng.random() < 0.5:
            offsets[0] = int(rng.integers(0, 4))
        for offset in offsets:
            kind = rng.choice(["cfg", "limit", "manual", "clear", "read"], p=[0.3, 0.2, 0.15, 0.15, 0.2])
            if offset < STATE_READ_OFFSET and kind in ("clear", "read"):
                kind = "cfg"
            strobe = int(rng.integers(1, 16)) if rng.random() < 0.3 else 0xF
            if kind == "cfg":
                mode = int(rng.choice([0, 1, 1, 1, 2, 3]))
                window = int(rng.choice([0, 1, 2, 2, 3, 4, 10, 15]))
                shift = int(rng.integers(2, 9))
                target = int(rng.integers(0x2000, 0x8000))
                case.write(0, w(number), int(offset), GAIN_CFG, target << 16 | shift << 8 | window << 4 | mode,
                           strobe)
            elif kind == "limit":
                low, high = sorted(int(value) for value in rng.integers(60, 200, size=2))
                if rng.random() < 0.2:
                    low, high = high, low
                case.write(0, w(number), int(offset), GAIN_LIMIT, high << 8 | low, strobe)
            elif kind == "manual":
                case.write(0, w(number), int(offset), GAIN_MANUAL, int(rng.integers(0, 256)), strobe)
            elif kind == "clear":
                case.write(0, w(number), int(offset), GAIN_STATUS,
                           int(rng.integers(0, 8)) << 16, strobe)
            else:
                addr = int(rng.choice([GAIN_CFG, GAIN_LIMIT, GAIN_MANUAL, GAIN_STATUS, GAIN_COUNT,
                                       GAIN_STAMP_LO, GAIN_STAMP_HI, GAIN_TICK_LO, GAIN_TICK_HI, 0x274]))
                case.read(0, w(number), int(offset), addr)
    return case


SCENARIOS = {"auto": scenario_auto, "resets": scenario_resets, "late": scenario_late, "settle": scenario_settle,
             "burst": scenario_burst, "random": scenario_random}


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", choices=sorted(SCENARIOS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--band", type=int, choices=(0, 1), default=0, help="the band whose register page is used")
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args(argv)

    case = SCENARIOS[args.scenario](args.seed)
    case.band = args.band
    state, values_i, values_q = walk(case)
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    words = lfg_samples.level_words(values_i, values_q)
    (out / "levels.hex").write_text("".join(f"{word:08x}\n" for word in words))
    (out / "gain_threshold.hex").write_text("".join(f"{value:05x}\n" for value in THRESHOLD_TABLE))
    (out / "expect_port.hex").write_text("".join(f"{value:05x}\n" for value in state.expected_port()))
    (out / "script.txt").write_text("".join(" ".join(f"{field:x}" for field in line) + "\n"
                                            for line in state.script))
    print(f"gain case {args.scenario}: {case.samples} samples, {state.windows} windows, {state.reads} reads "
          f"against the model, {len(state.script)} script lines")
    steps = getattr(case, "settle", ())
    for index, step in enumerate(steps):
        following = steps[index + 1] if index + 1 < len(steps) else case.samples
        fractions = [item for item in interval_fractions(state.port_run(), step)
                     if item[0] + 512 * WORD <= following]
        settled = settling(fractions, step, 0x5555 / 65536)
        print(f"model: settling after the level step at sample {step}: "
              f"{'not settled' if settled is None else f'{settled / 40920:.2f} ms'} (information, not a check)")
    for command in state.count_skipped:
        print(f"GAIN_COUNT M not compared after word {command.word & WORD_MASK}: its window holds samples "
              f"quantized while a late word was on its way")
    return 0


if __name__ == "__main__":
    sys.exit(main())
