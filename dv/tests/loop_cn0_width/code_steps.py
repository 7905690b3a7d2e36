#!/usr/bin/env python3
"""Prompt amplitude against the sample grid in the 20 ms C/N0 case, through the engine arithmetic and loop model.

The test signal has 40 samples per chip and sharp chip edges, so the prompt correlation of the sampled code
changes in steps each time the local code edge passes a sample instant. At 2 Hz of Doppler the code moves
against the samples by one sample in about 19 s, so the step the DLL sits at stays put for the whole run."""

import argparse
import math
import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "gen"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_accuracy"))

import lfg_samples  # noqa: E402
from engine_loop import BLOCK, START_ERRORS, Channel, dump_offset, loop_config, make_satellite  # noqa: E402

SAMPLES_PER_CHIP = 40
WINDOW = 16


class TracedChannel(Channel):
    """A channel that keeps each period's prompt and its code error in samples at the dump."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.periods = []

    def span(self):
        offset = dump_offset(self.code, self.code_fw, (self.period + 1) * self.length, self.code - self.code_fw)
        tick = self.tick + offset
        start = lfg_samples.nco_start(self.satellite, 0, tick)
        truth = ((start["period"] * self.length + start["chip"]) << 32) + start["code_frac"]
        error = (self.code + offset * self.code_fw - truth) / 2 ** 32 * SAMPLES_PER_CHIP
        position = (truth / 2 ** 32 * SAMPLES_PER_CHIP) % 1
        super().span()
        self.periods.append((position + error, error))


def signed24(value):
    return value - (1 << 24) if value >> 23 else value


def moments_db(powers):
    values = []
    for first in range(0, len(powers) - WINDOW + 1, WINDOW):
        window = powers[first:first + WINDOW]
        m2 = np.mean(window)
        m4 = np.mean(window * window)
        signal = math.sqrt(2 * m2 * m2 - m4)
        values.append(10 * math.log10(signal / (m2 - signal)))
    return np.array(values)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--two-bit", action="store_true")
    parser.add_argument("--epochs", type=int, default=3000)
    parser.add_argument("--skip", type=int, default=50, help="integrations left out at the start")
    args = parser.parse_args()
    satellite = make_satellite(1, 2.0)
    satellite["cn0"] = 55.0
    channel = TracedChannel(satellite, 1, 4 * BLOCK, START_ERRORS, two_bit=args.two_bit,
                            config=loop_config(order=2, bandwidth=5.0, periods=20))
    sums = []
    dump = channel.loop.dump

    def traced_dump(event):
        outcome = dump(event)
        sums.append((signed24(event.sums[4]), signed24(event.sums[5]), outcome.complete))
        return outcome

    channel.loop.dump = traced_dump
    channel.run(args.epochs)

    # Integrations from the periods
    amplitude, edge, errors = [], [], []
    total_i = total_q = 0
    positions = []
    for (i, q, complete), (position, error) in zip(sums, channel.periods):
        total_i += i
        total_q += q
        positions.append((position, error))
        if complete:
            amplitude.append(math.hypot(total_i, total_q))
            edge.append(np.mean([p for p, _ in positions]))
            errors.append(np.mean([e for _, e in positions]))
            total_i = total_q = 0
            positions = []
    amplitude = np.array(amplitude[args.skip:])
    edge = np.array(edge[args.skip:])
    errors = np.array(errors[args.skip:])

    # The local edge of a chip sits past the next sample instant or not
    past = edge >= 1.0
    level = amplitude[~past].mean()
    step = (level - amplitude[past].mean()) / level if past.any() else 0.0
    powers = amplitude ** 2
    levelled = np.where(past, (amplitude / (1 - step)) ** 2, powers)
    estimate = moments_db(powers)
    without = moments_db(levelled)
    width = 2 if args.two_bit else 1
    print(f"{width}-bit, {len(amplitude)} integrations of 20 ms: code error {errors.mean():+.3f} samples "
          f"(deviation {errors.std():.3f}), local edge past the next sample in {past.mean() * 100:.0f}% of them")
    print(f"prompt amplitude step {step * 100:.2f}%, relative deviation {amplitude[~past].std() / level * 100:.2f}% "
          f"on one side of the step and {amplitude.std() / amplitude.mean() * 100:.2f}% over all")
    print(f"moments estimate over {len(estimate)} windows: {estimate.mean():.2f} dB per integration, "
          f"{without.mean():.2f} dB with the step levelled ({without.mean() - estimate.mean():+.2f} dB)")


if __name__ == "__main__":
    main()
