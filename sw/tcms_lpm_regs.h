/* Titania-CMS LPM lookup register map */

#ifndef TCMS_LPM_REGS_H
#define TCMS_LPM_REGS_H

/* Register offsets in bytes from the block base */
#define TCMS_LPM_ID_OFFSET               0x000u
#define TCMS_LPM_PARAMS_OFFSET           0x004u
#define TCMS_LPM_STATUS_OFFSET           0x008u
#define TCMS_LPM_CMD_OFFSET              0x00Cu
#define TCMS_LPM_INT_STATUS_OFFSET       0x010u
#define TCMS_LPM_INT_ENABLE_OFFSET       0x014u
#define TCMS_LPM_UPDATE_WAIT_OFFSET      0x018u
#define TCMS_LPM_CMD_KEY_LO_OFFSET       0x020u
#define TCMS_LPM_CMD_KEY_HI_OFFSET       0x024u
#define TCMS_LPM_CMD_LENGTH_OFFSET       0x028u
#define TCMS_LPM_CMD_NEXT_HOP_OFFSET     0x02Cu
#define TCMS_LPM_RESULT_OFFSET           0x030u
#define TCMS_LPM_ROUTES_OFFSET           0x034u
#define TCMS_LPM_LOOKUPS_OFFSET          0x040u
#define TCMS_LPM_HITS_OFFSET             0x044u
#define TCMS_LPM_MISSES_OFFSET           0x048u
#define TCMS_LPM_DEFAULTS_OFFSET         0x04Cu
#define TCMS_LPM_COMMANDS_OFFSET         0x050u
#define TCMS_LPM_FULLS_OFFSET            0x054u
#define TCMS_LPM_NOT_FOUNDS_OFFSET       0x058u
#define TCMS_LPM_RANGE_REFUSALS_OFFSET   0x05Cu
#define TCMS_LPM_BUBBLES_OFFSET          0x060u

/*
 * Arrays of one register per level or segment. RANGE exists for the hashed
 * levels only, from PARAMS.DIRECT_LEVELS up to PARAMS.LEVELS - 1.
 */
#define TCMS_LPM_RANGE_OFFSET(j)         (0x100u + 0x4u * (j))
#define TCMS_LPM_NODES_OFFSET(j)         (0x200u + 0x4u * (j))
#define TCMS_LPM_SEGMENT_NODES_OFFSET(s) (0x300u + 0x4u * (s))

/* ID */
#define TCMS_LPM_ID_VALUE                0x4C504D00u

/* PARAMS */
#define TCMS_LPM_PARAMS_KEY_WIDTH_SHIFT      0u
#define TCMS_LPM_PARAMS_KEY_WIDTH_MASK       0x000000FFu
#define TCMS_LPM_PARAMS_LATENCY_SHIFT        8u
#define TCMS_LPM_PARAMS_LATENCY_MASK         0x00001F00u
#define TCMS_LPM_PARAMS_LEVELS_SHIFT         16u
#define TCMS_LPM_PARAMS_LEVELS_MASK          0x001F0000u
#define TCMS_LPM_PARAMS_DIRECT_LEVELS_SHIFT  21u
#define TCMS_LPM_PARAMS_DIRECT_LEVELS_MASK   0x00E00000u
#define TCMS_LPM_PARAMS_SEGMENTS_SHIFT       24u
#define TCMS_LPM_PARAMS_SEGMENTS_MASK        0x1F000000u

/* STATUS */
#define TCMS_LPM_STATUS_READY_SHIFT      0u
#define TCMS_LPM_STATUS_READY_MASK       0x00000001u
#define TCMS_LPM_STATUS_BUSY_SHIFT       1u
#define TCMS_LPM_STATUS_BUSY_MASK        0x00000002u
#define TCMS_LPM_STATUS_DEFAULT_SHIFT    2u
#define TCMS_LPM_STATUS_DEFAULT_MASK     0x00000004u

/* CMD, write only, reads 0 */
#define TCMS_LPM_CMD_OP_SHIFT            0u
#define TCMS_LPM_CMD_OP_MASK             0x00000007u
#define TCMS_LPM_CMD_OP_NONE             0u
#define TCMS_LPM_CMD_OP_INSERT           1u
#define TCMS_LPM_CMD_OP_DELETE           2u
#define TCMS_LPM_CMD_OP_FIND             3u
#define TCMS_LPM_CMD_OP_LOOKUP           4u
#define TCMS_LPM_CMD_OP_CLEAR            5u

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define TCMS_LPM_INT_CMD_DONE_SHIFT      0u
#define TCMS_LPM_INT_CMD_DONE_MASK       0x00000001u
#define TCMS_LPM_INT_FULL_SHIFT          1u
#define TCMS_LPM_INT_FULL_MASK           0x00000002u
#define TCMS_LPM_INT_NOT_FOUND_SHIFT     2u
#define TCMS_LPM_INT_NOT_FOUND_MASK      0x00000004u
#define TCMS_LPM_INT_CMD_REFUSED_SHIFT   3u
#define TCMS_LPM_INT_CMD_REFUSED_MASK    0x00000008u
#define TCMS_LPM_INT_RANGE_REFUSED_SHIFT 4u
#define TCMS_LPM_INT_RANGE_REFUSED_MASK  0x00000010u
#define TCMS_LPM_INT_ALL_MASK            0x0000001Fu

/* UPDATE_WAIT */
#define TCMS_LPM_UPDATE_WAIT_SHIFT       0u
#define TCMS_LPM_UPDATE_WAIT_MASK        0x000000FFu
#define TCMS_LPM_UPDATE_WAIT_RESET       16u

/*
 * CMD_KEY_LO holds key bits 31:0 and CMD_KEY_HI bits 63:32. Builds with keys
 * of 32 bits or fewer keep only their key bits, and CMD_KEY_HI reads 0.
 */

/* CMD_LENGTH, kept at 7 bits in every build; a length above the key width refuses CMD */
#define TCMS_LPM_CMD_LENGTH_SHIFT        0u
#define TCMS_LPM_CMD_LENGTH_MASK         0x0000007Fu

/* CMD_NEXT_HOP */
#define TCMS_LPM_CMD_NEXT_HOP_SHIFT      0u
#define TCMS_LPM_CMD_NEXT_HOP_MASK       0x0000FFFFu

/* RESULT */
#define TCMS_LPM_RESULT_CODE_SHIFT       0u
#define TCMS_LPM_RESULT_CODE_MASK        0x00000007u
#define TCMS_LPM_RESULT_HIT_SHIFT        4u
#define TCMS_LPM_RESULT_HIT_MASK         0x00000010u
#define TCMS_LPM_RESULT_DEFAULT_SHIFT    5u
#define TCMS_LPM_RESULT_DEFAULT_MASK     0x00000020u
#define TCMS_LPM_RESULT_LENGTH_SHIFT     8u
#define TCMS_LPM_RESULT_LENGTH_MASK      0x00007F00u
#define TCMS_LPM_RESULT_NEXT_HOP_SHIFT   16u
#define TCMS_LPM_RESULT_NEXT_HOP_MASK    0xFFFF0000u
#define TCMS_LPM_RES_NONE                0u
#define TCMS_LPM_RES_ADDED               1u
#define TCMS_LPM_RES_REPLACED            2u
#define TCMS_LPM_RES_FULL                3u
#define TCMS_LPM_RES_DELETED             4u
#define TCMS_LPM_RES_NOT_FOUND           5u
#define TCMS_LPM_RES_FOUND               6u
#define TCMS_LPM_RES_DONE                7u

/* ROUTES */
#define TCMS_LPM_ROUTES_SHIFT            0u
#define TCMS_LPM_ROUTES_MASK             0x0000FFFFu

/*
 * LOOKUPS, HITS, MISSES, DEFAULTS, COMMANDS, FULLS, NOT_FOUNDS,
 * RANGE_REFUSALS and BUBBLES are 32 bits, wrap and clear on any write
 */

/*
 * RANGE_j. COUNT is 0 or a power of two, FIRST + COUNT must not pass the
 * segment count, and the range may not overlap another level's range.
 */
#define TCMS_LPM_RANGE_FIRST_SHIFT       0u
#define TCMS_LPM_RANGE_FIRST_MASK        0x0000001Fu
#define TCMS_LPM_RANGE_COUNT_SHIFT       8u
#define TCMS_LPM_RANGE_COUNT_MASK        0x00001F00u

/* NODES_j and SEGMENT_NODES_s */
#define TCMS_LPM_NODES_SHIFT             0u
#define TCMS_LPM_NODES_MASK              0x0000FFFFu
#define TCMS_LPM_SEGMENT_NODES_SHIFT     0u
#define TCMS_LPM_SEGMENT_NODES_MASK      0x00000FFFu

#endif /* TCMS_LPM_REGS_H */
