#!/usr/bin/env python3
"""Writes the loop processor replay: directed and random event streams run through the loop model."""

import cmath
import math
import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))

from lfg_model.engine import DumpEvent, LatchEvent  # noqa: E402
from lfg_model.loop import (BIT_START, BS_THR, COMPONENT_DATA, COMPONENT_PILOT, LOCK_CFG, LOCK_THR,  # noqa: E402
                            LOOP_CFG, LOOP_RESET_VALUES, PLL_K1, SOURCE_BIT_SYNC, SOURCE_SECONDARY,
                            SOURCE_SOFTWARE, AID, CN0_CFG, CN0_THR, LoopConfig)
from lfg_model.loopfiles import LoopStream  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
MAX_GAIN = (65535, 0)
MASK24 = (1 << 24) - 1
TAP_OFFSETS = (2, 1, 0, -1, -2)

# Coverage the stream must reach in the model, or the test fails
REQUIRED_HITS = (
    "F+sat", "F-sat", "R+sat", "R-sat", "C+sat", "C-sat", "carrier+sat", "carrier-sat", "code word at 0",
    "code word at max", "prompt+sat", "prompt-sat", "C/N0 no signal", "C/N0 no noise", "C/N0 clamped at 0",
    "C/N0 estimate", "signal present set", "signal present cleared", "lock lost", "bit sync found",
    "partial", "complete N=1", "complete N=2", "complete N=4", "complete N=5",
    "complete N=10", "complete N=20", "side peak set", "side peak cleared",
    "order 1 data", "order 2 data", "order 3 data", "order 1 pilot", "order 2 pilot", "order 3 pilot",
    "width switch to two-bit", "width switch to one-bit", "C/N0 step skipped after a width switch",
)


def sat24(value):
    return max(-(1 << 23), min((1 << 23) - 1, int(value)))


def triangle(x):
    return max(0.0, 1.0 - abs(x))


class Synthetic:
    """Correlator sums of a drifting signal: amplitude, phase per period, data bits, code error and noise."""

    def __init__(self, rng, amplitude=3000.0, noise=450.0, step=0.0, phase=0.0, tau=0.0, spacing=0.25,
                 bit_length=0, bit_phase=0, walk=0.0):
        self.rng = rng
        self.amplitude = amplitude
        self.noise = noise
        self.step = step
        self.phase = phase
        self.tau = tau
        self.spacing = spacing
        self.bit_length = bit_length
        self.bit_phase = bit_phase
        self.walk = walk
        self.bit = 1
        self.tap_scale = None

    def sums(self, period):
        if self.bit_length and (period - self.bit_phase) % self.bit_length == 0:
            self.bit = 1 if self.rng.random() < 0.5 else -1
        self.phase += self.step + self.walk * self.rng.standard_normal()
        rotor = self.bit * self.amplitude * cmath.exp(2j * math.pi * self.phase)
        values = []
        for tap, steps in enumerate(TAP_OFFSETS):
            scale = self.tap_scale[tap] if self.tap_scale else triangle(self.tau - steps * self.spacing)
            value = rotor * scale
            noise = self.noise * self.rng.standard_normal(2)
            values += [sat24(round(value.real + noise[0])), sat24(round(value.imag + noise[1]))]
        return values


class Channel:
    """One channel's events: periods, epochs and the bank it runs on."""

    def __init__(self, stream, chan, rng, synth, period=0):
        self.stream = stream
        self.chan = chan
        self.rng = rng
        self.synth = synth
        self.period = period
        self.epoch = int(rng.integers(0, 1 << 32))
        self.partial = False
        self.two_bit = 0

    @property
    def bank(self):
        return self.stream.model.active[self.chan]

    def dump(self, sums=None):
        values = sums if sums is not None else self.synth.sums(self.period)
        event = DumpEvent(self.chan, self.bank, self.period & 0xFFFF_FFFF, self.partial,
                          tuple(v & MASK24 for v in values), two_bit=self.two_bit)
        self.period += 1
        self.partial = False
        return event

    def latch(self):
        rng = self.rng
        event = LatchEvent(self.chan, self.bank, self.epoch & 0xFFFF_FFFF, int(rng.integers(0, 1 << 32)),
                           int(rng.integers(0, 1 << 32)), self.period & 0xFFFF_FFFF, int(rng.integers(0, 10230)),
                           int(rng.integers(0, 1 << 32)), int(rng.integers(0, 1 << 32)),
                           int(rng.integers(0, 0x4400_0001)))
        self.epoch += 1
        return event

    def burst(self, engine, shape="dump", gap=64, sums=None):
        """shape: dump, latch, dump+latch (same sample, consecutive cycles), latch+dump, dump..latch."""
        rng = self.rng
        if shape == "dump":
            events = [(int(rng.integers(0, 64)), self.dump(sums))]
        elif shape == "latch":
            events = [(int(rng.integers(0, 64)), self.latch())]
        elif shape == "dump+latch":
            first = int(rng.integers(0, 63))
            events = [(first, self.dump(sums)), (first + 1, self.latch())]
        elif shape == "latch+dump":
            first = int(rng.integers(0, 62))
            events = [(first, self.latch()), (int(rng.integers(first + 1, 64)), self.dump(sums))]
        else:
            first = int(rng.integers(0, 40))
            events = [(first, self.dump(sums)), (int(rng.integers(first + 1, 64)), self.latch())]
        return self.stream.burst(engine, self.chan, events, gap)

    def start(self, car_fw, code_fw):
        self.stream.init(self.chan, car_fw, code_fw)
        self.partial = True


def random_config(rng):
    component = int(rng.integers(0, 2))
    source = int(rng.integers(0, 3))
    while True:
        int_code = int(rng.choice([0, 0, 0, 1, 2, 3, 4, 5]))
        bit_code = int(rng.integers(0, 6))
        config = LoopConfig(order=int(rng.integers(1, 4)), component=component, int_code=int_code,
                            bit_code=bit_code, bit_source=source)
        if not config.check():
            break

    def gain():
        return int(rng.integers(0, 65536)), int(rng.integers(6, 22))
    config.bit_start = int(rng.integers(0, 1 << 32))
    config.side_peak = bool(rng.integers(0, 2))
    config.pll_k1, config.pll_k2, config.pll_k3 = gain(), gain(), gain()
    config.fll_k1, config.fll_k2 = gain(), gain()
    config.dll_k1, config.dll_k2 = gain(), gain()
    config.aid = int(rng.integers(0, 65536)), int(rng.integers(8, 32))
    config.lock_shift = int(rng.integers(0, 8))
    config.lock_on = int(rng.integers(0, 0x3000))
    config.lock_off = int(rng.integers(config.lock_on, 0x8000))
    config.cn0_shift = int(rng.integers(0, 5))
    config.cn0_window = int(rng.integers(1, 8))
    config.cn0_offset = int(rng.integers(0, 0x10000))
    config.cn0_on = int(rng.integers(0, 0x4000))
    config.cn0_off = int(rng.integers(0, config.cn0_on + 1))
    config.bs_threshold = int(rng.integers(1, 40))
    return config


def random_words(rng):
    return int(rng.integers(0, 1 << 32)), int(rng.integers(0, 0x4400_0001))


# Registers: reset values, refused values, unlisted bits, byte strobes, the 0xc0-0xdf gap
def register_checks(stream):
    for chan in (0, 95):
        for offset in sorted(LOOP_RESET_VALUES):
            stream.read(chan, offset)
    for offset in (0xC0, 0xC4, 0xDC):
        stream.read(3, offset)
        stream.write(3, offset, 0x1234_5678)
    refused = [
        (LOOP_CFG, 0x0500), (LOOP_CFG, 0x0562), (LOOP_CFG, 0x0702), (LOOP_CFG, 0x3502), (LOOP_CFG, 0x0232),
        (LOOP_CFG, 0xFFFF_FFFF), (AID, 0x0007_0000), (LOCK_THR, 0x0100_0200), (CN0_CFG, 0x0000_0003),
        (CN0_THR, 0x2400_2300), (BS_THR, 0),
    ]
    for offset, value in refused:
        assert stream.write(7, offset, value), hex(value)
        stream.read(7, offset)
    # Pilot may use any integration length against the bit
    assert not stream.write(7, LOOP_CFG, 0x0236)
    stream.read(7, LOOP_CFG)
    assert not stream.write(7, LOCK_CFG, 0xFFFF_FFFF)
    stream.read(7, LOCK_CFG)
    assert not stream.write(7, PLL_K1, 0xFFFF_FFFF)
    stream.read(7, PLL_K1)
    assert not stream.write(7, BIT_START, 0xA5A5_A5A5, strobe=0x2)
    stream.read(7, BIT_START)
    assert not stream.write(7, BIT_START, 0x1234_5678, strobe=0x9)
    stream.read(7, BIT_START)
    assert stream.write(7, LOCK_THR, 0x0000_FFFF, strobe=0x3)
    assert not stream.write(7, LOCK_THR, 0x0000_0100, strobe=0x3)
    stream.read(7, LOCK_THR)
    assert not stream.write(7, CN0_CFG, 0x0000_0070, strobe=0x1)
    stream.read(7, CN0_CFG)
    # Shadow reads after a flip show the copy of the new active bank
    stream.flip(7)
    for offset in sorted(LOOP_RESET_VALUES):
        stream.read(7, offset)


def long_run(stream, channels, rng, bursts):
    """Both engines at four events per 64 cycles: every burst a dump and a latch, 64 cycles apart."""
    engines = ([c for c in channels[::2]], [c for c in channels[1::2]])
    shapes = ("dump+latch", "latch+dump", "dump..latch")
    for index in range(bursts):
        for engine in (0, 1):
            channel = engines[engine][index % len(engines[engine])]
            channel.burst(engine, shapes[int(rng.integers(0, 3))])


def mixed_run(stream, channels, rng, bursts):
    """Random engines, shapes and gaps, with an occasional partial dump."""
    shapes = ("dump", "dump", "latch", "dump+latch", "latch+dump", "dump..latch")
    for _ in range(bursts):
        channel = channels[int(rng.integers(0, len(channels)))]
        if rng.random() < 0.01:
            channel.partial = True
        channel.burst(int(rng.integers(0, 2)), shapes[int(rng.integers(0, len(shapes)))],
                      gap=64 + int(rng.integers(0, 3)) * int(rng.integers(0, 40)))


def saturation(stream, rng):
    """Maximum gains against a steady error drive every integrator to both limits."""
    pilot = LoopConfig(order=3, component=COMPONENT_PILOT, int_code=0, bit_code=0, pll_k1=MAX_GAIN,
                       pll_k2=MAX_GAIN, pll_k3=MAX_GAIN, fll_k1=MAX_GAIN, fll_k2=MAX_GAIN, dll_k1=MAX_GAIN,
                       dll_k2=MAX_GAIN)
    order1 = LoopConfig(order=1, component=COMPONENT_PILOT, int_code=0, bit_code=0, pll_k1=(30000, 4),
                        fll_k1=MAX_GAIN, dll_k1=MAX_GAIN, dll_k2=(40000, 2), aid=(65535, 8))
    data = LoopConfig(order=2, component=COMPONENT_DATA, int_code=0, bit_code=0, pll_k1=MAX_GAIN,
                      pll_k2=MAX_GAIN, dll_k2=(20000, 3))
    stream.configure(40, pilot)
    stream.configure(41, order1)
    stream.configure(42, data)
    third = Channel(stream, 40, rng, Synthetic(rng, amplitude=20000, noise=50, phase=0.45, tau=0.3))
    first = Channel(stream, 41, rng, Synthetic(rng, amplitude=20000, noise=50, step=0.2, tau=0.2))
    second = Channel(stream, 42, rng, Synthetic(rng, amplitude=20000, noise=50, phase=0.2, tau=-0.2))
    third.start(0x1000_0000, 0x0400_0000)
    first.start(0x7F00_0000, 0x4300_0000)
    second.start(0x7F00_0000, 0x0010_0000)
    for index in range(1200):
        if index == 700:
            third.start(0x1000_0000, 0x0000_1000)
            third.synth.phase, third.synth.tau = -0.45, -0.3
        if index == 150:
            first.start(0x8100_0000, 0x0000_1000)
            first.synth.step, first.synth.tau = -0.2, -0.2
        if index == 150:
            second.start(0x8100_0000, 0x4300_0000)
            second.synth.phase, second.synth.tau = -0.2, 0.2
        third.burst(0, "dump..latch" if index % 50 == 0 else "dump")
        if index < 300:
            first.burst(1, "dump")
            second.burst(1, "dump+latch" if index % 40 == 0 else "dump")


def cn0_range(stream, rng):
    """Moment estimator windows 1 to 7, noise only, noiseless, steps of signal level and both clamps."""
    setups = [
        (50, dict(cn0_window=1, cn0_shift=0), dict(amplitude=3000, noise=450)),
        (51, dict(cn0_window=7, cn0_shift=2, cn0_offset=0), dict(amplitude=0, noise=900)),
        (52, dict(cn0_window=3, cn0_shift=0), dict(amplitude=64, noise=0, walk=0.0)),
        (53, dict(cn0_window=4, cn0_offset=0x8000), dict(amplitude=3000, noise=450)),
        (54, dict(cn0_window=2, cn0_shift=4, int_code=5, bit_code=5, cn0_offset=0x1700), dict(amplitude=3000,
                                                                                                noise=450)),
        (55, dict(cn0_window=5, cn0_shift=0, cn0_offset=0x7FFF), dict(amplitude=30000, noise=40)),
        (56, dict(cn0_window=6, cn0_shift=3, int_code=4, bit_code=5), dict(amplitude=500, noise=450)),
        (57, dict(cn0_window=1, cn0_shift=8, int_code=5, bit_code=5), dict(amplitude=1e6, noise=1000,
                                                                          bit_length=20)),
    ]
    channels = []
    for chan, fields, signal in setups:
        config = LoopConfig(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12), pll_k2=(30000, 18),
                            cn0_on=0x2300, cn0_off=0x1C00, **fields)
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng, **{"walk": 0.002, **signal}))
        channel.start(*random_words(rng))
        channels.append(channel)
    for index in range(1200):
        if index % 150 == 75:
            for channel in channels:
                channel.synth.amplitude *= 0.15
        elif index % 150 == 0 and index:
            for channel in channels:
                channel.synth.amplitude /= 0.15
        channel = channels[index % len(channels)]
        for repeat in range(3):
            channels[(index + repeat) % len(channels)].burst(repeat % 2, "dump")
    return channels


def wipe_scale(stream, rng):
    """Dumps at the scale of the 32-phase wipe: a 55 dB-Hz one-bit channel at 1 ms with c = 6, and a two-bit
    channel of 20 ms integrations with c = 11 whose 1 ms dumps are near the largest a 1 ms period can give,
    so the coherent prompt nears 20 x 2^23 and the record prompt saturates."""
    common = dict(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12), pll_k2=(30000, 18), cn0_window=4)
    one_bit = Channel(stream, 90, rng, Synthetic(rng, amplitude=195000, noise=9756, walk=0.002))
    two_bit = Channel(stream, 91, rng, Synthetic(rng, amplitude=8300000, noise=18650, walk=0.002, bit_length=20))
    two_bit.two_bit = 1
    stream.configure(90, LoopConfig(cn0_shift=6, **common))
    stream.configure(91, LoopConfig(cn0_shift=11, int_code=5, bit_code=5, **common))
    for channel in (one_bit, two_bit):
        channel.start(*random_words(rng))
    for index in range(800):
        one_bit.burst(index % 2, "dump..latch" if index % 50 == 0 else "dump")
        two_bit.burst(1 - index % 2, "dump..latch" if index % 20 == 19 else "dump")
    return one_bit, two_bit


def bit_sync(stream, rng):
    """Bit sync from a noisy prompt, and the secondary and software bit sources near the period wrap."""
    common = dict(order=2, component=COMPONENT_DATA, pll_k1=(40000, 12), pll_k2=(30000, 18), lock_on=0x2000,
                  lock_off=0x3000)
    found = LoopConfig(int_code=2, bit_code=5, bit_source=SOURCE_BIT_SYNC, bs_threshold=8, **common)
    secondary = LoopConfig(int_code=3, bit_code=4, bit_source=SOURCE_SECONDARY, **common)
    software = LoopConfig(int_code=1, bit_code=5, bit_source=SOURCE_SOFTWARE, bit_start=0x7FFF_FFFE, **common)
    stream.configure(60, found)
    stream.configure(61, secondary)
    stream.configure(62, software)
    channels = [
        Channel(stream, 60, rng, Synthetic(rng, amplitude=900, noise=450, bit_length=20, bit_phase=7, walk=0.004)),
        Channel(stream, 61, rng, Synthetic(rng, amplitude=1500, noise=450, bit_length=10, walk=0.004)),
        Channel(stream, 62, rng, Synthetic(rng, amplitude=1500, noise=450, bit_length=20, bit_phase=0x7FFF_FFFE,
                                           walk=0.004), period=(1 << 32) - 300),
    ]
    for channel in channels:
        channel.start(*random_words(rng))
    for index in range(700):
        for engine, channel in enumerate(channels):
            channel.burst(engine % 2, "dump..latch" if index % 25 == 0 else "dump")


def side_peak(stream, rng):
    config = LoopConfig(order=1, component=COMPONENT_PILOT, side_peak=True, pll_k1=(40000, 12))
    stream.configure(63, config)
    channel = Channel(stream, 63, rng, Synthetic(rng, amplitude=3000, noise=100))
    channel.start(*random_words(rng))
    for index in range(120):
        channel.synth.tap_scale = (1.0, 0.6, 0.5, 0.2, 0.1) if (index // 40) % 2 == 0 else None
        channel.burst(index % 2, "dump+latch" if index % 10 == 0 else "dump")


def pending_copy(stream, rng):
    """Flips at integration boundaries, one of them with an event in flight so that a write meets the copy."""
    config = LoopConfig(order=2, component=COMPONENT_DATA, int_code=2, bit_code=5, pll_k1=(40000, 12),
                        pll_k2=(30000, 18))
    stream.configure(70, config)
    stream.configure(71, config)
    steady = Channel(stream, 70, rng, Synthetic(rng, amplitude=3000, noise=300, step=0.01, bit_length=20))
    pending = Channel(stream, 71, rng, Synthetic(rng, amplitude=3000, noise=300, step=0.01, bit_length=20))
    steady.start(*random_words(rng))
    pending.start(*random_words(rng))
    for cycle in range(4):
        for _ in range(24 + 4 * cycle):
            steady.burst(0, "dump")
            pending.burst(1, "dump")
        changed = LoopConfig(order=2 + cycle % 2, component=COMPONENT_DATA, int_code=2, bit_code=5,
                             pll_k1=(30000 + 1000 * cycle, 12), pll_k2=(20000, 18), pll_k3=(5000, 10))
        stream.stage(70, changed)
        stream.flip(70)
        stream.stage(71, changed)
        pending.burst(1, "latch")
        stream.flip(71, wait=False)
        stream.write_during_copy(71, PLL_K1, 0x1234)
        stream.idle(100)
        stream.read(71, PLL_K1)


def fll_history(stream, rng):
    """FLL-assisted channels flip at integration boundaries, keeping or changing the integration length.

    The first dump under the new bank starts an integration, so it is never complete. The model takes the FLL
    history as cleared for the whole first integration under the new bank."""
    for chan, lengths in ((72, (2, 2, 2, 2)), (73, (0, 2, 4, 5)), (74, (5, 0, 3, 0)), (75, (0, 1, 3, 1))):
        config = LoopConfig(order=2, component=COMPONENT_DATA, int_code=lengths[0], bit_code=5,
                            pll_k1=(40000, 12), pll_k2=(30000, 18), fll_k1=(33587, 11))
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=300, step=0.01, bit_length=20))
        channel.start(*random_words(rng))
        for code in lengths[1:] + (lengths[0],):
            for _ in range(60):
                channel.burst(chan % 2, "dump")
            changed = LoopConfig(order=2, component=COMPONENT_DATA, int_code=code, bit_code=5,
                                 pll_k1=(40000, 12), pll_k2=(30000, 18), fll_k1=(20000 + 100 * code, 11),
                                 fll_k2=(1000, 4))
            stream.stage(chan, changed)
            stream.flip(chan)
            for _ in range(40):
                channel.burst(chan % 2, "dump..latch" if channel.period % 7 == 0 else "dump")



def order_flips(stream, rng):
    """One channel flips between loop orders 1, 2 and 3 and between the data and pilot components."""
    def config(order, component):
        return LoopConfig(order=order, component=component, int_code=0, bit_code=5, pll_k1=(40000, 12),
                          pll_k2=(30000, 18), pll_k3=(5000, 10), fll_k1=(33587, 11))

    settings = ((2, COMPONENT_DATA), (1, COMPONENT_DATA), (3, COMPONENT_PILOT), (1, COMPONENT_PILOT))
    stream.configure(76, config(*settings[0]))
    channel = Channel(stream, 76, rng, Synthetic(rng, amplitude=3000, noise=300, step=0.01, bit_length=20))
    channel.start(*random_words(rng))
    for order, component in settings[1:] + settings[:1]:
        for _ in range(60):
            channel.burst(0, "dump")
        stream.stage(76, config(order, component))
        stream.flip(76)
        for _ in range(40):
            channel.burst(0, "dump..latch" if channel.period % 7 == 0 else "dump")


def bank_flips(stream, rng):
    fll_history(stream, rng)
    order_flips(stream, rng)

def cordic_edge(stream, rng):
    """All four FLL prompts at -2^14 give a dot product of exactly 2^29."""
    for chan, component in ((80, COMPONENT_PILOT), (81, COMPONENT_DATA)):
        config = LoopConfig(order=2, component=component, int_code=0, bit_code=0, pll_k1=(40000, 12),
                            fll_k1=(33587, 11), fll_k2=(1000, 4))
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng))
        channel.start(*random_words(rng))
        corner = [0, 0, 0, 0, -16384, -16384, 0, 0, 0, 0]
        channel.burst(0, "dump", sums=corner)
        for _ in range(4):
            channel.burst(chan % 2, "dump..latch", sums=corner)


def cn0_window(stream, rng):
    """A flip shrinks the C/N0 window while the old window is part full, so n passes 2^w at once."""
    for chan, (old, new) in ((75, (4, 1)), (76, (6, 2)), (77, (3, 3))):
        config = LoopConfig(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12), pll_k2=(30000, 18),
                            cn0_window=old)
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002))
        channel.start(*random_words(rng))
        for step in range(6):
            for _ in range((1 << old) * 2 + 5 + step):
                channel.burst(chan % 2, "dump..latch" if channel.period % 5 == 0 else "dump")
            stream.stage(chan, LoopConfig(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12),
                                          pll_k2=(30000, 18), cn0_window=new if step % 2 == 0 else old))
            stream.flip(chan)
        for _ in range(40):
            channel.burst(chan % 2, "dump..latch")


def cn0_window_width(stream, rng):
    """The flip that shrinks the window and a width switch land on one dump, in both directions."""
    for chan, (old, new) in ((78, (5, 1)), (79, (3, 2))):
        config = LoopConfig(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12), pll_k2=(30000, 18),
                            cn0_window=old)
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002))
        channel.start(*random_words(rng))
        for step in range(4):
            for _ in range((1 << old) + 3 + step):
                channel.burst(chan % 2, "dump..latch" if channel.period % 3 == 0 else "dump")
            stream.stage(chan, LoopConfig(order=2, component=COMPONENT_PILOT, pll_k1=(40000, 12),
                                          pll_k2=(30000, 18), cn0_window=new if step % 2 == 0 else old))
            stream.flip(chan)
            channel.two_bit ^= 1
            channel.synth.amplitude *= 2.25 if channel.two_bit else 1 / 2.25
            channel.synth.noise *= 1.9 if channel.two_bit else 1 / 1.9
        for _ in range(40):
            channel.burst(chan % 2, "dump..latch")


def cn0_window_both(stream, rng):
    cn0_window(stream, rng)
    cn0_window_width(stream, rng)


def width_example(stream, rng):
    """The restart of the specification's example: 4-period integrations ending periods 103, 107 and so on,
    the first two-bit dump at period 101. Returns the checks of the model against the example."""
    chan = 84
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=2, bit_code=5, pll_k1=(40000, 12),
                        pll_k2=(30000, 18), cn0_window=2, cn0_shift=2)
    stream.configure(chan, config)
    channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002), period=40)
    channel.start(*random_words(rng))
    state = stream.model.states[chan]
    while channel.period < 101:
        channel.burst(0, "dump..latch" if channel.period % 6 == 0 else "dump")
    held = (state.cn0, state.signal_present)
    checks = [(state.n > 0 and not state.cn0_wait and state.wid == 0,
               f"example: one-bit window open before period 101, n = {state.n}")]
    channel.two_bit = 1
    channel.synth.amplitude *= 2.25
    channel.synth.noise *= 1.9
    seen = {}
    while channel.period <= 120:
        period = channel.period
        channel.burst(0, "dump+latch")
        seen[period] = (state.n, state.cn0_wait, state.wid, state.cn0, state.signal_present)
    checks += [
        (seen[101][:3] == (0, True, 1), f"example: dump of period 101 clears the window, (n, wait, wid) = "
                                        f"{seen[101][:3]}"),
        (seen[102][:2] == (0, True), f"example: dump of period 102 waits, (n, wait) = {seen[102][:2]}"),
        (seen[103][:2] == (0, False), f"example: dump of period 103 skips its C/N0 step and ends the wait, "
                                      f"(n, wait) = {seen[103][:2]}"),
        (seen[107][0] == 1, f"example: integration of periods 104 to 107 is the first of the window, "
                            f"n = {seen[107][0]}"),
        (all(seen[p][3:] == held for p in range(101, 119)),
         f"example: C/N0 and signal present held until the window's fourth integration ends at period 119"),
        (seen[119][0] == 0, f"example: window of four integrations closed by period 119, C/N0 "
                            f"{seen[119][3] / 256:.1f} dB-Hz after {held[0] / 256:.1f}"),
    ]
    return checks


def width_switches(stream, rng):
    """Width switches in both directions at random periods on channels of every integration length, with
    partial dumps, latches, switches on boundary dumps and a loop init in each width."""
    channels = []
    for chan, int_code in zip(range(85, 92), (0, 1, 2, 3, 4, 5, 2)):
        config = LoopConfig(order=2 + chan % 2, component=COMPONENT_PILOT, int_code=int_code, bit_code=5,
                            pll_k1=(40000, 12), pll_k2=(30000, 18), pll_k3=(2000, 12),
                            cn0_window=int(rng.integers(1, 4)), cn0_shift=int(rng.integers(0, 5)),
                            cn0_on=0x2300, cn0_off=0x1C00, lock_on=0x2000, lock_off=0x3000)
        stream.configure(chan, config)
        channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.004),
                          period=int(rng.integers(0, 1 << 32)))
        channel.start(*random_words(rng))
        channels.append(channel)
    for index in range(3000):
        channel = channels[index % len(channels)]
        if rng.random() < 0.012:
            channel.two_bit ^= 1
            channel.synth.amplitude *= 2.25 if channel.two_bit else 1 / 2.25
            channel.synth.noise *= 1.9 if channel.two_bit else 1 / 1.9
        if rng.random() < 0.002:
            channel.partial = True
        if rng.random() < 0.001:
            channel.start(*random_words(rng))
        channel.burst(index % 2, "dump..latch" if rng.random() < 0.2 else "dump")


def side_case(name, builder, seed_base, coverage=()):
    rng = np.random.default_rng(seed_base + SEED)
    stream = LoopStream()
    checks = builder(stream, rng) or []
    hits = stream.model.hits
    results = [(True, f"model stream: {stream.events} events, {len(stream.updates)} updates")] + checks
    results += [(hits[key] > 0, f"model coverage: {key} {hits[key]}") for key in coverage]
    stream.save(Path.cwd(), results)
    print(f"{name}: {stream.events} events, {len(stream.updates)} updates")


# Cases with a test of their own, chosen by an option
SIDE_CASES = {
    "--bank-flip": ("loop_bank_flip", bank_flips, 2000, ("history cleared by bank",)),
    "--cn0-window": ("loop_cn0_window", cn0_window_both, 3000,
                     ("width switch to two-bit", "width switch to one-bit")),
    "--cordic-edge": ("loop_cordic_edge", cordic_edge, 4000, ("FLL input at 2^29",)),
}


def main():
    for option, case in SIDE_CASES.items():
        if option in sys.argv[1:]:
            side_case(*case)
            return
    rng = np.random.default_rng(1000 + SEED)
    stream = LoopStream()

    register_checks(stream)

    # Random configurations on 24 channels, then the full event rate
    channels = []
    for chan in range(24):
        config = random_config(rng)
        stream.configure(chan, config, check=chan < 2)
        synth = Synthetic(rng, amplitude=float(rng.choice([300, 3000, 30000])), noise=float(rng.choice([30, 450])),
                          step=float(rng.normal(0, 0.02)), tau=float(rng.normal(0, 0.2)),
                          spacing=float(rng.choice([0.05, 0.1, 0.25, 0.5])), bit_length=20,
                          bit_phase=int(rng.integers(0, 20)), walk=float(rng.choice([0.0, 0.01, 0.05])))
        channel = Channel(stream, chan, rng, synth, period=int(rng.integers(0, 1 << 32)))
        channel.start(*random_words(rng))
        channels.append(channel)
    long_run(stream, channels, rng, 600)

    # Inits amid traffic, then a change of configuration on a few channels
    for chan in (3, 8, 17):
        channels[chan].start(*random_words(rng))
    mixed_run(stream, channels, rng, 400)
    # A single-period integration after the flip and the same C/N0 window keep this stream clear of the two
    # cases that have tests of their own
    for chan in (1, 4, 9):
        config = random_config(rng)
        config.int_code = 0
        config.cn0_window = stream.model.banks[chan][stream.model.active[chan]].cn0_window
        stream.stage(chan, config)
        stream.flip(chan)
    long_run(stream, channels, rng, 600)

    saturation(stream, rng)
    cn0_range(stream, rng)
    bit_sync(stream, rng)
    side_peak(stream, rng)
    pending_copy(stream, rng)

    # Reset with events in flight, a read in the first cycle after it, then traffic from reset state
    mixed_run(stream, channels, rng, 40)
    stream.reset(6)
    stream.read(0, LOOP_CFG)
    stream.read(5, CN0_THR)
    for channel in channels[:6]:
        channel.burst(int(rng.integers(0, 2)), "dump..latch")
    for channel in channels[:6]:
        stream.configure(channel.chan, random_config(rng))
        channel.start(*random_words(rng))
    mixed_run(stream, channels[:6], rng, 200)

    # Two-bit dumps on half of these channels at the full event rate, then each channel in the other width
    def set_width(channel, width):
        if channel.two_bit != width:
            channel.synth.amplitude *= 2.25 if width else 1 / 2.25
            channel.synth.noise *= 1.9 if width else 1 / 1.9
        channel.two_bit = width

    for channel in channels[:6:2]:
        set_width(channel, 1)
    long_run(stream, channels[:6], rng, 300)
    for channel in channels[:6]:
        set_width(channel, 1 - channel.two_bit)
    mixed_run(stream, channels[:6], rng, 300)

    scale_channels = wipe_scale(stream, rng)

    hits = stream.model.hits
    results = [(True, f"model stream: {stream.events} events, {len(stream.updates)} updates")]
    for channel in scale_channels:
        state = stream.model.states[channel.chan]
        saturated = max(abs(state.prompt_i), abs(state.prompt_q)) >= (1 << 23) - 1
        results.append((saturated == bool(channel.two_bit),
                        f"wipe scale: channel {channel.chan} prompt {state.prompt_i} {state.prompt_q}, C/N0 "
                        f"{state.cn0 / 256:.1f} dB-Hz, record prompt {'' if saturated else 'not '}saturated"))
    for name in REQUIRED_HITS:
        results.append((hits[name] > 0, f"model coverage: {name} {hits[name]}"))
    missing = [name for name in REQUIRED_HITS if not hits[name]]
    stream.save(Path.cwd(), results)
    print(f"loop_model_exact: {stream.events} events, {len(stream.updates)} updates, {len(stream.stimulus)} "
          f"stimulus lines; coverage not reached: {missing or 'none'}")


if __name__ == "__main__":
    main()
