#!/usr/bin/env python3
"""Complex sample streams for two or three bands, one-bit and before quantization, with the truth about every satellite."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "model"))

from lfg_model import codes, frontend  # noqa: E402
from lfg_model.code import CodeGenerator, CodeRam, SOURCE_MEMORY  # noqa: E402
from lfg_model.ring import pack_words, SAMPLES_PER_BLOCK  # noqa: E402

SAMPLE_RATE = 40.92e6
CARRIER_HZ = (1575.42e6, 1176.45e6, 1207.14e6)
CHIP_RATE = {"bpsk1": 1.023e6, "boc11": 1.023e6, "bpsk10": 10.23e6}


def default_scenario(rng):
    """Three satellites on band 0 and two on band 1, one of each signal family."""
    ram = CodeRam()
    e1_pilot = codes.random_chips(rng, 4092)
    ram.load_code(0, e1_pilot)
    satellites = [
        {"name": "L1CA-A", "band": 0, "mode": "bpsk1", "cn0": 48.0, "code_phase": 123.25, "doppler": 1830.0,
         "doppler_rate": -0.9, "carrier_phase": 0.1,
         "components": [{"code": codes.gold_config(rng), "quadrature": False, "share": 1.0,
                         "periods_per_bit": 20}]},
        {"name": "L1CA-B", "band": 0, "mode": "bpsk1", "cn0": 44.0, "code_phase": 871.6, "doppler": -2415.5,
         "doppler_rate": 0.4, "carrier_phase": 0.7,
         "components": [{"code": codes.gold_config(rng, galois_a=True, galois_b=True), "quadrature": False,
                         "share": 1.0, "periods_per_bit": 20}]},
        {"name": "E1C", "band": 0, "mode": "boc11", "cn0": 46.0, "code_phase": 3900.4, "doppler": 640.0,
         "doppler_rate": 0.0, "carrier_phase": 0.35,
         "components": [{"code": codes.memory_config(4092, 0, 25, codes.random_secondary(rng, 25)),
                         "quadrature": False, "share": 1.0, "periods_per_bit": 0}]},
    ]
    for index, (phase, doppler) in enumerate(((5000.5, -1210.0), (9321.75, 3005.0))):
        satellites.append({
            "name": f"L5-{index}", "band": 1, "mode": "bpsk10", "cn0": 47.0 - 2 * index, "code_phase": phase,
            "doppler": doppler, "doppler_rate": 0.6 * (1 - 2 * index), "carrier_phase": 0.2 + 0.3 * index,
            "components": [
                {"code": codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=10,
                                                sec_code=codes.random_secondary(rng, 10)),
                 "quadrature": False, "share": 0.5, "periods_per_bit": 10},
                {"code": codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=20,
                                                sec_code=codes.random_secondary(rng, 20)),
                 "quadrature": True, "share": 0.5, "periods_per_bit": 0},
            ]})
    return satellites, ram


def third_band_scenario(seed):
    """Band 2 satellites: two E5b-like signals with data and pilot, and a 1.023 Mchip/s signal.

    They take their own generator, so adding band 2 leaves every draw of bands 0 and 1 as it was."""
    rng = np.random.default_rng(seed + 2000)
    satellites = []
    # Code phases past whole periods, so the pilots start at secondary indices 37 and 62
    for index, (phase, doppler) in enumerate(((37 * 10230 + 2710.25, 2240.0), (62 * 10230 + 7604.5, -1875.0))):
        satellites.append({
            "name": f"E5b-{index}", "band": 2, "mode": "bpsk10", "cn0": 47.0 - 2 * index, "code_phase": phase,
            "doppler": doppler, "doppler_rate": -0.5 * (1 - 2 * index), "carrier_phase": 0.6 - 0.2 * index,
            "components": [
                {"code": codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=4,
                                                sec_code=codes.random_secondary(rng, 4)),
                 "quadrature": False, "share": 0.5, "periods_per_bit": 4},
                {"code": codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=100,
                                                sec_code=codes.random_secondary(rng, 100)),
                 "quadrature": True, "share": 0.5, "periods_per_bit": 0},
            ]})
    satellites.append({
        "name": "B2-1M", "band": 2, "mode": "bpsk1", "cn0": 46.0, "code_phase": 402.75, "doppler": 915.0,
        "doppler_rate": 0.3, "carrier_phase": 0.45,
        "components": [{"code": codes.gold_config(rng), "quadrature": False, "share": 1.0, "periods_per_bit": 20}]})
    return satellites


def component_signal(component, satellite, ticks, ram, rng, bits_count):
    """Spread and modulated +1/-1 replica of one component at each tick (before the carrier)."""
    config = component["code"]
    generator = CodeGenerator(config, ram)
    primary = np.array(generator.primary_chips(), dtype=np.int64)
    length = config.length
    band = satellite["band"]
    chip_rate = CHIP_RATE[satellite["mode"]]
    time = ticks / SAMPLE_RATE
    extra = satellite["doppler"] * time + 0.5 * satellite["doppler_rate"] * time * time
    position = satellite["code_phase"] + chip_rate * (time + extra / CARRIER_HZ[band])
    whole = np.floor(position).astype(np.int64)
    period = whole // length
    chip = whole - period * length
    sec_bits = np.array([(config.sec_code >> k) & 1 for k in range(config.sec_len)], dtype=np.int64)
    value = primary[chip] ^ sec_bits[period % config.sec_len]
    if component["periods_per_bit"]:
        if "data_bits" not in component:
            component["data_bits"] = [int(b) for b in rng.integers(0, 2, size=bits_count)]
        data = component["data_bits"]
        value ^= np.array(data, dtype=np.int64)[(period // component["periods_per_bit"]) % len(data)]
    replica = 1.0 - 2.0 * value
    if satellite["mode"] == "boc11":
        replica *= np.where(position - whole < 0.5, 1.0, -1.0)
    return replica


LEVEL_SCALE = frontend.LEVEL_SCALE
LEVEL_LIMIT = 32767


def band_totals(satellites, ram, samples, seed, bands=2):
    """Signal plus noise of each band in turn, with unit noise variance per component at the input level."""
    rng = np.random.default_rng(seed + 1000)
    ticks = np.arange(samples, dtype=np.float64)
    for band in range(bands):
        noise = rng.standard_normal(samples) + 1j * rng.standard_normal(samples)
        signal = np.zeros(samples, dtype=np.complex128)
        for satellite in (s for s in satellites if s["band"] == band):
            amplitude = math.sqrt(2.0 * 10 ** (satellite["cn0"] / 10) / SAMPLE_RATE)
            time = ticks / SAMPLE_RATE
            cycles = (satellite["carrier_phase"] + satellite["doppler"] * time
                      + 0.5 * satellite["doppler_rate"] * time * time)
            carrier = np.exp(2j * np.pi * cycles)
            for component in satellite["components"]:
                replica = component_signal(component, satellite, ticks, ram, rng, 64)
                rotation = 1j if component["quadrature"] else 1.0
                signal += amplitude * math.sqrt(component["share"]) * rotation * replica * carrier
        yield signal + noise


def generate(satellites, ram, samples, seed, bands=2):
    """Sign bits (1 for a negative value) of I and Q per band."""
    streams = []
    for total in band_totals(satellites, ram, samples, seed, bands):
        sign_i = (total.real < 0).astype(np.uint8)
        sign_q = (total.imag < 0).astype(np.uint8)
        streams.append((sign_i, sign_q))
    return streams


def level_profile(samples, steps, band):
    """Input level factor at each tick from steps of (tick, dB, band or None for both), which add up."""
    level_db = np.zeros(samples)
    for tick, step_db, step_band in steps:
        if step_band is None or step_band == band:
            level_db[int(tick):] += step_db
    return 10 ** (level_db / 20)


def to_levels(values):
    """Integer sample values at the reference level, LEVEL_SCALE counts per unit noise deviation.

    We round down, so a value is negative exactly when the one-bit generator gives it sign 1."""
    scaled = np.floor(values * LEVEL_SCALE)
    return np.clip(scaled, -LEVEL_LIMIT - 1, LEVEL_LIMIT).astype(np.int16)


def apply_level(levels, factor):
    """Values after a level change, rounded and limited to 16 bits; a factor of 1 leaves them alone."""
    stepped = np.rint(levels.astype(np.float64) * factor)
    return np.clip(stepped, -LEVEL_LIMIT - 1, LEVEL_LIMIT).astype(np.int16)


def generate_streams(satellites, ram, samples, seed, steps=(), bands=2):
    """Sign bits as generate() gives them and the int16 I and Q values before quantization, per band.

    Both come from one draw of noise and data bits. The signs of the values are the sign bits, also after steps
    of up to 6 dB down, which never round a nonzero value to zero. The data bits must not have been drawn yet,
    because a second draw of the same scenario would take a different noise for band 1."""
    if any("data_bits" in component for satellite in satellites for component in satellite["components"]):
        raise ValueError("scenario already generated; make it again from its seed")
    signs = []
    levels = []
    for band, total in enumerate(band_totals(satellites, ram, samples, seed, bands)):
        signs.append(((total.real < 0).astype(np.uint8), (total.imag < 0).astype(np.uint8)))
        level = level_profile(samples, steps, band)
        levels.append((apply_level(to_levels(total.real), level), apply_level(to_levels(total.imag), level)))
    return signs, levels


def level_words(values_i, values_q):
    """One 32-bit word per sample, I in bits 31:16 and Q in bits 15:0, two's complement."""
    high = values_i.astype(np.int64) & 0xFFFF
    low = values_q.astype(np.int64) & 0xFFFF
    return (high << 16) | low


def parse_step(text):
    """TICK:DB or TICK:DB:BAND."""
    parts = text.split(":")
    if len(parts) not in (2, 3):
        raise argparse.ArgumentTypeError(f"step {text!r} is not TICK:DB or TICK:DB:BAND")
    band = int(parts[2]) if len(parts) == 3 else None
    return int(parts[0]), float(parts[1]), band


def nco_start(satellite, component_index, tick):
    """NCO words and prompt position that follow one component of a satellite at a given tick.

    A quadrature component (a pilot) sits a quarter cycle ahead of the satellite's carrier, as band_totals
    builds it, so its start carrier does too."""
    component = satellite["components"][component_index]
    length = component["code"]["length"] if isinstance(component["code"], dict) else component["code"].length
    time = tick / SAMPLE_RATE
    doppler = satellite["doppler"] + satellite["doppler_rate"] * time
    extra = satellite["doppler"] * time + 0.5 * satellite["doppler_rate"] * time * time
    position = satellite["code_phase"] + satellite["chip_rate"] * (time + extra / satellite["carrier_hz"])
    cycles = satellite["carrier_phase"] + satellite["doppler"] * time + 0.5 * satellite["doppler_rate"] * time ** 2
    if component["quadrature"]:
        cycles += 0.25
    whole = math.floor(position)
    period, chip = divmod(whole, length)
    code_fw = satellite["chip_rate"] * (1 + doppler / satellite["carrier_hz"]) / SAMPLE_RATE
    return {
        "carrier": int(round(cycles * 2 ** 32)) & ((1 << 64) - 1),
        "car_fw": int(round(doppler / SAMPLE_RATE * 2 ** 32)) & 0xFFFFFFFF,
        "period": int(period),
        "chip": int(chip),
        "code_frac": int((position - whole) * 2 ** 32) & 0xFFFFFFFF,
        "code_fw": int(round(code_fw * 2 ** 32)),
    }


def truth(satellites, ram):
    entries = []
    for satellite in satellites:
        entry = {key: value for key, value in satellite.items() if key != "components"}
        entry["chip_rate"] = CHIP_RATE[satellite["mode"]]
        entry["carrier_hz"] = CARRIER_HZ[satellite["band"]]
        entry["components"] = []
        for component in satellite["components"]:
            config = component["code"]
            item = {"code": codes.config_to_dict(config), "quadrature": component["quadrature"],
                    "share": component["share"], "periods_per_bit": component["periods_per_bit"],
                    "data_bits": component.get("data_bits", [])}
            if config.source == SOURCE_MEMORY:
                chips = CodeGenerator(config, ram).primary_chips()
                item["memory_chips"] = "".join(str(c) for c in chips)
            entry["components"].append(item)
        entries.append(entry)
    return entries


def parse_cn0(text):
    """NAME:DB, a satellite of the scenario moved to another C/N0."""
    name, _, value = text.rpartition(":")
    if not name:
        raise argparse.ArgumentTypeError(f"C/N0 {text!r} is not NAME:DB")
    return name, float(value)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ms", type=float, default=4.0, help="length in milliseconds, rounded up to blocks")
    parser.add_argument("--out", type=Path, default=Path("."))
    parser.add_argument("--levels", action="store_true",
                        help="also write band<b>_levels.hex, the values before quantization, and "
                             "gain_threshold.hex, the front end's threshold for each gain word")
    parser.add_argument("--step", type=parse_step, action="append", default=[],
                        help="input level step TICK:DB[:BAND] for the values before quantization")
    parser.add_argument("--bands", type=int, choices=(2, 3), default=2,
                        help="3 adds band 2 (E5b); bands 0 and 1 come out the same either way")
    parser.add_argument("--cn0", type=parse_cn0, action="append", default=[],
                        help="satellite NAME:DB at another C/N0; codes, data bits and noise stay those of the seed")
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    satellites, ram = default_scenario(rng)
    if args.bands == 3:
        satellites += third_band_scenario(args.seed)
    moved = dict(args.cn0)
    unknown = set(moved) - {satellite["name"] for satellite in satellites}
    if unknown:
        parser.error(f"no satellite {sorted(unknown)}")
    for satellite in satellites:
        satellite["cn0"] = moved.get(satellite["name"], satellite["cn0"])
    samples = int(math.ceil(args.ms * 1e-3 * SAMPLE_RATE / SAMPLES_PER_BLOCK)) * SAMPLES_PER_BLOCK
    streams, levels = generate_streams(satellites, ram, samples, args.seed, args.step, args.bands)
    args.out.mkdir(parents=True, exist_ok=True)
    for band, (sign_i, sign_q) in enumerate(streams):
        words = pack_words(sign_i, sign_q)
        (args.out / f"band{band}.hex").write_text("".join(f"{word:032x}\n" for word in words))
    record = {"seed": args.seed, "sample_rate": SAMPLE_RATE, "samples": samples, "satellites": truth(satellites, ram)}
    if args.levels or args.step:
        for band, (values_i, values_q) in enumerate(levels):
            words = level_words(values_i, values_q)
            (args.out / f"band{band}_levels.hex").write_text("".join(f"{word:08x}\n" for word in words))
        table = frontend.threshold_table()
        (args.out / "gain_threshold.hex").write_text("".join(f"{value:05x}\n" for value in table))
        record["level_scale"] = LEVEL_SCALE
        record["level_steps"] = [{"tick": tick, "db": step_db, "band": band} for tick, step_db, band in args.step]
    (args.out / "truth.json").write_text(json.dumps(record, indent=1) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
