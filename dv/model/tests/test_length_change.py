import numpy as np

from lfg_model.engine import DumpEvent
from lfg_model.loop import COMPONENT_DATA, COMPONENT_PILOT, SOURCE_BIT_SYNC, LoopConfig, LoopProcessor
from lfg_model.snapshot import load_loop, pack_loop, unpack_loop

P_I, P_Q = 4, 5
CODES = {1: 0, 2: 1, 4: 2, 5: 3, 10: 4, 20: 5}
# C/N0 shifts that keep the powers of the sums below under 2^16
SHIFTS = {1: 0, 4: 0, 5: 0, 20: 2}


def bank(length, **fields):
    settings = dict(order=2, component=COMPONENT_PILOT, int_code=CODES[length], bit_code=5, bit_start=0,
                    cn0_shift=SHIFTS[length], cn0_window=4, cn0_offset=0, cn0_on=0x0800, cn0_off=0x0400)
    settings.update(fields)
    return LoopConfig(**settings)


def period_sums(rng, sign=1):
    sums = [int(value) for value in rng.normal(0, 60, 10)]
    sums[P_I] += 300 * int(sign)
    return sums


def dump(period, sums, bank_index=0, partial=False, two_bit=0):
    return DumpEvent(0, bank_index, period, partial, tuple(value & 0xFFFFFF for value in sums), two_bit=two_bit)


def power(sums_list, shift):
    """pw of one integration from its period sums, by the specification's formula."""
    a = max(min(sum(sums[P_I] for sums in sums_list) >> shift, 32767), -32768)
    b = max(min(sum(sums[P_Q] for sums in sums_list) >> shift, 32767), -32768)
    return min((a * a + b * b) >> 8, 65535)


def channel(old, new):
    loop = LoopProcessor(1)
    loop.banks[0] = [old, new]
    loop.init(0, 1000, 0x0666_6666)
    return loop


def run(loop, sums, first, last, flip=None):
    """Dumps from a partial one at first, under bank 1 from period flip on; the window state after each."""
    states = {}
    for period in range(first, last + 1):
        bank_index = int(flip is not None and period >= flip)
        loop.dump(dump(period, sums[period], bank_index, partial=period == first))
        state = loop.states[0]
        states[period] = (state.n, state.s2, state.s4, state.cn0, state.signal_present, state.ilen)
    return states


def check_flip(old_length, new_length, flip=400, last=900):
    """A commit at a boundary of both lengths: the window empties on the switch dump, the estimate holds until
    the first window of the new length closes, and that window is the one a channel started at the switch
    counts."""
    rng = np.random.default_rng(old_length * 100 + new_length)
    sums = {period: period_sums(rng) for period in range(last + 1)}
    loop = channel(bank(old_length), bank(new_length))
    states = run(loop, sums, 3, last, flip)
    held = states[flip - 1]
    assert held[0] > 0, "the old window is part full at the switch"
    assert held[4], "signal present before the switch"
    assert held[5] == CODES[old_length]

    first_close = flip + new_length - 1
    new_close = first_close + 15 * new_length
    assert states[flip][0] == int(new_length == 1) and states[flip][5] == CODES[new_length]
    if new_length > 1:
        assert states[flip][1:3] == (0, 0)
    assert states[first_close][:2] == (1, power([sums[period] for period in range(flip, first_close + 1)],
                                                SHIFTS[new_length]))
    for period in range(flip, new_close):
        assert states[period][3:5] == held[3:5], f"estimate held at period {period}"
    assert states[new_close][0] == 0 and states[new_close][3] != held[3]

    fresh = channel(bank(new_length), bank(new_length))
    fresh_states = run(fresh, sums, flip - 1, last)
    for period in range(flip, last + 1):
        assert states[period][:3] == fresh_states[period][:3]
        if period >= new_close:
            assert states[period][3:5] == fresh_states[period][3:5]
    assert all(states[period][4] for period in range(flip, last + 1))
    return states


def test_specification_example_from_1_to_20_ms():
    states = check_flip(1, 20)
    # The dump of period 400 empties the window, 419 adds the first 20 ms power and 719 closes the window
    assert states[399][0] == 12 and states[400][0] == 0
    assert states[419][0] == 1 and states[718][0] == 15 and states[719][0] == 0


def test_flip_from_20_to_1_ms():
    check_flip(20, 1)


def test_flip_from_4_to_5_ms():
    check_flip(4, 5)


def test_flip_that_keeps_the_length_leaves_the_window_running():
    rng = np.random.default_rng(7)
    sums = {period: period_sums(rng) for period in range(700)}
    flipped = channel(bank(4), bank(4, pll_k1=(40000, 12), order=3))
    steady = channel(bank(4), bank(4))
    states = run(flipped, sums, 1, 699, flip=400)
    plain = run(steady, sums, 1, 699)
    assert states[399][0] > 0 and states[400][0] == states[399][0]
    assert states == plain


def test_commit_and_width_switch_on_one_dump():
    rng = np.random.default_rng(8)
    loop = channel(bank(1), bank(20))
    for period in range(3, 400):
        loop.dump(dump(period, period_sums(rng), 0, partial=period == 3))
    held = loop.states[0].cn0
    loop.dump(dump(400, period_sums(rng), 1, two_bit=1))
    state = loop.states[0]
    assert (state.n, state.s2, state.s4, state.cn0_wait, state.wid, state.ilen) == (0, 0, 0, True, 1, 5)
    assert state.cn0 == held


def test_bit_sync_found_restarts_the_window():
    """Under the bit sync source the dumps integrate 1 ms until bit sync is found, and 20 ms from the dump
    after it on."""
    rng = np.random.default_rng(11)
    config = bank(20, component=COMPONENT_DATA, bit_source=SOURCE_BIT_SYNC, bs_threshold=4, cn0_shift=1)
    loop = channel(config, config)
    phase = 7
    bits = rng.choice([-1, 1], 200)
    states = {}
    found = None
    for period in range(1, 4000):
        sums = period_sums(rng, bits[(period - phase) // 20])
        loop.dump(dump(period, sums, partial=period == 1))
        state = loop.states[0]
        states[period] = (state.n, state.cn0, state.signal_present, state.ilen)
        if found is None and state.bs_found:
            found = period
            assert state.bs_phase == phase
        if found is not None and period > found + 800:
            break
    assert found is not None, "bit sync found"
    assert states[found - 1][3] == 0 and states[found][3] == 0 and states[found][0] > 0
    # The dump after the found one empties the window, and the first 20 ms integration ends at a bit edge
    assert states[found + 1][0] == 0 and states[found + 1][3] == 5
    first_close = next(period for period in range(found + 1, found + 60) if states[period][0] == 1)
    assert (first_close + 1 - phase) % 20 == 0
    new_close = first_close + 15 * 20
    held = states[found][1:3]
    assert held[1], "signal present before bit sync"
    assert all(states[period][1:3] == held for period in range(found, new_close))
    assert states[new_close][0] == 0 and states[new_close][1] != held[0]


def test_image_round_trip_of_the_length_code():
    for code in range(6):
        loop = channel(bank(1), bank(1))
        loop.states[0].ilen = code
        loop.states[0].wid = 1
        words = pack_loop(loop.states[0])
        # Word 29 of the state image is word 17 of the loop part, ilen in bits 4:2
        assert words[17] == 1 | code << 2
        assert unpack_loop(words).ilen == code
    loop = channel(bank(1), bank(1))
    assert loop.states[0].ilen == 0 and pack_loop(loop.states[0])[17] == 0


def test_loaded_window_resumes_under_its_own_length():
    """An image loaded into a channel keeps its window when the next dump has the image's length, and empties
    it when the length differs."""
    rng = np.random.default_rng(12)
    source = channel(bank(4), bank(4))
    for period in range(1, 30):
        source.dump(dump(period, period_sums(rng), partial=period == 1))
    words = pack_loop(source.states[0])
    kept = source.states[0]
    assert kept.n > 0 and kept.ilen == 2
    for length, expected in ((4, kept.n + 1), (20, 0)):
        loop = channel(bank(length), bank(length))
        load_loop(loop, 0, words, 1000, 0x0666_6666)
        assert loop.states[0].ilen == 2
        # A partial dump, then the periods up to the end of the next 4 ms integration
        for period in range(31, 36):
            loop.dump(dump(period, period_sums(rng), partial=period == 31))
        assert loop.states[0].n == expected
        assert loop.states[0].ilen == CODES[length]
