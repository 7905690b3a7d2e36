/* Lists every register address of the C header with its unit and its access. */
#include <stdio.h>
#include <string.h>

#include "lfg_regs.h"

/* Unit numbers as the register testbench counts them */
enum target { SAMPLE, DMA, MEAS, TIME, ACQ, SCHED, CODE, LOOP, RCFG, LOCAL };

/* Readable covers RO, RW and W1C. Absent marks an address that the specification says answers PSLVERR. */
enum access { READABLE, WRITE_ONLY, ABSENT };

enum mode { ADDRESS_LIST, TOP_SCRIPT };

static enum mode output_mode = ADDRESS_LIST;
static unsigned listed = 0;

/*
 * The address list carries "name address unit" for the register testbench, which
 * checks the decode against unit models. The script reads each address through
 * the whole block and checks the answer against the access. Acquisition
 * addresses are left out of the script because that window is not built.
 */
static void entry(const char *name, int chan, unsigned addr, enum target target, enum access access) {
  char label[96];
  if (chan >= 0) {
    snprintf(label, sizeof label, "%s[%d]", name, chan);
  } else {
    snprintf(label, sizeof label, "%s", name);
  }
  /* The testbench reads the name as one word, so spaces from a stringized expression are dropped */
  for (char *from = label, *to = label;; from++) {
    if (*from != ' ') {
      *to++ = *from;
    }
    if (*from == '\0') {
      break;
    }
  }
  listed++;
  if (output_mode == ADDRESS_LIST) {
    printf("%s %05x %d\n", label, addr, (int)target);
    return;
  }
  if (target == ACQ) {
    return;
  }
  printf("M %s\n", label);
  if (access == READABLE) {
    printf("R %05x 0 0\n", addr);
  } else {
    printf("X %05x\n", addr);
  }
}

#define REG(name, target, access) entry(#name, -1, (name), (target), (access))
#define CHAN_REG(chan, offset, target, access) entry(#offset, (chan), LFG_CHAN_BASE(chan) + (offset), (target), (access))

static void globals(void) {
  REG(LFG_ID, LOCAL, READABLE);
  REG(LFG_BUILD, LOCAL, READABLE);
  REG(LFG_SCRATCH, LOCAL, READABLE);
  REG(LFG_TICK_LO, LOCAL, READABLE);
  REG(LFG_TICK_HI, LOCAL, READABLE);
  REG(LFG_TIME_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_EPOCH_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_EPOCH_ENABLE, LOCAL, READABLE);
  REG(LFG_IRQ_SNAP_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_SNAP_ENABLE, LOCAL, READABLE);
  REG(LFG_IRQ_ACQ_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_ACQ_ENABLE, LOCAL, READABLE);
  REG(LFG_IRQ_CHAN_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_CHAN_ENABLE, LOCAL, READABLE);
  REG(LFG_IRQ_TIME_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_TIME_ENABLE, LOCAL, READABLE);
  REG(LFG_IRQ_ERROR_STATUS, LOCAL, READABLE);
  REG(LFG_IRQ_ERROR_ENABLE, LOCAL, READABLE);
  for (unsigned word = 0; word < LFG_IRQ_CHAN_WORDS; word++) {
    entry("LFG_IRQ_CHAN_PENDING", (int)word, LFG_IRQ_CHAN_PENDING(word), LOCAL, READABLE);
    entry("LFG_IRQ_CHAN_MASK", (int)word, LFG_IRQ_CHAN_MASK(word), LOCAL, READABLE);
  }
}

static void sample_and_dma(void) {
  static const unsigned offsets[] = {LFG_RING_BASE_LO, LFG_RING_BASE_HI, LFG_RING_SIZE,      LFG_RING_WR_PTR,
                                     LFG_RING_RD_PTR,  LFG_RING_CTRL,    LFG_RING_STATUS,    LFG_RING_THRESHOLD,
                                     LFG_RING_DROPS,   LFG_RING_FILL};
  REG(LFG_BAL_CTRL, SAMPLE, READABLE);
  REG(LFG_BAL_SEQ, SAMPLE, READABLE);
  REG(LFG_BAL_I_L1, SAMPLE, READABLE);
  REG(LFG_BAL_Q_L1, SAMPLE, READABLE);
  REG(LFG_BAL_I_L5, SAMPLE, READABLE);
  REG(LFG_BAL_Q_L5, SAMPLE, READABLE);
  REG(LFG_WORD_LOST, SAMPLE, READABLE);
  for (unsigned band = 0; band < 2; band++) {
    static const unsigned band_offsets[] = {LFG_WIDTH,        LFG_WIDTH_STATUS, LFG_WIDTH_STAMP_LO, LFG_WIDTH_STAMP_HI,
                                            LFG_GAIN_CFG,     LFG_GAIN_LIMIT,   LFG_GAIN_MANUAL,    LFG_GAIN_STATUS,
                                            LFG_GAIN_COUNT,   LFG_GAIN_STAMP_LO, LFG_GAIN_STAMP_HI, LFG_GAIN_TICK_LO,
                                            LFG_GAIN_TICK_HI};
    for (unsigned index = 0; index < sizeof band_offsets / sizeof band_offsets[0]; index++) {
      char name[40];
      snprintf(name, sizeof name, "LFG_BAND_REG(%u,%02x)", band, band_offsets[index]);
      entry(name, -1, LFG_BAND_REG(band, band_offsets[index]), SAMPLE, READABLE);
    }
  }
  for (unsigned ring = LFG_RING_OBS; ring < LFG_RING_COUNT; ring++) {
    for (unsigned index = 0; index < sizeof offsets / sizeof offsets[0]; index++) {
      char name[40];
      snprintf(name, sizeof name, "LFG_RING_REG(%u,%02x)", ring, offsets[index]);
      entry(name, -1, LFG_RING_REG(ring, offsets[index]), DMA, READABLE);
    }
  }
}

static void measurement(void) {
  REG(LFG_MEAS_BASE, MEAS, READABLE);
  REG(LFG_EPOCH_CTRL, MEAS, READABLE);
  REG(LFG_EPOCH_PERIOD, MEAS, READABLE);
  REG(LFG_EPOCH_FRAC, MEAS, READABLE);
  REG(LFG_EPOCH_FIRST_LO, MEAS, READABLE);
  REG(LFG_EPOCH_FIRST_HI, MEAS, READABLE);
  REG(LFG_GRID_STATUS, MEAS, READABLE);
  REG(LFG_NEXT_INDEX, MEAS, READABLE);
  REG(LFG_NEXT_TICK_LO, MEAS, READABLE);
  REG(LFG_NEXT_TICK_HI, MEAS, READABLE);
  REG(LFG_EPOCH_PUBLISHED, MEAS, READABLE);
  REG(LFG_EPOCH_DROPPED, MEAS, READABLE);
  REG(LFG_GRID_STEP, MEAS, READABLE);
  REG(LFG_SEQ_CMD, MEAS, WRITE_ONLY);
  REG(LFG_SEQ_STATUS, MEAS, READABLE);
  REG(LFG_SEQ_STAMP_LO, MEAS, READABLE);
  REG(LFG_SEQ_STAMP_HI, MEAS, READABLE);
  REG(LFG_SEQ_EPOCH, MEAS, READABLE);
  REG(LFG_RESTORE_SLOT_BASE, MEAS, READABLE);
  for (unsigned word = 0; word < LFG_RESTORE_USED_WORDS; word++) {
    entry("LFG_RESTORE_WORD", (int)word, LFG_RESTORE_WORD(word), MEAS, READABLE);
  }
  entry("LFG_RESTORE_WORD", (int)LFG_RESTORE_USED_WORDS, LFG_RESTORE_WORD(LFG_RESTORE_USED_WORDS), MEAS, ABSENT);
  entry("LFG_RESTORE_SLOT_END", -1, LFG_RESTORE_WORD(LFG_RESTORE_SLOT_WORDS - 1u), MEAS, ABSENT);
}

static void time_unit(void) {
  REG(LFG_TIME_BASE, TIME, READABLE);
  REG(LFG_PPS_CTRL, TIME, READABLE);
  REG(LFG_PPS_OFFSET, TIME, READABLE);
  REG(LFG_PPS_WIDTH, TIME, READABLE);
  REG(LFG_PPS_EVERY, TIME, READABLE);
  REG(LFG_PPS_INDEX, TIME, READABLE);
  REG(LFG_PPS_STATUS, TIME, READABLE);
  REG(LFG_PPS_TARGET_LO, TIME, READABLE);
  REG(LFG_PPS_TARGET_HI, TIME, READABLE);
  REG(LFG_PPS_IN_LO, TIME, READABLE);
  REG(LFG_PPS_IN_HI, TIME, READABLE);
  REG(LFG_PPS_IN_COUNT, TIME, READABLE);
  REG(LFG_PPS_OUT_COUNT, TIME, READABLE);
}

static void scheduler_page(void) {
  REG(LFG_SCHED_BASE, SCHED, READABLE);
  REG(LFG_SCHED_CYCLES, SCHED, READABLE);
  for (unsigned engine = 0; engine < LFG_SCHED_ENGINES; engine++) {
    entry("LFG_SCHED_BUSY", (int)engine, LFG_SCHED_BUSY(engine), SCHED, READABLE);
    entry("LFG_SCHED_BURSTS", (int)engine, LFG_SCHED_BURSTS(engine), SCHED, READABLE);
  }
  REG(LFG_SCHED_MAX_LAG, SCHED, READABLE);
  REG(LFG_SCHED_CTRL, SCHED, WRITE_ONLY);
}

static void acquisition(void) {
  REG(LFG_ACQ_BASE, ACQ, WRITE_ONLY);
}

static void code_ram(void) {
  REG(LFG_CODE_RAM_BASE, CODE, READABLE);
  entry("LFG_CODE_RAM_WORD(last)", -1, LFG_CODE_RAM_WORD(LFG_CODE_RAM_WORDS - 1u), CODE, READABLE);
}

static void channel(int chan) {
  static const unsigned loop_offsets[] = {
      LFG_LOOP_CFG,    LFG_LOOP_BIT_START, LFG_LOOP_PLL_K1, LFG_LOOP_PLL_K2,    LFG_LOOP_PLL_K3,    LFG_LOOP_FLL_K1,
      LFG_LOOP_FLL_K2, LFG_LOOP_DLL_K1,    LFG_LOOP_DLL_K2, LFG_LOOP_AID,       LFG_LOOP_LOCK_CFG,  LFG_LOOP_LOCK_THR,
      LFG_LOOP_CN0_CFG, LFG_LOOP_CN0_OFFSET, LFG_LOOP_CN0_THR, LFG_LOOP_BS_THR};
  CHAN_REG(chan, LFG_CHAN_CMD, SCHED, WRITE_ONLY);
  CHAN_REG(chan, LFG_CHAN_STATUS, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_STAMP_LO, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_STAMP_HI, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_CFG, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_SPACING, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_LAG, SCHED, READABLE);
  CHAN_REG(chan, LFG_CHAN_NEXT_EPOCH, SCHED, READABLE);
  CHAN_REG(chan, LFG_CODE_CFG, CODE, READABLE);
  CHAN_REG(chan, LFG_CODE_LEN, CODE, READABLE);
  CHAN_REG(chan, LFG_CODE_MEM_BASE, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_A_FB, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_A_OUT, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_A_SEED, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_A_RESET, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_B_FB, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_B_OUT, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_B_SEED, CODE, READABLE);
  CHAN_REG(chan, LFG_LFSR_B_RESET, CODE, READABLE);
  CHAN_REG(chan, LFG_SEC_LEN, CODE, READABLE);
  for (unsigned word = 0; word < LFG_SEC_CODE_WORDS; word++) {
    char name[24];
    snprintf(name, sizeof name, "LFG_SEC_CODE(%u)", word);
    entry(name, chan, LFG_CHAN_BASE(chan) + LFG_SEC_CODE(word), CODE, READABLE);
  }
  CHAN_REG(chan, LFG_CHAN_LOOP_BASE, LOOP, READABLE);
  for (unsigned index = 0; index < sizeof loop_offsets / sizeof loop_offsets[0]; index++) {
    char name[24];
    snprintf(name, sizeof name, "LFG_LOOP_REG(%02x)", loop_offsets[index]);
    entry(name, chan, LFG_CHAN_BASE(chan) + loop_offsets[index], LOOP, READABLE);
  }
  CHAN_REG(chan, LFG_LOOP_REG_END, LOOP, ABSENT);
  CHAN_REG(chan, LFG_CHAN_LOOP_END - 4u, LOOP, ABSENT);
  CHAN_REG(chan, LFG_RCFG_GUARD_CFG, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_SNAP_CMD, RCFG, WRITE_ONLY);
  CHAN_REG(chan, LFG_RCFG_STATE, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_TARGET, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_RESULT, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_DECIDE_PERIOD, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_ROLLBACK_LO, RCFG, READABLE);
  CHAN_REG(chan, LFG_RCFG_ROLLBACK_HI, RCFG, READABLE);
}

int main(int argc, char **argv) {
  if (argc > 1 && strcmp(argv[1], "script") == 0) {
    output_mode = TOP_SCRIPT;
    printf("# Reads every header address of the built units, written by header_addresses.c\n");
    printf("I\n");
  } else if (argc > 1) {
    fprintf(stderr, "usage: %s [script]\n", argv[0]);
    return 2;
  }
  globals();
  sample_and_dma();
  measurement();
  time_unit();
  acquisition();
  scheduler_page();
  code_ram();
  channel(0);
  channel(15);
  fprintf(stderr, "%u header addresses listed\n", listed);
  return 0;
}
