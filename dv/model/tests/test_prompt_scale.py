import math

import pytest

from lfg_model.engine import DumpEvent, LatchEvent
from lfg_model.floatloop import (MAGNITUDE_TARGET, SAMPLE_NOISE, prompt_per_sample, threshold_for_fraction,
                                 two_bit_gains)
from lfg_model.loop import LoopConfig, LoopProcessor, prompt_scale, sat
from lfg_model.meas import StateImage, observable
from lfg_model.records import OBSERVABLE
from lfg_model.snapshot import Image, pack_loop, unpack_loop

MASK24 = (1 << 24) - 1
LENGTH = 20
TOP = 20 * ((1 << 23) - 1)


def split(total, parts=LENGTH):
    """Dump sums of one integration that add up to total, each within 24 bits."""
    base, extra = divmod(total, parts)
    values = [base + 1] * extra + [base] * (parts - extra)
    assert all(-(1 << 23) <= value < 1 << 23 for value in values)
    return values


def integrate(prompt_i, prompt_q):
    """A loop whose first complete 20 ms integration, periods 20 to 39, has the coherent prompt given."""
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(int_code=5, bit_code=5)
    loop.init(0, 0, 0x0666_6666)
    loop.dump(DumpEvent(0, 0, 19, True, (0,) * 10))
    for index, (value_i, value_q) in enumerate(zip(split(prompt_i), split(prompt_q))):
        sums = [0] * 10
        sums[4], sums[5] = value_i, value_q
        loop.dump(DumpEvent(0, 0, 20 + index, False, tuple(value & MASK24 for value in sums)))
    assert loop.hits["complete N=20"] == 1
    return loop


def old_rule(value):
    return sat(value, 24)


@pytest.mark.parametrize("value", [0, 1, -1, 12345, -765432, (1 << 23) - 1, -(1 << 23)])
def test_below_2_23_keeps_the_old_bits(value):
    state = integrate(value, -value // 3).states[0]
    assert state.pscale == 0
    assert (state.prompt_i, state.prompt_q) == (old_rule(value), old_rule(-value // 3))


@pytest.mark.parametrize("value, scale, prompt", [
    (1 << 23, 1, 1 << 22),
    (-(1 << 23) - 1, 1, -(1 << 22) - 1),
    ((1 << 24) - 1, 1, (1 << 23) - 1),
    (1 << 24, 2, 1 << 22),
    (-(1 << 24), 1, -(1 << 23)),
    ((1 << 25) + 3, 3, 1 << 22),
    ((1 << 26) - 1, 3, (1 << 23) - 1),
    (-(1 << 26), 3, -(1 << 23)),
])
def test_scale_steps(value, scale, prompt):
    state = integrate(value, 0).states[0]
    assert (state.pscale, state.prompt_i, state.prompt_q) == (scale, prompt, 0)


@pytest.mark.parametrize("value", [1 << 26, -(1 << 26) - 1, 100_000_000, TOP, -TOP])
def test_saturates_only_from_2_26(value):
    loop = integrate(value, 0)
    state = loop.states[0]
    assert state.pscale == 3
    assert state.prompt_i == ((1 << 23) - 1 if value > 0 else -(1 << 23))
    assert loop.hits["prompt+sat" if value > 0 else "prompt-sat"] == 1


@pytest.mark.parametrize("value", [-(1 << 24) - 3, -(1 << 25) - 7, -(5 << 23) - 1, -9_999_999])
def test_negative_values_round_to_floor(value):
    state = integrate(value, 5).states[0]
    step = 1 << state.pscale
    assert state.prompt_i == math.floor(value / step)
    assert state.prompt_q == math.floor(5 / step)
    assert state.prompt_i * step <= value < state.prompt_i * step + step


def test_larger_part_sets_the_scale_for_both():
    state = integrate(3, (1 << 25) + 9).states[0]
    assert state.pscale == 3
    assert (state.prompt_i, state.prompt_q) == (0, (1 << 22) + 1)
    state = integrate(-(1 << 24) - 1, -7).states[0]
    assert state.pscale == 2
    assert (state.prompt_i, state.prompt_q) == (-(1 << 22) - 1, -2)


def test_scale_function_matches_its_definition():
    for value in range(-(1 << 12), 1 << 12, 7):
        for shift in range(0, 17):
            big = value << shift
            if not -(1 << 31) <= big < 1 << 31:
                continue
            magnitude = -big - 1 if big < 0 else big
            assert prompt_scale(big, 0) == min(3, max(0, magnitude.bit_length() - 23))


def test_scale_holds_until_the_next_complete_integration_and_clears_on_init():
    loop = integrate(1 << 25, 0)
    loop.dump(DumpEvent(0, 0, 40, False, (0,) * 10))
    assert loop.states[0].pscale == 3
    loop.dump(DumpEvent(0, 0, 59, False, (0,) * 10))
    state = loop.states[0]
    assert state.pscale == 3 and state.prompt_i == 1 << 22
    loop.init(0, 0, 0x0666_6666)
    assert loop.states[0].pscale == 0


def test_latch_record_and_observable_carry_the_scale():
    loop = integrate(-(3 << 23), 1 << 20)
    latch = LatchEvent(0, 0, epoch=7, car_cycles=1, car_phase=2, code_period=40, chip=3, code_frac=4,
                       car_fw=5, code_fw=6)
    record = loop.latch(latch)
    assert (record.pscale, record.prompt_i, record.prompt_q) == (2, -(3 << 21), 1 << 18)
    fields = observable(record)
    beats = OBSERVABLE.encode(**fields)
    assert (beats[0] >> 30) & 3 == 2
    assert (beats[1] >> 64) & MASK24 == (-(3 << 21)) & MASK24
    assert OBSERVABLE.decode(beats)["pscale"] == 2


def test_records_of_scale_zero_read_as_before():
    loop = integrate(4_000_000, -4_000_000)
    beats = OBSERVABLE.encode(**observable(loop.latch(LatchEvent(0, 0, 1, 0, 0, 40, 0, 0, 0, 0))))
    assert beats[0] >> 30 & 3 == 0
    assert OBSERVABLE.decode(beats)["prompt_i"] == 4_000_000


def test_image_word_21_carries_the_scale():
    loop = integrate(1 << 24, -(1 << 24))
    state = loop.states[0]
    words = pack_loop(state)
    assert words[9] == ((-(1 << 22)) & MASK24) | (2 << 24)
    image = Image(StateImage(0, 0, 0, 0, 0, 0, 0, 0, 0, 0), words).words()
    assert (image[21] >> 24) & 3 == 2
    back = unpack_loop(Image.from_words(image).loop)
    assert (back.pscale, back.prompt_i, back.prompt_q) == (2, 1 << 22, -(1 << 22))
    for scale in range(4):
        state.pscale = scale
        assert unpack_loop(pack_loop(state)).pscale == scale


# Levels of the specification's prompt range, from the model's signal chain
SAMPLES_PER_MS = 40_920
PERIOD_BOUND = {1: 68 * SAMPLES_PER_MS, 2: 204 * SAMPLES_PER_MS}
LENGTHS_MS = (1, 2, 4, 5, 10, 20)
NEVER, ABOVE_70 = "never", "above 70"


def level(limit, samples, width):
    """C/N0 (dB-Hz) at which the mean prompt of that many samples reaches limit."""
    return 20 * math.log10(limit / (samples * prompt_per_sample(0.0, width)))


def record_level(limit, integration_ms, width):
    if integration_ms * PERIOD_BOUND[width] < limit:
        return NEVER
    figure = level(limit, integration_ms * SAMPLES_PER_MS, width)
    return ABOVE_70 if figure > 70 else round(figure, 1)


def test_prompt_per_sample():
    assert round(prompt_per_sample(55.0, 1), 2) == 4.77
    assert round(prompt_per_sample(55.0, 2), 2) == 10.74
    assert round(prompt_per_sample(60.0, 1), 2) == 8.48
    assert round(prompt_per_sample(60.0, 2), 2) == 19.10


def test_dump_levels():
    assert PERIOD_BOUND == {1: 2_782_560, 2: 8_347_680}
    assert all(bound < 1 << 23 for bound in PERIOD_BOUND.values())
    assert round(level(1 << 23, 10 * SAMPLES_PER_MS, 1), 1) == 67.7
    assert round(level(1 << 23, 10 * SAMPLES_PER_MS, 2), 1) == 60.6
    dump = prompt_per_sample(60.0, 2) * 10 * SAMPLES_PER_MS
    assert round(dump, -4) == 7_820_000
    gain, spread = two_bit_gains(threshold_for_fraction(MAGNITUDE_TARGET))
    deviation = math.sqrt(10 * SAMPLES_PER_MS) * SAMPLE_NOISE * spread
    assert 9 <= ((1 << 23) - dump) / deviation < 10


def test_record_levels():
    table = {
        1: (NEVER, NEVER, NEVER, NEVER),
        2: (NEVER, NEVER, ABOVE_70, NEVER),
        4: (ABOVE_70, NEVER, 68.6, NEVER),
        5: (ABOVE_70, NEVER, 66.6, NEVER),
        10: (67.7, NEVER, 60.6, ABOVE_70),
        20: (61.6, NEVER, 54.6, ABOVE_70),
    }
    for integration_ms, row in table.items():
        seen = tuple(record_level(limit, integration_ms, width) for width in (1, 2) for limit in (1 << 23, 1 << 26))
        assert seen == row, integration_ms
    assert 20 * PERIOD_BOUND[1] == 55_651_200 < 1 << 26
    assert 2 * (1 << 23) <= 1 << 24


def test_60_dbhz_two_bit_20_ms_example():
    prompt = prompt_per_sample(60.0, 2) * 20 * SAMPLES_PER_MS
    assert round(prompt, -4) == 15_630_000
    assert prompt >= 1 << 23 and prompt_scale(int(prompt), 0) == 1


def pw_level(shift, integration_ms, width):
    return level(1 << (12 + shift + (width == 2)), integration_ms * SAMPLES_PER_MS, width)


def test_cn0_shift_rules():
    for integration_ms in LENGTHS_MS:
        old = 6 + math.ceil(math.log2(integration_ms))
        new = 7 + math.floor(math.log2(integration_ms))
        assert new == old + (integration_ms in (1, 2, 4))
        olds = [round(pw_level(old, integration_ms, width), 1) for width in (1, 2)]
        news = [round(pw_level(new, integration_ms, width), 1) for width in (1, 2)]
        assert min(olds) >= 55.0
        if integration_ms in (1, 2, 4):
            assert olds == [57.6, 56.5]
            assert news == [63.6, 62.6]
        else:
            assert news == [61.6, 60.6]


def test_strongest_signal():
    limits = [level(1 << 23, 10 * SAMPLES_PER_MS, width) for width in (1, 2)]
    limits += [pw_level(7 + math.floor(math.log2(length)), length, width) for length in LENGTHS_MS for width in (1, 2)]
    limits += [value for length in LENGTHS_MS for width in (1, 2)
               if isinstance(value := record_level(1 << 26, length, width), float)]
    assert round(min(limits), 1) == 60.6
