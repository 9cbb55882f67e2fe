/* =============================================================================
 * mws_lsu_regs.h
 * Malvasia-LSU APB register map
 * ============================================================================= */

#ifndef MWS_LSU_REGS_H
#define MWS_LSU_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define MWS_LSU_ID                       0x000u
#define MWS_LSU_CTRL                     0x008u
#define MWS_LSU_SMEM_BASE                0x00Cu
#define MWS_LSU_STATUS                   0x010u
#define MWS_LSU_ERR_LINE                 0x014u
#define MWS_LSU_ERR_INFO                 0x018u
#define MWS_LSU_ERR_COUNT                0x01Cu

/* =============================================================================
 * ID
 * ============================================================================= */

#define MWS_LSU_ID_VALUE                 0x4D4C5301u

/* =============================================================================
 * CTRL
 * ============================================================================= */

#define MWS_LSU_CTRL_SMEM_EN_SHIFT       0u
#define MWS_LSU_CTRL_SMEM_EN_MASK        0x00000001u
#define MWS_LSU_CTRL_IRQ_WRITE_EN_SHIFT  1u
#define MWS_LSU_CTRL_IRQ_WRITE_EN_MASK   0x00000002u
#define MWS_LSU_CTRL_IRQ_PROTO_EN_SHIFT  2u
#define MWS_LSU_CTRL_IRQ_PROTO_EN_MASK   0x00000004u
#define MWS_LSU_CTRL_CNT_FREEZE_SHIFT    3u
#define MWS_LSU_CTRL_CNT_FREEZE_MASK     0x00000008u
#define MWS_LSU_CTRL_CNT_CLEAR_SHIFT     4u
#define MWS_LSU_CTRL_CNT_CLEAR_MASK      0x00000010u

#define MWS_LSU_CTRL_RESET_VALUE         0x00000000u

/* =============================================================================
 * SMEM_BASE
 * ============================================================================= */

/* The window is 8192 words: a word address A is shared when A[31:13] equals
 * BASE and the enable bit is set. */
#define MWS_LSU_SMEM_BASE_BASE_SHIFT     13u
#define MWS_LSU_SMEM_BASE_BASE_MASK      0xFFFFE000u

#define MWS_LSU_SMEM_BASE_RESET_VALUE    0x00000000u
#define MWS_LSU_SMEM_WORDS               8192u
#define MWS_LSU_SMEM_BANKS               16u
#define MWS_LSU_SMEM_ROWS                512u

/* =============================================================================
 * STATUS
 * ============================================================================= */

/* WRITE_ERR and PROTO_ERR are cleared by writing 1. */
#define MWS_LSU_STATUS_IDLE_SHIFT        0u
#define MWS_LSU_STATUS_IDLE_MASK         0x00000001u
#define MWS_LSU_STATUS_WRITE_ERR_SHIFT   1u
#define MWS_LSU_STATUS_WRITE_ERR_MASK    0x00000002u
#define MWS_LSU_STATUS_PROTO_ERR_SHIFT   2u
#define MWS_LSU_STATUS_PROTO_ERR_MASK    0x00000004u

#define MWS_LSU_STATUS_RESET_VALUE       0x00000001u

/* =============================================================================
 * Write error log
 * ============================================================================= */

#define MWS_LSU_ERR_LINE_SHIFT           0u
#define MWS_LSU_ERR_LINE_MASK            0x0FFFFFFFu

#define MWS_LSU_ERR_INFO_PC_SHIFT        0u
#define MWS_LSU_ERR_INFO_PC_MASK         0x00FFFFFFu
#define MWS_LSU_ERR_INFO_WARP_SHIFT      24u
#define MWS_LSU_ERR_INFO_WARP_MASK       0x1F000000u
#define MWS_LSU_ERR_INFO_VALID_SHIFT     31u
#define MWS_LSU_ERR_INFO_VALID_MASK      0x80000000u

#define MWS_LSU_ERR_COUNT_MAX            0xFFFFFFFFu

/* =============================================================================
 * Counters
 * ============================================================================= */

#define MWS_LSU_CNT_BASE                 0x100u
#define MWS_LSU_CNT_STRIDE               0x008u
#define MWS_LSU_CNT_HI_OFFSET            0x004u

/* Read LO first: it latches bits 47:32 of the same counter for the HI read. */
#define MWS_LSU_CNT_LO(index)            (MWS_LSU_CNT_BASE + (index) * MWS_LSU_CNT_STRIDE)
#define MWS_LSU_CNT_HI(index)            (MWS_LSU_CNT_LO(index) + MWS_LSU_CNT_HI_OFFSET)

#define MWS_LSU_CNT_HI_MASK              0x0000FFFFu
#define MWS_LSU_CNT_WIDTH                48u

#define MWS_LSU_CNT_LOADS                0u
#define MWS_LSU_CNT_STORES               1u
#define MWS_LSU_CNT_LINE_READS           2u
#define MWS_LSU_CNT_LINE_WRITES          3u
#define MWS_LSU_CNT_PASSES               4u
#define MWS_LSU_CNT_CONFLICTS            5u
#define MWS_LSU_CNT_HAZARD_STALL         6u
#define MWS_LSU_CNT_TABLE_STALL          7u
#define MWS_LSU_CNT_REQ_STALL            8u
#define MWS_LSU_NUM_COUNTERS             9u

/* =============================================================================
 * Field access
 * ============================================================================= */

#define MWS_LSU_FIELD_GET(reg, field)    (((reg) & field##_MASK) >> field##_SHIFT)

#endif /* MWS_LSU_REGS_H */
