/* =============================================================================
 * mws_regs.h
 * Malvasia-WS APB register map
 * ============================================================================= */

#ifndef MWS_REGS_H
#define MWS_REGS_H

/* =============================================================================
 * Register offsets
 * ============================================================================= */

#define MWS_ID                       0x000u
#define MWS_CONFIG                   0x004u
#define MWS_CTRL                     0x008u
#define MWS_STATUS                   0x00Cu
#define MWS_WARP_OCCUPIED            0x010u
#define MWS_WARP_ACTIVE              0x014u
#define MWS_WARP_BARRIER             0x018u
#define MWS_WARP_HALTED              0x01Cu
#define MWS_FAULT_INFO               0x020u
#define MWS_FAULT_PC                 0x024u
#define MWS_FAULT_MASK               0x028u
#define MWS_FAULT_POP                0x02Cu

/* =============================================================================
 * ID and CONFIG
 * ============================================================================= */

#define MWS_ID_VALUE                 0x4D575301u

#define MWS_CONFIG_SCHEDULERS_SHIFT  0u
#define MWS_CONFIG_SCHEDULERS_MASK   0x00000003u
#define MWS_CONFIG_BANKS_SHIFT       4u
#define MWS_CONFIG_BANKS_MASK        0x000000F0u
#define MWS_CONFIG_COLLECTORS_SHIFT  8u
#define MWS_CONFIG_COLLECTORS_MASK   0x00000F00u
#define MWS_CONFIG_WARPS_SHIFT       12u
#define MWS_CONFIG_WARPS_MASK        0x0003F000u
#define MWS_CONFIG_LANES_SHIFT       18u
#define MWS_CONFIG_LANES_MASK        0x007C0000u

#define MWS_CONFIG_VALUE_A           0x00420441u
#define MWS_CONFIG_VALUE_B           0x00420882u

/* =============================================================================
 * CTRL
 * ============================================================================= */

#define MWS_CTRL_ISSUE_EN_SHIFT      0u
#define MWS_CTRL_ISSUE_EN_MASK       0x00000001u
#define MWS_CTRL_IRQ_EN_SHIFT        1u
#define MWS_CTRL_IRQ_EN_MASK         0x00000002u
#define MWS_CTRL_CNT_FREEZE_SHIFT    2u
#define MWS_CTRL_CNT_FREEZE_MASK     0x00000004u
#define MWS_CTRL_CNT_CLEAR_SHIFT     3u
#define MWS_CTRL_CNT_CLEAR_MASK      0x00000008u

#define MWS_CTRL_RESET_VALUE         0x00000001u

/* =============================================================================
 * STATUS
 * ============================================================================= */

#define MWS_STATUS_BUSY_SHIFT        0u
#define MWS_STATUS_BUSY_MASK         0x00000001u
#define MWS_STATUS_NOT_EMPTY_SHIFT   1u
#define MWS_STATUS_NOT_EMPTY_MASK    0x00000002u
#define MWS_STATUS_FULL_SHIFT        2u
#define MWS_STATUS_FULL_MASK         0x00000004u
#define MWS_STATUS_COUNT_SHIFT       4u
#define MWS_STATUS_COUNT_MASK        0x000000F0u

/* =============================================================================
 * Fault queue head
 * ============================================================================= */

#define MWS_FAULT_INFO_WARP_SHIFT    8u
#define MWS_FAULT_INFO_WARP_MASK     0x00001F00u
#define MWS_FAULT_INFO_WG_SHIFT      16u
#define MWS_FAULT_INFO_WG_MASK       0x00070000u
#define MWS_FAULT_INFO_CODE_SHIFT    24u
#define MWS_FAULT_INFO_CODE_MASK     0x07000000u
#define MWS_FAULT_INFO_MORE_SHIFT    30u
#define MWS_FAULT_INFO_MORE_MASK     0x40000000u
#define MWS_FAULT_INFO_VALID_SHIFT   31u
#define MWS_FAULT_INFO_VALID_MASK    0x80000000u

#define MWS_FAULT_PC_SHIFT           0u
#define MWS_FAULT_PC_MASK            0x00FFFFFFu
#define MWS_FAULT_MASK_SHIFT         0u
#define MWS_FAULT_MASK_MASK          0x0000FFFFu

#define MWS_FAULT_DIVERGENT          1u
#define MWS_FAULT_ILLEGAL            2u
#define MWS_FAULT_FETCH              3u
#define MWS_FAULT_LOAD               4u
#define MWS_FAULT_LAUNCH             5u

#define MWS_FAULT_QUEUE_DEPTH        8u

/* =============================================================================
 * Counters
 * ============================================================================= */

#define MWS_CNT_BASE                 0x100u
#define MWS_CNT_SCHED_STRIDE         0x080u
#define MWS_CNT_STRIDE               0x008u
#define MWS_CNT_HI_OFFSET            0x004u

/* Read LO first: it latches bits 47:32 of the same counter for the HI read. */
#define MWS_CNT_LO(sched, index)     (MWS_CNT_BASE + (sched) * MWS_CNT_SCHED_STRIDE + (index) * MWS_CNT_STRIDE)
#define MWS_CNT_HI(sched, index)     (MWS_CNT_LO(sched, index) + MWS_CNT_HI_OFFSET)

#define MWS_CNT_HI_MASK              0x0000FFFFu
#define MWS_CNT_WIDTH                48u

#define MWS_CNT_CYCLES               0u
#define MWS_CNT_ISSUED               1u
#define MWS_CNT_ELIDED               2u
#define MWS_CNT_ALU_BUSY             3u
#define MWS_CNT_STALL_NO_WARP        4u
#define MWS_CNT_STALL_EMPTY          5u
#define MWS_CNT_STALL_SHORT          6u
#define MWS_CNT_STALL_LONG           7u
#define MWS_CNT_STALL_BARRIER        8u
#define MWS_CNT_STALL_COLLECTOR      9u
#define MWS_CNT_STALL_BANK           10u
#define MWS_NUM_COUNTERS             11u

/* =============================================================================
 * Field access
 * ============================================================================= */

#define MWS_FIELD_GET(reg, field)    (((reg) & field##_MASK) >> field##_SHIFT)

#endif /* MWS_REGS_H */
