"""Measurement unit model: epoch grid, start and restore propagation, epoch units."""

from dataclasses import dataclass

from . import records
from .engine import MASK32, MASK64, signed
from .ring import tick_before

TICK_MASK = (1 << 48) - 1
GRID_MASK = (1 << 80) - 1
PERIOD_MIN = 40920
PERIOD_MAX = 40920000
SOURCE_RANGE = 1 << 40

# Register offsets
EPOCH_CTRL = 0x400
EPOCH_PERIOD = 0x404
EPOCH_FRAC = 0x408
EPOCH_FIRST_LO = 0x40C
EPOCH_FIRST_HI = 0x410
GRID_STATUS = 0x414
NEXT_INDEX = 0x418
PUBLISHED = 0x424
DROPPED = 0x428
SEQ_CMD = 0x440
SEQ_STATUS = 0x444
SEQ_STAMP_LO = 0x448
SEQ_STAMP_HI = 0x44C
SEQ_EPOCH = 0x450
RESTORE = 0x800

KIND_START = 0
KIND_RESTORE = 1


@dataclass
class EpochGrid:
    """Epoch ticks from FIRST, the integer period and the 32-bit fraction, indices from first_index."""

    first: int
    period: int = PERIOD_MIN
    frac: int = 0
    first_index: int = 0

    def ticks(self, count):
        value = (self.first & TICK_MASK) << 32
        result = []
        for _ in range(count):
            result.append(value >> 32)
            value = (value + (self.period << 32) + self.frac) & GRID_MASK
        return result

    def tick(self, index):
        return self.ticks(index - self.first_index + 1)[-1]

    def epochs_until(self, last_tick):
        """(index, tick) of every epoch at or before last_tick."""
        result = []
        value = (self.first & TICK_MASK) << 32
        index = self.first_index
        while value >> 32 <= last_tick:
            result.append((index, value >> 32))
            value = (value + (self.period << 32) + self.frac) & GRID_MASK
            index += 1
        return result

    def first_at_or_after(self, tick):
        """Index of the first epoch whose tick is at or after the given tick, modulo 2^48."""
        value = (self.first & TICK_MASK) << 32
        index = self.first_index
        while tick_before(value >> 32, tick & TICK_MASK):
            value = (value + (self.period << 32) + self.frac) & GRID_MASK
            index += 1
        return index


@dataclass
class StateImage:
    """Restore slot words 0 to 10."""

    t_src: int
    car_phase: int
    car_cycles: int
    chip: int
    code_frac: int
    period: int
    sec: int
    car_fw: int
    code_fw: int
    next_epoch: int = 0

    def words(self):
        return [self.t_src & MASK32, (self.t_src >> 32) & 0xFFFF, self.car_phase & MASK32,
                self.car_cycles & MASK32, self.chip & 0x3FFF, self.code_frac & MASK32, self.period & MASK32,
                self.sec & 0x7F, self.car_fw & MASK32, self.code_fw & MASK32, self.next_epoch & MASK32]


@dataclass
class Propagated:
    car_cycles: int
    car_phase: int
    code_frac: int
    advance: int


def propagate(image, block):
    """Phases carried from T_src to the first sample of the block, or None when out of range."""
    distance = (512 * block - image.t_src) & TICK_MASK
    if distance >= SOURCE_RANGE:
        return None
    carrier = ((image.car_cycles << 32) | image.car_phase) + distance * signed(image.car_fw, 32)
    carrier &= MASK64
    total = image.code_frac + distance * image.code_fw
    return Propagated(carrier >> 32, carrier & MASK32, total & MASK32, total >> 32)


def observable(obs):
    """Observable record fields from a loop processor latch record."""
    latch = obs.latch
    return {
        "lock": obs.lock,
        "chan": obs.chan,
        "chip": latch.chip,
        "code_frac": latch.code_frac,
        "car_phase": latch.car_phase,
        "car_cycles": signed(latch.car_cycles, 32),
        "period": latch.code_period & 0xFFFF,
        "slips": obs.slips,
        "car_fw": latch.car_fw,
        "prompt_i": obs.prompt_i,
        "prompt_q": obs.prompt_q,
        "pscale": obs.pscale,
        "cn0": obs.cn0,
    }


def epoch_unit(index, tick, drops, observables):
    """Beats of one epoch unit, records in ascending channel order."""
    ordered = sorted(observables, key=lambda item: item["chan"])
    return records.encode_epoch({"tick": tick, "epoch": index, "drops": drops}, ordered)
