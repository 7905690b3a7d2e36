"""Code generator model: LFSR and memory codes, secondary codes, chip windows and seeks."""

import math
from dataclasses import dataclass, field

LFSR_W = 14
LFSR_MASK = (1 << LFSR_W) - 1
CHIP_W = 14
PERIOD_MASK = (1 << 32) - 1
CODE_LEN_MIN = 1023
CODE_LEN_MAX = 10230
SEC_LEN_MAX = 100
WINDOW_CHIPS = 160
WINDOW_LEAD = 2
RESET_MIN = 8
CODE_RAM_WORDS = 1024
CODE_RAM_W = 256

SOURCE_LFSR = 0
SOURCE_MEMORY = 1


def parity(value):
    return bin(value).count("1") & 1


@dataclass(frozen=True)
class Lfsr:
    feedback: int = 0
    output: int = 0
    seed: int = 0
    reset: int = 1023
    galois: bool = False

    def out(self, state):
        return parity(state & self.output)

    def step(self, state):
        if self.galois:
            return (state >> 1) ^ (self.feedback if state & 1 else 0)
        return ((state << 1) | parity(state & self.feedback)) & LFSR_MASK


@dataclass(frozen=True)
class CodeState:
    """Code state at one chip: the registers hold the state that gives this chip."""

    period: int = 0
    chip: int = 0
    sec: int = 0
    lfsr_a: int = 0
    lfsr_b: int = 0
    count_a: int = 0
    count_b: int = 0

    def fields(self):
        return (self.period, self.chip, self.sec, self.lfsr_a, self.lfsr_b, self.count_a, self.count_b)


@dataclass
class CodeConfig:
    source: int = SOURCE_LFSR
    combine: bool = False
    length: int = 1023
    mem_base: int = 0
    lfsr_a: Lfsr = field(default_factory=Lfsr)
    lfsr_b: Lfsr = field(default_factory=Lfsr)
    sec_len: int = 1
    sec_code: int = 0

    def check(self):
        """Return the list of reasons the configuration would be refused."""
        errors = []
        if not CODE_LEN_MIN <= self.length <= CODE_LEN_MAX:
            errors.append("code length")
        if not 1 <= self.sec_len <= SEC_LEN_MAX:
            errors.append("secondary length")
        if not all(RESET_MIN <= lfsr.reset <= LFSR_MASK for lfsr in (self.lfsr_a, self.lfsr_b)):
            errors.append("reset length")
        words = (self.length + CODE_RAM_W - 1) // CODE_RAM_W
        if self.source == SOURCE_MEMORY and self.mem_base + words > CODE_RAM_WORDS:
            errors.append("memory code past the end of the RAM")
        return errors

    def code_cfg_word(self):
        return (self.source | (int(self.combine) << 1) | (int(self.lfsr_a.galois) << 2)
                | (int(self.lfsr_b.galois) << 3))

    def registers(self):
        """Channel window offsets and values that program this configuration.

        The source is set to LFSR first and to its final value last, because every write checks the whole
        entry and a memory code near the RAM end is valid only once CODE_LEN and MEM_BASE agree."""
        regs = [
            (0x40, self.code_cfg_word() & ~SOURCE_MEMORY),
            (0x44, self.length),
            (0x48, self.mem_base),
            (0x4C, self.lfsr_a.feedback),
            (0x50, self.lfsr_a.output),
            (0x54, self.lfsr_a.seed),
            (0x58, self.lfsr_a.reset),
            (0x5C, self.lfsr_b.feedback),
            (0x60, self.lfsr_b.output),
            (0x64, self.lfsr_b.seed),
            (0x68, self.lfsr_b.reset),
            (0x6C, self.sec_len),
        ]
        for index in range(4):
            regs.append((0x70 + 4 * index, (self.sec_code >> (32 * index)) & 0xFFFFFFFF))
        regs.append((0x40, self.code_cfg_word()))
        return regs


class CodeRam:
    """1,024 words of 256 bits, as seen through the APB code RAM window."""

    def __init__(self):
        self.words = [0] * CODE_RAM_WORDS

    def bit(self, address, index):
        return (self.words[address] >> index) & 1

    def load_code(self, base, chips):
        """Place a memory code (sequence of 0/1) at word address base."""
        for start in range(0, len(chips), CODE_RAM_W):
            value = 0
            for index, chip in enumerate(chips[start:start + CODE_RAM_W]):
                value |= (int(chip) & 1) << index
            self.words[base + start // CODE_RAM_W] = value

    def apb_words(self, first_word, last_word):
        """(APB word index, value) pairs covering RAM words first_word..last_word."""
        for address in range(first_word, last_word + 1):
            for part in range(8):
                yield 8 * address + part, (self.words[address] >> (32 * part)) & 0xFFFFFFFF


class CodeGenerator:
    """Chip sequence of one channel's configuration, stepped the way the generator steps."""

    def __init__(self, config, ram=None):
        self.config = config
        self.ram = ram if ram is not None else CodeRam()
        self._table = None

    # Single chip step
    def sec_bit(self, sec):
        return (self.config.sec_code >> sec) & 1

    def primary(self, state):
        cfg = self.config
        if cfg.source == SOURCE_MEMORY:
            chip = state.chip
            return self.ram.bit(cfg.mem_base + chip // CODE_RAM_W, chip % CODE_RAM_W)
        value = cfg.lfsr_a.out(state.lfsr_a)
        if cfg.combine:
            value ^= cfg.lfsr_b.out(state.lfsr_b)
        return value

    def value(self, state):
        return self.primary(state) ^ self.sec_bit(state.sec)

    def period_start(self, period, sec):
        cfg = self.config
        if cfg.source == SOURCE_MEMORY:
            return CodeState(period & PERIOD_MASK, 0, sec)
        return CodeState(period & PERIOD_MASK, 0, sec, cfg.lfsr_a.seed & LFSR_MASK, cfg.lfsr_b.seed & LFSR_MASK, 0, 0)

    def step(self, state):
        """One chip forward; memory codes keep both registers and counts at 0."""
        cfg = self.config
        if state.chip + 1 == cfg.length:
            sec = 0 if state.sec + 1 >= cfg.sec_len else state.sec + 1
            return self.period_start(state.period + 1, sec)
        if cfg.source == SOURCE_MEMORY:
            return CodeState(state.period, state.chip + 1, state.sec)
        lfsr_a, count_a = self._step_register(cfg.lfsr_a, state.lfsr_a, state.count_a)
        lfsr_b, count_b = self._step_register(cfg.lfsr_b, state.lfsr_b, state.count_b)
        return CodeState(state.period, state.chip + 1, state.sec, lfsr_a, lfsr_b, count_a, count_b)

    @staticmethod
    def _step_register(lfsr, value, count):
        if count + 1 == lfsr.reset:
            return lfsr.seed & LFSR_MASK, 0
        return lfsr.step(value), count + 1

    # Whole period tables
    def table(self):
        """Per chip of one period: (register A, register B, count A, count B, primary chip)."""
        if self._table is None:
            rows = []
            state = self.period_start(0, 0)
            for _ in range(self.config.length):
                rows.append((state.lfsr_a, state.lfsr_b, state.count_a, state.count_b, self.primary(state)))
                state = self.step(state)
            self._table = rows
        return self._table

    def primary_chips(self):
        return [row[4] for row in self.table()]

    def state_at(self, period, chip, sec):
        lfsr_a, lfsr_b, count_a, count_b, _ = self.table()[chip]
        return CodeState(period & PERIOD_MASK, chip, sec, lfsr_a, lfsr_b, count_a, count_b)

    def advance(self, period, chip, sec, chips):
        """Position reached after moving a number of chips forward."""
        cfg = self.config
        total = chip + chips
        periods, chip = divmod(total, cfg.length)
        return (period + periods) & PERIOD_MASK, chip, (sec + periods) % cfg.sec_len

    def back(self, period, chip, sec, chips):
        """Position a few chips earlier (fewer than one period)."""
        cfg = self.config
        if chip >= chips:
            return period, chip - chips, sec
        sec = sec - 1 if sec > 0 else cfg.sec_len - 1
        return (period - 1) & PERIOD_MASK, chip - chips + cfg.length, sec

    # Window generator
    def window(self, base, advance):
        """160-chip window from a base state, stepping from the registers in the request.

        A period start at offsets 1 to 159 is flagged; a base on chip 0 is not."""
        chips = 0
        wrap = False
        wrap_off = 0
        state = base
        next_state = base
        for offset in range(max(WINDOW_CHIPS, advance)):
            if offset < WINDOW_CHIPS:
                if offset > 0 and state.chip == 0:
                    wrap = True
                    wrap_off = offset
                chips |= self.value(state) << offset
            state = self.step(state)
            if offset + 1 == advance:
                next_state = state
        return ChipWindow(chips, wrap, wrap_off, next_state)

    # Seek path
    def seek(self, chip, sec, period, advance):
        """Window base for a prompt that moves a number of chips forward."""
        period, chip, sec = self.advance(period, chip, sec, advance)
        period, chip, sec = self.back(period, chip, sec, WINDOW_LEAD)
        return self.state_at(period, chip, sec)

    def base_for_prompt(self, period, chip, sec):
        """Window base state for a prompt at the given position."""
        return self.seek(chip, sec, period, 0)


@dataclass(frozen=True)
class ChipWindow:
    chips: int
    wrap: bool
    wrap_off: int
    next: CodeState
    switched: bool = False
    old_next: int = 0
    new_prev: int = 0
    advance: int = 0

    def chip(self, offset):
        return (self.chips >> offset) & 1


# Bank switch of an armed commit
RATE_SAME = 0
RATE_UP = 1
RATE_DOWN = 2
CODE_WORD_MAX = 0x4400_0000
RATE_DOWN_FACTOR = 0x1999_999A
FAST_MODE = 2
FRAC_MASK = (1 << 32) - 1


@dataclass(frozen=True)
class BankSwitch:
    """Target period p_t and its secondary index in the new bank."""

    period: int
    sec: int


def rate_change(old_mode, new_mode):
    if (old_mode == FAST_MODE) == (new_mode == FAST_MODE):
        return RATE_SAME
    return RATE_UP if new_mode == FAST_MODE else RATE_DOWN


def convert_code_word(word, rate):
    if rate == RATE_UP:
        return min(10 * word, CODE_WORD_MAX)
    if rate == RATE_DOWN:
        return (word * RATE_DOWN_FACTOR) >> 32
    return word


def switch_advance(code_frac, code_fw, code_fw2, dump_sample, samples=512):
    """E of a burst whose switch dump is at dump_sample: the new code fraction and the chips the base moves."""
    total = code_frac + dump_sample * code_fw + (samples - dump_sample) * code_fw2
    return total & FRAC_MASK, total >> 32


def period_before(first, second):
    return ((first - second) & PERIOD_MASK) >> 31 == 1


def switched_window(old, new, base, advance, switch):
    """Window of a burst while a commit is pending, from a base in the old bank.

    Chips before chip 0 of the target period come from the old generator, and from there on the new generator
    runs from period p_t with secondary index sec_t. A base already at or past p_t belongs to the new bank."""
    if not period_before(base.period, switch.period):
        window = new.window(base, advance)
        return ChipWindow(window.chips, window.wrap, window.wrap_off, window.next, advance=advance)
    chips = 0
    wrap = False
    wrap_off = 0
    switched = False
    old_next = 0
    new_prev = 0
    generator = old
    state = base
    next_state = base
    for offset in range(max(WINDOW_CHIPS, advance + 1)):
        if offset > 0 and generator is old and state.chip == 0 and state.period == switch.period:
            old_next = old.value(state)
            state = new.period_start(switch.period, switch.sec)
            generator = new
            switched = offset < WINDOW_CHIPS
            last = new.config.length - 1
            before = new.state_at(switch.period - 1, last, (switch.sec - 1) % new.config.sec_len)
            new_prev = new.value(before)
        if offset == advance:
            next_state = state
        if offset < WINDOW_CHIPS:
            if offset > 0 and state.chip == 0:
                wrap = True
                wrap_off = offset
            chips |= generator.value(state) << offset
        state = generator.step(state)
    if not switched:
        old_next = new_prev = 0
    return ChipWindow(chips, wrap, wrap_off, next_state, switched, old_next, new_prev, advance)


def target_period(p0, bit_start, old_length, new_length):
    """First period at or after p0 that starts an integration under both lengths."""
    common = math.lcm(old_length, new_length)
    for step in range(2 * common):
        period = (p0 + step) & PERIOD_MASK
        if ((period - bit_start) & PERIOD_MASK) % common == 0:
            return period
    raise ValueError("no common integration start")


def first_switch_period(base, code_frac, code_fw, length):
    """p0: the first period whose first sample is at or after sample 0 of the block that starts from base.

    The prompt of sample 0 is two chips ahead of the base. A start at window offset 1, or 2 with the prompt
    of the block's previous sample already there, was dumped by the block before."""
    start = length - base.chip
    if start > WINDOW_LEAD:
        return (base.period + 1) & PERIOD_MASK
    if start == WINDOW_LEAD and code_frac < code_fw:
        return (base.period + 1) & PERIOD_MASK
    return (base.period + 2) & PERIOD_MASK


def target_sec(old_sec_len, new_sec_len, sec_before, target):
    """Secondary index of p_t: the old sequence runs on when the lengths agree, else p_t mod SEC_LEN_new."""
    if old_sec_len == new_sec_len:
        return (sec_before + 1) % new_sec_len
    return target % new_sec_len

