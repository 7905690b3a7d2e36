#!/usr/bin/env python3
"""Phase-lock indicator at the weakest supported signal for each integration time: the float model's mean and
deviation in closed loop, and the false-loss rate at the reset levels from the indicator's statistics."""

import argparse
import math
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lfg_model.floatloop import Component, Signal, Tracker  # noqa: E402
from lfg_model.locklevels import STEP, error_pmf, summary  # noqa: E402
from lfg_model.loop import COMPONENT_DATA, COMPONENT_PILOT, LoopConfig, LoopProcessor, gain_register  # noqa: E402

U = 2 ** 24 / 40.92e6
# Widest PLL bandwidth for each integration time, B_n T at most 0.05
ROWS = ((1, 10.0), (2, 10.0), (4, 10.0), (5, 10.0), (10, 5.0), (20, 2.5))


def loop_config(component, integration_ms, bandwidth):
    """Third-order PLL of the given bandwidth with a 10 Hz FLL and a 1 Hz DLL, as the top-level tests set them."""
    t = integration_ms * 1e-3
    w = bandwidth / 0.7845
    v = 10.0 / 0.53
    wc = 1.0 / 0.53
    lengths = (1, 2, 4, 5, 10, 20)
    return LoopConfig(order=3, component=component, int_code=lengths.index(integration_ms),
                      bit_code=5 if component == COMPONENT_DATA else 0,
                      pll_k1=gain_register(2.4 * w * U), pll_k2=gain_register(1.1 * w * w * t * U),
                      pll_k3=gain_register(min(w ** 3 * t * t * U * 2 ** 16, 65535.0)),
                      fll_k1=gain_register(1.414 * v * U), fll_k2=gain_register(min(v * v * t * U * 2 ** 16, 65535.0)),
                      dll_k1=gain_register(1.414 * wc * 0.375 * U * 2),
                      dll_k2=gain_register(wc * wc * t * 0.375 * U * 2),
                      aid=gain_register(2 ** 8 / 1540))


def closed_loop(component, integration_ms, bandwidth, integrations, seed):
    """pli after every complete integration of a channel at the weakest signal."""
    config = loop_config(component, integration_ms, bandwidth)
    loop = LoopProcessor(1)
    loop.banks[0] = [config, replace(config)]
    pilot = component == COMPONENT_PILOT
    signal = Signal(cn0_dbhz=45.0 - 10 * math.log10(integration_ms), doppler=1000.0, seed=seed,
                    components={0: Component(0.0 if pilot else 1.0, 20), 1: Component(1.0 if pilot else 0.0, 0)})
    tracker = Tracker(signal, 0, start_sample=4000)
    loop.init(0, *tracker.start_words())
    values = []
    for _ in range(integrations * integration_ms + 2):
        if tracker.step(0, component, lambda events: [loop.event(event) for event in events])[0].update:
            values.append(loop.states[0].pli / 65536)
    return np.array(values)


def snr_for_mean(mean, costas):
    """Coherent SNR whose indicator has the given mean, for the false-loss rate of a row."""
    low, high = 2.0, 60.0
    for _ in range(30):
        middle = math.sqrt(low * high)
        pmf = error_pmf(middle, costas)
        if ((np.arange(len(pmf)) + 0.5) * STEP) @ pmf > mean:
            low = middle
        else:
            high = middle
    return math.sqrt(low * high)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--integrations", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    reset = LoopConfig()
    lock_on, lock_off = reset.lock_on / 65536, reset.lock_off / 65536
    print("ms  dB-Hz  Hz    component  mean     deviation  loss per integration")
    for integration_ms, bandwidth in ROWS:
        for component in (COMPONENT_DATA, COMPONENT_PILOT):
            values = closed_loop(component, integration_ms, bandwidth, args.integrations, args.seed)[200:]
            costas = component == COMPONENT_DATA
            loss = summary(snr_for_mean(values.mean(), costas), costas, reset.lock_shift, lock_on, lock_off)[3]
            print(f"{integration_ms:<3} {45 - 10 * math.log10(integration_ms):<6.1f} {bandwidth:<5} "
                  f"{'data' if costas else 'pilot':<10} {values.mean():.4f}   {values.std():.4f}     {loss:.1e}",
                  flush=True)


if __name__ == "__main__":
    main()
