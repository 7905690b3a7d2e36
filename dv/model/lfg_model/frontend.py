"""Testbench front end: the gain law and the two-bit quantizer on sample values before quantization."""

import numpy as np

GAIN_W = 8
GAIN_WORDS = 1 << GAIN_W
GAIN_NOMINAL = 128
GAIN_STEP_DB = 0.25
GAIN_FRACTION_BITS = 16

# Input values carry 1024 counts per unit noise deviation, and the threshold sits at that deviation at the
# nominal word, so a unit-variance input sets about 32% of the magnitudes at word 128.
LEVEL_SCALE = 1024
THRESHOLD = 1024


def gain_db(word):
    return (int(word) - GAIN_NOMINAL) * GAIN_STEP_DB


def gain_table():
    """Amplitude gain of each word in Q16, round(2^16 10^(gain_db / 20)).

    No entry lies within 3 x 10^-4 of a rounding tie, so any double-precision evaluation gives the same table."""
    return tuple(int(round(2 ** GAIN_FRACTION_BITS * 10 ** (gain_db(word) / 20))) for word in range(GAIN_WORDS))


GAIN_TABLE = gain_table()


def quantize(values, words):
    """Sign and magnitude bits of int values (any shape) at the gain words given per value.

    The sign is 1 for a negative value. The magnitude is 1 when |value| G[word] >= THRESHOLD 2^16, where G is
    the Q16 gain table, so the gain scales the value and not the threshold and the sign never changes."""
    values = np.asarray(values, dtype=np.int64)
    gains = np.asarray(GAIN_TABLE, dtype=np.int64)[np.asarray(words, dtype=np.int64)]
    sign = (values < 0).astype(np.uint8)
    magnitude = (np.abs(values) * gains >= THRESHOLD << GAIN_FRACTION_BITS).astype(np.uint8)
    return sign, magnitude


def front_end(values_i, values_q, words):
    """(sign_i, mag_i, sign_q, mag_q) of a run of samples, with the gain word in force at each sample."""
    sign_i, mag_i = quantize(values_i, words)
    sign_q, mag_q = quantize(values_q, words)
    return sign_i, mag_i, sign_q, mag_q


def word_per_sample(changes, first_tick, count, initial):
    """Gain word at each tick of [first_tick, first_tick + count) from (tick, word) changes in tick order.

    A word applies from its tick on, and a change before first_tick sets the word the run starts with."""
    words = np.full(count, initial, dtype=np.int64)
    for tick, word in changes:
        start = tick - first_tick
        if start < count:
            words[max(start, 0):] = word
    return words
