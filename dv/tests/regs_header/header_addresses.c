/* Prints every register address of the C header with the unit that should answer it. */
#include <stdio.h>

#include "lfg_regs.h"

enum target { SAMPLE, DMA, MEAS, TIME, ACQ, SCHED, CODE, LOOP, LOCAL };

#define SHOW(name, target) printf("%s %05x %d\n", #name, (unsigned)(name), (int)(target))
#define SHOW_CHAN(chan, offset, target) \
  printf("%s[%d] %05x %d\n", #offset, (chan), LFG_CHAN_BASE(chan) + (offset), (int)(target))

static void channel(int chan) {
  SHOW_CHAN(chan, LFG_CHAN_CMD, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_STATUS, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_STAMP_LO, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_STAMP_HI, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_CFG, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_SPACING, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_LAG, SCHED);
  SHOW_CHAN(chan, LFG_CHAN_NEXT_EPOCH, SCHED);
  SHOW_CHAN(chan, LFG_CODE_CFG, CODE);
  SHOW_CHAN(chan, LFG_CODE_LEN, CODE);
  SHOW_CHAN(chan, LFG_CODE_MEM_BASE, CODE);
  SHOW_CHAN(chan, LFG_LFSR_A_FB, CODE);
  SHOW_CHAN(chan, LFG_LFSR_A_OUT, CODE);
  SHOW_CHAN(chan, LFG_LFSR_A_SEED, CODE);
  SHOW_CHAN(chan, LFG_LFSR_A_RESET, CODE);
  SHOW_CHAN(chan, LFG_LFSR_B_FB, CODE);
  SHOW_CHAN(chan, LFG_LFSR_B_OUT, CODE);
  SHOW_CHAN(chan, LFG_LFSR_B_SEED, CODE);
  SHOW_CHAN(chan, LFG_LFSR_B_RESET, CODE);
  SHOW_CHAN(chan, LFG_SEC_LEN, CODE);
  for (unsigned word = 0; word < LFG_SEC_CODE_WORDS; word++) {
    printf("LFG_SEC_CODE(%u)[%d] %05x %d\n", word, chan, LFG_CHAN_BASE(chan) + LFG_SEC_CODE(word), CODE);
  }
  SHOW_CHAN(chan, LFG_CHAN_LOOP_BASE, LOOP);
  SHOW_CHAN(chan, LFG_CHAN_LOOP_END - 4u, LOOP);
}

int main(void) {
  SHOW(LFG_ID, LOCAL);
  SHOW(LFG_BUILD, LOCAL);
  SHOW(LFG_SCRATCH, LOCAL);
  SHOW(LFG_TICK_LO, LOCAL);
  SHOW(LFG_TICK_HI, LOCAL);
  SHOW(LFG_TIME_STATUS, LOCAL);
  SHOW(LFG_IRQ_EPOCH_STATUS, LOCAL);
  SHOW(LFG_IRQ_EPOCH_ENABLE, LOCAL);
  SHOW(LFG_IRQ_SNAP_STATUS, LOCAL);
  SHOW(LFG_IRQ_SNAP_ENABLE, LOCAL);
  SHOW(LFG_IRQ_ACQ_STATUS, LOCAL);
  SHOW(LFG_IRQ_ACQ_ENABLE, LOCAL);
  SHOW(LFG_IRQ_CHAN_STATUS, LOCAL);
  SHOW(LFG_IRQ_CHAN_ENABLE, LOCAL);
  SHOW(LFG_IRQ_TIME_STATUS, LOCAL);
  SHOW(LFG_IRQ_TIME_ENABLE, LOCAL);
  SHOW(LFG_IRQ_ERROR_STATUS, LOCAL);
  SHOW(LFG_IRQ_ERROR_ENABLE, LOCAL);
  for (unsigned word = 0; word < LFG_IRQ_CHAN_WORDS; word++) {
    printf("LFG_IRQ_CHAN_PENDING(%u) %05x %d\n", word, LFG_IRQ_CHAN_PENDING(word), LOCAL);
    printf("LFG_IRQ_CHAN_MASK(%u) %05x %d\n", word, LFG_IRQ_CHAN_MASK(word), LOCAL);
  }
  SHOW(LFG_BAL_CTRL, SAMPLE);
  SHOW(LFG_BAL_SEQ, SAMPLE);
  SHOW(LFG_BAL_I_L1, SAMPLE);
  SHOW(LFG_BAL_Q_L1, SAMPLE);
  SHOW(LFG_BAL_I_L5, SAMPLE);
  SHOW(LFG_BAL_Q_L5, SAMPLE);
  SHOW(LFG_WORD_LOST, SAMPLE);
  for (unsigned ring = LFG_RING_OBS; ring <= LFG_RING_ACQ; ring++) {
    static const unsigned offsets[] = {LFG_RING_BASE_LO, LFG_RING_BASE_HI, LFG_RING_SIZE,      LFG_RING_WR_PTR,
                                       LFG_RING_RD_PTR,  LFG_RING_CTRL,    LFG_RING_STATUS,    LFG_RING_THRESHOLD,
                                       LFG_RING_DROPS,   LFG_RING_FILL};
    for (unsigned index = 0; index < sizeof offsets / sizeof offsets[0]; index++) {
      printf("LFG_RING_REG(%u,%02x) %05x %d\n", ring, offsets[index], LFG_RING_REG(ring, offsets[index]), DMA);
    }
  }
  SHOW(LFG_MEAS_BASE, MEAS);
  SHOW(LFG_TIME_BASE, TIME);
  SHOW(LFG_ACQ_BASE, ACQ);
  SHOW(LFG_RESTORE_SLOT_BASE, MEAS);
  printf("LFG_RESTORE_SLOT_END %05x %d\n", LFG_RESTORE_SLOT_BASE + 4u * (LFG_RESTORE_SLOT_WORDS - 1u), MEAS);
  SHOW(LFG_SCHED_BASE, SCHED);
  SHOW(LFG_CODE_RAM_BASE, CODE);
  printf("LFG_CODE_RAM_WORD(last) %05x %d\n", LFG_CODE_RAM_WORD(LFG_CODE_RAM_WORDS - 1u), CODE);
  channel(0);
  channel(15);
  return 0;
}
