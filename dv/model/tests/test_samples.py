import json
import math

import numpy as np

import lfg_samples
from lfg_model import codes
from lfg_model.code import CodeGenerator, CodeRam, SOURCE_MEMORY
from lfg_model.ring import unpack_word


def test_files_and_truth(tmp_path):
    assert lfg_samples.main(["--seed", "4", "--ms", "0.1", "--out", str(tmp_path / "a")]) == 0
    assert lfg_samples.main(["--seed", "4", "--ms", "0.1", "--out", str(tmp_path / "b")]) == 0
    truth = json.loads((tmp_path / "a" / "truth.json").read_text())
    words = (tmp_path / "a" / "band0.hex").read_text().splitlines()
    assert truth["samples"] == 4096 and len(words) == 4096 // 64
    assert all(len(line) == 32 for line in words)
    assert (tmp_path / "a" / "band1.hex").read_text() == (tmp_path / "b" / "band1.hex").read_text()
    signs = [bit for line in words for bit in unpack_word(int(line, 16))[0]]
    assert 0.4 < sum(signs) / len(signs) < 0.6
    bands = {satellite["band"] for satellite in truth["satellites"]}
    assert bands == {0, 1}
    for satellite in truth["satellites"]:
        for component in satellite["components"]:
            config = codes.config_from_dict(component["code"])
            if config.source == SOURCE_MEMORY:
                ram = CodeRam()
                ram.load_code(config.mem_base, [int(c) for c in component["memory_chips"]])
                assert len(CodeGenerator(config, ram).primary_chips()) == config.length


def test_nco_start_follows_code_phase():
    truth = {"band": 0, "doppler": 0.0, "doppler_rate": 0.0, "code_phase": 1022.5, "carrier_phase": 0.25,
             "chip_rate": 1.023e6, "carrier_hz": 1575.42e6,
             "components": [{"code": {"length": 1023}, "quadrature": False}]}
    start = lfg_samples.nco_start(truth, 0, 0)
    assert (start["period"], start["chip"], start["code_frac"]) == (0, 1022, 1 << 31)
    assert start["carrier"] == 1 << 30
    later = lfg_samples.nco_start(truth, 0, 20)
    assert (later["period"], later["chip"]) == (1, 0)



def test_nco_start_on_the_pilot_phase():
    """Each L5 component, wiped from the generator's own band sum with NCOs started from its image, gives a
    prompt near phase 0. The replica carries the data bits and the secondary code, so no sign is left."""
    seed = 5
    samples = 4 * 40960
    satellites, ram = lfg_samples.default_scenario(np.random.default_rng(seed))
    band1 = list(lfg_samples.band_totals(satellites, ram, samples, seed))[1]
    truth = lfg_samples.truth(satellites, ram)
    ticks = np.arange(samples, dtype=np.float64)
    checked = 0
    for satellite, entry in zip(satellites, truth):
        if satellite["band"] != 1:
            continue
        for part, component in enumerate(satellite["components"]):
            start = lfg_samples.nco_start(entry, part, 0)
            car_fw = start["car_fw"] - (1 << 32) if start["car_fw"] >> 31 else start["car_fw"]
            phase = start["carrier"] / 2 ** 32 + car_fw / 2 ** 32 * ticks
            replica = lfg_samples.component_signal(component, satellite, ticks, ram, None, 64)
            prompt = np.sum(band1 * replica * np.exp(-2j * np.pi * phase))
            offset = math.atan2(prompt.imag, prompt.real) / (2 * math.pi)
            assert abs(offset) < 0.05, (satellite["name"], part, offset)
            checked += 1
    assert checked == 4
