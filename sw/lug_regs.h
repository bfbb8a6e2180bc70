#ifndef LUG_REGS_H
#define LUG_REGS_H

/* byte offsets in the AXI4-Lite space; every register is 32 bits and masks are in place */

/* identification and status */
#define LUG_ID                      0x0000u
#define LUG_ID_VALUE                0x4C554752u
#define LUG_VERSION                 0x0004u
#define LUG_VERSION_VALUE           0x00010000u
#define LUG_VERSION_MINOR_SHIFT     0
#define LUG_VERSION_MINOR_MASK      0x0000FFFFu
#define LUG_VERSION_MAJOR_SHIFT     16
#define LUG_VERSION_MAJOR_MASK      0xFFFF0000u
#define LUG_SCRATCH                 0x0008u
#define LUG_NOW                     0x000Cu
#define LUG_PLANE_STATUS            0x0010u
#define LUG_PLANE_STATUS_UP_SHIFT   0
#define LUG_PLANE_STATUS_UP_MASK    0x0000000Fu

/* build constants, read only */
#define LUG_CONST_PLANES            0x0020u
#define LUG_CONST_DP_WIDTH          0x0024u
#define LUG_CONST_QPS               0x0028u
#define LUG_CONST_BLOCKS            0x002Cu
#define LUG_CONST_IFT_ENTRIES       0x0030u
#define LUG_CONST_MSG_ENTRIES       0x0034u
#define LUG_CONST_CQS               0x0038u
#define LUG_CONST_PEERS             0x003Cu

/* global enables */
#define LUG_GLB_ENABLE              0x0100u
#define LUG_GLB_ENABLE_RESET(planes) ((((1u << (planes)) - 1u)) << 8)
#define LUG_GLB_ENABLE_TX_SHIFT     0
#define LUG_GLB_ENABLE_TX_MASK      0x00000001u
#define LUG_GLB_ENABLE_RX_SHIFT     1
#define LUG_GLB_ENABLE_RX_MASK      0x00000002u
#define LUG_GLB_ENABLE_PLANE_SHIFT  8
#define LUG_GLB_ENABLE_PLANE_MASK   0x00000F00u

/* DSCP codepoints */
#define LUG_GLB_DSCP                0x0104u
#define LUG_GLB_DSCP_RESET          0x082E0C0Au
#define LUG_GLB_DSCP_DATA_SHIFT     0
#define LUG_GLB_DSCP_DATA_MASK      0x0000003Fu
#define LUG_GLB_DSCP_RTX_SHIFT      8
#define LUG_GLB_DSCP_RTX_MASK       0x00003F00u
#define LUG_GLB_DSCP_CTRL_SHIFT     16
#define LUG_GLB_DSCP_CTRL_MASK      0x003F0000u
#define LUG_GLB_DSCP_TRIM_SHIFT     24
#define LUG_GLB_DSCP_TRIM_MASK      0x3F000000u

/* QPN of QP index 0 */
#define LUG_GLB_QPN_BASE            0x0108u
#define LUG_GLB_QPN_BASE_RESET      0x00000100u
#define LUG_GLB_QPN_BASE_SHIFT      0
#define LUG_GLB_QPN_BASE_MASK       0x00FFFFFFu

/* timer tick length in cycles */
#define LUG_GLB_TICK                0x010Cu
#define LUG_GLB_TICK_RESET          0x000001A9u
#define LUG_GLB_TICK_CYCLES_SHIFT   0
#define LUG_GLB_TICK_CYCLES_MASK    0x0000FFFFu

/* SACK coalescing thresholds */
#define LUG_GLB_SACK                0x0110u
#define LUG_GLB_SACK_RESET          0x00400010u
#define LUG_GLB_SACK_PKTS_SHIFT     0
#define LUG_GLB_SACK_PKTS_MASK      0x000000FFu
#define LUG_GLB_SACK_KB_SHIFT       16
#define LUG_GLB_SACK_KB_MASK        0xFFFF0000u

/* SACK coalescing timeout in cycles */
#define LUG_GLB_SACK_TIMEOUT        0x0114u
#define LUG_GLB_SACK_TIMEOUT_RESET  0x00000BB8u
#define LUG_GLB_SACK_TIMEOUT_SHIFT  0
#define LUG_GLB_SACK_TIMEOUT_MASK   0x0000FFFFu

/* ACK timeout growth */
#define LUG_GLB_ACK_TIMEOUT         0x0118u
#define LUG_GLB_ACK_TIMEOUT_RESET   0x04000004u
#define LUG_GLB_ACK_TIMEOUT_LINEAR_SHIFT 0
#define LUG_GLB_ACK_TIMEOUT_LINEAR_MASK  0x000000FFu
#define LUG_GLB_ACK_TIMEOUT_CAP_SHIFT    16
#define LUG_GLB_ACK_TIMEOUT_CAP_MASK     0xFFFF0000u

/* dynamic MPR */
#define LUG_GLB_MPR                 0x011Cu
#define LUG_GLB_MPR_RESET           0x00400010u
#define LUG_GLB_MPR_RESERVE_SHIFT   0
#define LUG_GLB_MPR_RESERVE_MASK    0x000000FFu
#define LUG_GLB_MPR_IDLE_SHIFT      16
#define LUG_GLB_MPR_IDLE_MASK       0xFFFF0000u

/* egress high mark */
#define LUG_GLB_EGRESS              0x0120u
#define LUG_GLB_EGRESS_RESET        0x00000010u
#define LUG_GLB_EGRESS_HIGH_SHIFT   0
#define LUG_GLB_EGRESS_HIGH_MASK    0x000000FFu

/* IPv6 hop limit */
#define LUG_GLB_HOP_LIMIT           0x0124u
#define LUG_GLB_HOP_LIMIT_RESET     0x00000040u
#define LUG_GLB_HOP_LIMIT_SHIFT     0
#define LUG_GLB_HOP_LIMIT_MASK      0x000000FFu

/* local address of plane p, MAC and GID in 32-bit words, least significant word first */
#define LUG_PLANE_ADDR(p)           (0x0200u + 0x20u * (unsigned)(p))
#define LUG_PLANE_MAC_LO(p)         (LUG_PLANE_ADDR(p) + 0x00u)
#define LUG_PLANE_MAC_HI(p)         (LUG_PLANE_ADDR(p) + 0x04u)
#define LUG_PLANE_MAC_HI_MASK       0x0000FFFFu
#define LUG_PLANE_GID(p, w)         (LUG_PLANE_ADDR(p) + 0x08u + 4u * (unsigned)(w))

/* indirect table access */
#define LUG_TBL_DATA(w)             (0x0400u + 4u * (unsigned)(w))
#define LUG_TBL_DATA_WORDS          16u
#define LUG_TBL_INDEX               0x0440u
#define LUG_TBL_INDEX_MASK          0x000FFFFFu
#define LUG_TBL_CMD                 0x0444u
#define LUG_TBL_CMD_GO_SHIFT        0
#define LUG_TBL_CMD_GO_MASK         0x00000001u
#define LUG_TBL_CMD_WRITE_SHIFT     1
#define LUG_TBL_CMD_WRITE_MASK      0x00000002u
#define LUG_TBL_CMD_UNIT_SHIFT      4
#define LUG_TBL_CMD_UNIT_MASK       0x000000F0u
#define LUG_TBL_CMD_TABLE_SHIFT     8
#define LUG_TBL_CMD_TABLE_MASK      0x0000FF00u
#define LUG_TBL_STATUS              0x0448u
#define LUG_TBL_STATUS_BUSY_SHIFT   0
#define LUG_TBL_STATUS_BUSY_MASK    0x00000001u
#define LUG_TBL_STATUS_ERROR_SHIFT  1
#define LUG_TBL_STATUS_ERROR_MASK   0x00000002u

/* unit numbers for LUG_TBL_CMD */
#define LUG_UNIT_CTRL               0x0u
#define LUG_UNIT_WORK               0x1u
#define LUG_UNIT_SCHED              0x2u
#define LUG_UNIT_FETCH              0x3u
#define LUG_UNIT_FRAMER             0x4u
#define LUG_UNIT_PATH               0x5u
#define LUG_UNIT_TRACKER            0x6u
#define LUG_UNIT_CC                 0x7u
#define LUG_UNIT_RX                 0x8u
#define LUG_UNIT_DELIVER            0x9u
#define LUG_UNIT_FEEDBACK           0xAu
#define LUG_UNIT_ALL                0xFu

/* table identifiers for LUG_TBL_CMD */
#define LUG_TBL_QPC                 0x00u
#define LUG_TBL_STATS               0x01u
#define LUG_TBL_PATH_PROFILE        0x10u
#define LUG_TBL_PATH_STATE          0x11u
#define LUG_TBL_PEER_GID            0x12u
#define LUG_TBL_PEER_MASK           0x13u
#define LUG_TBL_CC_PROFILE          0x20u
#define LUG_TBL_PEER_ADDR           0x30u
#define LUG_TBL_CQ_CTX              0x40u
#define LUG_TBL_SQ_CTX              0x41u

/* starting PSNs in the QP context row, words of LUG_TBL_DATA */
#define LUG_QPC_TX_START_PSN_WORD   13u
#define LUG_QPC_RX_START_PSN_WORD   14u
#define LUG_QPC_START_PSN_MASK      0x00FFFFFFu

/* QP context timer defaults, in ticks of the reset tick (1 us); word 11.
   The _2P values are those of a build whose LUG_CONST_PLANES reads 2. */
#define LUG_QPC_TIMEOUT_WORD        11u
#define LUG_QPC_PKT_TIMEOUT_DEFAULT 28u
#define LUG_QPC_ACK_TIMEOUT_DEFAULT 16u
#define LUG_QPC_PKT_TIMEOUT_DEFAULT_2P 48u
#define LUG_QPC_ACK_TIMEOUT_DEFAULT_2P 28u
#define LUG_QPC_PKT_TIMEOUT_SHIFT   0
#define LUG_QPC_ACK_TIMEOUT_SHIFT   16

/* control interface statistics, row 0 of LUG_TBL_STATS on LUG_UNIT_CTRL */
#define LUG_CTRL_STAT_WRITE_ERRORS  0u
#define LUG_CTRL_STAT_READ_ERRORS   1u
#define LUG_CTRL_STAT_ERR_DROPPED   2u
#define LUG_CTRL_STAT_EVT_DROPPED   3u

/* tracker drop counters, row LUG_TRK_DROP_ROW of LUG_TBL_STATS on LUG_UNIT_TRACKER */
#define LUG_TRK_UNIT_ROW            0x80000u
#define LUG_TRK_DROP_ROW            0x80001u
#define LUG_TRK_DROP_SACK_CLOSED    0u
#define LUG_TRK_DROP_SACK_BEYOND    1u
#define LUG_TRK_DROP_NACK_LOOKUP    2u
#define LUG_TRK_DROP_NACK_APPLY     3u
#define LUG_TRK_DROP_HDR_OTHER      4u
#define LUG_TRK_DROP_RTX_DONE       5u
#define LUG_TRK_HDR_WAIT_CYCLES     6u
#define LUG_TRK_DROP_RELEASE        7u

/* QP state commands and readback */
#define LUG_QP_CMD                  0x0500u
#define LUG_QP_CMD_QP_SHIFT         0
#define LUG_QP_CMD_QP_MASK          0x0000FFFFu
#define LUG_QP_CMD_OP_SHIFT         16
#define LUG_QP_CMD_OP_MASK          0x00030000u
#define LUG_QP_STATE_INDEX          0x0504u
#define LUG_QP_STATE_INDEX_MASK     0x0000FFFFu
#define LUG_QP_STATE                0x0508u
#define LUG_QP_STATE_MASK           0x00000003u

/* QP states, also the operation field of LUG_QP_CMD */
#define LUG_QP_RESET                0x0u
#define LUG_QP_READY                0x1u
#define LUG_QP_ERROR                0x2u

/* controller event queue */
#define LUG_EVT_DATA                0x0600u
#define LUG_EVT_DATA_INDEX_SHIFT    0
#define LUG_EVT_DATA_INDEX_MASK     0x0000FFFFu
#define LUG_EVT_DATA_INFO_SHIFT     16
#define LUG_EVT_DATA_INFO_MASK      0x0FFF0000u
#define LUG_EVT_DATA_CODE_SHIFT     28
#define LUG_EVT_DATA_CODE_MASK      0xF0000000u
#define LUG_EVT_COUNT               0x0604u
#define LUG_EVT_COUNT_MASK          0x0000007Fu
#define LUG_EVT_STATUS              0x0608u
#define LUG_EVT_STATUS_OVERFLOW_SHIFT 0
#define LUG_EVT_STATUS_OVERFLOW_MASK  0x00000001u
#define LUG_EVT_IRQ_ENABLE          0x060Cu
#define LUG_EVT_IRQ_ENABLE_MASK     0x00000001u
#define LUG_EVT_DEPTH               64u

/* event codes in LUG_EVT_DATA; code 0 means the queue was empty */
#define LUG_EVT_NONE                0x0u
#define LUG_EVT_QP_ERROR            0x1u
#define LUG_EVT_QP_FLUSHED          0x2u
#define LUG_EVT_CQ_ERROR            0x3u
#define LUG_EVT_PLANE_DOWN          0x4u
#define LUG_EVT_PLANE_UP            0x5u
#define LUG_EVT_PORT_STATUS         0x6u
#define LUG_EVT_PATH_BAD            0x7u
#define LUG_EVT_PATH_GOOD           0x8u
#define LUG_EVT_PEER_MISS           0x9u

/* error codes in bits 4:0 of the info field of LUG_EVT_QP_ERROR */
#define LUG_ERR_NONE                0x0u
#define LUG_ERR_RETRY_EXCEEDED      0x1u
#define LUG_ERR_RNR_EXCEEDED        0x2u
#define LUG_ERR_REMOTE_ACCESS       0x3u
#define LUG_ERR_REMOTE_OP           0x4u
#define LUG_ERR_MALFORMED_WQE       0x5u
#define LUG_ERR_WQE_READ            0x6u
#define LUG_ERR_PAYLOAD_READ        0x7u
#define LUG_ERR_PLACEMENT           0x8u
#define LUG_ERR_CQ_OVERFLOW         0x9u

/* doorbells, full-word writes only */
#define LUG_SQ_DB                   0x0700u
#define LUG_SQ_DB_PRODUCER_SHIFT    0
#define LUG_SQ_DB_PRODUCER_MASK     0x0000FFFFu
#define LUG_SQ_DB_QP_SHIFT          16
#define LUG_SQ_DB_QP_MASK           0xFFFF0000u
#define LUG_CQ_DB                   0x0704u
#define LUG_CQ_DB_CONSUMER_SHIFT    0
#define LUG_CQ_DB_CONSUMER_MASK     0x0000FFFFu
#define LUG_CQ_DB_CQ_SHIFT          16
#define LUG_CQ_DB_CQ_MASK           0xFFFF0000u

/* AXI4-Lite responses */
#define LUG_RESP_OKAY               0x0u
#define LUG_RESP_SLVERR             0x2u
#define LUG_RESP_DECERR             0x3u

#endif
