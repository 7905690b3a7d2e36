import numpy as np
import pytest

from lfg_model import codes
from lfg_model.code import (RATE_DOWN, RATE_SAME, RATE_UP, BankSwitch, CodeGenerator, CodeRam, convert_code_word,
                            first_switch_period, rate_change, switch_advance, switched_window, target_period,
                            target_sec)
from lfg_model.engine import (DUMP, LATCH, WIPE_COS, WIPE_SIN, Burst, BurstSwitch, dump_sample, run_burst, signed,
                              start_state, wipe_index)



# Target period and secondary index
def test_worked_example_of_the_target_period():
    assert target_period(1003, 7, 20, 10) == 1007


@pytest.mark.parametrize("p0,start,old,new,expected", [
    (1007, 7, 20, 10, 1007), (1008, 7, 20, 10, 1027), (100, 0, 1, 1, 100), (101, 0, 4, 5, 120),
    (3, 5, 2, 2, 3), (5, 1, 10, 20, 21)])
def test_target_period_is_the_first_common_start(p0, start, old, new, expected):
    target = target_period(p0, start, old, new)
    assert target == expected
    assert (target - start) % old == 0 and (target - start) % new == 0
    assert 0 <= target - p0 < 20


def test_target_period_wraps_modulo_2_32():
    target = target_period(0xFFFF_FFFE, 0, 4, 1)
    assert target == 0


def test_first_period_after_the_stamp():
    length = 1023
    # Period start well ahead of the prompt
    assert first_switch_period(_state(7, 500), 0, 0x0666_6666, length) == 8
    # Start two chips ahead of the base: dumped at sample 0 only when the previous prompt was before it
    assert first_switch_period(_state(7, 1021), 0x0100_0000, 0x0666_6666, length) == 8
    assert first_switch_period(_state(7, 1021), 0x0700_0000, 0x0666_6666, length) == 9
    # Start one chip ahead: the block before dumped it
    assert first_switch_period(_state(7, 1022), 0, 0x0666_6666, length) == 9


def _state(period, chip):
    return CodeGenerator(codes.gold_config(np.random.default_rng(1))).state_at(period, chip, 0)


def test_secondary_index_of_the_target():
    assert target_sec(5, 5, 4, 1007) == 0
    assert target_sec(5, 5, 2, 1007) == 3
    assert target_sec(5, 4, 2, 1007) == 1007 % 4


# Chip-rate conversion
def test_code_word_conversion():
    assert rate_change(0, 2) == RATE_UP and rate_change(2, 1) == RATE_DOWN and rate_change(0, 1) == RATE_SAME
    assert convert_code_word(0x0666_6666, RATE_UP) == 0x3FFF_FFFC
    assert convert_code_word(0x0700_0000, RATE_UP) == 0x4400_0000
    assert convert_code_word(0x4000_0000, RATE_DOWN) == 0x0666_6666
    assert convert_code_word(0x1234_5678, RATE_SAME) == 0x1234_5678


def test_switch_advance_adds_both_words():
    frac, chips = switch_advance(0x8000_0000, 0x0666_6666, 0x4000_0000, 100)
    total = 0x8000_0000 + 100 * 0x0666_6666 + 412 * 0x4000_0000
    assert (frac, chips) == (total & 0xFFFF_FFFF, total >> 32)


# Switched window
@pytest.fixture
def banks():
    rng = np.random.default_rng(4)
    old = CodeGenerator(codes.gold_config(rng, sec_len=5, sec_code=0b10110))
    ram = CodeRam()
    ram.load_code(40, codes.random_chips(rng, 2046))
    new = CodeGenerator(codes.memory_config(2046, 40, sec_len=4, sec_code=0b0110), ram)
    return old, new


def test_switched_window_chips_come_from_each_bank(banks):
    old, new = banks
    switch = BankSwitch(1007, 3)
    base = old.state_at(1006, 1023 - 50, 2)
    window = switched_window(old, new, base, 120, switch)
    assert window.switched and window.wrap and window.wrap_off == 50
    plain = old.window(base, 0)
    for offset in range(50):
        assert window.chip(offset) == plain.chip(offset)
    state = new.period_start(1007, 3)
    for offset in range(50, 160):
        assert window.chip(offset) == new.value(state)
        state = new.step(state)
    assert window.old_next == plain.chip(50)
    assert window.new_prev == new.value(new.state_at(1006, 2045, 2))
    assert window.next == new.state_at(1007, 70, 3)


def test_switched_window_before_the_target_is_the_old_window(banks):
    old, new = banks
    base = old.state_at(1005, 1023 - 50, 2)
    window = switched_window(old, new, base, 120, BankSwitch(1007, 3))
    plain = old.window(base, 120)
    assert not window.switched
    assert (window.chips, window.wrap, window.wrap_off, window.next) == (plain.chips, plain.wrap, plain.wrap_off,
                                                                        plain.next)


def test_switched_window_next_base_on_the_first_new_chip(banks):
    old, new = banks
    base = old.state_at(1006, 1023 - 30, 2)
    window = switched_window(old, new, base, 30, BankSwitch(1007, 0))
    assert window.next == new.period_start(1007, 0)
    before = switched_window(old, new, base, 29, BankSwitch(1007, 0))
    assert before.next == old.state_at(1006, 1022, 2)


# Engine across the switch
def scalar_switch_sums(burst, split, old, new, switch):
    """Sample by sample, with every chip taken from its own bank's sequence rather than from the window."""
    state = burst.state
    window = burst.window
    start = window.wrap_off
    step = signed(burst.car_fw, 32)
    v2 = burst.sw.code_fw if burst.sw.rate != RATE_SAME else burst.code_fw
    old_states = [state.code]
    for _ in range(200):
        old_states.append(old.step(old_states[-1]))
    before = [0] * 10
    after = [0] * 10
    position = (2 << 32) + state.code_frac
    for n in range(512):
        if n > 0:
            position += v2 if 0 <= split < n else burst.code_fw
        word = burst.samples[n // 64]
        i = -1 if (word >> (2 * (n % 64))) & 1 else 1
        q = -1 if (word >> (2 * (n % 64) + 1)) & 1 else 1
        carrier = ((state.car_cycles << 32) + state.car_phase + n * step) % (1 << 64)
        index = int(wipe_index(np.array([carrier], dtype=np.uint64), np.array([n], dtype=np.uint64))[0])
        wi = i * WIPE_COS[index] + q * WIPE_SIN[index]
        wq = q * WIPE_COS[index] - i * WIPE_SIN[index]
        later = (position >> 32) >= start
        spacing = burst.sw.spacing if later else burst.spacing
        boc = burst.sw.boc if later else burst.boc
        sums = after if 0 <= split <= n else before
        for tap, k in enumerate((2, 1, 0, -1, -2)):
            x = position + k * spacing * 65536
            offset = x >> 32
            if later:
                if offset >= start:
                    code = new.state_at(switch.period, offset - start, switch.sec)
                else:
                    code = new.state_at(switch.period - 1, new.config.length - 1,
                                        (switch.sec - 1) % new.config.sec_len)
                chip = new.value(code)
            else:
                chip = old.value(old_states[offset])
            if boc:
                chip ^= (x >> 31) & 1
            r = -1 if chip else 1
            sums[2 * tap] += wi * r
            sums[2 * tap + 1] += wq * r
    return before, after


def switch_burst(rng, old, new, chip, code_fw, rate, new_spacing, new_boc, code_frac=None, latch_off=None):
    switch = BankSwitch(1007, 1)
    base = old.state_at(1006, chip, 2)
    code_frac = int(rng.integers(0, 1 << 32)) if code_frac is None else code_frac
    state = start_state(base, code_frac, int(rng.integers(0, 1 << 63)) * 2, next_epoch=9, partial=False)
    code_fw2 = convert_code_word(code_fw, rate)
    samples = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    probe = Burst(3, 0, 77, state, int(rng.integers(0, 1 << 32)), code_fw, int(rng.integers(3277, 32769)),
                  bool(rng.integers(2)), latch_off is not None, latch_off or 0,
                  switched_window(old, new, base, 0, switch), samples,
                  BurstSwitch(1, new_spacing, new_boc, rate, code_fw2))
    split = dump_sample(probe)
    if split >= 0 and rate != RATE_SAME:
        _, advance = switch_advance(code_frac, code_fw, code_fw2, split)
    else:
        advance = (code_frac + 512 * code_fw) >> 32
    window = switched_window(old, new, base, advance, switch)
    return Burst(**{**probe.__dict__, "window": window}), switch


@pytest.mark.parametrize("seed,rate", [(0, RATE_SAME), (1, RATE_SAME), (2, RATE_UP), (3, RATE_UP),
                                       (4, RATE_DOWN), (5, RATE_SAME)])
def test_switch_burst_matches_scalar_form(banks, seed, rate):
    old, new = banks
    rng = np.random.default_rng(seed)
    code_fw = {RATE_SAME: 0x0666_6666, RATE_UP: 0x0666_6666, RATE_DOWN: 0x4000_0000}[rate]
    chip = 1023 - int(rng.integers(3, 12 if rate != RATE_DOWN else 100))
    burst, switch = switch_burst(rng, old, new, chip, code_fw, rate, int(rng.integers(3277, 32769)),
                                 bool(rng.integers(2)))
    result = run_burst(burst)
    assert result.dump_sample >= 0
    before, after = scalar_switch_sums(burst, result.dump_sample, old, new, switch)
    dump = next(event for event in result.events if event.kind == DUMP)
    assert [signed(v, 24) for v in dump.sums] == before
    assert [signed(v, 24) for v in result.writeback.state.acc] == after
    assert dump.switch and dump.bank == 0 and dump.period == 1006 and dump.rate == rate
    assert result.writeback.sw_dump


def test_rate_change_end_of_burst(banks):
    old, new = banks
    rng = np.random.default_rng(8)
    burst, _ = switch_burst(rng, old, new, 1013, 0x0666_6666, RATE_UP, 16384, False, code_frac=0x1000_0000)
    result = run_burst(burst)
    n_d = result.dump_sample
    frac, chips = switch_advance(0x1000_0000, 0x0666_6666, 0x3FFF_FFFC, n_d)
    assert result.writeback.state.code_frac == frac
    assert burst.window.advance == chips
    assert result.writeback.state.code == new.state_at(1007, chips - 10, 1)


def test_latch_on_the_switch_dump_sample_carries_the_new_bank_and_v2(banks):
    old, new = banks
    rng = np.random.default_rng(9)
    probe, _ = switch_burst(rng, old, new, 1013, 0x0666_6666, RATE_UP, 16384, False, code_frac=0x1000_0000)
    n_d = run_burst(probe).dump_sample
    burst, _ = switch_burst(np.random.default_rng(9), old, new, 1013, 0x0666_6666, RATE_UP, 16384, False,
                            code_frac=0x1000_0000, latch_off=n_d)
    result = run_burst(burst)
    assert [event.kind for event in result.events] == [DUMP, LATCH]
    latch = result.events[1]
    assert latch.bank == 1 and latch.code_fw == 0x3FFF_FFFC
    assert (latch.code_period, latch.chip) == (1007, 0)
    early, _ = switch_burst(np.random.default_rng(9), old, new, 1013, 0x0666_6666, RATE_UP, 16384, False,
                            code_frac=0x1000_0000, latch_off=n_d - 1)
    latch = run_burst(early).events[0]
    assert latch.kind == LATCH and latch.bank == 0 and latch.code_fw == 0x0666_6666
    assert (latch.code_period, latch.chip) == (1006, 1022)


def test_switch_to_the_same_configuration_changes_no_sum():
    rng = np.random.default_rng(12)
    generator = CodeGenerator(codes.gold_config(rng, sec_len=5, sec_code=0b10110))
    switch = BankSwitch(1007, 3)
    base = generator.state_at(1006, 1010, 2)
    state = start_state(base, 0x4000_0000, 0, partial=False)
    samples = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    advance = (0x4000_0000 + 512 * 0x0666_6666) >> 32
    plain = Burst(3, 0, 5, state, 0x1234, 0x0666_6666, 9000, True, False, 0, generator.window(base, advance),
                  samples)
    switched = Burst(**{**plain.__dict__, "window": switched_window(generator, generator, base, advance, switch),
                        "sw": BurstSwitch(1, 9000, True)})
    first, second = run_burst(plain), run_burst(switched)
    assert first.events[0].sums == second.events[0].sums
    assert first.writeback.state == second.writeback.state
    assert second.events[0].switch and not first.events[0].switch


def test_burst_after_the_switch_dump_is_all_new(banks):
    """Window base two chips before p_t, prompt already on chip 0: every sample uses the new spacing."""
    old, new = banks
    rng = np.random.default_rng(3)
    switch = BankSwitch(1007, 1)
    base = old.state_at(1006, 1021, 2)
    state = start_state(base, 0x0700_0000, 0, partial=False)
    samples = tuple(int.from_bytes(rng.bytes(16), "little") for _ in range(8))
    advance = (0x0700_0000 + 512 * 0x0666_6666) >> 32
    window = switched_window(old, new, base, advance, switch)
    burst = Burst(3, 0, 5, state, 0, 0x0666_6666, 30000, False, True, 0, window, samples,
                  BurstSwitch(1, 5000, True))
    result = run_burst(burst)
    assert result.dump_sample == -1
    latch = result.events[0]
    assert latch.bank == 1 and (latch.code_period, latch.chip) == (1007, 0)
    before, _ = scalar_switch_sums(burst, -1, old, new, switch)
    assert [signed(v, 24) for v in result.writeback.state.acc] == before
