#!/usr/bin/env python3
"""Closes the loops in Python around the bit-exact loop model and writes the event stream for the replay.

Every correlator sum comes from the floating-point signal model, driven by the NCO words that the loop model
returned, so the loop model's updates decide the phase error. The testbench then feeds the same stream into
the loop processor and compares every update bit for bit: when all match, the phase errors measured here are
exactly those the hardware would produce on these sums, and the accuracy figure below is the hardware's.
"""

import math
import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))

from lfg_model.floatloop import (SAMPLE_RATE, Component, Signal, Tracker, cell_changes,  # noqa: E402
                                 thermal_jitter, tracking_error)
from lfg_model.loop import (COMPONENT_DATA, COMPONENT_PILOT, LoopConfig, gain_register)  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
U = 2 ** 24 / SAMPLE_RATE
SPACING = 0.25

# Requirement: 45 dB-Hz, 10 Hz PLL, 1 ms, 2,000 epochs, RMS within 1.3 times the thermal jitter
TARGET_CN0 = 45.0
TARGET_BANDWIDTH = 10.0
TARGET_INTEGRATION = 1e-3
TARGET_EPOCHS = 2000
TARGET_RATIO = 1.3
PULL_IN_EPOCHS = 3000
START_SAMPLE = 4000

# Phase lock at a mean error of 1/16 cycle, lost above 3/32 cycle
LOCK_ON = 0x1000
LOCK_OFF = 0x1800

LENGTH_CODES = {1: 0, 2: 1, 4: 2, 5: 3, 10: 4, 20: 5}


def pll_gains(order, bandwidth, integration):
    if order == 3:
        w = bandwidth / 0.7845
        return dict(pll_k1=gain_register(2.4 * w * U), pll_k2=gain_register(1.1 * w * w * integration * U),
                    pll_k3=gain_register(w ** 3 * integration ** 2 * U * 2 ** 16))
    if order == 2:
        w = bandwidth / 0.53
        return dict(pll_k1=gain_register(1.414 * w * U), pll_k2=gain_register(w * w * integration * U))
    return dict(pll_k1=gain_register(4 * bandwidth * U))


def fll_gains(order, bandwidth, integration):
    if not bandwidth:
        return {}
    if order == 3:
        v = bandwidth / 0.53
        return dict(fll_k1=gain_register(1.414 * v * U), fll_k2=gain_register(v * v * integration * U * 2 ** 16))
    return dict(fll_k1=gain_register(4 * bandwidth * U))


def dll_gains(bandwidth, integration, spacing=SPACING):
    w = bandwidth / 0.53
    q = (1 - spacing) / 2
    return dict(dll_k1=gain_register(1.414 * w * q * U * 2), dll_k2=gain_register(w * w * integration * q * U * 2))


def cn0_shift(integration):
    """Prompt shift that keeps a 55 dB-Hz prompt below 2^12 for the C/N0 powers."""
    return 6 + max(0, math.ceil(math.log2(round(integration * 1e3))))


def loop_config(order=2, bandwidth=10.0, periods=1, period=1e-3, fll=0.0, component=COMPONENT_DATA, bit=20,
                ratio=1540.0):
    integration = periods * period
    return LoopConfig(order=order, component=component, int_code=LENGTH_CODES[periods],
                      bit_code=LENGTH_CODES[bit], aid=gain_register(2 ** 8 / ratio),
                      cn0_shift=cn0_shift(integration), cn0_window=4, lock_on=LOCK_ON,
                      lock_off=LOCK_OFF,
                      cn0_offset=round(-10 * math.log10(integration) * 256) & 0xFFFF,
                      **pll_gains(order, bandwidth, integration), **fll_gains(order, fll, integration),
                      **dll_gains(1.0, integration))


class Scenario:
    """One channel in closed loop, with configuration changes at whole bits."""

    def __init__(self, stream, name, chan, signal, config, periods, changes=(), latch_every=0, **start):
        self.stream = stream
        self.name = name
        self.chan = chan
        self.tracker = Tracker(signal, chan, spacing=SPACING, start_sample=START_SAMPLE, **start)
        self.periods = periods
        self.changes = list(changes)
        self.latch_every = latch_every
        self.flips = []
        self.rng = np.random.default_rng(signal.seed + 17)
        stream.configure(chan, config)
        stream.init(chan, *self.tracker.start_words())
        self.slip_count = 0

    @property
    def config(self):
        return self.stream.model.banks[self.chan][self.stream.model.active[self.chan]]

    def done(self):
        return len(self.tracker.truths) >= self.periods

    def submit(self, events):
        engine = int(self.rng.integers(0, 2))
        first = int(self.rng.integers(0, 62))
        placed = [(first + index, event) for index, event in enumerate(events)]
        return self.stream.burst(engine, self.chan, placed)

    def step(self):
        tracker = self.tracker
        if self.changes and len(tracker.truths) >= self.changes[0][0]:
            bit_start = self.config.bit_start
            if (tracker.period - bit_start) % 20 == 0:
                _, config, label = self.changes.pop(0)
                self.stream.stage(self.chan, config)
                self.stream.flip(self.chan)
                self.flips.append((len(tracker.truths), label))
        latch = bool(self.latch_every) and tracker.period % self.latch_every == 0
        tracker.step(self.stream.model.active[self.chan], self.config.component, self.submit, latch)

    def slips(self):
        return self.stream.model.states[self.chan].slips


def accuracy(stream):
    signal = Signal(cn0_dbhz=TARGET_CN0, doppler=1200.0, phase=0.3, seed=100 + SEED)
    config = loop_config(order=3, bandwidth=TARGET_BANDWIDTH)
    return Scenario(stream, "accuracy", 0, signal, config, PULL_IN_EPOCHS + TARGET_EPOCHS, latch_every=50,
                    frequency_error=2.0, phase_error=0.05, code_error=0.05)


def fll_pull_in(stream):
    signal = Signal(cn0_dbhz=TARGET_CN0, doppler=-2500.0, seed=200 + SEED)
    config = loop_config(order=2, bandwidth=10.0, fll=10.0)
    return Scenario(stream, "fll", 1, signal, config, 1500, latch_every=100, frequency_error=200.0,
                    phase_error=0.2, code_error=0.1)


def ramp(stream, order):
    signal = Signal(cn0_dbhz=TARGET_CN0, doppler=800.0, rate=10.0, seed=300 + 10 * order + SEED)
    config = loop_config(order=order, bandwidth=10.0)
    periods = 2000 if order == 2 else PULL_IN_EPOCHS + TARGET_EPOCHS
    return Scenario(stream, f"ramp{order}", order, signal, config, periods, frequency_error=1.0,
                    phase_error=0.03, code_error=0.05)


def modes_data(stream):
    """Bandwidth, order, integration time and FLL assistance change on a tracking data channel."""
    signal = Signal(cn0_dbhz=TARGET_CN0, doppler=-700.0, rate=2.0, seed=400 + SEED)
    start = loop_config(order=2, bandwidth=10.0)
    changes = [
        (1000, loop_config(order=2, bandwidth=5.0), "bandwidth 10 to 5 Hz"),
        (2000, loop_config(order=3, bandwidth=10.0), "order 2 to 3"),
        (4500, loop_config(order=2, bandwidth=5.0, periods=20), "integration 1 to 20 ms"),
        (6000, loop_config(order=2, bandwidth=5.0, periods=4), "integration 20 to 4 ms"),
        (7000, loop_config(order=2, bandwidth=10.0, fll=5.0), "integration 4 to 1 ms, FLL on"),
        (8000, loop_config(order=1, bandwidth=10.0, fll=5.0), "order 2 to 1"),
        (9000, loop_config(order=2, bandwidth=15.0), "order 1 to 2, FLL off"),
    ]
    return Scenario(stream, "modes", 4, signal, start, 10000, changes, latch_every=20, frequency_error=0.5,
                    phase_error=0.02, code_error=0.02)


def modes_component(stream):
    """Data and pilot of a 10.23 Mchip/s signal, 10 ms symbols, with component and integration changes."""
    parts = {COMPONENT_DATA: Component(0.5, 10), COMPONENT_PILOT: Component(0.5, 0)}
    signal = Signal(cn0_dbhz=TARGET_CN0, doppler=400.0, chip_rate=10.23e6, code_length=10230,
                    carrier_ratio=115.0, components=parts, seed=500 + SEED)

    def config(component, periods=1, bandwidth=10.0, order=2):
        return loop_config(order=order, bandwidth=bandwidth, periods=periods, component=component, bit=10,
                           ratio=115.0)
    changes = [
        (1000, config(COMPONENT_PILOT), "data to pilot"),
        (2000, config(COMPONENT_PILOT, periods=10, bandwidth=5.0), "pilot 1 to 10 ms"),
        (3500, config(COMPONENT_PILOT, order=3), "pilot 10 to 1 ms, order 3"),
        (6500, config(COMPONENT_DATA, order=3), "pilot to data"),
        (8000, config(COMPONENT_DATA, periods=5, bandwidth=5.0), "data 1 to 5 ms, order 2"),
        (9000, config(COMPONENT_PILOT), "data to pilot, 1 ms"),
    ]
    return Scenario(stream, "component", 5, signal, config(COMPONENT_DATA), 10000, changes, latch_every=20,
                    frequency_error=0.5, phase_error=0.02, code_error=0.02)


def main():
    stream = LoopStream()
    scenarios = [accuracy(stream), fll_pull_in(stream), ramp(stream, 2), ramp(stream, 3), modes_data(stream),
                 modes_component(stream)]
    while not all(scenario.done() for scenario in scenarios):
        for scenario in scenarios:
            if not scenario.done():
                scenario.step()

    results = []
    by_name = {scenario.name: scenario for scenario in scenarios}

    # Carrier-phase accuracy
    target = by_name["accuracy"]
    theory = thermal_jitter(TARGET_BANDWIDTH, TARGET_INTEGRATION, TARGET_CN0)
    rms, slips = tracking_error(target.tracker.truths, PULL_IN_EPOCHS, TARGET_EPOCHS, 0.5)
    limit = TARGET_RATIO * theory
    results.append((rms <= limit and slips == 0,
                    f"loop accuracy: rms {rms:.5f} cycles, limit {limit:.5f} cycles (thermal jitter {theory:.5f} "
                    f"cycles with one-bit loss, ratio {rms / theory:.3f}; 45 dB-Hz, 10 Hz third-order PLL, 1 ms, "
                    f"{TARGET_EPOCHS} epochs after {PULL_IN_EPOCHS} epochs of pull-in, {slips} slips)"))

    # FLL pull-in from 200 Hz
    fll = by_name["fll"]
    errors = np.abs([truth.frequency_error for truth in fll.tracker.truths])
    settled = next((index for index in range(len(errors)) if np.all(errors[index:index + 100] < 5.0)), None)
    changes = cell_changes(fll.tracker.truths, 1000, 0.5)
    locked = fll.stream.model.states[fll.chan].phase_lock
    results.append((settled is not None and settled < 500 and changes == 0 and locked,
                    f"loop FLL pull-in: 200 Hz error within 5 Hz after {settled} epochs (limit 500), phase lock "
                    f"{int(locked)}, {changes} cycle slips over the last 500 epochs"))

    # Doppler ramp, second order: steady error r / wn^2
    second = by_name["ramp2"]
    wn = 10.0 / 0.53
    expected = 10.0 / wn ** 2
    errors = np.array([truth.phase_error for truth in second.tracker.truths[1000:]])
    changes = cell_changes(second.tracker.truths, 200, 0.5)
    mean = float(np.mean(errors - round(errors[0] / 0.5) * 0.5))
    results.append((abs(mean - expected) < 0.15 * expected and changes == 0,
                    f"loop ramp order 2: 10 Hz/s gives a mean phase error of {mean:.4f} cycles against "
                    f"r/wn^2 = {expected:.4f} (within 15 %), {changes} cycle slips"))

    # Doppler ramp, third order: no steady error
    third = by_name["ramp3"]
    rms3, slips3 = tracking_error(third.tracker.truths, PULL_IN_EPOCHS, TARGET_EPOCHS, 0.5)
    errors = np.array([truth.phase_error for truth in third.tracker.truths[PULL_IN_EPOCHS:]])
    mean = float(np.mean(errors - round(errors[0] / 0.5) * 0.5))
    changes = cell_changes(third.tracker.truths, 200, 0.5)
    results.append((abs(mean) < 0.003 and changes == 0 and rms3 <= limit,
                    f"loop ramp order 3: 10 Hz/s gives a mean phase error of {mean:.4f} cycles (limit 0.003), "
                    f"rms {rms3:.5f} cycles (limit {limit:.5f}), {changes} cycle slips"))

    # Mode changes with no slip
    for name in ("modes", "component"):
        scenario = by_name[name]
        changes = cell_changes(scenario.tracker.truths, 500, 0.5)
        slips = scenario.slips()
        done = [label for _, label in scenario.flips]
        ok = changes == 0 and slips == 0 and not scenario.changes
        results.append((ok, f"loop mode changes ({name}): {', '.join(done)}; {changes} cycle slips, "
                            f"{slips} lock losses, {len(scenario.changes)} changes not made"))

    results.append((True, f"loop replay stream: {stream.events} events, {len(stream.updates)} updates"))
    stream.save(Path.cwd(), results)
    for ok, text in results:
        print(("" if ok else "OUT OF LIMIT: ") + text)


if __name__ == "__main__":
    main()
