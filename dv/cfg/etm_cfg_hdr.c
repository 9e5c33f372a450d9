/* ============================================================================
 * etm_cfg_hdr.c : register header values for the testbench
 * ============================================================================ */

#include "../../sw/etm_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

unsigned etm_hdr_count(void);
unsigned etm_hdr_value(unsigned index);

/* Same order as the list in the testbench */
static const unsigned header_values[] = {
    ETM_REG_ID,
    ETM_REG_BUILD,
    ETM_REG_CTRL,
    ETM_REG_STATUS,
    ETM_REG_MAX_LEN,
    ETM_REG_POOL_SIZE,
    ETM_REG_PRIO_RESERVE,
    ETM_REG_DYN_SHIFT,
    ETM_REG_INT_STATUS,
    ETM_REG_INT_ENABLE,
    ETM_REG_EVENT,
    ETM_REG_EVENT_LOST,
    ETM_REG_DROP_INVALID,
    ETM_REG_TIME,
    ETM_REG_TBL_CMD,
    ETM_REG_TBL_INDEX,
    ETM_REG_TBL_STATUS,
    ETM_REG_TBL_DATA(0),
    ETM_REG_TBL_DATA(1),
    ETM_REG_TBL_DATA(2),
    ETM_REG_TBL_DATA(3),
    ETM_REG_PORT_BASE,
    ETM_REG_PORT_RATE(0) - ETM_REG_PORT_BASE,
    ETM_REG_PORT_BURST(0) - ETM_REG_PORT_BASE,
    ETM_REG_PORT_OVERHEAD(0) - ETM_REG_PORT_BASE,
    ETM_REG_PORT_QUANTUM(0) - ETM_REG_PORT_BASE,
    ETM_ID_VALUE,
    ETM_INT_EVENT,
    ETM_INT_EVENT_LOST,
    ETM_INT_FATAL,
    ETM_INT_ECC_CORR,
    ETM_INT_ECC_UNCORR,
    ETM_INT_INIT_DONE,
    ETM_EVENT_VALID,
    ETM_EVENT_QUEUE_SHIFT,
    ETM_EVENT_REASON_SHIFT,
    ETM_EVENT_COLOR_SHIFT,
    ETM_DROP_INVALID_QUEUE,
    ETM_DROP_ZERO_LENGTH,
    ETM_DROP_OVERSIZE,
    ETM_DROP_COLOR,
    ETM_DROP_QUEUE_DISABLED,
    ETM_DROP_QUEUE_STATIC,
    ETM_DROP_QUEUE_DYNAMIC,
    ETM_DROP_SUB_STATIC,
    ETM_DROP_POOL,
    ETM_DROP_NO_DESCRIPTOR,
    ETM_COLOR_GREEN,
    ETM_COLOR_YELLOW,
    ETM_COLOR_RED,
    ETM_TBL_OK,
    ETM_TBL_BAD_INDEX,
    ETM_TBL_NODE_BUSY,
    ETM_TBL_BAD_TABLE,
    ETM_TBL_QUEUE_CFG,
    ETM_TBL_SUB_CFG,
    ETM_TBL_GROUP_CFG,
    ETM_TBL_QUEUE_BUCKET,
    ETM_TBL_SUB_BUCKET,
    ETM_TBL_GROUP_BUCKET,
    ETM_TBL_QUEUE_STATS,
    ETM_TBL_SUB_STATS,
    ETM_TE_QSTATIC_LSB,
    ETM_TE_QENABLE_BIT,
    ETM_TE_GROUP_LSB,
    ETM_TE_PRIO_EN_BIT,
    ETM_TE_ADJ_LSB,
    ETM_TE_PORT_LSB,
    ETM_TE_PRATE_LSB,
    ETM_TE_CRATE_LSB,
    ETM_TE_PBURST_LSB,
    ETM_TE_CBURST_LSB,
    ETM_TE_WEIGHT_LSB,
    ETM_TE_SSTATIC_LSB,
    ETM_TE_BC_LSB,
    ETM_TE_BP_LSB,
    ETM_TE_BTS_LSB,
    ETM_TE_BCFRAC_LSB,
    ETM_TE_BPFRAC_LSB,
    ETM_CODE_FRAC_BITS,
    ETM_RATE_BIAS,
    ETM_RECIP_BIAS,
    ETM_RATE_ZERO,
    ETM_RATE_UNLIMITED,
    ETM_RECIP_ZERO,
    ETM_RECIP_NEVER,
    ETM_BURST_FRAC_BITS,
    ETM_BURST_MAX,
    ETM_MAX_LEN_RESET,
    ETM_NUM_PORTS,
    ETM_TBL_WORDS,
    ETM_TBL_QUEUE_DROPS,
    ETM_TBL_SUB_DROPS,
    ETM_TE_PACKETS_LSB,
    ETM_TE_BYTES_LSB,
    ETM_TBL_CMD_CLEAR,
    ETM_REG_ECC_BASE,
    ETM_REG_ECC_COUNT(0) - ETM_REG_ECC_BASE,
    ETM_REG_ECC_ADDR(0) - ETM_REG_ECC_BASE,
    ETM_ECC_TABLES,
    ETM_ECC_DSC_DATA,
    ETM_ECC_DSC_FREE,
    ETM_ECC_DSC_FETCH_LINK,
    ETM_ECC_DSC_REFILL_LINK,
    ETM_ECC_QTB_DEPTH,
    ETM_ECC_QTB_HEAD,
    ETM_ECC_QTB_TAIL,
    ETM_ECC_TOK_Q_STATE,
    ETM_ECC_TOK_Q_CFG,
    ETM_ECC_TOK_S_STATE,
    ETM_ECC_TOK_S_CFG,
    ETM_ECC_TOK_G_STATE,
    ETM_ECC_TOK_G_CFG,
    ETM_ECC_SCH_APPEND,
    ETM_ECC_SCH_APPEND_COPY,
};

unsigned etm_hdr_count(void)
{
    return sizeof header_values / sizeof header_values[0];
}

unsigned etm_hdr_value(unsigned index)
{
    return index < etm_hdr_count() ? header_values[index] : 0xDEADBEEFu;
}

#ifdef __cplusplus
}
#endif
