#!/usr/bin/env python3
"""Writes the code generator test's setup, requests and expected windows from the model."""

import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(os.environ.get("LFG_REPO", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(REPO / "dv" / "model"))

from lfg_model import codes, regs  # noqa: E402
from lfg_model.code import CodeConfig, CodeGenerator, CodeRam, CodeState, Lfsr  # noqa: E402
from lfg_model.tbfiles import Setup, memory_words, state_fields  # noqa: E402

WINDOWS_PER_CHANNEL = 24
SEEKS_PER_CHANNEL = 5


def channel_configs(rng, ram):
    example = CodeConfig(combine=True, length=1023, lfsr_a=Lfsr(0x204, 0x200, 0x3FF, 1023),
                         lfsr_b=Lfsr(0x3A6, 0x022, 0x3FF, 1023))
    configs = {
        0: example,
        1: codes.gold_config(rng, sec_len=4, sec_code=codes.random_secondary(rng, 4)),
        2: codes.gold_config(rng, galois_a=True, galois_b=True, sec_len=10, sec_code=codes.random_secondary(rng, 10)),
        3: codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=20, sec_code=codes.random_secondary(rng, 20)),
        4: codes.truncated_config(rng, 14, 10230, 10230, 9001, galois=True, sec_len=100,
                                  sec_code=codes.random_secondary(rng, 100)),
        5: codes.memory_config(1023, 0, 25, codes.random_secondary(rng, 25)),
        6: codes.memory_config(4092, 100, 100, codes.random_secondary(rng, 100)),
        7: codes.memory_config(10230, 984, 1, 1),
        8: CodeConfig(combine=False, length=2000, lfsr_a=Lfsr(0x204, 0x200, 0x155, 700),
                      lfsr_b=Lfsr(0x3A6, 0x022, 0x3FF, 1023), sec_len=10, sec_code=codes.random_secondary(rng, 10)),
        95: codes.gold_config(rng, degree=12, length=4092, galois_a=True, sec_len=4, sec_code=0b0110),
    }
    chips = {5: 1023, 6: 4092, 7: 10230}
    for chan, length in chips.items():
        ram.load_code(configs[chan].mem_base, codes.random_chips(rng, length))
    return configs


def random_base(rng, generator):
    length = generator.config.length
    if rng.random() < 0.4:
        chip = int(rng.integers(length - 170, length))
    else:
        chip = int(rng.integers(0, length))
    sec = int(rng.integers(0, generator.config.sec_len))
    return generator.state_at(int(rng.integers(0, 1 << 32)), chip, sec)


def main():
    seed = int(os.environ.get("LFG_SEED", "1"))
    rng = np.random.default_rng(seed)
    ram = CodeRam()
    configs = channel_configs(rng, ram)
    setup = Setup()

    # Reset values and refused values
    for offset, value in regs.CODE_RESET_VALUES.items():
        setup.read(regs.channel(1, offset), value)
    refused = ((regs.CODE_LEN, 1022), (regs.CODE_LEN, 10231), (regs.SEC_LEN, 0), (regs.SEC_LEN, 101),
               (regs.LFSR_A_RESET, 7), (regs.LFSR_B_RESET, 16384), (regs.MEM_BASE, 0x400), (regs.CODE_CFG, 0x10),
               (regs.SEC_CODE[3], 0x10), (regs.LFSR_A_SEED, 0x4000))
    for offset, value in refused:
        setup.refused(regs.channel(1, offset), value)
    for offset in (regs.CODE_LEN, regs.SEC_LEN, regs.LFSR_A_RESET, regs.LFSR_B_RESET, regs.MEM_BASE, regs.CODE_CFG):
        setup.read(regs.channel(1, offset), regs.CODE_RESET_VALUES[offset])

    # A memory code may not run past the RAM end; the check covers the merged entry
    setup.write(regs.channel(1, regs.CODE_CFG), 1)
    setup.write(regs.channel(1, regs.MEM_BASE), 1020)
    setup.refused(regs.channel(1, regs.CODE_LEN), 1025)
    setup.write(regs.channel(1, regs.CODE_LEN), 1024)
    setup.refused(regs.channel(1, regs.MEM_BASE), 1021)
    setup.read(regs.channel(1, regs.MEM_BASE), 1020)
    setup.write(regs.channel(1, regs.CODE_CFG), 0)
    setup.write(regs.channel(1, regs.MEM_BASE), 1021)

    # Byte strobes merge into the register
    setup.write(regs.channel(1, regs.SEC_CODE[0]), 0x11223344)
    setup.write(regs.channel(1, regs.SEC_CODE[0]), 0xAABBCCDD, strobe=0b0110)
    setup.read(regs.channel(1, regs.SEC_CODE[0]), 0x11BBCC44)

    for chan, config in configs.items():
        words = memory_words(config)
        if words:
            setup.load_ram(ram, *words)
    for address in (0, 100, 984, 1023):
        for apb_word, value in ram.apb_words(address, address):
            setup.read(regs.code_ram(apb_word), value)

    # Code RAM strobes change only their bytes; word 900 is used by no channel
    for part in range(8):
        setup.write(regs.code_ram(8 * 900 + part), 0x01020304 * (part + 1))
    setup.write(regs.code_ram(8 * 900 + 3), 0xF0E0D0C0, strobe=0b1001)
    for part in range(8):
        value = 0x01020304 * (part + 1)
        if part == 3:
            value = (value & 0x00FFFF00) | (0xF0E0D0C0 & 0xFF0000FF)
        setup.read(regs.code_ram(8 * 900 + part), value)

    # Each channel is programmed into its shadow bank 1 and made active
    for chan, config in configs.items():
        setup.program_code(chan, config)
        setup.flip(chan)
    for chan, config in configs.items():
        setup.read(regs.channel(chan, regs.CODE_LEN), config.length)

    # Channel 9 keeps a second configuration in its shadow bank, as during a pending commit
    active_9 = codes.gold_config(rng, sec_len=5, sec_code=0b10101)
    shadow_9 = codes.truncated_config(rng, 13, 10230, 8190, 10230, sec_len=10, sec_code=codes.random_secondary(rng, 10))
    setup.program_code(9, active_9)
    setup.flip(9)
    setup.program_code(9, shadow_9)
    setup.save(Path("setup.txt"))

    banks = {chan: [(1, config)] for chan, config in configs.items()}
    banks[9] = [(1, active_9), (0, shadow_9)]
    lines = []
    for chan, choices in banks.items():
        for bank, config in choices:
            generator = CodeGenerator(config, ram)
            for index in range(WINDOWS_PER_CHANNEL):
                base = random_base(rng, generator)
                advance = int(rng.integers(0, 160)) if index % 4 else int(rng.integers(130, 160))
                window = generator.window(base, advance)
                port = int(rng.integers(0, 2))
                lines.append(f"C {port} {chan:x} {bank} {state_fields(base)} {advance:x} {window.chips:040x} "
                             f"{int(window.wrap)} {window.wrap_off:x} {state_fields(window.next)}")
            for index in range(SEEKS_PER_CHANNEL):
                length = config.length
                chip = int(rng.integers(0, length))
                sec = int(rng.integers(0, config.sec_len))
                period = int(rng.integers(0, 1 << 32))
                advance = [int(rng.integers(0, 1 << 40)), int(rng.integers(0, 3 * length)),
                           (length - chip) % length + int(rng.integers(0, 2)), 0,
                           int(rng.integers(0, 200))][index]
                state = generator.seek(chip, sec, period, advance)
                lines.append(f"S 0 {chan:x} {bank} {chip:x} {sec:x} {period:x} {advance:x} 0 {state_fields(state)}")
    for chan in (96, 127):
        lines.append(f"S 0 {chan:x} 1 5 0 9 3ff 1 {state_fields(CodeState())}")
    order = rng.permutation(len(lines))
    Path("requests.txt").write_text("\n".join(lines[k] for k in order) + "\n")
    write_after_reset(rng, ram, configs)
    return 0


def write_after_reset(rng, ram, configs):
    """A core reset returns both banks to their reset values and keeps the code RAM."""
    setup = Setup()
    for offset, value in regs.CODE_RESET_VALUES.items():
        setup.read(regs.channel(0, offset), value)
    for apb_word, value in ram.apb_words(100, 100):
        setup.read(regs.code_ram(apb_word), value)
    setup.program_code(6, configs[6])
    setup.flip(6)
    setup.save(Path("after_reset.txt"))
    generator = CodeGenerator(configs[6], ram)
    lines = []
    for _ in range(8):
        base = random_base(rng, generator)
        advance = int(rng.integers(0, 160))
        window = generator.window(base, advance)
        lines.append(f"C 0 6 1 {state_fields(base)} {advance:x} {window.chips:040x} {int(window.wrap)} "
                     f"{window.wrap_off:x} {state_fields(window.next)}")
    Path("after_requests.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    sys.exit(main())
