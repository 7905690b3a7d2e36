#!/usr/bin/env python3
"""C/N0 estimates of one signal in one-bit and in two-bit mode, through the engine arithmetic and the loop model,
each against the float model's figure for its width, and the replay of every channel for the testbench.

At each signal level the same satellite and noise feed one channel as one-bit samples and another as two-bit
samples, each in its own closed loop. When the testbench finds every output of the loop processor equal to the
model's, the estimates below are those the hardware makes on these sums. With --long-integration the script runs
the 20 ms case alone.
"""

import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_accuracy"))

from engine_loop import BLOCK, START_ERRORS, Channel, loop_config, make_satellite  # noqa: E402
from lfg_model.floatloop import expected_cn0_dbhz  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
# Signal level (dB-Hz), Doppler (Hz), integration (ms) and epochs measured of each pair of channels. At a low
# Doppler the carrier phase moves little within an integration, so any ripple of the wipe's gain with the
# carrier phase changes the prompt's amplitude from one integration to the next, and the moments count that as
# noise. The pair at 1 kHz shows the same level without it, and 20 ms at 2 Hz is a static station's case.
CASES = ((45.0, 20.0, 1, 2000), (55.0, 20.0, 1, 2000), (55.0, 1000.0, 1, 2000))
LONG_CASES = ((55.0, 2.0, 20, 8000),)
PULL_IN_EPOCHS = 500
LONG_PULL_IN_EPOCHS = 1000
# A C/N0 window holds 2^4 integrations
WINDOW = 16
# Requirement: each width's estimate within 0.5 dB of the float model's figure for that width
LIMIT_DB = 0.5


def case_config(periods):
    """The bench's 10 Hz third-order loop at 1 ms, and a 5 Hz second-order loop for longer integrations."""
    if periods == 1:
        return None
    return loop_config(order=2, bandwidth=5.0, periods=periods)


def main():
    cases = LONG_CASES if "--long-integration" in sys.argv[1:] else CASES
    stream = LoopStream()
    results = []
    figures = {}
    runs = [(case, width) for case in cases for width in (1, 2)]
    for chan, ((level, doppler, periods, epochs), width) in enumerate(runs):
        satellite = make_satellite(SEED, doppler)
        satellite["cn0"] = level
        pull_in = PULL_IN_EPOCHS if periods == 1 else LONG_PULL_IN_EPOCHS
        channel = Channel(satellite, SEED, 4 * BLOCK, START_ERRORS, two_bit=width == 2, stream=stream, chan=chan,
                          config=case_config(periods))
        channel.run(pull_in + epochs)
        estimates = np.array([cn0 / 256 for epoch, cn0 in channel.estimates if epoch >= pull_in])
        expected = expected_cn0_dbhz(level, width)
        mean = float(np.mean(estimates)) if len(estimates) else float("nan")
        error = mean - expected
        # Four in five of the windows that fit must give an estimate
        minimum = epochs * 4 // (5 * WINDOW * periods)
        ok = len(estimates) >= minimum and abs(error) <= LIMIT_DB
        figures[level, doppler, periods, width] = mean
        name = f"C/N0 {level:.0f} dB-Hz {doppler:.0f} Hz {periods} ms {width}-bit"
        results.append((ok, f"{name}: mean of {len(estimates)} estimates {mean:.2f} dB-Hz (deviation "
                            f"{float(np.std(estimates)):.2f} dB), float model {expected:.2f} dB-Hz, difference "
                            f"{error:+.2f} dB against {LIMIT_DB} dB, {epochs} epochs after {pull_in}, "
                            f"seed {SEED}"))
        slips = stream.model.states[chan].slips
        results.append((slips == 0, f"{name}: {slips} slips"))
    for level, doppler, periods, _ in cases:
        results.append((True, f"C/N0 {level:.0f} dB-Hz {doppler:.0f} Hz {periods} ms, two-bit less one-bit: "
                              f"{figures[level, doppler, periods, 2] - figures[level, doppler, periods, 1]:+.2f} "
                              f"dB, float model {expected_cn0_dbhz(level, 2) - expected_cn0_dbhz(level, 1):+.2f} "
                              "dB"))
    results.insert(0, (True, f"model stream: {stream.events} events, {len(stream.updates)} updates"))
    stream.save(Path.cwd(), results)
    for ok, text in results:
        print(f"loop_cn0_width: {text}: {'PASS' if ok else 'FAIL'}")


if __name__ == "__main__":
    main()
