/* Birdwing-TSB register map */

#ifndef BW_TSB_REGS_H
#define BW_TSB_REGS_H

/* Byte offsets of the configuration registers */
#define BW_TSB_ID                     0x000u
#define BW_TSB_VERSION                0x004u
#define BW_TSB_CONTROL                0x008u
#define BW_TSB_STATUS                 0x00Cu
#define BW_TSB_START_TIME_LO          0x010u
#define BW_TSB_START_TIME_HI          0x014u
#define BW_TSB_FIRST_SLICE_ID         0x018u
#define BW_TSB_LINK_TIMEOUT           0x01Cu
#define BW_TSB_TRIGGER_LATENCY        0x020u
#define BW_TSB_STAGE_SLICE_TICKS      0x040u
#define BW_TSB_STAGE_WINDOW           0x044u
#define BW_TSB_STAGE_LINK_MASK        0x048u
#define BW_TSB_STAGE_MODE             0x04Cu
#define BW_TSB_STAGE_TRIGGER          0x050u
#define BW_TSB_STAGE_UPLINKS          0x054u
#define BW_TSB_STAGE_POLICY           0x058u
#define BW_TSB_STAGE_HIGH             0x05Cu
#define BW_TSB_STAGE_LOW              0x060u
#define BW_TSB_COMMIT                 0x070u
#define BW_TSB_COMMIT_STATUS          0x074u
#define BW_TSB_EPOCH                  0x078u
#define BW_TSB_NEWEST_SLICE           0x07Cu
#define BW_TSB_PAGES_USED             0x080u
#define BW_TSB_PAGES_FREE             0x084u
#define BW_TSB_PAGES_LOST             0x088u
#define BW_TSB_PAGES_PEAK             0x08Cu
#define BW_TSB_DEAD_LINKS             0x090u
#define BW_TSB_HOLD_LINKS             0x094u

/* Byte offsets of the monitor registers */
#define BW_TSB_LINK_SELECT            0x100u
#define BW_TSB_SNAP_PLACED            0x104u
#define BW_TSB_SNAP_STALE             0x108u
#define BW_TSB_SNAP_MASKED            0x10Cu
#define BW_TSB_SNAP_TRUNCATED         0x110u
#define BW_TSB_SNAP_PRERUN            0x114u
#define BW_TSB_SNAP_TIMEOUTS          0x118u
#define BW_TSB_SNAP_FRAMES            0x11Cu
#define BW_TSB_SNAP_HITS              0x120u
#define BW_TSB_SNAP_CRC_ERRORS        0x124u
#define BW_TSB_SNAP_FRAMING_ERRORS    0x128u
#define BW_TSB_SNAP_LOCK_LOSSES       0x12Cu
#define BW_TSB_SNAP_TIMESTAMP_ERRORS  0x130u
#define BW_TSB_SNAP_OVERFLOWS         0x134u
#define BW_TSB_SNAP_STATUS            0x138u
#define BW_TSB_HIST_BASE              0x140u
#define BW_TSB_HIST_BINS              16u
#define BW_TSB_HIST(bin)              (BW_TSB_HIST_BASE + 4u * (bin))
#define BW_TSB_HIST_CLEAR             0x180u
#define BW_TSB_WORST_LATENCY          0x184u
#define BW_TSB_ECC_CORRECTED          0x188u
#define BW_TSB_ECC_UNCORRECTABLE      0x18Cu
#define BW_TSB_ECC_LAST_PAGE          0x190u
#define BW_TSB_IRQ_STATUS             0x1A0u
#define BW_TSB_IRQ_ENABLE             0x1A4u
#define BW_TSB_IRQ_PENDING            0x1A8u
#define BW_TSB_OVERLOAD_ENTRIES       0x1C0u
#define BW_TSB_HOLD_CYCLES            0x1C4u
#define BW_TSB_SLICES_TRUNCATED       0x1C8u
#define BW_TSB_FORCED_CLOSES          0x1CCu
#define BW_TSB_TRIG_ACCEPTED          0x1D0u
#define BW_TSB_TRIG_LATE              0x1D4u
#define BW_TSB_TRIG_OVERFLOWED        0x1D8u
#define BW_TSB_TRIG_IGNORED           0x1DCu

/* Reset values other than zero */
#define BW_TSB_ID_RESET               0x42575453u
#define BW_TSB_VERSION_RESET          0x00010000u
#define BW_TSB_LINK_TIMEOUT_RESET     120000u
#define BW_TSB_TRIGGER_LATENCY_RESET  2000u
#define BW_TSB_STAGE_SLICE_TICKS_RESET 256u
#define BW_TSB_STAGE_WINDOW_RESET     8u
#define BW_TSB_STAGE_LINK_MASK_RESET  0x00FFFFFFu
#define BW_TSB_STAGE_UPLINKS_RESET    4u
#define BW_TSB_STAGE_HIGH_RESET       6144u
#define BW_TSB_STAGE_LOW_RESET        4096u
#define BW_TSB_PAGES_FREE_RESET       8192u

/* Implemented bits of the read/write registers */
#define BW_TSB_START_TIME_LO_MASK     0xFFFFFFFFu
#define BW_TSB_START_TIME_HI_MASK     0x0000FFFFu
#define BW_TSB_FIRST_SLICE_ID_MASK    0xFFFFFFFFu
#define BW_TSB_LINK_TIMEOUT_MASK      0xFFFFFFFFu
#define BW_TSB_TRIGGER_LATENCY_MASK   0x0000FFFFu
#define BW_TSB_STAGE_SLICE_TICKS_MASK 0x00001FFFu
#define BW_TSB_STAGE_WINDOW_MASK      0x0000001Fu
#define BW_TSB_STAGE_LINK_MASK_MASK   0x00FFFFFFu
#define BW_TSB_STAGE_MODE_MASK        0x00000001u
#define BW_TSB_STAGE_TRIGGER_MASK     0x03FF03FFu
#define BW_TSB_STAGE_UPLINKS_MASK     0x00000007u
#define BW_TSB_STAGE_POLICY_MASK      0x00000001u
#define BW_TSB_STAGE_HIGH_MASK        0x00003FFFu
#define BW_TSB_STAGE_LOW_MASK         0x00003FFFu
#define BW_TSB_LINK_SELECT_MASK       0x0000001Fu
#define BW_TSB_IRQ_MASK               0x000007FFu

/* CONTROL */
#define BW_TSB_CONTROL_START_BIT      0u
#define BW_TSB_CONTROL_STOP_BIT       1u

/* STATUS */
#define BW_TSB_STATUS_RUNNING_BIT     0u
#define BW_TSB_STATUS_DRAINED_BIT     1u
#define BW_TSB_STATUS_COMMIT_BUSY_BIT 2u
#define BW_TSB_STATUS_COMMIT_ARMED_BIT 3u
#define BW_TSB_STATUS_OPEN_SLICES_LSB 8u
#define BW_TSB_STATUS_OPEN_SLICES_WIDTH 5u
#define BW_TSB_STATUS_OVERLOAD_BIT    16u
#define BW_TSB_STATUS_HOLD_BIT        17u

/* STAGE_TRIGGER */
#define BW_TSB_STAGE_TRIGGER_BEFORE_LSB 0u
#define BW_TSB_STAGE_TRIGGER_AFTER_LSB 16u
#define BW_TSB_STAGE_TRIGGER_WIDTH    10u

/* COMMIT_STATUS */
#define BW_TSB_COMMIT_STATUS_BUSY_BIT 0u
#define BW_TSB_COMMIT_STATUS_DONE_BIT 1u
#define BW_TSB_COMMIT_STATUS_ACCEPTED_BIT 2u
#define BW_TSB_COMMIT_STATUS_REASON_LSB 4u
#define BW_TSB_COMMIT_STATUS_REASON_WIDTH 4u
#define BW_TSB_COMMIT_STATUS_EPOCH_LSB 16u

/* COMMIT_STATUS reason codes */
#define BW_TSB_REASON_NONE            0u
#define BW_TSB_REASON_RANGE           1u
#define BW_TSB_REASON_WINDOW_PAGES    2u
#define BW_TSB_REASON_LOW_HIGH        3u
#define BW_TSB_REASON_HEADROOM        4u
#define BW_TSB_REASON_SLOTS           5u
#define BW_TSB_REASON_TARGET_OPENED   6u
#define BW_TSB_REASON_ARMED           7u
#define BW_TSB_REASON_NOT_RUNNING     8u
#define BW_TSB_REASON_RETAINED_PAGES  9u
#define BW_TSB_REASON_TARGET_NEAR    11u

/* EPOCH */
#define BW_TSB_EPOCH_OPENED_LSB       0u
#define BW_TSB_EPOCH_EMITTED_LSB      16u

/* ECC_LAST_PAGE */
#define BW_TSB_ECC_LAST_PAGE_VALID_BIT 31u

/* IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING */
#define BW_TSB_IRQ_COMMIT_ACCEPTED_BIT 0u
#define BW_TSB_IRQ_COMMIT_REFUSED_BIT 1u
#define BW_TSB_IRQ_RUN_DRAINED_BIT    2u
#define BW_TSB_IRQ_ECC_CORRECTED_BIT  3u
#define BW_TSB_IRQ_ECC_UNCORRECTABLE_BIT 4u
#define BW_TSB_IRQ_RX_ERROR_BIT       5u
#define BW_TSB_IRQ_RX_OVERFLOW_BIT    6u
#define BW_TSB_IRQ_PAGES_LOST_BIT     7u
#define BW_TSB_IRQ_LINK_TIMEOUT_BIT   8u
#define BW_TSB_IRQ_OVERLOAD_BIT       9u
#define BW_TSB_IRQ_TRIGGER_DROPPED_BIT 10u
#define BW_TSB_IRQ_WIDTH              11u

#endif /* BW_TSB_REGS_H */
