import math

import numpy as np
import pytest

import lfg_samples
from lfg_model.code import RATE_DOWN, RATE_UP, CodeGenerator
from lfg_model.engine import Burst, DumpEvent, LatchEvent, chips_advanced, run_burst, start_state
from lfg_model.loop import (CORDIC_ANGLES, LOCK_BIT_PHASE, SOURCE_BIT_SYNC, COMPONENT_PILOT,
                            LoopConfig, LoopProcessor, cordic_atan, dll_error, gain_register, log2_16, sqrt16)
from lfg_model.ring import pack_words

SAMPLE_RATE = 40.92e6
U = 2 ** 24 / SAMPLE_RATE


def test_spec_gain_examples():
    w = 10 / 0.7845
    assert gain_register(2.4 * w * U) == (51376, 12)
    assert gain_register(1.1 * w * w * 1e-3 * U) == (38420, 19)
    assert gain_register(w ** 3 * 1e-6 * U * 2 ** 16) == (56988, 10)
    assert gain_register(40 * U) == (33587, 11)
    assert gain_register(2 ** 8 / 1540) == (43577, 18)


def test_cordic_angles_table():
    assert CORDIC_ANGLES[0] == 1 << 29
    assert len(CORDIC_ANGLES) == 16


@pytest.mark.parametrize("four_quadrant", [True, False])
def test_cordic_error_bound(four_quadrant):
    rng = np.random.default_rng(1)
    worst = 0
    for _ in range(3000):
        x, y = (int(v) for v in rng.integers(-(1 << 28), 1 << 28, size=2) >> int(rng.integers(0, 27)))
        if x == 0 and y == 0:
            continue
        exact = math.atan2(y, x) / (2 * math.pi)
        seen = cordic_atan(x, y, four_quadrant) / 2 ** 32
        turn = 1.0 if four_quadrant else 0.5
        error = (seen - exact + turn / 2) % turn - turn / 2
        if not four_quadrant:
            assert -0.25 - 2 ** -16 <= seen <= 0.25 + 2 ** -16
        worst = max(worst, abs(error))
    assert worst < 2 ** 15 / 2 ** 32


def test_dll_reciprocal_accuracy():
    rng = np.random.default_rng(2)
    for _ in range(2000):
        early, late = (int(v) for v in rng.integers(0, 1 << 29, size=2) >> int(rng.integers(0, 28)))
        if early + late == 0:
            assert dll_error(early, late) == 0
            continue
        exact = (early - late) / (early + late) * 2 ** 15
        assert abs(dll_error(early, late) - max(-32767, min(32767, exact))) <= 3 + abs(exact) * 2 ** -12


def test_sqrt_and_log_tables():
    for value in (1, 2, 3, 17, 1000, 16384, 65535, 123456789, (1 << 40) - 1):
        assert abs(sqrt16(value) - 16 * math.sqrt(value)) <= max(1, 16 * math.sqrt(value) * 2e-4) + 16
    for value in (1, 2, 3, 1000, 65535, 1 << 20, 999999):
        assert abs(log2_16(value) - 65536 * math.log2(value)) < 8


def dump(chan, period, sums, bank=0, partial=False):
    return DumpEvent(chan, bank, period, partial, tuple(v & 0xFFFFFF for v in sums))


def test_integration_grid_and_partial():
    loop = LoopProcessor(4)
    loop.banks[0][0] = LoopConfig(int_code=2, bit_code=5, bit_start=2)
    loop.init(0, 1000, 0x0666_6666)
    completes = []
    sums = [10] * 10
    completes.append(loop.dump(dump(0, 7, sums, partial=True)).complete)
    for period in range(8, 20):
        completes.append(loop.dump(dump(0, period, sums)).complete)
    # boundaries after periods 9, 13 and 17; the first is cut short by the partial dump
    assert completes == [False, False, False, False, False, False, True, False, False, False, True, False, False]
    assert loop.states[0].prompt_i == 40


def test_bank_change_clears_fll_history():
    loop = LoopProcessor(2)
    for bank in (0, 1):
        loop.banks[1][bank] = LoopConfig(order=1, fll_k1=(1000, 0))
    loop.init(1, 0, 0x0666_6666)
    loop.dump(dump(1, 0, [0] * 10, partial=True))
    loop.dump(dump(1, 1, [0, 0, 0, 0, 1000, 0, 0, 0, 0, 0]))
    rotated = [0, 0, 0, 0, 1000, 100, 0, 0, 0, 0]
    assert loop.dump(dump(1, 2, rotated)).errors["e_f"] > 0
    assert loop.dump(dump(1, 3, rotated, bank=1)).errors["e_f"] == 0
    assert loop.dump(dump(1, 4, [0, 0, 0, 0, 1000, 200, 0, 0, 0, 0], bank=1)).errors["e_f"] > 0


def test_bit_sync_finds_phase():
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(bit_source=SOURCE_BIT_SYNC, bs_threshold=5, int_code=0, bit_code=5)
    loop.init(0, 0, 0x0666_6666)
    loop.states[0].phase_lock = True
    loop.states[0].pli = 0
    rng = np.random.default_rng(3)
    bits = rng.integers(0, 2, size=40)
    bits[1::2] ^= 1
    for period in range(3, 400):
        bit = bits[(period - 7) // 20]
        value = -500 if bit else 500
        loop.dump(dump(0, period, [0, 0, 0, 0, value, 0, 0, 0, 0, 0]))
    state = loop.states[0]
    assert state.bs_found and state.bs_phase == 7
    latch = LatchEvent(0, 0, 0, 0, 0, 0, 0, 0, 0, 0)
    assert loop.latch(latch).lock & LOCK_BIT_PHASE


def test_config_rules():
    assert LoopConfig().check() == []
    assert LoopConfig(order=0).check() == ["PLL order"]
    assert LoopConfig(int_code=3, bit_code=2).check() == ["integration does not divide the bit"]
    assert LoopConfig(int_code=3, bit_code=2, component=COMPONENT_PILOT).check() == []
    assert LoopConfig(lock_on=10, lock_off=9).check() == ["lock-off below lock-on"]
    assert LoopConfig(cn0_window=0).check() == ["C/N0 window"]
    assert dict(LoopConfig().registers())[0x80] == 0x0502
    assert dict(LoopConfig().registers())[0xAC] == 0x10000800


def test_loops_track_generated_signal():
    """Engine and loop models together pull in a 4 Hz and 0.2 chip error on a 60 dB-Hz pilot.

    A 1,023-chip code at 10.23 Mchip/s gives a 0.1 ms period, so 750 loop updates fit in 75 ms."""
    from lfg_model import codes
    rng = np.random.default_rng(5)
    satellites, ram = lfg_samples.default_scenario(rng)
    satellite = dict(satellites[0], mode="bpsk10", cn0=60.0, doppler=-10000.0, doppler_rate=5.0)
    satellite["components"] = [{"code": codes.gold_config(rng), "quadrature": False, "share": 1.0,
                                "periods_per_bit": 0}]
    blocks = 6000
    words = pack_words(*lfg_samples.generate([satellite], ram, 512 * blocks, 5)[0])
    truth = lfg_samples.truth([satellite], ram)[0]
    config = satellite["components"][0]["code"]
    generator = CodeGenerator(config, ram)
    period = 1e-4

    start = lfg_samples.nco_start(truth, 0, 0)
    car_fw = (start["car_fw"] + round(4 / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF
    code_frac = start["code_frac"] + int(0.2 * 2 ** 32)
    base = generator.base_for_prompt(start["period"], start["chip"] + (code_frac >> 32), 0)
    state = start_state(base, code_frac & 0xFFFFFFFF, start["carrier"])
    code_fw = start["code_fw"]

    pll_w = 40 / 0.53
    dll_w = 20 / 0.53
    gain = (1 - 0.25) / 2
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(
        order=2, component=COMPONENT_PILOT, int_code=0, bit_code=0, pll_k1=gain_register(1.414 * pll_w * U),
        pll_k2=gain_register(pll_w ** 2 * period * U), 
        dll_k1=gain_register(1.414 * dll_w * gain * U * 2), dll_k2=gain_register(dll_w ** 2 * period * gain * U * 2),
        aid=gain_register(2 ** 8 * 10.23 / 1575.42), lock_shift=3, cn0_shift=4, cn0_offset=40 * 256,
        cn0_window=7)
    loop.init(0, car_fw, code_fw)
    for block in range(blocks):
        window = generator.window(state.code, chips_advanced(state.code_frac, code_fw))
        result = run_burst(Burst(0, 0, block, state, car_fw, code_fw, 16384, False, False, 0, window,
                                 tuple(words[8 * block:8 * block + 8])))
        state = result.writeback.state
        for event in result.events:
            outcome = loop.event(event)
            if outcome.update:
                car_fw, code_fw = outcome.update.car_fw, outcome.update.code_fw
    final = lfg_samples.nco_start(truth, 0, 512 * blocks)
    # The integrator holds the frequency without the proportional term's phase noise
    integrated = (loop.states[0].freq >> 8) & 0xFFFFFFFF
    doppler_error = (((integrated - final["car_fw"]) + (1 << 31)) % (1 << 32) - (1 << 31)) / 2 ** 32 * SAMPLE_RATE
    prompt = (state.code.chip + 2 + state.code_frac / 2 ** 32) % config.length
    code_error = (prompt - final["chip"] - final["code_frac"] / 2 ** 32 + config.length / 2) % config.length
    code_error -= config.length / 2
    assert abs(doppler_error) < 1.5
    # 4 samples per chip with little code Doppler leaves a few hundredths of a chip of DLL bias
    assert abs(code_error) < 0.1
    assert loop.states[0].phase_lock
    # 60 dB-Hz less about 2 dB of one-bit loss. At 18 dB per integration the moments estimator scatters by
    # several dB over 128 integrations, so this only catches a wrong scale or offset.
    assert 50 < loop.states[0].cn0 / 256 < 66


def test_register_window_and_banks():
    from lfg_model.loop import AID, BS_THR, CN0_CFG, LOCK_CFG, LOCK_THR, LOOP_CFG, LOOP_RESET_VALUES, PLL_K1
    loop = LoopProcessor(2)
    assert loop.reg_read(0, LOOP_CFG) == (0x0502, False)
    assert loop.reg_read(0, AID) == (0x0008_0000, False)
    assert loop.reg_read(0, 0xC0) == (0, True)
    assert loop.reg_write(0, 0xDC, 1)
    for offset, value in ((LOOP_CFG, 0x0500), (LOOP_CFG, 0x3502), (AID, 0x0007_0000), (CN0_CFG, 0x3),
                          (LOCK_THR, 0x0100_0200), (BS_THR, 0)):
        assert loop.reg_write(0, offset, value)
    assert {offset: loop.reg_read(0, offset)[0] for offset in LOOP_RESET_VALUES} == LOOP_RESET_VALUES
    assert not loop.reg_write(0, LOCK_CFG, 0xFFFF_FFFF)
    assert loop.reg_read(0, LOCK_CFG)[0] == 7
    assert not loop.reg_write(0, PLL_K1, 0x1234_5678, strobe=0x4)
    assert loop.reg_read(0, PLL_K1)[0] == 0x0014_0000
    # Writes reach the shadow; a flip makes it active and copies it back
    assert loop.banks[0][1].pll_k1 == (0, 20) and loop.banks[0][0].pll_k1 == (0, 0)
    loop.flip(0)
    assert loop.active[0] == 1 and loop.banks[0][0] == loop.banks[0][1]
    assert loop.banks[0][0] is not loop.banks[0][1]


def test_fll_history_cleared_for_first_integration_after_flip():
    loop = LoopProcessor(1)
    config = LoopConfig(order=2, int_code=2, bit_code=5, fll_k1=(1000, 0))
    loop.banks[0] = [config, LoopConfig(order=2, int_code=2, bit_code=5, fll_k1=(1000, 0))]
    loop.init(0, 0, 0x0666_6666)
    prompt = [0, 0, 0, 0, 1000, 0, 0, 0, 0, 0]
    turned = [0, 0, 0, 0, 1000, 300, 0, 0, 0, 0]
    loop.dump(dump(0, 3, prompt, partial=True))
    for period in range(4, 8):
        outcome = loop.dump(dump(0, period, prompt))
    assert outcome.complete and outcome.errors["e_f"] == 0
    for period in range(8, 12):
        outcome = loop.dump(dump(0, period, turned))
    assert outcome.complete and outcome.errors["e_f"] > 0
    for period in range(12, 16):
        outcome = loop.dump(dump(0, period, prompt, bank=1))
    assert outcome.complete and outcome.errors["e_f"] == 0
    for period in range(16, 20):
        outcome = loop.dump(dump(0, period, turned, bank=1))
    assert outcome.complete and outcome.errors["e_f"] > 0


def test_init_and_saturation():
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(order=2, component=COMPONENT_PILOT, int_code=0, bit_code=0,
                                  pll_k2=(65535, 0), pll_k1=(65535, 0))
    loop.init(0, 0x8000_0000, 0x4400_0000)
    state = loop.states[0]
    assert state.freq == -(1 << 39) and state.code == 0x4400_0000 << 8 and state.pli == 16384
    loop.dump(dump(0, 0, [0] * 10, partial=True))
    # Phase error of -0.45 cycle drives F further down: it stays at the 40-bit limit
    import cmath
    value = 10000 * cmath.exp(-2j * math.pi * 0.45)
    sums = [0, 0, 0, 0, round(value.real), round(value.imag), 0, 0, 0, 0]
    outcome = loop.dump(dump(0, 1, sums))
    assert state.freq == -(1 << 39)
    assert outcome.update.car_fw == 0x8000_0000
    assert loop.hits["F-sat"] and loop.hits["carrier-sat"]


def test_cn0_estimate_follows_snr():
    rng = np.random.default_rng(7)
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(order=1, component=COMPONENT_PILOT, int_code=0, bit_code=0, cn0_window=7)
    loop.init(0, 0, 0x0666_6666)
    loop.dump(dump(0, 0, [0] * 10, partial=True))
    noise = 450.0
    snr = 10 ** (43.0 / 10) * 1e-3
    amplitude = noise * math.sqrt(2 * snr)
    for period in range(1, 129):
        i, q = amplitude + noise * rng.standard_normal(), noise * rng.standard_normal()
        loop.dump(dump(0, period, [0, 0, 0, 0, round(i), round(q), 0, 0, 0, 0]))
    assert abs(loop.states[0].cn0 / 256 - 43.0) < 1.0


@pytest.mark.parametrize("amplitude, noise, window", [(1900, 21, 4), (2660, 25, 4), (300, 30, 7), (60, 20, 2)])
def test_cn0_arithmetic_matches_float_moments(amplitude, noise, window):
    """At 36 dB per integration the noise term is 1/4,000 of the signal, so the estimate rests on exact moments."""
    rng = np.random.default_rng(amplitude)
    loop = LoopProcessor(1)
    config = LoopConfig(cn0_window=window, cn0_offset=0, cn0_on=0, cn0_off=0)
    errors = []
    for trial in range(40):
        state = loop.states[0]
        powers = []
        for k in range(1 << window):
            a = round(amplitude + noise * rng.standard_normal())
            b = round(noise * rng.standard_normal())
            powers.append((a * a + b * b) >> 8)
            loop.cn0_update(state, config, [0, 0, 0, 0, a, b, 0, 0, 0, 0])
        m2 = np.mean(powers)
        m4 = np.mean(np.square(powers, dtype=np.float64))
        signal = math.sqrt(2 * m2 * m2 - m4)
        errors.append(state.cn0 / 256 - 10 * math.log10(signal / (m2 - signal)))
    assert max(abs(error) for error in errors) < 0.03
    assert abs(np.mean(errors)) < 0.015


# Chip-rate change at the switch dump
def switch_dump(chan, period, sums, rate, bank=0):
    return DumpEvent(chan, bank, period, False, tuple(v & 0xFFFFFF for v in sums), switch=True, rate=rate)


def test_rate_switch_without_a_complete_integration_issues_the_converted_last_words():
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(order=2, int_code=2, bit_code=5)
    loop.init(0, 0x1234, 0x0666_6666)
    loop.dump(dump(0, 3, [0] * 10, partial=True))
    outcome = loop.dump(switch_dump(0, 5, [0] * 10, RATE_UP))
    assert not outcome.complete
    assert (outcome.update.car_fw, outcome.update.code_fw) == (0x1234, 0x3FFF_FFFC)
    assert loop.states[0].code == 10 * (0x0666_6666 << 8)


def test_rate_switch_after_a_complete_integration_converts_the_new_word():
    loop = LoopProcessor(1)
    loop.banks[0][0] = LoopConfig(order=2, int_code=0, bit_code=5, dll_k2=(40000, 4), dll_k1=(30000, 6))
    loop.init(0, 0, 0x4000_0000)
    loop.dump(dump(0, 3, [0] * 10, partial=True))
    sums = [0, 0, 3000, 0, 5000, 0, 1000, 0, 0, 0]
    reference = LoopProcessor(1)
    reference.banks[0][0] = loop.banks[0][0]
    reference.init(0, 0, 0x4000_0000)
    reference.dump(dump(0, 3, [0] * 10, partial=True))
    plain = reference.dump(dump(0, 4, sums))
    outcome = loop.dump(switch_dump(0, 4, sums, RATE_DOWN))
    assert outcome.complete and plain.complete
    assert outcome.update.car_fw == plain.update.car_fw
    assert outcome.update.code_fw == (plain.update.code_fw * 0x1999_999A) >> 32
    assert loop.states[0].code == (reference.states[0].code * 0x1999_999A) >> 32
    # the next update without a switch starts from the last words issued
    assert loop.states[0].last_code == outcome.update.code_fw


def test_rate_switch_up_saturates_the_code_integrator():
    loop = LoopProcessor(1)
    loop.init(0, 0, 0x7FFF_FFFF)
    loop.states[0].code = (1 << 38) + 5
    loop.dump(switch_dump(0, 0, [0] * 10, RATE_UP))
    assert loop.states[0].code == (1 << 39) - 1
