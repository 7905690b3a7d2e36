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


def test_band_page_registers_match_header():
    values = header_values()
    assert values["LFG_BAND_PAGE_BASE"] == regs.BAND_PAGE_BASE
    assert values["LFG_BAND_PAGE_STRIDE"] == regs.BAND_PAGE_STRIDE
    for name, offset in regs.BAND_PAGE_REGS.items():
        assert values[f"LFG_{name}"] == offset
    shifts = dict(re.findall(r"#define\s+(LFG_\w+)\s+\(1u << (\d+)\)", HEADER.read_text()))
    for band, bit in enumerate(regs.GAIN_LIMIT_ERROR_BITS):
        assert int(shifts[f"LFG_IRQ_ERROR_BAND{band}_GAIN"]) == bit


def test_ring_registers_match_header():
    values = header_values()
    for name, offset in regs.RING_REGS.items():
        assert values[f"LFG_RING_{name}"] == offset
    assert values["LFG_RING_STRIDE"] == regs.RING_STRIDE


def test_loop_reset_values():
    assert LOOP_RESET_VALUES[regs.LOOP_CFG] == 0x0502
    assert LOOP_RESET_VALUES[regs.AID] == 0x0008_0000
    assert LOOP_RESET_VALUES[regs.LOCK_THR] == 0x1000_0800
    assert LOOP_RESET_VALUES[regs.CN0_CFG] == 0x40
    assert LOOP_RESET_VALUES[regs.CN0_OFFSET] == 0x1E00
    assert LOOP_RESET_VALUES[regs.CN0_THR] == 0x2000_2300
    assert LOOP_RESET_VALUES[regs.BS_THR] == 16


# Registers added with the unit sections, model name against header name
UNIT_PAIRS = {
    "EPOCH_CTRL": "LFG_EPOCH_CTRL", "EPOCH_PERIOD": "LFG_EPOCH_PERIOD", "EPOCH_FRAC": "LFG_EPOCH_FRAC",
    "EPOCH_FIRST_LO": "LFG_EPOCH_FIRST_LO", "EPOCH_FIRST_HI": "LFG_EPOCH_FIRST_HI", "GRID_STATUS": "LFG_GRID_STATUS",
    "NEXT_INDEX": "LFG_NEXT_INDEX", "NEXT_TICK_LO": "LFG_NEXT_TICK_LO", "NEXT_TICK_HI": "LFG_NEXT_TICK_HI",
    "PUBLISHED": "LFG_EPOCH_PUBLISHED", "DROPPED": "LFG_EPOCH_DROPPED", "GRID_STEP": "LFG_GRID_STEP",
    "GRID_STEP_LIMIT": "LFG_GRID_STEP_LIMIT", "SEQ_CMD": "LFG_SEQ_CMD", "SEQ_STATUS": "LFG_SEQ_STATUS",
    "SEQ_STAMP_LO": "LFG_SEQ_STAMP_LO", "SEQ_STAMP_HI": "LFG_SEQ_STAMP_HI", "SEQ_EPOCH": "LFG_SEQ_EPOCH",
    "RESTORE_TSRC_LO": "LFG_RESTORE_TSRC_LO", "RESTORE_TSRC_HI": "LFG_RESTORE_TSRC_HI",
    "RESTORE_CAR_PHASE": "LFG_RESTORE_CAR_PHASE", "RESTORE_CAR_CYCLES": "LFG_RESTORE_CAR_CYCLES",
    "RESTORE_CHIP": "LFG_RESTORE_CHIP", "RESTORE_CODE_FRAC": "LFG_RESTORE_CODE_FRAC",
    "RESTORE_PERIOD": "LFG_RESTORE_PERIOD", "RESTORE_SEC_INDEX": "LFG_RESTORE_SEC_INDEX",
    "RESTORE_CAR_FW": "LFG_RESTORE_CAR_FW", "RESTORE_CODE_FW": "LFG_RESTORE_CODE_FW",
    "RESTORE_NEXT_EPOCH": "LFG_RESTORE_NEXT_EPOCH", "RESTORE_USED_WORDS": "LFG_RESTORE_USED_WORDS",
    "PPS_CTRL": "LFG_PPS_CTRL", "PPS_OFFSET": "LFG_PPS_OFFSET", "PPS_WIDTH": "LFG_PPS_WIDTH",
    "PPS_EVERY": "LFG_PPS_EVERY", "PPS_INDEX": "LFG_PPS_INDEX", "PPS_STATUS": "LFG_PPS_STATUS",
    "PPS_TARGET_LO": "LFG_PPS_TARGET_LO", "PPS_TARGET_HI": "LFG_PPS_TARGET_HI", "PPS_IN_LO": "LFG_PPS_IN_LO",
    "PPS_IN_HI": "LFG_PPS_IN_HI", "PPS_IN_COUNT": "LFG_PPS_IN_COUNT", "PPS_OUT_COUNT": "LFG_PPS_OUT_COUNT",
    "ACQ_CMD": "LFG_ACQ_CMD", "ACQ_STATE": "LFG_ACQ_STATE", "ACQ_SNAP_TICK_LO": "LFG_ACQ_SNAP_TICK_LO",
    "ACQ_SNAP_TICK_HI": "LFG_ACQ_SNAP_TICK_HI", "ACQ_SEARCH_CFG": "LFG_ACQ_SEARCH_CFG",
    "ACQ_DOPPLER_CENTRE": "LFG_ACQ_DOPPLER_CENTRE", "ACQ_DOPPLER_STEP": "LFG_ACQ_DOPPLER_STEP",
    "ACQ_BINS": "LFG_ACQ_BINS", "ACQ_PHASE_FIRST": "LFG_ACQ_PHASE_FIRST", "ACQ_PHASE_COUNT": "LFG_ACQ_PHASE_COUNT",
    "ACQ_INTEGRATION": "LFG_ACQ_INTEGRATION", "ACQ_TAG": "LFG_ACQ_TAG",
    "ACQ_AID_CAR_RATIO": "LFG_ACQ_AID_CAR_RATIO", "ACQ_AID_CODE_RATIO": "LFG_ACQ_AID_CODE_RATIO",
    "ACQ_AID_CODE_OFFSET": "LFG_ACQ_AID_CODE_OFFSET", "ACQ_HANDOVER": "LFG_ACQ_HANDOVER",
    "ACQ_HO_CODE_NOM": "LFG_ACQ_HO_CODE_NOM", "ACQ_HO_AID": "LFG_ACQ_HO_AID", "ACQ_HO_PERIOD": "LFG_ACQ_HO_PERIOD",
    "ACQ_USED_CENTRE": "LFG_ACQ_USED_CENTRE", "ACQ_USED_FIRST": "LFG_ACQ_USED_FIRST",
    "ACQ_CYCLES": "LFG_ACQ_CYCLES", "SCHED_CYCLES": "LFG_SCHED_CYCLES", "SCHED_MAX_LAG": "LFG_SCHED_MAX_LAG",
    "SCHED_CTRL": "LFG_SCHED_CTRL", "LOOP_CFG": "LFG_LOOP_CFG", "BIT_START": "LFG_LOOP_BIT_START",
    "AID": "LFG_LOOP_AID", "LOCK_CFG": "LFG_LOOP_LOCK_CFG", "LOCK_THR": "LFG_LOOP_LOCK_THR",
    "CN0_CFG": "LFG_LOOP_CN0_CFG", "CN0_OFFSET": "LFG_LOOP_CN0_OFFSET", "CN0_THR": "LFG_LOOP_CN0_THR",
    "BS_THR": "LFG_LOOP_BS_THR", "LOOP_REGS_END": "LFG_LOOP_REG_END", "GUARD_CFG": "LFG_RCFG_GUARD_CFG",
    "SNAP_CMD": "LFG_RCFG_SNAP_CMD", "RCFG_STATE": "LFG_RCFG_STATE", "TARGET": "LFG_RCFG_TARGET",
    "RESULT": "LFG_RCFG_RESULT", "DECIDE_PERIOD": "LFG_RCFG_DECIDE_PERIOD", "ROLLBACK_LO": "LFG_RCFG_ROLLBACK_LO",
    "ROLLBACK_HI": "LFG_RCFG_ROLLBACK_HI", "SAMPLE_BASE": "LFG_SAMPLE_BASE",
}

# Registers listed as a tuple in the model, against the header's indexed macros at index 0
INDEXED = {"PLL_K": ("LFG_LOOP_PLL_K1", "LFG_LOOP_PLL_K2", "LFG_LOOP_PLL_K3"),
           "FLL_K": ("LFG_LOOP_FLL_K1", "LFG_LOOP_FLL_K2"), "DLL_K": ("LFG_LOOP_DLL_K1", "LFG_LOOP_DLL_K2")}


def header_access():
    """Access noted in the comment of each register macro, as a set of words."""
    access = {}
    pattern = r"#define\s+(LFG_\w+)\s+(0x[0-9a-fA-F]+)u\s*/\*\s*([^*]*)\*/"
    for name, _, comment in re.findall(pattern, HEADER.read_text()):
        access[name] = set(re.findall(r"\b(RO|RW|WO|W1C)\b", comment))
    return access


def test_unit_offsets_match_header():
    values = header_values()
    missing = [header for header in UNIT_PAIRS.values() if header not in values]
    assert not missing, f"not in the header: {missing}"
    wrong = {name: (getattr(regs, name), values[header]) for name, header in UNIT_PAIRS.items()
             if getattr(regs, name) != values[header]}
    assert not wrong
    for name, headers in INDEXED.items():
        assert tuple(values[header] for header in headers) == getattr(regs, name)


def test_sample_input_table():
    # Offsets as the sample input section lists them
    assert (regs.BAL_CTRL, regs.BAL_SEQ, regs.BAL_I_L1, regs.BAL_Q_L1, regs.BAL_I_L5, regs.BAL_Q_L5,
            regs.WORD_LOST) == (0x200, 0x204, 0x208, 0x20C, 0x210, 0x214, 0x218)


def test_header_access_comments_match_model():
    values = header_values()
    access = header_access()
    checked = 0
    for name, header in UNIT_PAIRS.items():
        address = getattr(regs, name)
        table = regs.CHANNEL_ACCESS if address < regs.CHANNEL_STRIDE else regs.UNIT_ACCESS
        if access.get(header) and address in table:
            assert table[address] in access[header], f"{header}: header {access[header]}, model {table[address]}"
            checked += 1
    assert values["LFG_CHAN_CMD"] == regs.CMD and "WO" in access["LFG_CHAN_CMD"]
    assert access["LFG_CHAN_STATUS"] == {"RO", "W1C"}
    assert checked >= 60


def test_windows_do_not_overlap():
    # Every unit register sits in its own window of the address map
    windows = {regs.SAMPLE_BASE: 0x100, regs.RING_BASE: 0x100, regs.MEAS_BASE: 0x100, regs.TIME_BASE: 0x100,
               regs.ACQ_BASE: 0x100, regs.RESTORE_SLOT: 0x100, regs.SCHED_BASE: 0x100}
    for address in regs.UNIT_ACCESS:
        assert sum(base <= address < base + size for base, size in windows.items()) == 1, hex(address)
    for offset in regs.CHANNEL_ACCESS:
        assert 0 <= offset < regs.CHANNEL_STRIDE and offset % 4 == 0
