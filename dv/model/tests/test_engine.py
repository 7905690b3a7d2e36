import math

import numpy as np
import pytest

import lfg_samples
from lfg_model import codes
from lfg_model.code import CodeGenerator
from lfg_model.engine import (ACC_MASK, DUMP, LATCH, Burst, EngineState, chips_advanced, run_burst, signed,
                              start_state)
from lfg_model.ring import pack_words
from wipe_reference import WIPE_PAIRS, wipe_table


def scalar_sums(burst, split):
    """Sample-by-sample form of the correlator sums, kept apart from the model: (before split, from split on)."""
    state = burst.state
    cos_table, sin_table = wipe_table()
    step = burst.car_fw - (1 << 32) if burst.car_fw >> 31 else burst.car_fw
    before = [0] * 10
    after = [0] * 10
    for n in range(512):
        word = burst.samples[n // 64]
        i = -1 if (word >> (2 * (n % 64))) & 1 else 1
        q = -1 if (word >> (2 * (n % 64) + 1)) & 1 else 1
        phase = ((state.car_cycles << 32) + state.car_phase + n * step) % (1 << 64) % (1 << 32)
        tick = 512 * burst.block + n
        level = int(format(tick % 64, "06b")[::-1], 2)
        index = ((phase + (2 * level - 63) * (1 << 20)) % (1 << 32)) >> 27
        wi = i * cos_table[index] + q * sin_table[index]
        wq = q * cos_table[index] - i * sin_table[index]
        prompt = (2 << 32) + state.code_frac + n * burst.code_fw
        sums = after if 0 <= split <= n else before
        for tap, k in enumerate((2, 1, 0, -1, -2)):
            position = prompt + k * burst.spacing * 65536
            chip = (burst.window.chips >> (position >> 32)) & 1
            if burst.boc:
                chip ^= (position >> 31) & 1
            r = -1 if chip else 1
            sums[2 * tap] += wi * r
            sums[2 * tap + 1] += wq * r
    return before, after


def random_burst(rng, generator, boc=False, latch_off=None, chip=None, acc=None):
    words = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    code_fw = int(rng.integers(0x0100_0000, 0x4400_0001))
    code_frac = int(rng.integers(0, 1 << 32))
    length = generator.config.length
    chip = int(rng.integers(0, length)) if chip is None else chip
    base = generator.state_at(int(rng.integers(0, 1 << 32)), chip, 0)
    carrier = int(rng.integers(0, 1 << 63)) * 2
    state = start_state(base, code_frac, carrier, next_epoch=int(rng.integers(0, 1 << 32)),
                        partial=bool(rng.integers(2)))
    if acc is not None:
        state = EngineState(state.car_cycles, state.car_phase, state.code_frac, base, acc, state.next_epoch,
                            state.partial)
    window = generator.window(base, chips_advanced(code_frac, code_fw))
    car_fw = int(rng.integers(0, 1 << 32))
    return Burst(3, 1, 12345, state, car_fw, code_fw, int(rng.integers(3277, 32769)), boc,
                 latch_off is not None, latch_off or 0, window, words)


@pytest.fixture
def generator():
    return CodeGenerator(codes.gold_config(np.random.default_rng(11), sec_len=5, sec_code=0b10110))


@pytest.mark.parametrize("seed", range(6))
def test_sums_match_scalar_form(generator, seed):
    rng = np.random.default_rng(seed)
    burst = random_burst(rng, generator, boc=bool(seed & 1), chip=1023 - 40 - 2 * seed)
    result = run_burst(burst)
    before, after = scalar_sums(burst, result.dump_sample)
    dumps = [e for e in result.events if e.kind == DUMP]
    if result.dump_sample >= 0:
        assert [signed(v, 24) for v in dumps[0].sums] == before
        assert [signed(v, 24) for v in result.writeback.state.acc] == after
    else:
        assert not dumps
        assert [signed(v, 24) for v in result.writeback.state.acc] == before


def test_wipe_table_matches_specification():
    from lfg_model.engine import WIPE_COS, WIPE_SIN
    assert (WIPE_COS, WIPE_SIN) == wipe_table()
    assert (WIPE_COS[8], WIPE_SIN[8]) == (-5, 48)
    assert (WIPE_COS[16], WIPE_SIN[16]) == (-48, -5)
    assert (WIPE_COS[31], WIPE_SIN[31]) == (48, -5)
    for r, (cos, sin) in enumerate(WIPE_PAIRS):
        angle = (r + 0.5) * math.pi / 16
        assert abs(cos - 48.2 * math.cos(angle)) < 1 and abs(sin - 48.2 * math.sin(angle)) < 1
        assert 48.08 <= round(math.hypot(cos, sin), 2) <= 48.30


def test_wipe_ripple_over_dither():
    """Gain and phase of the wipe averaged over the 64 dither levels, as the carrier phase turns."""
    from lfg_model.engine import wipe_index, WIPE_COS, WIPE_SIN
    phases = np.arange(0, 1 << 32, 1 << 16, dtype=np.uint64)
    gain = np.zeros(len(phases), dtype=complex)
    for tick in range(64):
        index = wipe_index(phases, np.full(len(phases), tick, dtype=np.uint64))
        rotor = np.array(WIPE_COS)[index] - 1j * np.array(WIPE_SIN)[index]
        gain += np.exp(2j * math.pi * phases.astype(float) / 2 ** 32) * rotor / 64
    magnitude = np.abs(gain)
    phase = np.angle(gain) / (2 * math.pi)
    assert magnitude.std() / magnitude.mean() < 0.0020
    assert phase.std() < 0.0013 and np.abs(phase).max() < 0.0032


def test_dump_split_and_period(generator):
    rng = np.random.default_rng(1)
    burst = random_burst(rng, generator, chip=1000)
    result = run_burst(burst)
    assert burst.window.wrap and burst.window.wrap_off == 23
    n = result.dump_sample
    prompt = lambda k: ((2 << 32) + burst.state.code_frac + k * burst.code_fw) >> 32
    assert prompt(n) >= 23 and (n == 0 or prompt(n - 1) < 23)
    dump = result.events[0]
    assert dump.period == burst.state.code.period
    assert dump.partial == burst.state.partial
    assert not result.writeback.state.partial


def test_end_of_burst_state(generator):
    rng = np.random.default_rng(2)
    burst = random_burst(rng, generator, latch_off=100)
    result = run_burst(burst)
    state = result.writeback.state
    step = burst.car_fw - (1 << 32) if burst.car_fw >> 31 else burst.car_fw
    carrier = (burst.state.carrier + 512 * step) % (1 << 64)
    assert (state.car_cycles, state.car_phase) == (carrier >> 32, carrier & 0xFFFFFFFF)
    assert state.code_frac == (burst.state.code_frac + 512 * burst.code_fw) & 0xFFFFFFFF
    assert state.code == burst.window.next
    assert state.next_epoch == (burst.state.next_epoch + 1) & 0xFFFFFFFF
    assert result.writeback.events == len(result.events)


def test_negative_doppler_wraps_cycles():
    generator = CodeGenerator(codes.gold_config(np.random.default_rng(1)))
    base = generator.state_at(0, 500, 0)
    state = start_state(base, 0, 0, partial=False)
    window = generator.window(base, chips_advanced(0, 0x0666_6666))
    burst = Burst(0, 0, 0, state, (-1000) & 0xFFFFFFFF, 0x0666_6666, 16384, False, True, 5, window, (0,) * 8)
    result = run_burst(burst)
    latch = result.events[0]
    assert latch.kind == LATCH
    assert (latch.car_cycles, latch.car_phase) == (0xFFFFFFFF, (1 << 32) - 5000)
    assert result.writeback.state.car_cycles == 0xFFFFFFFF


def latch_case(generator, chip, latch_on):
    rng = np.random.default_rng(7)
    burst = random_burst(rng, generator, chip=chip, latch_off=0)
    split = run_burst(burst).dump_sample
    assert split > 0
    burst = Burst(**{**burst.__dict__, "latch_off": split + latch_on})
    return burst, run_burst(burst)


def test_latch_on_dump_sample_follows_dump(generator):
    _, result = latch_case(generator, 1000, 0)
    assert [e.kind for e in result.events] == [DUMP, LATCH]
    latch = result.events[1]
    assert latch.chip == 0 and latch.code_period == (result.events[0].period + 1) & 0xFFFFFFFF


def test_latch_before_dump_comes_first(generator):
    burst, result = latch_case(generator, 1000, -1)
    assert [e.kind for e in result.events] == [LATCH, DUMP]
    assert result.events[0].chip == 1022


def test_accumulators_wrap_at_24_bits(generator):
    rng = np.random.default_rng(3)
    acc = tuple([ACC_MASK] * 10)
    burst = random_burst(rng, generator, chip=100, acc=acc)
    result = run_burst(burst)
    before, _ = scalar_sums(burst, -1)
    assert [v for v in result.writeback.state.acc] == [(ACC_MASK + b) & ACC_MASK for b in before]


def test_period_start_at_block_edge_dumps_on_first_sample():
    generator = CodeGenerator(codes.gold_config(np.random.default_rng(1)))
    base = generator.state_at(9, 1021, 0)
    state = start_state(base, 0x1000, 0, partial=False)
    window = generator.window(base, chips_advanced(0x1000, 0x0666_6666))
    assert window.wrap and window.wrap_off == 2
    burst = Burst(0, 0, 0, state, 0, 0x0666_6666, 16384, False, False, 0, window, (0,) * 8)
    result = run_burst(burst)
    assert result.dump_sample == 0 and result.events[0].period == 9
    late = Burst(**{**burst.__dict__, "state": start_state(base, 0x0666_6666, 0, partial=False)})
    assert run_burst(late).dump_sample == -1


def test_prompt_correlates_with_generated_signal(tmp_path):
    rng = np.random.default_rng(21)
    satellites, ram = lfg_samples.default_scenario(rng)
    satellites = satellites[:1]
    satellites[0]["cn0"] = 60.0
    streams = lfg_samples.generate(satellites, ram, 512 * 12, 21)
    words = pack_words(*streams[0])
    truth = lfg_samples.truth(satellites, ram)
    satellite = truth[0]
    config = satellites[0]["components"][0]["code"]
    generator = CodeGenerator(config, ram)
    prompt_power = []
    for offset_chips in (0.0, 3.0):
        start = lfg_samples.nco_start(satellite, 0, 0)
        chip = (start["chip"] + int(offset_chips)) % config.length
        base = generator.base_for_prompt(start["period"], chip, 0)
        state = start_state(base, start["code_frac"], start["carrier"], partial=False)
        total_i = total_q = 0
        for block in range(12):
            window = generator.window(state.code, chips_advanced(state.code_frac, start["code_fw"]))
            burst = Burst(0, 0, block, state, start["car_fw"], start["code_fw"], 16384, False, False, 0, window,
                          tuple(words[8 * block:8 * block + 8]))
            result = run_burst(burst)
            for event in result.events:
                total_i += signed(event.sums[4], 24)
                total_q += signed(event.sums[5], 24)
            state = result.writeback.state
        total_i += signed(state.acc[4], 24)
        total_q += signed(state.acc[5], 24)
        prompt_power.append(total_i ** 2 + total_q ** 2)
    # 60 dB-Hz over 6,144 samples: about 8.5 per sample after one-bit loss and wipe gain
    expected = (8.5 * 6144) ** 2
    assert 0.5 * expected < prompt_power[0] < 2 * expected
    assert prompt_power[1] < 0.05 * prompt_power[0]


def test_specification_block_edge_example():
    """code_fw 0x0666_6666, code_frac 0x3343_3400 and W = 15: no dump, then a dump on sample 0 of the next burst."""
    generator = CodeGenerator(codes.gold_config(np.random.default_rng(8)))
    base = generator.state_at(40, 1023 - 15, 0)
    state = start_state(base, 0x3343_3400, 0, partial=False)
    code_fw = 0x0666_6666
    window = generator.window(base, chips_advanced(state.code_frac, code_fw))
    assert window.wrap and window.wrap_off == 15
    first = run_burst(Burst(0, 0, 0, state, 0, code_fw, 16384, False, False, 0, window, (0,) * 8))
    assert first.dump_sample == -1 and chips_advanced(state.code_frac, code_fw) == 13
    after = first.writeback.state
    assert after.code_frac == 0x0010_0000
    window = generator.window(after.code, chips_advanced(after.code_frac, code_fw))
    assert window.wrap and window.wrap_off == 2
    second = run_burst(Burst(0, 0, 1, after, 0, code_fw, 16384, False, False, 0, window, (0,) * 8))
    assert second.dump_sample == 0
    assert second.events[0].sums == first.writeback.state.acc
