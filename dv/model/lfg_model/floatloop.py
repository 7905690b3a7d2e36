"""Floating-point signal model that closes the carrier and code loops around the bit-exact loop processor.

The correlator sums of each code period come from the true carrier and code phase of a signal and from the
engine's NCOs, which run on the loop's own words at sample resolution and take a new word from the block after
the dump that produced it. Noise is Gaussian and correlated across the five taps as the code autocorrelation
says. One-bit sampling is a loss of 2/pi in C/N0, and the sums are scaled like the engine's: a wiped one-bit
sample has the mean square of the wipe table's magnitudes (about 2,326) as its noise variance per component, and
the signal passes with the table's mean magnitude times the loss of the dithered phase bins (about 48.07).
Two-bit sampling weighs a sample 3 when its magnitude is set, and its loss follows from the fraction of samples
with the magnitude set.
"""

import math
from dataclasses import dataclass, field

import numpy as np

from .engine import WIPE_COS, WIPE_SIN, DumpEvent, LatchEvent

SAMPLE_RATE = 40.92e6
ONE_BIT_LOSS = 2 / math.pi
WIPE_MAGNITUDES = np.hypot(WIPE_COS, WIPE_SIN)
SAMPLE_NOISE = float(np.sqrt(np.mean(WIPE_MAGNITUDES ** 2)))

# The index error is the sum of the bin's rounding and the dither, each uniform over one bin
HALF_BIN = math.pi / len(WIPE_COS)
SIGNAL_GAIN = float(np.mean(WIPE_MAGNITUDES)) * (math.sin(HALF_BIN) / HALF_BIN) ** 2
SAMPLES_PER_BLOCK = 512
CHUNK = 64
TAP_STEPS = np.array((2, 1, 0, -1, -2), dtype=float)
MASK24 = (1 << 24) - 1
MASK32 = (1 << 32) - 1
SUM_LIMIT = (1 << 23) - 1


def effective_cn0(cn0_dbhz, one_bit=True, width=None):
    """C/N0 as a ratio (Hz), less the one-bit quantization loss when asked, or the loss of the given sample
    width (1 or 2) at the default magnitude target."""
    if width is not None:
        return 10 ** (cn0_dbhz / 10) * quantization_loss(width)
    return 10 ** (cn0_dbhz / 10) * (ONE_BIT_LOSS if one_bit else 1.0)


# Two-bit samples
MAGNITUDE_WEIGHT = 3
MAGNITUDE_TARGET = 1 / 3


def normal_density(x):
    return math.exp(-0.5 * x * x) / math.sqrt(2 * math.pi)


def magnitude_fraction(threshold):
    """Fraction of Gaussian samples with |x| at or above a threshold in units of the noise deviation."""
    return math.erfc(threshold / math.sqrt(2))


def threshold_for_fraction(fraction):
    """Threshold (in noise deviations) at which the given fraction of samples has the magnitude bit set."""
    low, high = 0.0, 10.0
    for _ in range(100):
        middle = 0.5 * (low + high)
        if magnitude_fraction(middle) > fraction:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def two_bit_gains(threshold, weight=MAGNITUDE_WEIGHT):
    """Signal gain E[x q(x)] and noise deviation sqrt(E[q^2]) of the sign-magnitude quantizer on unit noise.

    q is +-1 below the threshold and +-weight at or above it. For a weak signal the output holds the input
    signal times the gain (Bussgang), so the C/N0 after quantization is C/N0 times gain^2 / E[q^2]."""
    gain = 2 * (normal_density(0.0) + (weight - 1) * normal_density(threshold))
    power = 1 + (weight * weight - 1) * magnitude_fraction(threshold)
    return gain, math.sqrt(power)


def two_bit_loss(fraction=MAGNITUDE_TARGET, weight=MAGNITUDE_WEIGHT):
    """C/N0 factor of two-bit quantization when the given fraction of samples has the magnitude set."""
    gain, deviation = two_bit_gains(threshold_for_fraction(fraction), weight)
    return (gain / deviation) ** 2


def quantization_loss(width, fraction=MAGNITUDE_TARGET):
    """C/N0 factor of one-bit (width 1) or two-bit (width 2) sampling."""
    if width == 1:
        return ONE_BIT_LOSS
    if width == 2:
        return two_bit_loss(fraction)
    raise ValueError(f"width {width}")


def prompt_per_sample(cn0_dbhz, width, fraction=MAGNITUDE_TARGET):
    """Mean prompt that one wiped sample adds for a signal at the given C/N0, on the engine's scale."""
    if width == 1:
        gain = math.sqrt(ONE_BIT_LOSS)
    else:
        gain = two_bit_gains(threshold_for_fraction(fraction))[0]
    return SIGNAL_GAIN * gain * math.sqrt(2 * 10 ** (cn0_dbhz / 10) / SAMPLE_RATE)


def expected_cn0_dbhz(cn0_dbhz, width, fraction=MAGNITUDE_TARGET):
    """C/N0 that an estimator on the engine's sums should report for a signal in the given sample width."""
    return cn0_dbhz + 10 * math.log10(quantization_loss(width, fraction))


def thermal_jitter(bandwidth, integration, cn0_dbhz, one_bit=True, width=None):
    """Thermal-noise PLL jitter in cycles, with the Costas squaring term."""
    cn0 = effective_cn0(cn0_dbhz, one_bit, width)
    return math.sqrt(bandwidth / cn0 * (1 + 1 / (2 * integration * cn0))) / (2 * math.pi)


def triangle(x):
    return np.maximum(0.0, 1.0 - np.abs(x))


def word(frequency):
    """NCO word for a frequency in Hz (cycles or chips per second)."""
    return round(frequency / SAMPLE_RATE * 2 ** 32) & MASK32


def signed32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


@dataclass
class Component:
    share: float = 1.0
    bit_periods: int = 0


@dataclass
class Signal:
    """Carrier Doppler with a rate, code Doppler tied to it, and a data and a pilot component."""

    cn0_dbhz: float = 45.0
    doppler: float = 1000.0
    rate: float = 0.0
    phase: float = 0.0
    chip_rate: float = 1.023e6
    code_length: int = 1023
    carrier_ratio: float = 1540.0
    code_phase: float = 0.0
    components: dict = field(default_factory=lambda: {0: Component(1.0, 20), 1: Component(0.0, 0)})
    bit_start: int = 0
    seed: int = 0
    width: int = 1
    fraction: float = MAGNITUDE_TARGET

    def __post_init__(self):
        self.rng = np.random.default_rng(self.seed)
        self.bits = {}

    def carrier(self, samples):
        t = np.asarray(samples, dtype=float) / SAMPLE_RATE
        return self.phase + self.doppler * t + 0.5 * self.rate * t * t

    def frequency(self, sample):
        return self.doppler + self.rate * sample / SAMPLE_RATE

    def code(self, samples):
        t = np.asarray(samples, dtype=float) / SAMPLE_RATE
        return self.code_phase + self.chip_rate * t + (self.carrier(samples) - self.phase) / self.carrier_ratio

    def bit(self, component, period):
        periods = self.components[component].bit_periods
        if not periods:
            return 1.0
        index = (period - self.bit_start) // periods
        if index not in self.bits:
            self.bits[index] = 1.0 if self.rng.random() < 0.5 else -1.0
        return self.bits[index]


@dataclass
class Truth:
    period: int
    phase_error: float
    code_error: float
    frequency_error: float
    sample: int
    update: bool


class Tracker:
    """One channel in closed loop: signal, NCOs at sample resolution and the bit-exact loop.

    step() runs one code period. Its submit argument hands the events of the burst to the loop and returns the
    outcomes, and the bank and component it is given are those of the configuration in force for the period."""

    def __init__(self, signal, chan, spacing=0.25, frequency_error=0.0, phase_error=0.0, code_error=0.0,
                 start_sample=0, period=None):
        self.signal = signal
        self.chan = chan
        self.spacing = spacing
        self.sample = start_sample
        carrier = float(signal.carrier(start_sample)) - phase_error
        self.car = round(carrier * 2 ** 32)
        chips = float(signal.code(start_sample)) - code_error
        self.code = round(chips * 2 ** 32)
        self.car_fw = signed32(word(signal.frequency(start_sample) + frequency_error))
        code_rate = signal.chip_rate + signal.frequency(start_sample) / signal.carrier_ratio
        self.code_fw = word(code_rate)
        self.period = int(self.code // (signal.code_length << 32)) if period is None else period
        self.pending = None
        self.partial = True
        self.epoch = 0
        self.truths = []
        tap_offsets = TAP_STEPS * spacing
        self.noise_shape = self.tap_noise_shape(tap_offsets)
        self.noise_rng = np.random.default_rng(signal.seed + 7919)

    @staticmethod
    def tap_noise_shape(offsets):
        correlation = triangle(offsets[:, None] - offsets[None, :])
        values, vectors = np.linalg.eigh(correlation)
        return vectors * np.sqrt(np.maximum(values, 0.0))

    def start_words(self):
        return self.car_fw & MASK32, self.code_fw

    # NCO positions at sample n within the current period
    def segments(self, end):
        """(first, last, car_fw, code_fw) pieces from the period start to end with their words."""
        if self.pending and self.pending[0] < end:
            switch = max(self.pending[0], self.sample)
            pieces = [(self.sample, switch, self.car_fw, self.code_fw),
                      (switch, end, self.pending[1], self.pending[2])]
        else:
            pieces = [(self.sample, end, self.car_fw, self.code_fw)]
        return [piece for piece in pieces if piece[1] > piece[0]]

    def dump_sample(self):
        """First sample whose prompt lies in the next period."""
        boundary = (self.period + 1) * self.signal.code_length << 32
        position = self.code
        first = self.sample
        rate = self.code_fw
        if self.pending and self.pending[0] > first:
            switch = self.pending[0]
            steps = max(0, -(-(boundary - position) // rate))
            if first + steps <= switch:
                return first + steps
            position += (switch - first) * rate
            first = switch
            rate = self.pending[2]
        elif self.pending:
            rate = self.pending[2]
        return first + max(0, -(-(boundary - position) // rate))

    def positions(self, samples, pieces):
        """Carrier cycles and code chips of the NCOs at the given (float) samples."""
        car = np.empty_like(samples)
        code = np.empty_like(samples)
        car_base = self.car
        code_base = self.code
        for first, last, car_fw, code_fw in pieces:
            inside = (samples >= first) & (samples < last)
            offset = samples[inside] - first
            car[inside] = (car_base + offset * car_fw) / 2 ** 32
            code[inside] = (code_base + offset * code_fw) / 2 ** 32
            car_base += (last - first) * car_fw
            code_base += (last - first) * code_fw
        return car, code, car_base, code_base

    def correlate(self, end):
        pieces = self.segments(end)
        edges = np.arange(self.sample, end, CHUNK, dtype=float)
        widths = np.minimum(CHUNK, end - edges)
        points = edges + widths / 2
        car, code, car_end, code_end = self.positions(points, pieces)
        phase = self.signal.carrier(points) - car
        tau = self.signal.code(points) - code
        rotor = np.exp(2j * math.pi * phase) * widths
        taps = triangle(tau[None, :] - TAP_STEPS[:, None] * self.spacing) @ rotor / widths.sum()
        error = float(np.sum(phase * widths) / widths.sum())
        code_error = float(np.sum(tau * widths) / widths.sum())
        return taps, error, code_error, car_end, code_end, pieces

    def sums(self, taps, component, samples):
        part = self.signal.components[component]
        if self.signal.width == 1:
            amplitude = samples * SIGNAL_GAIN * math.sqrt(2 * effective_cn0(self.signal.cn0_dbhz) / SAMPLE_RATE)
            deviation = SAMPLE_NOISE
        else:
            # A wiped two-bit sample carries the input amplitude times the quantizer gain, in noise of the
            # quantizer's own deviation, both on the wipe's scale
            gain, spread = two_bit_gains(threshold_for_fraction(self.signal.fraction))
            amplitude = samples * SIGNAL_GAIN * gain * math.sqrt(2 * 10 ** (self.signal.cn0_dbhz / 10) / SAMPLE_RATE)
            deviation = SAMPLE_NOISE * spread
        amplitude *= math.sqrt(part.share) * self.signal.bit(component, self.period)
        noise = math.sqrt(samples) * deviation * (self.noise_shape @ self.noise_rng.standard_normal((5, 2)))
        values = []
        for tap in range(5):
            value = amplitude * taps[tap] + complex(noise[tap, 0], noise[tap, 1])
            values += [int(np.clip(round(value.real), -SUM_LIMIT - 1, SUM_LIMIT)),
                       int(np.clip(round(value.imag), -SUM_LIMIT - 1, SUM_LIMIT))]
        return values

    def step(self, bank, component, submit, latch=False):
        """One code period: its dump (and a latch on the dump sample if asked) through the loop."""
        end = self.dump_sample()
        taps, error, code_error, car_end, code_end, pieces = self.correlate(end)
        values = self.sums(taps, component, end - self.sample)
        events = [DumpEvent(self.chan, bank, self.period & MASK32, self.partial,
                            tuple(value & MASK24 for value in values), two_bit=int(self.signal.width == 2))]
        last_car_fw, last_code_fw = pieces[-1][2], pieces[-1][3]
        if latch:
            position = code_end - ((self.period + 1) * self.signal.code_length << 32)
            events.append(LatchEvent(self.chan, bank, self.epoch, (car_end >> 32) & MASK32, car_end & MASK32,
                                     (self.period + 1) & MASK32, int(position >> 32) & 0x3FFF, position & MASK32,
                                     last_car_fw & MASK32, last_code_fw))
            self.epoch += 1
        outcomes = submit(events)

        middle = (self.sample + end) / 2
        frequency_error = self.signal.frequency(middle) - last_car_fw / 2 ** 32 * SAMPLE_RATE
        update = outcomes[0].update
        self.truths.append(Truth(self.period, error, code_error, frequency_error, end, update is not None))

        self.car, self.code = car_end, code_end
        self.car_fw, self.code_fw = last_car_fw, last_code_fw
        if self.pending and self.pending[0] <= end:
            self.pending = None
        if update:
            block_after = (end // SAMPLES_PER_BLOCK + 1) * SAMPLES_PER_BLOCK
            self.pending = (block_after, signed32(update.car_fw), update.code_fw)
        self.sample = end
        self.period += 1
        self.partial = False
        return outcomes


def tracking_error(truths, first, count, ambiguity):
    """RMS phase error in cycles over count periods from index first, against the cell held at first.

    Returns (rms, slips): a slip is any period whose error leaves the cell of ambiguity (a half cycle on the
    data component, a whole cycle on the pilot) that the loop held at the start."""
    errors = np.array([truth.phase_error for truth in truths[first:first + count]])
    cell = round(errors[0] / ambiguity) * ambiguity
    relative = errors - cell
    slips = int(np.count_nonzero(np.abs(relative) > ambiguity / 2))
    return float(np.sqrt(np.mean(relative ** 2))), slips


def cell_changes(truths, first, ambiguity):
    """Number of times the phase error moves to another cell of the ambiguity after index first."""
    cells = np.round(np.array([truth.phase_error for truth in truths[first:]]) / ambiguity)
    return int(np.count_nonzero(np.diff(cells)))
