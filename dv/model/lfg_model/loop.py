"""Loop processor model: coherent sums, discriminators, loop filters, lock, bit sync and C/N0 per channel."""

import math
from collections import Counter
from dataclasses import dataclass, field, replace

from .code import RATE_SAME, RATE_UP, RATE_DOWN_FACTOR, convert_code_word
from .engine import DUMP, signed

MASK16 = 0xFFFF
MASK32 = (1 << 32) - 1
LENGTHS = (1, 2, 4, 5, 10, 20)
BIT_SYNC_BINS = 20
CODE_WORD_MAX = 0x4400_0000
PROMPT_SCALE_MAX = 3

SOURCE_SOFTWARE = 0
SOURCE_BIT_SYNC = 1
SOURCE_SECONDARY = 2

COMPONENT_DATA = 0
COMPONENT_PILOT = 1

# Sum index 2 * tap + part, taps VE, E, P, L, VL
P_I, P_Q = 4, 5
TAP_VE, TAP_E, TAP_P, TAP_L, TAP_VL = range(5)

LOCK_PHASE = 1 << 0
LOCK_SIGNAL = 1 << 1
LOCK_BIT_PHASE = 1 << 2
LOCK_SIDE_PEAK = 1 << 3

# Channel window offsets of the loop registers
LOOP_CFG = 0x80
BIT_START = 0x84
PLL_K1 = 0x88
PLL_K2 = 0x8C
PLL_K3 = 0x90
FLL_K1 = 0x94
FLL_K2 = 0x98
DLL_K1 = 0x9C
DLL_K2 = 0xA0
AID = 0xA4
LOCK_CFG = 0xA8
LOCK_THR = 0xAC
CN0_CFG = 0xB0
CN0_OFFSET = 0xB4
CN0_THR = 0xB8
BS_THR = 0xBC
LOOP_FIRST = 0x80
LOOP_LAST = 0xDF

GAIN_MASK = 0x1F_FFFF
REG_MASKS = {
    LOOP_CFG: 0x1_3777,
    BIT_START: MASK32,
    PLL_K1: GAIN_MASK,
    PLL_K2: GAIN_MASK,
    PLL_K3: GAIN_MASK,
    FLL_K1: GAIN_MASK,
    FLL_K2: GAIN_MASK,
    DLL_K1: GAIN_MASK,
    DLL_K2: GAIN_MASK,
    AID: GAIN_MASK,
    LOCK_CFG: 0x7,
    LOCK_THR: MASK32,
    CN0_CFG: 0x7F,
    CN0_OFFSET: MASK16,
    CN0_THR: MASK32,
    BS_THR: 0xFF,
}


def round_half_up(value):
    return math.floor(value + 0.5)


CORDIC_ANGLES = [round_half_up(math.atan(2.0 ** -i) * 2 ** 32 / (2 * math.pi)) for i in range(16)]
RECIP = [round_half_up(2 ** 23 / (129 + 2 * i)) for i in range(64)]
SQRT_TABLE = {i: round_half_up(256 * math.sqrt(1024 * i)) for i in range(16, 65)}
LOG_TABLE = [round_half_up(2 ** 16 * math.log2(1 + i / 64)) for i in range(65)]


def bit_length(value):
    return value.bit_length()


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return max(low, min(high, value))


def clamp(value, low, high):
    return max(low, min(high, value))


def shift_left(value, amount):
    """Left shift for a positive amount, arithmetic right shift for a negative one."""
    return value << amount if amount >= 0 else value >> -amount


# Discriminator arithmetic
def cordic_atan(x, y, four_quadrant):
    """Angle of (x, y) in cycles times 2^32, signed.

    The FLL can hand in a dot product of exactly 2^29 (all four prompts at -2^14), one above the stated input
    range. We then take the normalizing shift as a right shift by one, which keeps the angle exact."""
    z = 0
    if x < 0:
        x, y = -x, -y
        z = 1 << 31 if four_quadrant else 0
    if x == 0 and y == 0:
        return signed(z, 32)
    magnitude = x | (y ^ (y >> 31))
    amount = 28 - (bit_length(magnitude) - 1)
    x = shift_left(x, amount)
    y = shift_left(y, amount)
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLES[i]
    return signed(z, 32)


def prompt_scale(prompt_i, prompt_q):
    """Block scale of a record prompt: the right shift that brings both coherent sums into 24 bits, at most 3."""
    magnitude = (prompt_i ^ (prompt_i >> 31)) | (prompt_q ^ (prompt_q >> 31))
    return min(PROMPT_SCALE_MAX, max(0, bit_length(magnitude) - 23))


def dll_error(power_early, power_late):
    """(W_E - W_L) / (W_E + W_L) in units of 2^-15, through the table reciprocal."""
    den = power_early + power_late
    num = power_early - power_late
    if den == 0:
        return 0
    k = bit_length(den) - 1
    dn = shift_left(den, 14 - k)
    nn = shift_left(num, 14 - k)
    r0 = RECIP[(dn >> 8) & 63]
    t = ((1 << 31) - dn * r0) >> 15
    r1 = min((r0 * t) >> 15, 65535)
    return clamp((nn * r1) >> 15, -32767, 32767)


def sqrt16(value):
    """16 sqrt(value) from the table with linear interpolation."""
    k = bit_length(value) - 1
    j = (k - 14) // 2
    y = shift_left(value, -2 * j)
    i = (y >> 10) & 63
    f = y & 1023
    q = SQRT_TABLE[i] + (((SQRT_TABLE[i + 1] - SQRT_TABLE[i]) * f) >> 10)
    return shift_left(q, j - 4)


def log2_16(value):
    """log2(value) times 2^16 from the table with linear interpolation."""
    k = bit_length(value) - 1
    y = shift_left(value, 15 - k)
    i = (y >> 9) & 63
    f = y & 511
    return (k << 16) + LOG_TABLE[i] + (((LOG_TABLE[i + 1] - LOG_TABLE[i]) * f) >> 9)


def gain_term(error, gain):
    coefficient, shift = gain
    return signed((error * coefficient) >> shift, 32)


def gain_register(value):
    """K and s with K / 2^s closest to value, K below 2^16 and s as large as that allows.

    The worked examples of the specification (PLL_K1 = 12.54 as K = 51376, s = 12) need the largest s."""
    for shift in range(31, -1, -1):
        coefficient = round_half_up(value * 2 ** shift)
        if coefficient < 1 << 16:
            return coefficient, shift
    raise ValueError(f"gain {value} needs more than 16 bits")


# Configuration bank
@dataclass
class LoopConfig:
    order: int = 2
    component: int = COMPONENT_DATA
    int_code: int = 0
    bit_code: int = 5
    bit_source: int = SOURCE_SOFTWARE
    side_peak: bool = False
    bit_start: int = 0
    pll_k1: tuple = (0, 0)
    pll_k2: tuple = (0, 0)
    pll_k3: tuple = (0, 0)
    fll_k1: tuple = (0, 0)
    fll_k2: tuple = (0, 0)
    dll_k1: tuple = (0, 0)
    dll_k2: tuple = (0, 0)
    aid: tuple = (0, 8)
    lock_shift: int = 3
    lock_on: int = 0x0800
    lock_off: int = 0x1000
    cn0_shift: int = 0
    cn0_window: int = 4
    cn0_offset: int = 0x1E00
    cn0_on: int = 0x2300
    cn0_off: int = 0x2000
    bs_threshold: int = 16

    @property
    def integration(self):
        return LENGTHS[self.int_code]

    @property
    def bit_length(self):
        return LENGTHS[self.bit_code]

    def registers(self):
        def gain(value):
            return (value[0] & MASK16) | ((value[1] & 31) << 16)
        return [
            (LOOP_CFG, self.order | (self.component << 2) | (self.int_code << 4) | (self.bit_code << 8)
             | (self.bit_source << 12) | (int(self.side_peak) << 16)),
            (BIT_START, self.bit_start & MASK32),
            (PLL_K1, gain(self.pll_k1)), (PLL_K2, gain(self.pll_k2)), (PLL_K3, gain(self.pll_k3)),
            (FLL_K1, gain(self.fll_k1)), (FLL_K2, gain(self.fll_k2)),
            (DLL_K1, gain(self.dll_k1)), (DLL_K2, gain(self.dll_k2)),
            (AID, gain(self.aid)),
            (LOCK_CFG, self.lock_shift),
            (LOCK_THR, self.lock_on | (self.lock_off << 16)),
            (CN0_CFG, self.cn0_shift | (self.cn0_window << 4)),
            (CN0_OFFSET, self.cn0_offset & MASK16),
            (CN0_THR, self.cn0_on | (self.cn0_off << 16)),
            (BS_THR, self.bs_threshold),
        ]

    @classmethod
    def from_registers(cls, values):
        def gain(value):
            return value & MASK16, (value >> 16) & 31
        cfg = values[LOOP_CFG]
        return cls(
            order=cfg & 3, component=(cfg >> 2) & 1, int_code=(cfg >> 4) & 7, bit_code=(cfg >> 8) & 7,
            bit_source=(cfg >> 12) & 3, side_peak=bool((cfg >> 16) & 1), bit_start=values[BIT_START],
            pll_k1=gain(values[PLL_K1]), pll_k2=gain(values[PLL_K2]), pll_k3=gain(values[PLL_K3]),
            fll_k1=gain(values[FLL_K1]), fll_k2=gain(values[FLL_K2]),
            dll_k1=gain(values[DLL_K1]), dll_k2=gain(values[DLL_K2]), aid=gain(values[AID]),
            lock_shift=values[LOCK_CFG] & 7, lock_on=values[LOCK_THR] & MASK16, lock_off=values[LOCK_THR] >> 16,
            cn0_shift=values[CN0_CFG] & 15, cn0_window=(values[CN0_CFG] >> 4) & 7,
            cn0_offset=values[CN0_OFFSET] & MASK16, cn0_on=values[CN0_THR] & MASK16,
            cn0_off=values[CN0_THR] >> 16, bs_threshold=values[BS_THR] & 0xFF)

    def check(self):
        """Reasons a write leaving this configuration would answer PSLVERR."""
        errors = []
        if not 1 <= self.order <= 3:
            errors.append("PLL order")
        if self.int_code > 5 or self.bit_code > 5:
            errors.append("length code")
        elif self.component == COMPONENT_DATA and self.bit_length % self.integration:
            errors.append("integration does not divide the bit")
        if self.bit_source > 2:
            errors.append("bit phase source")
        if self.aid[1] < 8:
            errors.append("aiding shift")
        if self.lock_off < self.lock_on:
            errors.append("lock-off below lock-on")
        if not 1 <= self.cn0_window <= 7:
            errors.append("C/N0 window")
        if self.cn0_off > self.cn0_on:
            errors.append("signal-present off above on")
        if not 1 <= self.bs_threshold <= 255:
            errors.append("bit-sync threshold")
        return errors


LOOP_RESET_VALUES = dict(LoopConfig().registers())


# Channel state
@dataclass
class LoopState:
    acc: list = field(default_factory=lambda: [0] * 10)
    cnt: int = 0
    acc_ok: bool = False
    last_bank: int = 0
    prev_i: int = 0
    prev_q: int = 0
    prev_ok: bool = False
    prompt_i: int = 0
    prompt_q: int = 0
    pscale: int = 0
    sign: int = 0
    sign_ok: bool = False
    hist: list = field(default_factory=lambda: [0] * BIT_SYNC_BINS)
    bs_found: bool = False
    bs_phase: int = 0
    freq: int = 0
    rate: int = 0
    code: int = 0
    base: int = 0
    pli: int = 0
    phase_lock: bool = False
    signal_present: bool = False
    side_peak: bool = False
    sp_cnt: int = 0
    slips: int = 0
    s2: int = 0
    s4: int = 0
    n: int = 0
    cn0: int = 0
    last_car: int = 0
    last_code: int = 0
    wid: int = 0
    cn0_wait: bool = False
    ilen: int = 0


@dataclass
class LoopUpdate:
    chan: int
    car_fw: int
    code_fw: int


@dataclass
class ObsRecord:
    chan: int
    latch: object
    prompt_i: int
    prompt_q: int
    cn0: int
    lock: int
    slips: int
    pscale: int = 0


@dataclass
class DumpOutcome:
    complete: bool = False
    update: LoopUpdate = None
    lock_lost: bool = False
    errors: dict = field(default_factory=dict)


class LoopProcessor:
    """Every channel's loop state, both configuration banks and the register window.

    `hits` counts the saturations, clamps and rare branches taken, so a test can show that it reached them."""

    def __init__(self, channels=96):
        self.states = [LoopState() for _ in range(channels)]
        self.banks = [[LoopConfig(), LoopConfig()] for _ in range(channels)]
        self.active = [0] * channels
        self.hits = Counter()
        self.history_per_integration = True

    # Register window and banks
    def reg_write(self, chan, offset, data, strobe=0xF):
        """Write to the shadow bank; returns True when the write answers PSLVERR."""
        if offset not in REG_MASKS:
            return True
        bank = self.banks[chan][1 - self.active[chan]]
        values = dict(bank.registers())
        byte_mask = sum(0xFF << (8 * lane) for lane in range(4) if strobe >> lane & 1)
        merged = ((values[offset] & ~byte_mask) | (data & byte_mask)) & REG_MASKS[offset]
        values[offset] = merged
        candidate = LoopConfig.from_registers(values)
        if candidate.check():
            return True
        self.banks[chan][1 - self.active[chan]] = candidate
        return False

    def reg_read(self, chan, offset):
        """Read of the shadow bank as (value, error)."""
        if offset not in REG_MASKS:
            return 0, True
        return dict(self.banks[chan][1 - self.active[chan]].registers())[offset], False

    def flip(self, chan):
        """The active bank flips and is copied into the new shadow."""
        self.active[chan] ^= 1
        self.banks[chan][1 - self.active[chan]] = replace(self.banks[chan][self.active[chan]])

    def init(self, chan, car_fw, code_fw):
        state = LoopState()
        state.freq = signed(car_fw << 8, 40)
        state.code = signed(code_fw << 8, 40)
        state.base = car_fw & MASK32
        state.pli = 16384
        state.last_car = car_fw & MASK32
        state.last_code = code_fw & MASK32
        self.states[chan] = state

    def event(self, event):
        if event.kind == DUMP:
            return self.dump(event)
        return self.latch(event)

    # Saturation with a record of which side was hit
    def sat_hit(self, name, value, width):
        limited = sat(value, width)
        if limited != value:
            self.hits[f"{name}{'+' if value > 0 else '-'}sat"] += 1
        return limited

    # Latch records
    def lock_flags(self, chan, config):
        state = self.states[chan]
        known = state.bs_found or config.bit_source != SOURCE_BIT_SYNC
        return ((LOCK_PHASE if state.phase_lock else 0) | (LOCK_SIGNAL if state.signal_present else 0)
                | (LOCK_BIT_PHASE if known else 0) | (LOCK_SIDE_PEAK if state.side_peak else 0))

    def latch(self, event):
        state = self.states[event.chan]
        config = self.banks[event.chan][event.bank]
        return ObsRecord(event.chan, event, state.prompt_i, state.prompt_q, state.cn0,
                         self.lock_flags(event.chan, config), state.slips, state.pscale)

    # Dump events
    def dump(self, event):
        chan = event.chan
        state = self.states[chan]
        config = self.banks[chan][event.bank]
        outcome = DumpOutcome()
        sums = [signed(value, 24) for value in event.sums]
        period = event.period

        # A width switch restarts the C/N0 window, which then waits for the next integration boundary
        two_bit = getattr(event, "two_bit", 0)
        if two_bit != state.wid:
            self.hits[f"width switch to {'two' if two_bit else 'one'}-bit"] += 1
            state.s2, state.s4, state.n = 0, 0, 0
            state.cn0_wait = True
        state.wid = two_bit

        # A change of integration length restarts the C/N0 window, with no wait
        length_code = self.length_code(state, config)
        if length_code != state.ilen:
            if state.n:
                self.hits["C/N0 window emptied by a length change"] += 1
            state.s2, state.s4, state.n = 0, 0, 0
        state.ilen = length_code

        # A bank change clears the FLL history for the whole integration that follows, not only for this dump.
        bank_changed = event.bank != state.last_bank
        if bank_changed and state.prev_ok:
            self.hits["history cleared by bank"] += 1
            if self.history_per_integration:
                state.prev_ok = False

        start, length = self.integration_grid(state, config)
        boundary = ((period + 1 - start) & MASK32) % length == 0
        new_acc = [0] * 10 if event.partial else [signed(state.acc[k] + sums[k], 32) for k in range(10)]
        new_cnt = min(state.cnt + 1, 31)
        complete = boundary and state.acc_ok and not event.partial and new_cnt == length
        locked_before = state.phase_lock
        if event.partial:
            self.hits["partial"] += 1

        if boundary:
            state.acc, state.cnt, state.acc_ok = [0] * 10, 0, True
        else:
            state.acc, state.cnt, state.acc_ok = new_acc, new_cnt, state.acc_ok and not event.partial
        state.last_bank = event.bank

        self.bit_sync(state, config, event, sums[P_I], locked_before)

        if complete:
            self.hits[f"complete N={length}"] += 1
            if bank_changed:
                state.prev_ok = False
            outcome = self.close_integration(chan, state, config, new_acc)
        elif boundary:
            state.prev_ok = False
        if boundary:
            state.cn0_wait = False

        if event.switch and event.rate != RATE_SAME:
            outcome = self.rate_switch(chan, state, event.rate, outcome)
        if outcome.update is not None:
            state.last_car, state.last_code = outcome.update.car_fw, outcome.update.code_fw
        return outcome

    def rate_switch(self, chan, state, rate, outcome):
        """Switch dump of a chip-rate change: the code integrator moves to the new rate and an update always
        follows, with the last words issued when the dump completed no integration."""
        self.hits[f"rate switch {'up' if rate == RATE_UP else 'down'}"] += 1
        if rate == RATE_UP:
            state.code = self.sat_hit("C", 10 * state.code, 40)
        else:
            state.code = (state.code * RATE_DOWN_FACTOR) >> 32
        if outcome.update is not None:
            car_fw, code_fw = outcome.update.car_fw, outcome.update.code_fw
        else:
            car_fw, code_fw = state.last_car, state.last_code
        outcome.update = LoopUpdate(chan, car_fw, convert_code_word(code_fw, rate))
        return outcome

    @staticmethod
    def integration_grid(state, config):
        if config.bit_source == SOURCE_SOFTWARE:
            return config.bit_start, config.integration
        if config.bit_source == SOURCE_SECONDARY:
            return 0, config.integration
        if state.bs_found:
            return state.bs_phase, config.integration
        return 0, 1

    @staticmethod
    def length_code(state, config):
        """Code of the length N that the dump integrates over, 0 while bit sync is searched."""
        if config.bit_source == SOURCE_BIT_SYNC and not state.bs_found:
            return 0
        return config.int_code

    def bit_sync(self, state, config, event, prompt_i, locked_before):
        if event.partial:
            state.sign_ok = False
            return
        sign = 1 if prompt_i < 0 else 0
        if config.bit_source == SOURCE_BIT_SYNC and not state.bs_found:
            if locked_before and state.sign_ok and sign != state.sign:
                bin_index = event.period % config.bit_length
                if state.hist[bin_index] == 255:
                    self.hits["histogram saturated"] += 1
                state.hist[bin_index] = min(state.hist[bin_index] + 1, 255)
                if state.hist[bin_index] >= config.bs_threshold:
                    self.hits["bit sync found"] += 1
                    state.bs_found = True
                    state.bs_phase = bin_index
        state.sign = sign
        state.sign_ok = True

    def close_integration(self, chan, state, config, acc):
        outcome = DumpOutcome(complete=True)
        four_quadrant = config.component == COMPONENT_PILOT
        self.hits[f"order {config.order} {'pilot' if four_quadrant else 'data'}"] += 1

        magnitude = 0
        for value in acc:
            magnitude |= (value ^ (value >> 31)) & MASK32
        shift = max(0, bit_length(magnitude) - 14)
        v = [value >> shift for value in acc]
        power = [v[2 * tap] ** 2 + v[2 * tap + 1] ** 2 for tap in range(5)]

        theta = cordic_atan(acc[P_I], acc[P_Q], four_quadrant)
        e_p = theta >> 16
        c, d = v[P_I], v[P_Q]
        if state.prev_ok:
            cross = state.prev_i * d - state.prev_q * c
            dot = state.prev_i * c + state.prev_q * d
            if max(abs(cross), abs(dot)) >= 1 << 29:
                self.hits["FLL input at 2^29"] += 1
            e_f = cordic_atan(dot, cross, four_quadrant) >> 16
        else:
            e_f = 0
        state.prev_i, state.prev_q, state.prev_ok = c, d, True
        e_c = dll_error(power[TAP_E], power[TAP_L])
        state.pscale = prompt_scale(acc[P_I], acc[P_Q])
        if state.pscale:
            self.hits[f"prompt scale {state.pscale}"] += 1
        state.prompt_i = self.sat_hit("prompt", acc[P_I] >> state.pscale, 24)
        state.prompt_q = self.sat_hit("prompt", acc[P_Q] >> state.pscale, 24)

        if config.side_peak:
            if power[TAP_VE] > power[TAP_P] or power[TAP_VL] > power[TAP_P]:
                state.sp_cnt = min(state.sp_cnt + 1, 15)
            else:
                state.sp_cnt = max(state.sp_cnt - 1, 0)
            if state.sp_cnt == 15 and not state.side_peak:
                self.hits["side peak set"] += 1
                state.side_peak = True
            elif state.sp_cnt == 0 and state.side_peak:
                self.hits["side peak cleared"] += 1
                state.side_peak = False
        else:
            state.sp_cnt = 0
            state.side_peak = False

        # Loop filters
        t1, t2, t3 = (gain_term(e_p, k) for k in (config.pll_k1, config.pll_k2, config.pll_k3))
        g1, g2 = (gain_term(e_f, k) for k in (config.fll_k1, config.fll_k2))
        c1, c2 = (gain_term(e_c, k) for k in (config.dll_k1, config.dll_k2))
        if config.order == 3:
            state.rate = self.sat_hit("R", state.rate + t3 + g2, 40)
            state.freq = self.sat_hit("F", state.freq + (state.rate >> 16) + t2 + g1, 40)
        elif config.order == 2:
            state.freq = self.sat_hit("F", state.freq + t2 + g1, 40)
        else:
            state.freq = self.sat_hit("F", state.freq + g1, 40)
        car_fw = self.sat_hit("carrier", state.freq + t1, 40) >> 8
        state.code = self.sat_hit("C", state.code + c2, 40)
        ratio, aid_shift = config.aid
        aid = (signed(car_fw - state.base, 32) * ratio) >> aid_shift
        raw_code = (state.code + aid + c1) >> 8
        if raw_code < 0:
            self.hits["code word at 0"] += 1
        elif raw_code > CODE_WORD_MAX:
            self.hits["code word at max"] += 1
        code_fw = clamp(raw_code, 0, CODE_WORD_MAX)
        outcome.update = LoopUpdate(chan, car_fw & MASK32, code_fw)

        # Phase lock and slips
        state.pli = state.pli + ((abs(e_p) - state.pli) >> config.lock_shift)
        if state.pli <= config.lock_on:
            state.phase_lock = True
        elif state.pli > config.lock_off and state.phase_lock:
            state.phase_lock = False
            state.slips = (state.slips + 1) & MASK16
            outcome.lock_lost = True
            self.hits["lock lost"] += 1

        if state.cn0_wait:
            self.hits["C/N0 step skipped after a width switch"] += 1
        else:
            self.cn0_update(state, config, acc)
        outcome.errors = {"e_p": e_p, "e_f": e_f, "e_c": e_c, "shift": shift, "power": power}
        return outcome

    def cn0_update(self, state, config, acc):
        shift = config.cn0_shift + state.wid
        a = sat(acc[P_I] >> shift, 16)
        b = sat(acc[P_Q] >> shift, 16)
        pw = min((a * a + b * b) >> 8, 65535)
        state.s2 += pw
        state.s4 += pw * pw
        state.n += 1
        window = config.cn0_window
        if state.n < 1 << window:
            return
        square = state.s2 * state.s2
        fourth = state.s4 << window
        x = 2 * square - fourth
        v = fourth - square
        if x <= 0:
            estimate = 0
            self.hits["C/N0 no signal"] += 1
        elif v <= 0:
            estimate = 65535
            self.hits["C/N0 no noise"] += 1
        else:
            # 16 m2 - Pd is a small difference of large terms, so the noise comes from the exact variance v
            signal = sqrt16(x)
            total = 16 * state.s2 + signal
            ratio = ((log2_16(signal) + log2_16(total) - log2_16(v) - (8 << 16)) >> 8) * 12330 >> 12
            raw = ratio + signed(config.cn0_offset, 16)
            if raw < 0:
                self.hits["C/N0 clamped at 0"] += 1
            elif raw > 65535:
                self.hits["C/N0 clamped at max"] += 1
            else:
                self.hits["C/N0 estimate"] += 1
            estimate = clamp(raw, 0, 65535)
        state.cn0 = estimate
        if estimate >= config.cn0_on:
            if not state.signal_present:
                self.hits["signal present set"] += 1
            state.signal_present = True
        elif estimate < config.cn0_off:
            if state.signal_present:
                self.hits["signal present cleared"] += 1
            state.signal_present = False
        state.s2, state.s4, state.n = 0, 0, 0
