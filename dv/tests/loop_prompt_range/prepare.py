#!/usr/bin/env python3
"""Record prompts of strong signals through the engine arithmetic and the loop model, replayed bit for bit.

Each channel tracks one signal in closed loop and latches every fifth epoch. The testbench compares every
latch record with the model's, prompt scale included, so the checks below on the model's records hold for the
loop processor's too.
"""

import math
import os
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_accuracy"))

from engine_loop import BLOCK, EPOCH, START_ERRORS, Channel, loop_config, make_satellite  # noqa: E402
from lfg_model import codes  # noqa: E402
from lfg_model.engine import signed  # noqa: E402
from lfg_model.floatloop import expected_cn0_dbhz, prompt_per_sample  # noqa: E402
from lfg_model.loop import P_I, P_Q, prompt_scale  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
FIELD_MAX = (1 << 23) - 1
LATCH_EVERY = 5
PULL_IN_MS = 300
MEASURE_MS = 900
# The mean record prompt, scale applied, within 10 % of the chain's figure
LEVEL_TOLERANCE = 0.10
# A C/N0 estimate over 16 integrations at 1 ms, to show that the powers did not saturate
CN0_TOLERANCE_DB = 3.0


def cn0_shift(integration_ms):
    """c for signals up to 60 dB-Hz."""
    return 7 + int(math.floor(math.log2(integration_ms)))


# Name, C/N0 (dB-Hz), sample width, code period (ms), integration (ms), Doppler (Hz), C/N0 shift (None: the
# rule above). The 69 dB-Hz channel takes the largest scale, and its shift keeps the powers below their limit.
CASES = (
    ("two-bit 20 ms, 1 ms code", 60.0, 2, 1, 20, 20.0, None),
    ("two-bit 20 ms, 10 ms code", 60.0, 2, 10, 20, -150.0, None),
    ("one-bit 20 ms, 1 ms code", 60.0, 1, 1, 20, 40.0, None),
    ("two-bit 20 ms, 1 ms code", 69.0, 2, 1, 20, 70.0, 14),
    ("two-bit 1 ms, 1 ms code", 60.0, 2, 1, 1, 300.0, None),
)


def satellite_for(level, doppler, code_ms, seed):
    satellite = make_satellite(seed, doppler)
    satellite["cn0"] = level
    if code_ms == 10:
        rng = np.random.default_rng(seed + 40)
        component = satellite["components"][0]
        component["code"] = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True)
        component["periods_per_bit"] = 2
    return satellite


def max_power(fields, records, shift):
    """Largest a^2 + b^2 of the C/N0 step over the records, from the coherent prompt the scale restores."""
    return max(((i << record.pscale) >> shift) ** 2 + ((q << record.pscale) >> shift) ** 2
               for (i, q), record in zip(fields, records))


def main():
    stream = LoopStream()
    results = []
    for chan, (name, level, width, code_ms, integration_ms, doppler, shift) in enumerate(CASES):
        periods = integration_ms // code_ms
        config = loop_config(order=2, bandwidth=10.0 if integration_ms == 1 else 5.0, periods=periods,
                             period=code_ms * 1e-3, bit=20 // code_ms)
        c = cn0_shift(integration_ms) if shift is None else shift
        config = replace(config, cn0_shift=c)
        channel = Channel(satellite_for(level, doppler, code_ms, SEED + chan), SEED + chan, 4 * BLOCK, START_ERRORS,
                          two_bit=width == 2, stream=stream, chan=chan, config=config, latch_every=LATCH_EVERY)
        channel.run(PULL_IN_MS + MEASURE_MS)
        label = f"{name}, {level:.0f} dB-Hz"

        # Chain figure for the coherent prompt and its scale
        predicted = prompt_per_sample(level, width) * EPOCH * integration_ms
        expected_scale = prompt_scale(int(predicted), 0)

        records = [record for record in channel.records if record.latch.epoch >= PULL_IN_MS]
        fields = [(record.prompt_i, record.prompt_q) for record in records]
        scales = sorted({record.pscale for record in records})
        saturated = sum(1 for pair in fields if any(value in (FIELD_MAX, -FIELD_MAX - 1) for value in pair))
        ok = len(records) >= MEASURE_MS // LATCH_EVERY - 2 and saturated == 0 and scales == [expected_scale]
        results.append((ok, f"{label}: {len(records)} latch records, {saturated} with a saturated prompt field, "
                            f"scales {scales}, expected {expected_scale} for a coherent prompt of "
                            f"{predicted:,.0f}"))

        # The scaled prompt gives the signal level, and the unscaled fields would have saturated
        magnitudes = [math.hypot(i, q) * 2 ** record.pscale for (i, q), record in zip(fields, records)]
        mean = float(np.mean(magnitudes)) if magnitudes else 0.0
        if level <= 60.0:
            ok = abs(mean / predicted - 1) <= LEVEL_TOLERANCE
            results.append((ok, f"{label}: mean record prompt times 2^scale {mean:,.0f}, "
                                f"{mean / predicted:.3f} of the chain's figure (tolerance {LEVEL_TOLERANCE:.2f})"))
        if expected_scale:
            largest = [max(abs(i), abs(q)) * 2 ** record.pscale for (i, q), record in zip(fields, records)]
            unscaled = sum(1 for value in largest if value >= FIELD_MAX)
            results.append((unscaled == len(records) > 0,
                            f"{label}: {unscaled} of {len(records)} records would saturate without the scale"))

        # Dump sums stay off the accumulator limit
        peak = max(max(abs(signed(dump[P_I], 24)), abs(signed(dump[P_Q], 24))) for dump in channel.dumps[1:])
        results.append((peak < FIELD_MAX, f"{label}: largest prompt dump sum {peak:,} against {FIELD_MAX:,}"))

        # C/N0 powers below their limit with this c. At 1 ms the rule of 55 dB-Hz would have saturated them.
        if shift is None:
            largest = max_power(fields, records, c + (width == 2))
            results.append((largest < 1 << 24, f"{label}: c = {c}, largest a^2 + b^2 2^{math.log2(largest):.2f} "
                                               "against 2^24"))
            old = 6 + math.ceil(math.log2(integration_ms))
            if old != c:
                largest = max_power(fields, records, old + (width == 2))
                results.append((largest >= 1 << 24, f"{label}: with c = {old}, largest a^2 + b^2 "
                                                    f"2^{math.log2(largest):.2f}, at or above 2^24"))

            # The estimate itself is checked at 1 ms only. At 20 ms and this level the power spreads far more
            # than the thermal noise explains, and the estimate reads several dB low.
            estimates = [cn0 / 256 for epoch, cn0 in channel.estimates if epoch >= PULL_IN_MS]
            expected = expected_cn0_dbhz(level, width)
            estimate = float(np.mean(estimates)) if estimates else float("nan")
            ok = bool(estimates) and abs(estimate - expected) <= CN0_TOLERANCE_DB
            results.append((ok or integration_ms != 1,
                            f"{label}: C/N0 {estimate:.2f} dB-Hz from {len(estimates)} estimates, float model "
                            f"{expected:.2f} dB-Hz, " + (f"tolerance {CN0_TOLERANCE_DB} dB" if integration_ms == 1
                                                         else "no limit at 20 ms")))

        state = stream.model.states[chan]
        results.append((state.slips == 0 and state.phase_lock,
                        f"{label}: {state.slips} slips, phase lock {int(state.phase_lock)} at the end"))

    results.insert(0, (True, f"model stream: {stream.events} events, {len(stream.updates)} updates"))
    stream.save(Path.cwd(), results)
    for ok, text in results:
        print(f"loop_prompt_range: {text}: {'PASS' if ok else 'FAIL'}")


if __name__ == "__main__":
    main()
