#!/usr/bin/env python3
"""Settling of the gain loop model after input level steps, on the generator's samples at the default settings."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "gen"))

import lfg_samples  # noqa: E402
from lfg_model.gain import (GAIN_CFG_RESET, MODE_AUTO, GainConfig, GainLoop, interval_fractions,  # noqa: E402
                            run_closed_loop, settling)

SAMPLE_RATE = 40.92e6
LIMIT_MS = 10.0
BAND_POINTS = 2.0


def step_run(seed, step_db, step_ms, total_ms):
    """Both bands of one scenario with a level step on a block boundary, each run through its own loop."""
    step = int(step_ms * 1e-3 * SAMPLE_RATE) // 512 * 512
    samples = int(total_ms * 1e-3 * SAMPLE_RATE) // 512 * 512
    satellites, ram = lfg_samples.default_scenario(np.random.default_rng(seed))
    _, levels = lfg_samples.generate_streams(satellites, ram, samples, seed, [(step, step_db, None)])
    config = GainConfig.from_registers(GAIN_CFG_RESET | MODE_AUTO)
    results = []
    for band, (values_i, values_q) in enumerate(levels):
        run = run_closed_loop(values_i, values_q, GainLoop(config))
        fractions = interval_fractions(run, step)
        settled = settling(fractions, step, config.target / 65536, BAND_POINTS / 100)
        results.append((band, run, fractions, settled))
    return results, config


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--step-ms", type=float, default=5.0)
    parser.add_argument("--ms", type=float, default=30.0)
    args = parser.parse_args(argv)

    worst = 0.0
    failed = False
    for step_db in (6.0, -6.0):
        for seed in args.seeds:
            results, config = step_run(seed, step_db, args.step_ms, args.ms)
            for band, run, fractions, settled in results:
                target = config.target / 65536
                final = fractions[-1][1]
                if settled is None:
                    failed = True
                    print(f"step {step_db:+.0f} dB seed {seed} band {band}: not settled, final fraction {final:.4f}")
                    continue
                settled_ms = settled / SAMPLE_RATE * 1e3
                worst = max(worst, settled_ms)
                failed |= settled_ms > LIMIT_MS or abs(final - target) > BAND_POINTS / 100
                words = sorted({window.word for window in run.windows[-20:]})
                print(f"step {step_db:+.0f} dB seed {seed} band {band}: settled {settled_ms:.2f} ms "
                      f"(interval start), final fraction {100 * final:.2f}% against {100 * target:.2f}%, "
                      f"last words {words}")
    print(f"agc settling: worst {worst:.2f} ms against {LIMIT_MS:.0f} ms, {'FAIL' if failed else 'pass'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
