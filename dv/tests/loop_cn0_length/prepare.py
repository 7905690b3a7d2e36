#!/usr/bin/env python3
"""Commits from 1 to 20 ms, from 20 to 1 ms and from 4 to 5 ms on a steady 45 dB-Hz signal in closed loop around
the loop model, with a latch on every dump, and the replay of both channels for the testbench."""

import math
import os
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_accuracy"))

from lfg_model.floatloop import Signal, expected_cn0_dbhz  # noqa: E402
from lfg_model.loop import LOCK_SIGNAL, P_I, P_Q  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402
from prepare import Scenario, loop_config  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))
CN0 = 45.0
WINDOW = 16
BIT = 20
# Requirement: the first estimate after a length change within 0.5 dB of the float model
LIMIT_DB = 0.5
# One estimate over 16 integrations deviates by 1.6 to 2.1 dB from the signal's C/N0 in these runs, so against
# the float model's figure we allow three deviations. A window that mixes both lengths reads far lower.
FIGURE_LIMIT_DB = 6.0


@dataclass
class Mark:
    period: int
    bank: int
    partial: bool
    sums: tuple
    cn0: int
    lock: int


class LengthCase(Scenario):
    """A Scenario that keeps each dump's sums and the record latched on it."""

    def __init__(self, *args, **kwargs):
        self.marks = []
        super().__init__(*args, **kwargs)

    def submit(self, events):
        outcomes = super().submit(events)
        dump = events[0]
        record = outcomes[1]
        self.marks.append(Mark(dump.period, dump.bank, dump.partial,
                               tuple((value ^ 0x80_0000) - 0x80_0000 for value in dump.sums), record.cn0,
                               record.lock))
        return outcomes


def config(periods):
    return loop_config(order=2, bandwidth=10.0 if periods == 1 else 5.0, periods=periods)


def integrations(marks, length):
    """Prompt I and Q of every complete integration of the given length in the marks, by its last period."""
    prompts = {}
    for index in range(length - 1, len(marks)):
        last = marks[index]
        span = marks[index - length + 1:index + 1]
        if (last.period + 1) % length == 0 and not any(mark.partial for mark in span):
            prompts[last.period] = (sum(mark.sums[P_I] for mark in span), sum(mark.sums[P_Q] for mark in span))
    return prompts


def float_estimate(prompts, length, shifts=None):
    """C/N0 in dB-Hz of the moments formula in floating point on the powers of the given prompts, each taken
    with its own C/N0 shift if shifts are given; None where the formula finds no signal or no noise."""
    shifts = shifts or [0] * len(prompts)
    powers = np.array([(float(i) ** 2 + float(q) ** 2) / 4.0 ** shift for (i, q), shift in zip(prompts, shifts)])
    m2 = float(np.mean(powers))
    m4 = float(np.mean(powers ** 2))
    if 2 * m2 * m2 - m4 <= 0:
        return None
    signal = math.sqrt(2 * m2 * m2 - m4)
    if signal >= m2:
        return None
    return 10 * math.log10(signal / (m2 - signal)) - 10 * math.log10(length * 1e-3)


def check_commit(case, switch, old, new, opened, last_period):
    """Checks of one commit that switches at the dump of period switch, from old to new periods. The old
    length's windows started after period opened."""
    name = f"{case.name}: {old} to {new} ms at period {switch}"
    marks = {mark.period: mark for mark in case.marks}
    held = marks[switch - 1]
    close = switch + WINDOW * new - 1
    results = [(held.lock & LOCK_SIGNAL != 0,
                f"{name}: signal present before the commit, C/N0 {held.cn0 / 256:.2f} dB-Hz")]

    # Estimate and flag held until the first window of the new length closes
    span = [marks[period] for period in range(switch, close)]
    changed = [mark.period for mark in span if (mark.cn0, mark.lock & LOCK_SIGNAL) != (held.cn0, LOCK_SIGNAL)]
    results.append((not changed, f"{name}: C/N0 and signal present held in the {len(span)} records up to period "
                                 f"{close - 1}" + (f", changed at {changed[:5]}" if changed else "")))
    after = [mark for mark in case.marks if switch <= mark.period <= last_period]
    cleared = [mark.period for mark in after if not mark.lock & LOCK_SIGNAL]
    results.append((not cleared, f"{name}: signal present in every record of periods {switch} to {last_period}"
                                 + (f", clear at {cleared[:5]}" if cleared else "")))

    # The first new estimate against the float model on the same prompts and against the float model's figure
    new_prompts = integrations([mark for mark in case.marks if mark.period >= switch], new)
    window = [new_prompts[period] for period in sorted(new_prompts) if period <= close]
    first = marks[close].cn0 / 256
    exact = float_estimate(window, new)
    figure = expected_cn0_dbhz(CN0, 1)
    results.append((len(window) == WINDOW and exact is not None and abs(first - exact) <= LIMIT_DB,
                    f"{name}: first new estimate at period {close} {first:.2f} dB-Hz, float moments formula on "
                    f"the same {len(window)} prompts {exact:.2f} dB-Hz, difference {first - exact:+.2f} dB "
                    f"against {LIMIT_DB} dB"))
    results.append((abs(first - figure) <= FIGURE_LIMIT_DB,
                    f"{name}: first new estimate {first:.2f} dB-Hz, float model figure {figure:.2f} dB-Hz for "
                    f"{CN0:.0f} dB-Hz on one-bit samples, difference {first - figure:+.2f} dB against "
                    f"{FIGURE_LIMIT_DB} dB"))

    # What a window that kept the old powers would have read, for the record
    old_prompts = integrations([mark for mark in case.marks if opened < mark.period < switch], old)
    kept = [old_prompts[period] for period in sorted(old_prompts)]
    kept = kept[len(kept) - len(kept) % WINDOW:]
    results.append((bool(kept), f"{name}: {len(kept)} integrations of {old} ms open in the window at the commit"))
    if kept:
        shifts = [config(old).cn0_shift] * len(kept) + [config(new).cn0_shift] * (WINDOW - len(kept))
        mixed = float_estimate(kept + window[:WINDOW - len(kept)], new, shifts)
        reading = "no signal, an estimate of 0" if mixed is None else f"{mixed:.2f} dB-Hz"
        results.append((True, f"{name}: a window mixing them with the first {WINDOW - len(kept)} integrations of "
                              f"{new} ms would read {reading} in floating point"))
    return results


def main():
    stream = LoopStream()
    one = LengthCase(stream, "channel 0", 0, Signal(cn0_dbhz=CN0, doppler=300.0, phase=0.2, seed=600 + SEED),
                     config(1), 800, [(300, config(20), "1 to 20 ms"), (700, config(1), "20 to 1 ms")],
                     latch_every=1, frequency_error=0.5, phase_error=0.02, code_error=0.02)
    four = LengthCase(stream, "channel 1", 1, Signal(cn0_dbhz=CN0, doppler=-500.0, phase=0.6, seed=700 + SEED),
                      config(4), 400, [(280, config(5), "4 to 5 ms")], latch_every=1, frequency_error=0.5,
                      phase_error=0.02, code_error=0.02)
    cases = [one, four]
    while not all(case.done() for case in cases):
        for case in cases:
            if not case.done():
                case.step()

    results = [(True, f"model stream: {stream.events} events, {len(stream.updates)} updates")]
    lengths = {one.name: (1, 20, 1), four.name: (4, 5)}
    for case in cases:
        switches = [mark.period for previous, mark in zip(case.marks, case.marks[1:]) if mark.bank != previous.bank]
        steps = lengths[case.name]
        results.append((len(switches) == len(steps) - 1 and not case.changes,
                        f"{case.name}: commits at periods {switches}, {len(case.changes)} not made"))
        ends = switches[1:] + [case.marks[-1].period + 1]
        starts = [case.marks[0].period] + switches
        for index, switch in enumerate(switches[:len(steps) - 1]):
            results += check_commit(case, switch, steps[index], steps[index + 1], starts[index], ends[index] - 1)
        first = next((mark.period for mark in case.marks if mark.lock & LOCK_SIGNAL), None)
        cleared = [mark.period for mark in case.marks if first is not None and mark.period > first
                   and not mark.lock & LOCK_SIGNAL]
        results.append((first is not None and not cleared,
                        f"{case.name}: signal present from period {first} to the last record "
                        f"{case.marks[-1].period}" + (f", clear at {cleared[:5]}" if cleared else "")))
        results.append((case.slips() == 0, f"{case.name}: {case.slips()} lock losses"))
    emptied = stream.model.hits["C/N0 window emptied by a length change"]
    results.append((emptied == 3, f"model coverage: C/N0 window emptied by a length change {emptied} times of 3"))
    stream.save(Path.cwd(), results)
    for ok, text in results:
        print(f"loop_cn0_length: {text}: {'PASS' if ok else 'FAIL'}")


if __name__ == "__main__":
    main()
