/* ============================================================================
 * etm_regs.h : Electra-TM registers, tables and codes
 * ============================================================================ */

#ifndef ETM_REGS_H
#define ETM_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets (bytes)
 * ------------------------------------------------------------------------- */
#define ETM_REG_ID                0x0000u
#define ETM_REG_BUILD             0x0004u
#define ETM_REG_CTRL              0x0008u
#define ETM_REG_STATUS            0x000Cu
#define ETM_REG_MAX_LEN           0x0010u
#define ETM_REG_POOL_SIZE         0x0014u
#define ETM_REG_PRIO_RESERVE      0x0018u
#define ETM_REG_DYN_SHIFT         0x001Cu
#define ETM_REG_INT_STATUS        0x0020u
#define ETM_REG_INT_ENABLE        0x0024u
#define ETM_REG_EVENT             0x0028u
#define ETM_REG_EVENT_LOST        0x002Cu
#define ETM_REG_DROP_INVALID      0x0030u
#define ETM_REG_TIME              0x0034u
#define ETM_REG_TBL_CMD           0x0080u
#define ETM_REG_TBL_INDEX         0x0084u
#define ETM_REG_TBL_STATUS        0x0088u
#define ETM_REG_TBL_DATA(n)       (0x0090u + 4u * (n))
#define ETM_REG_SHD_COMMIT        0x00A0u
#define ETM_REG_SHD_STATUS        0x00A4u
#define ETM_REG_SHD_ERROR         0x00A8u

#define ETM_NUM_PORTS             4u
#define ETM_REG_PORT_BASE         0x0100u
#define ETM_REG_PORT_STRIDE       0x0010u
#define ETM_REG_PORT_RATE(p)      (ETM_REG_PORT_BASE + ETM_REG_PORT_STRIDE * (p) + 0x0u)
#define ETM_REG_PORT_BURST(p)     (ETM_REG_PORT_BASE + ETM_REG_PORT_STRIDE * (p) + 0x4u)
#define ETM_REG_PORT_OVERHEAD(p)  (ETM_REG_PORT_BASE + ETM_REG_PORT_STRIDE * (p) + 0x8u)
#define ETM_REG_PORT_QUANTUM(p)   (ETM_REG_PORT_BASE + ETM_REG_PORT_STRIDE * (p) + 0xCu)

#define ETM_ECC_TABLES            16u
#define ETM_REG_ECC_BASE          0x0200u
#define ETM_REG_ECC_STRIDE        0x0008u
#define ETM_REG_ECC_COUNT(t)      (ETM_REG_ECC_BASE + ETM_REG_ECC_STRIDE * (t) + 0x0u)
#define ETM_REG_ECC_ADDR(t)       (ETM_REG_ECC_BASE + ETM_REG_ECC_STRIDE * (t) + 0x4u)
/* Table 15, the three shadow RAMs: ECC_COUNT(15) and ECC_ADDR(15) */
#define ETM_REG_SHD_ECC_COUNT     0x0278u
#define ETM_REG_SHD_ECC_ADDR      0x027Cu

#define ETM_CLOSED_LEVELS         3u
#define ETM_CLOSED_SLOTS          8u
#define ETM_REG_CLOSED_COUNT      0x0300u
#define ETM_REG_CLOSED_NODE(l, s) (0x0340u + 4u * (ETM_CLOSED_SLOTS * (l) + (s)))

/* ----------------------------------------------------------------------------
 * Register fields and reset values
 * ------------------------------------------------------------------------- */
#define ETM_ID_VALUE              0x45544D10u

#define ETM_BUILD_LOG2_SUBS_SHIFT 0u
#define ETM_BUILD_LOG2_SUBS_MASK  0x0000001Fu
#define ETM_BUILD_QPS_SHIFT       8u
#define ETM_BUILD_QPS_MASK        0x00000F00u
#define ETM_BUILD_LOG2_DESC_SHIFT 16u
#define ETM_BUILD_LOG2_DESC_MASK  0x001F0000u

#define ETM_CTRL_ENABLE           (1u << 0)
#define ETM_CTRL_MODE_100G        (1u << 1)

#define ETM_STATUS_INIT_DONE      (1u << 0)
#define ETM_STATUS_FATAL          (1u << 1)
#define ETM_STATUS_DRAINED        (1u << 2)
#define ETM_STATUS_ENABLE         (1u << 3)

#define ETM_MAX_LEN_MASK          0x00003FFFu
#define ETM_MAX_LEN_RESET         9216u
#define ETM_POOL_SIZE_MASK        0x0001FFFFu
#define ETM_PRIO_RESERVE_MASK     0x0001FFFFu

#define ETM_DYN_SHIFT_GREEN_SHIFT  0u
#define ETM_DYN_SHIFT_YELLOW_SHIFT 4u
#define ETM_DYN_SHIFT_RED_SHIFT    8u
#define ETM_DYN_SHIFT_FIELD_MASK   0xFu
#define ETM_DYN_SHIFT_RESET        0x210u

/* INT_STATUS and INT_ENABLE */
#define ETM_INT_EVENT             (1u << 0)
#define ETM_INT_EVENT_LOST        (1u << 1)
#define ETM_INT_FATAL             (1u << 2)
#define ETM_INT_ECC_CORR          (1u << 3)
#define ETM_INT_ECC_UNCORR        (1u << 4)
#define ETM_INT_INIT_DONE         (1u << 5)
#define ETM_INT_MASK              0x0000003Fu

/* EVENT: reading pops the oldest drop event */
#define ETM_EVENT_VALID           (1u << 31)
#define ETM_EVENT_QUEUE_SHIFT     0u
#define ETM_EVENT_QUEUE_MASK      0x0000FFFFu
#define ETM_EVENT_REASON_SHIFT    16u
#define ETM_EVENT_REASON_MASK     0x000F0000u
#define ETM_EVENT_COLOR_SHIFT     20u
#define ETM_EVENT_COLOR_MASK      0x00300000u
#define ETM_EVENT_FIFO_DEPTH      16u
#define ETM_EVENT_LOST_MASK       0x0000FFFFu

/* Drop reasons */
#define ETM_DROP_INVALID_QUEUE    1u
#define ETM_DROP_ZERO_LENGTH      2u
#define ETM_DROP_OVERSIZE         3u
#define ETM_DROP_COLOR            4u
#define ETM_DROP_QUEUE_DISABLED   5u
#define ETM_DROP_QUEUE_STATIC     6u
#define ETM_DROP_QUEUE_DYNAMIC    7u
#define ETM_DROP_SUB_STATIC       8u
#define ETM_DROP_POOL             9u
#define ETM_DROP_NO_DESCRIPTOR    10u
#define ETM_DROP_CLOSED           11u

/* Colors */
#define ETM_COLOR_GREEN           0u
#define ETM_COLOR_YELLOW          1u
#define ETM_COLOR_RED             2u

/* Port registers */
#define ETM_PORT_RATE_MASK        0x0000FFFFu
#define ETM_PORT_RATE_RESET       0x07D0u
#define ETM_PORT_BURST_MASK       0x00FFFFFFu
#define ETM_PORT_BURST_RESET      16384u
#define ETM_PORT_OVERHEAD_MASK    0x000000FFu
#define ETM_PORT_OVERHEAD_RESET   20u
#define ETM_PORT_QUANTUM_MASK     0x0000FFFFu
#define ETM_PORT_QUANTUM_RESET    256u
#define ETM_PORT_QUANTUM_MIN      256u

/* ECC_COUNT: any write clears the table's counters and captured address */
#define ETM_ECC_CORR_SHIFT        0u
#define ETM_ECC_CORR_MASK         0x0000FFFFu
#define ETM_ECC_UNCORR_SHIFT      16u
#define ETM_ECC_UNCORR_MASK       0xFFFF0000u

/* ECC_ADDR; the level is that of the shadow RAM (table 15) and 0 elsewhere */
#define ETM_ECC_ADDR_MASK         0x0000FFFFu
#define ETM_ECC_ADDR_LEVEL_SHIFT  28u
#define ETM_ECC_ADDR_LEVEL_MASK   0x30000000u
#define ETM_ECC_ADDR_LEVEL_QUEUE  0u
#define ETM_ECC_ADDR_LEVEL_SUB    1u
#define ETM_ECC_ADDR_LEVEL_GROUP  2u
#define ETM_ECC_ADDR_UNCORR       (1u << 30)
#define ETM_ECC_ADDR_VALID        (1u << 31)

/* Protected tables */
#define ETM_ECC_DSC_DATA          0u
#define ETM_ECC_DSC_FREE          1u
#define ETM_ECC_DSC_FETCH_LINK    2u
#define ETM_ECC_DSC_REFILL_LINK   3u
#define ETM_ECC_QTB_DEPTH         4u
#define ETM_ECC_QTB_HEAD          5u
#define ETM_ECC_QTB_TAIL          6u
#define ETM_ECC_TOK_Q_STATE       7u
#define ETM_ECC_TOK_Q_CFG         8u
#define ETM_ECC_TOK_S_STATE       9u
#define ETM_ECC_TOK_S_CFG         10u
#define ETM_ECC_TOK_G_STATE       11u
#define ETM_ECC_TOK_G_CFG         12u
#define ETM_ECC_SCH_APPEND        13u
#define ETM_ECC_SCH_APPEND_COPY   14u
#define ETM_ECC_CFG_SHADOW        15u

/* ----------------------------------------------------------------------------
 * Table access
 * ------------------------------------------------------------------------- */
#define ETM_TBL_CMD_TABLE_MASK    0x0000000Fu
#define ETM_TBL_CMD_WRITE         (1u << 8)
#define ETM_TBL_CMD_CLEAR         (1u << 9)
#define ETM_TBL_INDEX_MASK        0x0000FFFFu
#define ETM_TBL_STATUS_BUSY       (1u << 0)
#define ETM_TBL_STATUS_RESULT_SHIFT 1u
#define ETM_TBL_STATUS_RESULT_MASK  0x0000000Eu

/* Command results */
#define ETM_TBL_OK                0u
#define ETM_TBL_BAD_INDEX         1u
#define ETM_TBL_NODE_BUSY         2u
#define ETM_TBL_BAD_TABLE         3u
#define ETM_TBL_ECC_ERROR         4u

/* Table numbers */
#define ETM_TBL_QUEUE_CFG         0u
#define ETM_TBL_SUB_CFG           1u
#define ETM_TBL_GROUP_CFG         2u
#define ETM_TBL_QUEUE_BUCKET      3u
#define ETM_TBL_SUB_BUCKET        4u
#define ETM_TBL_GROUP_BUCKET      5u
#define ETM_TBL_QUEUE_STATS       6u
#define ETM_TBL_SUB_STATS         7u
#define ETM_TBL_QUEUE_DROPS       8u
#define ETM_TBL_SUB_DROPS         9u
#define ETM_TBL_QUEUE_SHADOW      10u
#define ETM_TBL_SUB_SHADOW        11u
#define ETM_TBL_GROUP_SHADOW      12u

/* SHD_COMMIT and SHD_ERROR: node. SHD_STATUS: a write clears REPEAT and ERROR */
#define ETM_SHD_INDEX_MASK        0x0000FFFFu
#define ETM_SHD_LEVEL_SHIFT       16u
#define ETM_SHD_LEVEL_MASK        0x00030000u
#define ETM_SHD_LEVEL_QUEUE       0u
#define ETM_SHD_LEVEL_SUB         1u
#define ETM_SHD_LEVEL_GROUP       2u
#define ETM_SHD_QUEUED_MASK       0x0000000Fu
#define ETM_SHD_FULL              (1u << 8)
#define ETM_SHD_REPEAT            (1u << 9)
#define ETM_SHD_ERROR             (1u << 10)
#define ETM_SHD_APPLIED_SHIFT     16u
#define ETM_SHD_APPLIED_MASK      0xFFFF0000u
#define ETM_SHD_QUEUE_DEPTH       8u

#define ETM_TBL_WORDS             4u

/* Entry bit positions: bit n lies in bit n % 32 of TBL_DATA(n / 32) */
#define ETM_TE_QSTATIC_LSB        0u
#define ETM_TE_QSTATIC_WIDTH      17u
#define ETM_TE_QENABLE_BIT        31u
#define ETM_TE_GROUP_LSB          0u
#define ETM_TE_GROUP_WIDTH        9u
#define ETM_TE_PRIO_EN_BIT        16u
#define ETM_TE_ADJ_LSB            24u
#define ETM_TE_ADJ_WIDTH          8u
#define ETM_TE_PORT_LSB           0u
#define ETM_TE_PORT_WIDTH         2u
#define ETM_TE_PRATE_LSB          32u
#define ETM_TE_CRATE_LSB          48u
#define ETM_TE_PBURST_LSB         64u
#define ETM_TE_CBURST_LSB         80u
#define ETM_TE_WEIGHT_LSB         96u
#define ETM_TE_WEIGHT_WIDTH       8u
#define ETM_TE_SSTATIC_LSB        104u
#define ETM_TE_SSTATIC_WIDTH      17u

/* Bucket entries, read only */
#define ETM_TE_BC_LSB             0u
#define ETM_TE_BP_LSB             32u
#define ETM_TE_BTS_LSB            64u
#define ETM_TE_BCFRAC_LSB         96u
#define ETM_TE_BPFRAC_LSB         104u

/* Counter entries, read only, 64 bits each */
#define ETM_TE_PACKETS_LSB        0u
#define ETM_TE_BYTES_LSB          64u

/* ----------------------------------------------------------------------------
 * Rate, reciprocal and burst codes
 * ------------------------------------------------------------------------- */
/* rate  = (2048 + F) * 2^(E - 29) bytes per cycle
 * burst = (256 + F) * 2^E bytes */
#define ETM_CODE_FRAC_BITS        11u
#define ETM_CODE_FRAC_MASK        0x07FFu
#define ETM_CODE_EXP_SHIFT        11u
#define ETM_CODE_EXP_MASK         0x1Fu
#define ETM_RATE_BIAS             29
#define ETM_RECIP_BIAS            19
#define ETM_RATE_ZERO             0x0000u
#define ETM_RATE_UNLIMITED        0xFFFFu
#define ETM_RECIP_ZERO            0x0000u
#define ETM_RECIP_NEVER           0xFFFFu

#define ETM_BURST_FRAC_BITS       8u
#define ETM_BURST_FRAC_MASK       0x0FFu
#define ETM_BURST_EXP_SHIFT       8u
#define ETM_BURST_EXP_MASK        0xFu
#define ETM_BURST_MAX             0x0FFFu

#define ETM_RATE_CODE(e, f)  ((uint16_t)((((e) & ETM_CODE_EXP_MASK) << ETM_CODE_EXP_SHIFT) | \
                                          ((f) & ETM_CODE_FRAC_MASK)))
#define ETM_BURST_CODE(e, f) ((uint16_t)((((e) & ETM_BURST_EXP_MASK) << ETM_BURST_EXP_SHIFT) | \
                                          ((f) & ETM_BURST_FRAC_MASK)))

#endif /* ETM_REGS_H */
