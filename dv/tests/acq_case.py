#!/usr/bin/env python3
"""Acquisition test case: one-bit samples, code, search settings and the expected result record.

The expected record is computed here from the acquisition arithmetic of the
interface specification (wipe, decimation, correlation, noncoherent sums, peak
selection and noise floor), independently of the RTL.
"""

import argparse
import math
from pathlib import Path

import numpy as np

SAMPLE_RATE = 40.92e6
SAMPLES_PER_MS = 40920
SAMPLES_PER_BLOCK = 512
SAMPLES_PER_WORD = 64
COS = np.array([2, 1, -1, -2, -2, -1, 1, 2], dtype=np.int64)
SIN = np.array([1, 2, 2, 1, -1, -2, -2, -1], dtype=np.int64)
CHIP_RATE = {0: 1.023e6, 1: 1.023e6, 2: 10.23e6}
DECIMATION = {0: (20, 2046, 3), 1: (20, 2046, 3), 2: (2, 20460, 1)}

SCENARIOS = {
    # name: snapshot ms, mode, bins, count, first, coh, noncoh, shift, satellites
    "search": dict(snapshot_ms=4, mode=0, bins=21, count=2046, first=0, coh=1, noncoh=4, shift=0,
                   sats=[dict(code=0, cn0=45.0, chips=517.3, doppler=1510.0)]),
    "strong": dict(snapshot_ms=4, mode=0, bins=21, count=2046, first=0, coh=1, noncoh=4, shift=0,
                   sats=[dict(code=0, cn0=50.0, chips=87.6, doppler=-2230.0),
                         dict(code=1, cn0=38.0, chips=640.2, doppler=3120.0)]),
    "reduced": dict(snapshot_ms=1, mode=0, bins=5, count=2046, first=0, coh=1, noncoh=1, shift=0,
                    sats=[dict(code=0, cn0=50.0, chips=301.8, doppler=-480.0)]),
    "window": dict(snapshot_ms=4, mode=0, bins=3, count=700, first=1700, coh=2, noncoh=2, shift=1,
                   sats=[dict(code=0, cn0=47.0, chips=1010.4, doppler=260.0)]),
    "reset": dict(snapshot_ms=4, mode=0, bins=3, count=2046, first=0, coh=1, noncoh=4, shift=0,
                  sats=[dict(code=0, cn0=46.0, chips=222.2, doppler=-420.0)]),
    "boc": dict(snapshot_ms=4, mode=1, bins=3, count=2046, first=0, coh=2, noncoh=2, shift=0,
                sats=[dict(code=0, cn0=47.0, chips=455.1, doppler=-90.0)]),
    "drop": dict(snapshot_ms=4, mode=0, bins=1, count=2046, first=0, coh=4, noncoh=1, shift=2,
                 sats=[dict(code=0, cn0=45.0, chips=700.9, doppler=120.0)]),
    "aid": dict(snapshot_ms=4, mode=0, bins=5, count=2046, first=0, coh=1, noncoh=4, shift=0,
                sats=[dict(code=1, cn0=48.0, chips=30.0, doppler=1000.0)]),
    "handover": dict(snapshot_ms=4, mode=0, bins=3, count=2046, first=0, coh=1, noncoh=4, shift=0,
                     sats=[dict(code=0, cn0=47.0, chips=610.4, doppler=-470.0)]),
    "fast": dict(snapshot_ms=4, mode=2, bins=3, count=1000, first=1500, coh=1, noncoh=4, shift=0,
                 sats=[dict(code=0, cn0=47.0, chips=860.7, doppler=130.0)]),
}


def make_code(rng, length):
    return rng.integers(0, 2, size=length, dtype=np.int64)


def signal_bits(rng, total, sats, codes, mode):
    """Sign bits (1 for -1) of I and Q for one band, from tick 0."""
    n = np.arange(total, dtype=np.float64)
    t = n / SAMPLE_RATE
    z = rng.standard_normal(total) + 1j * rng.standard_normal(total)
    for sat in sats:
        amplitude = math.sqrt(2.0 * 10.0 ** (sat["cn0"] / 10.0) / SAMPLE_RATE)
        code = codes[sat["code"]]
        position = sat["chips"] + CHIP_RATE[mode] * t
        chip = np.floor(position).astype(np.int64) % len(code)
        replica = 1.0 - 2.0 * code[chip]
        if mode == 1:
            replica *= np.where(position - np.floor(position) < 0.5, 1.0, -1.0)
        z += amplitude * replica * np.exp(2j * np.pi * sat["doppler"] * t)
    return (z.real < 0).astype(np.int64), (z.imag < 0).astype(np.int64)


def pack_words(bits_i, bits_q):
    words = []
    for start in range(0, len(bits_i), SAMPLES_PER_WORD):
        value = 0
        for k in range(SAMPLES_PER_WORD):
            value |= int(bits_i[start + k]) << (2 * k)
            value |= int(bits_q[start + k]) << (2 * k + 1)
        words.append(value)
    return words


def wipe_decimate(bits_i, bits_q, word, mode, count):
    """Decimated odd levels vI, vQ of one bin."""
    ratio, _, shift = DECIMATION[mode]
    n = np.arange(count * ratio, dtype=np.uint64)
    theta = (n * np.uint64(word)) & np.uint64(0xFFFFFFFF)
    index = (theta >> np.uint64(29)).astype(np.int64)
    i = 1 - 2 * bits_i[: count * ratio]
    q = 1 - 2 * bits_q[: count * ratio]
    wi = i * COS[index] + q * SIN[index]
    wq = q * COS[index] - i * SIN[index]
    si = wi.reshape(count, ratio).sum(axis=1)
    sq = wq.reshape(count, ratio).sum(axis=1)
    qi = np.clip(si >> shift, -4, 3)
    qq = np.clip(sq >> shift, -4, 3)
    return 2 * qi + 1, 2 * qq + 1


def replica(code, mode):
    half = np.repeat(1 - 2 * code, 2)
    if mode == 1:
        half[1::2] *= -1
    return half


def correlate(values, rep, start):
    """A(phi) = sum_j values[j] * rep[(phi + start + j) mod 2L] for every phi."""
    span = len(rep)
    folded = np.zeros(span, dtype=np.int64)
    np.add.at(folded, np.arange(len(values)) % span, values)
    spectrum = np.conj(np.fft.fft(folded.astype(np.float64))) * np.fft.fft(rep.astype(np.float64))
    circular = np.rint(np.fft.ifft(spectrum).real).astype(np.int64)
    return np.roll(circular, -(start % span))


def sat16(value, shift):
    return np.clip(value >> shift, -32768, 32767)


def search(bits_i, bits_q, code, cfg):
    mode = cfg["mode"]
    _, per_ms, _ = DECIMATION[mode]
    span = 2 * len(code)
    rep = replica(code, mode)
    interval = cfg["coh"] * per_ms
    total = interval * cfg["noncoh"]
    half = cfg["bins"] // 2
    phases = (cfg["first"] + np.arange(cfg["count"])) % span
    peaks = []
    noise_sum = 0
    for k in range(cfg["bins"]):
        word = (cfg["centre"] + (k - half) * cfg["step"]) % (1 << 32)
        vi, vq = wipe_decimate(bits_i, bits_q, word, mode, total)
        energy = np.zeros(span, dtype=np.int64)
        for t in range(cfg["noncoh"]):
            part = slice(t * interval, (t + 1) * interval)
            ai = sat16(correlate(vi[part], rep, t * interval), cfg["shift"])
            aq = sat16(correlate(vq[part], rep, t * interval), cfg["shift"])
            energy = np.minimum(energy + ai * ai + aq * aq, (1 << 32) - 1)
        for index, phase in enumerate(phases):
            power = int(energy[phase])
            noise_sum += power
            peaks = offer(peaks, dict(power=power, index=index, phase=int(phase), bin=k - half, word=word), span)
    noise = noise_sum // (cfg["bins"] * cfg["count"])
    return peaks, noise


def offer(peaks, cand, span):
    def close(a, b):
        if a["bin"] != b["bin"]:
            return False
        d = abs(a["phase"] - b["phase"])
        return min(d, span - d) <= 2
    if any(close(p, cand) and p["power"] >= cand["power"] for p in peaks):
        return peaks
    kept = [p for p in peaks if not close(p, cand)]
    position = sum(1 for p in kept if p["power"] >= cand["power"])
    kept.insert(position, cand)
    return kept[:3]


def record(peaks, noise, cfg, snap_num):
    value = 0x3 | (cfg["band"] << 4) | (len(peaks) << 5) | (cfg["tag"] << 16) | (noise << 32)
    padded = peaks + [dict(power=0, phase=0, bin=0)] * (3 - len(peaks))
    value |= padded[0]["power"] << 64
    value |= padded[1]["power"] << 96
    value |= padded[2]["power"] << 128
    for slot, base in enumerate((160, 184, 208)):
        value |= (padded[slot]["phase"] & 0xFFFF) << base
        value |= (padded[slot]["bin"] & 0xFF) << (base + 16)
    value |= (snap_num & 0xFF) << 232
    return value & ((1 << 128) - 1), value >> 128


CODE_WORD_MAX = 0x4400_0000
T_SNAP = 512


def to_signed(value, bits=32):
    return value - (1 << bits) if value & (1 << (bits - 1)) else value


def handover_image(phase, word, code_nom, ratio, shift, period):
    """Start image of the handover table: tick, chip, code fraction, period, carrier word, code word."""
    code = (code_nom + ((to_signed(word) * ratio) >> shift)) % (1 << 32)
    code_fw = min(max(to_signed(code), 0), CODE_WORD_MAX)
    return [T_SNAP, phase >> 1, (phase & 1) << 31, period, word, code_fw]


def handover_cases(peaks):
    """Handovers from the peaks of the result, with the sequencer's answer (err, cause) for each.

    The signal sits in the lowest bin, so peak 1 has a negative carrier word. The cases cover a plain
    L1 aiding ratio, the clamp at zero, the clamp at the top, a sum that wraps past 2^31 and so clamps at
    the top, the largest shift and the other peaks.
    """
    if to_signed(peaks[0]["word"]) >= 0:
        raise SystemExit("scenario error: peak 1 has no negative carrier word")
    settings = [
        # chan, peak, HO_CODE_NOM, A, s, HO_PERIOD, err, cause
        (5, 0, 0x0666_6666, 43577, 18, 0, 0, 0),
        (17, 0, 0x0000_0100, 65535, 8, 0x1234_5678, 1, 4),
        (94, 0, 0x43FF_FFF0, 1, 31, 7, 0, 0),
        (33, 0, 0x4500_0000, 300, 8, 0, 0, 0),
        (2, 0, 0x8000_0010, 65535, 8, 0xFFFF_FFFF, 1, 1),
        (60, 0, 0x0000_0000, 65535, 31, 3, 0, 0),
    ]
    for peak in range(1, len(peaks)):
        settings.append((40 + peak, peak, 0x4000_0000, 9118, 20, peak, 0, 0))
    cases = []
    for chan, peak, code_nom, ratio, shift, period, err, cause in settings:
        image = handover_image(peaks[peak]["phase"], peaks[peak]["word"], code_nom, ratio, shift, period)
        cases.append([chan, peak, code_nom, ratio, shift, period, err, cause] + image)
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--scenario", default="search", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=".")
    args = parser.parse_args()
    scenario = SCENARIOS[args.scenario]
    rng = np.random.default_rng(1000 + args.seed)
    out = Path(args.out)

    mode = scenario["mode"]
    length = 1023
    codes = [make_code(rng, length) for _ in range(2)]
    snapshot_blocks = 80 * scenario["snapshot_ms"]
    blocks = snapshot_blocks + 3
    total = blocks * SAMPLES_PER_BLOCK
    lead_chips = CHIP_RATE[mode] * SAMPLES_PER_BLOCK / SAMPLE_RATE
    aid = None
    if args.scenario == "aid":
        # Band 1 is searched first, and band 0 is then aided from its best peak
        aid = dict(car_ratio=805306368, code_ratio=98304, offset=-300, count=200, bins=3)
        other = scenario["sats"][0]
        target = 1.5 * 2 * (other["chips"] + lead_chips) + aid["offset"] + 4
        band_sats = [[dict(code=0, cn0=48.0, chips=(target / 2 - lead_chips) % length, doppler=760.0)],
                     scenario["sats"]]
    else:
        band_sats = [scenario["sats"], [dict(code=1, cn0=44.0, chips=12.0, doppler=900.0)]]
    bands = []
    for band in range(2):
        bands.append(signal_bits(rng, total, band_sats[band], codes, mode))
    words = [pack_words(*bands[0]), pack_words(*bands[1])]

    # The testbench captures from block 1 (tick 512)
    search_band = 1 if aid else 0
    cfg = dict(band=search_band, mode=mode, bins=scenario["bins"], count=scenario["count"], first=scenario["first"],
               coh=scenario["coh"], noncoh=scenario["noncoh"], shift=scenario["shift"],
               centre=0, step=52480, tag=0x5a00 + args.seed)
    snap_i = bands[search_band][0][SAMPLES_PER_BLOCK:]
    snap_q = bands[search_band][1][SAMPLES_PER_BLOCK:]
    peaks, noise = search(snap_i, snap_q, codes[search_band], cfg)
    beat0, beat1 = record(peaks, noise, cfg, 1)

    if aid:
        word = peaks[0]["word"]
        signed_word = word - (1 << 32) if word & (1 << 31) else word
        centre = ((signed_word * aid["car_ratio"]) >> 30) & 0xFFFFFFFF
        scaled = ((peaks[0]["phase"] * aid["code_ratio"]) >> 16) + aid["offset"]
        first = (scaled - (aid["count"] >> 1)) % (2 * length)
        cfg2 = dict(cfg, band=0, bins=aid["bins"], count=aid["count"], first=first, centre=centre,
                    tag=cfg["tag"] + 1)
        peaks2, noise2 = search(bands[0][0][SAMPLES_PER_BLOCK:], bands[0][1][SAMPLES_PER_BLOCK:], codes[0], cfg2)
        aid_beats = record(peaks2, noise2, cfg2, 1)
        truth2 = band_sats[0][0]
        phase2 = int(round(2 * (truth2["chips"] + lead_chips) % (2 * length)))
        bin2 = int(round((truth2["doppler"] * 2**32 / SAMPLE_RATE - (centre if centre < 2**31 else centre - 2**32))
                         / cfg["step"]))
        with open(out / "acq_aid.txt", "w") as handle:
            handle.write(f"{aid['car_ratio']} {aid['code_ratio']} {aid['offset'] & 0xFFFF} {aid['bins']} "
                         f"{aid['count']} {cfg2['tag']} {centre} {first} {phase2} {bin2}\n")
            handle.write(f"{aid_beats[0]:032x}\n{aid_beats[1]:032x}\n")
        print(f"aided search: centre {centre} first {first} peaks "
              f"{[(p['phase'], p['bin'], p['power']) for p in peaks2]}")

    if args.scenario == "handover":
        cases = handover_cases(peaks)
        with open(out / "acq_handover.txt", "w") as handle:
            handle.write(f"{len(cases)}\n")
            for case in cases:
                handle.write(" ".join(f"{value:x}" for value in case) + "\n")
        for case in cases:
            print(f"handover chan {case[0]} peak {case[1]}: code word {case[-1]:#010x}")

    with open(out / "acq_words.hex", "w") as handle:
        for band0, band1 in zip(*words):
            handle.write(f"{band0:032x} {band1:032x}\n")
    for index, name in enumerate(("acq_code.hex", "acq_code1.hex")):
        with open(out / name, "w") as handle:
            for start in range(0, length, 8):
                value = sum(int(codes[index][start + k]) << k for k in range(min(8, length - start)))
                handle.write(f"{value:02x}\n")
    integration = cfg["coh"] | (cfg["noncoh"] << 4) | (cfg["shift"] << 8)
    with open(out / "acq_setup.txt", "w") as handle:
        handle.write(f"{len(words[0])} {length} {cfg['mode'] | (search_band << 8)} {cfg['bins']} {cfg['first']} {cfg['count']} "
                     f"{integration} {cfg['tag']} {cfg['centre']} {cfg['step']}\n")
        handle.write(f"{beat0:032x}\n{beat1:032x}\n")
    truth = band_sats[search_band][0]
    truth_phase = 2 * (truth["chips"] + CHIP_RATE[mode] * SAMPLES_PER_BLOCK / SAMPLE_RATE) % (2 * length)
    truth_bin = int(round(truth["doppler"] / 500.0))
    with open(out / "acq_truth.txt", "w") as handle:
        handle.write(f"{int(round(truth_phase))} {truth_bin}\n")
    print(f"peaks {[(p['phase'], p['bin'], p['power']) for p in peaks]} noise {noise}")
    print(f"truth phase {truth_phase:.1f} half chips, bin {truth_bin:+d}")


if __name__ == "__main__":
    main()
