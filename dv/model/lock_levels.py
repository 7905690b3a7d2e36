#!/usr/bin/env python3
"""Weakest signal at each integration time at which the reset lock levels reach lock-on and keep a low false-loss
rate, from the float model in closed loop and the indicator's chain."""

import argparse
import math
import sys
from dataclasses import dataclass, replace
from pathlib import Path
from typing import NamedTuple

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lfg_model.floatloop import Component, Signal, Tracker  # noqa: E402
from lfg_model.locklevels import STEP, error_pmf, summary  # noqa: E402
from lfg_model.loop import COMPONENT_DATA, COMPONENT_PILOT, LoopConfig, LoopProcessor, gain_register  # noqa: E402

U = 2 ** 24 / 40.92e6
LENGTHS = (1, 2, 4, 5, 10, 20)
# Widest PLL bandwidth for each integration time, B_n T at most 0.05
ROWS = ((1, 10.0), (2, 10.0), (4, 10.0), (5, 10.0), (10, 5.0), (20, 2.5))
LOCK_ON_SHARE = 0.99
# Worst rate of the 1 to 5 ms rows at 45 dB-Hz less 10 log10(T), given by the 5 ms pilot at 38 dB-Hz
LOSS_LIMIT = 1.4e-9
PULL_IN = 200


class Row(NamedTuple):
    cn0_dbhz: float
    snr: float
    mean: float
    below_on: float


# The specification's table as this script prints it with its defaults: weakest signal, coherent SNR of the float
# model's pli mean, that mean, and the chain's share at or below lock-on
D, P = COMPONENT_DATA, COMPONENT_PILOT
TABLE = {
    1: {D: Row(45.25, 20.37, 0.0201, 0.9931), P: Row(45.25, 20.26, 0.0201, 0.9928)},
    2: {D: Row(42.25, 19.78, 0.0204, 0.9912), P: Row(42.25, 19.83, 0.0203, 0.9913)},
    4: {D: Row(39.75, 20.47, 0.0200, 0.9934), P: Row(39.75, 20.40, 0.0201, 0.9932)},
    5: {D: Row(39.00, 20.54, 0.0200, 0.9936), P: Row(39.00, 20.49, 0.0200, 0.9935)},
    10: {D: Row(36.50, 20.77, 0.0199, 0.9942), P: Row(36.50, 20.45, 0.0200, 0.9934)},
    20: {D: Row(34.50, 21.00, 0.0198, 0.9948), P: Row(34.75, 22.38, 0.0191, 0.9971)},
}


def loop_config(component, integration_ms, bandwidth):
    """Third-order PLL of the given bandwidth with a 10 Hz FLL and a 1 Hz DLL, as the top-level tests set them."""
    t = integration_ms * 1e-3
    w = bandwidth / 0.7845
    v = 10.0 / 0.53
    wc = 1.0 / 0.53
    return LoopConfig(order=3, component=component, int_code=LENGTHS.index(integration_ms),
                      bit_code=5 if component == COMPONENT_DATA else 0,
                      pll_k1=gain_register(2.4 * w * U), pll_k2=gain_register(1.1 * w * w * t * U),
                      pll_k3=gain_register(min(w ** 3 * t * t * U * 2 ** 16, 65535.0)),
                      fll_k1=gain_register(1.414 * v * U), fll_k2=gain_register(min(v * v * t * U * 2 ** 16, 65535.0)),
                      dll_k1=gain_register(1.414 * wc * 0.375 * U * 2),
                      dll_k2=gain_register(wc * wc * t * 0.375 * U * 2),
                      aid=gain_register(2 ** 8 / 1540))


def closed_loop(component, integration_ms, bandwidth, cn0_dbhz, integrations, seed):
    """pli after every complete integration, and the slip count at the end."""
    config = loop_config(component, integration_ms, bandwidth)
    loop = LoopProcessor(1)
    loop.banks[0] = [config, replace(config)]
    pilot = component == COMPONENT_PILOT
    signal = Signal(cn0_dbhz=cn0_dbhz, doppler=1000.0, seed=seed,
                    components={0: Component(0.0 if pilot else 1.0, 20), 1: Component(1.0 if pilot else 0.0, 0)})
    tracker = Tracker(signal, 0, start_sample=4000)
    loop.init(0, *tracker.start_words())
    values = []
    for _ in range(integrations * integration_ms + 2):
        if tracker.step(0, component, lambda events: [loop.event(event) for event in events])[0].update:
            values.append(loop.states[0].pli / 65536)
    return np.array(values), loop.states[0].slips


def snr_for_mean(mean, costas):
    """Coherent SNR whose indicator has the given mean, for the chain of a row."""
    low, high = 2.0, 60.0
    for _ in range(30):
        middle = math.sqrt(low * high)
        pmf = error_pmf(middle, costas)
        if ((np.arange(len(pmf)) + 0.5) * STEP) @ pmf > mean:
            low = middle
        else:
            high = middle
    return math.sqrt(low * high)


@dataclass
class Figures:
    cn0_dbhz: float
    mean: float
    deviation: float
    snr: float
    slips: int
    chain_deviation: float
    below_on: float
    loss: float
    float_below_on: float

    @property
    def passes(self):
        return (min(self.below_on, self.float_below_on) >= LOCK_ON_SHARE and self.loss <= LOSS_LIMIT
                and self.slips == 0)


def figures(component, integration_ms, bandwidth, cn0_dbhz, integrations=4000, seeds=(1, 2)):
    """Float-model indicator of one row at one signal over runs of the given seeds, and the chain's lock-on share
    and false-loss rate at the reset levels, taken at the coherent SNR that gives the float model's mean."""
    reset = LoopConfig()
    runs = [closed_loop(component, integration_ms, bandwidth, cn0_dbhz, integrations, seed) for seed in seeds]
    values = np.concatenate([run[0][PULL_IN:] for run in runs])
    slips = sum(run[1] for run in runs)
    costas = component == COMPONENT_DATA
    snr = snr_for_mean(float(values.mean()), costas)
    _, chain_deviation, below_on, loss = summary(snr, costas, reset.lock_shift, reset.lock_on / 65536,
                                                 reset.lock_off / 65536)
    return Figures(cn0_dbhz, float(values.mean()), float(values.std()), snr, slips, chain_deviation, below_on, loss,
                   float(np.mean(values <= reset.lock_on / 65536)))


def weakest(component, integration_ms, bandwidth, step, integrations, seeds, report):
    """Walks from 45 dB-Hz less 10 log10(T) in steps of the given size to the weakest signal that passes, and
    tries half a step below it."""
    cn0 = round(2 * (45.0 - 10 * math.log10(integration_ms))) / 2
    seen = {}

    def at(value):
        if value not in seen:
            seen[value] = figures(component, integration_ms, bandwidth, value, integrations, seeds)
            report(integration_ms, component, seen[value])
        return seen[value]

    if at(cn0).passes:
        while at(cn0 - step).passes:
            cn0 -= step
    else:
        while not at(cn0 + step).passes:
            cn0 += step
        cn0 += step
    return at(cn0 - step / 2) if at(cn0 - step / 2).passes else at(cn0)


def line(integration_ms, component, result):
    name = "data" if component == COMPONENT_DATA else "pilot"
    hours = integration_ms * 1e-3 / result.loss / 3600 if result.loss > 0 else math.inf
    return (f"{integration_ms:<3} {name:<6} {result.cn0_dbhz:<6.2f} {result.mean:.4f} {result.deviation:.4f}  "
            f"{result.snr:5.2f}  {result.chain_deviation:.4f}  {result.below_on:.4f} {result.float_below_on:.4f}  "
            f"{result.loss:.1e} {hours:9.3g} h  slips {result.slips}  {'pass' if result.passes else 'fail'}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--integrations", type=int, default=4000)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2])
    parser.add_argument("--step", type=float, default=0.5, help="dB, tried in half steps at the end")
    parser.add_argument("--component", choices=("data", "pilot", "both"), default="both")
    parser.add_argument("--lengths", type=int, nargs="*", default=list(LENGTHS))
    args = parser.parse_args()
    components = {"data": (COMPONENT_DATA,), "pilot": (COMPONENT_PILOT,),
                  "both": (COMPONENT_DATA, COMPONENT_PILOT)}[args.component]
    print(f"criterion: lock-on share at least {LOCK_ON_SHARE} in the chain and in the float model, false-loss rate "
          f"at most {LOSS_LIMIT:.1e} per integration, no slip")
    print("ms  comp   dB-Hz  pli mean/dev   SNR    chain   on chain/float  loss     between")

    def report(integration_ms, component, result):
        print("  " + line(integration_ms, component, result), flush=True)

    for integration_ms, bandwidth in ROWS:
        if integration_ms not in args.lengths:
            continue
        for component in components:
            result = weakest(component, integration_ms, bandwidth, args.step, args.integrations, args.seeds,
                             report)
            print(line(integration_ms, component, result), flush=True)


if __name__ == "__main__":
    main()
