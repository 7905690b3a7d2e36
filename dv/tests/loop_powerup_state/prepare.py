#!/usr/bin/env python3
"""Writes the power-up replay: channels started one at a time from RAM contents that no reset clears."""

import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "tests" / "loop_model_exact"))

from lfg_model.loop import COMPONENT_DATA, COMPONENT_PILOT, LoopConfig  # noqa: E402
from lfg_model.loopfiles import LoopStream  # noqa: E402
from prepare import Channel, Synthetic, random_words  # noqa: E402

SEED = int(os.environ.get("LFG_SEED", "1"))

# The cycles after each start in which the channel's own entry was the last state read
IDLE_AFTER_START = 300


def main():
    rng = np.random.default_rng(6000 + SEED)
    stream = LoopStream()

    # Channel 0 first, because an empty pipeline slot reads channel 0's valid flag
    setups = (
        (0, dict(component=COMPONENT_PILOT, int_code=0)),
        (7, dict(component=COMPONENT_DATA, int_code=0)),
        (40, dict(component=COMPONENT_PILOT, int_code=2)),
        (95, dict(component=COMPONENT_DATA, int_code=1)),
    )
    channels = []
    for chan, fields in setups:
        config = LoopConfig(order=2, bit_code=5, pll_k1=(40000, 12), pll_k2=(30000, 18), fll_k1=(20000, 14),
                            dll_k1=(30000, 16), cn0_window=2, cn0_shift=2, **fields)
        stream.configure(chan, config)
    for chan, _ in setups:
        channel = Channel(stream, chan, rng, Synthetic(rng, amplitude=3000, noise=450, walk=0.002),
                          period=int(rng.integers(0, 1 << 32)))
        channel.start(*random_words(rng))
        stream.idle(IDLE_AFTER_START)
        channels.append(channel)

    updates = {channel.chan: 0 for channel in channels}
    latches = {channel.chan: 0 for channel in channels}
    for index in range(240):
        channel = channels[index % len(channels)]
        shape = "dump..latch" if index % 3 == 0 else "dump"
        outcomes = channel.burst(index % 2, shape)
        updates[channel.chan] += sum(1 for outcome in outcomes if getattr(outcome, "update", None))
        latches[channel.chan] += 1 if shape == "dump..latch" else 0

    results = [(True, f"model stream: {stream.events} events, {len(stream.updates)} updates")]
    for channel in channels:
        results.append((updates[channel.chan] > 0 and latches[channel.chan] > 0,
                        f"channel {channel.chan}: {updates[channel.chan]} complete integrations, "
                        f"{latches[channel.chan]} latch records"))
    stream.save(Path.cwd(), results)
    print(f"loop_powerup_state: {stream.events} events, {len(stream.updates)} updates")


if __name__ == "__main__":
    main()
