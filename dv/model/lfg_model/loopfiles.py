"""Stimulus and expected files for the loop processor testbench, built by running the loop model in stream order.

Stimulus lines (numbers in hex unless noted):

  B engine chan gap       burst header; gap (decimal) is the least number of cycles since the engine's last burst
  D off bank period partial s0 .. s9 two_bit
  S off bank period partial rate s0 .. s9 two_bit   switch dump that changes the chip rate
  L off bank epoch car_cycles car_phase code_period chip code_frac car_fw code_fw
  I chan car_fw code_fw   loop init, after the channel's earlier events have retired
  W addr data strobe      register write that must succeed, after every earlier item has finished
  X addr data strobe      register write that must answer PSLVERR, likewise
  R addr data             register read that must return data
  Y addr                  register read that must answer PSLVERR
  F chan                  bank flip, after every earlier item has finished
  G chan                  bank flip as soon as every earlier event has been sent
  N addr data strobe      write sent right after G, while the copy is pending: must answer PSLVERR
  Z cycles                idle cycles (decimal), after every earlier item has finished
  Q cycles                reset for that many cycles (decimal) as soon as every earlier event has been sent;
                          events not yet retired are lost, and the register read after Q is sent in the first
                          cycle out of reset

Expected lines, one per event or init in stream order:

  U chan lost car_fw code_fw      dump that completed an integration
  P chan                          dump that did not
  O chan epoch car_cycles car_phase code_period chip code_frac car_fw code_fw prompt_i prompt_q cn0 lock slips pscale
  K chan                          init acknowledged
"""

from .loop import LoopProcessor

CHANNEL_BASE = 0x10000
CHANNEL_STRIDE = 0x100
MASK24 = (1 << 24) - 1
MASK32 = (1 << 32) - 1


def address(chan, offset):
    return CHANNEL_BASE + CHANNEL_STRIDE * chan + offset


class LoopStream:
    """Items for the testbench in the order the model takes them."""

    def __init__(self, channels=96):
        self.channels = channels
        self.model = LoopProcessor(channels)
        self.stimulus = []
        self.expected = []
        self.updates = []
        self.events = 0

    # Registers and banks
    def write(self, chan, offset, value, strobe=0xF):
        refused = self.model.reg_write(chan, offset, value & MASK32, strobe)
        self.stimulus.append(f"{'X' if refused else 'W'} {address(chan, offset):05x} {value & MASK32:08x} {strobe:x}")
        return refused

    def read(self, chan, offset):
        value, refused = self.model.reg_read(chan, offset)
        if refused:
            self.stimulus.append(f"Y {address(chan, offset):05x}")
        else:
            self.stimulus.append(f"R {address(chan, offset):05x} {value:08x}")
        return value

    def flip(self, chan, wait=True):
        self.model.flip(chan)
        self.stimulus.append(f"{'F' if wait else 'G'} {chan:02x}")

    def write_during_copy(self, chan, offset, value):
        self.stimulus.append(f"N {address(chan, offset):05x} {value & MASK32:08x} f")

    def configure(self, chan, config, check=False):
        """Both banks of the channel end up holding config, through the shadow and a flip."""
        for offset, value in config.registers():
            assert not self.write(chan, offset, value), f"configuration refused: {config.check()}"
        self.flip(chan)
        if check:
            for offset, _ in config.registers():
                self.read(chan, offset)

    def stage(self, chan, config):
        """Shadow bank of the channel set to config, to become active at the next flip."""
        for offset, value in config.registers():
            assert not self.write(chan, offset, value), f"configuration refused: {config.check()}"

    def idle(self, cycles):
        self.stimulus.append(f"Z {cycles}")

    def reset(self, cycles=4):
        hits = self.model.hits
        self.model = LoopProcessor(self.channels)
        self.model.hits = hits
        self.stimulus.append(f"Q {cycles}")

    # Events
    def init(self, chan, car_fw, code_fw):
        self.model.init(chan, car_fw, code_fw)
        self.stimulus.append(f"I {chan:02x} {car_fw & MASK32:08x} {code_fw & MASK32:08x}")
        self.expected.append(f"K {chan:02x}")

    def burst(self, engine, chan, events, gap=64):
        """events is a list of (group offset, event) in emission order, at most one dump and one latch."""
        assert 1 <= len(events) <= 2 and gap >= 64
        assert all(event.chan == chan for _, event in events)
        offsets = [offset for offset, _ in events]
        assert offsets == sorted(offsets) and len(set(offsets)) == len(offsets) and offsets[-1] < 64
        self.stimulus.append(f"B {engine} {chan:02x} {gap}")
        outcomes = []
        for offset, event in events:
            outcome = self.model.event(event)
            outcomes.append(outcome)
            self.events += 1
            if event.kind == 0:
                sums = " ".join(f"{value & MASK24:06x}" for value in event.sums)
                width = int(getattr(event, "two_bit", 0))
                if getattr(event, "switch", False) and event.rate != 0:
                    self.stimulus.append(f"S {offset:02x} {event.bank} {event.period & MASK32:08x} "
                                         f"{int(event.partial)} {event.rate:x} {sums} {width}")
                else:
                    self.stimulus.append(f"D {offset:02x} {event.bank} {event.period & MASK32:08x} "
                                         f"{int(event.partial)} {sums} {width}")
                if outcome.update:
                    self.updates.append(outcome.update)
                    self.expected.append(f"U {chan:02x} {int(outcome.lock_lost)} {outcome.update.car_fw:08x} "
                                         f"{outcome.update.code_fw:08x}")
                else:
                    self.expected.append(f"P {chan:02x}")
            else:
                core = self.latch_fields(event)
                self.stimulus.append(f"L {offset:02x} {event.bank} {core}")
                self.expected.append(f"O {chan:02x} {core} {outcome.prompt_i & MASK24:06x} "
                                     f"{outcome.prompt_q & MASK24:06x} {outcome.cn0:04x} {outcome.lock:x} "
                                     f"{outcome.slips:04x} {outcome.pscale:x}")
        return outcomes

    @staticmethod
    def latch_fields(event):
        return (f"{event.epoch & MASK32:08x} {event.car_cycles & MASK32:08x} {event.car_phase & MASK32:08x} "
                f"{event.code_period & MASK32:08x} {event.chip & 0x3FFF:04x} {event.code_frac & MASK32:08x} "
                f"{event.car_fw & MASK32:08x} {event.code_fw & MASK32:08x}")

    def save(self, folder, results=()):
        """Writes stimulus.txt, expected.txt and results.txt (lines '1 text' or '0 text' for the testbench)."""
        (folder / "stimulus.txt").write_text("\n".join(self.stimulus) + "\n")
        (folder / "expected.txt").write_text("\n".join(self.expected) + "\n")
        (folder / "results.txt").write_text("".join(f"{int(ok)} {text}\n" for ok, text in results))
