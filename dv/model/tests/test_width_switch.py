import numpy as np

import lfg_samples
from lfg_model.code import CodeRam
from lfg_model.engine import DumpEvent
from lfg_model.loop import LoopConfig, LoopProcessor
from lfg_model.meas import EpochGrid
from lfg_model.ring import WidthControl, pack_two_bit_words, pack_words
from lfg_model.snapshot import pack_loop, unpack_loop
from lfg_model.top import Chain

P_I, P_Q = 4, 5


def dump(period, sums, two_bit, partial=False):
    return DumpEvent(0, 0, period, partial, tuple(value & 0xFFFFFF for value in sums), two_bit=two_bit)


def period_sums(rng, period, two_bit):
    scale = 3 if two_bit else 1
    sums = [int(value) for value in rng.integers(-300, 300, 10) * scale]
    sums[P_I] = (4000 + 40 * (period % 7)) * scale
    sums[P_Q] = (period % 5 - 2) * 90 * scale
    return sums


def config():
    # Integrations of four periods ending periods 3, 7, ..., 103, 107, and a C/N0 window of four
    return LoopConfig(int_code=2, bit_code=5, bit_start=0, cn0_window=2, cn0_shift=4)


def run(loop, first, last, width_of, rng_seed=1):
    rng = np.random.default_rng(rng_seed)
    states = {}
    for period in range(first, last + 1):
        two_bit = width_of(period)
        sums = period_sums(rng, period, two_bit)
        loop.dump(dump(period, sums, two_bit, partial=period == first))
        state = loop.states[0]
        states[period] = (state.n, state.s2, state.cn0, state.cn0_wait, state.wid)
    return states


def power(sums_list, shift):
    """pw of one integration from its period sums, by the specification's formula."""
    a = max(min(sum(sums[P_I] for sums in sums_list) >> shift, 32767), -32768)
    b = max(min(sum(sums[P_Q] for sums in sums_list) >> shift, 32767), -32768)
    return min((a * a + b * b) >> 8, 65535)


def test_specification_example_of_the_window_restart():
    loop = LoopProcessor(1)
    loop.banks[0][0] = config()
    loop.init(0, 1000, 0x0666_6666)
    # From a partial dump at 68 the windows close at 87 and 103, so three integrations are open at 101
    states = run(loop, 68, 125, lambda period: int(period >= 101))
    held = states[87][2]
    assert held != 0 and states[99][0] == 3 and states[99][2] == held
    # Period 101 clears the window, 103 completes an integration whose step is skipped
    assert states[101] == (0, 0, held, True, 1)
    assert states[103] == (0, 0, held, False, 1)
    # 104 to 107 is the first integration of the new window, taken with the shift plus one
    rng = np.random.default_rng(1)
    sums = {period: period_sums(rng, period, int(period >= 101)) for period in range(68, 126)}
    assert states[107][:3] == (1, power([sums[period] for period in range(104, 108)], 5), held)
    assert states[118][2] == held
    assert states[119][0] == 0 and states[119][2] != held


def test_restart_matches_a_channel_started_at_the_switch():
    for forward in (True, False):
        def width_of(period):
            return int((period >= 101) == forward)
        switched = LoopProcessor(1)
        switched.banks[0][0] = config()
        switched.init(0, 1000, 0x0666_6666)
        states = run(switched, 68, 140, width_of)
        # A channel started with a partial dump at 103 counts the same integrations from 104 on
        fresh = LoopProcessor(1)
        fresh.banks[0][0] = config()
        fresh.init(0, 1000, 0x0666_6666)
        rng = np.random.default_rng(1)
        estimates = {}
        for period in range(68, 141):
            sums = period_sums(rng, period, width_of(period))
            if period >= 103:
                fresh.dump(dump(period, sums, width_of(period), partial=period == 103))
                estimates[period] = (fresh.states[0].n, fresh.states[0].s2, fresh.states[0].cn0)
        assert all(states[period][:2] == estimates[period][:2] for period in range(104, 141))
        assert all(states[period][2] == estimates[period][2] for period in range(119, 141))
        assert all(states[period][2] == states[87][2] for period in range(87, 119))
        assert states[140][2] != states[87][2]


def test_two_bit_shift_keeps_the_power_scale():
    # Three times the one-bit sums with one more bit of shift give 2.25 times the one-bit power
    rng = np.random.default_rng(2)
    sums = [period_sums(rng, period, 0) for period in range(4)]
    one_bit = power(sums, 4)
    two_bit = power([[3 * value for value in item] for item in sums], 5)
    assert abs(two_bit / one_bit - 9 / 4) < 0.01


def test_loop_image_carries_width_fields():
    loop = LoopProcessor(1)
    loop.banks[0][0] = config()
    loop.init(0, 1000, 0x0666_6666)
    run(loop, 80, 101, lambda period: int(period >= 101))
    words = pack_loop(loop.states[0])
    # Word 29 of the state image is word 17 of the loop part, with the length code 2 in bits 4:2
    assert words[17] == 0b11 | 2 << 2
    state = unpack_loop(words)
    assert state.wid == 1 and state.cn0_wait and state.ilen == 2
    loop.init(0, 1000, 0x0666_6666)
    assert pack_loop(loop.states[0])[17] == 0


def two_bit_chain(widths, magnitudes):
    rng = np.random.default_rng(3)
    satellites, ram = lfg_samples.default_scenario(rng)
    signs = lfg_samples.generate(satellites, ram, 512 * 12, 3)
    band_words = []
    for sign_i, sign_q in signs:
        mags = [rng.integers(0, 2, len(sign_i)).astype(np.uint8) for _ in range(2)]
        band_words.append(pack_two_bit_words(sign_i, mags[0], sign_q, mags[1]) if magnitudes
                          else pack_words(sign_i, sign_q))
    return Chain(band_words, CodeRam(), EpochGrid(0, 4096), [], widths=widths)


def test_chain_clears_magnitudes_of_one_bit_blocks():
    one_bit = two_bit_chain({}, False)
    switched = two_bit_chain({0: [(4, 2), (9, 1)]}, True)
    for block in range(12):
        words, two_bit = switched.block_samples(0, block)
        plain, plain_two_bit = one_bit.block_samples(0, block)
        assert plain_two_bit == 0
        if 4 <= block < 9:
            assert two_bit == 1 and any(word >> 128 for word in words)
            assert [word & ((1 << 128) - 1) for word in words] == list(plain)
        else:
            assert two_bit == 0 and words == plain
        assert switched.block_samples(1, block) == one_bit.block_samples(1, block)


def test_width_writes_stamps_and_spacing():
    control = WidthControl()
    assert control.write(None, 1) is None
    # Two writes while block 11 fills share B_eff 12, and the last value applies
    assert control.write(10, 0) == 12 and control.write(10, 1) == 12
    control.settle(11)
    assert control.switches == [(12, 2)]
    # 799 blocks must complete after block 11, where the switch took effect: 809 is the 798th, 810 the 799th
    assert control.write(809, 0) is None
    assert control.write(810, 0) == 812
    control.settle(811)
    assert control.switches == [(12, 2), (812, 1)]
    # A write that leaves the width alone gets a stamp and switches nothing
    assert control.write(2000, 0) == 2002
    control.settle(2001)
    assert control.switches == [(12, 2), (812, 1)] and control.last_switch == 812
