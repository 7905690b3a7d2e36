#!/usr/bin/env python3
"""Compares the observable records of two runs channel by channel, leaving out the channels that changed."""

import argparse
import sys
from pathlib import Path

HEADER_TYPE = 0x8


def read_units(path):
    units = []
    lines = Path(path).read_text().split()
    index = 0
    while index < len(lines):
        if lines[index] != "U":
            raise ValueError(f"{path}: expected a unit at word {index}")
        count = int(lines[index + 1])
        units.append([int(word, 16) for word in lines[index + 2:index + 2 + count]])
        index += 2 + count
    return units


def records(units, path):
    """Headers by epoch and records by (epoch, channel)."""
    headers = {}
    found = {}
    for unit in units:
        header = unit[0]
        if header & 0xF != HEADER_TYPE or len(unit) < 2 or len(unit) % 2:
            raise ValueError(f"{path}: unit of {len(unit)} beats without an epoch header")
        epoch = (header >> 64) & 0xFFFFFFFF
        headers[epoch] = (header, unit[1])
        for position in range(2, len(unit), 2):
            chan = (unit[position] >> 8) & 0x7F
            found[(epoch, chan)] = (unit[position], unit[position + 1])
    return headers, found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("changed", help="records of the run with the commits")
    parser.add_argument("reference", help="records of the run without them")
    parser.add_argument("--skip", default="", help="channels that changed, comma separated")
    args = parser.parse_args()
    skip = {int(chan) for chan in args.skip.split(",") if chan}
    try:
        first_headers, first = records(read_units(args.changed), args.changed)
        second_headers, second = records(read_units(args.reference), args.reference)
    except (OSError, ValueError) as error:
        print(f"isolation: FAIL, {error}")
        return 1

    problems = []
    if first_headers != second_headers:
        epochs = sorted(set(first_headers) ^ set(second_headers))
        differing = [e for e in first_headers if e in second_headers and first_headers[e] != second_headers[e]]
        problems.append(f"epoch headers differ (only in one run: {epochs[:5]}, different: {differing[:5]})")
    keys = sorted(key for key in set(first) | set(second) if key[1] not in skip)
    differing = [key for key in keys if first.get(key) != second.get(key)]
    channels = sorted({chan for _, chan in keys})
    for epoch, chan in differing[:10]:
        problems.append(f"epoch {epoch} channel {chan} differs")
    if not keys:
        problems.append("no record of an unchanged channel to compare")
    print(f"isolation: {len(keys)} records of {len(channels)} unchanged channels over {len(first_headers)} epochs, "
          f"{len(differing)} differ")
    for problem in problems:
        print(f"isolation: {problem}")
    print("isolation: PASS" if not problems else "isolation: FAIL")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
