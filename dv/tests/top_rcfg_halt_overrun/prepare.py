#!/usr/bin/env python3
"""An overrun under a slow core clock halts a pending commit and an open guard window."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from halt_scenario import build  # noqa: E402

SLOWDOWN = 100
SLOW_BLOCKS = 500


def halt(script, block):
    script.add("CK", SLOWDOWN)
    script.add("T", 512 * (block + SLOW_BLOCKS))
    script.add("CK", 0)


if __name__ == "__main__":
    build("overrun", halt, 600, far_target=True)
