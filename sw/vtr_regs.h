#ifndef VTR_REGS_H
#define VTR_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */

#define VTR_ID                      0x0000u
#define VTR_VERSION                 0x0004u
#define VTR_PARAMS                  0x0008u
#define VTR_CONTROL                 0x0010u
#define VTR_STATUS                  0x0014u
#define VTR_MAC_LO                  0x0020u
#define VTR_MAC_HI                  0x0024u
#define VTR_IP4                     0x0028u
#define VTR_IP6_0                   0x0030u
#define VTR_IP6_1                   0x0034u
#define VTR_IP6_2                   0x0038u
#define VTR_IP6_3                   0x003Cu
#define VTR_UDP_PORT                0x0040u
#define VTR_DESC_CREDIT             0x0044u
#define VTR_ACK_COALESCE            0x0048u
#define VTR_CC_DECREASE             0x004Cu
#define VTR_CC_INTERVAL             0x0050u
#define VTR_CC_INCREASE             0x0054u
#define VTR_CC_SWEEP                0x0058u
#define VTR_RNR_DELAY               0x005Cu
#define VTR_RETRY_LIMIT             0x0060u
#define VTR_EVENT_VECTOR            0x0064u
#define VTR_EVENT_STATUS            0x0068u
#define VTR_EVENT_DATA              0x006Cu
#define VTR_STATS_CONTROL           0x0070u

/* Reset values */
#define VTR_ID_VALUE                0x5654524Eu
#define VTR_VERSION_VALUE           0x00010000u
#define VTR_UDP_PORT_RESET          0x000012B8u
#define VTR_DESC_CREDIT_RESET       0x00080010u
#define VTR_ACK_COALESCE_RESET      8u
#define VTR_CC_DECREASE_RESET       0x0000C000u
#define VTR_CC_INTERVAL_RESET       50u
#define VTR_CC_INCREASE_RESET       0x0000F5C3u
#define VTR_CC_SWEEP_RESET          64u
#define VTR_RNR_DELAY_RESET         64u
#define VTR_RETRY_LIMIT_RESET       7u

/* PARAMS */
#define VTR_PARAMS_CONN_COUNT_SHIFT 0
#define VTR_PARAMS_CONN_COUNT_MASK  0x00001FFFu
#define VTR_PARAMS_GAP_RANGES_SHIFT 16
#define VTR_PARAMS_GAP_RANGES_MASK  0x000F0000u
#define VTR_PARAMS_READ_TAGS_SHIFT  24
#define VTR_PARAMS_READ_TAGS_MASK   0xFF000000u

/* CONTROL and STATUS */
#define VTR_CONTROL_ENABLE          0x00000001u
#define VTR_STATUS_INIT_DONE        0x00000001u
#define VTR_STATUS_CMD_BUSY         0x00000002u
#define VTR_STATUS_EVENT_PENDING    0x00000004u

/* DESC_CREDIT */
#define VTR_DESC_CREDIT_SEND_SHIFT  0
#define VTR_DESC_CREDIT_SEND_MASK   0x0000007Fu
#define VTR_DESC_CREDIT_RECV_SHIFT  16
#define VTR_DESC_CREDIT_RECV_MASK   0x007F0000u

/* Single-field registers */
#define VTR_MAC_HI_MASK             0x0000FFFFu
#define VTR_UDP_PORT_MASK           0x0000FFFFu
#define VTR_ACK_COALESCE_MASK       0x0000007Fu
#define VTR_CC_DECREASE_MASK        0x0000FFFFu
#define VTR_CC_INTERVAL_MASK        0x0000FFFFu
#define VTR_CC_SWEEP_MASK           0x0000FFFFu
#define VTR_RNR_DELAY_MASK          0x000FFFFFu
#define VTR_RETRY_LIMIT_MASK        0x0000000Fu

/* Asynchronous events */
#define VTR_EVENT_VECTOR_SHIFT      0
#define VTR_EVENT_VECTOR_MASK       0x0000003Fu
#define VTR_EVENT_VECTOR_ENABLE     0x80000000u
#define VTR_EVENT_STATUS_COUNT_MASK 0x0000007Fu
#define VTR_EVENT_STATUS_OVERFLOW   0x80000000u
#define VTR_EVENT_DATA_VALID        0x80000000u
#define VTR_EVENT_DATA_TYPE_SHIFT   28
#define VTR_EVENT_DATA_TYPE_MASK    0x70000000u
#define VTR_EVENT_DATA_CAUSE_SHIFT  20
#define VTR_EVENT_DATA_CAUSE_MASK   0x0FF00000u
#define VTR_EVENT_DATA_INDEX_SHIFT  0
#define VTR_EVENT_DATA_INDEX_MASK   0x00000FFFu
#define VTR_EVENT_FIFO_DEPTH        64u
#define VTR_EVENT_CONN_ERROR        1u
#define VTR_EVENT_CQ_ERROR          2u
#define VTR_EVENT_CQ_CAUSE_OVERFLOW 0u

#define VTR_STATS_CONTROL_CLEAR     0x00000001u

/* COMMAND MAILBOX */

#define VTR_CMD_ARG(n)              (0x0100u + 4u * (n))
#define VTR_CMD_ARG_COUNT           24u
#define VTR_CMD_RES(n)              (0x0180u + 4u * (n))
#define VTR_CMD_RES_COUNT           8u
#define VTR_CMD_OPCODE              0x01C0u
#define VTR_CMD_STATUS              0x01C4u

#define VTR_CMD_STATUS_BUSY         0x80000000u
#define VTR_CMD_STATUS_OPCODE_SHIFT 8
#define VTR_CMD_STATUS_OPCODE_MASK  0x0000FF00u
#define VTR_CMD_STATUS_ERROR_SHIFT  0
#define VTR_CMD_STATUS_ERROR_MASK   0x000000FFu

/* Command opcodes */
#define VTR_CMD_CONN_CREATE         0x01u
#define VTR_CMD_CONN_MODIFY         0x02u
#define VTR_CMD_CONN_DESTROY        0x03u
#define VTR_CMD_CONN_QUERY          0x04u
#define VTR_CMD_REGION_REGISTER     0x10u
#define VTR_CMD_REGION_DEREGISTER   0x11u
#define VTR_CMD_CQ_CREATE           0x20u
#define VTR_CMD_CQ_DESTROY          0x21u
#define VTR_CMD_VECTOR_SET          0x30u

/* Command errors */
#define VTR_ERR_OK                  0x00u
#define VTR_ERR_BAD_ARGUMENT        0x01u
#define VTR_ERR_IN_USE              0x02u
#define VTR_ERR_NOT_FOUND           0x03u
#define VTR_ERR_HASH_FULL           0x04u
#define VTR_ERR_INITIALIZING        0x05u
#define VTR_ERR_REGION_BUSY         0x06u

/* Connection create and modify arguments */
#define VTR_ARG_CONN_INDEX_MASK     0x00000FFFu   /* ARG0 */
#define VTR_ARG_CONN_MTU_SHIFT      12
#define VTR_ARG_CONN_MTU_MASK       0x00003000u
#define VTR_ARG_CONN_RTX_WAIT       0x00004000u
#define VTR_ARG_CONN_IPV6           0x00008000u
#define VTR_ARG_CONN_SQ_LOG_SHIFT   16
#define VTR_ARG_CONN_SQ_LOG_MASK    0x000F0000u
#define VTR_ARG_CONN_RQ_LOG_SHIFT   20
#define VTR_ARG_CONN_RQ_LOG_MASK    0x00F00000u
#define VTR_ARG_CONN_NUMBER_MASK    0x00FFFFFFu   /* ARG1 local, ARG2 remote */
#define VTR_ARG_MAC_HI_MASK         0x0000FFFFu   /* ARG4 */
#define VTR_ARG_UDP_SPORT_SHIFT     16
#define VTR_ARG_UDP_SPORT_MASK      0xFFFF0000u
#define VTR_ARG_PD_MASK             0x0000FFFFu   /* ARG9 */
#define VTR_ARG_SEND_CQ_SHIFT       0             /* ARG10 */
#define VTR_ARG_SEND_CQ_MASK        0x000003FFu
#define VTR_ARG_RECV_CQ_SHIFT       16
#define VTR_ARG_RECV_CQ_MASK        0x03FF0000u
#define VTR_ARG_PSN_MASK            0x00FFFFFFu   /* ARG15, ARG16 */
#define VTR_ARG_RTO_MASK            0x000FFFFFu   /* ARG17 */

#define VTR_ARG_CONN_LOCAL_NUMBER   1u
#define VTR_ARG_CONN_REMOTE_NUMBER  2u
#define VTR_ARG_CONN_MAC_LO         3u
#define VTR_ARG_CONN_MAC_HI_SPORT   4u
#define VTR_ARG_CONN_IP(n)          (5u + (n))
#define VTR_ARG_CONN_PD             9u
#define VTR_ARG_CONN_CQS            10u
#define VTR_ARG_CONN_SQ_BASE_LO     11u
#define VTR_ARG_CONN_SQ_BASE_HI     12u
#define VTR_ARG_CONN_RQ_BASE_LO     13u
#define VTR_ARG_CONN_RQ_BASE_HI     14u
#define VTR_ARG_CONN_SEND_PSN       15u
#define VTR_ARG_CONN_RECV_PSN       16u
#define VTR_ARG_CONN_RTO            17u
#define VTR_ARG_CONN_PEAK           18u
#define VTR_ARG_CONN_AVERAGE        19u
#define VTR_ARG_CONN_BURST          20u
#define VTR_ARG_CONN_MODIFY_MASK    21u

#define VTR_MODIFY_RATES            0x00000001u
#define VTR_MODIFY_RTX_MODE         0x00000002u
#define VTR_MODIFY_RTO              0x00000004u
#define VTR_MODIFY_ERROR            0x00000008u

#define VTR_MTU_1K                  0u
#define VTR_MTU_2K                  1u
#define VTR_MTU_4K                  2u

#define VTR_RATE_MIN                0x0000F5C3u   /* 10 Mb/s */
#define VTR_RATE_MAX                0x25800000u   /* 100 Gb/s */
#define VTR_RTO_MIN_TICKS           8u
#define VTR_RTO_MAX_TICKS           1001001u
#define VTR_TICK_CYCLES             333u

/* Connection query results */
#define VTR_RES_STATE_MASK          0x00000003u   /* RES0 */
#define VTR_RES_GEN_SHIFT           8
#define VTR_RES_GEN_MASK            0x0000FF00u
#define VTR_RES_CAUSE_SHIFT         16
#define VTR_RES_CAUSE_MASK          0x00FF0000u
#define VTR_RES_PSN_MASK            0x00FFFFFFu   /* RES1 to RES4 */
#define VTR_RES_RETRY_MASK          0x0000000Fu   /* RES5 */
#define VTR_RES_RTO_MASK            0x000FFFFFu   /* RES6 */
#define VTR_RES_SQ_CI_MASK          0x0000FFFFu   /* RES7 */
#define VTR_RES_RQ_CI_SHIFT         16
#define VTR_RES_RQ_CI_MASK          0xFFFF0000u

#define VTR_CONN_STATE_FREE         0u
#define VTR_CONN_STATE_READY        1u
#define VTR_CONN_STATE_ERROR        2u
#define VTR_CONN_STATE_DRAIN        3u

/* Region register arguments */
#define VTR_ARG_REGION_INDEX_MASK   0x000003FFu   /* ARG0 */
#define VTR_ARG_REGION_RIGHTS_SHIFT 16
#define VTR_ARG_REGION_RIGHTS_MASK  0x000F0000u
#define VTR_ARG_REGION_PAGE_SHIFT   24
#define VTR_ARG_REGION_PAGE_MASK    0x03000000u
#define VTR_ARG_REGION_KEY          1u
#define VTR_ARG_REGION_PD           2u
#define VTR_ARG_REGION_BASE_LO      3u
#define VTR_ARG_REGION_BASE_HI      4u
#define VTR_ARG_REGION_LENGTH_LO    5u
#define VTR_ARG_REGION_LENGTH_HI    6u
#define VTR_ARG_REGION_TABLE_LO     7u
#define VTR_ARG_REGION_TABLE_HI     8u

#define VTR_RIGHT_LOCAL_READ        0x1u
#define VTR_RIGHT_LOCAL_WRITE       0x2u
#define VTR_RIGHT_REMOTE_READ       0x4u
#define VTR_RIGHT_REMOTE_WRITE      0x8u

#define VTR_PAGE_4K                 0u
#define VTR_PAGE_64K                1u
#define VTR_PAGE_2M                 2u

#define VTR_KEY_INDEX_MASK          0x000003FFu

/* CQ create arguments */
#define VTR_ARG_CQ_NUMBER_MASK      0x000003FFu   /* ARG0 */
#define VTR_ARG_CQ_LOG_SHIFT        16
#define VTR_ARG_CQ_LOG_MASK         0x000F0000u
#define VTR_ARG_CQ_VECTOR_SHIFT     24
#define VTR_ARG_CQ_VECTOR_MASK      0x3F000000u
#define VTR_ARG_CQ_BASE_LO          1u
#define VTR_ARG_CQ_BASE_HI          2u
#define VTR_ARG_CQ_MODERATION       3u
#define VTR_ARG_CQ_MOD_COUNT_MASK   0x0000FFFFu
#define VTR_ARG_CQ_MOD_TIME_SHIFT   16
#define VTR_ARG_CQ_MOD_TIME_MASK    0xFFFF0000u

/* Interrupt vector arguments */
#define VTR_ARG_VECTOR_INDEX_MASK   0x0000003Fu   /* ARG0 */
#define VTR_ARG_VECTOR_MASKED       0x00000100u
#define VTR_ARG_VECTOR_ADDR_LO      1u
#define VTR_ARG_VECTOR_ADDR_HI      2u
#define VTR_ARG_VECTOR_DATA         3u

/* DOORBELLS */

#define VTR_SQ_DOORBELL             0x1000u
#define VTR_RQ_DOORBELL             0x1004u
#define VTR_CQ_DOORBELL             0x1008u

#define VTR_DB_CONN_SHIFT           20
#define VTR_DB_CONN_MASK            0xFFF00000u
#define VTR_DB_INDEX_MASK           0x0000FFFFu
#define VTR_DB_CQ_SHIFT             22
#define VTR_DB_CQ_MASK              0xFFC00000u
#define VTR_DB_CQ_ARM               0x00100000u

#define VTR_SQ_DB(conn, pi) \
  ((((uint32_t)(conn) << VTR_DB_CONN_SHIFT) & VTR_DB_CONN_MASK) | \
   ((uint32_t)(pi) & VTR_DB_INDEX_MASK))
#define VTR_CQ_DB(cq, ci, arm) \
  ((((uint32_t)(cq) << VTR_DB_CQ_SHIFT) & VTR_DB_CQ_MASK) | \
   ((arm) ? VTR_DB_CQ_ARM : 0u) | ((uint32_t)(ci) & VTR_DB_INDEX_MASK))

/* STATISTICS */

/* Each counter is 48 bits: low word at the offset, bits 47:32 at offset + 4 */
#define VTR_STAT_DROP(cause)        (0x2000u + 8u * (cause))

#define VTR_DROP_MAC_ERROR          0u
#define VTR_DROP_ETHERTYPE          1u
#define VTR_DROP_DST_MAC            2u
#define VTR_DROP_IP_HEADER          3u
#define VTR_DROP_IP_CSUM            4u
#define VTR_DROP_DST_IP             5u
#define VTR_DROP_UDP_PORT           6u
#define VTR_DROP_UDP_CSUM           7u
#define VTR_DROP_LENGTH             8u
#define VTR_DROP_CRC                9u
#define VTR_DROP_OPCODE             10u
#define VTR_DROP_UNKNOWN_CONN       11u
#define VTR_DROP_SRC_MISMATCH       12u
#define VTR_DROP_NOT_READY          13u
#define VTR_DROP_WINDOW             14u
#define VTR_DROP_DUPLICATE          15u
#define VTR_DROP_NO_RANGE           16u
#define VTR_DROP_RNR                17u
#define VTR_DROP_ACCESS             18u
#define VTR_DROP_INVALID            19u
#define VTR_DROP_OVERFLOW           20u
#define VTR_DROP_CAUSES             21u

#define VTR_STAT_TX_FRAMES          0x2100u
#define VTR_STAT_TX_BYTES           0x2108u
#define VTR_STAT_TX_ACKS            0x2110u
#define VTR_STAT_TX_RETRANSMITS     0x2118u
#define VTR_STAT_RX_FRAMES          0x2120u
#define VTR_STAT_RX_BYTES           0x2128u
#define VTR_STAT_RX_ADMITTED        0x2130u
#define VTR_STAT_RX_ACKS            0x2138u
#define VTR_STAT_TIMEOUTS           0x2140u
#define VTR_STAT_RETRY_EXCEEDED     0x2148u
#define VTR_STAT_NAK_TX_RNR         0x2150u
#define VTR_STAT_NAK_TX_ACCESS      0x2158u
#define VTR_STAT_NAK_TX_INVALID     0x2160u
#define VTR_STAT_NAK_RX_RNR         0x2168u
#define VTR_STAT_NAK_RX_ACCESS      0x2170u
#define VTR_STAT_NAK_RX_INVALID     0x2178u
#define VTR_STAT_ECN_CE_RX          0x2180u
#define VTR_STAT_ECN_ECHO_RX        0x2188u
#define VTR_STAT_CC_DECREASES       0x2190u
#define VTR_STAT_HOST_ERRORS        0x2198u
#define VTR_STAT_CQ_OVERFLOWS       0x21A0u
#define VTR_STAT_DOORBELL_ERRORS    0x21A8u
#define VTR_STAT_CONN_ERRORS        0x21B0u

#define VTR_STAT_RELEASE_LATE(bin)  (0x2200u + 8u * (bin))
#define VTR_STAT_PORT_LATE(bin)     (0x2240u + 8u * (bin))
#define VTR_STAT_LATE_BINS          8u
#define VTR_STAT_RELEASE_LATE_MAX   0x2280u   /* 32 bits, one word */
#define VTR_STAT_PORT_LATE_MAX      0x2288u   /* 32 bits, one word */
#define VTR_STAT_HI                 4u

/* HOST MEMORY RECORDS (little-endian) */

/* Send descriptor, 64 bytes */
struct vtr_send_desc {
  uint8_t  opcode;
  uint8_t  flags;
  uint16_t reserved0;
  uint32_t length;
  uint64_t work_id;
  uint64_t local_addr;
  uint32_t local_key;
  uint32_t remote_key;
  uint64_t remote_addr;
  uint8_t  reserved1[24];
} __attribute__((packed));

#define VTR_SDESC_OP_SEND           0x01u
#define VTR_SDESC_OP_WRITE          0x02u
#define VTR_SDESC_OP_READ           0x03u
#define VTR_SDESC_FLAG_SIGNALED     0x01u
#define VTR_SDESC_LENGTH_LIMIT      0x80000000u   /* lengths must stay below */

/* Receive descriptor, 32 bytes */
struct vtr_recv_desc {
  uint64_t work_id;
  uint64_t addr;
  uint32_t key;
  uint32_t length;
  uint64_t reserved;
} __attribute__((packed));

/* Completion queue entry, 32 bytes */
struct vtr_cqe {
  uint64_t work_id;
  uint32_t byte_count;
  uint32_t conn;
  uint32_t ring_index;
  uint8_t  opcode;
  uint8_t  status;
  uint8_t  reserved0;
  uint8_t  flags;
  uint64_t reserved1;
} __attribute__((packed));

#define VTR_CQE_OP_SEND             0x01u
#define VTR_CQE_OP_WRITE            0x02u
#define VTR_CQE_OP_READ             0x03u
#define VTR_CQE_OP_RECV             0x81u
#define VTR_CQE_FLAG_PHASE          0x80u
#define VTR_CQE_CONN_INDEX_MASK     0x00000FFFu

/* Phase of the CQE at producer count p of a ring of 2^log entries */
#define VTR_CQE_PHASE(p, log)       ((((uint32_t)(p) >> (log)) & 1u) ^ 1u)

/* Completion status */
#define VTR_ST_SUCCESS              0x00u
#define VTR_ST_LOCAL_ACCESS         0x01u
#define VTR_ST_REMOTE_ACCESS        0x02u
#define VTR_ST_REMOTE_INVALID       0x03u
#define VTR_ST_RETRY_EXCEEDED       0x04u
#define VTR_ST_FLUSHED              0x05u
#define VTR_ST_HOST_ERROR           0x06u
#define VTR_ST_LENGTH               0x07u

/* Page-table entry, 8 bytes */
#define VTR_PTE_PRESENT             0x1ull
#define VTR_PTE_ADDR_MASK           0xFFFFFFFFFFFFF000ull

#define VTR_SDESC_BYTES             64u
#define VTR_RDESC_BYTES             32u
#define VTR_CQE_BYTES               32u
#define VTR_PTE_BYTES               8u

#ifdef __cplusplus
#define VTR_STATIC_ASSERT static_assert
#else
#define VTR_STATIC_ASSERT _Static_assert
#endif

VTR_STATIC_ASSERT(sizeof(struct vtr_send_desc) == VTR_SDESC_BYTES,
                  "send descriptor size");
VTR_STATIC_ASSERT(sizeof(struct vtr_recv_desc) == VTR_RDESC_BYTES,
                  "receive descriptor size");
VTR_STATIC_ASSERT(sizeof(struct vtr_cqe) == VTR_CQE_BYTES, "CQE size");

#endif
