"""Gain loop of one band, and the loop closed through the testbench front end on values before quantization."""

from dataclasses import dataclass, field

import numpy as np

from .frontend import THRESHOLD_TABLE, front_end
from .ring import SAMPLES_PER_WORD, WORDS_PER_BLOCK, pack_two_bit_words

MODE_MANUAL = 0
MODE_AUTO = 1
MODE_FROZEN = 2

RESET_WORD = 128
WORD_SHIFT = 8
HALF_STEP = 1 << (WORD_SHIFT - 1)
WINDOW_MAX = 9
ERROR_W = 17
UPDATE_W = 18

# Register fields
GAIN_CFG_RESET = 0x5555_0560
GAIN_LIMIT_RESET = 0x0000_FF00
GAIN_MANUAL_RESET = RESET_WORD


@dataclass(frozen=True)
class GainConfig:
    mode: int = MODE_MANUAL
    window: int = 6
    shift: int = 5
    target: int = 0x5555
    minimum: int = 0
    maximum: int = 255
    manual: int = RESET_WORD

    @classmethod
    def from_registers(cls, cfg=GAIN_CFG_RESET, limit=GAIN_LIMIT_RESET, manual=GAIN_MANUAL_RESET):
        return cls(mode=cfg & 3, window=(cfg >> 4) & 15, shift=(cfg >> 8) & 15, target=(cfg >> 16) & 0xFFFF,
                   minimum=limit & 0xFF, maximum=(limit >> 8) & 0xFF, manual=manual & 0xFF)

    def registers(self):
        """GAIN_CFG, GAIN_LIMIT and GAIN_MANUAL values."""
        cfg = self.mode | (self.window << 4) | (self.shift << 8) | (self.target << 16)
        return cfg, self.minimum | (self.maximum << 8), self.manual

    def check(self):
        errors = []
        if self.mode == 3:
            errors.append("mode")
        if self.window > WINDOW_MAX:
            errors.append("window")
        if self.minimum > self.maximum:
            errors.append("limits")
        return errors


def signed_field(value, width):
    """Value that must fit in a signed field of the given width."""
    if not -(1 << (width - 1)) <= value < 1 << (width - 1):
        raise AssertionError(f"{value} overflows {width} bits")
    return value


def window_error(target, count, window):
    """e = TARGET - (M << (9 - N)), the fraction error in units of 2^-16."""
    return signed_field(target - (count << (WINDOW_MAX - window)), ERROR_W)


@dataclass(frozen=True)
class Write:
    """Gain register writes stamped at block B_eff, as the new configuration they leave."""

    block: int
    config: GainConfig


@dataclass(frozen=True)
class Window:
    last_word: int
    count: int
    mode: int
    word: int
    integrator: int
    at_minimum: bool
    at_maximum: bool


@dataclass(frozen=True)
class SentWord:
    """A word sent to the sample domain: decided at the end of word number decided, applied from apply_tick."""

    decided: int
    word: int
    apply_tick: int


@dataclass
class GainLoop:
    config: GainConfig = field(default_factory=GainConfig)
    integrator: int = RESET_WORD << WORD_SHIFT | HALF_STEP
    word: int = RESET_WORD
    start: int = 0
    count: int = 0
    sticky_minimum: bool = False
    sticky_maximum: bool = False
    windows_done: int = 0
    last_count: int = 0
    apply_tick: int = 0

    def window_length(self):
        return 1 << self.config.window

    def end_window(self, last_word):
        """Update of a complete window under the configuration in force."""
        config = self.config
        at_minimum = at_maximum = False
        if config.mode == MODE_AUTO:
            error = window_error(config.target, self.count, config.window)
            update = signed_field(self.integrator + (error >> config.shift), UPDATE_W)
            low = config.minimum << WORD_SHIFT
            high = (config.maximum << WORD_SHIFT) | ((1 << WORD_SHIFT) - 1)
            self.integrator = min(max(update, low), high)
            at_minimum = update < low
            at_maximum = update > high
            self.word = self.integrator >> WORD_SHIFT
            self.sticky_minimum |= at_minimum
            self.sticky_maximum |= at_maximum
        elif config.mode == MODE_MANUAL:
            self.word = config.manual
            self.integrator = config.manual << WORD_SHIFT | HALF_STEP
        window = Window(last_word, self.count, config.mode, self.word, self.integrator, at_minimum, at_maximum)
        self.last_count = self.count
        self.windows_done = (self.windows_done + 1) & 0xFF
        self.count = 0
        return window

    def take_effect(self, config, first_word):
        """New configuration at the first word of its block: an open window is dropped and windows restart."""
        self.config = config
        if config.mode == MODE_MANUAL:
            self.word = config.manual
            self.integrator = config.manual << WORD_SHIFT | HALF_STEP
        self.start = first_word
        self.count = 0

    def restart(self, first_word, pending=None):
        """Ring writer restart after a core reset or a time lost: windows from first_word, word resent.

        A configuration still pending at a time lost takes effect first."""
        if pending is not None:
            self.take_effect(pending, first_word)
        self.start = first_word
        self.count = 0

    def core_reset(self):
        """Every register back to its reset value: manual mode, word 128."""
        self.__init__()

    def take(self, number, magnitudes, write=None):
        """One word written to the ring, with its count of set magnitude bits and a write taking effect at the
        next word. Returns (window or None, sent word or None)."""
        self.count += magnitudes
        window = None
        if (number - self.start + 1) % self.window_length() == 0 and number >= self.start:
            window = self.end_window(number)
        sent = None
        if write is not None:
            self.take_effect(write.config, number + 1)
            sent = SentWord(number, self.word, (number + 2) * SAMPLES_PER_WORD)
        elif window is not None and window.mode == MODE_AUTO:
            sent = SentWord(number, self.word, (number + 2) * SAMPLES_PER_WORD)
        if sent is not None:
            self.apply_tick = sent.apply_tick
        return window, sent


@dataclass
class GainRun:
    """Closed-loop result: quantized bits, the gain word at each sample, windows and the words sent."""

    first_word: int
    sign_i: np.ndarray
    mag_i: np.ndarray
    sign_q: np.ndarray
    mag_q: np.ndarray
    words: np.ndarray
    windows: list
    sent: list

    def sample_words(self):
        """Two-bit sample words (signs in bits 127:0, magnitudes above) as captured, before the ring writer."""
        return pack_two_bit_words(self.sign_i, self.mag_i, self.sign_q, self.mag_q)


def run_closed_loop(values_i, values_q, loop=None, first_word=0, writes=(), port_word=RESET_WORD, restart=True,
                    table=THRESHOLD_TABLE, pending=None):
    """A band's loop run word by word on values before quantization, from word number first_word.

    The run begins where the ring writer starts (after a reset or a time lost), which resends the loop's word
    when restart is set. The front end quantizes sample t with the word of the latest apply tick at or before t,
    and port_word before the first. Writes are Write records, at most one per block, and pending is a
    configuration still pending at the time lost that the run restarts from."""
    loop = GainLoop() if loop is None else loop
    samples = len(values_i) - len(values_i) % SAMPLES_PER_WORD
    by_block = {item.block: item for item in writes}
    if len(by_block) != len(writes):
        raise ValueError("one Write per block: merge writes that share a B_eff")
    words = np.empty(samples, dtype=np.int64)
    bits = [np.empty(samples, dtype=np.uint8) for _ in range(4)]
    in_flight = []
    windows = []
    sent = []
    current = port_word
    if restart:
        loop.restart(first_word, pending)
    for index in range(samples // SAMPLES_PER_WORD):
        number = first_word + index
        tick = number * SAMPLES_PER_WORD
        span = slice(index * SAMPLES_PER_WORD, (index + 1) * SAMPLES_PER_WORD)
        words[span] = current
        for apply_tick, word in in_flight:
            if apply_tick < tick + SAMPLES_PER_WORD:
                words[span][max(apply_tick - tick, 0):] = word
                current = word
        in_flight = [item for item in in_flight if item[0] >= tick + SAMPLES_PER_WORD]

        quantized = front_end(values_i[span], values_q[span], words[span], table)
        for target, value in zip(bits, quantized):
            target[span] = value
        count = int(quantized[1].sum()) + int(quantized[3].sum())

        write = by_block.get((number + 1) // WORDS_PER_BLOCK) if (number + 1) % WORDS_PER_BLOCK == 0 else None
        if restart and index == 0:
            # The restart's word and a window of one word ending on w0 send one word, the one after both
            window, word_sent = loop.take(number, count, write)
            if word_sent is None:
                word_sent = SentWord(number, loop.word, (number + 2) * SAMPLES_PER_WORD)
                loop.apply_tick = word_sent.apply_tick
        else:
            window, word_sent = loop.take(number, count, write)
        if window is not None:
            windows.append(window)
        if word_sent is not None:
            sent.append(word_sent)
            in_flight.append((word_sent.apply_tick, word_sent.word))
    return GainRun(first_word, *bits, words, windows, sent)


def interval_fractions(run, step_tick, interval_words=512):
    """Magnitude fraction of the front end's samples over consecutive intervals from step_tick on:
    (start tick, fraction) pairs, whole intervals only."""
    first = step_tick - run.first_word * SAMPLES_PER_WORD
    length = interval_words * SAMPLES_PER_WORD
    result = []
    for start in range(first, len(run.mag_i) - length + 1, length):
        set_bits = int(run.mag_i[start:start + length].sum()) + int(run.mag_q[start:start + length].sum())
        result.append((start + run.first_word * SAMPLES_PER_WORD, set_bits / (2 * length)))
    return result


def settling(fractions, step_tick, target, band=0.02):
    """Settling as the specification measures it: the start of the first interval from which every later one
    is within band of target, in ticks after the step, or None when the last interval is off."""
    settled = None
    for start, fraction in fractions:
        if abs(fraction - target) > band:
            settled = None
        elif settled is None:
            settled = start - step_tick
    return settled
