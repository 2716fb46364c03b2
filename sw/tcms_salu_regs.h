/* Titania-CMS stateful stage register map */

#ifndef TCMS_SALU_REGS_H
#define TCMS_SALU_REGS_H

/* Register offsets in bytes from the block base */
#define TCMS_SALU_ID_OFFSET              0x000u
#define TCMS_SALU_PARAMS_OFFSET          0x004u
#define TCMS_SALU_STATUS_OFFSET          0x008u
#define TCMS_SALU_CMD_OFFSET             0x00Cu
#define TCMS_SALU_INT_STATUS_OFFSET      0x010u
#define TCMS_SALU_INT_ENABLE_OFFSET      0x014u
#define TCMS_SALU_CPU_WAIT_OFFSET        0x018u
#define TCMS_SALU_CPU_ADDR_OFFSET        0x01Cu
#define TCMS_SALU_FILL_COUNT_OFFSET      0x020u
#define TCMS_SALU_CPU_WDATA_LO_OFFSET    0x024u
#define TCMS_SALU_CPU_WDATA_HI_OFFSET    0x028u
#define TCMS_SALU_CPU_RDATA_LO_OFFSET    0x02Cu
#define TCMS_SALU_CPU_RDATA_HI_OFFSET    0x030u
#define TCMS_SALU_REQUESTS_OFFSET        0x040u
#define TCMS_SALU_RAM_READS_OFFSET       0x044u
#define TCMS_SALU_RAM_WRITES_OFFSET      0x048u
#define TCMS_SALU_ERRORS_OFFSET          0x04Cu
#define TCMS_SALU_BUBBLES_OFFSET         0x050u

/*
 * Program blocks. The staging registers and the read-only copy of every
 * active program share one layout, at the register offsets below from the
 * start of their block.
 */
#define TCMS_SALU_STAGE_OFFSET           0x080u
#define TCMS_SALU_PROG_OFFSET(n)         (0x100u + 0x40u * (n))
#define TCMS_SALU_REGION_REG             0x00u
#define TCMS_SALU_COND_REG               0x04u
#define TCMS_SALU_ALU_LO1_REG            0x08u
#define TCMS_SALU_ALU_LO2_REG            0x0Cu
#define TCMS_SALU_ALU_HI1_REG            0x10u
#define TCMS_SALU_ALU_HI2_REG            0x14u
#define TCMS_SALU_OUT_REG                0x18u
#define TCMS_SALU_K0_REG                 0x1Cu
#define TCMS_SALU_K1_REG                 0x20u
#define TCMS_SALU_STAGE_REGION_OFFSET    0x080u
#define TCMS_SALU_STAGE_COND_OFFSET      0x084u
#define TCMS_SALU_STAGE_ALU_LO1_OFFSET   0x088u
#define TCMS_SALU_STAGE_ALU_LO2_OFFSET   0x08Cu
#define TCMS_SALU_STAGE_ALU_HI1_OFFSET   0x090u
#define TCMS_SALU_STAGE_ALU_HI2_OFFSET   0x094u
#define TCMS_SALU_STAGE_OUT_OFFSET       0x098u
#define TCMS_SALU_STAGE_K0_OFFSET        0x09Cu
#define TCMS_SALU_STAGE_K1_OFFSET        0x0A0u

/* ID */
#define TCMS_SALU_ID_VALUE               0x53414C55u

/* PARAMS */
#define TCMS_SALU_PARAMS_WORDS_LOG2_SHIFT    0u
#define TCMS_SALU_PARAMS_WORDS_LOG2_MASK     0x0000001Fu
#define TCMS_SALU_PARAMS_INDEX_WIDTH_SHIFT   8u
#define TCMS_SALU_PARAMS_INDEX_WIDTH_MASK    0x00001F00u
#define TCMS_SALU_PARAMS_LATENCY_SHIFT       16u
#define TCMS_SALU_PARAMS_LATENCY_MASK        0x000F0000u
#define TCMS_SALU_PARAMS_PROGRAMS_SHIFT      24u
#define TCMS_SALU_PARAMS_PROGRAMS_MASK       0x0F000000u

/* STATUS */
#define TCMS_SALU_STATUS_READY_SHIFT     0u
#define TCMS_SALU_STATUS_READY_MASK      0x00000001u
#define TCMS_SALU_STATUS_BUSY_SHIFT      1u
#define TCMS_SALU_STATUS_BUSY_MASK       0x00000002u

/* CMD, write only, reads 0 */
#define TCMS_SALU_CMD_OP_SHIFT           0u
#define TCMS_SALU_CMD_OP_MASK            0x00000007u
#define TCMS_SALU_CMD_PROG_SHIFT         4u
#define TCMS_SALU_CMD_PROG_MASK          0x00000070u
#define TCMS_SALU_CMD_OP_NONE            0u
#define TCMS_SALU_CMD_OP_APPLY           1u
#define TCMS_SALU_CMD_OP_READ            2u
#define TCMS_SALU_CMD_OP_WRITE           3u
#define TCMS_SALU_CMD_OP_READ_CLEAR      4u
#define TCMS_SALU_CMD_OP_FILL            5u

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define TCMS_SALU_INT_REQ_ERROR_SHIFT        0u
#define TCMS_SALU_INT_REQ_ERROR_MASK         0x00000001u
#define TCMS_SALU_INT_APPLY_REFUSED_SHIFT    1u
#define TCMS_SALU_INT_APPLY_REFUSED_MASK     0x00000002u
#define TCMS_SALU_INT_CMD_REFUSED_SHIFT      2u
#define TCMS_SALU_INT_CMD_REFUSED_MASK       0x00000004u
#define TCMS_SALU_INT_CPU_DONE_SHIFT         3u
#define TCMS_SALU_INT_CPU_DONE_MASK          0x00000008u
#define TCMS_SALU_INT_ALL_MASK               0x0000000Fu

/* CPU_WAIT */
#define TCMS_SALU_CPU_WAIT_SHIFT         0u
#define TCMS_SALU_CPU_WAIT_MASK          0x000000FFu
#define TCMS_SALU_CPU_WAIT_RESET         16u

/* CPU_ADDR and FILL_COUNT, in 64-bit words */
#define TCMS_SALU_CPU_ADDR_SHIFT         0u
#define TCMS_SALU_CPU_ADDR_MASK          0x0000FFFFu
#define TCMS_SALU_FILL_COUNT_SHIFT       0u
#define TCMS_SALU_FILL_COUNT_MASK        0x0000FFFFu

/* CPU_WDATA_LO and CPU_RDATA_LO hold word bits 31:0, the HI registers bits 63:32 */

/* REQUESTS, RAM_READS, RAM_WRITES, ERRORS and BUBBLES wrap and clear on any write */

/* STAGE_REGION */
#define TCMS_SALU_REGION_ENABLE_SHIFT    0u
#define TCMS_SALU_REGION_ENABLE_MASK     0x00000001u
#define TCMS_SALU_REGION_WIDTH_SHIFT     1u
#define TCMS_SALU_REGION_WIDTH_MASK      0x0000000Eu
#define TCMS_SALU_REGION_SIZE_LOG2_SHIFT 4u
#define TCMS_SALU_REGION_SIZE_LOG2_MASK  0x000001F0u
#define TCMS_SALU_REGION_BASE_SHIFT      9u
#define TCMS_SALU_REGION_BASE_MASK       0x01FFFE00u
#define TCMS_SALU_WIDTH_1                0u
#define TCMS_SALU_WIDTH_8                1u
#define TCMS_SALU_WIDTH_16               2u
#define TCMS_SALU_WIDTH_32               3u
#define TCMS_SALU_WIDTH_64               4u

/* STAGE_COND: condition 0 at COND0_SHIFT, condition 1 at COND1_SHIFT */
#define TCMS_SALU_COND0_SHIFT            0u
#define TCMS_SALU_COND1_SHIFT            16u
#define TCMS_SALU_COND_EN_SHIFT          0u
#define TCMS_SALU_COND_EN_MASK           0x00000001u
#define TCMS_SALU_COND_SEL_A_SHIFT       1u
#define TCMS_SALU_COND_SEL_A_MASK        0x0000000Eu
#define TCMS_SALU_COND_SEL_B_SHIFT       4u
#define TCMS_SALU_COND_SEL_B_MASK        0x00000070u
#define TCMS_SALU_COND_CMP_SHIFT         7u
#define TCMS_SALU_COND_CMP_MASK          0x00000380u
#define TCMS_SALU_COND_MASK              0x000003FFu
#define TCMS_SALU_CMP_EQ                 0u
#define TCMS_SALU_CMP_NE                 1u
#define TCMS_SALU_CMP_ULT                2u
#define TCMS_SALU_CMP_UGE                3u
#define TCMS_SALU_CMP_SLT                4u
#define TCMS_SALU_CMP_SGE                5u

/* Operand selects of conditions and ALUs */
#define TCMS_SALU_SEL_LO                 0u
#define TCMS_SALU_SEL_HI                 1u
#define TCMS_SALU_SEL_A                  2u
#define TCMS_SALU_SEL_B                  3u
#define TCMS_SALU_SEL_K0                 4u
#define TCMS_SALU_SEL_K1                 5u
#define TCMS_SALU_SEL_ZERO               6u

/* STAGE_ALU_LO1, STAGE_ALU_LO2, STAGE_ALU_HI1 and STAGE_ALU_HI2 */
#define TCMS_SALU_ALU_OP_SHIFT           0u
#define TCMS_SALU_ALU_OP_MASK            0x0000000Fu
#define TCMS_SALU_ALU_SEL_A_SHIFT        4u
#define TCMS_SALU_ALU_SEL_A_MASK         0x00000070u
#define TCMS_SALU_ALU_SEL_B_SHIFT        7u
#define TCMS_SALU_ALU_SEL_B_MASK         0x00000380u
#define TCMS_SALU_ALU_TRUTH_SHIFT        10u
#define TCMS_SALU_ALU_TRUTH_MASK         0x00003C00u
#define TCMS_SALU_ALU_SET                0u
#define TCMS_SALU_ALU_ADD                1u
#define TCMS_SALU_ALU_SUB                2u
#define TCMS_SALU_ALU_SADD               3u
#define TCMS_SALU_ALU_SSUB               4u
#define TCMS_SALU_ALU_MIN                5u
#define TCMS_SALU_ALU_MAX                6u
#define TCMS_SALU_ALU_AND                7u
#define TCMS_SALU_ALU_OR                 8u
#define TCMS_SALU_ALU_XOR                9u
#define TCMS_SALU_ALU_ANDN               10u

/* STAGE_OUT */
#define TCMS_SALU_OUT_SEL_SHIFT          0u
#define TCMS_SALU_OUT_SEL_MASK           0x00000007u
#define TCMS_SALU_OUT_TRUTH_SHIFT        3u
#define TCMS_SALU_OUT_TRUTH_MASK         0x00000078u
#define TCMS_SALU_OUT_OLD_LO             0u
#define TCMS_SALU_OUT_OLD_HI             1u
#define TCMS_SALU_OUT_NEW_LO             2u
#define TCMS_SALU_OUT_NEW_HI             3u
#define TCMS_SALU_OUT_PRED               4u

/* Truth tables, bit s = 2 * c1 + c0 */
#define TCMS_SALU_TRUTH_ALWAYS           0xFu
#define TCMS_SALU_TRUTH_NEVER            0x0u
#define TCMS_SALU_TRUTH_C0               0xAu
#define TCMS_SALU_TRUTH_C1               0xCu

/* STAGE_K0 and STAGE_K1 hold 32-bit constants */

#endif /* TCMS_SALU_REGS_H */
