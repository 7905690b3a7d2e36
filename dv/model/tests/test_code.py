import numpy as np
import pytest

from lfg_model import codes
from lfg_model.code import (CodeConfig, CodeGenerator, CodeRam, CodeState, Lfsr, SOURCE_MEMORY, WINDOW_CHIPS,
                            parity)


def ca_prn1():
    return CodeConfig(combine=True, length=1023, lfsr_a=Lfsr(0x204, 0x200, 0x3FF, 1023),
                      lfsr_b=Lfsr(0x3A6, 0x022, 0x3FF, 1023))


def test_ca_example_first_chips():
    assert CodeGenerator(ca_prn1()).primary_chips()[:10] == [1, 1, 0, 0, 1, 0, 0, 0, 0, 0]


def test_ca_code_is_balanced_gold_code():
    chips = CodeGenerator(ca_prn1()).primary_chips()
    assert len(chips) == 1023
    assert sum(chips) == 512


def test_fibonacci_and_galois_steps():
    fib = Lfsr(feedback=0x204, galois=False)
    assert fib.step(0x3FF) == ((0x3FF << 1) | parity(0x3FF & 0x204)) & 0x3FFF
    assert fib.step(0x2001) == 0x0002 | parity(0x2001 & 0x204)
    gal = Lfsr(feedback=0x2A01, galois=True)
    assert gal.step(0b1011) == (0b1011 >> 1) ^ 0x2A01
    assert gal.step(0b1010) == 0b101


@pytest.mark.parametrize("degree,galois", [(10, False), (13, False), (14, True), (13, True)])
def test_maximal_masks_have_full_period(degree, galois):
    rng = np.random.default_rng(degree)
    for mask in codes.maximal_masks(degree, galois, 2, rng):
        assert codes.register_period(mask, degree, galois) == (1 << degree) - 1


def test_reset_length_reloads_register():
    rng = np.random.default_rng(5)
    config = codes.truncated_config(rng, 13, 10230, 8190, 10230)
    generator = CodeGenerator(config)
    table = generator.table()
    assert table[8190][0] == config.lfsr_a.seed and table[8190][2] == 0
    assert table[8189][2] == 8189
    assert table[8191][0] == config.lfsr_a.step(config.lfsr_a.seed)
    assert table[10229][3] == 10229
    short = CodeConfig(combine=False, length=2000, lfsr_a=Lfsr(0x204, 0x200, 0x155, 700))
    rows = CodeGenerator(short).table()
    assert [rows[c][2] for c in (0, 699, 700, 1399, 1400, 1999)] == [0, 699, 0, 699, 0, 599]
    assert rows[700][0] == rows[1400][0] == 0x155


def test_memory_code_bits_and_apb_layout():
    ram = CodeRam()
    rng = np.random.default_rng(2)
    chips = codes.random_chips(rng, 1023)
    ram.load_code(17, chips)
    generator = CodeGenerator(codes.memory_config(1023, 17), ram)
    assert generator.primary_chips() == chips
    words = dict(ram.apb_words(17, 20))
    chip = 300
    apb_word = 8 * (17 + chip // 256) + (chip % 256) // 32
    assert (words[apb_word] >> (chip % 32)) & 1 == chips[chip]


def sequence(generator, state, count):
    values = []
    for _ in range(count):
        values.append(generator.value(state))
        state = generator.step(state)
    return values, state


def reference_chip(generator, period, chip, sec, offset):
    """Chip value at a position computed from the period table, not by stepping."""
    config = generator.config
    total = chip + offset
    periods, chip = divmod(total, config.length)
    sec = (sec + periods) % config.sec_len
    return generator.primary_chips()[chip] ^ ((config.sec_code >> sec) & 1)


@pytest.mark.parametrize("sec_len", [1, 4, 10, 25, 100])
def test_window_crosses_period_with_secondary(sec_len):
    rng = np.random.default_rng(sec_len)
    config = codes.gold_config(rng, sec_len=sec_len, sec_code=codes.random_secondary(rng, sec_len))
    generator = CodeGenerator(config)
    for chip in (0, 1, 2, 3, 900, 1020, 1021, 1022):
        sec = sec_len - 1
        base = generator.state_at(77, chip, sec)
        window = generator.window(base, 130)
        for offset in range(WINDOW_CHIPS):
            assert window.chip(offset) == reference_chip(generator, 77, chip, sec, offset)
        start = (1023 - chip) % 1023
        if 0 < start < WINDOW_CHIPS:
            assert window.wrap and window.wrap_off == start
        else:
            assert not window.wrap and window.wrap_off == 0
        period, next_chip, next_sec = generator.advance(77, chip, sec, 130)
        assert window.next == generator.state_at(period, next_chip, next_sec)


def test_window_next_by_stepping_matches_table():
    rng = np.random.default_rng(9)
    config = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True, sec_len=4,
                                    sec_code=codes.random_secondary(rng, 4))
    generator = CodeGenerator(config)
    state = generator.state_at(0, 10100, 3)
    for _ in range(20):
        window = generator.window(state, 131)
        _, stepped = sequence(generator, state, 131)
        assert window.next == stepped
        state = window.next


def test_seek_reduces_and_crosses_back():
    rng = np.random.default_rng(4)
    config = codes.gold_config(rng, sec_len=20, sec_code=codes.random_secondary(rng, 20))
    generator = CodeGenerator(config)
    assert generator.seek(5, 3, 10, 0) == generator.state_at(10, 3, 3)
    assert generator.seek(1020, 19, 10, 3) == generator.state_at(10, 1021, 19)
    assert generator.seek(1020, 19, 10, 4) == generator.state_at(10, 1022, 19)
    assert generator.seek(0, 0, 0, 1023 * 45 + 7) == generator.state_at(45, 5, 5)
    assert generator.seek(0, 0, 0xFFFFFFFF, 1023) == generator.state_at(0xFFFFFFFF, 1021, 0)
    big = (1 << 40) - 1
    periods, chip = divmod(17 + big, 1023)
    state = generator.seek(17, 2, 5, big)
    expected_chip = chip - 2 if chip >= 2 else chip - 2 + 1023
    assert state.chip == expected_chip


def test_memory_code_registers_stay_zero():
    generator = CodeGenerator(codes.memory_config(1023, 0, 4, 0b0110))
    state = generator.state_at(5, 1021, 3)
    assert state == CodeState(5, 1021, 3)
    window = generator.window(state, 140)
    assert window.next == CodeState(6, 138, 0)
    assert generator.seek(1, 0, 9, 0) == CodeState(8, 1022, 3)


def test_config_checks():
    assert CodeConfig(length=1022).check() == ["code length"]
    assert CodeConfig(length=10231).check() == ["code length"]
    assert CodeConfig(sec_len=0).check() == ["secondary length"]
    assert CodeConfig(sec_len=101).check() == ["secondary length"]
    assert CodeConfig(source=SOURCE_MEMORY, length=1024, mem_base=1019).check() == []
    assert CodeConfig(source=SOURCE_MEMORY, length=1025, mem_base=1020).check() != []
    assert CodeConfig(lfsr_a=Lfsr(reset=7)).check() == ["reset length"]
    assert CodeConfig(lfsr_b=Lfsr(reset=16384)).check() == ["reset length"]


def test_config_round_trip():
    rng = np.random.default_rng(3)
    config = codes.gold_config(rng, galois_b=True, sec_len=25, sec_code=codes.random_secondary(rng, 25))
    assert codes.config_from_dict(codes.config_to_dict(config)) == config
    values = dict(config.registers())
    assert values[0x40] == 0b1010 and values[0x44] == 1023 and values[0x6C] == 25
    memory = codes.memory_config(10230, 984)
    order = memory.registers()
    assert order[0] == (0x40, 0) and order[-1] == (0x40, 1)
