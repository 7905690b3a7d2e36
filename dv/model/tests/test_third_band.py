from dataclasses import replace

import numpy as np
import pytest

import lfg_samples
from lfg_model import codes, records, regs
from lfg_model.acq import Acquisition, Peak
from lfg_model.code import CodeGenerator
from lfg_model.frontend import front_end
from lfg_model.gain import GainConfig, MODE_AUTO, Write, interval_fractions, run_closed_loop, settling
from lfg_model.meas import EpochGrid
from lfg_model.rcfg import (OUTCOME_COMMITTED, STATUS_BAND_LOST, STATUS_TIME_LOST, ChannelConfig, CommitPlan,
                            loss_status)
from lfg_model.ring import RingWriter, loss_error_bits, pack_two_bit_words, pack_words
from lfg_model.snapshot import Restore, Snapshot, SnapshotChain, restore_state, Image
from lfg_model.top import Chain, ChannelPlan, MODE_NAMES, loop_config, truth_image

SEED = 7
BLOCKS = 1200
START = 40
E5B_HZ = 1207.14e6


@pytest.fixture(scope="module")
def signal():
    """Three bands of one-bit words and of two-bit words quantized at gain word 128, from one draw."""
    rng = np.random.default_rng(SEED)
    satellites, ram = lfg_samples.default_scenario(rng)
    satellites += lfg_samples.third_band_scenario(SEED)
    signs, levels = lfg_samples.generate_streams(satellites, ram, 512 * BLOCKS, SEED, bands=3)
    one_bit = [pack_words(*stream) for stream in signs]
    two_bit = []
    for values_i, values_q in levels:
        sign_i, mag_i, sign_q, mag_q = front_end(values_i, values_q, np.full(len(values_i), 128))
        two_bit.append(pack_two_bit_words(sign_i, mag_i, sign_q, mag_q))
    truth = lfg_samples.truth(satellites, ram)
    return one_bit, two_bit, ram, truth


def satellite(signal, name):
    return next(entry for entry in signal[3] if entry["name"] == name)


def plan(signal, name, component, chan, engine=0, block=START, image=None):
    item = satellite(signal, name)
    part = item["components"][component]
    config = codes.config_from_dict(part["code"])
    carrier = E5B_HZ if item["band"] == 2 else None
    loop = loop_config(item["mode"], 0 if part["periods_per_bit"] else 1, 1.0, part["periods_per_bit"],
                       carrier_hz=carrier)
    if image is None:
        image = truth_image(item, component, 512 * block - 3000, lfg_samples.nco_start)
    return ChannelPlan(chan=chan, band=item["band"], engine=engine, mode=MODE_NAMES[item["mode"]], spacing=16384,
                       code=config, loop=loop, image=image, block=block)


def grid():
    return EpochGrid(first=30_000, period=40_920)


def run(words, ram, plans, last=BLOCKS - 1, **options):
    chain = Chain(words, ram, grid(), plans, **options)
    chain.run(last)
    return chain


# Generator
def test_third_band_leaves_bands_0_and_1_alone(tmp_path):
    assert lfg_samples.main(["--seed", "4", "--ms", "0.2", "--out", str(tmp_path / "two"), "--levels"]) == 0
    assert lfg_samples.main(["--seed", "4", "--ms", "0.2", "--out", str(tmp_path / "three"), "--levels",
                             "--bands", "3"]) == 0
    for name in ("band0.hex", "band1.hex", "band0_levels.hex", "band1_levels.hex"):
        assert (tmp_path / "two" / name).read_bytes() == (tmp_path / "three" / name).read_bytes()
    assert not (tmp_path / "two" / "band2.hex").exists() and (tmp_path / "three" / "band2.hex").exists()


def test_e5b_signals(signal):
    pilot = satellite(signal, "E5b-0")
    assert pilot["band"] == 2 and pilot["carrier_hz"] == E5B_HZ and pilot["chip_rate"] == 10.23e6
    data, pilot_code = (codes.config_from_dict(part["code"]) for part in pilot["components"])
    assert (data.length, data.sec_len, pilot_code.length, pilot_code.sec_len) == (10230, 4, 10230, 100)
    assert pilot["components"][0]["periods_per_bit"] == 4 and pilot["components"][1]["periods_per_bit"] == 0
    start = lfg_samples.nco_start(pilot, 1, 0)
    assert start["period"] % 100 == 37
    slow = satellite(signal, "B2-1M")
    assert slow["band"] == 2 and slow["mode"] == "bpsk1"


# Ring writer
def streams_with_gap(writer, bands, gaps, last=0x2000):
    for tag in range(0, last, 64):
        for band in range(bands):
            if (band, tag) not in gaps:
                writer.push(band, tag, (band << 48) | tag)
    return writer.run()


def test_two_bands_lose_a_word_as_before():
    writer = streams_with_gap(RingWriter(2), 2, {(0, 0x1240)})
    assert [(loss.expected, loss.bands) for loss in writer.losses] == [(0x1240, {0})]
    assert writer.restarts == [0, 0x1400]
    restart = next(item for item in writer.writes if item.tag == 0x1400)
    assert restart.address == 9 * 8 and 9 not in writer.blocks_done and 10 in writer.blocks_done


def test_word_lost_on_band_2():
    writer = streams_with_gap(RingWriter(3), 3, {(2, 0x1240)})
    loss, = writer.losses
    assert (loss.expected, loss.bands) == (0x1240, {2})
    assert writer.restarts[-1] == 0x1400 and (0x1400 >> 9) == 0xA
    assert loss_error_bits(loss) == (1 << 0) | (1 << 8)
    assert loss_status(2, loss) == STATUS_TIME_LOST | STATUS_BAND_LOST
    assert loss_status(0, loss) == STATUS_TIME_LOST
    # Every write holds one word of each band, all with the same tag
    assert all(len(item.words) == 3 and {word & 0xFFFF_FFFF for word in item.words} == {item.tag}
               for item in writer.writes)


def test_two_bands_lost_and_a_new_time_base():
    writer = streams_with_gap(RingWriter(3), 3, {(0, 0x800), (2, 0x800)})
    assert writer.losses[0].bands == {0, 2}
    assert loss_error_bits(writer.losses[0]) == 0b1_0000_0011

    # A sample-domain reset moves every band to a new time base, and no band is named
    writer = RingWriter(3)
    for tag in list(range(0, 0x1000, 64)) + list(range(0, 0x800, 64)):
        for band in range(3):
            writer.push(band, tag, tag)
    writer.run()
    assert [loss.bands for loss in writer.losses] == [frozenset()]
    assert writer.restarts == [0, 0]


def test_bands_restart_on_the_newest_block_start():
    writer = RingWriter(3)
    for band, first in ((0, 0x1200), (1, 0x1400), (2, 0x1000)):
        for tag in range(first, 0x2000, 64):
            writer.push(band, tag, tag)
    writer.run()
    assert writer.restarts == [0x1400] and writer.writes[0].address == 0 and not writer.losses
    writer.core_reset()
    assert all(not head for head in writer.heads) and writer.expected is None


# Registers and records
def test_band_2_registers():
    assert regs.band_page(2, "WIDTH") == 0x2C0 and regs.band_page(2, "GAIN_TICK_HI") == 0x2F0
    new = (regs.BAL_I_E5B, regs.BAL_Q_E5B, regs.WORD_LOST_E5B, regs.ACQ_CAPTURE_CFG, regs.ACQ_CAPTURE_BANDS,
           regs.ACQ_HO_SEC)
    assert new == (0x21C, 0x220, 0x224, 0x65C, 0x660, 0x664)
    # None of them was mapped in release 1.1
    old_pages = {regs.band_page(band, name) for band in (0, 1) for name in regs.BAND_PAGE_REGS}
    old = set(regs.UNIT_ACCESS) - set(new)
    assert not (set(new) & (old | old_pages))
    assert regs.ID_VALUE_THIRD_BAND == 0x4C464713
    assert regs.ERROR_BAND_GAIN_BITS[:2] == regs.GAIN_LIMIT_ERROR_BITS


def test_cfg_band_field():
    assert regs.sched_cfg(1, 1, regs.SIG_BPSK10) == 0b1011
    assert regs.sched_cfg(2, 0, regs.SIG_BPSK1) == 0x10 and regs.cfg_band(0x10) == 2
    assert [regs.cfg_band(regs.sched_cfg(band, 1, 2)) for band in range(3)] == [0, 1, 2]
    assert regs.cfg_refused(0x11) and regs.cfg_refused(0x0C) and not regs.cfg_refused(0x1A)


def test_capture_bands():
    assert regs.capture_bands(regs.ACQ_CAPTURE_RESET) == (0, 1)
    assert regs.capture_cfg(0, 2) == 0x20 and regs.capture_bands(0x21) == (1, 2)
    for value in (0x00, 0x11, 0x22, 0x03, 0x30):
        assert regs.capture_refused(value)
    assert not regs.capture_refused(0x20) and not regs.capture_refused(0x12)


def test_result_format_1():
    values = {"buffer": 1, "band": 2, "peaks": 1, "tag": 0xBEEF, "noise": 70, "power1": 900, "phase1": 20459,
              "bin1": -1, "snapshot": 3}
    beats = records.encode_acq_result(**values)
    assert beats[0] & 0xFFFF == 0x3 | (1 << 4) | (1 << 5) | (2 << 8) | (1 << 12)
    assert records.decode_acq_result(beats) == {"type": 3, "version": 1, "phase2": 0, "bin2": 0, "phase3": 0,
                                                "bin3": 0, "power2": 0, "power3": 0, **values}
    old = records.ACQ_RESULT.encode(band=1, peaks=0, tag=5)
    assert records.decode_acq_result(old)["buffer"] == 1 and records.decode_acq_result(old)["version"] == 0
    # With the reset capture bands the buffer bit is where format 0 kept the band
    same = records.encode_acq_result(buffer=1, band=1, peaks=0, tag=5)
    assert same[0] & 0x7FF == old[0] & 0x7FF | (1 << 8) and same[1] == old[1]
    with pytest.raises(ValueError):
        records.ACQ_RESULT_V1.decode([beats[0] | (1 << 7), beats[1]])
    with pytest.raises(ValueError):
        records.decode_acq_result([beats[0] ^ (3 << 12), beats[1]])


# Acquisition with a band per buffer
def test_capture_search_and_aiding():
    acq = Acquisition()
    assert acq.start(0) is None
    assert not acq.write_capture_cfg(0x22) and acq.capture_cfg == 0x10
    assert acq.write_capture_cfg(regs.capture_cfg(0, 2))
    acq.capture(512 * 8)
    assert acq.capture_bands == (0, 2) and acq.state_bits() == 0
    assert acq.start(1, aid_centre=True) is None
    l1 = acq.start(0, centre=5)
    assert (l1.buffer, l1.band, l1.centre) == (0, 0, 5)
    beats = acq.result(l1, [Peak(phase=1200, bin=2, power=5000, car_fw=0x0001_2340)], tag=1)
    assert records.decode_acq_result(beats)["band"] == 0 and acq.state_bits() == 1 << 24
    e5b = acq.start(1, count=1024, length=10230, aid_centre=True, aid_phase=True, car_ratio=822_737_242,
                    code_ratio=10 << 16, code_offset=0xFFFE)
    assert e5b.band == 2 and e5b.buffer == 1
    assert e5b.centre == (0x0001_2340 * 822_737_242) >> 30
    assert e5b.first == 12_000 - 2 - 512
    # A Doppler below zero and a window that wraps round the code
    acq.result(l1, [Peak(phase=10, bin=0, power=1, car_fw=(-0x2000) & 0xFFFF_FFFF)])
    wrapped = acq.start(1, count=1024, length=10230, aid_centre=True, aid_phase=True, car_ratio=822_737_242,
                        code_ratio=10 << 16)
    assert wrapped.centre == ((-0x2000 * 822_737_242) >> 30) & 0xFFFF_FFFF
    assert wrapped.first == 100 - 512 + 20_460
    # A result without peaks keeps the memory, a new capture clears it
    acq.result(l1, [])
    assert acq.state_bits() == 1 << 24
    acq.capture(512 * 400)
    assert acq.state_bits() == 0 and acq.start(1, aid_centre=True) is None


def test_handover_carries_the_secondary_index():
    acq = Acquisition()
    acq.write_capture_cfg(regs.capture_cfg(0, 2))
    acq.capture(512 * 8)
    search = acq.start(1, count=1024, length=10230)
    acq.result(search, [Peak(phase=5421, bin=0, power=10, car_fw=0x3_0000)])
    image = acq.handover(0, code_nom=0x4000_0000, aid=(555, 16), period=1234, sec=37)
    assert (image.chip, image.code_frac, image.period, image.sec, image.t_src) == (2710, 1 << 31, 1234, 37, 4096)
    assert acq.handover(1) is None
    acq.time_lost()
    assert acq.handover(0) is None


def handover_plan(signal, sec, chan):
    """A start from a handover onto the E5b pilot, with the peak where the truth puts it at T_snap."""
    item = satellite(signal, "E5b-0")
    t_snap = 512 * 8
    truth = lfg_samples.nco_start(item, 1, t_snap)
    phase = 2 * truth["chip"] + (truth["code_frac"] >> 31)
    acq = Acquisition()
    acq.write_capture_cfg(regs.capture_cfg(0, 2))
    acq.capture(t_snap)
    acq.result(acq.start(1, count=1024, length=10230), [Peak(phase, 0, 1, truth["car_fw"])])
    image = acq.handover(0, code_nom=0x4000_0000, aid=(round(10.23e6 / E5B_HZ * 2 ** 16), 16),
                         period=truth["period"], sec=sec)
    return plan(signal, "E5b-0", 1, chan, engine=1, image=image), truth


def prompt_reversals(run):
    """Consecutive epochs whose prompts point more than a quarter turn apart."""
    prompts = [(record["prompt_i"], record["prompt_q"]) for _, record in sorted(run.observables.items())
               if record["prompt_i"] or record["prompt_q"]]
    return sum(1 for (i0, q0), (i1, q1) in zip(prompts, prompts[1:]) if i0 * i1 + q0 * q1 < 0), len(prompts)


def test_handover_onto_the_e5b_pilot(signal):
    one_bit, _, ram, _ = signal
    right, truth = handover_plan(signal, sec=lfg_samples.nco_start(satellite(signal, "E5b-0"), 1, 512 * 8)
                                 ["period"] % 100, chan=3)
    wrong, _ = handover_plan(signal, sec=0, chan=4)
    assert right.image.sec == truth["period"] % 100 == 37
    # The start's seek carries the index with the period count from T_snap to B_eff
    generator = CodeGenerator(right.code, ram)
    state = restore_state(generator, Image(right.image), START, 0)
    at_start = lfg_samples.nco_start(satellite(signal, "E5b-0"), 1, 512 * START)
    prompt = generator.advance(state.code.period, state.code.chip, state.code.sec, 2)
    assert prompt == (at_start["period"] & 0xFFFF_FFFF, at_start["chip"], at_start["period"] % 100)
    chain = run(one_bit, ram, [right, wrong])
    reversals, count = prompt_reversals(chain.runs[3])
    wrong_reversals, wrong_count = prompt_reversals(chain.runs[4])
    assert count >= 10 and wrong_count >= 10
    # The secondary bits of the two starts differ in 5 of these periods, and 3 show as reversals
    assert reversals == 0 and wrong_reversals >= 3
    assert chain.check_dump_count() > 0


# Tracking on band 2
def test_band_2_tracks_every_mode(signal):
    one_bit, _, ram, _ = signal
    plans = [plan(signal, "E5b-0", 0, 1), plan(signal, "E5b-1", 1, 2, engine=1), plan(signal, "B2-1M", 0, 6)]
    chain = run(one_bit, ram, plans)
    for item in plans:
        records_seen = chain.runs[item.chan].observables
        assert len(records_seen) >= 10 and item.band == 2
        assert all(record["chan"] == item.chan for record in records_seen.values())
    assert chain.check_dump_count() >= 30


def test_band_2_width_switch_leaves_the_other_bands(signal):
    _, two_bit, ram, _ = signal
    plans = [plan(signal, "L1CA-A", 0, 0), plan(signal, "L5-0", 0, 1, engine=1), plan(signal, "E5b-0", 0, 2)]
    reference = run(two_bit, ram, plans, last=700)
    switched = run(two_bit, ram, plans, last=700, widths={2: [(300, 2)]})
    for chan in (0, 1):
        assert switched.runs[chan].observables == reference.runs[chan].observables
    changed = [index for index, record in switched.runs[2].observables.items()
               if record != reference.runs[2].observables[index]]
    first_switched = grid().first_at_or_after(512 * 300)
    assert changed and min(changed) >= first_switched
    assert switched.check_dump_count() > 0


def test_band_2_two_bit_words_reach_the_engine(signal):
    one_bit, two_bit, ram, _ = signal
    channel = plan(signal, "E5b-1", 0, 9)
    signs = run(one_bit, ram, [channel], last=300)
    narrow = run(two_bit, ram, [channel], last=300)
    wide = run(two_bit, ram, [channel], last=300, widths={2: [(0, 2)]})
    assert narrow.runs[9].observables == signs.runs[9].observables
    assert wide.runs[9].observables != narrow.runs[9].observables


def test_commit_on_band_2(signal):
    one_bit, _, ram, _ = signal
    channel = plan(signal, "E5b-0", 0, 5)
    moved = ChannelConfig(1, channel.mode, 8192, channel.code, channel.loop)
    committed = replace(channel, commits=[CommitPlan(300, moved)])
    neighbour = plan(signal, "L1CA-A", 0, 7)
    before = run(one_bit, ram, [channel, neighbour], last=700)
    after = run(one_bit, ram, [committed, neighbour], last=700)
    report = after.runs[5].commits[0]
    assert report.outcome == OUTCOME_COMMITTED and report.stamp == 300
    assert after.runs[7].observables == before.runs[7].observables
    assert after.runs[5].observables != before.runs[5].observables


def test_snapshot_and_restore_on_band_2(signal):
    one_bit, _, ram, _ = signal
    channel = plan(signal, "E5b-0", 1, 8)
    requests = [Snapshot(8, 300), Restore(8, 600, snapshot=(8, 300)), Snapshot(8, 600)]
    chain = SnapshotChain(one_bit, ram, grid(), [channel], requests)
    chain.run(900)
    source, after = chain.images[(8, 300)], chain.images[(8, 600)]
    assert source.state.sec == lfg_samples.nco_start(satellite(signal, "E5b-0"), 1, 512 * 300)["period"] % 100
    moved = (source.state.chip << 32) + source.state.code_frac + 512 * 300 * source.state.code_fw
    periods = (moved >> 32) // 10230
    assert (after.state.period - source.state.period) & 0xFFFF_FFFF == periods
    assert after.state.sec == (source.state.sec + periods) % 100
    assert chain.check_invariant() > 0 and chain.check_dump_count() > 0
    assert len(chain.snapshot_records()) == 2


def test_band_lost_halts_every_channel(signal):
    """A word lost on band 2 halts every channel at the next block; the records before it do not change."""
    one_bit, _, ram, _ = signal
    plans = [plan(signal, "L1CA-A", 0, 0), plan(signal, "L5-0", 0, 1, engine=1), plan(signal, "E5b-0", 1, 2)]
    writer = RingWriter(3)
    lost_tag = 512 * 500 + 3 * 64
    for tag in range(512 * 490, 512 * 520, 64):
        for band in range(3):
            if (band, tag) != (2, lost_tag):
                writer.push(band, tag, tag)
    writer.run()
    loss, = writer.losses
    assert loss.expected == lost_tag and loss.bands == {2}
    halt = loss.expected >> 9
    full = run(one_bit, ram, plans, last=700)
    halted = run(one_bit, ram, [replace(item, stop_block=halt) for item in plans], last=700)
    for item in plans:
        kept = halted.runs[item.chan].observables
        assert kept == {index: record for index, record in full.runs[item.chan].observables.items()
                        if grid().tick(index) < 512 * halt}
        assert loss_status(item.band, loss) == STATUS_TIME_LOST | (STATUS_BAND_LOST if item.band == 2 else 0)


def test_band_2_gain_loop_settles_alone():
    """A +6 dB step on band 2 only: band 2's loop settles within 10 ms, bands 0 and 1 see no step."""
    rng = np.random.default_rng(11)
    satellites, ram = lfg_samples.default_scenario(rng)
    satellites += lfg_samples.third_band_scenario(11)
    samples = 512 * 960
    step = 512 * 160
    _, flat = lfg_samples.generate_streams(satellites, ram, samples, 11, bands=3)
    rng = np.random.default_rng(11)
    satellites, ram = lfg_samples.default_scenario(rng)
    satellites += lfg_samples.third_band_scenario(11)
    _, stepped = lfg_samples.generate_streams(satellites, ram, samples, 11, steps=[(step, 6.0, 2)], bands=3)
    for band in (0, 1):
        assert all(np.array_equal(a, b) for a, b in zip(flat[band], stepped[band]))
    automatic = replace(GainConfig(), mode=MODE_AUTO)
    result = run_closed_loop(*stepped[2], writes=[Write(1, automatic)])
    fractions = interval_fractions(result, step)
    settled = settling(fractions, step, 0x5555 / 2 ** 16)
    assert settled is not None and settled <= 409_200
    assert result.sent and all(item.apply_tick == 64 * (item.decided + 2) for item in result.sent)
