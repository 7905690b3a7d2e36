"""Testbench front end: the gain law and the two-bit quantizer on sample values before quantization."""

import math
from pathlib import Path

import numpy as np

GAIN_W = 8
GAIN_WORDS = 1 << GAIN_W
GAIN_NOMINAL = 128
GAIN_STEP_DB = 0.25

# The threshold at the reference level, and the noise deviation that puts a third of the magnitudes above it
THRESHOLD = 4096
LEVEL_SCALE = 4234


def gain_db(word):
    return (int(word) - GAIN_NOMINAL) * GAIN_STEP_DB


def threshold_table():
    """THR[G] = ceil(4096 10^((128 - G) / 80)): the gain applied as a change of the threshold."""
    return tuple(math.ceil(THRESHOLD * 10 ** ((GAIN_NOMINAL - word) / 80)) for word in range(GAIN_WORDS))


THRESHOLD_TABLE = threshold_table()


def load_threshold_table(path):
    """The table as the generator writes it beside the sample files, one hex entry per line from word 0."""
    table = tuple(int(line, 16) for line in Path(path).read_text().split())
    if len(table) != GAIN_WORDS:
        raise ValueError(f"{path}: {len(table)} entries, not {GAIN_WORDS}")
    return table


def quantize(values, words, table=THRESHOLD_TABLE):
    """Sign and magnitude bits of int values (any shape) at the gain words given per value.

    The sign is 1 for a negative value and the magnitude 1 when |value| >= THR[word]."""
    values = np.asarray(values, dtype=np.int64)
    thresholds = np.asarray(table, dtype=np.int64)[np.asarray(words, dtype=np.int64)]
    sign = (values < 0).astype(np.uint8)
    magnitude = (np.abs(values) >= thresholds).astype(np.uint8)
    return sign, magnitude


def front_end(values_i, values_q, words, table=THRESHOLD_TABLE):
    """(sign_i, mag_i, sign_q, mag_q) of a run of samples, with the gain word in force at each sample."""
    sign_i, mag_i = quantize(values_i, words, table)
    sign_q, mag_q = quantize(values_q, words, table)
    return sign_i, mag_i, sign_q, mag_q


def word_per_sample(changes, first_tick, count, initial):
    """Gain word at each tick of [first_tick, first_tick + count) from (apply tick, word) pairs in order.

    A word governs samples from its apply tick on, and one applied before first_tick sets the first word."""
    words = np.full(count, initial, dtype=np.int64)
    for tick, word in changes:
        start = tick - first_tick
        if start < count:
            words[max(start, 0):] = word
    return words


def load_levels(path):
    """I and Q values of a band from the generator's level file, one 32-bit hex word per sample."""
    words = np.array([int(line, 16) for line in Path(path).read_text().split()], dtype=np.int64)
    values_i = ((words >> 16) ^ 0x8000) - 0x8000
    values_q = ((words & 0xFFFF) ^ 0x8000) - 0x8000
    return values_i, values_q
