#!/usr/bin/env python3
"""Sample words lost under a held core clock halt a pending commit and an open guard window."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))

from halt_scenario import build  # noqa: E402


def halt(script, block):
    script.add("CH", 2000)


if __name__ == "__main__":
    build("lost words", halt, 200)
