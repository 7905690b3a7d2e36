/* Llanfyllin-GNSS register map, as given in the interface specification (Registers, and the register sections of each unit). */
#ifndef LFG_REGS_H
#define LFG_REGS_H

/* Access is noted per register: RO (any write answers PSLVERR), RW, WO (any read answers PSLVERR) and W1C. */

/* Address windows */
#define LFG_GLOBAL_BASE          0x00000u
#define LFG_IRQ_BASE             0x00100u
#define LFG_SAMPLE_BASE          0x00200u
#define LFG_DMA_BASE             0x00300u
#define LFG_MEAS_BASE            0x00400u
#define LFG_TIME_BASE            0x00500u
#define LFG_ACQ_BASE             0x00600u
#define LFG_RESTORE_SLOT_BASE    0x00800u
#define LFG_RESTORE_SLOT_WORDS   64u
#define LFG_SCHED_BASE           0x01000u
#define LFG_CHAN_WINDOWS_BASE    0x10000u
#define LFG_CHAN_WINDOW_SIZE     0x100u
#define LFG_CHAN_BASE(c)         (LFG_CHAN_WINDOWS_BASE + LFG_CHAN_WINDOW_SIZE * (unsigned)(c))
#define LFG_CODE_RAM_BASE        0x20000u
#define LFG_CODE_RAM_WORDS       8192u
#define LFG_CODE_RAM_WORD(a)     (LFG_CODE_RAM_BASE + 4u * (unsigned)(a))

/* Global registers */
#define LFG_ID                   0x00000u /* RO */
#define LFG_ID_VALUE             0x4c464711u
#define LFG_ID_MAJOR(id)         (((id) >> 4) & 0xfu)
#define LFG_ID_MINOR(id)         ((id) & 0xfu)
#define LFG_BUILD                0x00004u /* RO */
#define LFG_BUILD_CHANNELS_SHIFT 0
#define LFG_BUILD_CHANNELS_MASK  0x000000ffu
#define LFG_BUILD_LANES8_SHIFT   8
#define LFG_BUILD_LANES8_MASK    0x0000ff00u
#define LFG_BUILD_SNAP_MS_SHIFT  16
#define LFG_BUILD_SNAP_MS_MASK   0x000f0000u
#define LFG_BUILD_FULL_VALUE     0x00048060u
#define LFG_BUILD_REDUCED_VALUE  0x00011010u
#define LFG_SCRATCH              0x00008u /* RW */
#define LFG_TICK_LO              0x0000cu /* RO, a read captures TICK_HI */
#define LFG_TICK_HI              0x00010u /* RO */
#define LFG_TICK_HI_MASK         0x0000ffffu
#define LFG_TIME_STATUS          0x00014u /* RO */
#define LFG_TIME_STATUS_VALID    (1u << 0)
#define LFG_TIME_STATUS_LOST     (1u << 1)

/* Interrupt block, one status (W1C) and enable (RW) pair per class */
#define LFG_IRQ_EPOCH_STATUS     0x00100u /* W1C */
#define LFG_IRQ_EPOCH_ENABLE     0x00104u /* RW */
#define LFG_IRQ_EPOCH_PUBLISHED  (1u << 0)
#define LFG_IRQ_EPOCH_DROPPED    (1u << 1)
#define LFG_IRQ_EPOCH_THRESHOLD  (1u << 2)
#define LFG_IRQ_SNAP_STATUS      0x00108u /* W1C */
#define LFG_IRQ_SNAP_ENABLE      0x0010cu /* RW */
#define LFG_IRQ_SNAP_WRITTEN     (1u << 0)
#define LFG_IRQ_SNAP_DROPPED     (1u << 1)
#define LFG_IRQ_SNAP_THRESHOLD   (1u << 2)
#define LFG_IRQ_SNAP_RESTORED    (1u << 3)
#define LFG_IRQ_SNAP_RESTORE_FAIL (1u << 4)
#define LFG_IRQ_ACQ_STATUS       0x00110u /* W1C */
#define LFG_IRQ_ACQ_ENABLE       0x00114u /* RW */
#define LFG_IRQ_ACQ_DONE         (1u << 0)
#define LFG_IRQ_ACQ_DROPPED      (1u << 1)
#define LFG_IRQ_ACQ_THRESHOLD    (1u << 2)
#define LFG_IRQ_ACQ_HANDOVER     (1u << 3)
#define LFG_IRQ_ACQ_CAPTURED     (1u << 4)
#define LFG_IRQ_ACQ_CAPTURE_ABORT (1u << 5)
#define LFG_IRQ_ACQ_FAILED       (1u << 6)
#define LFG_IRQ_CHAN_STATUS      0x00118u /* RO */
#define LFG_IRQ_CHAN_ENABLE      0x0011cu /* RW */
#define LFG_IRQ_CHAN_ANY         (1u << 0)
#define LFG_IRQ_TIME_STATUS      0x00120u /* W1C */
#define LFG_IRQ_TIME_ENABLE      0x00124u /* RW */
#define LFG_IRQ_TIME_PPS_IN      (1u << 0)
#define LFG_IRQ_TIME_PPS_LATE    (1u << 1)
#define LFG_IRQ_TIME_PPS_FIRED   (1u << 2)
#define LFG_IRQ_ERROR_STATUS     0x00128u /* W1C */
#define LFG_IRQ_ERROR_ENABLE     0x0012cu /* RW */
#define LFG_IRQ_ERROR_TIME_LOST  (1u << 0)
#define LFG_IRQ_ERROR_BAND0_LOST (1u << 1)
#define LFG_IRQ_ERROR_BAND1_LOST (1u << 2)
#define LFG_IRQ_ERROR_OBS_AXI    (1u << 3)
#define LFG_IRQ_ERROR_SNAP_AXI   (1u << 4)
#define LFG_IRQ_ERROR_ACQ_AXI    (1u << 5)
#define LFG_IRQ_ERROR_BAND0_GAIN (1u << 6)
#define LFG_IRQ_ERROR_BAND1_GAIN (1u << 7)
#define LFG_IRQ_CHAN_PENDING(w)  (0x00140u + 4u * (unsigned)(w)) /* W1C */
#define LFG_IRQ_CHAN_MASK(w)     (0x00150u + 4u * (unsigned)(w)) /* RW */
#define LFG_IRQ_CHAN_WORDS       3u
#define LFG_IRQ_CHAN_WORD(c)     ((unsigned)(c) / 32u)
#define LFG_IRQ_CHAN_BIT(c)      (1u << ((unsigned)(c) % 32u))

/* Sample input */
#define LFG_BAL_CTRL             0x00200u /* RW, reset 0x0a */
#define LFG_BAL_CTRL_LOG_MASK    0x0000001fu
#define LFG_BAL_CTRL_LOG_MIN     1u
#define LFG_BAL_CTRL_LOG_MAX     20u
#define LFG_BAL_SEQ              0x00204u /* RO */
#define LFG_BAL_I_L1             0x00208u /* RO */
#define LFG_BAL_Q_L1             0x0020cu /* RO */
#define LFG_BAL_I_L5             0x00210u /* RO */
#define LFG_BAL_Q_L5             0x00214u /* RO */
#define LFG_WORD_LOST            0x00218u /* RO */
#define LFG_WORD_LOST_L1_MASK    0x0000ffffu
#define LFG_WORD_LOST_L5_SHIFT   16
#define LFG_WORD_LOST_L5_MASK    0xffff0000u

/* Width and gain page of band b, offsets below added to LFG_BAND_REG(b, 0) */
#define LFG_BAND_PAGE_BASE       0x00240u
#define LFG_BAND_PAGE_STRIDE     0x40u
#define LFG_BAND_REG(b, off)     (LFG_BAND_PAGE_BASE + LFG_BAND_PAGE_STRIDE * (unsigned)(b) + (unsigned)(off))
#define LFG_WIDTH                0x00u /* RW, stamped, reset 0 */
#define LFG_WIDTH_TWO_BIT        (1u << 0)
#define LFG_WIDTH_STATUS         0x04u /* RO */
#define LFG_WIDTH_STATUS_TWO_BIT (1u << 0)
#define LFG_WIDTH_STATUS_PENDING (1u << 1)
#define LFG_WIDTH_STATUS_SPACING (1u << 2)
#define LFG_WIDTH_STAMP_LO       0x08u /* RO */
#define LFG_WIDTH_STAMP_HI       0x0cu /* RO */
#define LFG_WIDTH_STAMP_HI_MASK  0x0000007fu
#define LFG_WIDTH_SPACING_BLOCKS 799u
#define LFG_GAIN_CFG             0x10u /* RW, stamped, reset 0x55550560 */
#define LFG_GAIN_CFG_RESET       0x55550560u
#define LFG_GAIN_CFG_MODE_MASK   0x00000003u
#define LFG_GAIN_MODE_MANUAL     0u
#define LFG_GAIN_MODE_AUTO       1u
#define LFG_GAIN_MODE_FROZEN     2u
#define LFG_GAIN_CFG_WINDOW_SHIFT 4
#define LFG_GAIN_CFG_WINDOW_MASK 0x000000f0u
#define LFG_GAIN_CFG_WINDOW_MAX  9u
#define LFG_GAIN_CFG_SHIFT_SHIFT 8
#define LFG_GAIN_CFG_SHIFT_MASK  0x00000f00u
#define LFG_GAIN_CFG_TARGET_SHIFT 16
#define LFG_GAIN_CFG_TARGET_MASK 0xffff0000u
#define LFG_GAIN_LIMIT           0x14u /* RW, stamped, reset 0x0000ff00 */
#define LFG_GAIN_LIMIT_RESET     0x0000ff00u
#define LFG_GAIN_LIMIT_MIN_MASK  0x000000ffu
#define LFG_GAIN_LIMIT_MAX_SHIFT 8
#define LFG_GAIN_LIMIT_MAX_MASK  0x0000ff00u
#define LFG_GAIN_MANUAL          0x18u /* RW, stamped, reset 0x80 */
#define LFG_GAIN_MANUAL_MASK     0x000000ffu
#define LFG_GAIN_STATUS          0x1cu /* RO with W1C bits 18:16, reset 0x80 */
#define LFG_GAIN_STATUS_WORD_MASK 0x000000ffu
#define LFG_GAIN_STATUS_MODE_SHIFT 8
#define LFG_GAIN_STATUS_MODE_MASK 0x00000300u
#define LFG_GAIN_STATUS_PENDING  (1u << 10)
#define LFG_GAIN_STATUS_LATE     (1u << 16)
#define LFG_GAIN_STATUS_AT_MIN   (1u << 17)
#define LFG_GAIN_STATUS_AT_MAX   (1u << 18)
#define LFG_GAIN_COUNT           0x20u /* RO */
#define LFG_GAIN_COUNT_M_MASK    0x0001ffffu
#define LFG_GAIN_COUNT_SEQ_SHIFT 24
#define LFG_GAIN_COUNT_SEQ_MASK  0xff000000u
#define LFG_GAIN_STAMP_LO        0x24u /* RO */
#define LFG_GAIN_STAMP_HI        0x28u /* RO */
#define LFG_GAIN_STAMP_HI_MASK   0x0000007fu
#define LFG_GAIN_TICK_LO         0x2cu /* RO, a read captures GAIN_TICK_HI */
#define LFG_GAIN_TICK_HI         0x30u /* RO */
#define LFG_GAIN_TICK_HI_MASK    0x0000ffffu

/* DMA rings, 0x40 apart */
#define LFG_RING_OBS             0u
#define LFG_RING_SNAP            1u
#define LFG_RING_ACQ             2u
#define LFG_RING_COUNT           3u
#define LFG_RING_STRIDE          0x40u
#define LFG_RING_REG(r, off)     (LFG_DMA_BASE + LFG_RING_STRIDE * (unsigned)(r) + (off))
#define LFG_RING_BASE_LO         0x00u /* RW */
#define LFG_RING_BASE_LO_MASK    0xfffffff0u
#define LFG_RING_BASE_HI         0x04u /* RW */
#define LFG_RING_BASE_HI_MASK    0x000000ffu
#define LFG_RING_SIZE            0x08u /* RW */
#define LFG_RING_SIZE_MASK       0x01ffffffu
#define LFG_RING_SIZE_MIN        64u
#define LFG_RING_SIZE_MAX        0x01000000u
#define LFG_RING_WR_PTR          0x0cu /* RO */
#define LFG_RING_PTR_MASK        0x00ffffffu
#define LFG_RING_RD_PTR          0x10u /* RW */
#define LFG_RING_CTRL            0x14u /* RW */
#define LFG_RING_CTRL_ENABLE     (1u << 0)
#define LFG_RING_STATUS          0x18u /* RO */
#define LFG_RING_STATUS_RUNNING  (1u << 0)
#define LFG_RING_STATUS_STOPPED  (1u << 1)
#define LFG_RING_STATUS_FLIGHT_SHIFT 16
#define LFG_RING_STATUS_FLIGHT_MASK 0xffff0000u
#define LFG_RING_THRESHOLD       0x1cu /* RW */
#define LFG_RING_THRESHOLD_MASK  0x01ffffffu
#define LFG_RING_DROPS           0x20u /* RW */
#define LFG_RING_FILL            0x24u /* RO */
#define LFG_RING_FILL_MASK       0x00ffffffu

/* Measurement unit, epoch grid */
#define LFG_EPOCH_CTRL           0x00400u /* RW */
#define LFG_EPOCH_CTRL_ENABLE    (1u << 0)
#define LFG_EPOCH_PERIOD         0x00404u /* RW, reset 40920 */
#define LFG_EPOCH_PERIOD_MIN     40920u
#define LFG_EPOCH_PERIOD_MAX     40920000u
#define LFG_EPOCH_FRAC           0x00408u /* RW */
#define LFG_EPOCH_FIRST_LO       0x0040cu /* RW */
#define LFG_EPOCH_FIRST_HI       0x00410u /* RW */
#define LFG_EPOCH_FIRST_HI_MASK  0x0000ffffu
#define LFG_GRID_STATUS          0x00414u /* RO */
#define LFG_GRID_STATUS_FIXED    (1u << 0)
#define LFG_GRID_STATUS_REFUSED  (1u << 1)
#define LFG_GRID_STATUS_TIME_LOST (1u << 2)
#define LFG_GRID_STATUS_STEP_WAIT (1u << 3)
#define LFG_GRID_STATUS_SLOTS_SHIFT 4
#define LFG_GRID_STATUS_SLOTS_MASK 0x000000f0u
#define LFG_NEXT_INDEX           0x00418u /* RO */
#define LFG_NEXT_TICK_LO         0x0041cu /* RO */
#define LFG_NEXT_TICK_HI         0x00420u /* RO */
#define LFG_NEXT_TICK_HI_MASK    0x0000ffffu
#define LFG_EPOCH_PUBLISHED      0x00424u /* RO */
#define LFG_EPOCH_DROPPED        0x00428u /* RO */
#define LFG_GRID_STEP            0x0042cu /* RW */
#define LFG_GRID_STEP_MASK       0x0000ffffu
#define LFG_GRID_STEP_LIMIT      20460

/* Measurement unit, start and restore sequencer */
#define LFG_SEQ_CMD              0x00440u /* WO */
#define LFG_SEQ_CMD_CHAN_MASK    0x0000007fu
#define LFG_SEQ_CMD_RESTORE      (1u << 8)
#define LFG_SEQ_STATUS           0x00444u /* RO */
#define LFG_SEQ_STATUS_BUSY      (1u << 0)
#define LFG_SEQ_STATUS_FAILED    (1u << 1)
#define LFG_SEQ_STATUS_CAUSE_SHIFT 2
#define LFG_SEQ_STATUS_CAUSE_MASK 0x0000001cu
#define LFG_SEQ_CAUSE_STAMP      1u
#define LFG_SEQ_CAUSE_RANGE      2u
#define LFG_SEQ_CAUSE_SEEK       3u
#define LFG_SEQ_CAUSE_TIME_LOST  4u
#define LFG_SEQ_STATUS_RESTORE   (1u << 8)
#define LFG_SEQ_STATUS_CHAN_SHIFT 16
#define LFG_SEQ_STATUS_CHAN_MASK 0x007f0000u
#define LFG_SEQ_STAMP_LO         0x00448u /* RO */
#define LFG_SEQ_STAMP_HI         0x0044cu /* RO */
#define LFG_SEQ_STAMP_HI_MASK    0x0000007fu
#define LFG_SEQ_EPOCH            0x00450u /* RO */

/* Restore slot, RW words 0 to 31 from LFG_RESTORE_SLOT_BASE (words 32 to 63 answer PSLVERR) */
#define LFG_RESTORE_WORD(w)      (LFG_RESTORE_SLOT_BASE + 4u * (unsigned)(w)) /* RW */
#define LFG_RESTORE_USED_WORDS   32u
#define LFG_RESTORE_TSRC_LO      0u
#define LFG_RESTORE_TSRC_HI      1u
#define LFG_RESTORE_TSRC_HI_MASK 0x0000ffffu
#define LFG_RESTORE_CAR_PHASE    2u
#define LFG_RESTORE_CAR_CYCLES   3u
#define LFG_RESTORE_CHIP         4u
#define LFG_RESTORE_CHIP_MASK    0x00003fffu
#define LFG_RESTORE_CODE_FRAC    5u
#define LFG_RESTORE_PERIOD       6u
#define LFG_RESTORE_SEC_INDEX    7u
#define LFG_RESTORE_SEC_INDEX_MASK 0x0000007fu
#define LFG_RESTORE_CAR_FW       8u
#define LFG_RESTORE_CODE_FW      9u
#define LFG_RESTORE_NEXT_EPOCH   10u
#define LFG_RESTORE_FLAGS        11u
#define LFG_RESTORE_FLAGS_LOOP   (1u << 0)
#define LFG_RESTORE_LOOP_IMAGE   12u
#define LFG_RESTORE_LOOP_IMAGE_WORDS 20u

/* Time unit */
#define LFG_PPS_CTRL             0x00500u /* RW */
#define LFG_PPS_CTRL_OUT_EN      (1u << 0)
#define LFG_PPS_OFFSET           0x00504u /* RW, signed ticks */
#define LFG_PPS_WIDTH            0x00508u /* RW, reset 4092000 */
#define LFG_PPS_WIDTH_MASK       0x00ffffffu
#define LFG_PPS_EVERY            0x0050cu /* RW, reset 1000 */
#define LFG_PPS_EVERY_MASK       0x0000ffffu
#define LFG_PPS_INDEX            0x00510u /* RW */
#define LFG_PPS_STATUS           0x00514u /* RO */
#define LFG_PPS_STATUS_ARMED     (1u << 0)
#define LFG_PPS_STATUS_WAITING   (1u << 1)
#define LFG_PPS_STATUS_CORE      (1u << 2)
#define LFG_PPS_STATUS_TIME_LOST (1u << 3)
#define LFG_PPS_STATUS_CAUSE_SHIFT 4
#define LFG_PPS_STATUS_CAUSE_MASK 0x00000030u
#define LFG_PPS_CAUSE_PASSED     1u
#define LFG_PPS_CAUSE_NO_ROOM    2u
#define LFG_PPS_TARGET_LO        0x00518u /* RO */
#define LFG_PPS_TARGET_HI        0x0051cu /* RO */
#define LFG_PPS_IN_LO            0x00520u /* RO, a read captures PPS_IN_HI */
#define LFG_PPS_IN_HI            0x00524u /* RO */
#define LFG_PPS_TICK_HI_MASK     0x0000ffffu
#define LFG_PPS_IN_COUNT         0x00528u /* RO */
#define LFG_PPS_OUT_COUNT        0x0052cu /* RO */

/* Acquisition */
#define LFG_ACQ_CMD              0x00600u /* WO */
#define LFG_ACQ_CMD_CAPTURE      (1u << 0)
#define LFG_ACQ_CMD_SEARCH       (1u << 1)
#define LFG_ACQ_STATE            0x00604u /* RO */
#define LFG_ACQ_STATE_SNAP_VALID (1u << 0)
#define LFG_ACQ_STATE_CAPTURING  (1u << 1)
#define LFG_ACQ_STATE_SEARCHING  (1u << 2)
#define LFG_ACQ_STATE_FILL_DONE  (1u << 3)
#define LFG_ACQ_STATE_HANDOVER   (1u << 4)
#define LFG_ACQ_STATE_STALE      (1u << 5)
#define LFG_ACQ_STATE_SEARCH_CAUSE_SHIFT 8
#define LFG_ACQ_STATE_SEARCH_CAUSE_MASK 0x00000700u
#define LFG_ACQ_SEARCH_CAUSE_RANGE 1u
#define LFG_ACQ_SEARCH_CAUSE_FILL 2u
#define LFG_ACQ_STATE_HO_CAUSE_SHIFT 12
#define LFG_ACQ_STATE_HO_CAUSE_MASK 0x00007000u
#define LFG_ACQ_STATE_SNAP_SHIFT 16
#define LFG_ACQ_STATE_SNAP_MASK  0x00ff0000u
#define LFG_ACQ_STATE_RESULT_L1  (1u << 24)
#define LFG_ACQ_STATE_RESULT_L5  (1u << 25)
#define LFG_ACQ_SNAP_TICK_LO     0x00608u /* RO */
#define LFG_ACQ_SNAP_TICK_HI     0x0060cu /* RO */
#define LFG_ACQ_SNAP_TICK_HI_MASK 0x0000ffffu
#define LFG_ACQ_SEARCH_CFG       0x00610u /* RW */
#define LFG_ACQ_SEARCH_CFG_BAND  (1u << 0)
#define LFG_ACQ_SEARCH_CFG_MODE_SHIFT 2
#define LFG_ACQ_SEARCH_CFG_MODE_MASK 0x0000000cu
#define LFG_ACQ_SEARCH_CFG_CHAN_SHIFT 8
#define LFG_ACQ_SEARCH_CFG_CHAN_MASK 0x00007f00u
#define LFG_ACQ_SEARCH_CFG_ACTIVE (1u << 16)
#define LFG_ACQ_SEARCH_CFG_AID_CAR (1u << 20)
#define LFG_ACQ_SEARCH_CFG_AID_CODE (1u << 21)
#define LFG_ACQ_DOPPLER_CENTRE   0x00614u /* RW, signed */
#define LFG_ACQ_DOPPLER_STEP     0x00618u /* RW, reset 52480 */
#define LFG_ACQ_BINS             0x0061cu /* RW, reset 21 */
#define LFG_ACQ_BINS_MASK        0x0000007fu
#define LFG_ACQ_PHASE_FIRST      0x00620u /* RW */
#define LFG_ACQ_PHASE_COUNT      0x00624u /* RW, reset 2046 */
#define LFG_ACQ_PHASE_MASK       0x00007fffu
#define LFG_ACQ_PHASE_MAX        20460u
#define LFG_ACQ_INTEGRATION      0x00628u /* RW, reset 0x041 (0x011 reduced) */
#define LFG_ACQ_INT_COHERENT_SHIFT 0
#define LFG_ACQ_INT_COHERENT_MASK 0x00000007u
#define LFG_ACQ_INT_NONCOHERENT_SHIFT 4
#define LFG_ACQ_INT_NONCOHERENT_MASK 0x00000070u
#define LFG_ACQ_INT_SHIFT_SHIFT  8
#define LFG_ACQ_INT_SHIFT_MASK   0x00000700u
#define LFG_ACQ_TAG              0x0062cu /* RW */
#define LFG_ACQ_TAG_MASK         0x0000ffffu
#define LFG_ACQ_AID_CAR_RATIO    0x00630u /* RW */
#define LFG_ACQ_AID_CODE_RATIO   0x00634u /* RW */
#define LFG_ACQ_AID_CODE_OFFSET  0x00638u /* RW */
#define LFG_ACQ_AID_CODE_OFFSET_MASK 0x0000ffffu
#define LFG_ACQ_HANDOVER         0x00640u /* WO */
#define LFG_ACQ_HANDOVER_CHAN_MASK 0x0000007fu
#define LFG_ACQ_HANDOVER_PEAK_SHIFT 8
#define LFG_ACQ_HANDOVER_PEAK_MASK 0x00000300u
#define LFG_ACQ_HO_CODE_NOM      0x00644u /* RW, reset 0x06666666 */
#define LFG_ACQ_HO_AID           0x00648u /* RW, reset 0x00080000 */
#define LFG_ACQ_HO_AID_RATIO_MASK 0x0000ffffu
#define LFG_ACQ_HO_AID_SHIFT_SHIFT 16
#define LFG_ACQ_HO_AID_SHIFT_MASK 0x001f0000u
#define LFG_ACQ_HO_PERIOD        0x0064cu /* RW */
#define LFG_ACQ_USED_CENTRE      0x00650u /* RO */
#define LFG_ACQ_USED_FIRST       0x00654u /* RO */
#define LFG_ACQ_CYCLES           0x00658u /* RO */
#define LFG_ACQ_RESULT(w)        (0x00680u + 4u * (unsigned)(w)) /* RO */
#define LFG_ACQ_RESULT_WORDS     8u

/* Scheduler global page */
#define LFG_SCHED_CYCLES         0x01000u /* RO, a read captures the engine counters */
#define LFG_SCHED_BUSY(e)        (0x01004u + 4u * (unsigned)(e)) /* RO */
#define LFG_SCHED_BURSTS(e)      (0x0100cu + 4u * (unsigned)(e)) /* RO */
#define LFG_SCHED_ENGINES        2u
#define LFG_SCHED_MAX_LAG        0x01014u /* RO */
#define LFG_SCHED_CTRL           0x01018u /* WO */
#define LFG_SCHED_CTRL_CLEAR_COUNTS (1u << 0)
#define LFG_SCHED_CTRL_CLEAR_MAX_LAG (1u << 1)

/* Channel window, scheduler part */
#define LFG_CHAN_CMD             0x00u /* WO */
#define LFG_CHAN_CMD_STOP        (1u << 0)
#define LFG_CHAN_CMD_COMMIT      (1u << 1)
#define LFG_CHAN_CMD_GUARDED     (1u << 2)
#define LFG_CHAN_STATUS          0x04u /* RO, W1C bits 15:8 */
#define LFG_CHAN_STATE_MASK      0x00000007u
#define LFG_CHAN_STATE_IDLE      0u
#define LFG_CHAN_STATE_STARTING  1u
#define LFG_CHAN_STATE_TRACKING  2u
#define LFG_CHAN_STATE_HALTED    3u
#define LFG_CHAN_ACTIVE_BANK     (1u << 3)
#define LFG_CHAN_ENGINE          (1u << 4)
#define LFG_CHAN_COMMIT_PENDING  (1u << 5)
#define LFG_CHAN_GUARD_OPEN      (1u << 6)
#define LFG_CHAN_OVERRUN         (1u << 8)
#define LFG_CHAN_TIME_LOST       (1u << 9)
#define LFG_CHAN_BAND_LOST       (1u << 10)
#define LFG_CHAN_COMMIT_DONE     (1u << 11)
#define LFG_CHAN_COMMIT_ABORTED  (1u << 12)
#define LFG_CHAN_ROLLBACK        (1u << 13)
#define LFG_CHAN_GUARD_PASSED    (1u << 14)
#define LFG_CHAN_LOCK_LOST       (1u << 15)
#define LFG_CHAN_CAUSES_MASK     0x0000ff00u
#define LFG_CHAN_STAMP_LO        0x08u /* RO */
#define LFG_CHAN_STAMP_HI        0x0cu /* RO */
#define LFG_CHAN_STAMP_HI_MASK   0x0000007fu
#define LFG_CHAN_CFG             0x10u /* RW */
#define LFG_CHAN_CFG_BAND        (1u << 0)
#define LFG_CHAN_CFG_ENGINE      (1u << 1)
#define LFG_CHAN_CFG_MODE_SHIFT  2
#define LFG_CHAN_CFG_MODE_MASK   0x0000000cu
#define LFG_CHAN_MODE_BPSK1      0u
#define LFG_CHAN_MODE_BOC11      1u
#define LFG_CHAN_MODE_BPSK10     2u
#define LFG_CHAN_SPACING         0x14u /* RW, reset 16384 */
#define LFG_CHAN_SPACING_MIN     3277u
#define LFG_CHAN_SPACING_MAX     32768u
#define LFG_CHAN_LAG             0x18u /* RO */
#define LFG_CHAN_NEXT_EPOCH      0x1cu /* RO */

/* Channel window, code generator part, all RW */
#define LFG_CODE_CFG             0x40u
#define LFG_CODE_CFG_MEMORY      (1u << 0)
#define LFG_CODE_CFG_COMBINE     (1u << 1)
#define LFG_CODE_CFG_GALOIS_A    (1u << 2)
#define LFG_CODE_CFG_GALOIS_B    (1u << 3)
#define LFG_CODE_LEN             0x44u
#define LFG_CODE_LEN_MIN         1023u
#define LFG_CODE_LEN_MAX         10230u
#define LFG_CODE_MEM_BASE        0x48u
#define LFG_CODE_MEM_BASE_MASK   0x000003ffu
#define LFG_LFSR_A_FB            0x4cu
#define LFG_LFSR_A_OUT           0x50u
#define LFG_LFSR_A_SEED          0x54u
#define LFG_LFSR_A_RESET         0x58u
#define LFG_LFSR_B_FB            0x5cu
#define LFG_LFSR_B_OUT           0x60u
#define LFG_LFSR_B_SEED          0x64u
#define LFG_LFSR_B_RESET         0x68u
#define LFG_LFSR_MASK            0x00003fffu
#define LFG_LFSR_RESET_MIN       8u
#define LFG_SEC_LEN              0x6cu
#define LFG_SEC_LEN_MAX          100u
#define LFG_SEC_CODE(w)          (0x70u + 4u * (unsigned)(w))
#define LFG_SEC_CODE_WORDS       4u

/* Channel window, loop processor and reconfiguration parts */
#define LFG_CHAN_LOOP_BASE       0x80u
#define LFG_CHAN_LOOP_END        0xe0u
#define LFG_CHAN_RECONFIG_BASE   0xe0u

/* Reconfiguration part */
#define LFG_RCFG_GUARD_CFG       0xe0u /* RW, reset 0x004 */
#define LFG_RCFG_GUARD_LEN_MASK  0x000000ffu
#define LFG_RCFG_GUARD_TO_RING   (1u << 8)
#define LFG_RCFG_SNAP_CMD        0xe4u /* WO */
#define LFG_RCFG_SNAP_RING       (1u << 0)
#define LFG_RCFG_STATE           0xe8u /* RO */
#define LFG_RCFG_STATE_PENDING   (1u << 0)
#define LFG_RCFG_STATE_ARMED     (1u << 1)
#define LFG_RCFG_STATE_SWITCHED  (1u << 2)
#define LFG_RCFG_STATE_GUARD     (1u << 3)
#define LFG_RCFG_STATE_SNAPSHOT  (1u << 4)
#define LFG_RCFG_STATE_ROLLBACK  (1u << 5)
#define LFG_RCFG_STATE_RATE      (1u << 6)
#define LFG_RCFG_STATE_SLOT_SHIFT 8
#define LFG_RCFG_STATE_SLOT_MASK 0x00000700u
#define LFG_RCFG_STATE_SLOT_HELD (1u << 11)
#define LFG_RCFG_COUNT_SHIFT     16
#define LFG_RCFG_COUNT_MASK      0x00ff0000u
#define LFG_RCFG_TARGET          0xecu /* RO */
#define LFG_RCFG_RESULT          0xf0u /* RO */
#define LFG_RCFG_RESULT_MASK     0x00000007u
#define LFG_RCFG_RESULT_NONE     0u
#define LFG_RCFG_RESULT_COMMITTED 1u
#define LFG_RCFG_RESULT_PASSED   2u
#define LFG_RCFG_RESULT_ROLLED_BACK 3u
#define LFG_RCFG_RESULT_ABORTED  4u
#define LFG_RCFG_CAUSE_SHIFT     4
#define LFG_RCFG_CAUSE_MASK      0x00000070u
#define LFG_RCFG_CAUSE_STOP      1u
#define LFG_RCFG_CAUSE_OVERRUN   2u
#define LFG_RCFG_CAUSE_TIME_LOST 3u
#define LFG_RCFG_CAUSE_BAND_LOST 4u
#define LFG_RCFG_CAUSE_SNAP_FAILED 5u
#define LFG_RCFG_RESULT_GUARDED  (1u << 8)
#define LFG_RCFG_DECIDE_PERIOD   0xf4u /* RO */
#define LFG_RCFG_ROLLBACK_LO     0xf8u /* RO */
#define LFG_RCFG_ROLLBACK_HI     0xfcu /* RO */
#define LFG_RCFG_ROLLBACK_HI_MASK 0x0000007fu

/* Loop processor part, all RW, with offsets 0xc0 to 0xdf answering PSLVERR */
#define LFG_LOOP_CFG             0x80u /* RW, reset 0x0502 */
#define LFG_LOOP_CFG_ORDER_MASK  0x00000003u
#define LFG_LOOP_CFG_PILOT       (1u << 2)
#define LFG_LOOP_CFG_INT_SHIFT   4
#define LFG_LOOP_CFG_INT_MASK    0x00000070u
#define LFG_LOOP_CFG_BIT_SHIFT   8
#define LFG_LOOP_CFG_BIT_MASK    0x00000700u
#define LFG_LOOP_CFG_SOURCE_SHIFT 12
#define LFG_LOOP_CFG_SOURCE_MASK 0x00003000u
#define LFG_LOOP_SOURCE_SOFTWARE 0u
#define LFG_LOOP_SOURCE_BIT_SYNC 1u
#define LFG_LOOP_SOURCE_SECONDARY 2u
#define LFG_LOOP_CFG_SIDE_PEAK   (1u << 16)
#define LFG_LOOP_LEN_1           0u
#define LFG_LOOP_LEN_2           1u
#define LFG_LOOP_LEN_4           2u
#define LFG_LOOP_LEN_5           3u
#define LFG_LOOP_LEN_10          4u
#define LFG_LOOP_LEN_20          5u
#define LFG_LOOP_BIT_START       0x84u
#define LFG_LOOP_PLL_K1          0x88u
#define LFG_LOOP_PLL_K2          0x8cu
#define LFG_LOOP_PLL_K3          0x90u
#define LFG_LOOP_FLL_K1          0x94u
#define LFG_LOOP_FLL_K2          0x98u
#define LFG_LOOP_DLL_K1          0x9cu
#define LFG_LOOP_DLL_K2          0xa0u
#define LFG_LOOP_GAIN_K_MASK     0x0000ffffu
#define LFG_LOOP_GAIN_SHIFT_SHIFT 16
#define LFG_LOOP_GAIN_SHIFT_MASK 0x001f0000u
#define LFG_LOOP_AID             0xa4u /* RW, reset 0x00080000, same layout as a gain */
#define LFG_LOOP_AID_SHIFT_MIN   8u
#define LFG_LOOP_LOCK_CFG        0xa8u /* RW, reset 3 */
#define LFG_LOOP_LOCK_CFG_MASK   0x00000007u
#define LFG_LOOP_LOCK_THR        0xacu /* RW, reset 0x10000800 */
#define LFG_LOOP_LOCK_THR_ON_MASK 0x0000ffffu
#define LFG_LOOP_LOCK_THR_OFF_SHIFT 16
#define LFG_LOOP_LOCK_THR_OFF_MASK 0xffff0000u
#define LFG_LOOP_CN0_CFG         0xb0u /* RW, reset 0x40 */
#define LFG_LOOP_CN0_CFG_SHIFT_MASK 0x0000000fu
#define LFG_LOOP_CN0_CFG_WINDOW_SHIFT 4
#define LFG_LOOP_CN0_CFG_WINDOW_MASK 0x00000070u
#define LFG_LOOP_CN0_OFFSET      0xb4u /* RW, reset 0x1e00 */
#define LFG_LOOP_CN0_OFFSET_MASK 0x0000ffffu
#define LFG_LOOP_CN0_THR         0xb8u /* RW, reset 0x20002300 */
#define LFG_LOOP_CN0_THR_ON_MASK 0x0000ffffu
#define LFG_LOOP_CN0_THR_OFF_SHIFT 16
#define LFG_LOOP_CN0_THR_OFF_MASK 0xffff0000u
#define LFG_LOOP_BS_THR          0xbcu /* RW, reset 16 */
#define LFG_LOOP_BS_THR_MASK     0x000000ffu
#define LFG_LOOP_REG_END         0xc0u

/* Reconfiguration part */
#define LFG_RCFG_GUARD_CFG       0xe0u /* RW, reset 0x004 */
#define LFG_RCFG_GUARD_LEN_MASK  0x000000ffu
#define LFG_RCFG_GUARD_TO_RING   (1u << 8)
#define LFG_RCFG_SNAP_CMD        0xe4u /* WO */
#define LFG_RCFG_SNAP_CMD_RING   (1u << 0)
#define LFG_RCFG_STATE           0xe8u /* RO */
#define LFG_RCFG_STATE_PENDING   (1u << 0)
#define LFG_RCFG_STATE_ARMED     (1u << 1)
#define LFG_RCFG_STATE_SWITCHED  (1u << 2)
#define LFG_RCFG_STATE_GUARD_OPEN (1u << 3)
#define LFG_RCFG_STATE_SNAP_BUSY (1u << 4)
#define LFG_RCFG_STATE_ROLLBACK  (1u << 5)
#define LFG_RCFG_STATE_RATE_CHANGE (1u << 6)
#define LFG_RCFG_STATE_SLOT_SHIFT 8
#define LFG_RCFG_STATE_SLOT_MASK 0x00000700u
#define LFG_RCFG_STATE_SLOT_HELD (1u << 11)
#define LFG_RCFG_STATE_COUNT_SHIFT 16
#define LFG_RCFG_STATE_COUNT_MASK 0x00ff0000u
#define LFG_RCFG_TARGET          0xecu /* RO */
#define LFG_RCFG_RESULT          0xf0u /* RO */
#define LFG_RCFG_RESULT_OUTCOME_MASK 0x00000007u
#define LFG_RCFG_OUTCOME_NONE    0u
#define LFG_RCFG_OUTCOME_COMMITTED 1u
#define LFG_RCFG_OUTCOME_PASSED  2u
#define LFG_RCFG_OUTCOME_ROLLED_BACK 3u
#define LFG_RCFG_OUTCOME_ABORTED 4u
#define LFG_RCFG_RESULT_CAUSE_SHIFT 4
#define LFG_RCFG_RESULT_CAUSE_MASK 0x00000070u
#define LFG_RCFG_CAUSE_STOP      1u
#define LFG_RCFG_CAUSE_OVERRUN   2u
#define LFG_RCFG_CAUSE_TIME_LOST 3u
#define LFG_RCFG_CAUSE_BAND_LOST 4u
#define LFG_RCFG_CAUSE_SNAP_FAILED 5u
#define LFG_RCFG_RESULT_GUARDED  (1u << 8)
#define LFG_RCFG_RESULT_COUNT_SHIFT 16
#define LFG_RCFG_RESULT_COUNT_MASK 0x00ff0000u
#define LFG_RCFG_DECIDE_PERIOD   0xf4u /* RO */
#define LFG_RCFG_ROLLBACK_LO     0xf8u /* RO */
#define LFG_RCFG_ROLLBACK_HI     0xfcu /* RO */
#define LFG_RCFG_ROLLBACK_HI_MASK 0x0000007fu

#endif
