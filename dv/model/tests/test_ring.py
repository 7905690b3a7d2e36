import numpy as np

from lfg_model.ring import (RingSlotCounter, block_before, block_of_tick, block_words, pack_word, pack_words,
                            ring_address, tag_in_sequence, tick_before, unpack_word, word_tick, TICK_MASK)


def test_word_bit_layout():
    sign_i = [0] * 64
    sign_q = [0] * 64
    sign_i[0] = 1
    sign_q[63] = 1
    word = pack_word(sign_i, sign_q)
    assert word == 1 | (1 << 127)
    assert unpack_word(word) == (sign_i, sign_q)


def test_stream_packing_matches_single_words():
    rng = np.random.default_rng(1)
    sign_i = rng.integers(0, 2, 256)
    sign_q = rng.integers(0, 2, 256)
    words = pack_words(sign_i, sign_q)
    assert words == [pack_word(sign_i[64 * k:64 * k + 64], sign_q[64 * k:64 * k + 64]) for k in range(4)]


def test_tick_order_wraps():
    assert tick_before(5, 6)
    assert not tick_before(6, 5)
    assert tick_before(TICK_MASK, 0)
    assert not tick_before(0, TICK_MASK)
    assert block_before((1 << 39) - 3, 2)
    assert tag_in_sequence(TICK_MASK - 63, 0)
    assert not tag_in_sequence(0, 65)


def test_blocks_and_slots():
    assert block_of_tick(512 * 7 + 511) == 7
    assert word_tick((1 << 42) + 3) == 192
    assert ring_address(159, 7) == 1279
    counter = RingSlotCounter(slot=159, word=6)
    assert counter.address() == 159 * 8 + 6
    assert not counter.advance()
    assert counter.advance()
    assert (counter.slot, counter.word, counter.address()) == (0, 0, 0)
    words = list(range(100))
    assert block_words(words, 3, first_word=8) == tuple(range(16, 24))
