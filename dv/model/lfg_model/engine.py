"""Correlator engine model: one burst of 512 samples of one channel."""

from dataclasses import dataclass, field

import numpy as np

from .code import RATE_SAME, CodeState, WINDOW_CHIPS, WINDOW_LEAD, switch_advance

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
ACC_W = 24
ACC_MASK = (1 << ACC_W) - 1
ACC_MAX = (1 << (ACC_W - 1)) - 1
ACC_MIN = -(1 << (ACC_W - 1))
GROUP = 8
GROUPS = 64
SAMPLES_PER_BLOCK = 512
WORDS_PER_BLOCK = 8
SAMPLES_PER_WORD = 64
SIGN_BITS = 2 * SAMPLES_PER_WORD
SIGN_MASK = (1 << SIGN_BITS) - 1
NUM_TAPS = 5
NUM_SUMS = 2 * NUM_TAPS
CODE_WORD_MAX = 0x4400_0000
SPACING_MIN = 3277
SPACING_MAX = 32768

WIPE_COS = (48, 46, 43, 37, 31, 22, 14, 5, -5, -14, -22, -31, -37, -43, -46, -48,
            -48, -46, -43, -37, -31, -22, -14, -5, 5, 14, 22, 31, 37, 43, 46, 48)
WIPE_SIN = (5, 14, 22, 31, 37, 43, 46, 48, 48, 46, 43, 37, 31, 22, 14, 5,
            -5, -14, -22, -31, -37, -43, -46, -48, -48, -46, -43, -37, -31, -22, -14, -5)
WIPE_BITS = 5
DITHER_STEP = 1 << 20
DITHER_LEVELS = 64

# Tap order VE, E, P, L, VL and their multiples of the spacing
TAP_STEPS = (2, 1, 0, -1, -2)
TAP_P = 2

DUMP = 0
LATCH = 1


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sign_extend_64(word):
    return signed(word, 32) & MASK64


@dataclass(frozen=True)
class EngineState:
    car_cycles: int = 0
    car_phase: int = 0
    code_frac: int = 0
    code: CodeState = field(default_factory=CodeState)
    acc: tuple = (0,) * NUM_SUMS
    next_epoch: int = 0
    partial: bool = False

    @property
    def carrier(self):
        return (self.car_cycles << 32) | self.car_phase


@dataclass(frozen=True)
class BurstSwitch:
    """New bank of a pending commit: it applies to the samples of the target period and later."""

    bank: int
    spacing: int
    boc: bool
    rate: int = RATE_SAME
    code_fw: int = 0


@dataclass(frozen=True)
class Burst:
    chan: int
    bank: int
    block: int
    state: EngineState
    car_fw: int
    code_fw: int
    spacing: int
    boc: bool
    latch: bool
    latch_off: int
    window: object
    samples: tuple
    sw: BurstSwitch = None
    two_bit: int = 0


@dataclass(frozen=True)
class DumpEvent:
    chan: int
    bank: int
    period: int
    partial: bool
    sums: tuple
    kind: int = DUMP
    switch: bool = False
    rate: int = RATE_SAME
    two_bit: int = 0


@dataclass(frozen=True)
class LatchEvent:
    chan: int
    bank: int
    epoch: int
    car_cycles: int
    car_phase: int
    code_period: int
    chip: int
    code_frac: int
    car_fw: int
    code_fw: int
    kind: int = LATCH


@dataclass(frozen=True)
class WriteBack:
    chan: int
    state: EngineState
    events: int
    sw_dump: bool = False


@dataclass
class BurstResult:
    events: list
    writeback: WriteBack
    dump_sample: int = -1


def chips_advanced(code_frac, code_fw):
    """Chips the window base moves in one burst."""
    return (code_frac + SAMPLES_PER_BLOCK * code_fw) >> 32


def prompt_position(code_frac, code_fw, sample):
    return (WINDOW_LEAD << 32) + code_frac + sample * code_fw


def dump_sample(burst):
    """Sample n with P(n-1) >> 32 < W <= P(n) >> 32 for a flagged period start W, or -1.

    P(-1) is the prompt of the block's previous sample, so a start the prompt reached before the
    burst is not dumped again, and one beyond P(511) is left to the next burst."""
    if not burst.window.wrap:
        return -1
    start = burst.window.wrap_off
    state = burst.state
    previous = (prompt_position(state.code_frac, burst.code_fw, 0) - burst.code_fw) >> 32
    for sample in range(SAMPLES_PER_BLOCK):
        current = prompt_position(state.code_frac, burst.code_fw, sample) >> 32
        if previous < start <= current:
            return sample
        previous = current
    return -1


def wipe_dither(ticks):
    """Dither of the wipe index from the sample tick: odd multiples of 2^20 from -63 to +63, one table bin wide."""
    level = ticks.astype(np.int64) % DITHER_LEVELS
    reversed_level = np.zeros_like(level)
    for bit in range(6):
        reversed_level |= ((level >> bit) & 1) << (5 - bit)
    return (2 * reversed_level - (DITHER_LEVELS - 1)) * DITHER_STEP


def wipe_index(carrier, ticks):
    """Table index of each sample: bits 31:27 of the carrier phase plus the dither, modulo 2^32.

    A block starts on a multiple of 512 ticks, so the sample number within the block stands for the tick."""
    phase = (carrier & np.uint64(MASK32)).astype(np.int64)
    return ((phase + wipe_dither(ticks)) & MASK32) >> (32 - WIPE_BITS)


def word_bits(words):
    raw = np.frombuffer(b"".join(word.to_bytes(16, "little") for word in words), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little").astype(np.int64)


def sample_values(words):
    """I and Q values of the samples of sample words: the sign gives -1 or +1, and a set magnitude bit weighs
    the sample 3. Bits 127:0 of a word hold the signs and bits 255:128 the magnitudes in the same order, so a
    one-bit word is a two-bit word with every magnitude zero."""
    bits = word_bits([word & SIGN_MASK for word in words])
    i_values = 1 - 2 * bits[0::2]
    q_values = 1 - 2 * bits[1::2]
    if any(word >> SIGN_BITS for word in words):
        weights = 1 + 2 * word_bits([word >> SIGN_BITS for word in words])
        i_values = i_values * weights[0::2]
        q_values = q_values * weights[1::2]
    return i_values, q_values


def tap_sums(burst, split):
    """Sums of the ten products over the samples before the split and from it on (all before for -1)."""
    state = burst.state
    samples = np.arange(SAMPLES_PER_BLOCK, dtype=np.uint64)
    i_values, q_values = sample_values(burst.samples)

    carrier = np.uint64(state.carrier) + samples * np.uint64(sign_extend_64(burst.car_fw))
    index = wipe_index(carrier, samples)
    cos = np.array(WIPE_COS)[index]
    sin = np.array(WIPE_SIN)[index]
    wiped_i = i_values * cos + q_values * sin
    wiped_q = q_values * cos - i_values * sin

    return replica_sums(burst, split, wiped_i, wiped_q)


def run_burst(burst):
    """Events and write-back of one burst, as the specification's correlator arithmetic gives them."""
    state = burst.state
    window = burst.window
    carrier_step = sign_extend_64(burst.car_fw)
    split = dump_sample(burst)

    before, after = tap_sums(burst, split)

    events = []
    dump = None
    partial = state.partial
    switch_dump = switch_dump_sample(burst, split) >= 0
    rate = burst.sw.rate if switch_dump else RATE_SAME
    totals = tuple(saturating_sum(signed(state.acc[k], ACC_W), before[k]) & ACC_MASK for k in range(NUM_SUMS))
    if split >= 0:
        dump = DumpEvent(burst.chan, burst.bank, state.code.period, state.partial, totals, DUMP, switch_dump, rate,
                         burst.two_bit)
        new_acc = tuple(value & ACC_MASK for value in after)
        partial = False
    else:
        new_acc = totals

    latch = None
    if burst.latch:
        latch = make_latch(burst, split)
    if dump and latch:
        events = [latch, dump] if burst.latch_off < split else [dump, latch]
    else:
        events = [event for event in (dump, latch) if event]

    if switch_dump and rate != RATE_SAME:
        code_frac, _ = switch_advance(state.code_frac, burst.code_fw, burst.sw.code_fw, split)
    else:
        code_frac = (state.code_frac + SAMPLES_PER_BLOCK * burst.code_fw) & MASK32
    new_state = EngineState(
        car_cycles=((state.carrier + SAMPLES_PER_BLOCK * carrier_step) & MASK64) >> 32,
        car_phase=(state.carrier + SAMPLES_PER_BLOCK * carrier_step) & MASK32,
        code_frac=code_frac,
        code=window.next,
        acc=new_acc,
        next_epoch=(state.next_epoch + (1 if burst.latch else 0)) & MASK32,
        partial=partial,
    )
    return BurstResult(events, WriteBack(burst.chan, new_state, len(events), switch_dump), split)


def make_latch(burst, split=-1):
    """State applied to sample L; the chip counts from a flagged period start once the prompt has passed it.

    A new sample of a switched burst carries the new bank and the switch's code word, which is V2 in the burst
    of a chip-rate switch dump and the burst's own word after it."""
    state = burst.state
    sample = burst.latch_off
    carrier = (state.carrier + sample * sign_extend_64(burst.car_fw)) & MASK64
    prompt = int(sample_positions(burst, split)[sample])
    offset = prompt >> 32
    bank, code_fw = burst.bank, burst.code_fw
    if burst.window.switched and offset >= burst.window.wrap_off:
        bank, code_fw = burst.sw.bank, burst.sw.code_fw
    if burst.window.wrap and offset >= burst.window.wrap_off:
        chip = offset - burst.window.wrap_off
        period = (state.code.period + 1) & MASK32
    else:
        chip = state.code.chip + offset
        period = state.code.period
    return LatchEvent(burst.chan, bank, state.next_epoch, carrier >> 32, carrier & MASK32, period, chip,
                      prompt & MASK32, burst.car_fw, code_fw)


# Bank switch inside a burst
def switch_dump_sample(burst, split):
    """The dump sample when it is the switch dump, that is the dump at chip 0 of the target period, else -1."""
    if burst.sw is None or not burst.window.switched or split < 0:
        return -1
    return split


def sample_positions(burst, split):
    """P(n) for every sample. After a chip-rate switch dump at n_d, P(n) = P(n_d) + (n - n_d) V2."""
    state = burst.state
    samples = np.arange(SAMPLES_PER_BLOCK, dtype=np.int64)
    prompt = (WINDOW_LEAD << 32) + state.code_frac + samples * burst.code_fw
    switch = switch_dump_sample(burst, split)
    if switch >= 0 and burst.sw.rate != RATE_SAME:
        later = samples > switch
        prompt = np.where(later, prompt[switch] + (samples - switch) * burst.sw.code_fw, prompt)
    return prompt


def replica_sums(burst, split, wiped_i, wiped_q):
    """Tap products of the wiped samples, split at the dump sample: the group sums of eight samples before the
    split, and the sums from the split on.

    Tap spacing and BOC follow the bank of each sample's period. Taps that reach across chip 0 of the target
    period from the other side take the two boundary chips of the window."""
    prompt = sample_positions(burst, split)
    window = burst.window
    chips = np.array([window.chip(offset) for offset in range(WINDOW_CHIPS)], dtype=np.int64)
    spacing = np.full(SAMPLES_PER_BLOCK, burst.spacing, dtype=np.int64)
    boc = np.full(SAMPLES_PER_BLOCK, int(burst.boc), dtype=np.int64)
    new_period = np.zeros(SAMPLES_PER_BLOCK, dtype=bool)
    if window.switched and burst.sw is not None:
        new_period = (prompt >> 32) >= window.wrap_off
        spacing = np.where(new_period, burst.sw.spacing, spacing)
        boc = np.where(new_period, int(burst.sw.boc), boc)
    rest = slice(split if split >= 0 else SAMPLES_PER_BLOCK, SAMPLES_PER_BLOCK)
    before_mask = np.arange(SAMPLES_PER_BLOCK) < (split if split >= 0 else SAMPLES_PER_BLOCK)
    before = []
    after = []
    for step in TAP_STEPS:
        position = prompt + step * spacing * (1 << 16)
        offset = position >> 32
        chip = chips[offset]
        if window.switched:
            chip = np.where(~new_period & (offset == window.wrap_off), window.old_next, chip)
            chip = np.where(new_period & (offset == window.wrap_off - 1), window.new_prev, chip)
        chip = chip ^ (boc & ((position >> 31) & 1))
        replica = 1 - 2 * chip
        for product in (wiped_i * replica, wiped_q * replica):
            before.append(np.where(before_mask, product, 0).reshape(GROUPS, GROUP).sum(axis=1))
            after.append(int(product[rest].sum()))
    return before, after


def saturating_sum(start, groups):
    """acc = sat24(acc + s_g) over the group sums from a signed start value."""
    if abs(start) + int(np.abs(groups).sum()) <= ACC_MAX:
        return start + int(groups.sum())
    acc = start
    for value in groups:
        acc = min(max(acc + int(value), ACC_MIN), ACC_MAX)
    return acc


def start_state(base, code_frac=0, carrier=0, next_epoch=0, partial=True):
    """Context of a channel that starts with its window base at a given code state."""
    return EngineState(carrier >> 32 & MASK32, carrier & MASK32, code_frac, base, (0,) * NUM_SUMS, next_epoch,
                       partial)

