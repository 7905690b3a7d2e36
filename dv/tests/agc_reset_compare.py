#!/usr/bin/env python3
"""After each core reset, GAIN_TICK_LO of each band must hold the tick at which the port took the resent word."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from gain_compare import PAGE_BASE, PAGE_STRIDE, GAIN_TICK_LO, RESEND_ENTRY, read_expect, read_log  # noqa: E402


def main():
    expected = read_expect("gain_expect.txt")
    seen, _ = read_log("gain_log.txt")
    reads = {}
    for line in Path("reads.txt").read_text().splitlines():
        address, value, _ = line.split()
        band, offset = divmod(int(address, 16) - PAGE_BASE, PAGE_STRIDE)
        if offset == GAIN_TICK_LO:
            reads.setdefault(band, []).append(int(value, 16))
    failures = 0
    for band in (0, 1):
        want = [entry for entry in expected if entry[0] == band]
        got = [entry for entry in seen if entry[0] == band]
        ticks = [got[index][2] for index, entry in enumerate(want) if entry[1] == RESEND_ENTRY and index < len(got)]
        if ticks != reads.get(band, []):
            print(f"band {band}: port took the resent word at ticks {ticks}, GAIN_TICK_LO read {reads.get(band)}")
            failures += 1
        else:
            print(f"band {band}: resent words at ticks {ticks}, as GAIN_TICK_LO read")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
