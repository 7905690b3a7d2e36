import numpy as np
import pytest

import lock_levels
from lfg_model.floatloop import Component, Signal, Tracker
from lfg_model.locklevels import ACCURACY_GAMMA, STEP, error_pmf, summary
from lfg_model.loop import COMPONENT_DATA, COMPONENT_PILOT, LoopConfig, LoopProcessor, gain_register

U = 2 ** 24 / 40.92e6
RESET = LoopConfig()
LOCK_ON = RESET.lock_on / 65536
LOCK_OFF = RESET.lock_off / 65536


def test_reset_levels_against_the_indicator_statistics():
    mean, deviation, below_on, loss = summary(ACCURACY_GAMMA, True, RESET.lock_shift, LOCK_ON, LOCK_OFF)
    assert abs(mean - 0.0203) < 0.0003 and abs(deviation - 0.0040) < 0.0002
    assert below_on > 0.99
    assert loss < 1e-13
    assert summary(ACCURACY_GAMMA, False, RESET.lock_shift, LOCK_ON, LOCK_OFF)[3] < 3e-11
    # The release 1.1 levels of 0.020 and 0.040 cycle lost lock on noise every minute or so at 1 ms
    assert summary(ACCURACY_GAMMA, True, RESET.lock_shift, 0x051F / 65536, 0x0A3D / 65536)[3] > 1e-5


def closed_loop_indicator(component, integrations=2000, seed=4):
    """pli and lock after every integration of a 45 dB-Hz, 1 ms channel with a third-order 10 Hz PLL."""
    w = 10 / 0.7845
    config = LoopConfig(order=3, component=component, int_code=0, bit_code=5 if component == COMPONENT_DATA else 0,
                        pll_k1=gain_register(2.4 * w * U), pll_k2=gain_register(1.1 * w * w * 1e-3 * U),
                        pll_k3=gain_register(w ** 3 * 1e-6 * U * 2 ** 16),
                        dll_k1=gain_register(1.414 * (1 / 0.53) * 0.375 * U * 2),
                        dll_k2=gain_register((1 / 0.53) ** 2 * 1e-3 * 0.375 * U * 2),
                        aid=gain_register(2 ** 8 / 1540))
    loop = LoopProcessor(1)
    loop.banks[0] = [config, config]
    share = {COMPONENT_DATA: (1.0, 0.0), COMPONENT_PILOT: (0.0, 1.0)}[component]
    signal = Signal(cn0_dbhz=45.0, doppler=-700.0, seed=seed,
                    components={0: Component(share[0], 20), 1: Component(share[1], 0)})
    tracker = Tracker(signal, 0, start_sample=4000)
    loop.init(0, *tracker.start_words())
    pli, lock = [], []
    for _ in range(integrations):
        tracker.step(0, component, lambda events: [loop.event(event) for event in events])
        pli.append(loop.states[0].pli / 65536)
        lock.append(loop.states[0].phase_lock)
    return np.array(pli), np.array(lock), loop.states[0].slips


def test_float_model_indicator_at_45_dbhz():
    for component in (COMPONENT_DATA, COMPONENT_PILOT):
        pli, lock, slips = closed_loop_indicator(component)
        settled = pli[300:]
        assert abs(settled.mean() - 0.0203) < 0.0015 and abs(settled.std() - 0.0040) < 0.0008
        first = int(np.argmax(lock))
        assert 0 < first < 60 and lock[first:].all() and slips == 0


@pytest.mark.parametrize("component", (COMPONENT_DATA, COMPONENT_PILOT), ids=("data", "pilot"))
@pytest.mark.parametrize("integration_ms, bandwidth", lock_levels.ROWS, ids=[f"{row[0]}ms" for row in lock_levels.ROWS])
def test_lock_criterion_at_the_weakest_signal(integration_ms, bandwidth, component):
    row = lock_levels.TABLE[integration_ms][component]
    costas = component == COMPONENT_DATA
    pmf = error_pmf(row.snr, costas)
    assert abs(((np.arange(len(pmf)) + 0.5) * STEP) @ pmf - row.mean) < 0.0001
    _, _, below_on, loss = summary(row.snr, costas, RESET.lock_shift, LOCK_ON, LOCK_OFF)
    assert below_on >= lock_levels.LOCK_ON_SHARE and abs(below_on - row.below_on) < 0.0005
    assert loss <= lock_levels.LOSS_LIMIT

    # A shorter run of the table's first seed: 1,000 integrations leave the mean about 0.0005 cycle uncertain
    values, slips = lock_levels.closed_loop(component, integration_ms, bandwidth, row.cn0_dbhz,
                                            lock_levels.PULL_IN + 1000, seed=1)
    assert slips == 0
    assert abs(values[lock_levels.PULL_IN:].mean() - row.mean) < 0.0015
