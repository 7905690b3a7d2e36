#!/usr/bin/env python3
"""Writes loop processor replays for commits and snapshots: chip-rate changes, guard pulses, integration
queries, image reads and full inits.

Expected values come from the loop model, which handles the chip-rate change, with the snapshot rules of the
specification (loop state image, full init, integration query, lock) written here on top of it. Lines beyond
the model's stream format:

  S off bank period partial rate s0 .. s9 two_bit   switch dump (rate 1 up, 2 down), otherwise as D
  M chan w12 .. w31                         image read after every earlier item, expected image words
  J chan car_fw code_fw w12 .. w31          loop init with full set
  T chan S len_old len_new                  integration query after every earlier item, expected answer
  H chan value                              lock of the channel's banked registers, after every earlier item
  V chan lost car_fw code_fw locked         expected: complete dump, with the guard pulse's phase lock
  E chan car_fw code_fw                     expected: update of a switch dump that completed nothing
"""

import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_model_exact"))

from lfg_model.engine import DumpEvent, signed  # noqa: E402
from lfg_model.code import RATE_DOWN, RATE_UP  # noqa: E402
from lfg_model.loop import (COMPONENT_DATA, COMPONENT_PILOT, PLL_K1, SOURCE_BIT_SYNC,  # noqa: E402
                            SOURCE_SECONDARY, SOURCE_SOFTWARE, LoopConfig, LoopProcessor, LoopState)
from lfg_model.loopfiles import MASK24, MASK32, LoopStream  # noqa: E402
from prepare import Channel, Synthetic, random_config, random_words, width_example, width_switches  # noqa: E402
from lfg_model.floatloop import Component, Signal, Tracker  # noqa: E402
import lock_levels  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
GUARD_WEAK_PULL_IN = 100
GUARD_WEAK_LENGTH = 20


# Loop state image, word 12 + i of the state image as image[i]
def field_put(words, word, low, width, value):
    words[word - 12] |= (value & ((1 << width) - 1)) << low


def field_get(words, word, low, width):
    return (words[word - 12] >> low) & ((1 << width) - 1)


def pack_image(state):
    words = [0] * 20
    for index, value in enumerate((state.freq, state.rate, state.code)):
        field_put(words, 12 + index, 0, 32, value)
        field_put(words, 15, 8 * index, 8, value >> 32)
    field_put(words, 15, 24, 8, state.n)
    field_put(words, 16, 0, 32, state.base)
    field_put(words, 17, 0, 16, state.pli)
    field_put(words, 17, 16, 16, state.cn0)
    field_put(words, 18, 0, 16, state.slips)
    field_put(words, 18, 16, 4, state.sp_cnt)
    field_put(words, 18, 20, 5, state.bs_phase)
    flags = (state.bs_found, state.phase_lock, state.signal_present, state.side_peak, state.last_bank,
             state.sign, state.sign_ok)
    for bit, flag in enumerate(flags):
        field_put(words, 18, 25 + bit, 1, int(flag))
    field_put(words, 19, 0, 16, state.prev_i)
    field_put(words, 19, 16, 16, state.prev_q)
    field_put(words, 20, 0, 24, state.prompt_i)
    field_put(words, 20, 24, 1, int(state.prev_ok))
    field_put(words, 21, 0, 24, state.prompt_q)
    field_put(words, 21, 24, 2, state.pscale)
    field_put(words, 22, 0, 24, state.s2)
    field_put(words, 22, 24, 8, state.s4 >> 32)
    field_put(words, 23, 0, 32, state.s4)
    for index, count in enumerate(state.hist):
        field_put(words, 24 + index // 4, 8 * (index % 4), 8, count)
    field_put(words, 29, 0, 1, state.wid)
    field_put(words, 29, 1, 1, int(state.cn0_wait))
    field_put(words, 29, 2, 3, state.ilen)
    return words


def load_image(words, car_fw, code_fw):
    """State after a full init: every image field but the history flags, which clear with the sums, and the
    last words from the init words."""
    state = LoopState()
    state.last_car, state.last_code = car_fw & MASK32, code_fw & MASK32
    state.freq, state.rate, state.code = (
        signed(field_get(words, 12 + index, 0, 32) | (field_get(words, 15, 8 * index, 8) << 32), 40)
        for index in range(3))
    state.n = field_get(words, 15, 24, 8)
    state.base = field_get(words, 16, 0, 32)
    state.pli = field_get(words, 17, 0, 16)
    state.cn0 = field_get(words, 17, 16, 16)
    state.slips = field_get(words, 18, 0, 16)
    state.sp_cnt = field_get(words, 18, 16, 4)
    state.bs_phase = field_get(words, 18, 20, 5)
    state.bs_found, state.phase_lock, state.signal_present, state.side_peak = (
        bool(field_get(words, 18, bit, 1)) for bit in (25, 26, 27, 28))
    state.last_bank = field_get(words, 18, 29, 1)
    state.sign = field_get(words, 18, 30, 1)
    state.prev_i = signed(field_get(words, 19, 0, 16), 16)
    state.prev_q = signed(field_get(words, 19, 16, 16), 16)
    state.prompt_i = signed(field_get(words, 20, 0, 24), 24)
    state.prompt_q = signed(field_get(words, 21, 0, 24), 24)
    state.pscale = field_get(words, 21, 24, 2)
    state.s2 = field_get(words, 22, 0, 24)
    state.s4 = field_get(words, 23, 0, 32) | (field_get(words, 22, 24, 8) << 32)
    state.hist = [field_get(words, 24 + index // 4, 8 * (index % 4), 8) for index in range(20)]
    state.wid = field_get(words, 29, 0, 1)
    state.cn0_wait = bool(field_get(words, 29, 1, 1))
    state.ilen = field_get(words, 29, 2, 3)
    return state


class CommitLoop(LoopProcessor):
    """The loop model with images, full inits, integration queries and the lock of the banked registers."""

    def __init__(self, channels=96):
        super().__init__(channels)
        self.locked = [False] * channels

    def reg_write(self, chan, offset, data, strobe=0xF):
        if self.locked[chan] and 0x80 <= offset <= 0xBC:
            return True
        return super().reg_write(chan, offset, data, strobe)

    def init_full(self, chan, car_fw, code_fw, words):
        self.states[chan] = load_image(words, car_fw, code_fw)

    def image(self, chan):
        return pack_image(self.states[chan])

    def last_words(self, chan):
        return self.states[chan].last_car, self.states[chan].last_code

    def integration_query(self, chan):
        state = self.states[chan]
        active = self.banks[chan][self.active[chan]]
        shadow = self.banks[chan][1 - self.active[chan]]
        start, old = self.integration_grid(state, active)
        new = 1 if shadow.bit_source == SOURCE_BIT_SYNC and not state.bs_found else shadow.integration
        return start & MASK32, old, new

    def dump(self, event):
        outcome = super().dump(event)
        if event.switch and event.rate in (RATE_UP, RATE_DOWN):
            kind = "up" if event.rate == RATE_UP else "down"
            self.hits[f"rate {kind} {'complete' if outcome.complete else 'forced'}"] += 1
            if event.rate == RATE_UP and self.states[event.chan].code in (-(1 << 39), (1 << 39) - 1):
                self.hits["rate up saturated"] += 1
        return outcome


class CommitStream(LoopStream):
    def __init__(self, channels=96):
        super().__init__(channels)
        self.model = CommitLoop(channels)

    def burst(self, engine, chan, events, gap=64):
        self.stimulus.append(f"B {engine} {chan:02x} {gap}")
        outcomes = []
        for offset, event in events:
            outcome = self.model.event(event)
            outcomes.append(outcome)
            self.events += 1
            if event.kind == 0:
                sums = " ".join(f"{value & MASK24:06x}" for value in event.sums)
                rate = event.rate if event.switch else 0
                head = f"S {offset:02x} {event.bank} {event.period & MASK32:08x} {int(event.partial)} {rate:x}" \
                    if rate else f"D {offset:02x} {event.bank} {event.period & MASK32:08x} {int(event.partial)}"
                self.stimulus.append(f"{head} {sums} {int(getattr(event, 'two_bit', 0))}")
                state = self.model.states[chan]
                if outcome.complete:
                    self.updates.append(outcome.update)
                    self.expected.append(f"V {chan:02x} {int(outcome.lock_lost)} {outcome.update.car_fw:08x} "
                                         f"{outcome.update.code_fw:08x} {int(state.phase_lock)}")
                elif outcome.update:
                    self.updates.append(outcome.update)
                    self.expected.append(f"E {chan:02x} {outcome.update.car_fw:08x} {outcome.update.code_fw:08x}")
                else:
                    self.expected.append(f"P {chan:02x}")
            else:
                core = self.latch_fields(event)
                self.stimulus.append(f"L {offset:02x} {event.bank} {core}")
                self.expected.append(f"O {chan:02x} {core} {outcome.prompt_i & MASK24:06x} "
                                     f"{outcome.prompt_q & MASK24:06x} {outcome.cn0:04x} {outcome.lock:x} "
                                     f"{outcome.slips:04x} {outcome.pscale:x}")
        return outcomes

    def image(self, chan):
        words = self.model.image(chan)
        self.stimulus.append(f"M {chan:02x} " + " ".join(f"{word:08x}" for word in words))
        return words

    def init_full(self, chan, car_fw, code_fw, words):
        self.model.init_full(chan, car_fw, code_fw, words)
        self.stimulus.append(f"J {chan:02x} {car_fw & MASK32:08x} {code_fw & MASK32:08x} "
                             + " ".join(f"{word:08x}" for word in words))
        self.expected.append(f"K {chan:02x}")

    def query(self, chan):
        start, old, new = self.model.integration_query(chan)
        self.stimulus.append(f"T {chan:02x} {start:08x} {old:x} {new:x}")
        return start, old, new

    def lock(self, chan, value):
        self.model.locked[chan] = value
        self.stimulus.append(f"H {chan:02x} {int(value)}")


class CommitChannel(Channel):
    def switch(self, engine, rate, shape="dump"):
        """Burst whose dump is a switch dump with the given rate change."""
        values = self.synth.sums(self.period)
        event = DumpEvent(self.chan, self.bank, self.period & MASK32, self.partial,
                          tuple(v & MASK24 for v in values), switch=True, rate=rate, two_bit=self.two_bit)
        self.period += 1
        self.partial = False
        events = [(int(self.rng.integers(0, 40)), event)]
        if shape == "dump+latch":
            events.append((int(self.rng.integers(41, 64)), self.latch()))
        self.stream.burst(engine, self.chan, events)


def tracking(stream, rng, chans, **signal):
    channels = []
    for chan in chans:
        config = random_config(rng)
        stream.configure(chan, config)
        synth = Synthetic(rng, amplitude=float(rng.choice([3000, 30000])), noise=450.0,
                          step=float(rng.normal(0, 0.01)), tau=float(rng.normal(0, 0.2)), bit_length=20,
                          bit_phase=int(rng.integers(0, 20)), walk=0.01, **signal)
        channel = CommitChannel(stream, chan, rng, synth, period=int(rng.integers(0, 1 << 32)))
        channel.start(*random_words(rng))
        channels.append(channel)
    return channels


def run(channels, rng, bursts):
    for index in range(bursts):
        channel = channels[index % len(channels)]
        channel.burst(index % 2, "dump..latch" if rng.random() < 0.2 else "dump")


def rate_change(stream, rng):
    """Switch dumps up and down, on dumps that complete an integration and on dumps that do not, with the
    code integrator at both saturation limits and negative."""
    channels = tracking(stream, rng, range(8))
    run(channels, rng, 400)
    for round_index in range(6):
        for channel in channels:
            channel.switch(channel.chan % 2, RATE_UP if (channel.chan + round_index) % 2 else RATE_DOWN,
                           "dump+latch" if round_index % 3 == 0 else "dump")
        run(channels, rng, 160)
    # Integrator saturation going up, and a negative integrator from an image going down
    big = channels[0]
    big.start(0x1234_5678, 0x4400_0000)
    run([big], rng, 3)
    big.switch(0, RATE_UP)
    negative = [0] * 20
    field_put(negative, 14, 0, 32, 0x8000_0001)
    field_put(negative, 15, 16, 8, 0xF7)
    stream.init_full(channels[1].chan, 0x0100_0000, 0x0010_0000, negative)
    channels[1].partial = True
    channels[1].switch(1, RATE_DOWN)
    stream.init_full(channels[2].chan, 0x0100_0000, 0x0010_0000, negative)
    channels[2].partial = True
    channels[2].switch(0, RATE_UP)
    run(channels, rng, 200)
    stream.image(channels[1].chan)
    stream.image(channels[2].chan)


def rate_floor(stream, rng):
    """Chip rate going up with the code integrator far below zero, so that ten times it stops at the
    negative limit, and once just above the point where it would."""
    channels = tracking(stream, rng, range(4))
    run(channels, rng, 40)
    for index, (high, low) in enumerate(((0xF0, 0x0000_0001), (0x80, 0x0000_0000), (0xF3, 0x3333_3334))):
        words = [0] * 20
        field_put(words, 14, 0, 32, low)
        field_put(words, 15, 16, 8, high)
        channel = channels[index]
        stream.init_full(channel.chan, 0x0100_0000, 0x0010_0000, words)
        channel.partial = True
        channel.switch(index % 2, RATE_UP)
    run(channels, rng, 80)
    for channel in channels[:3]:
        stream.image(channel.chan)


def guard(stream, rng):
    """Phase lock gained and lost under traffic, so the guard pulses carry both values."""
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=1, bit_code=1, pll_k1=(40000, 12),
                        pll_k2=(30000, 18), lock_on=0x0800, lock_off=0x1000, lock_shift=1)
    channels = []
    for chan in (20, 21, 22):
        stream.configure(chan, config)
        channel = CommitChannel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=300, walk=0.002))
        channel.start(*random_words(rng))
        channels.append(channel)
    for index in range(900):
        for channel in channels:
            channel.synth.walk = 0.12 if (index // 150) % 2 else 0.002
        run(channels, rng, 3)
    channels += tracking(stream, rng, range(23, 31))
    run(channels, rng, 1500)


def guard_weak(stream, rng):
    """A guarded commit on a data and a pilot channel at the weakest 20 ms signal of each, at the reset lock
    levels. The float model closes the loops around the loop model from a loop init on the true carrier, and after
    the pull-in each channel commits from a 2.5 Hz to a 2 Hz third-order PLL. Both loops run without FLL, as a
    tracking loop does after narrowing, because a flip clears the FLL history and a 10 Hz FLL at 20 ms then leaves
    the rate integrator where its last noisy update put it. The guard passes only if every complete integration
    of its window shows phase lock."""
    reset = LoopConfig()
    checks = []
    channels = []
    for chan, component in ((20, COMPONENT_DATA), (21, COMPONENT_PILOT)):
        cn0 = lock_levels.TABLE[20][component].cn0_dbhz
        config = replace(lock_levels.loop_config(component, 20, 2.5), fll_k1=(0, 0), fll_k2=(0, 0))
        assert (config.lock_shift, config.lock_on, config.lock_off) == \
            (reset.lock_shift, reset.lock_on, reset.lock_off)
        stream.configure(chan, config)
        pilot = component == COMPONENT_PILOT
        signal = Signal(cn0_dbhz=cn0, doppler=1000.0, seed=SEED + chan,
                        components={0: Component(0.0 if pilot else 1.0, 20), 1: Component(1.0 if pilot else 0.0, 0)})
        tracker = Tracker(signal, chan, start_sample=4000)
        stream.init(chan, *tracker.start_words())
        narrow = replace(config, **{name: getattr(lock_levels.loop_config(component, 20, 2.0), name)
                                    for name in ("pll_k1", "pll_k2", "pll_k3")})
        channels.append(dict(chan=chan, component=component, cn0=cn0, tracker=tracker, narrow=narrow,
                             integrations=0, guard=[]))

    def submit(channel, engine):
        def send(events):
            return stream.burst(engine, channel["chan"], [(int(rng.integers(0, 64)), event) for event in events])
        return send

    while any(len(channel["guard"]) < GUARD_WEAK_LENGTH + 5 for channel in channels):
        for engine, channel in enumerate(channels):
            chan = channel["chan"]
            bank = stream.model.active[chan]
            outcome = channel["tracker"].step(bank, channel["component"], submit(channel, engine))[0]
            if not outcome.complete:
                continue
            channel["integrations"] += 1
            state = stream.model.states[chan]
            if channel["integrations"] > GUARD_WEAK_PULL_IN:
                channel["guard"].append(state.phase_lock)
            elif channel["integrations"] == GUARD_WEAK_PULL_IN:
                checks.append((state.phase_lock and state.slips == 0,
                               f"channel {chan} in phase lock with no slip after {GUARD_WEAK_PULL_IN} integrations "
                               f"of the pull-in, pli {state.pli / 65536:.4f} cycle"))
                stream.stage(chan, channel["narrow"])
                stream.flip(chan)

    for channel in channels:
        window = channel["guard"][:GUARD_WEAK_LENGTH]
        passed = all(window)
        name = "data" if channel["component"] == COMPONENT_DATA else "pilot"
        checks.append((passed, f"channel {channel['chan']} ({name}, {channel['cn0']} dB-Hz, 20 ms): phase lock in "
                               f"{sum(window)} of {GUARD_WEAK_LENGTH} guard integrations, guard "
                               f"{'passes' if passed else 'rolls back'}"))
        checks.append((all(channel["guard"]) and stream.model.states[channel["chan"]].slips == 0,
                       f"channel {channel['chan']}: phase lock held with no slip to the end"))
    return checks


def integration_query(stream, rng):
    """Each bit source in the active bank, bit sync found and not, and every length in the shadow bank."""
    common = dict(order=2, component=COMPONENT_DATA, pll_k1=(40000, 12), pll_k2=(30000, 18), lock_on=0x2000,
                  lock_off=0x3000)
    setups = [
        (40, LoopConfig(int_code=2, bit_code=5, bit_source=SOURCE_BIT_SYNC, bs_threshold=4, **common)),
        (41, LoopConfig(int_code=3, bit_code=4, bit_source=SOURCE_SECONDARY, **common)),
        (42, LoopConfig(int_code=1, bit_code=5, bit_source=SOURCE_SOFTWARE, bit_start=0xFFFF_FFF3, **common)),
        (43, LoopConfig(int_code=4, bit_code=5, bit_source=SOURCE_BIT_SYNC, bs_threshold=200, **common)),
    ]
    channels = []
    for chan, config in setups:
        stream.configure(chan, config)
        channel = CommitChannel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, bit_length=20,
                                                             bit_phase=int(rng.integers(0, 20)), walk=0.004))
        channel.start(*random_words(rng))
        channels.append(channel)
    for chan, _ in setups:
        stream.query(chan)
    stream.query(90)
    for step in range(8):
        run(channels, rng, 240)
        for chan, config in setups:
            shadow = LoopConfig(**{**config.__dict__, "int_code": int(rng.integers(0, 6)),
                                   "bit_source": int(rng.integers(0, 3))})
            shadow.bit_code = 5
            stream.stage(chan, shadow)
            stream.query(chan)
            if step % 3 == 2 and chan in (41, 42):
                stream.flip(chan)
                stream.query(chan)
    assert stream.model.states[40].bs_found and not stream.model.states[43].bs_found


def image(stream, rng):
    """Image reads of tracking, idle and restarted channels, full inits from those images and from random
    words, and two channels that must stay identical after one is loaded with the other's image."""
    channels = tracking(stream, rng, range(50, 58))
    config = LoopConfig(order=3, component=COMPONENT_DATA, int_code=2, bit_code=5, bit_source=SOURCE_BIT_SYNC,
                        bs_threshold=5, pll_k1=(40000, 12), pll_k2=(30000, 18), pll_k3=(2000, 12),
                        fll_k1=(33587, 11), fll_k2=(1000, 4), side_peak=True, lock_on=0x2000, lock_off=0x3000)
    stream.configure(58, config)
    synced = CommitChannel(stream, 58, rng, Synthetic(rng, amplitude=1200, noise=450, bit_length=20, bit_phase=3,
                                                      walk=0.004))
    synced.start(*random_words(rng))
    channels.append(synced)
    run(channels, rng, 2500)
    assert stream.model.states[58].bs_found
    for channel in channels:
        stream.image(channel.chan)
    stream.image(95)

    # Copy one channel onto another and drive both with the same sums
    source, target = synced, CommitChannel(stream, 59, rng, None, period=synced.period)
    stream.configure(59, config)
    words = stream.image(source.chan)
    stream.init_full(59, *stream.model.last_words(source.chan), words)
    stream.init_full(source.chan, *stream.model.last_words(source.chan), words)
    source.partial = target.partial = True
    stream.image(59)
    stream.image(source.chan)
    for index in range(300):
        sums = source.synth.sums(source.period)
        source.burst(0, "dump", sums=sums)
        target.burst(1, "dump", sums=sums)
        if index % 100 == 99:
            assert stream.model.image(59) == stream.model.image(source.chan)
            stream.image(59)
            stream.image(source.chan)

    # Random images, read back after the load, then tracking from them
    for chan in (60, 61, 62):
        stream.configure(chan, random_config(rng))
        words = [int(value) for value in rng.integers(0, 1 << 32, 20, dtype=np.uint64)]
        car_fw, code_fw = random_words(rng)
        stream.init_full(chan, car_fw, code_fw, words)
        stream.image(chan)
        channel = CommitChannel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450), period=chan * 1000)
        channel.partial = True
        for _ in range(60):
            channel.burst(chan % 2, "dump..latch")
        stream.image(chan)

    # Locked banked registers answer PSLVERR, and unlocked ones take the write again
    stream.lock(60, True)
    assert stream.write(60, PLL_K1, 0x0003_1234)
    stream.lock(60, False)
    assert not stream.write(60, PLL_K1, 0x0003_1234)
    stream.read(60, PLL_K1)

    image_width(stream, rng)


def image_width(stream, rng):
    """Word 29 through image reads and full inits: images taken in two-bit mode while the C/N0 window waits
    and after it restarted, restored into channels whose next dumps are one-bit or two-bit, and a one-bit
    channel whose word 29 holds only its length code."""
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=2, bit_code=5, pll_k1=(40000, 12),
                        pll_k2=(30000, 18), cn0_window=1, cn0_on=0x2300, cn0_off=0x1C00)
    chans = range(64, 70)
    channels = []
    for chan in chans:
        stream.configure(chan, config)
        channel = CommitChannel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002),
                                period=4 * chan)
        channel.start(*random_words(rng))
        channels.append(channel)
    run(channels, rng, 6 * 30)
    waiting, restarted, steady = channels[0], channels[1], channels[2]
    for channel in (waiting, restarted):
        channel.two_bit = 1
        channel.synth.amplitude *= 2.25
        channel.synth.noise *= 1.9
    # One two-bit dump leaves the first waiting, a few more restart the second's window
    waiting.burst(0, "dump")
    while restarted.period % 4 != 1:
        restarted.burst(1, "dump")
    run([restarted], rng, 8)
    taken = {}
    for channel in channels:
        taken[channel.chan] = stream.image(channel.chan)
    assert field_get(taken[waiting.chan], 29, 0, 2) == 3 and field_get(taken[restarted.chan], 29, 0, 2) == 1
    assert field_get(taken[steady.chan], 29, 0, 32) == config.int_code << 2

    # Restores: the waiting image onto a one-bit and a two-bit channel, the restarted one onto a one-bit
    # channel, and a one-bit image onto a channel that then dumps in two-bit mode
    plan = ((channels[3], waiting.chan, 0), (channels[4], waiting.chan, 1), (channels[5], restarted.chan, 0),
            (steady, steady.chan, 1), (waiting, restarted.chan, 1))
    for channel, source, width in plan:
        stream.init_full(channel.chan, *stream.model.last_words(source), taken[source])
        stream.image(channel.chan)
        channel.partial = True
        if channel.two_bit != width:
            channel.synth.amplitude *= 2.25 if width else 1 / 2.25
            channel.synth.noise *= 1.9 if width else 1 / 1.9
        channel.two_bit = width
    run(channels, rng, 6 * 40)
    for channel in channels:
        stream.image(channel.chan)


def cn0_restart(stream, rng):
    """The C/N0 restart of a width switch: the specification's example, random switches on every integration
    length, and word 29 of images read after a switch back to one-bit and after a restore of a two-bit image,
    each before and after the channel's next boundary dump."""
    checks = width_example(stream, rng)
    width_switches(stream, rng)

    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=3, bit_code=4, pll_k1=(40000, 12),
                        pll_k2=(30000, 18), cn0_window=2)
    stream.configure(92, config)
    stream.configure(93, config)
    back = CommitChannel(stream, 92, rng, Synthetic(rng, amplitude=6750, noise=855, walk=0.002), period=500)
    back.two_bit = 1
    back.start(*random_words(rng))
    run([back], rng, 60)
    while back.period % 5 != 2:
        back.burst(0, "dump")
    taken = stream.image(back.chan)
    back.two_bit = 0
    back.synth.amplitude, back.synth.noise = 3000, 450
    back.burst(0, "dump")
    words = stream.image(back.chan)
    checks.append((field_get(words, 29, 0, 2) == 2,
                   f"image after the first one-bit dump: wid 0, cn0_wait 1, word 29 = {field_get(words, 29, 0, 32)}"))
    while back.period % 5 != 0:
        back.burst(0, "dump")
    words = stream.image(back.chan)
    checks.append((field_get(words, 29, 0, 32) == config.int_code << 2,
                   f"image after the boundary dump: wid 0, cn0_wait 0, ilen {config.int_code}, word 29 = "
                   f"{field_get(words, 29, 0, 32)}"))

    restored = CommitChannel(stream, 93, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002), period=800)
    stream.init_full(restored.chan, *stream.model.last_words(back.chan), taken)
    restored.partial = True
    words = stream.image(restored.chan)
    checks.append((field_get(words, 29, 0, 32) == 1 | config.int_code << 2,
                   f"image of a two-bit image restored, before its first dump: word 29 = "
                   f"{field_get(words, 29, 0, 32)}"))
    restored.burst(1, "dump")
    words = stream.image(restored.chan)
    checks.append((field_get(words, 29, 0, 2) == 2,
                   f"same after its first one-bit dump: word 29 = {field_get(words, 29, 0, 32)}"))
    run([back, restored], rng, 60)
    stream.image(back.chan)
    stream.image(restored.chan)

    checks.append(switch_every_period(stream, rng))
    return checks


def switch_every_period(stream, rng):
    """A 20-period integration with the switch at each of its periods in turn, the moments and the count read
    through the image after the switch dump, after the integration's boundary dump and a window later."""
    chan = 94
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=5, bit_code=5, pll_k1=(40000, 12),
                        pll_k2=(30000, 18), cn0_window=1, cn0_shift=6)
    stream.configure(chan, config)
    channel = CommitChannel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002), period=2000)
    channel.start(*random_words(rng))
    state = stream.model.states[chan]
    run([channel], rng, 61)
    restarts = 0
    for offset in range(20):
        while channel.period % 20 != offset:
            channel.burst(0, "dump")
        width = 1 - channel.two_bit
        channel.synth.amplitude *= 2.25 if width else 1 / 2.25
        channel.synth.noise *= 1.9 if width else 1 / 1.9
        channel.two_bit = width
        channel.burst(1, "dump+latch")
        stream.image(chan)
        while channel.period % 20 != 0:
            channel.burst(0, "dump")
        stream.image(chan)
        restarts += state.n == 0 and not state.cn0_wait
        run([channel], rng, 40)
        stream.image(chan)
    return restarts == 20, f"switch at each period of a 20-period integration: window empty after its boundary " \
                           f"dump {restarts} times of 20"


CASES = {
    "--rate": ("loop_rate_change", rate_change, 5000,
               ("rate up complete", "rate down complete", "rate up forced", "rate down forced",
                "rate up saturated")),
    "--rate-floor": ("loop_rate_floor", rate_floor, 9000, ("rate up saturated",)),
    "--guard": ("loop_guard", guard, 6000, ("lock lost",)),
    "--guard-20ms": ("loop_guard_20ms", guard_weak, 6500, ("complete N=20",)),
    "--integ": ("loop_integ_query", integration_query, 7000, ("bit sync found",)),
    "--image": ("loop_image", image, 8000, ("bit sync found", "side peak set", "width switch to two-bit",
                                            "width switch to one-bit", "C/N0 step skipped after a width switch")),
    "--cn0-restart": ("loop_cn0_restart", cn0_restart, 5000,
                      ("width switch to two-bit", "width switch to one-bit",
                       "C/N0 step skipped after a width switch", "C/N0 estimate", "signal present set",
                       "complete N=1", "complete N=20", "partial")),
}


def main():
    for option, (name, builder, seed_base, coverage) in CASES.items():
        if option not in sys.argv[1:]:
            continue
        rng = np.random.default_rng(seed_base + SEED)
        stream = CommitStream()
        checks = builder(stream, rng) or []
        hits = stream.model.hits
        results = [(True, f"model stream: {stream.events} events, {len(stream.updates)} updates")] + checks
        results += [(hits[key] > 0, f"model coverage: {key} {hits[key]}") for key in coverage]
        stream.save(Path.cwd(), results)
        print(f"{name}: {stream.events} events, {len(stream.updates)} updates, "
              f"coverage {[(key, hits[key]) for key in coverage]}")
        return
    sys.exit("one of " + ", ".join(CASES) + " is needed")


if __name__ == "__main__":
    main()
