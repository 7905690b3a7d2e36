"""Acquisition bookkeeping: the bands of the two snapshot buffers, per-buffer results, aiding and handover.

The search arithmetic (wipe, decimation, correlation, peaks) is not modelled here."""

from dataclasses import dataclass, field

from . import records, regs
from .engine import MASK32, signed
from .snapshot import handover_image

BUFFERS = 2
SNAPSHOT_MASK = 0xFF


@dataclass(frozen=True)
class Peak:
    phase: int
    bin: int
    power: int
    car_fw: int


@dataclass(frozen=True)
class Memory:
    """Best peak of the last search with peaks on a buffer, and the snapshot it was searched on."""

    car_fw: int
    phase: int
    snapshot: int


@dataclass(frozen=True)
class Search:
    """A search as the start command latches it, after aiding."""

    buffer: int
    band: int
    centre: int
    first: int


@dataclass
class Acquisition:
    capture_cfg: int = regs.ACQ_CAPTURE_RESET
    capture_bands: tuple = regs.capture_bands(regs.ACQ_CAPTURE_RESET)
    snapshot: int = 0
    valid: bool = False
    stale: bool = False
    t_snap: int = 0
    memory: dict = field(default_factory=dict)
    last: dict = None

    def write_capture_cfg(self, value):
        """False for a write that answers PSLVERR."""
        if regs.capture_refused(value):
            return False
        self.capture_cfg = value & 0x33
        return True

    def capture(self, t_snap):
        """A completed capture: the buffers take the bands named when it was accepted."""
        self.capture_bands = regs.capture_bands(self.capture_cfg)
        self.snapshot = (self.snapshot + 1) & SNAPSHOT_MASK
        self.valid = True
        self.stale = False
        self.t_snap = t_snap
        self.memory = {}
        self.last = None

    def time_lost(self):
        self.stale = self.valid

    def has_result(self, buffer):
        """ACQ_STATE bit 24 + buffer."""
        memory = self.memory.get(buffer)
        return memory is not None and memory.snapshot == self.snapshot

    def state_bits(self):
        return sum(int(self.has_result(buffer)) << (24 + buffer) for buffer in range(BUFFERS))

    def start(self, buffer, centre=0, first=0, count=2046, length=1023, aid_centre=False, aid_phase=False,
              car_ratio=0, code_ratio=0, code_offset=0):
        """The search's buffer, band, centre and first phase, or None for a start that answers PSLVERR."""
        if not self.valid or ((aid_centre or aid_phase) and not self.has_result(1 - buffer)):
            return None
        other = self.memory.get(1 - buffer)
        if aid_centre:
            centre = ((signed(other.car_fw, 32) * car_ratio) >> 30) & MASK32
        if aid_phase:
            scaled = ((other.phase * code_ratio) >> 16) + signed(code_offset & 0xFFFF, 16)
            first = (scaled - (count >> 1)) % (2 * length)
        return Search(buffer, self.capture_bands[buffer], centre & MASK32, first)

    def result(self, search, peaks, tag=0, noise=0):
        """Result record of a search with its peaks in order; a result with peaks updates the buffer's memory."""
        values = {"buffer": search.buffer, "band": search.band, "peaks": len(peaks), "tag": tag, "noise": noise,
                  "snapshot": self.snapshot}
        for index, peak in enumerate(peaks, 1):
            values.update({f"power{index}": peak.power, f"phase{index}": peak.phase, f"bin{index}": peak.bin})
        if peaks:
            self.memory[search.buffer] = Memory(peaks[0].car_fw, peaks[0].phase, self.snapshot)
        self.last = {"search": search, "peaks": list(peaks)}
        return records.encode_acq_result(**values)

    def handover(self, peak_index, code_nom=0x0666_6666, aid=(0, 8), period=0, sec=0):
        """Start image of a handover from the last result, or None for a write that answers PSLVERR."""
        if self.last is None or self.stale or peak_index >= len(self.last["peaks"]):
            return None
        peak = self.last["peaks"][peak_index]
        return handover_image(self.t_snap, peak.phase, peak.car_fw, code_nom, aid, period, sec)
