"""Text files that the SystemVerilog testbenches read: setup commands, requests and expected results."""

from . import regs
from .code import SOURCE_MEMORY


def state_fields(state):
    return " ".join(f"{value:x}" for value in state.fields())


class Setup:
    """Register commands: W write, E write refused, R read and compare, F flip the active bank.

    Each line is a command, an address, a value and the byte strobes."""

    def __init__(self):
        self.lines = []

    def write(self, address, value, strobe=0xF):
        self.lines.append(f"W {address:05x} {value & 0xFFFFFFFF:08x} {strobe:x}")

    def refused(self, address, value, strobe=0xF):
        self.lines.append(f"E {address:05x} {value & 0xFFFFFFFF:08x} {strobe:x}")

    def read(self, address, value):
        self.lines.append(f"R {address:05x} {value & 0xFFFFFFFF:08x} f")

    def flip(self, chan):
        self.lines.append(f"F {chan:02x} 00000000 0")

    def program_code(self, chan, config, check=True):
        for offset, value in config.registers():
            self.write(regs.channel(chan, offset), value)
        if check:
            for offset, value in dict(config.registers()).items():
                self.read(regs.channel(chan, offset), value)

    def load_ram(self, ram, first_word, last_word):
        for apb_word, value in ram.apb_words(first_word, last_word):
            self.write(regs.code_ram(apb_word), value)

    def save(self, path):
        path.write_text("\n".join(self.lines) + "\n")


def memory_words(config):
    """RAM words a memory code occupies."""
    if config.source != SOURCE_MEMORY:
        return None
    return config.mem_base, config.mem_base + (config.length + 255) // 256 - 1
