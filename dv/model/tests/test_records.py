import pytest

from lfg_model import regs
from lfg_model.records import (ACQ_RESULT, OBSERVABLE, beats_to_bytes, bytes_to_beats, decode_epoch,
                               decode_snapshot, encode_epoch, encode_snapshot)

RECORD = {"lock": 0xA, "chan": 95, "chip": 10229, "code_frac": 0x89ABCDEF, "car_phase": 0x12345678,
          "car_cycles": -3, "period": 0xBEEF, "slips": 2, "car_fw": 0xFFFF0000, "prompt_i": -8388608,
          "prompt_q": 8388607, "pscale": 2, "cn0": 4500}


def test_observable_bit_positions():
    beats = OBSERVABLE.encode(**RECORD)
    assert beats[0] & 0xF == 0x1
    assert (beats[0] >> 8) & 0x7F == 95
    assert (beats[0] >> 16) & 0x3FFF == 10229
    assert (beats[0] >> 30) & 0x3 == 2
    assert beats[0] >> 96 == 0xFFFFFFFD
    assert beats[1] & 0xFFFF == 0xBEEF
    assert (beats[1] >> 64) & 0xFFFFFF == 0x800000
    assert beats[1] >> 112 == 4500
    assert OBSERVABLE.decode(beats) == {"type": 1, **RECORD}


def test_reserved_bits_and_type_are_checked():
    beats = OBSERVABLE.encode(**RECORD)
    with pytest.raises(ValueError):
        OBSERVABLE.decode([beats[0] | (1 << 15), beats[1]])
    with pytest.raises(ValueError):
        OBSERVABLE.decode([beats[0] ^ 0x3, beats[1]])
    with pytest.raises(ValueError):
        OBSERVABLE.encode(chip=1 << 14)


def test_epoch_unit():
    records = [dict(RECORD, chan=c) for c in (2, 40, 95)]
    beats = encode_epoch({"tick": (1 << 48) - 1, "epoch": 7, "drops": 1}, records)
    assert len(beats) == 8
    assert beats[0] & 0xFFF == 0x038
    assert beats[1] == (1 << 2) | (1 << 40) | (1 << 95)
    header, decoded = decode_epoch(beats)
    assert header["tick"] == (1 << 48) - 1 and [r["chan"] for r in decoded] == [2, 40, 95]
    assert bytes_to_beats(beats_to_bytes(beats)) == beats
    with pytest.raises(ValueError):
        encode_epoch({"tick": 0, "epoch": 0, "drops": 0}, records[::-1])


def test_acquisition_and_snapshot():
    values = {"band": 1, "peaks": 3, "tag": 0x55AA, "noise": 1000, "power1": 5, "power2": 4, "power3": 3,
              "phase1": 2045, "bin1": -10, "phase2": 0, "bin2": 10, "phase3": 7, "bin3": 0, "snapshot": 0xC3}
    beats = ACQ_RESULT.encode(**values)
    assert (beats[1] >> 48) & 0xFF == 0xF6
    assert ACQ_RESULT.decode(beats) == {"type": 3, **values}
    snap = encode_snapshot(5, 1, (1 << 39) - 1, list(range(8)))
    assert snap[0] == 0x2 | (5 << 8) | (1 << 16) | (((1 << 39) - 1) << 24)
    assert snap[1] == (3 << 96) | (2 << 64) | (1 << 32)
    assert len(snap) == 9 and snap[3:] == [0] * 6
    assert decode_snapshot(snap)["image"] == list(range(8)) + [0] * 24


def test_register_addresses():
    assert regs.channel(95, regs.CODE_LEN) == 0x15F44
    assert regs.ring(2, "DROPS") == 0x3A0
    assert regs.code_ram(8191) == 0x27FFC
    assert regs.sched_cfg(1, 1, regs.SIG_BPSK10) == 0b1011


def test_acquisition_peak_count_and_snapshot_number():
    beats = ACQ_RESULT.encode(band=0, peaks=2, tag=0x1234, snapshot=0xFF)
    assert beats[0] == 0x3 | (2 << 5) | (0x1234 << 16)
    assert beats[1] == 0xFF << 104
    decoded = ACQ_RESULT.decode(beats)
    assert decoded["peaks"] == 2 and decoded["snapshot"] == 0xFF and decoded["band"] == 0
    with pytest.raises(ValueError):
        ACQ_RESULT.encode(peaks=4)
    with pytest.raises(ValueError):
        ACQ_RESULT.decode([beats[0] | (1 << 7), beats[1]])
    with pytest.raises(ValueError):
        ACQ_RESULT.decode([beats[0], beats[1] | (1 << 112)])


def test_snapshot_header_fields():
    beats = encode_snapshot(95, 2, (1 << 39) - 1, [0] * 32, state=2, bank=1, pending=1, guard_open=1,
                            guard_slot=7)
    assert beats[0] == (0x2 | (2 << 4) | (1 << 7) | (95 << 8) | (1 << 15) | (2 << 16) | (1 << 18) | (7 << 20)
                        | (((1 << 39) - 1) << 24))
    assert len(beats) == 9
    header = decode_snapshot(beats)
    assert (header["state"], header["bank"], header["guard_slot"], header["block"]) == (2, 1, 7, (1 << 39) - 1)
    with pytest.raises(ValueError):
        decode_snapshot([beats[0] | (1 << 63)] + beats[1:])
    with pytest.raises(ValueError):
        encode_snapshot(0, 0, 1 << 39, [])
    with pytest.raises(ValueError):
        encode_snapshot(0, 0, 0, [0] * 33)
    with pytest.raises(ValueError):
        decode_snapshot(beats[:4])
