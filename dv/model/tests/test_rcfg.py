from dataclasses import replace

import numpy as np
import pytest

import lfg_samples
from lfg_model import codes, regs
from lfg_model.code import RATE_UP
from lfg_model.meas import EpochGrid, propagate
from lfg_model.rcfg import (OUTCOME_ABORTED, OUTCOME_COMMITTED, OUTCOME_PASSED, OUTCOME_ROLLED_BACK,
                            STATUS_ABORTED, STATUS_BANK, STATUS_DONE, STATUS_ENGINE, STATUS_PASSED, STATUS_ROLLBACK,
                            ChannelConfig, CommitPlan)
from lfg_model.ring import pack_words
from lfg_model.top import Chain, ChannelPlan, loop_config, truth_image

BLOCKS = 2600
START = 8


@pytest.fixture(scope="module")
def signal():
    rng = np.random.default_rng(1)
    satellites, ram = lfg_samples.default_scenario(rng)
    streams = lfg_samples.generate(satellites, ram, 512 * BLOCKS, 1)
    words = [pack_words(*stream) for stream in streams]
    truth = lfg_samples.truth(satellites, ram)
    return words, ram, truth


def plan(signal, name="L1CA-A", chan=5, integration_ms=1.0, **changes):
    words, ram, truth = signal
    item = next(entry for entry in truth if entry["name"] == name)
    part = item["components"][0]
    config = codes.config_from_dict(part["code"])
    loop = loop_config(item["mode"], 0 if part["periods_per_bit"] else 1, integration_ms, part["periods_per_bit"])
    image = truth_image(item, 0, 512 * START - 20000, lfg_samples.nco_start)
    mode = {"bpsk1": regs.SIG_BPSK1, "boc11": regs.SIG_BOC11, "bpsk10": regs.SIG_BPSK10}[item["mode"]]
    result = ChannelPlan(chan=chan, band=item["band"], engine=0, mode=mode, spacing=16384, code=config, loop=loop,
                         image=image, block=START)
    return replace(result, **changes)


def same_bank(channel):
    return ChannelConfig(channel.engine, channel.mode, channel.spacing, channel.code, channel.loop)


def run(signal, channel, last_block):
    words, ram, _ = signal
    grid = EpochGrid(first=45000, period=40920)
    chain = Chain(words, ram, grid, [channel])
    return chain.run(last_block)[channel.chan]


def without_fll(channel):
    return replace(channel, loop=replace(channel.loop, fll_k1=(0, 0), fll_k2=(0, 0)))


def test_fll_history_is_cleared_at_the_switch(signal):
    channel = plan(signal)
    reference = run(signal, channel, 400)
    committed = run(signal, replace(channel, commits=[CommitPlan(200, same_bank(channel))]), 400)
    differing = [index for index in reference.observables
                 if reference.observables[index] != committed.observables[index]]
    assert differing and all(index >= 3 for index in differing)


def test_identical_commit_changes_no_record(signal):
    """The bank change clears the FLL history, so with the FLL off an unchanged bank leaves every record alone."""
    channel = without_fll(plan(signal))
    reference = run(signal, channel, 400)
    migration = replace(same_bank(channel), engine=1)
    committed = run(signal, replace(channel, commits=[CommitPlan(200, migration)]), 400)
    assert committed.observables == reference.observables
    report = committed.commits[0]
    assert report.outcome == OUTCOME_COMMITTED and report.target == report.p0
    assert report.switch_block is not None and report.complete_block >= report.switch_block
    assert 200 <= report.switch_block <= 200 + 80
    assert committed.status & (STATUS_DONE | STATUS_BANK) == STATUS_DONE
    assert committed.status & STATUS_ENGINE


def test_spacing_change_takes_effect_at_the_target_period(signal):
    channel = plan(signal)
    new = replace(same_bank(channel), spacing=4096)
    reference = run(signal, channel, 400)
    committed = run(signal, replace(channel, commits=[CommitPlan(200, new)]), 400)
    report = committed.commits[0]
    dumps = {period: (block, sample) for block, sample, period in committed.dumps}
    assert dumps[report.target - 1] == (report.switch_block, report.switch_sample)
    # Every dump up to the switch dump is the reference's
    count = next(index for index, dump in enumerate(committed.dumps) if dump[2] == report.target - 1) + 1
    assert committed.dumps[:count] == reference.dumps[:count]
    first_after = min(index for index, record in committed.observables.items()
                      if record != reference.observables.get(index))
    switch_tick = 512 * report.switch_block + report.switch_sample
    assert EpochGrid(first=45000, period=40920).tick(first_after) > switch_tick


def test_integration_change_lands_on_a_common_boundary(signal):
    channel = plan(signal, integration_ms=20.0)
    channel.loop.bit_start = 7
    new = replace(same_bank(channel), loop=replace(channel.loop, int_code=4))
    committed = run(signal, replace(channel, commits=[CommitPlan(300, new)]), 600)
    report = committed.commits[0]
    assert (report.target - 7) % 20 == 0 and 0 <= report.target - report.p0 < 20


def test_chip_rate_change_to_10_23(signal):
    channel = plan(signal)
    words, ram, truth = signal
    fast = codes.config_from_dict(next(entry for entry in truth if entry["name"] == "L5-0")["components"][0]["code"])
    new = ChannelConfig(1, regs.SIG_BPSK10, 16384, fast, loop_config("bpsk10", 0, 1.0, 10))
    reference = run(signal, channel, 300)
    committed = run(signal, replace(channel, commits=[CommitPlan(200, new)]), 300)
    report = committed.commits[0]
    assert report.rate == RATE_UP and report.outcome == OUTCOME_COMMITTED
    latches = sorted(committed.observables.items())
    grid = EpochGrid(first=45000, period=40920)
    switch_tick = 512 * report.switch_block + report.switch_sample
    before = [record for index, record in latches if grid.tick(index) < switch_tick]
    after = [record for index, record in latches if grid.tick(index) >= switch_tick]
    assert before == [reference.observables[index] for index, _ in latches if grid.tick(index) < switch_tick]
    assert after and after[0]["period"] == report.target & 0xFFFF
    assert all(record["chip"] < 10230 for record in after)
    # The carrier runs on without a step: one epoch later it has moved by about the Doppler
    assert after[0]["car_fw"] == before[-1]["car_fw"] or abs(after[0]["car_fw"] - before[-1]["car_fw"]) < 1 << 20


def locked(channel):
    """A faster lock indicator, so phase lock is set about 17 ms after the start."""
    return replace(channel, loop=replace(channel.loop, lock_shift=2))


def test_guarded_identical_commit_passes_and_changes_nothing(signal):
    channel = locked(without_fll(plan(signal)))
    reference = run(signal, channel, 2400)
    guarded = CommitPlan(1800, same_bank(channel), guarded=True, guard_len=4)
    committed = run(signal, replace(channel, commits=[guarded]), 2400)
    report = committed.commits[0]
    assert report.outcome == OUTCOME_PASSED and report.counted == 4
    assert committed.observables == reference.observables
    assert committed.status & STATUS_PASSED and not committed.status & STATUS_ROLLBACK
    assert report.result_word() == OUTCOME_PASSED | 1 << 8 | 4 << 16
    assert report.decide_period == report.target + 3


def test_guarded_commit_to_a_wrong_code_rolls_back(signal):
    channel = locked(plan(signal))
    wrong = codes.gold_config(np.random.default_rng(99))
    guarded = CommitPlan(1800, replace(same_bank(channel), code=wrong), guarded=True, guard_len=20)
    committed = run(signal, replace(channel, commits=[guarded]), 2400)
    report = committed.commits[0]
    assert report.outcome == OUTCOME_ROLLED_BACK and 1 <= report.counted < 20
    assert report.decide_period - report.target + 1 == report.counted
    assert committed.status & STATUS_ROLLBACK and committed.status & STATUS_DONE
    assert report.rollback_block > report.switch_block
    decide = [block for block, _, period in committed.dumps if period == report.decide_period][0]
    assert report.rollback_block == decide + 1
    # The image is the state at B_eff, and the rolled-back channel is on its propagation
    image = report.image
    assert image.t_src == 512 * 1800
    moved = propagate(image, report.rollback_block)
    position = moved.advance + image.chip
    periods = [period for block, _, period in committed.dumps if block > report.rollback_block]
    assert periods[0] == (image.period + position // 1023) & 0xFFFFFFFF
    assert committed.status & STATUS_BANK


def test_halt_in_the_guard_window_aborts(signal):
    channel = locked(plan(signal))
    guarded = CommitPlan(1800, same_bank(channel), guarded=True, guard_len=200)
    committed = run(signal, replace(channel, commits=[guarded], stop_block=2200), 2300)
    report = committed.commits[0]
    assert report.outcome == OUTCOME_ABORTED and report.cause == 1
    assert committed.status & STATUS_ABORTED and committed.status & 7 == 3
    assert committed.status & STATUS_BANK == 0


def test_dumps_equal_periods_across_commits_and_a_rollback(signal):
    words, ram, truth = signal
    grid = EpochGrid(first=45000, period=40920)
    fast = codes.config_from_dict(next(entry for entry in truth if entry["name"] == "L5-0")["components"][0]["code"])
    rate = ChannelConfig(1, regs.SIG_BPSK10, 16384, fast, loop_config("bpsk10", 0, 1.0, 10))
    channel = locked(plan(signal))
    wrong = replace(same_bank(channel), code=codes.gold_config(np.random.default_rng(99)))
    plans = [replace(plan(signal, chan=3), commits=[CommitPlan(200, rate)]),
             replace(channel, commits=[CommitPlan(1800, wrong, guarded=True, guard_len=20)])]
    chain = Chain(words, ram, grid, plans)
    runs = chain.run(2400)
    assert runs[3].commits[0].outcome == OUTCOME_COMMITTED
    assert runs[5].commits[0].outcome == OUTCOME_ROLLED_BACK and len(runs[5].starts) == 2
    assert chain.check_dump_count() >= 50
    # One dump lost after the rollback must show at the next latch
    rollback = runs[5].commits[0].rollback_block
    lost = next(index for index, dump in enumerate(runs[5].dumps) if dump[0] > rollback + 40)
    saved = runs[5].dumps.pop(lost)
    try:
        with pytest.raises(AssertionError):
            chain.check_dump_count()
    finally:
        runs[5].dumps.insert(lost, saved)


def test_rollback_restores_the_loop_state_of_the_guard_image(signal):
    channel = locked(plan(signal))
    wrong = codes.gold_config(np.random.default_rng(99))
    guarded = CommitPlan(1800, replace(same_bank(channel), code=wrong), guarded=True, guard_len=20)
    words, ram, _ = signal
    chain = Chain(words, ram, EpochGrid(first=45000, period=40920), [replace(channel, commits=[guarded])])
    committed = chain.run(2400)[channel.chan]
    report = committed.commits[0]
    assert report.loop_image.phase_lock
    # The first records after the rollback report phase lock at once, from the image
    grid = EpochGrid(first=45000, period=40920)
    after = [record for index, record in sorted(committed.observables.items())
             if grid.tick(index) >= 512 * report.rollback_block]
    assert after and after[0]["lock"] & 1


def late_commit(dumps, earliest):
    """A stamp whose switch dump falls in the last samples of its block, so the commit would complete one
    burst later, with the block of that dump."""
    previous = None
    for block, sample, _ in dumps:
        if previous is not None and block >= earliest and sample >= 512 - 60 and previous + 2 < block:
            return previous + 2, block
        previous = block
    raise ValueError("no late dump")


def test_halt_after_the_switching_burst_completes_the_commit(signal):
    channel = plan(signal)
    stamp, switch = late_commit(run(signal, channel, 700).dumps, 200)
    new = replace(same_bank(channel), spacing=12000)
    free = run(signal, replace(channel, commits=[CommitPlan(stamp, new)]), switch + 4)
    assert free.commits[0].switch_block == switch and free.commits[0].complete_block == switch + 1

    # Stopped after the switching burst's issue: the commit completes with the new bank active
    after = run(signal, replace(channel, commits=[CommitPlan(stamp, new)], stop_block=switch + 1), switch + 4)
    report = after.commits[0]
    assert report.outcome == OUTCOME_COMMITTED and report.complete_block == switch
    assert after.status & STATUS_DONE and not after.status & STATUS_ABORTED
    assert after.status & 7 == 3 and after.status & STATUS_BANK == 0

    # Stopped before it: aborted, old bank
    before = run(signal, replace(channel, commits=[CommitPlan(stamp, new)], stop_block=switch), switch + 4)
    report = before.commits[0]
    assert report.outcome == OUTCOME_ABORTED and report.cause == 1 and report.switch_block is None
    assert before.status & STATUS_ABORTED and not before.status & STATUS_DONE and before.status & STATUS_BANK

    # A guarded commit completes and its window ends at once with the halt's cause
    guarded = CommitPlan(stamp, new, guarded=True, guard_len=4)
    halted = run(signal, replace(channel, commits=[guarded], stop_block=switch + 1), switch + 4)
    report = halted.commits[0]
    assert report.outcome == OUTCOME_ABORTED and report.cause == 1 and report.counted == 0
    assert report.result_word() == 0x114
    assert halted.status & STATUS_DONE and halted.status & STATUS_ABORTED and halted.status & STATUS_BANK == 0
