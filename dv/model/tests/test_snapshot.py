import random

import pytest

import lfg_samples
from lfg_model import codes, records, regs
from lfg_model.code import CodeGenerator, CodeRam
from lfg_model.engine import MASK32, MASK64, EngineState, signed
from lfg_model.loop import LoopProcessor, LoopState
from lfg_model.meas import EpochGrid, StateImage
from lfg_model.ring import pack_words
from lfg_model.snapshot import (Image, Restore, Snapshot, SnapshotChain, handover_image, load_loop, pack_loop,
                                restore_state, snapshot_image, snapshot_record, unpack_loop)
from lfg_model.top import ChannelPlan, MODE_NAMES, Script, loop_config, truth_image

LOOP_FIELDS = ("freq", "rate", "code", "n", "base", "pli", "cn0", "slips", "sp_cnt", "bs_phase", "bs_found",
               "phase_lock", "signal_present", "side_peak", "last_bank", "sign", "sign_ok", "prev_i", "prev_q",
               "prompt_i", "prev_ok", "prompt_q", "pscale", "s2", "s4", "hist", "wid", "cn0_wait", "ilen")


def random_loop_state(rng):
    state = LoopState()
    state.freq = rng.randrange(-(1 << 39), 1 << 39)
    state.rate = rng.randrange(-(1 << 39), 1 << 39)
    state.code = rng.randrange(-(1 << 39), 1 << 39)
    state.n = rng.randrange(256)
    state.base = rng.randrange(1 << 32)
    state.pli = rng.randrange(1 << 16)
    state.cn0 = rng.randrange(1 << 16)
    state.slips = rng.randrange(1 << 16)
    state.sp_cnt = rng.randrange(16)
    state.bs_phase = rng.randrange(20)
    for name in ("bs_found", "phase_lock", "signal_present", "side_peak", "sign_ok", "prev_ok"):
        setattr(state, name, bool(rng.randrange(2)))
    state.last_bank = rng.randrange(2)
    state.sign = rng.randrange(2)
    state.prev_i = rng.randrange(-(1 << 15), 1 << 15)
    state.prev_q = rng.randrange(-(1 << 15), 1 << 15)
    state.prompt_i = rng.randrange(-(1 << 23), 1 << 23)
    state.prompt_q = rng.randrange(-(1 << 23), 1 << 23)
    state.pscale = rng.randrange(4)
    state.s2 = rng.randrange(1 << 24)
    state.s4 = rng.randrange(1 << 40)
    state.hist = [rng.randrange(256) for _ in range(20)]
    state.wid = rng.randrange(2)
    state.cn0_wait = bool(rng.randrange(2))
    state.ilen = rng.randrange(6)
    return state


def test_loop_image_round_trip():
    rng = random.Random(3)
    for _ in range(200):
        state = random_loop_state(rng)
        words = pack_loop(state)
        assert len(words) == 20 and all(0 <= word <= MASK32 for word in words)
        assert words[17] >> 5 == 0 and words[18:] == [0, 0]
        back = unpack_loop(words)
        assert {name: getattr(back, name) for name in LOOP_FIELDS} == {
            name: getattr(state, name) for name in LOOP_FIELDS}


def test_loop_image_bit_positions():
    state = LoopState()
    state.freq = -1
    state.rate = 1 << 32
    state.code = (1 << 39) - 1
    state.n = 0xA5
    state.phase_lock = True
    state.last_bank = 1
    state.prompt_i = -2
    state.prev_ok = True
    state.s4 = 0xAB_1234_5678
    state.hist[5] = 0x7F
    state.hist[19] = 0xFF
    words = pack_loop(state)
    assert words[0] == MASK32 and words[1] == 0 and words[2] == MASK32
    assert words[3] == 0xFF | (0x01 << 8) | (0x7F << 16) | (0xA5 << 24)
    assert words[6] == (1 << 26) | (1 << 29)
    assert words[8] == 0xFFFFFE | (1 << 24)
    assert words[10] == 0xAB << 24 and words[11] == 0x1234_5678
    assert words[13] == 0x7F << 8 and words[16] == 0xFF << 24


def test_load_clears_history_flags_and_sums():
    rng = random.Random(9)
    state = random_loop_state(rng)
    state.prev_ok = state.sign_ok = True
    loop = LoopProcessor(channels=4)
    loop.states[2].acc = [5] * 10
    loop.states[2].cnt = 3
    load_loop(loop, 2, pack_loop(state), 0x1234, 0x0666_6666)
    loaded = loop.states[2]
    assert not loaded.prev_ok and not loaded.sign_ok and loaded.acc == [0] * 10 and loaded.cnt == 0
    assert not loaded.acc_ok
    assert (loaded.freq, loaded.pli, loaded.slips, loaded.hist) == (state.freq, state.pli, state.slips, state.hist)


def test_image_words_and_record():
    image = StateImage(t_src=(1 << 48) - 512, car_phase=0x89AB_CDEF, car_cycles=0xFFFF_FFFE, chip=10229,
                       code_frac=0x8000_0000, period=0x1234_5678, sec=99, car_fw=0xFFFF_0000, code_fw=0x0666_6666,
                       next_epoch=77)
    loop = list(range(1, 18)) + [0, 0, 0]
    full = Image(image, loop)
    words = full.words()
    assert len(words) == 32 and words[11] == 1 and words[12:] == loop
    assert words[:11] == image.words()
    assert Image.from_words(words) == full
    bare = Image(image)
    assert bare.words()[11:] == [0] * 21 and Image.from_words(bare.words()).loop is None
    beats = snapshot_record(94, records.SNAP_HANDOVER, (1 << 39) - 1, full, state=1)
    assert len(beats) == 9
    assert beats[0] == 0x2 | (1 << 4) | (1 << 7) | (94 << 8) | (2 << 16) | (((1 << 39) - 1) << 24)
    assert beats[3] >> 96 == 1 and beats[4] & MASK32 == 1 and beats[8] >> 32 == 0
    decoded = records.decode_snapshot(beats)
    assert decoded["image"] == words and decoded["source"] == 2


def test_snapshot_prompt_crosses_a_period():
    config = codes.memory_config(1023, 0, 5, 0b10110)
    generator = CodeGenerator(config, CodeRam())
    for chip, sec in ((1021, 4), (1022, 2), (0, 0), (500, 3)):
        base = generator.state_at(700, chip, sec)
        image = snapshot_image(generator, EngineState(code=base, next_epoch=3), 5, 6, 40).state
        expected = generator.advance(700, chip, sec, 2)
        assert (image.period, image.chip, image.sec) == expected
        assert image.t_src == 40 * 512 and image.next_epoch == 3
        restored = restore_state(generator, Image(image), 40, 9)
        assert restored.code == base and restored.partial and restored.next_epoch == 9


def test_restore_propagation_is_exact():
    config = codes.memory_config(10230, 0, 10, 0x2AB)
    generator = CodeGenerator(config, CodeRam())
    image = StateImage(t_src=1000, car_phase=0xF000_0000, car_cycles=5, chip=10229, code_frac=0xC000_0000,
                       period=7, sec=9, car_fw=(-123_456_789) & MASK32, code_fw=0x4000_0000)
    block = 4000
    state = restore_state(generator, Image(image), block, 0)
    distance = 512 * block - 1000
    carrier = ((5 << 32) + 0xF000_0000 + distance * -123_456_789) & MASK64
    assert state.carrier == carrier
    position = (10229 << 32) + 0xC000_0000 + distance * 0x4000_0000
    chips = position >> 32
    prompt = (7 + (chips // 10230), chips % 10230, (9 + chips // 10230) % 10)
    assert state.code_frac == position & MASK32
    assert generator.advance(state.code.period, state.code.chip, state.code.sec, 2) == prompt
    with pytest.raises(ValueError):
        restore_state(generator, Image(image), 0, 0)


def test_handover_image():
    image = handover_image(512 * 37, 1023, 52_480 * 3, aid=(0x3B05, 16), period=12)
    assert (image.chip, image.code_frac, image.period, image.sec) == (511, 1 << 31, 12, 0)
    assert image.car_fw == 157_440 and (image.car_phase, image.car_cycles) == (0, 0)
    assert image.code_fw == 0x0666_6666 + ((157_440 * 0x3B05) >> 16)
    assert handover_image(0, 0, (-52_480) & MASK32, code_nom=10, aid=(0xFFFF, 8)).code_fw == 0
    assert handover_image(0, 0, 52_480, code_nom=0x43FF_FFFF, aid=(0xFFFF, 8)).code_fw == 0x4400_0000


@pytest.fixture(scope="module")
def tracked():
    """One satellite tracked on two channels, with snapshots and restores of both."""
    rng = __import__("numpy").random.default_rng(5)
    satellites, ram = lfg_samples.default_scenario(rng)
    blocks = 2800
    streams = lfg_samples.generate(satellites, ram, 512 * blocks, 5)
    words = [pack_words(*stream) for stream in streams]
    truth = {"satellites": lfg_samples.truth(satellites, ram)}
    item = next(s for s in truth["satellites"] if s["name"] == "L1CA-A")
    config = codes.config_from_dict(item["components"][0]["code"])
    loop = loop_config(item["mode"], 0, 1.0, 20)
    grid = EpochGrid(first=10_000, period=40_920)

    def plan(chan, block):
        image = truth_image(item, 0, 512 * block - 3000, lfg_samples.nco_start)
        return ChannelPlan(chan=chan, band=0, engine=0, mode=MODE_NAMES["bpsk1"], spacing=16384, code=config,
                           loop=loop, image=image, block=block)

    requests = [Snapshot(3, 2000), Restore(3, 2400, snapshot=(3, 2000)), Snapshot(3, 2400),
                Restore(6, 2600, snapshot=(3, 2000)), Snapshot(6, 2601)]
    chain = SnapshotChain(words, ram, grid, [plan(3, 10), plan(6, 30)], requests)
    chain.run(blocks - 1)
    return chain, grid


def test_restored_state_is_the_propagated_snapshot(tracked):
    chain, _ = tracked
    source = chain.images[(3, 2000)]
    after = chain.images[(3, 2400)]
    distance = 512 * 400
    carrier = ((source.state.car_cycles << 32) + source.state.car_phase
               + distance * signed(source.state.car_fw, 32)) & MASK64
    assert (after.state.car_cycles << 32) + after.state.car_phase == carrier
    assert (after.state.car_fw, after.state.code_fw) == (source.state.car_fw, source.state.code_fw)
    position = (source.state.chip << 32) + source.state.code_frac + distance * source.state.code_fw
    assert after.state.code_frac == position & MASK32
    assert after.state.chip == (position >> 32) % 1023
    assert after.state.period == source.state.period + (position >> 32) // 1023
    assert after.state.next_epoch == chain.grid.first_at_or_after(512 * 2400)
    # The loop state read straight after the restore is the image with the history flags cleared
    loaded = unpack_loop(after.loop)
    original = unpack_loop(source.loop)
    assert not loaded.prev_ok and not loaded.sign_ok
    assert (loaded.freq, loaded.rate, loaded.code, loaded.pli, loaded.hist) == (
        original.freq, original.rate, original.code, original.pli, original.hist)
    assert original.signal_present and loaded.signal_present and loaded.cn0 == original.cn0


def test_restore_keeps_records_flowing(tracked):
    chain, grid = tracked
    for chan, first in ((3, 10), (6, 30)):
        epochs = sorted(chain.runs[chan].observables)
        assert epochs == list(range(grid.first_at_or_after(512 * first), epochs[-1] + 1))
        assert grid.tick(epochs[-1]) >> 9 >= 2700
    dumps = chain.runs[6].dumps
    assert any(block >= 2600 for block, _, _ in dumps)
    assert "R 6 2600" in chain.trace
    record = chain.snapshot_records()[-1]
    assert len(record) == 9 and records.decode_snapshot(record)["block"] == 2601


def test_accumulator_invariant(tracked):
    chain, _ = tracked
    assert chain.check_invariant() >= 60
    run = chain.runs[6]
    epoch = max(run.observables)
    saved = dict(run.observables[epoch])
    run.observables[epoch]["car_phase"] = (saved["car_phase"] + 1) & MASK32
    try:
        with pytest.raises(AssertionError):
            chain.check_invariant()
    finally:
        run.observables[epoch] = saved


def test_dumps_equal_periods_across_restores(tracked):
    chain, _ = tracked
    assert chain.check_dump_count() >= 60
    # A dump made twice must show at the next latch
    run = chain.runs[6]
    middle = len(run.dumps) // 2
    run.dumps.insert(middle, run.dumps[middle])
    try:
        with pytest.raises(AssertionError):
            chain.check_dump_count()
    finally:
        del run.dumps[middle]


def test_restore_after_an_engine_change(tracked):
    from lfg_model.rcfg import ChannelConfig, CommitPlan
    chain, grid = tracked
    source = chain.plans[0]
    plan = ChannelPlan(chan=20, band=0, engine=0, mode=source.mode, spacing=source.spacing, code=source.code,
                       loop=source.loop, image=source.image, block=source.block)
    plan.commits = [CommitPlan(300, ChannelConfig(1, plan.mode, plan.spacing, plan.code, plan.loop))]
    moved = SnapshotChain(chain.band_words, chain.ram, grid, [plan],
                          [Snapshot(20, 200), Restore(20, 900, snapshot=(20, 200)), Snapshot(20, 901)])
    moved.run(1100)
    report = moved.runs[20].commits[0]
    assert report.complete_block is not None and report.complete_block < 900
    assert "R 20 900" in moved.trace and moved.check_invariant() >= 10
    assert moved.check_dump_count() >= 10
    after = moved.images[(20, 901)]
    assert after.state.next_epoch == grid.first_at_or_after(512 * 901)


def test_restore_slot_writes_every_word():
    """A plain start image after a loop image leaves no loop flag behind in word 11."""
    rng = random.Random(11)
    loop_image = Image(StateImage(t_src=4096, car_phase=1, car_cycles=2, chip=3, code_frac=4, period=5, sec=6,
                                  car_fw=7, code_fw=8),
                       pack_loop(random_loop_state(rng)))
    plain = StateImage(t_src=8192, car_phase=0, car_cycles=0, chip=9, code_frac=0, period=0, sec=0, car_fw=10,
                       code_fw=11)
    script = Script()
    script.restore_slot(loop_image)
    script.restore_slot(plain)
    slot = [0] * regs.RESTORE_USED_WORDS
    for line in script.lines:
        kind, address, value, _ = line.split()
        assert kind == "W"
        slot[(int(address, 16) - regs.RESTORE_SLOT) // 4] = int(value, 16)
    assert len(script.lines) == 2 * regs.RESTORE_USED_WORDS
    assert slot == plain.words() + [0] * (regs.RESTORE_USED_WORDS - 11)
