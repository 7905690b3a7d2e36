#!/usr/bin/env python3
"""C/N0 estimates of one signal in one-bit and in two-bit mode, through the engine arithmetic and the loop model,
each against the float model's figure for its width, and the replay of every channel for the testbench.

At each signal level the same satellite and noise feed one channel as one-bit samples and another as two-bit
samples, each in its own closed loop. When the testbench finds every output of the loop processor equal to the
model's, the estimates below are those the hardware makes on these sums.
"""

import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_accuracy"))

from engine_loop import BLOCK, START_ERRORS, Channel, make_satellite  # noqa: E402
from lfg_model.floatloop import expected_cn0_dbhz  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
# Signal level (dB-Hz) and Doppler (Hz) of each pair of channels. At a low Doppler the carrier phase moves
# little within a period, so the wipe table's phase steps change the prompt's amplitude from one integration
# to the next, and the moments count that as noise; the pair at 1 kHz shows the same level without it.
CASES = ((45.0, 20.0), (55.0, 20.0), (55.0, 1000.0))
PULL_IN_EPOCHS = 500
EPOCHS = 2000
# Requirement: each width's estimate within 0.5 dB of the float model's figure for that width
LIMIT_DB = 0.5


def main():
    stream = LoopStream()
    results = []
    figures = {}
    runs = [(level, doppler, width) for level, doppler in CASES for width in (1, 2)]
    for chan, (level, doppler, width) in enumerate(runs):
        satellite = make_satellite(SEED, doppler)
        satellite["cn0"] = level
        channel = Channel(satellite, SEED, 4 * BLOCK, START_ERRORS, two_bit=width == 2, stream=stream, chan=chan)
        channel.run(PULL_IN_EPOCHS + EPOCHS)
        estimates = np.array([cn0 / 256 for epoch, cn0 in channel.estimates if epoch >= PULL_IN_EPOCHS])
        expected = expected_cn0_dbhz(level, width)
        mean = float(np.mean(estimates)) if len(estimates) else float("nan")
        error = mean - expected
        ok = len(estimates) >= 100 and abs(error) <= LIMIT_DB
        figures[level, doppler, width] = mean
        name = f"C/N0 {level:.0f} dB-Hz {doppler:.0f} Hz {width}-bit"
        results.append((ok, f"{name}: mean of {len(estimates)} estimates {mean:.2f} dB-Hz (deviation "
                            f"{float(np.std(estimates)):.2f} dB), float model {expected:.2f} dB-Hz, difference "
                            f"{error:+.2f} dB against {LIMIT_DB} dB, {EPOCHS} epochs after "
                            f"{PULL_IN_EPOCHS}, seed {SEED}"))
        slips = stream.model.states[chan].slips
        results.append((slips == 0, f"{name}: {slips} slips"))
    for level, doppler in CASES:
        results.append((True, f"C/N0 {level:.0f} dB-Hz {doppler:.0f} Hz, two-bit less one-bit: "
                              f"{figures[level, doppler, 2] - figures[level, doppler, 1]:+.2f} dB, float model "
                              f"{expected_cn0_dbhz(level, 2) - expected_cn0_dbhz(level, 1):+.2f} dB"))
    results.insert(0, (True, f"model stream: {stream.events} events, {len(stream.updates)} updates"))
    stream.save(Path.cwd(), results)
    for ok, text in results:
        print(f"loop_cn0_width: {text}: {'PASS' if ok else 'FAIL'}")


if __name__ == "__main__":
    main()
