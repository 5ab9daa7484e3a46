/* ==========================================================================
 * ofg_regs.h
 * offing-gbdt registers, descriptors and status codes
 * ========================================================================== */

#ifndef OFG_REGS_H
#define OFG_REGS_H

/* Register byte addresses */
#define OFG_CSR_ADDR_W           16U
#define OFG_REG_ID               0x0000U
#define OFG_REG_VERSION          0x0004U
#define OFG_REG_IRQ_STATUS       0x0010U
#define OFG_REG_IRQ_MASK         0x0014U
#define OFG_REG_ENGINE           0x0020U
#define OFG_REG_BANKS            0x0024U
#define OFG_REG_CYCLE_LO         0x0028U
#define OFG_REG_CYCLE_HI         0x002CU
#define OFG_REG_CANARY_INDEX     0x0030U
#define OFG_REG_CANARY_EXPECTED  0x0034U
#define OFG_REG_CANARY_SCORE     0x0038U
#define OFG_REG_CANARY_CHECKED   0x003CU
#define OFG_REG_DESC0            0x0100U
#define OFG_REG_DOORBELL         0x0120U
#define OFG_REG_CREDIT           0x0124U
#define OFG_REG_STATUS           0x0128U
#define OFG_REG_STATUS_CNT       0x012CU
#define OFG_REG_FEED             0x0200U
#define OFG_REG_UDP_PORT         0x0204U
#define OFG_REG_VLAN             0x0208U
#define OFG_REG_GROUP_EN         0x0210U
#define OFG_REG_GROUP0           0x0220U
#define OFG_REG_LOG_CTRL         0x0300U
#define OFG_REG_LOG_STATUS       0x0304U
#define OFG_REG_LOG_BASE_LO      0x0308U
#define OFG_REG_LOG_BASE_HI      0x030CU
#define OFG_REG_LOG_SIZE         0x0310U
#define OFG_REG_LOG_WR_INDEX     0x0314U
#define OFG_REG_LOG_RD_INDEX     0x0318U
#define OFG_REG_STATS            0x0400U
#define OFG_ID_VALUE             0x4F464731U
#define OFG_VERSION_VALUE        0x00020100U
#define OFG_DESC_WORDS           8U
#define OFG_DESC_W               256U
#define OFG_GROUP_ADDRS          8U
#define OFG_CMD_CREDITS          16U
#define OFG_STATS                64U

/* reset values */
#define OFG_FEED_RESET           0x00040010U
#define OFG_VLAN_RESET           0x00000003U
#define OFG_TYPE_OFF_MAX         15U

/* register fields */
#define OFG_ENGINE_HALTED_BIT    0U
#define OFG_ENGINE_VALID_BIT     1U
#define OFG_ENGINE_BANK_BIT      2U
#define OFG_ENGINE_ARMED_BIT     3U
#define OFG_ENGINE_EPOCH_LSB     16U
#define OFG_BANKS_BANK_SHIFT     8U
#define OFG_BANKS_CLEAN_BIT      0U
#define OFG_BANKS_CANARY_OK_BIT  1U
#define OFG_BANKS_ACTIVE_BIT     2U
#define OFG_BANKS_DRAINING_BIT   3U
#define OFG_BANKS_LOADING_BIT    4U
#define OFG_BANKS_PREVIOUS_BIT   5U
#define OFG_BANKS_CANARY_RUN_BIT 6U
#define OFG_CANARY_MISMATCH_BIT  31U
#define OFG_CREDIT_COUNT_MASK    0x1FU
#define OFG_CREDIT_REFUSED_BIT   8U
#define OFG_FEED_HDR_LEN_LSB     0U
#define OFG_FEED_SEQ_OFF_LSB     8U
#define OFG_FEED_SEQ_WIDTH_LSB   16U
#define OFG_FEED_TYPE_OFF_LSB    24U
#define OFG_VLAN_UNTAGGED_BIT    0U
#define OFG_VLAN_TAGGED_BIT      1U
#define OFG_VLAN_MATCH_BIT       2U
#define OFG_VLAN_VID_LSB         16U

/* interrupt causes */
#define OFG_IRQ_CAUSES           7U
#define OFG_IRQ_STATUS           0U
#define OFG_IRQ_REFUSED          1U
#define OFG_IRQ_LOAD             2U
#define OFG_IRQ_COMMIT           3U
#define OFG_IRQ_CANARY           4U
#define OFG_IRQ_LOG_FULL         5U
#define OFG_IRQ_LOG_ERROR        6U

/* log control and status bits */
#define OFG_LOG_CTRL_ENABLE      0U
#define OFG_LOG_ST_BUSY          0U
#define OFG_LOG_ST_FULL          1U
#define OFG_LOG_ST_ERROR         2U

/* Command descriptor, word 0 */
#define OFG_CMD_OP_LSB           0U
#define OFG_CMD_TAG_LSB          8U
#define OFG_CMD_BANK_BIT         16U
#define OFG_CMD_FORCE_BIT        17U
#define OFG_CMD_NEXT_BIT         18U
#define OFG_CMD_ENABLE_BIT       19U
#define OFG_CMD_RESET_BIT        20U
#define OFG_OP_MDL_LOAD          1U
#define OFG_OP_MDL_CANARY        2U
#define OFG_OP_MDL_COMMIT        3U
#define OFG_OP_MDL_ROLLBACK      4U
#define OFG_OP_INST_MAP          5U
#define OFG_OP_INST_UNMAP        6U
#define OFG_OP_REG_SET           7U
#define OFG_OP_ENG_HALT          8U
#define OFG_OP_ENG_RESUME        9U

/* Command descriptor, words 1 and 2 */
#define OFG_DESC2_SLOT_LSB       0U
#define OFG_DESC2_GROUP_LSB      16U
#define OFG_DESC2_SIGMA_LSB      0U
#define OFG_DESC2_NUM_LSB        8U
#define OFG_DESC2_DEN_LSB        16U
#define OFG_REGULATOR_GLOBAL     64U

/* Status word */
#define OFG_STS_VALID_BIT        31U
#define OFG_STS_OP_LSB           24U
#define OFG_STS_TAG_LSB          16U
#define OFG_STS_CODE_LSB         8U
#define OFG_STS_DETAIL_LSB       0U
#define OFG_ST_OK                0x00U
#define OFG_ST_BUSY              0x01U
#define OFG_ST_BAD_OPCODE        0x02U
#define OFG_ST_BAD_ARG           0x03U
#define OFG_ST_UNSUPPORTED       0x04U
#define OFG_ST_LOAD_FIRST        0x10U
#define OFG_ST_LOAD_LAST         0x1FU
#define OFG_ST_NOT_CLEAN         0x20U
#define OFG_ST_NO_CANARY         0x21U
#define OFG_ST_SUPERSEDED        0x22U
#define OFG_ST_ACTIVE            0x23U
#define OFG_ST_MISMATCH          0x24U
#define OFG_ST_STOPPED           0x25U
#define OFG_ST_NO_PREVIOUS       0x30U
#define OFG_ST_MAP_FULL          0x40U
#define OFG_ST_NOT_MAPPED        0x41U
#define OFG_ST_REG_ARG           0x50U

/* Statistics counter numbers, STATSn at OFG_REG_STATS + 4n */
#define OFG_STAT_FRAME           0U
#define OFG_STAT_BAD_FCS         1U
#define OFG_STAT_ERROR_CHAR      2U
#define OFG_STAT_LENGTH          3U
#define OFG_STAT_HEADER          4U
#define OFG_STAT_FILTERED        5U
#define OFG_STAT_ADMIT_DROP      6U
#define OFG_STAT_ADMITTED        7U
#define OFG_STAT_MSG_STARTED     8U
#define OFG_STAT_MSG_UNKNOWN     9U
#define OFG_STAT_MSG_ABORT       10U
#define OFG_STAT_MSG_NO_MODEL    11U
#define OFG_STAT_ZERO_PREFIX     12U
#define OFG_STAT_FRAMED          13U
#define OFG_STAT_TPL_HELD        14U
#define OFG_STAT_PAYLOAD_STALL   15U
#define OFG_STAT_TRIGGER         16U
#define OFG_STAT_SUP_HALTED      17U
#define OFG_STAT_SUP_DISABLED    18U
#define OFG_STAT_SUP_GROUP       19U
#define OFG_STAT_SUP_GLOBAL      20U
#define OFG_STAT_SUP_BUSY        21U
#define OFG_STAT_SUP_TABLE       22U
#define OFG_STAT_CANCEL          23U
#define OFG_STAT_RETIRED         24U
#define OFG_STAT_RET_ABORT       25U
#define OFG_STAT_RET_UNKNOWN     26U
#define OFG_STAT_RET_NO_MODEL    27U
#define OFG_STAT_RET_UNMAPPED    28U
#define OFG_STAT_BUY             29U
#define OFG_STAT_SELL            30U
#define OFG_STAT_NONE            31U
#define OFG_STAT_EARLY           32U
#define OFG_STAT_CONFIRM         33U
#define OFG_STAT_LOG_WRITTEN     34U
#define OFG_STAT_LOG_RING_FULL   35U
#define OFG_STAT_LOG_FIFO_FULL   36U
#define OFG_STAT_LOG_ERROR       37U
#define OFG_STAT_CMD_OK          38U
#define OFG_STAT_CMD_LOAD_FAIL   39U
#define OFG_STAT_CMD_FAIL        40U
#define OFG_STAT_REFUSED         41U
#define OFG_STAT_EPOCH           42U
#define OFG_STAT_FRAME_GOOD      43U
#define OFG_STAT_FRAME_CUT       44U
#define OFG_STAT_USED            45U

/* Decision log ring and record, bit positions in the 128-bit record */
#define OFG_LOG_INDEX_W          24U
#define OFG_LOG_REC_W            128U
#define OFG_LOG_REC_BYTES        16U
#define OFG_LOG_SEQ_LSB          96U
#define OFG_LOG_CYCLE_LSB        64U
#define OFG_LOG_SCORE_LSB        40U
#define OFG_LOG_EPOCH_LSB        24U
#define OFG_LOG_SLOT_LSB         12U
#define OFG_LOG_DEC_LSB          10U
#define OFG_LOG_FLAGS_LSB        4U
#define OFG_LOG_GAP_BIT          3U
#define OFG_LOG_PHASE_BIT        0U

#endif /* OFG_REGS_H */
