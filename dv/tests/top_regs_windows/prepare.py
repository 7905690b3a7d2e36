#!/usr/bin/env python3
"""Channel windows above the last built channel: every offset answers PSLVERR with a known PRDATA of zero.

Reads and writes go to every word of every window from the first channel past the build up to channel 127.
Afterwards each built channel's reset values are read back, so a write that aliased onto a real channel
shows up."""

import argparse
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]

WINDOWS = 0x10000
WINDOW_SIZE = 0x100
LAST_WINDOW = 127

# Reset values of a built channel: spacing, code length, loop configuration, lock thresholds
RESET_VALUES = ((0x14, 16384), (0x44, 1023), (0x80, 0x0502), (0xAC, 0x1000_0800))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", type=int, required=True, help="channels in the build")
    parser.add_argument("--out", type=Path, default=Path("."))
    args = parser.parse_args()

    lines = ["I", "M sweeping channel windows %d to %d" % (args.channels, LAST_WINDOW)]
    for chan in range(args.channels, LAST_WINDOW + 1):
        for offset in range(0, WINDOW_SIZE, 4):
            address = WINDOWS + WINDOW_SIZE * chan + offset
            value = (address * 0x9E37_79B1) & 0xFFFF_FFFF
            lines.append(f"X {address:x}")
            lines.append(f"E {address:x} {value:x}")
    for chan in range(args.channels):
        for offset, value in RESET_VALUES:
            lines.append(f"R {WINDOWS + WINDOW_SIZE * chan + offset:x} {value:x}")
    (args.out / "script.txt").write_text("\n".join(lines) + "\n")
    (args.out / "expect.txt").write_text("")
    subprocess.run([sys.executable, str(REPO / "dv" / "gen" / "lfg_samples.py"), "--ms", "2", "--out",
                    str(args.out)], check=True)
    print(f"script: {2 * 64 * (LAST_WINDOW + 1 - args.channels)} refused accesses, "
          f"{len(RESET_VALUES) * args.channels} reads of built channels")


if __name__ == "__main__":
    main()
