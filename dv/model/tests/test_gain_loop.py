import math

import numpy as np
import pytest

import lfg_samples
from lfg_model import regs
from lfg_model.frontend import THRESHOLD_TABLE, load_levels, load_threshold_table
from lfg_model.gain import (GAIN_CFG_RESET, MODE_AUTO, MODE_FROZEN, MODE_MANUAL, GainConfig, GainLoop, Write,
                            interval_fractions, run_closed_loop, settling, window_error)

TARGET = 0x5555 / 65536


def noise(samples, seed, steps=()):
    rng = np.random.default_rng(seed)
    values_i = lfg_samples.to_levels(rng.standard_normal(samples))
    values_q = lfg_samples.to_levels(rng.standard_normal(samples))
    level = np.ones(samples)
    for tick, step_db in steps:
        level[tick:] *= 10 ** (step_db / 20)
    return lfg_samples.apply_level(values_i, level), lfg_samples.apply_level(values_q, level)


class ReferenceLoop:
    """Sample-by-sample reading of the gain loop and the front end, kept apart from the model.

    It holds the port word and the words in flight by tick, counts each sample's magnitude bits as the sample
    arrives and settles a word's windows and writes at its last sample."""

    def __init__(self, config, first_word, writes):
        self.mode, self.n, self.s, self.target, self.low, self.high, self.manual = (
            config.mode, config.window, config.shift, config.target, config.minimum, config.maximum, config.manual)
        self.integ = 128 * 256 + 128
        self.word = 128
        self.port = 128
        self.flight = {}
        self.writes = {write.block: write.config for write in writes}
        self.window_start = first_word
        self.count = 0
        self.windows = []
        self.sent = []
        self.flags = [False, False]
        self.first_word = first_word

    def send(self, word, tick):
        self.sent.append((word, tick))
        self.flight[tick] = word

    def sample(self, tick, value_i, value_q):
        if tick in self.flight:
            self.port = self.flight.pop(tick)
        threshold = math.ceil(4096 * 10 ** ((128 - self.port) / 80))
        bits = int(abs(value_i) >= threshold) + int(abs(value_q) >= threshold)
        self.count += bits
        if tick % 64 == 63:
            self.end_of_word(tick // 64)
        return bits

    def end_of_word(self, w):
        send = w == self.first_word
        if (w - self.window_start + 1) == 1 << self.n:
            if self.mode == MODE_AUTO:
                e = self.target - self.count * 2 ** (9 - self.n)
                u = self.integ + math.floor(e / 2 ** self.s)
                self.integ = max(self.low * 256, min(self.high * 256 + 255, u))
                self.flags[0] |= u < self.low * 256
                self.flags[1] |= u > self.high * 256 + 255
                self.word = self.integ // 256
                send = True
            elif self.mode == MODE_MANUAL:
                self.word = self.manual
                self.integ = self.manual * 256 + 128
            self.windows.append((w, self.count, self.word, self.integ))
            self.window_start = w + 1
            self.count = 0
        if w % 8 == 7 and (w + 1) // 8 in self.writes:
            config = self.writes[(w + 1) // 8]
            self.mode, self.n, self.s, self.target, self.low, self.high, self.manual = (
                config.mode, config.window, config.shift, config.target, config.minimum, config.maximum,
                config.manual)
            if self.mode == MODE_MANUAL:
                self.word = self.manual
                self.integ = self.manual * 256 + 128
            self.window_start = w + 1
            self.count = 0
            send = True
        if send:
            self.send(self.word, 64 * (w + 2))


def reference_run(values_i, values_q, config, first_word, writes):
    reference = ReferenceLoop(config, first_word, writes)
    magnitudes = [reference.sample(64 * first_word + n, int(values_i[n]), int(values_q[n])) for n in range(len(values_i))]
    return reference, magnitudes


def test_specification_update_example():
    assert window_error(0x5555, 3100, 6) == -2955
    assert -2955 >> 5 == -93
    loop = GainLoop(GainConfig(mode=MODE_AUTO))
    assert loop.integrator == 32896
    for expected_integrator, expected_word in ((32803, 128), (32710, 127)):
        for number in range(63):
            assert loop.take(number, 0) == (None, None)
        loop.count = 3100
        window, sent = loop.take(63, 0)
        assert (window.integrator, window.word, sent.word, sent.apply_tick) == (expected_integrator, expected_word,
                                                                              expected_word, 64 * 65)
        loop.start = 0


@pytest.mark.parametrize("error, integrator", [(-1, 32895), (1, 32896), (31, 32896), (32, 32897), (-32, 32895),
                                               (-33, 32894)])
def test_update_rounds_toward_minus_infinity(error, integrator):
    # With N = 9 the count is in units of 2^-16, so the error is TARGET - M
    loop = GainLoop(GainConfig(mode=MODE_AUTO, window=9, target=10000, shift=5))
    loop.count = 10000 - error
    window, _ = loop.take(511, 0)
    assert window.integrator == integrator


def test_register_fields():
    config = GainConfig.from_registers()
    assert (config.mode, config.window, config.shift, config.target) == (MODE_MANUAL, 6, 5, 0x5555)
    assert (config.minimum, config.maximum, config.manual) == (0, 255, 128)
    assert config.registers() == (GAIN_CFG_RESET, 0xFF00, 0x80)
    assert GainConfig(window=10).check() == ["window"] and GainConfig(minimum=9, maximum=8).check() == ["limits"]
    assert GainConfig(mode=3).check() == ["mode"]


def test_error_width_holds_at_the_extremes():
    for window in range(10):
        assert window_error(0, 128 << window, window) == -65536
        assert window_error(0xFFFF, 0, window) == 65535


AUTO = GainConfig(mode=MODE_AUTO)


@pytest.mark.parametrize("case", ["steps", "writes", "limits"])
def test_closed_loop_against_reference(case):
    first_word = 8 * 37
    samples = 64 * 8 * 260
    if case == "steps":
        values = noise(samples, 1, [(64 * 8 * 60, 6.0), (64 * 8 * 150, -6.0)])
        config, writes = AUTO, []
    elif case == "writes":
        # Mid-window changes of window, shift and target, frozen and manual modes and a manual word
        # written in frozen mode
        values = noise(samples, 2, [(64 * 8 * 20, -4.0)])
        config = GainConfig(mode=MODE_AUTO, window=5)
        writes = [Write(37 + 13, GainConfig(mode=MODE_AUTO, window=3, shift=4, target=0x6000)),
                  Write(37 + 50, GainConfig(mode=MODE_FROZEN, window=7, shift=4, target=0x6000)),
                  Write(37 + 80, GainConfig(mode=MODE_FROZEN, window=7, shift=4, target=0x6000, manual=90)),
                  Write(37 + 120, GainConfig(mode=MODE_MANUAL, window=0, manual=90)),
                  Write(37 + 160, GainConfig(mode=MODE_AUTO, window=9, shift=3)),
                  Write(37 + 200, GainConfig(mode=MODE_AUTO, window=6, shift=5, target=0x2000))]
    else:
        values = noise(samples, 3, [(64 * 8 * 30, -12.0), (64 * 8 * 130, 24.0)])
        config = GainConfig(mode=MODE_AUTO, minimum=110, maximum=136, window=4, shift=3)
        writes = []
    loop = GainLoop(config)
    run = run_closed_loop(*values, loop, first_word=first_word, writes=writes)
    reference, magnitudes = reference_run(*values, config, first_word, writes)
    assert [(window.last_word, window.count, window.word, window.integrator) for window in run.windows] == \
        reference.windows
    assert [(item.word, item.apply_tick) for item in run.sent] == reference.sent
    assert list(run.mag_i.astype(int) + run.mag_q.astype(int)) == magnitudes
    assert [loop.sticky_minimum, loop.sticky_maximum] == reference.flags
    assert len(run.windows) >= 30 and len({item.word for item in run.sent}) > 5
    if case == "limits":
        assert loop.sticky_minimum and loop.sticky_maximum
        assert {item.word for item in run.sent} <= set(range(110, 137))


def test_first_word_and_write_on_a_window_end():
    values = noise(64 * 8 * 16, 4)
    writes = [Write(8, GainConfig(mode=MODE_AUTO, window=3))]
    run = run_closed_loop(*values, GainLoop(GainConfig(mode=MODE_AUTO, window=3)), first_word=0, writes=writes)
    # Restart word at 64 (0 + 2); the window of words 56 to 63 ends where the write takes effect, one word
    sent = [(item.decided, item.apply_tick) for item in run.sent]
    assert sent[0] == (0, 128)
    assert sent.count((63, 512 * 8 + 64)) == 1
    assert all(second[1] - first[1] == 512 for first, second in zip(sent[1:], sent[2:]))
    # Sample 127 takes the first word sent and sample 128 the next one
    assert run.words[127] == 128


def test_manual_and_frozen_send_only_at_writes_and_restart():
    values = noise(64 * 8 * 40, 5, [(64 * 8 * 10, 6.0)])
    writes = [Write(20, GainConfig(mode=MODE_FROZEN)), Write(30, GainConfig(mode=MODE_FROZEN, manual=77)),
              Write(35, GainConfig(mode=MODE_MANUAL, manual=77))]
    # A loop made in manual mode with another word takes it at its first window end, which sends nothing
    run = run_closed_loop(*values, GainLoop(GainConfig(mode=MODE_MANUAL, manual=140)), writes=writes)
    assert [(item.word, item.apply_tick) for item in run.sent] == [(128, 128), (140, 512 * 20 + 64),
                                                                  (140, 512 * 30 + 64), (77, 512 * 35 + 64)]
    assert run.words[512 * 35 + 63] == 140 and run.words[512 * 35 + 64] == 77


def settle_case(step_db, seed):
    step = 512 * 8 * 20
    samples = step + 512 * 8 * 210
    values = noise(samples, seed, [(step, step_db)])
    run = run_closed_loop(*values, GainLoop(GainConfig(mode=MODE_AUTO)))
    fractions = interval_fractions(run, step)
    return run, fractions, settling(fractions, step, TARGET), step


@pytest.mark.parametrize("step_db, final_word", [(6.0, 104), (-6.0, 152)])
@pytest.mark.parametrize("seed", [11, 12])
def test_settling_at_default_settings(step_db, final_word, seed):
    run, fractions, settled, step = settle_case(step_db, seed)
    assert settled is not None and settled <= 0.010 * 40.92e6
    assert abs(fractions[-1][1] - TARGET) < 0.02
    assert len(fractions) >= 25
    # The settled word is where the threshold at the stepped level gives a third, 24 words from 128
    assert abs(run.windows[-1].word - final_word) <= 1
    # The first interval after the step is well off target, so the measure sees the step
    assert abs(fractions[0][1] - TARGET) > 0.1


def test_threshold_table_used_by_the_run():
    values = noise(64 * 64, 6)
    table = tuple(value * 2 for value in THRESHOLD_TABLE)
    plain = run_closed_loop(*values, GainLoop())
    doubled = run_closed_loop(*values, GainLoop(), table=table)
    assert plain.mag_i.sum() > 2 * doubled.mag_i.sum()


def test_closed_loop_words_from_the_generator_files(tmp_path):
    assert lfg_samples.main(["--seed", "2", "--ms", "1", "--levels", "--step", "10240:-6", "--out",
                             str(tmp_path)]) == 0
    table = load_threshold_table(tmp_path / "gain_threshold.hex")
    for band in range(2):
        values = load_levels(tmp_path / f"band{band}_levels.hex")
        run = run_closed_loop(*values, GainLoop(GainConfig(mode=MODE_AUTO)), table=table)
        one_bit = [int(line, 16) for line in (tmp_path / f"band{band}.hex").read_text().split()]
        words = run.sample_words()
        assert [word & ((1 << 128) - 1) for word in words] == one_bit
        assert sum(bin(word >> 128).count("1") for word in words) == int(run.mag_i.sum() + run.mag_q.sum())
        assert run.sent[-1].word > 128


def settled_loop(values):
    loop = GainLoop(GainConfig(mode=MODE_AUTO, minimum=20))
    run_closed_loop(*values, loop)
    loop.sticky_maximum = True
    return loop


def test_core_reset_port_values():
    # The port keeps the old word through the reset and takes 128 at 64 (w0 + 2)
    values = noise(64 * 8 * 300, 7, [(0, -6.0)])
    loop = settled_loop(values)
    old_word = loop.word
    assert old_word > 140
    loop.core_reset()
    assert (loop.word, loop.integrator, loop.config, loop.sticky_maximum) == (128, 32896, GainConfig(), False)
    w0 = 8 * 100
    run = run_closed_loop(*noise(64 * 8 * 4, 8, [(0, -6.0)]), loop, first_word=w0, port_word=old_word)
    assert [(item.word, item.apply_tick) for item in run.sent] == [(128, 64 * (w0 + 2))]
    assert set(run.words[:128]) == {old_word} and set(run.words[128:]) == {128}


def test_sample_domain_reset_port_values():
    # The port reads 128 from the reset, the core's word from 64 (w0 + 2) = 128, and the loop carries on
    values = noise(64 * 8 * 300, 9, [(0, 6.0)])
    loop = settled_loop(values)
    word = loop.word
    assert word < 115
    run = run_closed_loop(*noise(64 * 8 * 40, 10, [(0, 6.0)]), loop, first_word=0, port_word=128)
    assert run.sent[0].word == word and run.sent[0].apply_tick == 128
    assert set(run.words[:128]) == {128} and run.words[128] == word
    assert abs(run.windows[-1].word - word) <= 2 and loop.sticky_maximum


def test_write_pending_at_time_lost_applies_at_the_restart():
    loop = settled_loop(noise(64 * 8 * 40, 11))
    run = run_closed_loop(*noise(64 * 8 * 4, 12), loop, first_word=8 * 50,
                          pending=GainConfig(mode=MODE_MANUAL, manual=60))
    assert [(item.word, item.apply_tick) for item in run.sent] == [(60, 64 * (8 * 50 + 2))]
    assert run.words[-1] == 60 and all(window.word == 60 for window in run.windows)


def test_band_page_offsets():
    assert regs.band_page(0, "WIDTH") == 0x240 and regs.band_page(0, "GAIN_CFG") == 0x250
    assert regs.band_page(0, "GAIN_TICK_HI") == 0x270 and regs.band_page(1, "GAIN_STATUS") == 0x29C
    assert regs.band_page(1, "WIDTH") == 0x280
