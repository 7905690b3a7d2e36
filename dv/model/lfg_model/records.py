"""Record formats written by the DMA: 128-bit beats, little-endian."""

from dataclasses import dataclass

BEAT_W = 128
BEAT_MASK = (1 << BEAT_W) - 1

REC_OBS = 0x1
REC_SNAP = 0x2
REC_ACQ = 0x3
REC_HEADER = 0x8


@dataclass(frozen=True)
class Field:
    name: str
    beat: int
    low: int
    width: int
    signed: bool = False


class Layout:
    """Named fields of a fixed-length record; bits not named must be zero."""

    def __init__(self, rtype, beats, fields):
        self.rtype = rtype
        self.beats = beats
        self.fields = [Field("type", 0, 0, 4)] + list(fields)
        self.by_name = {item.name: item for item in self.fields}

    def encode(self, **values):
        beats = [0] * self.beats
        values.setdefault("type", self.rtype)
        for name, value in values.items():
            item = self.by_name[name]
            raw = value & ((1 << item.width) - 1)
            if raw != value and not (item.signed and -(1 << (item.width - 1)) <= value < 0):
                raise ValueError(f"{name} = {value} does not fit {item.width} bits")
            beats[item.beat] |= raw << item.low
        return beats

    def decode(self, beats):
        if len(beats) != self.beats:
            raise ValueError(f"expected {self.beats} beats, got {len(beats)}")
        values = {}
        used = [0] * self.beats
        for item in self.fields:
            raw = (beats[item.beat] >> item.low) & ((1 << item.width) - 1)
            used[item.beat] |= ((1 << item.width) - 1) << item.low
            if item.signed and raw >> (item.width - 1):
                raw -= 1 << item.width
            values[item.name] = raw
        for index, beat in enumerate(beats):
            if beat & ~used[index] & BEAT_MASK:
                raise ValueError(f"nonzero reserved bits in beat {index}: {beat & ~used[index]:#x}")
        if values["type"] != self.rtype:
            raise ValueError(f"record type {values['type']:#x}, expected {self.rtype:#x}")
        return values


OBSERVABLE = Layout(REC_OBS, 2, [
    Field("lock", 0, 4, 4),
    Field("chan", 0, 8, 7),
    Field("chip", 0, 16, 14),
    Field("pscale", 0, 30, 2),
    Field("code_frac", 0, 32, 32),
    Field("car_phase", 0, 64, 32),
    Field("car_cycles", 0, 96, 32, signed=True),
    Field("period", 1, 0, 16),
    Field("slips", 1, 16, 16),
    Field("car_fw", 1, 32, 32),
    Field("prompt_i", 1, 64, 24, signed=True),
    Field("prompt_q", 1, 88, 24, signed=True),
    Field("cn0", 1, 112, 16),
])

EPOCH_HEADER = Layout(REC_HEADER, 2, [
    Field("count", 0, 4, 8),
    Field("tick", 0, 16, 48),
    Field("epoch", 0, 64, 32),
    Field("drops", 0, 96, 32),
    Field("mask", 1, 0, 96),
])

# Fields of a result record from the tag on, the same in both formats
ACQ_RESULT_TAIL = [
    Field("tag", 0, 16, 16),
    Field("noise", 0, 32, 32),
    Field("power1", 0, 64, 32),
    Field("power2", 0, 96, 32),
    Field("power3", 1, 0, 32),
    Field("phase1", 1, 32, 16),
    Field("bin1", 1, 48, 8, signed=True),
    Field("phase2", 1, 56, 16),
    Field("bin2", 1, 72, 8, signed=True),
    Field("phase3", 1, 80, 16),
    Field("bin3", 1, 96, 8, signed=True),
    Field("snapshot", 1, 104, 8),
]

ACQ_RESULT = Layout(REC_ACQ, 2, [
    Field("band", 0, 4, 1),
    Field("peaks", 0, 5, 2),
] + ACQ_RESULT_TAIL)

# Release 1.3: the searched buffer in bit 4, where format 0 had the band, the two-bit band in bits 9:8 and the
# format version in bits 15:12
ACQ_FORMAT_VERSION = 1
ACQ_RESULT_V1 = Layout(REC_ACQ, 2, [
    Field("buffer", 0, 4, 1),
    Field("peaks", 0, 5, 2),
    Field("band", 0, 8, 2),
    Field("version", 0, 12, 4),
] + ACQ_RESULT_TAIL)


def encode_acq_result(**values):
    """A result record of release 1.3, with its format version filled in."""
    values.setdefault("version", ACQ_FORMAT_VERSION)
    return ACQ_RESULT_V1.encode(**values)


def decode_acq_result(beats):
    """Fields of a result record of either format, format 0 read as buffer = band."""
    version = (beats[0] >> 12) & 0xF
    if version == 0:
        values = ACQ_RESULT.decode(beats)
        values.update(buffer=values["band"], version=0)
        return values
    if version != ACQ_FORMAT_VERSION:
        raise ValueError(f"acquisition result format {version}")
    return ACQ_RESULT_V1.decode(beats)


SNAPSHOT_HEADER = Layout(REC_SNAP, 1, [
    Field("state", 0, 4, 3),
    Field("bank", 0, 7, 1),
    Field("chan", 0, 8, 7),
    Field("pending", 0, 15, 1),
    Field("source", 0, 16, 2),
    Field("guard_open", 0, 18, 1),
    Field("guard_slot", 0, 20, 3),
    Field("block", 0, 24, 39),
])

SNAP_SOFTWARE = 0
SNAP_GUARD = 1
SNAP_HANDOVER = 2


SNAPSHOT_WORDS = 32
SNAPSHOT_BEATS = 1 + SNAPSHOT_WORDS // 4


def encode_snapshot(chan, source, block, image_words, **flags):
    """Header beat and the 32-word state image, four words to a beat, word 4k + j in bits 32j + 31:32j of beat k + 1.

    A shorter image is padded with zero words. flags are the other header fields (state, bank, pending,
    guard_open, guard_slot), zero when left out."""
    if len(image_words) > SNAPSHOT_WORDS:
        raise ValueError(f"state image of {len(image_words)} words")
    words = list(image_words) + [0] * (SNAPSHOT_WORDS - len(image_words))
    beats = SNAPSHOT_HEADER.encode(chan=chan, source=source, block=block, **flags)
    for start in range(0, SNAPSHOT_WORDS, 4):
        beat = 0
        for index, word in enumerate(words[start:start + 4]):
            beat |= (word & 0xFFFFFFFF) << (32 * index)
        beats.append(beat)
    return beats


def decode_snapshot(beats):
    if len(beats) != SNAPSHOT_BEATS:
        raise ValueError(f"snapshot record of {len(beats)} beats")
    header = SNAPSHOT_HEADER.decode(beats[:1])
    words = []
    for beat in beats[1:]:
        words += [(beat >> (32 * index)) & 0xFFFFFFFF for index in range(4)]
    header["image"] = words
    return header


def encode_epoch(header, records):
    """A whole epoch unit: header then observable records in ascending channel order."""
    channels = [record["chan"] for record in records]
    if channels != sorted(channels) or len(set(channels)) != len(channels):
        raise ValueError("records must be in ascending channel order")
    mask = 0
    for chan in channels:
        mask |= 1 << chan
    beats = EPOCH_HEADER.encode(count=len(records), mask=mask, **header)
    for record in records:
        beats += OBSERVABLE.encode(**record)
    return beats


def decode_epoch(beats):
    header = EPOCH_HEADER.decode(beats[:2])
    records = [OBSERVABLE.decode(beats[2 + 2 * k:4 + 2 * k]) for k in range(header["count"])]
    channels = [c for c in range(96) if (header["mask"] >> c) & 1]
    if channels != [record["chan"] for record in records]:
        raise ValueError("channel mask does not match the records")
    return header, records


def beats_to_bytes(beats):
    return b"".join(beat.to_bytes(16, "little") for beat in beats)


def bytes_to_beats(data):
    return [int.from_bytes(data[k:k + 16], "little") for k in range(0, len(data), 16)]
