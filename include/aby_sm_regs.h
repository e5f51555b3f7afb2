/* Aboyne-SM AXI4-Lite register map */
#ifndef ABY_SM_REGS_H
#define ABY_SM_REGS_H

/* Identification and control */
#define ABY_REG_ID               0x000u
#define ABY_REG_BUILD            0x004u
#define ABY_REG_CTRL             0x008u
#define ABY_REG_STATUS           0x00Cu
#define ABY_REG_IRQ_STATUS       0x010u
#define ABY_REG_IRQ_ENABLE       0x014u
#define ABY_REG_ACTIVE_LIMIT     0x018u
#define ABY_REG_CONFIG           0x01Cu

/* Kernel descriptor staging and launch */
#define ABY_REG_K_PC             0x040u
#define ABY_REG_K_ARG            0x044u
#define ABY_REG_K_GRID_X         0x048u
#define ABY_REG_K_GRID_Y         0x04Cu
#define ABY_REG_K_GRID_Z         0x050u
#define ABY_REG_K_CTA_X          0x054u
#define ABY_REG_K_CTA_Y          0x058u
#define ABY_REG_K_CTA_Z          0x05Cu
#define ABY_REG_K_REGS           0x060u
#define ABY_REG_K_SMEM           0x064u
#define ABY_REG_K_GLOB_BASE      0x068u
#define ABY_REG_K_GLOB_LIMIT     0x06Cu
#define ABY_REG_K_LAUNCH         0x070u
#define ABY_REG_K_LAUNCH_STATUS  0x074u
#define ABY_REG_K_DONE           0x078u

/* Fault record */
#define ABY_REG_FAULT_CAUSE      0x080u
#define ABY_REG_FAULT_PC         0x084u
#define ABY_REG_FAULT_WHERE      0x088u
#define ABY_REG_FAULT_COUNT      0x08Cu

/* Debug */
#define ABY_REG_DBG_SEL          0x0C0u
#define ABY_REG_DBG_DATA         0x0C4u
#define ABY_REG_DBG_PC           0x0C8u
#define ABY_REG_DBG_ACTIVE       0x0CCu
#define ABY_REG_DBG_LIVE         0x0D0u

/* Counters, 64 bits each: low word at the offset, high word at offset + 4 */
#define ABY_REG_CNT_BASE         0x100u
#define ABY_CNT_MRF_READS        0u
#define ABY_CNT_MRF_WRITES       1u
#define ABY_CNT_RFC_HITS         2u
#define ABY_CNT_RFC_MISSES       3u
#define ABY_CNT_ELIDED           4u
#define ABY_CNT_BANK_CONFLICTS   5u
#define ABY_CNT_ISSUE_USED       6u
#define ABY_CNT_ISSUE_IDLE       7u
#define ABY_CNT_DEMOTIONS        8u
#define ABY_CNT_L1_HITS          9u
#define ABY_CNT_L1_MISSES        10u
#define ABY_CNT_CYCLES           11u
#define ABY_CNT_SMEM_REPLAYS     12u
#define ABY_CNT_FMA_ISSUE        13u
#define ABY_COUNTERS             14u
#define ABY_REG_CNT_LO(n)        (ABY_REG_CNT_BASE + 8u * (n))
#define ABY_REG_CNT_HI(n)        (ABY_REG_CNT_BASE + 8u * (n) + 4u)

/* ID value */
#define ABY_ID_VALUE             0x41425931u

/* BUILD fields */
#define ABY_BUILD_LANES_MASK     0x000000FFu
#define ABY_BUILD_WARPS_SHIFT    8u
#define ABY_BUILD_WARPS_MASK     0x0000FF00u
#define ABY_BUILD_CTAS_SHIFT     16u
#define ABY_BUILD_CTAS_MASK      0x00FF0000u
#define ABY_BUILD_ISSUE_SHIFT    24u
#define ABY_BUILD_ISSUE_MASK     0x0F000000u

/* CTRL fields */
#define ABY_CTRL_HALT            0x00000001u

/* STATUS fields */
#define ABY_STATUS_HALTED        0x00000001u
#define ABY_STATUS_BUSY          0x00000002u
#define ABY_STATUS_QUEUED_SHIFT  2u
#define ABY_STATUS_QUEUED_MASK   0x0000001Cu
#define ABY_STATUS_RESIDENT      0x00000020u

/* IRQ_STATUS and IRQ_ENABLE bits */
#define ABY_IRQ_KERNEL_DONE      0x00000001u
#define ABY_IRQ_FAULT            0x00000002u
#define ABY_IRQ_HALTED           0x00000004u
#define ABY_IRQ_LAUNCH_ERROR     0x00000008u

/* CONFIG fields */
#define ABY_CONFIG_RFC_BYPASS    0x00000001u

/* K_REGS fields */
#define ABY_K_REGS_NX_MASK       0x0000003Fu
#define ABY_K_REGS_NF_SHIFT      8u
#define ABY_K_REGS_NF_MASK       0x00003F00u

/* K_LAUNCH_STATUS fields and launch results */
#define ABY_LAUNCH_RESULT_MASK   0x0000000Fu
#define ABY_LAUNCH_ID_SHIFT      4u
#define ABY_LAUNCH_ID_MASK       0x000000F0u
#define ABY_LAUNCH_OK            0u
#define ABY_LAUNCH_QUEUE_FULL    1u
#define ABY_LAUNCH_ZERO_DIM      2u
#define ABY_LAUNCH_REGS          3u
#define ABY_LAUNCH_THREADS       4u
#define ABY_LAUNCH_SMEM          5u
#define ABY_LAUNCH_WINDOW        6u

/* K_DONE fields */
#define ABY_K_DONE_COUNT_MASK    0x0000FFFFu
#define ABY_K_DONE_FAULTED       0x00010000u
#define ABY_K_DONE_ID_SHIFT      20u
#define ABY_K_DONE_ID_MASK       0x00F00000u

/* FAULT_CAUSE values */
#define ABY_FAULT_NONE           0u
#define ABY_FAULT_ILLEGAL        1u
#define ABY_FAULT_MISALIGNED     2u
#define ABY_FAULT_WINDOW         3u
#define ABY_FAULT_STACK          4u
#define ABY_FAULT_BUS            5u

/* FAULT_WHERE fields */
#define ABY_FAULT_LANE_MASK      0x0000001Fu
#define ABY_FAULT_WARP_SHIFT     8u
#define ABY_FAULT_WARP_MASK      0x00003F00u
#define ABY_FAULT_CTA_SHIFT      16u
#define ABY_FAULT_CTA_MASK       0x000F0000u
#define ABY_FAULT_KERNEL_SHIFT   24u
#define ABY_FAULT_KERNEL_MASK    0x0F000000u
#define ABY_FAULT_WARP_VALID     0x80000000u

/* DBG_SEL fields */
#define ABY_DBG_WARP_MASK        0x0000003Fu
#define ABY_DBG_REG_SHIFT        8u
#define ABY_DBG_REG_MASK         0x00003F00u
#define ABY_DBG_LANE_SHIFT       16u
#define ABY_DBG_LANE_MASK        0x001F0000u

/* Shared window */
#define ABY_SHARED_WINDOW        0x00010000u

/* GETID selectors */
#define ABY_ID_TID_X             0u
#define ABY_ID_TID_Y             1u
#define ABY_ID_TID_Z             2u
#define ABY_ID_CTAID_X           3u
#define ABY_ID_CTAID_Y           4u
#define ABY_ID_CTAID_Z           5u
#define ABY_ID_NTID_X            6u
#define ABY_ID_NTID_Y            7u
#define ABY_ID_NTID_Z            8u
#define ABY_ID_NCTAID_X          9u
#define ABY_ID_NCTAID_Y          10u
#define ABY_ID_NCTAID_Z          11u
#define ABY_ID_WARP              12u
#define ABY_ID_LANE              13u
#define ABY_ID_ARG               14u

#endif
