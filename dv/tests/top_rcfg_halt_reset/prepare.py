#!/usr/bin/env python3
"""A sample reset halts a channel with a commit pending and one with a guard window open."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from halt_scenario import build  # noqa: E402


def halt(script, block):
    script.add("P", 20)


if __name__ == "__main__":
    build("reset", halt, 14, sample_reset=True)
