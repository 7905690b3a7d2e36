#!/usr/bin/env python3
"""Compares the gain port log of a run with the words and ticks the model expects, and optionally with other runs."""

import argparse
import sys
from pathlib import Path


LATE_ENTRY = 2
LATE_SPAN = 512
RESEND_ENTRY = 3
RESEND_SPAN = 2048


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
        # Ticks restart at a sample reset, so only the changes after the last reset are cut at the end
        listed = [entry for entry in expected if entry[0] == band]
        last_reset = max((index for index, entry in enumerate(listed) if entry[1] == 0), default=-1)
        want = listed[:last_reset + 1] + [entry for entry in listed[last_reset + 1:] if entry[2] <= end]
        got = [entry for entry in seen if entry[0] == band]
        for index in range(max(len(want), len(got))):
            left = want[index] if index < len(want) else None
            right = got[index] if index < len(got) else None
            if left is not None and right is not None and left[1] == LATE_ENTRY:
                # A late word reaches the port on the edge after it enters the sample domain, which the model
                # bounds only: at or after its tick and within a block
                if right[1] == 1 and right[3] == left[3] and left[2] <= right[2] <= left[2] + LATE_SPAN:
                    continue
            if left is not None and right is not None and left[1] == RESEND_ENTRY:
                # The word sent on the ring writer's first word w0 after a core reset applies at 64 (w0 + 2), and
                # the bench knows w0 only within the reset's span
                if (right[1] == 1 and right[3] == left[3] and right[2] % 64 == 0
                        and left[2] <= right[2] <= left[2] + RESEND_SPAN):
                    continue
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
    if running == LATE_ENTRY:
        return f"word {word} late, from tick {tick} to {tick + LATE_SPAN}"
    if running == RESEND_ENTRY:
        return f"word {word} resent after a core reset, from tick {tick} to {tick + RESEND_SPAN}"
    return f"word {word} at tick {tick}" if running else f"word {word} in reset"


# Band pages and the registers whose reads are judged, with the bits compared
PAGE_BASE = 0x240
PAGE_STRIDE = 0x40
GAIN_STATUS = 0x1C
GAIN_COUNT = 0x20
GAIN_TICK_LO = 0x2C
# A word decided at the end of word w is visible to a read that ended this many ticks after the word's last
# sample, and never to one that ended before it
VISIBLE_AFTER = 24


def read_model(path):
    sent = {}
    windows = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        band, last, value, extra = (int(word) for word in words[1:])
        if words[0] == "S":
            sent.setdefault(band, []).append((last, value, extra))
        elif words[0] == "M":
            windows.setdefault(band, []).append((last, value, extra))
        else:
            raise ValueError(f"{path}: {line!r}")
    return sent, windows


def allowed(items, sample, field, initial):
    """Values a read ending at this sample may show: the last item surely visible, and any item that may be."""
    values = {initial}
    for last, *rest in items:
        end = 64 * (last + 1)
        if end + VISIBLE_AFTER <= sample:
            values = {field(rest)}
        elif end <= sample:
            values.add(field(rest))
    return values


def check_reads(folder, sent, windows):
    failures = 0
    checked = 0
    reads = Path(folder) / "reads.txt"
    for line in reads.read_text().splitlines():
        address, value, sample = line.split()
        address = int(address, 16)
        value = int(value, 16)
        sample = int(sample)
        band, offset = divmod(address - PAGE_BASE, PAGE_STRIDE)
        if band not in (0, 1) or offset not in (GAIN_STATUS, GAIN_COUNT, GAIN_TICK_LO):
            continue
        if offset == GAIN_TICK_LO:
            options = allowed(sent.get(band, []), sample, lambda rest: rest[1] & 0xFFFFFFFF, 0)
            seen = value
        elif offset == GAIN_STATUS:
            options = allowed(sent.get(band, []), sample, lambda rest: rest[0], 128)
            seen = value & 0xFF
        else:
            options = allowed(windows.get(band, []), sample, lambda rest: rest[0], 0)
            seen = value & 0x1FFFF
        checked += 1
        if seen not in options:
            print(f"{folder}: read of 0x{address:05x} at sample {sample} gave {seen}, the model allows "
                  f"{sorted(options)}")
            failures += 1
    print(f"{folder}: {checked} gain register reads checked against the model")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("runs", nargs="+", help="run folders holding gain_log.txt and gain_expect.txt")
    parser.add_argument("--same", action="store_true",
                        help="the runs must also log the same changes as each other up to the shortest end")
    parser.add_argument("--reads", action="store_true",
                        help="also judge the logged reads of GAIN_STATUS, GAIN_COUNT and GAIN_TICK_LO")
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
        if args.reads:
            try:
                failures += check_reads(folder, *read_model(folder / "gain_model.txt"))
            except (OSError, ValueError) as error:
                print(f"{folder}: {error}")
                return 1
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
