#!/usr/bin/env python3
"""Writes the engine test's setup, burst inputs and expected events and write-backs from the model.

With --switch the channels commit a new code bank, spacing, BOC flag or chip rate in mid-run, and with --sweep
one channel a sample commits a code change whose target period starts on each of the last 80 samples of a
block. With --two-bit the bands carry two-bit samples from the bench front end's quantizer, each band switching
width every five blocks, and with --saturate two channels on a 10 ms code take a two-bit input matched to their
replica, so that their prompt sums reach the accumulator limits (a one-bit input with --one-bit). With
--long-period a 55 dB-Hz signal on a 10 ms code is tracked over a whole period in one-bit and in two-bit mode."""

import argparse
import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "gen"))

import lfg_samples  # noqa: E402
from lfg_model import codes, floatloop, frontend  # noqa: E402
from lfg_model.code import (RATE_DOWN, RATE_SAME, RATE_UP, BankSwitch, CodeGenerator, CodeRam,  # noqa: E402
                            convert_code_word, period_before, switch_advance, switched_window, target_sec)
from lfg_model.engine import (ACC_MAX, ACC_MASK, ACC_MIN, CODE_WORD_MAX, DUMP, MASK32, TAP_P,  # noqa: E402
                              WIPE_COS, WIPE_SIN, Burst, BurstSwitch, chips_advanced, dump_sample, run_burst,
                              sample_positions, sample_values, sign_extend_64, start_state, wipe_index)
from lfg_model.ring import SIGN_MASK, pack_two_bit_words, pack_words  # noqa: E402
from lfg_model.tbfiles import Setup, memory_words, state_fields  # noqa: E402

BANK = 1
NEW_BANK = 0
STREAM_BLOCKS = 100
NO_SAMPLE = 512
LATE_SAMPLES = 80
SWEEP_BURSTS = 5
WIDTH_RUN = 5
SAT_BURSTS = 804
SAT_CODE_WORD = 0x0666_6666
SAT_MAGNITUDE = 0.8
ONE_BIT_PART_MAX = 68
TWO_BIT_PART_MAX = 204
LONG_CN0 = 55.0
LONG_DOPPLER = 2.0
# The prompt of the whole period must lie within this many noise deviations of the float model's mean
LONG_DEVIATIONS = 5.0


class PendingSwitch:
    """A commit armed on a channel: the new bank's code, spacing and BOC flag, its rate change and target."""

    def __init__(self, config, ram, spacing, boc, rate, target):
        self.config = config
        self.generator = CodeGenerator(config, ram)
        self.spacing = spacing
        self.boc = boc
        self.rate = rate
        self.target = target
        self.dumped = False


class Channel:
    """One channel's run of bursts through the model, chaining write-back into the next burst."""

    def __init__(self, chan, config, ram, band, spacing, boc, state, car_fw, code_fw, first_block):
        self.chan = chan
        self.config = config
        self.first_config = config
        self.generator = CodeGenerator(config, ram)
        self.band = band
        self.spacing = spacing
        self.boc = boc
        self.state = state
        self.car_fw = car_fw
        self.code_fw = code_fw
        self.block = first_block
        self.runs = []
        self.targets = []
        self.pending_latch = None
        self.bank = BANK
        self.switch = None
        self.widths = None
        self.word_source = None

    def two_bit(self):
        return self.widths(self.band, self.block) if self.widths else 0

    def burst(self, words, latch_off=None):
        advance = chips_advanced(self.state.code_frac, self.code_fw)
        switch = self.switch
        if switch is None:
            window = self.generator.window(self.state.code, advance)
            return Burst(self.chan, self.bank, self.block, self.state, self.car_fw, self.code_fw, self.spacing,
                         self.boc, latch_off is not None, latch_off or 0, window, words, two_bit=self.two_bit())

        # The base lies before the target period: a switched window, with the advance of E at a rate change
        rate = RATE_SAME if switch.dumped else switch.rate
        word2 = convert_code_word(self.code_fw, rate)
        window = switched_window(self.generator, switch.generator, self.state.code, advance, switch.target)
        burst = Burst(self.chan, self.bank, self.block, self.state, self.car_fw, self.code_fw, self.spacing,
                      self.boc, latch_off is not None, latch_off or 0, window, words,
                      BurstSwitch(NEW_BANK, switch.spacing, switch.boc, rate, word2), self.two_bit())
        split = dump_sample(burst)
        if window.switched and rate != RATE_SAME and split >= 0:
            _, advance = switch_advance(self.state.code_frac, self.code_fw, word2, split)
            window = switched_window(self.generator, switch.generator, self.state.code, advance, switch.target)
            burst = Burst(**{**burst.__dict__, "window": window})
        return burst

    def complete_switch(self):
        """The commit completes once the window base lies in the target period."""
        switch = self.switch
        if switch is not None and not period_before(self.state.code.period, switch.target.period):
            self.generator = switch.generator
            self.config = switch.config
            self.spacing = switch.spacing
            self.boc = switch.boc
            self.bank = NEW_BANK
            self.switch = None

    def step(self, streams, latch=None):
        """latch is None, a sample offset, or 'dump', 'after' or 'before' for the samples at and around the dump."""
        self.complete_switch()
        if self.word_source:
            words = self.word_source(self)
        else:
            words = tuple(streams[self.band][8 * self.block:8 * self.block + 8])
        if self.pending_latch is not None:
            latch, self.pending_latch = self.pending_latch, None
        if latch in ("dump", "after", "before"):
            split = run_burst(self.burst(words)).dump_sample
            if split < 0:
                latch = None
            elif latch == "dump":
                latch = split
            elif latch == "before":
                latch = max(split - 1, 0)
            elif split == 511:
                self.pending_latch = 0
                latch = None
            else:
                latch = split + 1
        burst = self.burst(words, latch)
        result = run_burst(burst)
        self.runs.append((burst, result))
        self.targets.append(self.switch.target if self.switch else None)
        self.state = result.writeback.state
        if result.writeback.sw_dump:
            # The loop update of the switch dump gives the new code word from the next block
            self.switch.dumped = True
            self.code_fw = burst.sw.code_fw
        self.block += 1
        return burst, result


def place_crossing(generator, period, burst_index, sample, code_fw, delta):
    """Window base and code fraction at burst 0 so the prompt enters period `period` at a chosen sample."""
    config = generator.config
    position = delta - (512 * burst_index + sample) * code_fw
    chip_back = position >> 32
    periods_back, chip = divmod(chip_back, config.length)
    sec = (period + periods_back) % config.sec_len
    base = generator.base_for_prompt((period + periods_back) & MASK32, chip, sec)
    return base, position & MASK32


def truth_channel(chan, satellite, component, ram, spacing, first_block):
    config = codes.config_from_dict(satellite["components"][component]["code"])
    start = lfg_samples.nco_start(satellite, component, 512 * first_block)
    generator = CodeGenerator(config, ram)
    sec = start["period"] % config.sec_len
    base = generator.base_for_prompt(start["period"], start["chip"], sec)
    state = start_state(base, start["code_frac"], start["carrier"], next_epoch=100 + chan)
    return Channel(chan, config, ram, satellite["band"], spacing, satellite["mode"] == "boc11", state,
                   start["car_fw"], start["code_fw"], first_block)


def crossing_block(satellite, component):
    """First block in which the prompt of a truth channel starts a new period."""
    first = lfg_samples.nco_start(satellite, component, 0)
    for block in range(1, STREAM_BLOCKS):
        if lfg_samples.nco_start(satellite, component, 512 * block)["period"] != first["period"]:
            return block - 1
    return STREAM_BLOCKS // 2


def synthetic_channel(chan, config, ram, band, spacing, boc, car_fw, code_fw, cross_burst, cross_sample, first_block,
                      rng):
    generator = CodeGenerator(config, ram)
    delta = int(rng.integers(0, code_fw))
    base, code_frac = place_crossing(generator, 1000 + chan, cross_burst, cross_sample, code_fw, delta)
    carrier = int.from_bytes(rng.bytes(8), "little")
    state = start_state(base, code_frac, carrier, next_epoch=int(rng.integers(0, 1 << 32)))
    return Channel(chan, config, ram, band, spacing, boc, state, car_fw, code_fw, first_block)


def corner_coverage(channels):
    """The cases the engine test must contain, so that a change of seed or plan cannot drop one."""
    runs = [(c, b, r) for c in channels for b, r in c.runs]
    hit = {key: False for key in ("mode bpsk", "mode boc", "spacing min", "spacing max", "code word max",
                                  "doppler positive", "doppler negative", "dump inside a group with a flip",
                                  "latch on dump sample", "latch after dump sample", "latch before dump",
                                  "one-bit wiped part 68")}
    previous_dump = {}
    for channel, burst, result in runs:
        if not burst.two_bit:
            hit["one-bit wiped part 68"] |= wiped_largest(burst) == ONE_BIT_PART_MAX
        hit["mode boc"] |= burst.boc
        hit["mode bpsk"] |= not burst.boc
        hit["spacing min"] |= burst.spacing == 3277
        hit["spacing max"] |= burst.spacing == 32768
        hit["code word max"] |= burst.code_fw == CODE_WORD_MAX
        hit["doppler positive"] |= 0 < burst.car_fw < (1 << 31)
        hit["doppler negative"] |= burst.car_fw >= (1 << 31)
        split = result.dump_sample
        if split >= 0 and split % 8:
            sec = burst.state.code.sec
            new_sec = 0 if sec + 1 == channel.config.sec_len else sec + 1
            hit["dump inside a group with a flip"] |= ((channel.config.sec_code >> sec) ^ (channel.config.sec_code
                                                                                           >> new_sec)) & 1 == 1
        if burst.latch:
            hit["latch on dump sample"] |= burst.latch_off == split
            hit["latch before dump"] |= 0 <= burst.latch_off < split
            after = (split >= 0 and burst.latch_off == split + 1) or (
                burst.latch_off == 0 and previous_dump.get(channel.chan) == 511)
            hit["latch after dump sample"] |= after
        previous_dump[channel.chan] = split
    return hit


def switch_sample(burst):
    """First sample whose prompt, at the burst's own code word, reaches the switch (512 when none does)."""
    if not burst.window.switched:
        return NO_SAMPLE
    for sample in range(512):
        if ((2 << 32) + burst.state.code_frac + sample * burst.code_fw) >> 32 >= burst.window.wrap_off:
            return sample
    return NO_SAMPLE


def switch_fields(burst, target):
    if burst.sw is None or target is None:
        return "0 0 0 0 0 0 0 0"
    sw = burst.sw
    return (f"1 {sw.bank:x} {target.period:x} {target.sec:x} {sw.rate:x} {sw.spacing:x} {int(sw.boc)} "
            f"{sw.code_fw:x}")


def write_files(channels, order, setup):
    setup.save(Path("setup.txt"))
    bursts = []
    windows = []
    events = []
    writebacks = []
    for index, (chan_index, run_index) in enumerate(order):
        channel = channels[chan_index]
        burst, result = channel.runs[run_index]
        target = channel.targets[run_index]
        st = burst.state
        bursts.append(" ".join([
            f"{index:x} {burst.chan:x} {burst.bank:x} {burst.block:x}",
            f"{st.car_cycles:x} {st.car_phase:x} {st.code_frac:x} {state_fields(st.code)}",
            " ".join(f"{value:x}" for value in st.acc),
            f"{st.next_epoch:x} {int(st.partial)} {burst.car_fw:x} {burst.code_fw:x} {burst.spacing:x}",
            f"{int(burst.boc)} {int(burst.latch)} {burst.latch_off:x} {chips_advanced(st.code_frac, burst.code_fw):x}",
            " ".join(f"{word:064x}" for word in burst.samples), switch_fields(burst, target),
            f"{burst.two_bit}"]))
        window = burst.window
        advance = window.advance if window.switched else chips_advanced(st.code_frac, burst.code_fw)
        windows.append(f"{index:x} {window.chips:040x} {int(window.wrap)} {window.wrap_off:x} "
                       f"{state_fields(window.next)} {int(window.switched)} {window.old_next} {window.new_prev} "
                       f"{advance:x} {switch_sample(burst):x}")
        for event in result.events:
            if event.kind == DUMP:
                events.append(f"D {index:x} {result.dump_sample:x} {event.chan:x} {event.bank:x} {event.period:x} "
                              f"{int(event.partial)} " + " ".join(f"{value:x}" for value in event.sums)
                              + f" {int(event.switch)} {event.rate:x} {event.two_bit}")
            else:
                events.append(f"L {index:x} {burst.latch_off:x} {event.chan:x} {event.bank:x} {event.epoch:x} "
                              f"{event.car_cycles:x} "
                              f"{event.car_phase:x} {event.code_period:x} {event.chip:x} {event.code_frac:x} "
                              f"{event.car_fw:x} {event.code_fw:x}")
        wb = result.writeback
        ws = wb.state
        writebacks.append(" ".join([
            f"{index:x} {wb.chan:x} {wb.events:x} {ws.car_cycles:x} {ws.car_phase:x} {ws.code_frac:x}",
            state_fields(ws.code), " ".join(f"{value:x}" for value in ws.acc),
            f"{ws.next_epoch:x} {int(ws.partial)} {int(wb.sw_dump)}"]))
    Path("bursts.txt").write_text("\n".join(bursts) + "\n")
    Path("windows.txt").write_text("\n".join(windows) + "\n")
    Path("events.txt").write_text("\n".join(events) + "\n")
    Path("writebacks.txt").write_text("\n".join(writebacks) + "\n")


def interleave(channels):
    """Round robin over the channels, so consecutive bursts belong to different channels."""
    order = []
    longest = max(len(channel.runs) for channel in channels)
    for run_index in range(longest):
        for chan_index, channel in enumerate(channels):
            if run_index < len(channel.runs):
                order.append((chan_index, run_index))
    return order


def main_channels(rng, satellites, truth, ram, streams):
    channels = []

    # Tracking channels on the generated signals, each run across its period end
    plans = [(0, 0, 0, 16384, "dump"), (1, 1, 0, 3277, "after"), (2, 2, 0, 32768, "dump"),
             (3, 3, 0, 8192, "after"), (4, 3, 1, 5000, "before")]
    for chan, sat_index, component, spacing, latch in plans:
        satellite = truth[sat_index]
        first = max(0, crossing_block(satellite, component) - 6)
        channel = truth_channel(chan, satellite, component, ram, spacing, first)
        channel.plan = {6: latch, 2: int(rng.integers(0, 512)), 11: 511, 14: 0}
        channels.append(channel)

    # Code word at its maximum with a secondary flip inside a group of eight
    config = codes.gold_config(rng, sec_len=4, sec_code=0b0101)
    channel = synthetic_channel(5, config, ram, 0, 20000, False, (-123456789) & MASK32, CODE_WORD_MAX, 3, 203, 20, rng)
    channel.plan = {3: "dump", 9: "after", 5: 77}
    channels.append(channel)

    # 10.23 Mchip/s, short period, secondary flipping every period, negative Doppler
    config = codes.gold_config(rng, degree=11, length=2046, sec_len=2, sec_code=0b10)
    channel = synthetic_channel(6, config, ram, 1, 12000, False, (-40000000) & MASK32, 0x4000_1234, 2, 5, 30, rng)
    channel.plan = {2: "dump", 6: "after", 10: 300}
    channels.append(channel)

    # BOC(1,1) memory code with the period end on the last sample of a burst
    config = codes.memory_config(1023, 200, 100, codes.random_secondary(rng, 100))
    ram.load_code(200, codes.random_chips(rng, 1023))
    channel = synthetic_channel(7, config, ram, 0, 24576, True, 3000000, 0x0666_6666 + 77, 4, 511, 40, rng)
    channel.plan = {4: "dump", 7: 500}
    channels.append(channel)

    # High channel number, period end on a group boundary
    config = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True, sec_len=25,
                                    sec_code=codes.random_secondary(rng, 25))
    channel = synthetic_channel(95, config, ram, 1, 3277, False, 777777, 0x4000_0000, 3, 8, 50, rng)
    channel.plan = {3: "dump", 1: 5}
    channels.append(channel)
    return channels


def edge_channels(rng, ram):
    """Period starts at window offsets 1 and 2, including a crossing on sample 0 of a burst."""
    channels = []
    specs = [
        (10, 0x0666_6666, 2, 0, 0, {2: "dump", 1: 500}),
        (11, 0x0666_6666, 2, 0, 0, {3: 10}),
        (12, 0x4000_0000, 3, 0, 0, {3: 0, 4: 3}),
        (13, 0x0666_6666, 2, 1, None, {2: 1, 3: 2}),
        (14, 0x0666_6666, 2, 511, 0, {2: "after"}),
    ]
    for chan, code_fw, cross_burst, cross_sample, delta, plan in specs:
        config = codes.gold_config(rng, sec_len=4, sec_code=0b0110)
        generator = CodeGenerator(config, ram)
        if delta is None:
            delta = code_fw - 1
        base, code_frac = place_crossing(generator, 500 + chan, cross_burst, cross_sample, code_fw, delta)
        state = start_state(base, code_frac, int.from_bytes(rng.bytes(8), "little"), next_epoch=chan)
        channel = Channel(chan, config, ram, 0, 16384, False, state, 0x1234567, code_fw, 5 * (chan - 10))
        channel.plan = plan
        channels.append(channel)
    return channels


def switch_channels(rng, ram):
    """Commits that change code, spacing, BOC flag and chip rate, at sample 0, mid-block, late in the block and
    on the last sample, with latches on and after the switch dump."""
    gold = codes.gold_config
    memory_old = codes.memory_config(1023, 900, 5, codes.random_secondary(rng, 5))
    ram.load_code(900, codes.random_chips(rng, 1023))
    memory_new = codes.memory_config(4092, 960, 8, codes.random_secondary(rng, 8))
    ram.load_code(960, codes.random_chips(rng, 4092))
    long_code = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True, sec_len=25,
                                       sec_code=codes.random_secondary(rng, 25))
    specs = [
        # chan, old, new, old and new spacing, old and new BOC, rate, code word, crossing burst and sample, plan
        (20, gold(rng, sec_len=4, sec_code=0b0110), gold(rng, sec_len=4, sec_code=0b1001), 16384, 3277, False,
         True, RATE_SAME, 0x0666_6666 + 33, 2, 100, {2: "dump", 4: 30}),
        (21, gold(rng, sec_len=1, sec_code=0), long_code, 8192, 12000, False, False, RATE_UP, 0x0666_6666, 2, 300,
         {2: "after", 3: 5}),
        (22, long_code, gold(rng, sec_len=20, sec_code=codes.random_secondary(rng, 20)), 3277, 32768, False, True,
         RATE_DOWN, 0x3fff_f000, 3, 8 * 20 + 5, {3: "dump"}),
        (23, memory_old, gold(rng, degree=11, length=2046, sec_len=2, sec_code=0b10), 20000, 10000, True, False,
         RATE_SAME, 0x0666_6666, 2, 0, {2: "dump"}),
        (24, gold(rng, sec_len=4, sec_code=0b0011), memory_new, 16384, 16384, True, True, RATE_UP, 0x0666_7000, 2,
         511, {2: "dump", 3: 0}),
        (25, gold(rng, sec_len=20, sec_code=codes.random_secondary(rng, 20)), gold(rng, sec_len=4, sec_code=0b1100),
         4000, 30000, False, True, RATE_SAME, 0x0666_5000, 2, 470, {2: "dump", 5: "dump"}),
    ]
    channels = []
    for chan, old, new, spacing, new_spacing, boc, new_boc, rate, code_fw, cross_burst, cross_sample, plan in specs:
        target = 3000 + chan
        generator = CodeGenerator(old, ram)
        delta = 0 if cross_sample == 0 else int(rng.integers(0, code_fw))
        base, code_frac = place_crossing(generator, target, cross_burst, cross_sample, code_fw, delta)
        state = start_state(base, code_frac, int.from_bytes(rng.bytes(8), "little"), next_epoch=chan)
        channel = Channel(chan, old, ram, 0, spacing, boc, state, int(rng.integers(-3000000, 3000000)) & MASK32,
                          code_fw, 6 * (chan - 20))
        sec = target_sec(old.sec_len, new.sec_len, (target - 1) % old.sec_len, target)
        channel.switch = PendingSwitch(new, ram, new_spacing, new_boc, rate, BankSwitch(target, sec))
        channel.plan = plan
        channels.append(channel)
    return channels


def sweep_channels(rng, ram):
    """A code change for each target period start in the last 80 samples of a block. Every fourth commit also
    raises the chip rate and every fourth lowers it, and spacing, BOC flag and the latch on or after the switch
    dump vary with the sample."""
    gold = codes.gold_config
    memory_code = codes.memory_config(1023, 900, 5, codes.random_secondary(rng, 5))
    ram.load_code(900, codes.random_chips(rng, 1023))
    channels = []
    for chan, sample in enumerate(range(512 - LATE_SAMPLES, 512)):
        fast = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True, sec_len=10,
                                      sec_code=codes.random_secondary(rng, 10))
        slow = memory_code if chan % 5 == 0 else gold(rng, sec_len=4, sec_code=int(rng.integers(0, 16)))
        other = gold(rng, sec_len=(4, 20)[chan % 2], sec_code=int(rng.integers(0, 16)))
        kind = chan % 4
        if kind == 1:
            old, new, rate, code_fw = slow, fast, RATE_UP, 0x0666_6666 + int(rng.integers(-2000, 2000))
        elif kind == 3:
            old, new, rate, code_fw = fast, other, RATE_DOWN, 0x3fff_0000 + int(rng.integers(-20000, 20000))
        else:
            old, new, rate, code_fw = slow, other, RATE_SAME, 0x0666_6666 + int(rng.integers(-2000, 2000))
        target = 4000 + chan
        generator = CodeGenerator(old, ram)
        base, code_frac = place_crossing(generator, target, 2, sample, code_fw, int(rng.integers(0, code_fw)))
        state = start_state(base, code_frac, int.from_bytes(rng.bytes(8), "little"), next_epoch=chan)
        channel = Channel(chan, old, ram, chan % 2, (16384, 3277, 32768)[chan % 3], chan % 7 == 0, state,
                          int(rng.integers(-3000000, 3000000)) & MASK32, code_fw, chan % (STREAM_BLOCKS - 8))
        sec = target_sec(old.sec_len, new.sec_len, (target - 1) % old.sec_len, target)
        channel.switch = PendingSwitch(new, ram, (3277, 16384, 24576)[chan % 3], chan % 3 == 0, rate,
                                       BankSwitch(target, sec))
        channel.plan = {2: ("dump", "after", min(511, sample + 8))[chan % 3]}
        channels.append(channel)
    return channels


def block_two_bit(band, block):
    """Width of a block in the two-bit runs: each band switches every five blocks, the two out of step."""
    return int((block // WIDTH_RUN + band) % 2 == 0)


def two_bit_streams(satellites, ram, samples, seed):
    """Ring words of both bands with two-bit samples at the nominal gain word, magnitudes cleared in every
    one-bit block as the ring writer stores them."""
    signs, levels = lfg_samples.generate_streams(satellites, ram, samples, seed)
    streams = []
    for band, ((sign_i, sign_q), (values_i, values_q)) in enumerate(zip(signs, levels)):
        _, mag_i = frontend.quantize(values_i, frontend.GAIN_NOMINAL)
        _, mag_q = frontend.quantize(values_q, frontend.GAIN_NOMINAL)
        words = pack_two_bit_words(sign_i, mag_i, sign_q, mag_q)
        streams.append([word if block_two_bit(band, index // 8) else word & SIGN_MASK
                        for index, word in enumerate(words)])
    return streams


def wiped_largest(burst):
    """Largest magnitude of the burst's wiped I and Q parts, as the model forms them."""
    samples = np.arange(512, dtype=np.uint64)
    i_values, q_values = sample_values(burst.samples)
    carrier = np.uint64(burst.state.carrier) + samples * np.uint64(sign_extend_64(burst.car_fw))
    index = wipe_index(carrier, samples)
    cos = np.array(WIPE_COS)[index]
    sin = np.array(WIPE_SIN)[index]
    return int(max(np.abs(i_values * cos + q_values * sin).max(), np.abs(q_values * cos - i_values * sin).max()))


def two_bit_coverage(channels):
    """Widths the two-bit runs must contain: bursts and dumps of each width, a period summed over both widths,
    and the largest wiped part."""
    hit = {key: False for key in ("one-bit burst", "two-bit burst", "one-bit dump", "two-bit dump",
                                  "period of both widths", "wiped part 204")}
    for channel in channels:
        period_widths = set()
        for burst, result in channel.runs:
            name = "two-bit" if burst.two_bit else "one-bit"
            hit[f"{name} burst"] = True
            hit["wiped part 204"] |= wiped_largest(burst) == TWO_BIT_PART_MAX
            if result.dump_sample >= 0:
                hit[f"{name} dump"] = True
                hit["period of both widths"] |= len(period_widths | {burst.two_bit}) == 2
                period_widths = set()
            period_widths.add(burst.two_bit)
    return hit


def matched_words(channel, rng, magnitude):
    """Words whose signs follow the prompt chip of each sample, with magnitudes set at the given rate."""
    probe = channel.burst((0,) * 8)
    offsets = sample_positions(probe, -1) >> 32
    chips = np.array([probe.window.chip(int(offset)) for offset in offsets], dtype=np.uint8)
    mag_i = (rng.random(512) < magnitude).astype(np.uint8)
    mag_q = (rng.random(512) < magnitude).astype(np.uint8)
    return tuple(pack_two_bit_words(chips, mag_i, chips, mag_q))


def saturate_channels(rng, ram, two_bit=True):
    """Two channels on a 10,230-chip code at 1.023 Mchip/s with an input matched to the replica. The carrier
    stays in the table bin of the largest cos + sin for one and of the smallest for the other (no Doppler, the
    phase at the bin centre, so the dither never leaves it). The prompt I parts are then 68 times the sample
    weight, and the sums run into the upper and the lower limit long before the period ends. Each period
    starts inside a group of eight."""
    config = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True)
    entries = range(len(WIPE_COS))
    upper = max(entries, key=lambda index: WIPE_COS[index] + WIPE_SIN[index])
    lower = min(entries, key=lambda index: WIPE_COS[index] + WIPE_SIN[index])
    bin_bits = 32 - (len(WIPE_COS) - 1).bit_length()
    magnitude = SAT_MAGNITUDE if two_bit else 0.0
    channels = []
    for chan, phase_bin, cross_sample in ((40, upper, 3), (41, lower, 260)):
        generator = CodeGenerator(config, ram)
        base, code_frac = place_crossing(generator, 7000 + chan, 1, cross_sample, SAT_CODE_WORD,
                                         int(rng.integers(0, SAT_CODE_WORD)))
        carrier = (phase_bin << bin_bits) + (1 << (bin_bits - 1))
        state = start_state(base, code_frac, carrier, next_epoch=chan)
        channel = Channel(chan, config, ram, 0, 16384, False, state, 0, SAT_CODE_WORD, 0)
        channel.widths = lambda band, block: int(two_bit)
        channel.word_source = lambda channel: matched_words(channel, rng, magnitude)
        channel.plan = {1: "after", SAT_BURSTS - 4: "dump"}
        channels.append(channel)
    return channels


def check_saturation(channels):
    """The full period's prompt I sum must sit at the limit of its side."""
    for channel, limit in zip(channels, (ACC_MAX, ACC_MIN)):
        dumps = [event for _, result in channel.runs for event in result.events if event.kind == DUMP]
        if len(dumps) != 2:
            raise SystemExit(f"channel {channel.chan}: {len(dumps)} dumps, expected the start and the end of "
                             "one period")
        prompt_i = dumps[1].sums[2 * TAP_P]
        if prompt_i != limit & ACC_MASK:
            raise SystemExit(f"channel {channel.chan}: prompt I sum {prompt_i:x} is not at the limit")
        print(f"channel {channel.chan}: period sums " + " ".join(f"{value:06x}" for value in dumps[1].sums))


def long_period_channels(seed):
    """A 55 dB-Hz signal on a 10,230-chip code at 1.023 Mchip/s, tracked at its truth by channel 0 in one-bit
    and channel 1 in two-bit mode, from a period start in the second burst to the next, 10 ms later."""
    rng = np.random.default_rng(seed + 500)
    ram = CodeRam()
    config = codes.truncated_config(rng, 14, 10230, 10230, 9000, galois=True)
    satellite = {"name": "L1-10ms", "band": 0, "mode": "bpsk1", "cn0": LONG_CN0, "code_phase": 10230 - 20.0,
                 "doppler": LONG_DOPPLER, "doppler_rate": 0.0, "carrier_phase": float(rng.uniform(0, 1)),
                 "components": [{"code": config, "quadrature": False, "share": 1.0, "periods_per_bit": 0}]}
    signs, levels = lfg_samples.generate_streams([satellite], ram, 512 * SAT_BURSTS, seed)
    sign_i, sign_q = signs[0]
    _, mag_i = frontend.quantize(levels[0][0], frontend.GAIN_NOMINAL)
    _, mag_q = frontend.quantize(levels[0][1], frontend.GAIN_NOMINAL)
    words = (pack_words(sign_i, sign_q), pack_two_bit_words(sign_i, mag_i, sign_q, mag_q))
    fraction = float(np.mean(np.concatenate([mag_i, mag_q])))
    truth = lfg_samples.truth([satellite], ram)[0]
    channels = []
    for chan in (0, 1):
        channel = truth_channel(chan, truth, 0, ram, 16384, 0)
        channel.widths = lambda band, block, width=chan: width
        channel.word_source = lambda channel, stream=words[chan]: tuple(stream[8 * channel.block:8 * channel.block + 8])
        channel.plan = {1: "after", SAT_BURSTS - 4: "dump"}
        channels.append(channel)
    return channels, ram, fraction


def check_long_period(channels, fraction):
    """The whole period's prompt against the float model's mean for its width, and clear of the limits."""
    amplitude = floatloop.SIGNAL_GAIN * np.sqrt(2 * 10 ** (LONG_CN0 / 10) / floatloop.SAMPLE_RATE)
    gain, spread = floatloop.two_bit_gains(floatloop.threshold_for_fraction(fraction))
    for channel, (signal, noise) in zip(channels, ((np.sqrt(2 / np.pi), 1.0), (gain, spread))):
        dumps = [(index, result) for index, (_, result) in enumerate(channel.runs) if result.dump_sample >= 0]
        if len(dumps) != 2:
            raise SystemExit(f"channel {channel.chan}: expected a partial dump and one whole period")
        (first, start), (last, end) = dumps
        samples = 512 * (last - first) + end.dump_sample - start.dump_sample
        event = next(event for event in end.events if event.kind == DUMP)
        sums = [value - (1 << 24) if value >> 23 else value for value in event.sums]
        prompt = abs(complex(sums[2 * TAP_P], sums[2 * TAP_P + 1]))
        expected = samples * amplitude * signal
        deviation = np.sqrt(samples) * floatloop.SAMPLE_NOISE * noise
        largest = max(abs(value) for value in sums)
        print(f"channel {channel.chan}: {channel.chan + 1}-bit 10 ms period at {LONG_CN0:.0f} dB-Hz, prompt "
              f"{prompt:.0f}, float model {expected:.0f} (noise deviation {deviation:.0f}), largest sum {largest}, "
              f"magnitude fraction {fraction:.3f}")
        if abs(prompt - expected) > LONG_DEVIATIONS * deviation:
            raise SystemExit(f"channel {channel.chan}: prompt {prompt:.0f} is not within {LONG_DEVIATIONS} "
                             f"deviations of {expected:.0f}")
        if largest >= ACC_MAX:
            raise SystemExit(f"channel {channel.chan}: a sum reached the limit")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--edge", action="store_true", help="period starts at window offsets 1 and 2")
    parser.add_argument("--switch", action="store_true", help="commits that switch bank in mid-run")
    parser.add_argument("--sweep", action="store_true",
                        help="commits whose target period starts on each of the last 80 samples of a block")
    parser.add_argument("--two-bit", action="store_true", help="two-bit samples, widths switching by block")
    parser.add_argument("--saturate", action="store_true",
                        help="two channels whose prompt sums saturate over a 10 ms period")
    parser.add_argument("--one-bit", action="store_true", help="with --saturate, a one-bit input")
    parser.add_argument("--long-period", action="store_true",
                        help="a 55 dB-Hz signal over a whole 10 ms period in both widths")
    parser.add_argument("--bursts", type=int, default=16)
    args = parser.parse_args()

    seed = int(os.environ.get("LFG_SEED", "1"))
    rng = np.random.default_rng(seed)
    satellites, ram = lfg_samples.default_scenario(np.random.default_rng(seed))
    for satellite in satellites:
        satellite["code_phase"] += float(rng.uniform(-40.0, 40.0))
        satellite["doppler"] += float(rng.uniform(-300.0, 300.0))
    if args.two_bit:
        streams = two_bit_streams(satellites, ram, 512 * STREAM_BLOCKS, seed)
    else:
        streams = [pack_words(*band) for band in lfg_samples.generate(satellites, ram, 512 * STREAM_BLOCKS, seed)]
    truth = lfg_samples.truth(satellites, ram)
    ram = CodeRam() if args.edge else ram
    if args.long_period:
        channels, ram, fraction = long_period_channels(seed)
        args.bursts = SAT_BURSTS
    elif args.saturate:
        channels = saturate_channels(rng, ram, two_bit=not args.one_bit)
        args.bursts = SAT_BURSTS
    elif args.sweep:
        channels = sweep_channels(rng, ram)
        args.bursts = SWEEP_BURSTS
    elif args.switch:
        channels = switch_channels(rng, ram)
    elif args.edge:
        channels = edge_channels(rng, ram)
    else:
        channels = main_channels(rng, satellites, truth, ram, streams)
    new_configs = {channel.chan: channel.switch.config for channel in channels if channel.switch}
    if args.two_bit:
        for channel in channels:
            channel.widths = block_two_bit

    for channel in channels:
        for run_index in range(args.bursts):
            channel.step(streams, channel.plan.get(run_index))

    dumps = [(c.chan, r.dump_sample) for c in channels for _, r in c.runs if r.dump_sample >= 0]
    corners = [burst for c in channels for burst, _ in c.runs if burst.latch]
    print(f"{len(channels)} channels, {sum(len(c.runs) for c in channels)} bursts, dumps at {dumps}, "
          f"{len(corners)} latches")
    if args.switch or args.sweep:
        switches = [(c.chan, r.dump_sample) for c in channels for _, r in c.runs if r.writeback.sw_dump]
        print(f"switch dumps at {switches}")
        if len(switches) != len(channels):
            raise SystemExit("a channel made no switch dump")
        unfinished = [c.chan for c in channels if c.switch is not None]
        if unfinished:
            raise SystemExit(f"commits of channels {unfinished} did not complete")
        if args.sweep and sorted(sample for _, sample in switches) != list(range(512 - LATE_SAMPLES, 512)):
            raise SystemExit("the switch dumps do not cover each of the last 80 samples once")
    elif args.long_period:
        check_long_period(channels, fraction)
    elif args.saturate:
        check_saturation(channels)
    elif not args.edge:
        missing = [name for name, hit in corner_coverage(channels).items() if not hit]
        if missing:
            raise SystemExit(f"corners not reached: {', '.join(missing)}")
    if args.two_bit:
        missing = [name for name, hit in two_bit_coverage(channels).items() if not hit]
        if missing:
            raise SystemExit(f"two-bit cases not reached: {', '.join(missing)}")

    setup = Setup()
    words = set()
    for channel in channels:
        for config in filter(None, [channel.first_config, new_configs.get(channel.chan)]):
            span = memory_words(config)
            if span and span not in words:
                words.add(span)
                setup.load_ram(ram, *span)
        # The first bank becomes active, and a commit's new bank is written to the shadow after the copy
        setup.program_code(channel.chan, channel.first_config, check=False)
        setup.flip(channel.chan)
        if channel.chan in new_configs:
            setup.program_code(channel.chan, new_configs[channel.chan], check=False)
    write_files(channels, interleave(channels), setup)
    return 0


if __name__ == "__main__":
    sys.exit(main())
