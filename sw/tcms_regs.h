/* Titania-CMS register map */

#ifndef TCMS_REGS_H
#define TCMS_REGS_H

/* Register offsets in bytes from the block base */
#define TCMS_ID_OFFSET                 0x000u
#define TCMS_BUILD_OFFSET              0x004u
#define TCMS_CTRL_OFFSET               0x008u
#define TCMS_CMD_OFFSET                0x00Cu
#define TCMS_STATUS_OFFSET             0x010u
#define TCMS_INT_STATUS_OFFSET         0x014u
#define TCMS_INT_ENABLE_OFFSET         0x018u
#define TCMS_EPOCH_OFFSET              0x01Cu
#define TCMS_PERIOD_OFFSET             0x020u
#define TCMS_THRESHOLD_OFFSET          0x024u
#define TCMS_MODE_OFFSET               0x028u
#define TCMS_KEY_MASK0_OFFSET          0x030u
#define TCMS_KEY_MASK1_OFFSET          0x034u
#define TCMS_KEY_MASK2_OFFSET          0x038u
#define TCMS_KEY_MASK3_OFFSET          0x03Cu
#define TCMS_KEY_MASK_OFFSET(n)        (0x030u + 4u * (n))
#define TCMS_SEED0_OFFSET              0x040u
#define TCMS_SEED1_OFFSET              0x044u
#define TCMS_SEED2_OFFSET              0x048u
#define TCMS_SEED3_OFFSET              0x04Cu
#define TCMS_SEED_OFFSET(n)            (0x040u + 4u * (n))
#define TCMS_DRAIN_BASE_LO_OFFSET      0x050u
#define TCMS_DRAIN_BASE_HI_OFFSET      0x054u
#define TCMS_DRAIN_ERR_ADDR_LO_OFFSET  0x058u
#define TCMS_DRAIN_ERR_ADDR_HI_OFFSET  0x05Cu
#define TCMS_LAST_EPOCH_OFFSET         0x060u
#define TCMS_UPDATES_OFFSET            0x080u
#define TCMS_STALL_CYCLES_OFFSET       0x084u
#define TCMS_FOLDS_OFFSET              0x088u
#define TCMS_HELD_SWAPS_OFFSET         0x08Cu
#define TCMS_REPORTS_OFFSET            0x090u
#define TCMS_FILTER_EVICTIONS_OFFSET   0x094u
#define TCMS_DRAIN_ERRORS_OFFSET       0x098u

/* ID */
#define TCMS_ID_VALUE                  0x54434D53u

/* BUILD */
#define TCMS_BUILD_LANES_SHIFT         0u
#define TCMS_BUILD_LANES_MASK          0x0000000Fu
#define TCMS_BUILD_ROWS_SHIFT          4u
#define TCMS_BUILD_ROWS_MASK           0x000000F0u
#define TCMS_BUILD_INDEX_BITS_SHIFT    8u
#define TCMS_BUILD_INDEX_BITS_MASK     0x00001F00u
#define TCMS_BUILD_VERSION_SHIFT       16u
#define TCMS_BUILD_VERSION_MASK        0xFFFF0000u
#define TCMS_BUILD_VERSION_VALUE       1u

/* CTRL */
#define TCMS_CTRL_ENABLE_SHIFT         0u
#define TCMS_CTRL_ENABLE_MASK          0x00000001u
#define TCMS_CTRL_TIMER_EN_SHIFT       1u
#define TCMS_CTRL_TIMER_EN_MASK        0x00000002u
#define TCMS_CTRL_TICK_EN_SHIFT        2u
#define TCMS_CTRL_TICK_EN_MASK         0x00000004u

/* CMD, write only */
#define TCMS_CMD_SWAP_SHIFT            0u
#define TCMS_CMD_SWAP_MASK             0x00000001u
#define TCMS_CMD_APPLY_SHIFT           1u
#define TCMS_CMD_APPLY_MASK            0x00000002u

/* STATUS */
#define TCMS_STATUS_CLEARING_SHIFT      0u
#define TCMS_STATUS_CLEARING_MASK       0x00000001u
#define TCMS_STATUS_SWAP_BUSY_SHIFT     1u
#define TCMS_STATUS_SWAP_BUSY_MASK      0x00000002u
#define TCMS_STATUS_DRAINING_SHIFT      2u
#define TCMS_STATUS_DRAINING_MASK       0x00000004u
#define TCMS_STATUS_HELD_SHIFT          3u
#define TCMS_STATUS_HELD_MASK           0x00000008u
#define TCMS_STATUS_APPLY_PENDING_SHIFT 4u
#define TCMS_STATUS_APPLY_PENDING_MASK  0x00000010u
#define TCMS_STATUS_IMAGE_BAD_SHIFT     5u
#define TCMS_STATUS_IMAGE_BAD_MASK      0x00000020u
#define TCMS_STATUS_IDLE_SHIFT          6u
#define TCMS_STATUS_IDLE_MASK           0x00000040u
#define TCMS_STATUS_ACTIVE_COPY_SHIFT   7u
#define TCMS_STATUS_ACTIVE_COPY_MASK    0x00000080u

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define TCMS_INT_DRAIN_DONE_SHIFT      0u
#define TCMS_INT_DRAIN_DONE_MASK       0x00000001u
#define TCMS_INT_DRAIN_ERR_SHIFT       1u
#define TCMS_INT_DRAIN_ERR_MASK        0x00000002u
#define TCMS_INT_FILTER_EVICT_SHIFT    2u
#define TCMS_INT_FILTER_EVICT_MASK     0x00000004u
#define TCMS_INT_SWAP_HELD_SHIFT       3u
#define TCMS_INT_SWAP_HELD_MASK        0x00000008u
#define TCMS_INT_SWAP_SHIFT            4u
#define TCMS_INT_SWAP_MASK             0x00000010u
#define TCMS_INT_ALL_MASK              0x0000001Fu

/* PERIOD, stored clamped to the product limits */
#define TCMS_PERIOD_MIN                40000u
#define TCMS_PERIOD_MAX                20000000u
#define TCMS_PERIOD_RESET              40000u

/* MODE */
#define TCMS_MODE_BYTE_SHIFT           0u
#define TCMS_MODE_BYTE_MASK            0x00000001u

/* KEY_MASK0 to KEY_MASK3 */
#define TCMS_KEY_MASK_RESET            0xFFFFFFFFu

/* DRAIN_BASE_LO holds base bits 31:12 in place */
#define TCMS_DRAIN_BASE_LO_ADDR_SHIFT  12u
#define TCMS_DRAIN_BASE_LO_ADDR_MASK   0xFFFFF000u
#define TCMS_DRAIN_BASE_ALIGN          0x1000u

#endif /* TCMS_REGS_H */
