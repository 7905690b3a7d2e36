"""The register offsets typed into the model agree with the project's C header."""

import re
from pathlib import Path

from lfg_model import regs
from lfg_model.loop import LOOP_RESET_VALUES

HEADER = Path(__file__).resolve().parents[3] / "include" / "lfg_regs.h"

PAIRS = {
    "ID": "LFG_ID", "ID_VALUE": "LFG_ID_VALUE", "BUILD": "LFG_BUILD", "SCRATCH": "LFG_SCRATCH",
    "TICK_LO": "LFG_TICK_LO", "TICK_HI": "LFG_TICK_HI", "TIME_STATUS": "LFG_TIME_STATUS",
    "EPOCH_STATUS": "LFG_IRQ_EPOCH_STATUS", "EPOCH_ENABLE": "LFG_IRQ_EPOCH_ENABLE",
    "SNAP_STATUS": "LFG_IRQ_SNAP_STATUS", "SNAP_ENABLE": "LFG_IRQ_SNAP_ENABLE",
    "ACQ_STATUS": "LFG_IRQ_ACQ_STATUS", "ACQ_ENABLE": "LFG_IRQ_ACQ_ENABLE",
    "CHAN_STATUS": "LFG_IRQ_CHAN_STATUS", "CHAN_ENABLE": "LFG_IRQ_CHAN_ENABLE",
    "TIME_IRQ_STATUS": "LFG_IRQ_TIME_STATUS", "TIME_IRQ_ENABLE": "LFG_IRQ_TIME_ENABLE",
    "ERROR_STATUS": "LFG_IRQ_ERROR_STATUS", "ERROR_ENABLE": "LFG_IRQ_ERROR_ENABLE",
    "BAL_CTRL": "LFG_BAL_CTRL", "BAL_SEQ": "LFG_BAL_SEQ", "BAL_I_L1": "LFG_BAL_I_L1", "BAL_Q_L1": "LFG_BAL_Q_L1",
    "BAL_I_L5": "LFG_BAL_I_L5", "BAL_Q_L5": "LFG_BAL_Q_L5", "WORD_LOST": "LFG_WORD_LOST",
    "MEAS_BASE": "LFG_MEAS_BASE", "TIME_BASE": "LFG_TIME_BASE", "ACQ_BASE": "LFG_ACQ_BASE",
    "RESTORE_SLOT": "LFG_RESTORE_SLOT_BASE", "RESTORE_SLOT_WORDS": "LFG_RESTORE_SLOT_WORDS",
    "SCHED_BASE": "LFG_SCHED_BASE", "CHANNEL_BASE": "LFG_CHAN_WINDOWS_BASE", "CHANNEL_STRIDE": "LFG_CHAN_WINDOW_SIZE",
    "CODE_RAM_BASE": "LFG_CODE_RAM_BASE", "CODE_RAM_APB_WORDS": "LFG_CODE_RAM_WORDS",
    "CMD": "LFG_CHAN_CMD", "STATUS": "LFG_CHAN_STATUS", "STAMP_LO": "LFG_CHAN_STAMP_LO",
    "STAMP_HI": "LFG_CHAN_STAMP_HI", "CFG": "LFG_CHAN_CFG", "SPACING": "LFG_CHAN_SPACING", "LAG": "LFG_CHAN_LAG",
    "NEXT_EPOCH": "LFG_CHAN_NEXT_EPOCH", "CODE_CFG": "LFG_CODE_CFG", "CODE_LEN": "LFG_CODE_LEN",
    "MEM_BASE": "LFG_CODE_MEM_BASE", "LFSR_A_FB": "LFG_LFSR_A_FB", "LFSR_A_OUT": "LFG_LFSR_A_OUT",
    "LFSR_A_SEED": "LFG_LFSR_A_SEED", "LFSR_A_RESET": "LFG_LFSR_A_RESET", "LFSR_B_FB": "LFG_LFSR_B_FB",
    "LFSR_B_OUT": "LFG_LFSR_B_OUT", "LFSR_B_SEED": "LFG_LFSR_B_SEED", "LFSR_B_RESET": "LFG_LFSR_B_RESET",
    "SEC_LEN": "LFG_SEC_LEN",
}


def header_values():
    values = {}
    for name, number in re.findall(r"#define\s+(LFG_\w+)\s+(0x[0-9a-fA-F]+|\d+)u?\b", HEADER.read_text()):
        values[name] = int(number, 0)
    return values


def test_offsets_match_header():
    values = header_values()
    missing = [header for header in PAIRS.values() if header not in values]
    assert not missing, f"not in the header: {missing}"
    wrong = {name: (getattr(regs, name), values[header]) for name, header in PAIRS.items()
             if getattr(regs, name) != values[header]}
    assert not wrong


def test_ring_registers_match_header():
    values = header_values()
    for name, offset in regs.RING_REGS.items():
        assert values[f"LFG_RING_{name}"] == offset
    assert values["LFG_RING_STRIDE"] == regs.RING_STRIDE


def test_loop_reset_values():
    assert LOOP_RESET_VALUES[regs.LOOP_CFG] == 0x0502
    assert LOOP_RESET_VALUES[regs.AID] == 0x0008_0000
    assert LOOP_RESET_VALUES[regs.LOCK_THR] == 0x0A3D_051F
    assert LOOP_RESET_VALUES[regs.CN0_CFG] == 0x40
    assert LOOP_RESET_VALUES[regs.CN0_OFFSET] == 0x1E00
    assert LOOP_RESET_VALUES[regs.CN0_THR] == 0x2000_2300
    assert LOOP_RESET_VALUES[regs.BS_THR] == 16
