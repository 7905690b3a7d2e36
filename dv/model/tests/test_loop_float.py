import math

import numpy as np

from lfg_model.floatloop import (ONE_BIT_LOSS, SAMPLE_NOISE, Component, Signal, Tracker, cell_changes,
                                 effective_cn0, thermal_jitter, tracking_error)
from lfg_model.loop import COMPONENT_PILOT, LoopConfig, LoopProcessor, gain_register

SAMPLE_RATE = 40.92e6
U = 2 ** 24 / SAMPLE_RATE


def test_thermal_jitter_and_one_bit_loss():
    assert abs(10 * math.log10(ONE_BIT_LOSS) + 1.961) < 1e-3
    assert abs(effective_cn0(45.0) - 10 ** 4.5 * 2 / math.pi) < 1e-6
    jitter = thermal_jitter(10.0, 1e-3, 45.0)
    assert abs(jitter - 0.003590) < 2e-6
    assert thermal_jitter(10.0, 1e-3, 45.0, one_bit=False) < jitter


def open_loop_prompts(cn0, periods=400, seed=3):
    """Prompts with the NCOs on the true frequency and no updates."""
    signal = Signal(cn0_dbhz=cn0, doppler=1500.0, seed=seed, components={0: Component(1.0, 0)})
    tracker = Tracker(signal, 0, start_sample=4000)
    prompts = []

    def keep(events):
        sums = [value - (1 << 24) if value >> 23 else value for value in events[0].sums]
        prompts.append(complex(sums[4], sums[5]))
        return [type("Outcome", (), {"update": None})()]
    for _ in range(periods):
        tracker.step(0, 0, keep)
    return np.array(prompts[1:]), tracker


def test_prompt_snr_matches_cn0_with_one_bit_loss():
    prompts, tracker = open_loop_prompts(45.0)
    # The rounding of the start words leaves a small frequency error, so compare powers, not phases
    power = np.abs(prompts) ** 2
    noise = 2 * SAMPLE_NOISE ** 2 * 40920
    snr = (power.mean() - noise) / noise
    assert abs(10 * math.log10(snr / 1e-3) - 10 * math.log10(effective_cn0(45.0))) < 0.5
    assert all(abs(truth.code_error) < 0.01 for truth in tracker.truths)


def test_closed_loop_second_order_jitter():
    loop = LoopProcessor(1)
    w = 10 / 0.53
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=0, bit_code=0,
                        pll_k1=gain_register(1.414 * w * U), pll_k2=gain_register(w * w * 1e-3 * U),
                        dll_k1=gain_register(1.414 * (1 / 0.53) * 0.375 * U * 2),
                        dll_k2=gain_register((1 / 0.53) ** 2 * 1e-3 * 0.375 * U * 2),
                        aid=gain_register(2 ** 8 / 1540))
    loop.banks[0] = [config, config]
    signal = Signal(cn0_dbhz=45.0, doppler=-900.0, seed=11, components={0: Component(0.0, 0), 1: Component(1.0, 0)})
    tracker = Tracker(signal, 0, frequency_error=3.0, phase_error=0.1, start_sample=4000)
    loop.init(0, *tracker.start_words())
    for _ in range(1200):
        tracker.step(0, COMPONENT_PILOT, lambda events: [loop.event(event) for event in events])
    rms, slips = tracking_error(tracker.truths, 400, 800, 1.0)
    assert slips == 0 and cell_changes(tracker.truths, 400, 1.0) == 0
    assert rms < 1.3 * thermal_jitter(10.0, 1e-3, 45.0)
    assert abs(tracker.truths[-1].frequency_error) < 3.0
