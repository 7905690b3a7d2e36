import decimal
import hashlib
import math
from decimal import Decimal

import numpy as np
import pytest

import lfg_samples
from lfg_model import codes
from lfg_model.code import CodeGenerator
from lfg_model.engine import DUMP, Burst, EngineState, chips_advanced, run_burst, sample_values, start_state
from lfg_model.floatloop import (ONE_BIT_LOSS, SAMPLE_NOISE, Component, Signal, Tracker, cell_changes,
                                 expected_cn0_dbhz, magnitude_fraction, quantization_loss, thermal_jitter,
                                 threshold_for_fraction, tracking_error, two_bit_gains, two_bit_loss)
from lfg_model.frontend import (GAIN_NOMINAL, LEVEL_SCALE, THRESHOLD, THRESHOLD_TABLE, front_end, gain_db,
                                load_threshold_table, quantize, word_per_sample)
from lfg_model.loop import COMPONENT_PILOT, LoopConfig, LoopProcessor, gain_register
from lfg_model.ring import pack_two_bit_words, pack_words, ring_words, unpack_word
from wipe_reference import wipe_table

# SHA-256 of the one-bit files of seed 4 over 0.5 ms, as the first release's generator wrote them
RELEASE_DIGESTS = {
    "band0.hex": "34324f7f41ec17aaf086edf45bdcbc7961b17571b14800247b14f8af90608c52",
    "band1.hex": "dfb3a94a56c1f819e842f3ca81a2de9f6e1494c8d4ac94344b820e6900c30904",
    "truth.json": "1078d38224a219b253375b1ec1acd0ad69a0d824183354f59621a02667e41dc7",
}


def scenario(seed):
    return lfg_samples.default_scenario(np.random.default_rng(seed))


# Generator
@pytest.mark.parametrize("extra", [[], ["--levels"], ["--step", "2000:6", "--step", "9000:-12:1"]])
def test_one_bit_files_as_released(tmp_path, extra):
    assert lfg_samples.main(["--seed", "4", "--ms", "0.5", "--out", str(tmp_path)] + extra) == 0
    for name in ("band0.hex", "band1.hex"):
        assert hashlib.sha256((tmp_path / name).read_bytes()).hexdigest() == RELEASE_DIGESTS[name]
    if not extra:
        assert hashlib.sha256((tmp_path / "truth.json").read_bytes()).hexdigest() == RELEASE_DIGESTS["truth.json"]


def test_level_file_signs_are_the_one_bit_file(tmp_path):
    assert lfg_samples.main(["--seed", "4", "--ms", "0.2", "--levels", "--step", "1000:-6",
                             "--out", str(tmp_path)]) == 0
    for band in range(2):
        signs = [unpack_word(int(line, 16)) for line in (tmp_path / f"band{band}.hex").read_text().split()]
        sign_i = [bit for word in signs for bit in word[0]]
        sign_q = [bit for word in signs for bit in word[1]]
        words = [int(line, 16) for line in (tmp_path / f"band{band}_levels.hex").read_text().split()]
        assert len(words) == len(sign_i)
        values_i = [(word >> 16) - (1 << 16) if word >> 31 else word >> 16 for word in words]
        values_q = [(word & 0xFFFF) - (1 << 16) if word & 0x8000 else word & 0xFFFF for word in words]
        assert [int(value < 0) for value in values_i] == sign_i
        assert [int(value < 0) for value in values_q] == sign_q


def test_generate_streams_matches_generate():
    satellites, ram = scenario(9)
    one_bit = lfg_samples.generate(satellites, ram, 4096, 9)
    satellites, ram = scenario(9)
    signs, levels = lfg_samples.generate_streams(satellites, ram, 4096, 9)
    for band in range(2):
        assert pack_words(*one_bit[band]) == pack_words(*signs[band])
        assert np.array_equal(signs[band][0], (levels[band][0] < 0).astype(np.uint8))
        assert np.array_equal(signs[band][1], (levels[band][1] < 0).astype(np.uint8))
    with pytest.raises(ValueError):
        lfg_samples.generate_streams(satellites, ram, 4096, 9)


def test_level_scale_and_steps():
    samples = 200_000
    step = 100_000
    satellites, ram = scenario(2)
    _, flat = lfg_samples.generate_streams(satellites, ram, samples, 2)
    satellites, ram = scenario(2)
    _, stepped = lfg_samples.generate_streams(satellites, ram, samples, 2, [(step, 6.0, None), (step, -6.0, 1)])
    for band in range(2):
        values = flat[band][0].astype(float)
        assert abs(np.std(values) / LEVEL_SCALE - 1) < 0.01
        assert np.array_equal(stepped[band][0][:step], flat[band][0][:step])
        after = stepped[band][0][step:].astype(float)
        before = flat[band][0][step:].astype(float)
        ratio = np.sqrt(np.mean(after ** 2) / np.mean(before ** 2))
        expected = 10 ** (6 / 20) if band == 0 else 1.0
        assert abs(ratio - expected) < 1e-4
        factor = 10 ** (6 / 20) if band == 0 else 1.0
        rounded = np.clip(np.rint(flat[band][0][step:] * factor), -32768, 32767)
        assert np.array_equal(stepped[band][0][step:], rounded)


def test_step_option_parsing():
    assert lfg_samples.parse_step("4096:6") == (4096, 6.0, None)
    assert lfg_samples.parse_step("10:-6.5:1") == (10, -6.5, 1)


# Front-end gain law and quantizer
def exact_threshold(word):
    """4096 10^((128 - word) / 80) to 40 digits."""
    with decimal.localcontext() as context:
        context.prec = 40
        return Decimal(4096) * (Decimal(10).ln() * Decimal(128 - word) / 80).exp()


def test_threshold_table_against_exact_values():
    assert gain_db(0) == -32.0 and gain_db(GAIN_NOMINAL) == 0.0 and gain_db(255) == 31.75
    assert (THRESHOLD_TABLE[128], THRESHOLD_TABLE[255], THRESHOLD_TABLE[0]) == (4096, 106, 163065)
    assert THRESHOLD_TABLE[48] == 40960 and THRESHOLD_TABLE[208] == 410
    for word in range(256):
        exact = exact_threshold(word)
        assert THRESHOLD_TABLE[word] - 1 < exact <= THRESHOLD_TABLE[word]
    assert all(second < first for first, second in zip(THRESHOLD_TABLE, THRESHOLD_TABLE[1:]))


def test_threshold_file_is_the_table(tmp_path):
    assert lfg_samples.main(["--seed", "1", "--ms", "0.02", "--levels", "--out", str(tmp_path)]) == 0
    assert load_threshold_table(tmp_path / "gain_threshold.hex") == THRESHOLD_TABLE
    (tmp_path / "short.hex").write_text("1000\n")
    with pytest.raises(ValueError):
        load_threshold_table(tmp_path / "short.hex")


@pytest.mark.parametrize("word", [0, 1, 56, 127, 128, 129, 152, 200, 255])
def test_quantizer_threshold_edges(word):
    edge = int(math.ceil(exact_threshold(word)))
    values = np.array([edge - 1, edge, -(edge - 1), -edge, 0, -1, 32767, -32768])
    sign, magnitude = quantize(values, np.full(len(values), word))
    assert list(sign) == [0, 0, 1, 1, 0, 1, 0, 1]
    assert list(magnitude) == [0, 1, 0, 1, 0, int(1 >= edge), int(32767 >= edge), int(32768 >= edge)]


def test_quantizer_fraction_follows_gain():
    rng = np.random.default_rng(5)
    values = lfg_samples.to_levels(rng.standard_normal(400_000))
    for word in (GAIN_NOMINAL, GAIN_NOMINAL + 24, GAIN_NOMINAL - 24):
        _, magnitude = quantize(values, np.full(len(values), word))
        threshold = THRESHOLD / LEVEL_SCALE / 10 ** (gain_db(word) / 20)
        assert abs(magnitude.mean() - magnitude_fraction(threshold)) < 0.003
    _, magnitude = quantize(values, np.full(len(values), GAIN_NOMINAL))
    assert abs(magnitude.mean() - 1 / 3) < 0.003


def test_front_end_word_per_sample():
    words = word_per_sample([(90, 140), (130, 100), (300, 7)], 100, 64, 128)
    assert list(words[:30]) == [140] * 30 and list(words[30:]) == [100] * 34
    values = np.array([-4000, 4000, 2000, -2000] * 16)
    sign_i, mag_i, sign_q, mag_q = front_end(values, -values, words)
    assert list(sign_i[:4]) == [1, 0, 0, 1] and list(sign_q[:4]) == [0, 1, 1, 0]
    # The threshold is 3,262 at word 140 (+3 dB) and 9,158 at word 100 (-7 dB)
    assert list(mag_i[:4]) == [1, 1, 0, 0] and list(mag_q[:4]) == [1, 1, 0, 0]
    assert list(mag_i[32:36]) == [0, 0, 0, 0]


# Engine weighting
def weighted_scalar_sums(burst, split=-1, start=(0,) * 10):
    """Sample-by-sample correlator sums with the two-bit weights and saturation in groups of eight samples:
    (sums at the dump or at the end of the burst, sums from the dump sample on)."""
    state = burst.state
    cos_table, sin_table = wipe_table()
    step = burst.car_fw - (1 << 32) if burst.car_fw >> 31 else burst.car_fw
    acc = list(start)
    group = [0] * 10
    after = [0] * 10
    for n in range(512):
        word = burst.samples[n // 64]
        weights = word >> 128
        bit = 2 * (n % 64)
        i = (-1 if (word >> bit) & 1 else 1) * (3 if (weights >> bit) & 1 else 1)
        q = (-1 if (word >> (bit + 1)) & 1 else 1) * (3 if (weights >> (bit + 1)) & 1 else 1)
        phase = ((state.car_cycles << 32) + state.car_phase + n * step) % (1 << 32)
        level = int(format((512 * burst.block + n) % 64, "06b")[::-1], 2)
        index = ((phase + (2 * level - 63) * (1 << 20)) % (1 << 32)) >> 27
        wiped_i = i * cos_table[index] + q * sin_table[index]
        wiped_q = q * cos_table[index] - i * sin_table[index]
        prompt = (2 << 32) + state.code_frac + n * burst.code_fw
        for tap, k in enumerate((2, 1, 0, -1, -2)):
            position = prompt + k * burst.spacing * 65536
            replica = -1 if (burst.window.chips >> (position >> 32)) & 1 else 1
            target = after if 0 <= split <= n else group
            target[2 * tap] += wiped_i * replica
            target[2 * tap + 1] += wiped_q * replica
        if n % 8 == 7:
            acc = [min(max(value + add, -(1 << 23)), (1 << 23) - 1) for value, add in zip(acc, group)]
            group = [0] * 10
    return acc, after


def quiet_burst(rng, magnitudes, chip=100, acc=None):
    """A burst on a 1,023-chip code that starts at the given chip, far from the period end by default."""
    generator = CodeGenerator(codes.gold_config(rng))
    base = generator.state_at(0, chip, 0)
    code_fw = 0x0666_6666
    state = start_state(base, 0x1234_5678, int(rng.integers(0, 1 << 62)), partial=False)
    if acc is not None:
        state = EngineState(state.car_cycles, state.car_phase, state.code_frac, base,
                            tuple(value & 0xFFFFFF for value in acc), state.next_epoch, state.partial)
    window = generator.window(base, chips_advanced(state.code_frac, code_fw))
    words = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    if magnitudes is not None:
        words = tuple(word | (magnitude << 128) for word, magnitude in zip(words, magnitudes))
    return Burst(0, 0, 77, state, int(rng.integers(0, 1 << 32)), code_fw, 16384, False, False, 0, window, words)


def test_sample_values_weights():
    signs = (0b0110,) + (0,) * 7
    magnitudes = (0b1100,) + (0,) * 7
    i_values, q_values = sample_values([sign | (magnitude << 128) for sign, magnitude in zip(signs, magnitudes)])
    assert (i_values[0], q_values[0], i_values[1], q_values[1]) == (1, -1, -3, 3)
    assert set(np.abs(i_values[2:])) == {1}


def test_engine_weights_against_scalar_form():
    rng = np.random.default_rng(12)
    magnitudes = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    burst = quiet_burst(rng, magnitudes)
    result = run_burst(burst)
    assert not result.events
    acc = [value - (1 << 24) if value >> 23 else value for value in result.writeback.state.acc]
    assert acc == weighted_scalar_sums(burst)[0]


def test_engine_one_bit_unchanged_and_all_set_triples():
    rng = np.random.default_rng(13)
    burst = quiet_burst(rng, None)
    plain = run_burst(burst).writeback.state.acc
    full_words = tuple(word | (((1 << 128) - 1) << 128) for word in burst.samples)
    full = run_burst(Burst(**{**burst.__dict__, "samples": full_words})).writeback.state.acc
    assert [word & ((1 << 128) - 1) for word in full_words] == list(burst.samples)
    zero = run_burst(Burst(**{**burst.__dict__, "samples": tuple(ring_words(full_words, [(0, 1)]))})).writeback.state.acc
    assert plain == zero
    signed_plain = [value - (1 << 24) if value >> 23 else value for value in plain]
    assert [value - (1 << 24) if value >> 23 else value for value in full] == [3 * value for value in signed_plain]


def all_weighted(burst, sign_bits=None):
    """The burst with every magnitude set, and the signs replaced when given."""
    words = burst.samples if sign_bits is None else sign_bits
    return Burst(**{**burst.__dict__, "samples": tuple(word | (((1 << 128) - 1) << 128) for word in words),
                    "two_bit": 1})


@pytest.mark.parametrize("start", [(1 << 23) - 200, -(1 << 23) + 200])
def test_accumulators_saturate_in_groups(start):
    rng = np.random.default_rng(14)
    burst = all_weighted(quiet_burst(rng, None, acc=[start] * 10))
    result = run_burst(burst)
    acc = [value - (1 << 24) if value >> 23 else value for value in result.writeback.state.acc]
    expected, _ = weighted_scalar_sums(burst, -1, [start] * 10)
    assert acc == expected
    # Saturation must have changed some sums, or the case would not test it
    plain, _ = weighted_scalar_sums(burst, -1, [0] * 10)
    assert any(value != start + change for value, change in zip(acc, plain))


def test_saturation_before_a_dump():
    rng = np.random.default_rng(15)
    start = [(1 << 23) - 200] * 5 + [-(1 << 23) + 200] * 5
    # Chip 1010 with 0.025 chips a sample reaches the period end inside the burst
    burst = all_weighted(quiet_burst(rng, None, chip=1010, acc=start))
    result = run_burst(burst)
    dumps = [event for event in result.events if event.kind == DUMP]
    assert len(dumps) == 1 and dumps[0].two_bit == 1 and result.dump_sample > 0
    expected, after = weighted_scalar_sums(burst, result.dump_sample, start)
    assert [value - (1 << 24) if value >> 23 else value for value in dumps[0].sums] == expected
    assert [value - (1 << 24) if value >> 23 else value for value in result.writeback.state.acc] == after
    plain, _ = weighted_scalar_sums(burst, result.dump_sample, [0] * 10)
    assert any(value != begin + change for value, begin, change in zip(expected, start, plain))


# Quantization loss
def test_two_bit_loss_closed_form():
    assert abs(threshold_for_fraction(1 / 3) - 0.96742) < 1e-4
    assert abs(magnitude_fraction(1.0) - 0.317311) < 1e-6
    assert abs(10 * math.log10(two_bit_loss(1 / 3)) + 0.550) < 0.002
    # The loss is flat about its optimum near one deviation
    best = max(two_bit_loss(fraction / 1000) for fraction in range(200, 500))
    assert two_bit_loss(1 / 3) > 0.999 * best
    assert quantization_loss(1) == ONE_BIT_LOSS
    assert abs(expected_cn0_dbhz(45.0, 2) - expected_cn0_dbhz(45.0, 1) - 1.411) < 0.002


def test_two_bit_gains_by_sampling():
    rng = np.random.default_rng(8)
    x = rng.standard_normal(2_000_000)
    threshold = threshold_for_fraction(1 / 3)
    q = np.sign(x) * np.where(np.abs(x) >= threshold, 3.0, 1.0)
    gain, deviation = two_bit_gains(threshold)
    assert abs(np.mean(x * q) - gain) < 0.005
    assert abs(np.sqrt(np.mean(q * q)) - deviation) < 0.005


def correlation_loss(width, cn0=55.0, samples=1_000_000, seed=3):
    """C/N0 factor measured on generated samples through the front end, against the true signal."""
    rng = np.random.default_rng(seed)
    amplitude = math.sqrt(2 * 10 ** (cn0 / 10) / 40.92e6)
    phase = 2 * np.pi * (0.1 + 1234.5 * np.arange(samples) / 40.92e6)
    chips = 1 - 2 * rng.integers(0, 2, samples // 40 + 1).repeat(40)[:samples]
    signal = amplitude * chips * np.exp(1j * phase)
    total = signal + rng.standard_normal(samples) + 1j * rng.standard_normal(samples)
    values_i, values_q = lfg_samples.to_levels(total.real), lfg_samples.to_levels(total.imag)
    word = GAIN_NOMINAL + round(80 * math.log10(THRESHOLD / LEVEL_SCALE / threshold_for_fraction(1 / 3)))
    sign_i, mag_i, sign_q, mag_q = front_end(values_i, values_q, np.full(samples, word))
    weight = 2 if width == 2 else 0
    q = (1 - 2.0 * sign_i) * (1 + weight * mag_i) + 1j * (1 - 2.0 * sign_q) * (1 + weight * mag_q)
    gain = np.real(np.vdot(signal, q)) / np.vdot(signal, signal).real
    noise = np.mean(np.abs(q - gain * signal) ** 2) / 2
    return gain * gain / noise


def test_quantization_loss_on_generated_samples():
    one_bit = correlation_loss(1)
    two_bit = correlation_loss(2)
    assert abs(10 * math.log10(one_bit / quantization_loss(1))) < 0.25
    assert abs(10 * math.log10(two_bit / quantization_loss(2))) < 0.25
    assert abs(10 * math.log10(two_bit / one_bit) - 10 * math.log10(two_bit_loss() / ONE_BIT_LOSS)) < 0.25


def test_float_tracker_two_bit_prompt_snr():
    def prompts(width):
        signal = Signal(cn0_dbhz=45.0, doppler=1500.0, seed=3, components={0: Component(1.0, 0)}, width=width)
        tracker = Tracker(signal, 0, start_sample=4000)
        values = []

        def keep(events):
            sums = [value - (1 << 24) if value >> 23 else value for value in events[0].sums]
            values.append(complex(sums[4], sums[5]))
            return [type("Outcome", (), {"update": None})()]
        for _ in range(400):
            tracker.step(0, 0, keep)
        return np.array(values[1:])

    for width in (1, 2):
        values = prompts(width)
        _, spread = two_bit_gains(threshold_for_fraction(1 / 3)) if width == 2 else (None, 1.0)
        noise = 2 * (SAMPLE_NOISE * spread) ** 2 * 40920
        snr = (np.mean(np.abs(values) ** 2) - noise) / noise
        assert abs(10 * math.log10(snr / 1e-3) - expected_cn0_dbhz(45.0, width)) < 0.5


def test_ring_writer_width_mode():
    rng = np.random.default_rng(4)
    bits = [rng.integers(0, 2, 64 * 32).astype(np.uint8) for _ in range(4)]
    words = pack_two_bit_words(*bits)
    assert [word & ((1 << 128) - 1) for word in words] == pack_words(bits[0], bits[2])
    assert [word >> 128 for word in words] == pack_words(bits[1], bits[3])
    # Stream from block 10; two-bit from block 11, one-bit again from block 13
    stored = ring_words(words, [(13, 1), (11, 2)], first_word=80)
    for index, word in enumerate(stored):
        block = 10 + index // 8
        assert word == (words[index] if block in (11, 12) else words[index] & ((1 << 128) - 1))
    assert ring_words(words, [], width=2) == words


def test_thermal_jitter_per_width():
    one_bit = thermal_jitter(10.0, 1e-3, 45.0)
    assert thermal_jitter(10.0, 1e-3, 45.0, width=1) == pytest.approx(one_bit, rel=1e-12)
    two_bit = thermal_jitter(10.0, 1e-3, 45.0, width=2)
    # Closed form with C/N0 = 10^4.5 times the two-bit loss
    cn0 = 10 ** 4.5 * two_bit_loss()
    assert two_bit == pytest.approx(math.sqrt(10 / cn0 * (1 + 1 / (2e-3 * cn0))) / (2 * math.pi), rel=1e-12)
    assert two_bit < one_bit


class Update:
    update = None


def float_cn0_estimates(width, cn0=45.0, windows=6, seed=21):
    """C/N0 estimates of the bit-exact loop processor on the float model's sums, NCOs held on the truth."""
    loop = LoopProcessor(1)
    # c = 6 for a 1 ms prompt, the rule of the specification, with the width's extra bit in the loop
    loop.banks[0][0] = LoopConfig(component=COMPONENT_PILOT, int_code=0, bit_code=0, cn0_shift=6, cn0_window=7)
    signal = Signal(cn0_dbhz=cn0, doppler=700.0, seed=seed, components={0: Component(0.0, 0), 1: Component(1.0, 0)},
                    width=width)
    tracker = Tracker(signal, 0, start_sample=4000)
    loop.init(0, *tracker.start_words())
    estimates = []

    def submit(events):
        loop.event(events[0])
        if loop.states[0].n == 0 and not events[0].partial:
            estimates.append(loop.states[0].cn0 / 256)
        return [Update()]
    for _ in range(1 + 128 * windows):
        tracker.step(0, COMPONENT_PILOT, submit)
    return estimates


def test_cn0_estimate_per_width_against_the_float_figure():
    results = {}
    for width in (1, 2):
        estimates = float_cn0_estimates(width)
        assert len(estimates) == 6
        results[width] = float(np.mean(estimates))
        assert abs(results[width] - expected_cn0_dbhz(45.0, width)) < 0.5
    assert abs(results[2] - results[1] - 1.41) < 0.5


def test_closed_loop_two_bit_jitter():
    loop = LoopProcessor(1)
    w = 10 / 0.53
    u = 2 ** 24 / 40.92e6
    config = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=0, bit_code=0,
                        pll_k1=gain_register(1.414 * w * u), pll_k2=gain_register(w * w * 1e-3 * u),
                        dll_k1=gain_register(1.414 * (1 / 0.53) * 0.375 * u * 2),
                        dll_k2=gain_register((1 / 0.53) ** 2 * 1e-3 * 0.375 * u * 2),
                        aid=gain_register(2 ** 8 / 1540), cn0_shift=6)
    loop.banks[0] = [config, config]
    signal = Signal(cn0_dbhz=45.0, doppler=-900.0, seed=12, components={0: Component(0.0, 0), 1: Component(1.0, 0)},
                    width=2)
    tracker = Tracker(signal, 0, frequency_error=3.0, phase_error=0.1, start_sample=4000)
    loop.init(0, *tracker.start_words())
    for _ in range(1200):
        tracker.step(0, COMPONENT_PILOT, lambda events: [loop.event(event) for event in events])
    rms, slips = tracking_error(tracker.truths, 400, 800, 1.0)
    assert slips == 0 and cell_changes(tracker.truths, 400, 1.0) == 0
    assert rms < 1.3 * thermal_jitter(10.0, 1e-3, 45.0, width=2)
    assert loop.states[0].phase_lock and loop.states[0].wid == 1
