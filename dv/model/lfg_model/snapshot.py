"""Snapshots, restores and handovers of tracking channels, on top of the chain runner."""

from dataclasses import dataclass, field

from . import records
from .code import CodeGenerator, WINDOW_LEAD
from .engine import EngineState, MASK32, MASK64, NUM_SUMS, signed
from .loop import CODE_WORD_MAX, LoopState, clamp
from .meas import StateImage, propagate
from .ring import TICK_MASK
from .top import ACTIVE_AFTER_START, Chain

IMAGE_WORDS = 32
LOOP_FLAG_WORD = 11
LOOP_FIRST_WORD = 12
LOOP_WORDS = 20
HIST_BINS = 20

STATE_IDLE = 0
STATE_STARTING = 1
STATE_TRACKING = 2
STATE_HALTED = 3

MASK40 = (1 << 40) - 1


# Loop state image, words 12 to 31 of the state image
def pack_loop(state):
    f, r, c = (value & MASK40 for value in (state.freq, state.rate, state.code))
    words = [0] * LOOP_WORDS
    words[0] = f & MASK32
    words[1] = r & MASK32
    words[2] = c & MASK32
    words[3] = (f >> 32) | ((r >> 32) << 8) | ((c >> 32) << 16) | ((state.n & 0xFF) << 24)
    words[4] = state.base & MASK32
    words[5] = (state.pli & 0xFFFF) | ((state.cn0 & 0xFFFF) << 16)
    words[6] = ((state.slips & 0xFFFF) | ((state.sp_cnt & 0xF) << 16) | ((state.bs_phase & 0x1F) << 20)
                | (int(state.bs_found) << 25) | (int(state.phase_lock) << 26) | (int(state.signal_present) << 27)
                | (int(state.side_peak) << 28) | ((state.last_bank & 1) << 29) | ((state.sign & 1) << 30)
                | (int(state.sign_ok) << 31))
    words[7] = (state.prev_i & 0xFFFF) | ((state.prev_q & 0xFFFF) << 16)
    words[8] = (state.prompt_i & 0xFFFFFF) | (int(state.prev_ok) << 24)
    words[9] = (state.prompt_q & 0xFFFFFF) | ((state.pscale & 3) << 24)
    s4 = state.s4 & MASK40
    words[10] = (state.s2 & 0xFFFFFF) | ((s4 >> 32) << 24)
    words[11] = s4 & MASK32
    for index, count in enumerate(state.hist):
        words[12 + index // 4] |= (count & 0xFF) << (8 * (index % 4))
    words[17] = (state.wid & 1) | (int(state.cn0_wait) << 1) | ((state.ilen & 7) << 2)
    return words


def unpack_loop(words):
    """Every field of a loop image, as the image holds it; the sums are left cleared."""
    state = LoopState()
    state.freq = signed(words[0] | ((words[3] & 0xFF) << 32), 40)
    state.rate = signed(words[1] | (((words[3] >> 8) & 0xFF) << 32), 40)
    state.code = signed(words[2] | (((words[3] >> 16) & 0xFF) << 32), 40)
    state.n = (words[3] >> 24) & 0xFF
    state.base = words[4] & MASK32
    state.pli = words[5] & 0xFFFF
    state.cn0 = words[5] >> 16
    flags = words[6]
    state.slips = flags & 0xFFFF
    state.sp_cnt = (flags >> 16) & 0xF
    state.bs_phase = (flags >> 20) & 0x1F
    state.bs_found = bool(flags >> 25 & 1)
    state.phase_lock = bool(flags >> 26 & 1)
    state.signal_present = bool(flags >> 27 & 1)
    state.side_peak = bool(flags >> 28 & 1)
    state.last_bank = flags >> 29 & 1
    state.sign = flags >> 30 & 1
    state.sign_ok = bool(flags >> 31 & 1)
    state.prev_i = signed(words[7], 16)
    state.prev_q = signed(words[7] >> 16, 16)
    state.prompt_i = signed(words[8], 24)
    state.prev_ok = bool(words[8] >> 24 & 1)
    state.prompt_q = signed(words[9], 24)
    state.pscale = (words[9] >> 24) & 3
    state.s2 = words[10] & 0xFFFFFF
    state.s4 = ((words[10] >> 24) << 32) | words[11]
    state.hist = [(words[12 + index // 4] >> (8 * (index % 4))) & 0xFF for index in range(HIST_BINS)]
    state.wid = words[17] & 1
    state.cn0_wait = bool(words[17] >> 1 & 1)
    state.ilen = (words[17] >> 2) & 7
    return state


def load_loop(loop, chan, words, car_fw, code_fw):
    """Loop init with an image: every field from it except the FLL and bit-sync history flags."""
    loop.init(chan, car_fw, code_fw)
    state = unpack_loop(words)
    state.prev_ok = False
    state.sign_ok = False
    for name in ("last_car", "last_code"):
        if hasattr(loop.states[chan], name):
            setattr(state, name, getattr(loop.states[chan], name))
    loop.states[chan] = state


# State image with its loop part
@dataclass
class Image:
    state: StateImage
    loop: list = None

    def words(self):
        words = self.state.words() + [0] * (IMAGE_WORDS - 11)
        if self.loop is not None:
            words[LOOP_FLAG_WORD] = 1
            words[LOOP_FIRST_WORD:] = [word & MASK32 for word in self.loop]
        return words

    @classmethod
    def from_words(cls, words):
        words = list(words) + [0] * (IMAGE_WORDS - len(words))
        state = StateImage(t_src=words[0] | ((words[1] & 0xFFFF) << 32), car_phase=words[2], car_cycles=words[3],
                           chip=words[4] & 0x3FFF, code_frac=words[5], period=words[6], sec=words[7] & 0x7F,
                           car_fw=words[8], code_fw=words[9], next_epoch=words[10])
        loop = list(words[LOOP_FIRST_WORD:IMAGE_WORDS]) if words[LOOP_FLAG_WORD] & 1 else None
        return cls(state, loop)


def snapshot_image(generator, state, car_fw, code_fw, block, loop_state=None):
    """Image of a channel at the start of a block: the prompt is the window base moved on by two chips."""
    base = state.code
    period, chip, sec = generator.advance(base.period, base.chip, base.sec, WINDOW_LEAD)
    image = StateImage(t_src=(512 * block) & TICK_MASK, car_phase=state.car_phase, car_cycles=state.car_cycles,
                       chip=chip, code_frac=state.code_frac, period=period, sec=sec, car_fw=car_fw,
                       code_fw=code_fw, next_epoch=state.next_epoch)
    return Image(image, None if loop_state is None else pack_loop(loop_state))


def restore_state(generator, image, block, next_epoch):
    """Context of a restore at a block: phases propagated, code sought, sums cleared, first dump partial."""
    moved = propagate(image.state, block)
    if moved is None:
        raise ValueError(f"source tick {image.state.t_src} out of range for block {block}")
    source = image.state
    base = generator.seek(source.chip, source.sec, source.period, moved.advance)
    return EngineState(moved.car_cycles, moved.car_phase, moved.code_frac, base, (0,) * NUM_SUMS, next_epoch,
                       True)


def handover_image(t_snap, phase, car_fw, code_nom=0x0666_6666, aid=(0, 8), period=0, sec=0):
    """Start image that a handover builds from a peak (half-chip phase and the bin's carrier word).

    sec is HO_SEC, the secondary index of the prompt's period at T_snap (release 1.3; 0 before)."""
    ratio, shift = aid
    code = (code_nom + ((signed(car_fw, 32) * ratio) >> shift)) & MASK32
    code_fw = clamp(signed(code, 32), 0, CODE_WORD_MAX)
    return StateImage(t_src=t_snap & TICK_MASK, car_phase=0, car_cycles=0, chip=phase >> 1,
                      code_frac=(phase & 1) << 31, period=period & MASK32, sec=sec & 0x7F, car_fw=car_fw & MASK32,
                      code_fw=code_fw)


def snapshot_record(chan, source, block, image, state=STATE_TRACKING, bank=ACTIVE_AFTER_START, **flags):
    return records.encode_snapshot(chan, source, block, image.words(), state=state, bank=bank, **flags)


# Requests placed on blocks
@dataclass
class Snapshot:
    chan: int
    block: int
    source: int = records.SNAP_SOFTWARE
    state: int = STATE_TRACKING


@dataclass
class Restore:
    """Restore of a tracking channel from a snapshot (chan, block) of the same run or from a given image."""

    chan: int
    block: int
    snapshot: tuple = None
    image: Image = None


@dataclass
class Taken:
    request: Snapshot
    image: Image

    def record(self):
        return snapshot_record(self.request.chan, self.request.source, self.request.block, self.image,
                               state=self.request.state)


@dataclass
class Segment:
    """The words of one stretch of a channel from a start or restore on, for the accumulator invariant."""

    chan: int
    block: int
    carrier: int
    prompt: tuple
    code_frac: int
    words: list = field(default_factory=list)


class SnapshotChain(Chain):
    """Chain runner with snapshots and restores of tracking channels.

    A restore keeps the channel's next epoch index and active bank and seeks in that bank, so it continues the
    channel's records. Channels run one after the other, so a restore from another channel's snapshot needs that
    channel planned first."""

    def __init__(self, band_words, ram, grid, plans, requests=(), first_block=0):
        super().__init__(band_words, ram, grid, plans, first_block)
        self.requests = {}
        for request in requests:
            self.requests.setdefault((request.chan, request.block), []).append(request)
        self.taken = []
        self.images = {}
        self.segments = {}
        self.generators = {plan.chan: CodeGenerator(plan.code, ram) for plan in plans}

    def run(self, last_block):
        order = {plan.chan: index for index, plan in enumerate(self.plans)}
        for request in (item for items in self.requests.values() for item in items):
            if isinstance(request, Restore) and request.snapshot and request.snapshot[0] != request.chan:
                if order[request.snapshot[0]] > order[request.chan]:
                    raise ValueError(f"channel {request.chan} restores from a channel planned after it")
        return super().run(last_block)

    def at_block(self, plan, block, state, car_fw, code_fw):
        chan = plan.chan
        generator = self.generators[chan]
        if block == plan.block:
            self.open_segment(plan, generator, block, state)
        for request in self.requests.get((chan, block), []):
            if isinstance(request, Snapshot):
                image = snapshot_image(generator, state, car_fw, code_fw, block, self.loop.states[chan])
                self.images[(chan, block)] = image
                self.taken.append(Taken(request, image))
                self.trace.append(f"S {chan} {block}")
            else:
                image = request.image if request.image is not None else self.images[request.snapshot]
                state = restore_state(generator, image, block, state.next_epoch)
                car_fw, code_fw = image.state.car_fw, image.state.code_fw
                if image.loop is not None:
                    load_loop(self.loop, chan, image.loop, car_fw, code_fw)
                else:
                    self.loop.init(chan, car_fw, code_fw)
                self.open_segment(plan, generator, block, state)
                self.trace.append(f"R {chan} {block}")
        self.segments[chan][-1].words.append((block, car_fw, code_fw))
        return state, car_fw, code_fw

    def open_segment(self, plan, generator, block, state):
        base = state.code
        prompt = generator.advance(base.period, base.chip, base.sec, WINDOW_LEAD)
        self.segments.setdefault(plan.chan, []).append(
            Segment(plan.chan, block, state.carrier, prompt, state.code_frac))

    def segment_starts(self, chan):
        """Restores open segments of their own, beside the start and any rollback."""
        starts = dict(self.runs[chan].starts)
        starts.update((segment.block, segment.prompt[0]) for segment in self.segments.get(chan, []))
        return sorted(starts.items())

    def snapshot_records(self):
        return [taken.record() for taken in self.taken]

    def check_invariant(self):
        """Every latch against its segment's start plus the frequency words summed over the elapsed samples.

        The carrier is a 64-bit count of cycles, and the code position counts chips from chip 0 of the start
        period plus the 32-bit fraction, so the chip index, the period and the fraction all follow from one sum.
        Returns the number of latches checked."""
        checked = 0
        for chan, segments in self.segments.items():
            run = self.runs[chan]
            length = self.generators[chan].config.length
            for index, segment in enumerate(segments):
                end = segments[index + 1].block if index + 1 < len(segments) else None
                per_block = {block: (car, code) for block, car, code in segment.words}
                for epoch, record in run.observables.items():
                    tick = self.grid.tick(epoch)
                    block = tick >> 9
                    if block not in per_block or (end is not None and block >= end):
                        continue
                    carrier = segment.carrier
                    position = ((segment.prompt[1]) << 32) + segment.code_frac
                    for step in range(segment.block, block):
                        carrier += 512 * signed(per_block[step][0], 32)
                        position += 512 * per_block[step][1]
                    offset = tick & 511
                    carrier = (carrier + offset * signed(per_block[block][0], 32)) & MASK64
                    position += offset * per_block[block][1]
                    chips = position >> 32
                    expected = {
                        "car_cycles": signed(carrier >> 32, 32), "car_phase": carrier & MASK32,
                        "chip": chips % length, "code_frac": position & MASK32,
                        "period": (segment.prompt[0] + chips // length) & 0xFFFF,
                    }
                    seen = {name: record[name] for name in expected}
                    if seen != expected:
                        raise AssertionError(f"channel {chan} epoch {epoch}: latch {seen}, invariant {expected}")
                    checked += 1
        return checked
