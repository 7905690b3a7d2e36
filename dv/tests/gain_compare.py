#!/usr/bin/env python3
"""Compares the gain port log of a run with the words and ticks the model expects, and optionally with other runs."""

import argparse
import sys
from pathlib import Path


def read_log(path):
    """Entries (band, running, tick, word) and the sample reached at the end; a log without its end line fails."""
    entries = []
    end = None
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if words[0] == "end":
            end = int(words[2])
            continue
        if len(words) != 4 or not all(word.isdigit() for word in words):
            raise ValueError(f"{path}:{number}: not a port change: {line!r}")
        entries.append(tuple(int(word) for word in words))
    if end is None:
        raise ValueError(f"{path}: no end line, the run did not finish its log")
    return entries, end


def read_expect(path):
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        if len(words) != 4:
            raise ValueError(f"{path}:{number}: not an expected change: {line!r}")
        entries.append(tuple(int(word) for word in words))
    return entries


def compare(expected, seen, end, label):
    """Every expected change up to the end of the run seen in order, and nothing else."""
    failures = 0
    for band in sorted({entry[0] for entry in expected} | {entry[0] for entry in seen}):
        want = [entry for entry in expected if entry[0] == band and (entry[1] == 0 or entry[2] <= end)]
        got = [entry for entry in seen if entry[0] == band]
        for index in range(max(len(want), len(got))):
            left = want[index] if index < len(want) else None
            right = got[index] if index < len(got) else None
            if left != right:
                print(f"{label} band {band} change {index}: expected {describe(left)}, seen {describe(right)}")
                failures += 1
                break
        print(f"{label} band {band}: {len(got)} port changes seen, {len(want)} expected up to sample {end}")
    return failures


def describe(entry):
    if entry is None:
        return "none"
    _, running, tick, word = entry
    return f"word {word} at tick {tick}" if running else f"word {word} in reset"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="run folders holding gain_log.txt and gain_expect.txt")
    parser.add_argument("--same", action="store_true",
                        help="the runs must also log the same changes as each other up to the shortest end")
    args = parser.parse_args()
    failures = 0
    logs = []
    for folder in args.runs:
        folder = Path(folder)
        try:
            seen, end = read_log(folder / "gain_log.txt")
            expected = read_expect(folder / "gain_expect.txt")
        except (OSError, ValueError) as error:
            print(f"{folder}: {error}")
            return 1
        if not seen:
            print(f"{folder}: the gain log holds no change at all")
            failures += 1
        failures += compare(expected, seen, end, str(folder))
        logs.append((folder, seen, end))
    if args.same and len(logs) > 1:
        end = min(item[2] for item in logs)
        first = [entry for entry in logs[0][1] if entry[1] == 0 or entry[2] <= end]
        for folder, seen, _ in logs[1:]:
            if [entry for entry in seen if entry[1] == 0 or entry[2] <= end] != first:
                print(f"{folder}: gain port changes differ from {logs[0][0]} before sample {end}")
                failures += 1
            else:
                print(f"{folder}: same {len(first)} gain port changes as {logs[0][0]} before sample {end}")
    print("gain ports: " + ("FAIL" if failures else "pass"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
