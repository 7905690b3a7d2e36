"""Sample words, tick tags, blocks and ring slots."""

from dataclasses import dataclass

import numpy as np

from .regs import ERROR_BAND_WORD_LOST_BITS

TICK_W = 48
TICK_MASK = (1 << TICK_W) - 1
BLOCK_W = 39
BLOCK_MASK = (1 << BLOCK_W) - 1
SAMPLES_PER_WORD = 64
WORDS_PER_BLOCK = 8
SAMPLES_PER_BLOCK = SAMPLES_PER_WORD * WORDS_PER_BLOCK
RING_BLOCKS = 160
RING_WORDS = RING_BLOCKS * WORDS_PER_BLOCK
SIGN_BITS = 2 * SAMPLES_PER_WORD
SIGN_MASK = (1 << SIGN_BITS) - 1


def tick_before(first, second):
    """True when tick first is before tick second, modulo 2^48."""
    return bool(((first - second) & TICK_MASK) >> (TICK_W - 1))


def block_before(first, second):
    return bool(((first - second) & BLOCK_MASK) >> (BLOCK_W - 1))


def pack_word(sign_i, sign_q):
    """One 128-bit word from 64 sign bits per part (1 means -1)."""
    word = 0
    for index in range(SAMPLES_PER_WORD):
        word |= (int(sign_i[index]) & 1) << (2 * index)
        word |= (int(sign_q[index]) & 1) << (2 * index + 1)
    return word


def pack_words(sign_i, sign_q):
    """Words of a whole stream; the length must be a multiple of 64."""
    sign_i = np.asarray(sign_i, dtype=np.uint8)
    sign_q = np.asarray(sign_q, dtype=np.uint8)
    if len(sign_i) % SAMPLES_PER_WORD or len(sign_i) != len(sign_q):
        raise ValueError("stream length must be a whole number of words")
    pairs = np.empty(2 * len(sign_i), dtype=np.uint8)
    pairs[0::2] = sign_i
    pairs[1::2] = sign_q
    packed = np.packbits(pairs.reshape(-1, 2 * SAMPLES_PER_WORD), axis=1, bitorder="little")
    return [int.from_bytes(row.tobytes(), "little") for row in packed]


def pack_two_bit_words(sign_i, mag_i, sign_q, mag_q):
    """Two-bit words of a whole stream: the sign word in bits 127:0 and the magnitudes in bits 255:128."""
    signs = pack_words(sign_i, sign_q)
    magnitudes = pack_words(mag_i, mag_q)
    return [sign | (magnitude << SIGN_BITS) for sign, magnitude in zip(signs, magnitudes)]


def ring_words(words, width_changes, first_word=0, width=1):
    """Words as the ring writer stores them: magnitudes forced to zero in every block of a one-bit band.

    width_changes holds (B_eff, width) in block order, each in force from the first word of block B_eff, and
    width is the band's width before the first of them."""
    stored = []
    changes = sorted(width_changes)
    for index, word in enumerate(words):
        block = (first_word + index) // WORDS_PER_BLOCK
        while changes and changes[0][0] <= block:
            width = changes.pop(0)[1]
        stored.append(word if width == 2 else word & SIGN_MASK)
    return stored


def unpack_word(word):
    """Sign bits (I, Q) of the 64 samples of one word."""
    sign_i = [(word >> (2 * index)) & 1 for index in range(SAMPLES_PER_WORD)]
    sign_q = [(word >> (2 * index + 1)) & 1 for index in range(SAMPLES_PER_WORD)]
    return sign_i, sign_q


def word_tick(word_number):
    return (word_number * SAMPLES_PER_WORD) & TICK_MASK


def block_of_tick(tick):
    return (tick >> 9) & BLOCK_MASK


def tag_in_sequence(previous, tag):
    return tag == (previous + SAMPLES_PER_WORD) & TICK_MASK


@dataclass
class RingSlotCounter:
    """Ring slot of the block being written; its own counter, never derived from the block number."""

    slot: int = 0
    word: int = 0

    def address(self):
        return self.slot * WORDS_PER_BLOCK + self.word

    def advance(self):
        """Move past one written word pair; returns True when a block completes."""
        self.word += 1
        if self.word < WORDS_PER_BLOCK:
            return False
        self.word = 0
        self.slot = 0 if self.slot + 1 == RING_BLOCKS else self.slot + 1
        return True


def ring_address(slot, word_in_block):
    return slot * WORDS_PER_BLOCK + word_in_block


def block_words(words, block, first_word=0):
    """The eight words of a block from a stream whose first word is word number first_word."""
    start = block * WORDS_PER_BLOCK - first_word
    if start < 0 or start + WORDS_PER_BLOCK > len(words):
        raise IndexError(f"block {block} is outside the stream")
    return tuple(words[start:start + WORDS_PER_BLOCK])


SWITCH_SPACING_BLOCKS = 799


@dataclass
class WidthControl:
    """WIDTH writes of one band by the blocks completed when each is taken; switches come out as (B_eff, width).

    completed is the last block the ring writer completed before the cycle of the write, or None when none has
    completed since the core reset or the last time lost."""

    width: int = 0
    pending: tuple = None
    last_switch: int = None
    switches: list = None

    def __post_init__(self):
        self.switches = []

    def settle(self, completed):
        """Puts a pending write in force once block B_eff - 1 has completed."""
        if self.pending is not None and completed is not None and completed >= self.pending[0] - 1:
            block, value = self.pending
            self.pending = None
            if value != self.width:
                self.width = value
                self.last_switch = block
                self.switches.append((block, 2 if value else 1))

    def write(self, completed, two_bit):
        """Returns B_eff, or None for a write that answers PSLVERR."""
        self.settle(completed)
        if completed is None:
            return None
        if self.last_switch is not None and completed - (self.last_switch - 1) < SWITCH_SPACING_BLOCKS:
            return None
        block = completed + 2
        self.pending = (block, 1 if two_bit else 0)
        return block


@dataclass(frozen=True)
class Loss:
    """A time lost: the tag the writer expected, the bands reported in band_lost and the writes before it."""

    expected: int
    bands: frozenset
    written: int


@dataclass(frozen=True)
class Written:
    """Words of every band written together at one ring address, with their common tag."""

    tag: int
    address: int
    words: tuple


ERROR_TIME_LOST = 1 << 0


def loss_error_bits(loss):
    """ERROR_STATUS bits that a time lost sets: bit 0 and the word-lost bit of every band it reports."""
    bits = ERROR_TIME_LOST
    for band in loss.bands:
        bits |= 1 << ERROR_BAND_WORD_LOST_BITS[band]
    return bits


class RingWriter:
    """Ring writer of any number of bands in step: time lost on any band, restart on equal block-aligned tags.

    Entries go in per band as (tag, word) in FIFO order; run() takes them as far as every band has a head."""

    def __init__(self, bands=3):
        self.bands = bands
        self.heads = [[] for _ in range(bands)]
        self.slots = RingSlotCounter()
        self.expected = None
        self.writes = []
        self.losses = []
        self.restarts = []
        self.blocks_done = []

    def push(self, band, tag, word):
        self.heads[band].append((tag & TICK_MASK, word))

    def core_reset(self):
        """Heads dropped, slot counter at 0, and a search for the restart with no time lost."""
        self.heads = [[] for _ in range(self.bands)]
        self.slots = RingSlotCounter()
        self.expected = None

    def run(self):
        while all(self.heads):
            if self.expected is None:
                if not self.search():
                    break
                continue
            tags = [head[0][0] for head in self.heads]
            if all(tag == self.expected for tag in tags):
                self.write()
                continue
            in_sequence = any(tag == self.expected for tag in tags)
            lost = frozenset(band for band, tag in enumerate(tags) if in_sequence and tag != self.expected)
            self.losses.append(Loss(self.expected, lost, len(self.writes)))
            self.expected = None
            # A block left incomplete is written again from its first word
            self.slots.word = 0
        return self

    def search(self):
        """Discards words that do not start a block and older block starts; True once it has restarted."""
        for head in self.heads:
            while head and head[0][0] % SAMPLES_PER_BLOCK:
                head.pop(0)
        if not all(self.heads):
            return False
        tags = [head[0][0] for head in self.heads]
        newest = tags[0]
        for tag in tags[1:]:
            if tick_before(newest, tag):
                newest = tag
        if all(tag == newest for tag in tags):
            self.expected = newest
            self.restarts.append(newest)
            self.write()
            return True
        for head in self.heads:
            if head[0][0] != newest:
                head.pop(0)
        return True

    def write(self):
        entries = [head.pop(0) for head in self.heads]
        tag = entries[0][0]
        self.writes.append(Written(tag, self.slots.address(), tuple(word for _, word in entries)))
        self.expected = (tag + SAMPLES_PER_WORD) & TICK_MASK
        if self.slots.advance():
            self.blocks_done.append(block_of_tick(tag))
