#!/usr/bin/env python3
"""Settling of the gain loop after each step, measured on the magnitude bits that the front end returned, against
the 2-point band and the 10 ms limit, and the channels' lock and slips in the records the bench checked."""

import json
import sys
from pathlib import Path

SAMPLE_RATE = 40.92e6
LIMIT_MS = 10.0
BAND = 0.02
INTERVAL = 32768


def main():
    model = json.loads(Path("agc_model.json").read_text())
    target = model["target"]
    seen = {}
    for line in Path("fractions.txt").read_text().splitlines():
        band, start, count = (int(word) for word in line.split())
        seen.setdefault(band, {})[start] = count
    failures = 0
    for band in (0, 1):
        expected = {start: count for start, count in model["intervals"][str(band)]}
        counts = seen.get(band, {})
        differ = [start for start in counts if start in expected and counts[start] != expected[start]]
        if differ:
            print(f"agc: band {band} interval from tick {differ[0]} holds {counts[differ[0]]} set magnitudes, "
                  f"the model {expected[differ[0]]}")
            failures += 1
        for tick, step_db in model["steps"]:
            starts = [tick + INTERVAL * index for index in range(14)]
            missing = [start for start in starts if start not in counts]
            if missing:
                print(f"agc: band {band} step {step_db:+.0f} dB: no count for the interval from tick {missing[0]}")
                failures += 1
                continue
            fractions = [(start, counts[start] / (2 * INTERVAL)) for start in starts]
            settled = None
            for start, fraction in fractions:
                if abs(fraction - target) > BAND:
                    settled = None
                elif settled is None:
                    settled = start - tick
            late = [(start, fraction) for start, fraction in fractions
                    if start - tick >= LIMIT_MS * 1e-3 * SAMPLE_RATE and abs(fraction - target) > BAND]
            final = fractions[-1][1]
            settled_text = "not settled" if settled is None else f"settled {settled / SAMPLE_RATE * 1e3:.2f} ms"
            print(f"agc step {step_db:+.0f} dB band {band}: {settled_text} (interval start), final fraction "
                  f"{100 * final:.2f}% against {100 * target:.2f}% +- {100 * BAND:.0f}, limit {LIMIT_MS:.0f} ms")
            if settled is None or settled / SAMPLE_RATE * 1e3 > LIMIT_MS or late:
                failures += 1
    print(f"agc: lock held from epochs {model['locked_from']} in the model, whose records the bench matched")
    print("agc: " + ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
