/* Llanfyllin-GNSS register map, as given in the interface specification (Registers, and the register sections of each unit). */
#ifndef LFG_REGS_H
#define LFG_REGS_H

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
#define LFG_ID                   0x00000u
#define LFG_ID_VALUE             0x4c464701u
#define LFG_BUILD                0x00004u
#define LFG_BUILD_CHANNELS_SHIFT 0
#define LFG_BUILD_CHANNELS_MASK  0x000000ffu
#define LFG_BUILD_LANES8_SHIFT   8
#define LFG_BUILD_LANES8_MASK    0x0000ff00u
#define LFG_BUILD_SNAP_MS_SHIFT  16
#define LFG_BUILD_SNAP_MS_MASK   0x000f0000u
#define LFG_SCRATCH              0x00008u
#define LFG_TICK_LO              0x0000cu
#define LFG_TICK_HI              0x00010u
#define LFG_TICK_HI_MASK         0x0000ffffu
#define LFG_TIME_STATUS          0x00014u
#define LFG_TIME_STATUS_VALID    (1u << 0)
#define LFG_TIME_STATUS_LOST     (1u << 1)

/* Interrupt block, one status (W1C) and enable pair per class */
#define LFG_IRQ_EPOCH_STATUS     0x00100u
#define LFG_IRQ_EPOCH_ENABLE     0x00104u
#define LFG_IRQ_EPOCH_PUBLISHED  (1u << 0)
#define LFG_IRQ_EPOCH_DROPPED    (1u << 1)
#define LFG_IRQ_EPOCH_THRESHOLD  (1u << 2)
#define LFG_IRQ_SNAP_STATUS      0x00108u
#define LFG_IRQ_SNAP_ENABLE      0x0010cu
#define LFG_IRQ_SNAP_WRITTEN     (1u << 0)
#define LFG_IRQ_SNAP_DROPPED     (1u << 1)
#define LFG_IRQ_SNAP_THRESHOLD   (1u << 2)
#define LFG_IRQ_SNAP_RESTORED    (1u << 3)
#define LFG_IRQ_SNAP_RESTORE_FAIL (1u << 4)
#define LFG_IRQ_ACQ_STATUS       0x00110u
#define LFG_IRQ_ACQ_ENABLE       0x00114u
#define LFG_IRQ_ACQ_DONE         (1u << 0)
#define LFG_IRQ_ACQ_DROPPED      (1u << 1)
#define LFG_IRQ_ACQ_THRESHOLD    (1u << 2)
#define LFG_IRQ_ACQ_HANDOVER     (1u << 3)
#define LFG_IRQ_CHAN_STATUS      0x00118u
#define LFG_IRQ_CHAN_ENABLE      0x0011cu
#define LFG_IRQ_CHAN_ANY         (1u << 0)
#define LFG_IRQ_TIME_STATUS      0x00120u
#define LFG_IRQ_TIME_ENABLE      0x00124u
#define LFG_IRQ_TIME_PPS_IN      (1u << 0)
#define LFG_IRQ_TIME_PPS_LATE    (1u << 1)
#define LFG_IRQ_TIME_PPS_FIRED   (1u << 2)
#define LFG_IRQ_ERROR_STATUS     0x00128u
#define LFG_IRQ_ERROR_ENABLE     0x0012cu
#define LFG_IRQ_ERROR_TIME_LOST  (1u << 0)
#define LFG_IRQ_ERROR_BAND0_LOST (1u << 1)
#define LFG_IRQ_ERROR_BAND1_LOST (1u << 2)
#define LFG_IRQ_ERROR_OBS_AXI    (1u << 3)
#define LFG_IRQ_ERROR_SNAP_AXI   (1u << 4)
#define LFG_IRQ_ERROR_ACQ_AXI    (1u << 5)
#define LFG_IRQ_CHAN_PENDING(w)  (0x00140u + 4u * (unsigned)(w))
#define LFG_IRQ_CHAN_MASK(w)     (0x00150u + 4u * (unsigned)(w))
#define LFG_IRQ_CHAN_WORDS       3u
#define LFG_IRQ_CHAN_WORD(c)     ((unsigned)(c) / 32u)
#define LFG_IRQ_CHAN_BIT(c)      (1u << ((unsigned)(c) % 32u))

/* Sample input */
#define LFG_BAL_CTRL             0x00200u
#define LFG_BAL_CTRL_LOG_MASK    0x0000001fu
#define LFG_BAL_CTRL_LOG_MIN     1u
#define LFG_BAL_CTRL_LOG_MAX     20u
#define LFG_BAL_SEQ              0x00204u
#define LFG_BAL_I_L1             0x00208u
#define LFG_BAL_Q_L1             0x0020cu
#define LFG_BAL_I_L5             0x00210u
#define LFG_BAL_Q_L5             0x00214u
#define LFG_WORD_LOST            0x00218u
#define LFG_WORD_LOST_L1_MASK    0x0000ffffu
#define LFG_WORD_LOST_L5_SHIFT   16

/* DMA rings, 0x40 apart */
#define LFG_RING_OBS             0u
#define LFG_RING_SNAP            1u
#define LFG_RING_ACQ             2u
#define LFG_RING_STRIDE          0x40u
#define LFG_RING_REG(r, off)     (LFG_DMA_BASE + LFG_RING_STRIDE * (unsigned)(r) + (off))
#define LFG_RING_BASE_LO         0x00u
#define LFG_RING_BASE_HI         0x04u
#define LFG_RING_SIZE            0x08u
#define LFG_RING_WR_PTR          0x0cu
#define LFG_RING_RD_PTR          0x10u
#define LFG_RING_CTRL            0x14u
#define LFG_RING_CTRL_ENABLE     (1u << 0)
#define LFG_RING_STATUS          0x18u
#define LFG_RING_STATUS_RUNNING  (1u << 0)
#define LFG_RING_STATUS_STOPPED  (1u << 1)
#define LFG_RING_STATUS_FLIGHT_SHIFT 16
#define LFG_RING_THRESHOLD       0x1cu
#define LFG_RING_DROPS           0x20u
#define LFG_RING_FILL            0x24u

/* Channel window, scheduler part */
#define LFG_CHAN_CMD             0x00u
#define LFG_CHAN_CMD_STOP        (1u << 0)
#define LFG_CHAN_CMD_COMMIT      (1u << 1)
#define LFG_CHAN_CMD_GUARDED     (1u << 2)
#define LFG_CHAN_STATUS          0x04u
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
#define LFG_CHAN_STAMP_LO        0x08u
#define LFG_CHAN_STAMP_HI        0x0cu
#define LFG_CHAN_STAMP_HI_MASK   0x0000007fu
#define LFG_CHAN_CFG             0x10u
#define LFG_CHAN_CFG_BAND        (1u << 0)
#define LFG_CHAN_CFG_ENGINE      (1u << 1)
#define LFG_CHAN_CFG_MODE_SHIFT  2
#define LFG_CHAN_CFG_MODE_MASK   0x0000000cu
#define LFG_CHAN_MODE_BPSK1      0u
#define LFG_CHAN_MODE_BOC11      1u
#define LFG_CHAN_MODE_BPSK10     2u
#define LFG_CHAN_SPACING         0x14u
#define LFG_CHAN_SPACING_MIN     3277u
#define LFG_CHAN_SPACING_MAX     32768u
#define LFG_CHAN_LAG             0x18u
#define LFG_CHAN_NEXT_EPOCH      0x1cu

/* Channel window, code generator part */
#define LFG_CODE_CFG             0x40u
#define LFG_CODE_CFG_MEMORY      (1u << 0)
#define LFG_CODE_CFG_COMBINE     (1u << 1)
#define LFG_CODE_CFG_GALOIS_A    (1u << 2)
#define LFG_CODE_CFG_GALOIS_B    (1u << 3)
#define LFG_CODE_LEN             0x44u
#define LFG_CODE_LEN_MIN         1023u
#define LFG_CODE_LEN_MAX         10230u
#define LFG_CODE_MEM_BASE        0x48u
#define LFG_LFSR_A_FB            0x4cu
#define LFG_LFSR_A_OUT           0x50u
#define LFG_LFSR_A_SEED          0x54u
#define LFG_LFSR_A_RESET         0x58u
#define LFG_LFSR_B_FB            0x5cu
#define LFG_LFSR_B_OUT           0x60u
#define LFG_LFSR_B_SEED          0x64u
#define LFG_LFSR_B_RESET         0x68u
#define LFG_LFSR_MASK            0x00003fffu
#define LFG_SEC_LEN              0x6cu
#define LFG_SEC_LEN_MAX          100u
#define LFG_SEC_CODE(w)          (0x70u + 4u * (unsigned)(w))
#define LFG_SEC_CODE_WORDS       4u

/* Channel window, loop processor and reconfiguration parts */
#define LFG_CHAN_LOOP_BASE       0x80u
#define LFG_CHAN_LOOP_END        0xe0u
#define LFG_CHAN_RECONFIG_BASE   0xe0u

#endif
