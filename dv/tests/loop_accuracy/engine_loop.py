#!/usr/bin/env python3
"""Carrier-phase accuracy through the bit-exact engine arithmetic and loop model at held Doppler values, on
one-bit or two-bit samples."""

import argparse
import math
import os
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
REPO = Path(os.environ.get("LFG_REPO", HERE.parents[2]))
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "dv" / "gen"))
sys.path.insert(0, str(HERE))

import lfg_samples  # noqa: E402
from lfg_model import codes, engine  # noqa: E402
from lfg_model.code import CodeGenerator, CodeRam  # noqa: E402
from lfg_model.engine import (DUMP, Burst, DumpEvent, LatchEvent, chips_advanced, run_burst, signed,  # noqa: E402
                              start_state)
from lfg_model.floatloop import MAGNITUDE_TARGET, thermal_jitter, threshold_for_fraction  # noqa: E402
from lfg_model.loop import LoopProcessor  # noqa: E402
from lfg_model.ring import pack_two_bit_words, pack_words  # noqa: E402
from prepare import loop_config  # noqa: E402

SAMPLE_RATE = 40.92e6
BLOCK = 512
EPOCH = 40_920
CN0 = 45.0
BANDWIDTH = 10.0
INTEGRATION = 1e-3
RATIO = 1.3
SPACING = 16384
TAP_STEPS = (2, 1, 0, -1, -2)
DOPPLERS = (0.0, 2.0, 20.0, 60.0, 120.0, 1000.0)

# Start errors in carrier phase (cycles), frequency (Hz) and code (chips). The third-order loop takes about
# 1.5 s to work off a 2 Hz error, so we start close and keep the pull-in short.
START_ERRORS = (0.02, 0.2, 0.05)
MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1


def make_satellite(seed, doppler):
    rng = np.random.default_rng(seed)
    return {"name": "L1CA", "band": 0, "mode": "bpsk1", "cn0": CN0, "code_phase": 123.25, "doppler": doppler,
            "doppler_rate": 0.0, "carrier_phase": 0.1, "chip_rate": 1.023e6, "carrier_hz": 1575.42e6,
            "components": [{"code": codes.gold_config(rng), "quadrature": False, "share": 1.0,
                            "periods_per_bit": 20}]}


class Samples:
    """Samples of the satellite in unit noise, made a span at a time as the generator makes them.

    In two-bit mode the magnitude bit is set at the threshold where the gain loop settles, the one that sets it
    on the default target fraction of the noise. The signs are the same in both modes."""

    def __init__(self, satellite, seed, two_bit=False):
        self.satellite = satellite
        self.ram = CodeRam()
        self.data_rng = np.random.default_rng(seed + 1)
        self.noise_rng = np.random.default_rng(seed + 2)
        self.amplitude = math.sqrt(2.0 * 10 ** (satellite["cn0"] / 10) / SAMPLE_RATE)
        self.threshold = threshold_for_fraction(MAGNITUDE_TARGET) if two_bit else None

    def quantize(self, first, last):
        """Sign and magnitude bits of I and Q; the magnitudes are zero in one-bit mode."""
        values = self.levels(first, last)
        signs = [(value < 0).astype(np.uint8) for value in values]
        if self.threshold is None:
            return signs[0], signs[1], np.zeros_like(signs[0]), np.zeros_like(signs[1])
        magnitudes = [(np.abs(value) >= self.threshold).astype(np.uint8) for value in values]
        return signs[0], signs[1], magnitudes[0], magnitudes[1]

    def signs(self, first, last):
        sign_i, sign_q, _, _ = self.quantize(first, last)
        return sign_i, sign_q

    def levels(self, first, last):
        ticks = np.arange(first, last, dtype=np.float64)
        time = ticks / SAMPLE_RATE
        cycles = self.satellite["carrier_phase"] + self.satellite["doppler"] * time
        component = self.satellite["components"][0]
        replica = lfg_samples.component_signal(component, self.satellite, ticks, self.ram, self.data_rng, 4096)
        angle = 2 * np.pi * cycles
        signal_i = self.amplitude * replica * np.cos(angle)
        signal_q = self.amplitude * replica * np.sin(angle)
        noise = self.noise_rng.standard_normal((2, last - first))
        return signal_i + noise[0], signal_q + noise[1]


class Engine:
    """The engine's arithmetic on a run of samples whose carrier and code words do not change."""

    def __init__(self, primary):
        self.primary = np.asarray(primary, dtype=np.float32)
        self.length = len(self.primary)
        self.replica = 1.0 - 2.0 * np.concatenate([self.primary] * 3)
        # Indexed by sign I, sign Q, magnitude I, magnitude Q and wipe index; a set magnitude weighs 3
        entries = len(engine.WIPE_COS)
        wiped_i = np.zeros((2, 2, 2, 2, entries), dtype=np.float32)
        wiped_q = np.zeros((2, 2, 2, 2, entries), dtype=np.float32)
        for bit_i, bit_q, mag_i, mag_q in np.ndindex(2, 2, 2, 2):
            i = (1 - 2 * bit_i) * (1 + 2 * mag_i)
            q = (1 - 2 * bit_q) * (1 + 2 * mag_q)
            for index in range(entries):
                wiped_i[bit_i, bit_q, mag_i, mag_q, index] = i * engine.WIPE_COS[index] + q * engine.WIPE_SIN[index]
                wiped_q[bit_i, bit_q, mag_i, mag_q, index] = q * engine.WIPE_COS[index] - i * engine.WIPE_SIN[index]
        self.wiped_i = wiped_i
        self.wiped_q = wiped_q

    def products(self, bits, first, carrier, car_fw, code, code_fw, period):
        """Per-sample wiped parts and tap replicas from tick first, carrier and code positions at that tick.

        code is the prompt position in chips times 2^32 counted from the start of period 0."""
        sign_i, sign_q, mag_i, mag_q = bits
        count = len(sign_i)
        offsets = np.arange(count, dtype=np.int64)
        ticks = first + offsets
        phase = ((carrier & MASK32) + offsets * car_fw) & MASK32
        index = engine.wipe_index(phase.astype(np.uint64), ticks)
        wiped_i = self.wiped_i[sign_i, sign_q, mag_i, mag_q, index]
        wiped_q = self.wiped_q[sign_i, sign_q, mag_i, mag_q, index]
        prompt = code + offsets * code_fw
        base = (period - 1) * self.length
        taps = []
        for step in TAP_STEPS:
            chip = ((prompt + step * SPACING * (1 << 16)) >> 32) - base
            taps.append(self.replica[chip])
        return wiped_i, wiped_q, taps

    @staticmethod
    def sums(wiped_i, wiped_q, taps, part):
        values = []
        for replica in taps:
            values += [int(np.dot(wiped_i[part], replica[part])), int(np.dot(wiped_q[part], replica[part]))]
        return values


def dump_offset(code, code_fw, boundary, previous):
    """Offset of the first sample whose prompt reaches chip boundary, given the prompt before the first sample.

    The engine compares whole chips of the previous and the current prompt, so a prompt already past the
    boundary before the first sample means no dump here."""
    if (previous >> 32) >= boundary:
        return None
    return max(0, -(-((boundary << 32) - code) // code_fw))


class Channel:
    """Closed loop of one channel: engine arithmetic, bit-exact loop model, latched phases against the truth."""

    def __init__(self, satellite, seed, start_tick, errors, two_bit=False, stream=None, chan=0, config=None,
                 latch_every=0):
        self.satellite = satellite
        self.two_bit = int(two_bit)
        self.samples = Samples(satellite, seed, two_bit)
        component = satellite["components"][0]
        self.generator = CodeGenerator(component["code"], self.samples.ram)
        self.engine = Engine(self.generator.primary_chips())
        self.length = self.engine.length
        start = lfg_samples.nco_start(satellite, 0, start_tick)
        phase_error, frequency_error, code_error = errors
        self.tick = start_tick
        self.carrier = (start["carrier"] - round(phase_error * 2 ** 32)) & MASK64
        self.car_fw = signed((start["car_fw"] + round(frequency_error / SAMPLE_RATE * 2 ** 32)) & MASK32, 32)
        prompt = ((start["period"] * self.length + start["chip"]) << 32) + start["code_frac"]
        self.code = prompt - round(code_error * 2 ** 32)
        self.code_fw = start["code_fw"]
        self.period = self.code // (self.length << 32)
        self.partial = True
        self.carry = [0] * 10
        # With a stream, the dumps also go into the loop processor replay
        self.stream = stream
        self.chan = chan
        config = config or loop_config(order=3, bandwidth=BANDWIDTH)
        if stream is None:
            self.loop = LoopProcessor(chan + 1)
            self.loop.banks[chan] = [config, config]
            self.loop.init(chan, self.car_fw & MASK32, self.code_fw)
        else:
            self.loop = stream.model
            stream.configure(chan, config)
            stream.init(chan, self.car_fw & MASK32, self.code_fw)
        self.latches = []
        self.estimates = []
        # With a stream and latch_every, every latch_every-th epoch also goes to the replay as a latch event
        self.latch_every = latch_every if stream is not None else 0
        self.records = []
        self.dumps = []
        self.next_epoch = -(-start_tick // EPOCH)

    def true_cycles(self, tick):
        time = tick / SAMPLE_RATE
        return self.satellite["carrier_phase"] + self.satellite["doppler"] * time

    def run(self, epochs):
        while len(self.latches) < epochs:
            self.span()

    def span(self):
        """Samples from the current block to the end of the block that holds the next dump."""
        boundary = (self.period + 1) * self.length
        offset = dump_offset(self.code, self.code_fw, boundary, self.code - self.code_fw)
        if offset is None:
            raise RuntimeError(f"prompt already past the start of period {self.period + 1} at tick {self.tick}")
        end = (self.tick + offset) // BLOCK * BLOCK + BLOCK
        count = end - self.tick
        bits = self.samples.quantize(self.tick, end)
        wiped_i, wiped_q, taps = self.engine.products(bits, self.tick, self.carrier, self.car_fw,
                                                      self.code, self.code_fw, self.period)
        before = Engine.sums(wiped_i, wiped_q, taps, slice(0, offset))
        after = Engine.sums(wiped_i, wiped_q, taps, slice(offset, count))

        # Latches of the epochs inside the span, with the words in force
        latches = []
        while self.next_epoch * EPOCH < end:
            tick = self.next_epoch * EPOCH
            carrier = (self.carrier + (tick - self.tick) * self.car_fw) & MASK64
            self.latches.append(carrier / 2 ** 32 - self.true_cycles(tick))
            if self.latch_every and self.next_epoch % self.latch_every == 0:
                latches.append((tick, self.latch_event(tick, carrier)))
            self.next_epoch += 1

        totals = tuple((self.carry[k] + before[k]) & 0xFFFFFF for k in range(10))
        self.dumps.append(totals)
        event = DumpEvent(self.chan, 0, self.period & MASK32, self.partial, totals, two_bit=self.two_bit)
        if self.stream is None:
            outcome = self.loop.dump(event)
        else:
            outcome = self.submit([(self.tick + offset, event)] + latches)
        state = self.loop.states[self.chan]
        if outcome.complete and state.n == 0 and not state.cn0_wait:
            self.estimates.append((len(self.latches), state.cn0))
        self.carry = after
        self.partial = False
        self.period += 1
        self.carrier = (self.carrier + count * self.car_fw) & MASK64
        self.code += count * self.code_fw
        self.tick = end
        if outcome.update:
            self.car_fw = signed(outcome.update.car_fw, 32)
            self.code_fw = outcome.update.code_fw


    def latch_event(self, tick, carrier):
        position = self.code + (tick - self.tick) * self.code_fw
        period, chip = divmod(position >> 32, self.length)
        return LatchEvent(self.chan, 0, self.next_epoch & MASK32, (carrier >> 32) & MASK32, carrier & MASK32,
                          period & MASK32, chip, position & MASK32, self.car_fw & MASK32, self.code_fw)

    def submit(self, timed):
        """Events of one span to the replay in sample order, a dump ahead of a latch on its sample, in bursts of
        one block with at most one dump and one latch on distinct groups. Returns the dump's outcome."""
        timed = sorted(timed, key=lambda item: (item[0], item[1].kind != DUMP))
        bursts = []
        for tick, event in timed:
            block, group = tick // BLOCK, tick % BLOCK // 8
            last = bursts[-1] if bursts else None
            if (last is None or last[0] != block or len(last[1]) == 2 or last[1][-1][0] >= group
                    or last[1][-1][1].kind == event.kind):
                bursts.append((block, []))
            bursts[-1][1].append((group, event))
        dump_outcome = None
        for _, events in bursts:
            for (_, event), outcome in zip(events, self.stream.burst(self.chan % 2, self.chan, events)):
                if event.kind == DUMP:
                    dump_outcome = outcome
                else:
                    self.records.append(outcome)
        return dump_outcome


def check_against_bursts(satellite, seed, blocks=400, two_bit=False):
    """The vectorised arithmetic against the engine model's bursts, open loop, with a word change midway."""
    channel = Channel(satellite, seed, 0, (0.05, 2.0, 0.05), two_bit)
    samples = Samples(satellite, seed, two_bit)
    bits = samples.quantize(0, blocks * BLOCK)
    sign_i, sign_q, mag_i, mag_q = bits
    words = pack_two_bit_words(sign_i, mag_i, sign_q, mag_q) if two_bit else pack_words(sign_i, sign_q)
    generator = channel.generator
    length = channel.length
    start_code = channel.code
    period, chip = divmod(start_code >> 32, length)
    base = generator.base_for_prompt(period, chip, 0)
    state = start_state(base, start_code & MASK32, channel.carrier, partial=True)
    car_fw = channel.car_fw & MASK32
    code_fw = channel.code_fw
    model_dumps = []
    for block in range(blocks):
        if block == blocks // 2:
            car_fw = (car_fw + 12345) & MASK32
            code_fw += 977
        window = generator.window(state.code, chips_advanced(state.code_frac, code_fw))
        result = run_burst(Burst(0, 0, block, state, car_fw, code_fw, SPACING, False, False, 0, window,
                                 tuple(words[8 * block:8 * block + 8]), two_bit=int(two_bit)))
        model_dumps += [tuple(signed(v, 24) for v in e.sums) for e in result.events if e.kind == DUMP]
        state = result.writeback.state

    engine_arith = channel.engine
    carrier, code = channel.carrier, start_code
    car_step, code_step = channel.car_fw, channel.code_fw
    period = start_code // (length << 32)
    carry = [0] * 10
    ours = []
    for half in range(2):
        first, last = half * blocks // 2 * BLOCK, (half + 1) * blocks // 2 * BLOCK
        if half:
            car_step = signed((car_step + 12345) & MASK32, 32)
            code_step += 977
        tick = first
        while tick < last:
            boundary = (period + 1) * length
            offset = dump_offset(code, code_step, boundary, code - code_step)
            end = last if offset is None or tick + offset >= last else tick + offset
            wiped_i, wiped_q, taps = engine_arith.products([bit[tick:end] for bit in bits], tick, carrier,
                                                           car_step, code, code_step, period)
            values = Engine.sums(wiped_i, wiped_q, taps, slice(0, end - tick))
            carry = [carry[k] + values[k] for k in range(10)]
            carrier = (carrier + (end - tick) * car_step) & MASK64
            code += (end - tick) * code_step
            if offset is not None and tick + offset < last:
                ours.append(tuple(carry))
                carry = [0] * 10
                period += 1
            tick = end
    return model_dumps, ours


def run_case(doppler, seed, pull_in, epochs, two_bit=False):
    satellite = make_satellite(seed, doppler)
    channel = Channel(satellite, seed, 4 * BLOCK, START_ERRORS, two_bit)
    channel.run(pull_in + epochs)
    # Costas tracking holds the phase to a half cycle, so errors count from the cell held at the start
    errors = np.array(channel.latches[pull_in:pull_in + epochs])
    relative = errors - round(errors[0] / 0.5) * 0.5
    rms = float(np.sqrt(np.mean(relative ** 2)))
    slips = int(np.count_nonzero(np.abs(relative) > 0.25))
    limits = sorted(name for name in channel.loop.hits if "sat" in name or "clamp" in name)
    return rms, slips, float(np.mean(relative)), channel.loop.states[0].cn0 / 256, limits


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--pull-in", type=int, default=1000, help="epochs left out before the measurement")
    parser.add_argument("--epochs", type=int, default=2000)
    parser.add_argument("--doppler", type=float, nargs="*", default=list(DOPPLERS))
    parser.add_argument("--two-bit", action="store_true", help="two-bit samples at the default magnitude target")
    args = parser.parse_args()
    width = 2 if args.two_bit else 1
    mode = f"{width}-bit"

    model_dumps, ours = check_against_bursts(make_satellite(args.seed, 60.0), args.seed, two_bit=args.two_bit)
    agree = model_dumps == ours and len(ours) >= 2
    print(f"engine accuracy: {mode}, vectorised sums {'equal' if agree else 'DIFFER from'} the engine model's "
          f"bursts ({len(ours)} dumps against {len(model_dumps)})")
    limit = RATIO * thermal_jitter(BANDWIDTH, INTEGRATION, CN0, width=width)
    failed = not agree
    worst = 0.0
    for doppler in args.doppler:
        rms, slips, mean, cn0, limits = run_case(doppler, args.seed, args.pull_in, args.epochs, args.two_bit)
        ok = rms <= limit and slips == 0
        failed |= not ok
        worst = max(worst, rms / limit * RATIO)
        print(f"engine accuracy: {mode}, Doppler {doppler:6.1f} Hz, rms {rms:.5f} cycles, mean {mean:+.5f} cycles, "
              f"limit {limit:.5f} cycles ({rms / limit * RATIO:.2f} times the jitter), {slips} slips, "
              f"C/N0 {cn0:.1f} dB-Hz, limits hit: {', '.join(limits) or 'none'}, {args.epochs} epochs after "
              f"{args.pull_in}: {'PASS' if ok else 'FAIL'}")
    print(f"engine accuracy: {mode}, seed {args.seed}, worst {worst:.2f} times the jitter against {RATIO:.2f}: "
          f"{'FAIL' if failed else 'PASS'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
