#ifndef DCB_REGS_H
#define DCB_REGS_H

/* byte offsets from the block base */
#define DCB_CTRL                    0x000u
#define DCB_TIMEOUT                 0x004u
#define DCB_POOL_LOCAL              0x008u
#define DCB_POOL_FAR_CLASS          0x00Cu
#define DCB_POOL_FAR_SHARED         0x010u
#define DCB_STATUS                  0x020u
#define DCB_OCC_TRACKER             0x024u
#define DCB_OCC_TABLE               0x028u
#define DCB_PARAM_TRACKER           0x02Cu
#define DCB_PARAM_FILTER            0x030u
#define DCB_ERR_LOG_STATUS          0x040u
#define DCB_ERR_LOG_HEAD0           0x044u
#define DCB_ERR_LOG_HEAD1           0x048u
#define DCB_IRQ_STATUS              0x050u
#define DCB_IRQ_MASK                0x054u
#define DCB_ERR_COUNT(c)            (0x080u + 4u * (unsigned)(c))
#define DCB_TX_COUNT(k)             (0x100u + 4u * (unsigned)(k))
#define DCB_RX_COUNT(k)             (0x110u + 4u * (unsigned)(k))

/* array bounds */
#define DCB_ERR_COUNT_FIRST         1u
#define DCB_ERR_COUNT_LAST          16u
#define DCB_NUM_CLASSES             4u
#define DCB_ERR_LOG_DEPTH           32u

/* field access */
#define DCB_FIELD_GET(field, value) (((value) & field##_MASK) >> field##_SHIFT)
#define DCB_FIELD_PREP(field, value) (((unsigned)(value) << field##_SHIFT) & field##_MASK)

/* CTRL, RW */
#define DCB_CTRL_LINK_EN_SHIFT      0u
#define DCB_CTRL_LINK_EN_MASK       0x00000001u
#define DCB_CTRL_QUIESCE_SHIFT      1u
#define DCB_CTRL_QUIESCE_MASK       0x00000002u
#define DCB_CTRL_RESET              0x00000000u

/* TIMEOUT, RW, in use from the next link up */
#define DCB_TIMEOUT_TICK_PERIOD_SHIFT 0u
#define DCB_TIMEOUT_TICK_PERIOD_MASK  0x0000FFFFu
#define DCB_TIMEOUT_TICK_COUNT_SHIFT  16u
#define DCB_TIMEOUT_TICK_COUNT_MASK   0x00FF0000u
#define DCB_TIMEOUT_RESET             0x00100400u

/* POOL_LOCAL and POOL_FAR_CLASS, RW, in use from the next link up */
#define DCB_POOL_CLASS_REQ_SHIFT    0u
#define DCB_POOL_CLASS_REQ_MASK     0x000000FFu
#define DCB_POOL_CLASS_SNP_SHIFT    8u
#define DCB_POOL_CLASS_SNP_MASK     0x0000FF00u
#define DCB_POOL_CLASS_RSP_SHIFT    16u
#define DCB_POOL_CLASS_RSP_MASK     0x00FF0000u
#define DCB_POOL_LOCAL_RESET        0x00080808u
#define DCB_POOL_FAR_CLASS_RESET    0x00080808u

/* POOL_FAR_SHARED, RW, in use from the next link up */
#define DCB_POOL_FAR_SHARED_SHARED_SHIFT 0u
#define DCB_POOL_FAR_SHARED_SHARED_MASK  0x000000FFu
#define DCB_POOL_FAR_SHARED_DAT_SHIFT    8u
#define DCB_POOL_FAR_SHARED_DAT_MASK     0x0000FF00u
#define DCB_POOL_FAR_SHARED_RESET        0x00008068u

/* STATUS, RO */
#define DCB_STATUS_LINK_UP_SHIFT    0u
#define DCB_STATUS_LINK_UP_MASK     0x00000001u
#define DCB_STATUS_DRAINING_SHIFT   1u
#define DCB_STATUS_DRAINING_MASK    0x00000002u
#define DCB_STATUS_QUIESCED_SHIFT   2u
#define DCB_STATUS_QUIESCED_MASK    0x00000004u
#define DCB_STATUS_FLUSH_SHIFT      3u
#define DCB_STATUS_FLUSH_MASK       0x00000008u
#define DCB_STATUS_RESET            0x00000004u

/* OCC_TRACKER, RO */
#define DCB_OCC_TRACKER_OUTBOUND_SHIFT 0u
#define DCB_OCC_TRACKER_OUTBOUND_MASK  0x000001FFu
#define DCB_OCC_TRACKER_INBOUND_SHIFT  16u
#define DCB_OCC_TRACKER_INBOUND_MASK   0x01FF0000u
#define DCB_OCC_TRACKER_RESET          0x00000000u

/* OCC_TABLE, RO */
#define DCB_OCC_TABLE_COMPACK_SHIFT 0u
#define DCB_OCC_TABLE_COMPACK_MASK  0x0000003Fu
#define DCB_OCC_TABLE_SNOOP_SHIFT   16u
#define DCB_OCC_TABLE_SNOOP_MASK    0x003F0000u
#define DCB_OCC_TABLE_RESET         0x00000000u

/* PARAM_TRACKER and PARAM_FILTER, RO, build parameters */
#define DCB_PARAM_TRACKER_TRACKER_DEPTH_SHIFT 0u
#define DCB_PARAM_TRACKER_TRACKER_DEPTH_MASK  0x000001FFu
#define DCB_PARAM_TRACKER_PA_WIDTH_SHIFT      16u
#define DCB_PARAM_TRACKER_PA_WIDTH_MASK       0x003F0000u
#define DCB_PARAM_FILTER_FILTER_SETS_SHIFT    0u
#define DCB_PARAM_FILTER_FILTER_SETS_MASK     0x00001FFFu

/* ERR_LOG_STATUS, COUNT RO, OVERFLOW WC */
#define DCB_ERR_LOG_STATUS_COUNT_SHIFT    0u
#define DCB_ERR_LOG_STATUS_COUNT_MASK     0x0000003Fu
#define DCB_ERR_LOG_STATUS_OVERFLOW_SHIFT 16u
#define DCB_ERR_LOG_STATUS_OVERFLOW_MASK  0xFFFF0000u
#define DCB_ERR_LOG_STATUS_RESET          0x00000000u

/* ERR_LOG_HEAD0, RO */
#define DCB_ERR_LOG_HEAD0_CAUSE_SHIFT  0u
#define DCB_ERR_LOG_HEAD0_CAUSE_MASK   0x0000001Fu
#define DCB_ERR_LOG_HEAD0_CLASS_SHIFT  8u
#define DCB_ERR_LOG_HEAD0_CLASS_MASK   0x00000300u
#define DCB_ERR_LOG_HEAD0_OPCODE_SHIFT 16u
#define DCB_ERR_LOG_HEAD0_OPCODE_MASK  0x001F0000u
#define DCB_ERR_LOG_HEAD0_VALID_SHIFT  31u
#define DCB_ERR_LOG_HEAD0_VALID_MASK   0x80000000u
#define DCB_ERR_LOG_HEAD0_RESET        0x00000000u

/* ERR_LOG_HEAD1, RP: a read returns the head record and removes it */
#define DCB_ERR_LOG_HEAD1_TAG_SHIFT  0u
#define DCB_ERR_LOG_HEAD1_TAG_MASK   0x000000FFu
#define DCB_ERR_LOG_HEAD1_GEN_SHIFT  8u
#define DCB_ERR_LOG_HEAD1_GEN_MASK   0x00000700u
#define DCB_ERR_LOG_HEAD1_FLIT_SHIFT 16u
#define DCB_ERR_LOG_HEAD1_FLIT_MASK  0xFFFF0000u
#define DCB_ERR_LOG_HEAD1_RESET      0x00000000u

/* IRQ_STATUS W1C and IRQ_MASK RW share the bit layout */
#define DCB_IRQ_ERROR_SHIFT         0u
#define DCB_IRQ_ERROR_MASK          0x00000001u
#define DCB_IRQ_OVERFLOW_SHIFT      1u
#define DCB_IRQ_OVERFLOW_MASK       0x00000002u
#define DCB_IRQ_LINK_DOWN_SHIFT     2u
#define DCB_IRQ_LINK_DOWN_MASK      0x00000004u
#define DCB_IRQ_QUIESCED_SHIFT      3u
#define DCB_IRQ_QUIESCED_MASK       0x00000008u
#define DCB_IRQ_LINK_UP_SHIFT       4u
#define DCB_IRQ_LINK_UP_MASK        0x00000010u
#define DCB_IRQ_STATUS_RESET        0x00000000u
#define DCB_IRQ_MASK_RESET          0x0000001Fu

/* counters, WC */
#define DCB_ERR_COUNT_COUNT_SHIFT   0u
#define DCB_ERR_COUNT_COUNT_MASK    0x0000FFFFu
#define DCB_ERR_COUNT_RESET         0x00000000u
#define DCB_MSG_COUNT_COUNT_SHIFT   0u
#define DCB_MSG_COUNT_COUNT_MASK    0xFFFFFFFFu
#define DCB_MSG_COUNT_RESET         0x00000000u

/* error causes */
#define DCB_CAUSE_BAD_HEADER            1u
#define DCB_CAUSE_BAD_CONTROL_WORD      2u
#define DCB_CAUSE_UNKNOWN_OPCODE        3u
#define DCB_CAUSE_ORPHAN_RESPONSE       4u
#define DCB_CAUSE_DUPLICATE_RESPONSE    5u
#define DCB_CAUSE_LATE_RESPONSE         6u
#define DCB_CAUSE_WRONG_BEAT_COUNT      7u
#define DCB_CAUSE_ILLEGAL_SNOOP_RESULT  8u
#define DCB_CAUSE_EXCESS_CREDIT         9u
#define DCB_CAUSE_POOL_OVERRUN          10u
#define DCB_CAUSE_FLAGGED_FLIT          11u
#define DCB_CAUSE_DUPLICATE_FAR_TAG     12u
#define DCB_CAUSE_TIMEOUT               13u
#define DCB_CAUSE_GENERATIONS_EXHAUSTED 14u
#define DCB_CAUSE_LINK_DOWN             15u
#define DCB_CAUSE_CREDIT_TIMEOUT        16u

/* message classes, also the k of TX_COUNT and RX_COUNT */
#define DCB_CLASS_REQ               0u
#define DCB_CLASS_SNP               1u
#define DCB_CLASS_RSP               2u
#define DCB_CLASS_DAT               3u

#endif
