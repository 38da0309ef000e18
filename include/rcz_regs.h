/* Rochlitz-RDMA registers and host memory formats */

#ifndef RCZ_REGS_H
#define RCZ_REGS_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
#define RCZ_STATIC_ASSERT(condition, message) static_assert(condition, message)
#else
#define RCZ_STATIC_ASSERT(condition, message) _Static_assert(condition, message)
#endif

/* Field access */
#define RCZ_GET(value, field) (((uint32_t)(value) & field##_MASK) >> field##_SHIFT)
#define RCZ_SET(field, value) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Register offsets */
#define RCZ_REG_ID                 0x0000u
#define RCZ_REG_CAPS               0x0004u
#define RCZ_REG_STATUS             0x0008u
#define RCZ_REG_CONTROL            0x000Cu
#define RCZ_REG_LOCAL_MAC_LO       0x0010u
#define RCZ_REG_LOCAL_MAC_HI       0x0014u
#define RCZ_REG_LOCAL_IP           0x0018u
#define RCZ_REG_PKEY               0x001Cu
#define RCZ_REG_DRR_QUANTUM        0x0020u
#define RCZ_REG_TX_START           0x0024u
#define RCZ_REG_IP_FIELDS          0x0028u
#define RCZ_REG_SQ_DOORBELL        0x0040u
#define RCZ_REG_RQ_DOORBELL        0x0044u
#define RCZ_REG_CMD_CTRL           0x0080u
#define RCZ_REG_CMD_STATUS         0x0084u
#define RCZ_REG_CMD_QPN            0x0088u
#define RCZ_REG_CMD_MASK           0x008Cu
#define RCZ_REG_CMD_STATE          0x0090u
#define RCZ_REG_ATTR_ACCESS        0x00A0u
#define RCZ_REG_ATTR_DMAC_LO       0x00A4u
#define RCZ_REG_ATTR_DMAC_HI       0x00A8u
#define RCZ_REG_ATTR_DIP           0x00ACu
#define RCZ_REG_ATTR_SPORT         0x00B0u
#define RCZ_REG_ATTR_PMTU          0x00B4u
#define RCZ_REG_ATTR_DEST_QPN      0x00B8u
#define RCZ_REG_ATTR_RQ_PSN        0x00BCu
#define RCZ_REG_ATTR_SQ_PSN        0x00C0u
#define RCZ_REG_ATTR_TIMERS        0x00C4u
#define RCZ_REG_ATTR_RD_ATOMIC     0x00C8u
#define RCZ_REG_Q_SQ_BASE_LO       0x00D0u
#define RCZ_REG_Q_SQ_BASE_HI       0x00D4u
#define RCZ_REG_Q_SIZES            0x00D8u
#define RCZ_REG_Q_RQ_BASE_LO       0x00DCu
#define RCZ_REG_Q_RQ_BASE_HI       0x00E0u
#define RCZ_REG_Q_SCQ_BASE_LO      0x00E4u
#define RCZ_REG_Q_SCQ_BASE_HI      0x00E8u
#define RCZ_REG_Q_RCQ_BASE_LO      0x00ECu
#define RCZ_REG_Q_RCQ_BASE_HI      0x00F0u
#define RCZ_REG_Q_PD               0x00F4u
#define RCZ_REG_MR_INDEX           0x0100u
#define RCZ_REG_MR_KEY             0x0104u
#define RCZ_REG_MR_PD              0x0108u
#define RCZ_REG_MR_ACCESS          0x010Cu
#define RCZ_REG_MR_VA_LO           0x0110u
#define RCZ_REG_MR_VA_HI           0x0114u
#define RCZ_REG_MR_LENGTH          0x0118u
#define RCZ_REG_MR_HOST_LO         0x011Cu
#define RCZ_REG_MR_HOST_HI         0x0120u
#define RCZ_REG_EVENT              0x0140u
#define RCZ_REG_EVENT_COUNT        0x0144u
#define RCZ_REG_COUNTER(index)     (0x0200u + 4u * (uint32_t)(index))

/* Register space */
#define RCZ_REG_SPACE_BYTES        0x10000u

/* ID */
#define RCZ_ID_VALUE               0x52435A01u

/* CAPS */
#define RCZ_CAPS_LOG2_NUM_QP_SHIFT        0u
#define RCZ_CAPS_LOG2_NUM_QP_MASK         0x0000000Fu
#define RCZ_CAPS_PMTU_MAX_SHIFT           4u
#define RCZ_CAPS_PMTU_MAX_MASK            0x00000070u
#define RCZ_CAPS_WQE_INFLIGHT_SHIFT       8u
#define RCZ_CAPS_WQE_INFLIGHT_MASK        0x0000FF00u
#define RCZ_CAPS_POOL_SLOTS_DIV16_SHIFT   16u
#define RCZ_CAPS_POOL_SLOTS_DIV16_MASK    0x00FF0000u

/* STATUS */
#define RCZ_STATUS_INIT_BUSY_SHIFT        0u
#define RCZ_STATUS_INIT_BUSY_MASK         0x00000001u
#define RCZ_STATUS_FATAL_SHIFT            1u
#define RCZ_STATUS_FATAL_MASK             0x00000002u
#define RCZ_STATUS_CMD_BUSY_SHIFT         2u
#define RCZ_STATUS_CMD_BUSY_MASK          0x00000004u
#define RCZ_STATUS_EVENT_PENDING_SHIFT    3u
#define RCZ_STATUS_EVENT_PENDING_MASK     0x00000008u

/* CONTROL */
#define RCZ_CONTROL_IRQ_ENABLE_SHIFT      0u
#define RCZ_CONTROL_IRQ_ENABLE_MASK       0x00000001u
#define RCZ_CONTROL_FATAL_CLEAR_SHIFT     1u
#define RCZ_CONTROL_FATAL_CLEAR_MASK      0x00000002u

/* MAC and IPv4 address registers */
#define RCZ_MAC_LO_MASK                   0xFFFFFFFFu
#define RCZ_MAC_HI_MASK                   0x0000FFFFu
#define RCZ_MAC_LO(b2, b3, b4, b5) \
  (((uint32_t)(b2) << 24) | ((uint32_t)(b3) << 16) | ((uint32_t)(b4) << 8) | (uint32_t)(b5))
#define RCZ_MAC_HI(b0, b1)                (((uint32_t)(b0) << 8) | (uint32_t)(b1))
#define RCZ_IPV4(a, b, c, d) \
  (((uint32_t)(a) << 24) | ((uint32_t)(b) << 16) | ((uint32_t)(c) << 8) | (uint32_t)(d))

/* PKEY, DRR_QUANTUM, TX_START, IP_FIELDS */
#define RCZ_PKEY_SHIFT                    0u
#define RCZ_PKEY_MASK                     0x0000FFFFu
#define RCZ_PKEY_RESET                    0xFFFFu
#define RCZ_DRR_QUANTUM_SHIFT             0u
#define RCZ_DRR_QUANTUM_MASK              0x0000FFFFu
#define RCZ_DRR_QUANTUM_RESET             4096u
#define RCZ_TX_START_SHIFT                0u
#define RCZ_TX_START_MASK                 0x0000007Fu
#define RCZ_TX_START_RESET                8u
#define RCZ_IP_FIELDS_TTL_SHIFT           0u
#define RCZ_IP_FIELDS_TTL_MASK            0x000000FFu
#define RCZ_IP_FIELDS_TTL_RESET           64u
#define RCZ_IP_FIELDS_DSCP_ECN_SHIFT      8u
#define RCZ_IP_FIELDS_DSCP_ECN_MASK       0x0000FF00u
#define RCZ_IP_FIELDS_DSCP_ECN_RESET      0u

/* SQ_DOORBELL and RQ_DOORBELL */
#define RCZ_DOORBELL_PRODUCER_INDEX_SHIFT 0u
#define RCZ_DOORBELL_PRODUCER_INDEX_MASK  0x0000FFFFu
#define RCZ_DOORBELL_QPN_SHIFT            16u
#define RCZ_DOORBELL_QPN_MASK             0x0FFF0000u
#define RCZ_DOORBELL(qpn, producer_index) \
  (RCZ_SET(RCZ_DOORBELL_QPN, qpn) | RCZ_SET(RCZ_DOORBELL_PRODUCER_INDEX, producer_index))

/* CMD_CTRL, CMD_STATUS, CMD_QPN, CMD_MASK, CMD_STATE */
#define RCZ_CMD_CTRL_OP_SHIFT             0u
#define RCZ_CMD_CTRL_OP_MASK              0x0000000Fu
#define RCZ_CMD_STATUS_STATUS_SHIFT       0u
#define RCZ_CMD_STATUS_STATUS_MASK        0x0000000Fu
#define RCZ_CMD_STATUS_DONE_SHIFT         8u
#define RCZ_CMD_STATUS_DONE_MASK          0x00000100u
#define RCZ_CMD_STATUS_BUSY_SHIFT         31u
#define RCZ_CMD_STATUS_BUSY_MASK          0x80000000u
#define RCZ_CMD_QPN_SHIFT                 0u
#define RCZ_CMD_QPN_MASK                  0x00000FFFu
#define RCZ_CMD_MASK_SHIFT                0u
#define RCZ_CMD_MASK_MASK                 0x00001FFFu
#define RCZ_CMD_STATE_SHIFT               0u
#define RCZ_CMD_STATE_MASK                0x00000007u

/* ATTR_ACCESS and MR_ACCESS */
#define RCZ_ACCESS_REMOTE_WRITE           0x00000001u
#define RCZ_ACCESS_REMOTE_READ            0x00000002u

/* ATTR_SPORT, ATTR_PMTU, ATTR_DEST_QPN, ATTR_RQ_PSN, ATTR_SQ_PSN */
#define RCZ_ATTR_SPORT_SHIFT              0u
#define RCZ_ATTR_SPORT_MASK               0x0000FFFFu
#define RCZ_ATTR_PMTU_SHIFT               0u
#define RCZ_ATTR_PMTU_MASK                0x00000007u
#define RCZ_ATTR_DEST_QPN_SHIFT           0u
#define RCZ_ATTR_DEST_QPN_MASK            0x00FFFFFFu
#define RCZ_ATTR_PSN_SHIFT                0u
#define RCZ_ATTR_PSN_MASK                 0x00FFFFFFu

/* ATTR_TIMERS */
#define RCZ_ATTR_TIMERS_TIMEOUT_SHIFT       0u
#define RCZ_ATTR_TIMERS_TIMEOUT_MASK        0x0000001Fu
#define RCZ_ATTR_TIMERS_RETRY_CNT_SHIFT     8u
#define RCZ_ATTR_TIMERS_RETRY_CNT_MASK      0x00000700u
#define RCZ_ATTR_TIMERS_RNR_RETRY_SHIFT     12u
#define RCZ_ATTR_TIMERS_RNR_RETRY_MASK      0x00007000u
#define RCZ_ATTR_TIMERS_MIN_RNR_TIMER_SHIFT 16u
#define RCZ_ATTR_TIMERS_MIN_RNR_TIMER_MASK  0x001F0000u
#define RCZ_RNR_RETRY_UNLIMITED             7u

/* ATTR_RD_ATOMIC */
#define RCZ_ATTR_RD_ATOMIC_MAX_RD_ATOMIC_SHIFT      0u
#define RCZ_ATTR_RD_ATOMIC_MAX_RD_ATOMIC_MASK       0x0000001Fu
#define RCZ_ATTR_RD_ATOMIC_MAX_DEST_RD_ATOMIC_SHIFT 8u
#define RCZ_ATTR_RD_ATOMIC_MAX_DEST_RD_ATOMIC_MASK  0x00001F00u
#define RCZ_RD_ATOMIC_MAX                           16u

/* Q_SIZES, Q_PD and queue alignment */
#define RCZ_Q_SIZES_SQ_LOG_SIZE_SHIFT     0u
#define RCZ_Q_SIZES_SQ_LOG_SIZE_MASK      0x0000000Fu
#define RCZ_Q_SIZES_RQ_LOG_SIZE_SHIFT     4u
#define RCZ_Q_SIZES_RQ_LOG_SIZE_MASK      0x000000F0u
#define RCZ_Q_PD_SHIFT                    0u
#define RCZ_Q_PD_MASK                     0x0000FFFFu
#define RCZ_SQ_BASE_ALIGN                 128u
#define RCZ_RQ_BASE_ALIGN                 16u
#define RCZ_CQ_BASE_ALIGN                 32u
#define RCZ_LOG_SIZE_MAX                  15u

/* MR registers */
#define RCZ_MR_INDEX_SHIFT                0u
#define RCZ_MR_INDEX_MASK                 0x000003FFu
#define RCZ_MR_KEY_SHIFT                  0u
#define RCZ_MR_KEY_MASK                   0x000000FFu
#define RCZ_MR_PD_SHIFT                   0u
#define RCZ_MR_PD_MASK                    0x0000FFFFu
#define RCZ_NUM_MR                        1024u
#define RCZ_RKEY(index, key)              (((uint32_t)(index) << 8) | ((uint32_t)(key) & 0xFFu))
#define RCZ_RKEY_INDEX(rkey)              ((uint32_t)(rkey) >> 8)
#define RCZ_RKEY_KEY(rkey)                ((uint32_t)(rkey) & 0xFFu)

/* EVENT and EVENT_COUNT */
#define RCZ_EVENT_VALID_SHIFT             31u
#define RCZ_EVENT_VALID_MASK              0x80000000u
#define RCZ_EVENT_TYPE_SHIFT              16u
#define RCZ_EVENT_TYPE_MASK               0x000F0000u
#define RCZ_EVENT_QPN_SHIFT               0u
#define RCZ_EVENT_QPN_MASK                0x00000FFFu
#define RCZ_EVENT_COUNT_COUNT_SHIFT       0u
#define RCZ_EVENT_COUNT_COUNT_MASK        0x0000007Fu
#define RCZ_EVENT_COUNT_OVERFLOW_SHIFT    31u
#define RCZ_EVENT_COUNT_OVERFLOW_MASK     0x80000000u
#define RCZ_EVENT_FIFO_DEPTH              64u

/* Commands */
enum rcz_cmd_op {
  RCZ_CMD_NOP = 0,
  RCZ_CMD_CREATE = 1,
  RCZ_CMD_MODIFY = 2,
  RCZ_CMD_QUERY = 3,
  RCZ_CMD_DESTROY = 4,
  RCZ_CMD_MR_WRITE = 5,
  RCZ_CMD_MR_INVALIDATE = 6
};

enum rcz_cmd_status {
  RCZ_CMD_OK = 0,
  RCZ_CMD_ERR_BAD_OP = 1,
  RCZ_CMD_ERR_BAD_QPN = 2,
  RCZ_CMD_ERR_BAD_STATE = 3,
  RCZ_CMD_ERR_BAD_ATTR = 4,
  RCZ_CMD_ERR_NO_QPN = 5,
  RCZ_CMD_ERR_BAD_MR = 6,
  RCZ_CMD_ERR_BUSY = 7
};

/* QP states */
enum rcz_qp_state {
  RCZ_QPS_RST = 0,
  RCZ_QPS_INIT = 1,
  RCZ_QPS_RTR = 2,
  RCZ_QPS_RTS = 3,
  RCZ_QPS_SQD = 4,
  RCZ_QPS_SQE = 5,
  RCZ_QPS_ERR = 6
};

/* Modify attribute mask bits */
#define RCZ_MASK_STATE              (1u << 0)
#define RCZ_MASK_ACCESS             (1u << 1)
#define RCZ_MASK_PATH               (1u << 2)
#define RCZ_MASK_PMTU               (1u << 3)
#define RCZ_MASK_DEST_QPN           (1u << 4)
#define RCZ_MASK_RQ_PSN             (1u << 5)
#define RCZ_MASK_SQ_PSN             (1u << 6)
#define RCZ_MASK_TIMEOUT            (1u << 7)
#define RCZ_MASK_RETRY_CNT          (1u << 8)
#define RCZ_MASK_RNR_RETRY          (1u << 9)
#define RCZ_MASK_MIN_RNR_TIMER      (1u << 10)
#define RCZ_MASK_MAX_RD_ATOMIC      (1u << 11)
#define RCZ_MASK_MAX_DEST_RD_ATOMIC (1u << 12)

/* Path MTU codes */
enum rcz_pmtu {
  RCZ_PMTU_256 = 1,
  RCZ_PMTU_512 = 2,
  RCZ_PMTU_1024 = 3,
  RCZ_PMTU_2048 = 4,
  RCZ_PMTU_4096 = 5
};
#define RCZ_PMTU_BYTES(code) (1u << ((uint32_t)(code) + 7u))

/* Async events */
enum rcz_event_type {
  RCZ_EV_QP_FATAL = 1,
  RCZ_EV_QP_REQ_ERR = 2,
  RCZ_EV_QP_ACCESS_ERR = 3,
  RCZ_EV_SQ_DRAINED = 4,
  RCZ_EV_SQ_DB_REFUSED = 5,
  RCZ_EV_QP_ERR = 6,
  RCZ_EV_DEVICE_FATAL = 7,
  RCZ_EV_CMD_DONE = 8
};

/* Counters */
enum rcz_counter {
  RCZ_CNT_TX_FRAMES = 0,
  RCZ_CNT_TX_ABORTS = 1,
  RCZ_CNT_RX_FRAMES = 2,
  RCZ_CNT_RX_ICRC_DROPS = 3,
  RCZ_CNT_RX_CSUM_DROPS = 4,
  RCZ_CNT_RX_MAC_BAD = 5,
  RCZ_CNT_RX_STATE_DROPS = 6,
  RCZ_CNT_EXC_FRAMES = 7,
  RCZ_CNT_EXC_DROPS = 8,
  RCZ_CNT_SQ_DB_REFUSED = 9,
  RCZ_CNT_SEQ_NAKS_SENT = 10,
  RCZ_CNT_RNR_NAKS_SENT = 11,
  RCZ_CNT_DUP_REQUESTS = 12,
  RCZ_CNT_RETRANSMITS = 13,
  RCZ_CNT_TIMEOUTS = 14,
  RCZ_CNT_RNR_NAKS_RCVD = 15,
  RCZ_CNT_SEQ_NAKS_RCVD = 16,
  RCZ_CNT_STALE_EVENTS = 17,
  RCZ_CNT_HOST_RD_ERRS = 18,
  RCZ_CNT_HOST_WR_ERRS = 19,
  RCZ_CNT_ACKS_SENT = 20,
  RCZ_CNT_DUP_READS = 21,
  RCZ_CNT_RX_BUF_DROPS = 22,
  RCZ_CNT_TX_STALE_DROPS = 23,
  RCZ_NUM_COUNTERS = 24
};

/* Exception stream reason codes (exc_tuser) */
enum rcz_exc_reason {
  RCZ_EXC_NOT_IPV4 = 1,
  RCZ_EXC_IP_HEADER = 2,
  RCZ_EXC_NOT_ROCE = 3,
  RCZ_EXC_NOT_LOCAL = 4,
  RCZ_EXC_MALFORMED = 5,
  RCZ_EXC_QP0 = 6,
  RCZ_EXC_QP1 = 7,
  RCZ_EXC_BTH = 8,
  RCZ_EXC_OPCODE = 9,
  RCZ_EXC_UNKNOWN_QP = 10
};

/* Send WQE opcodes and flags */
enum rcz_wqe_opcode {
  RCZ_WQE_OP_WRITE = 0,
  RCZ_WQE_OP_SEND = 2,
  RCZ_WQE_OP_READ = 4
};
#define RCZ_WQE_FLAG_INLINE   0x01u
#define RCZ_INLINE_MAX_BYTES  64u
#define RCZ_MESSAGE_MAX_BYTES 0x80000000u

/* Completion opcodes */
enum rcz_cqe_opcode {
  RCZ_CQE_OP_SEND = 0,
  RCZ_CQE_OP_WRITE = 1,
  RCZ_CQE_OP_READ = 2,
  RCZ_CQE_OP_RECV = 128
};

/* Completion status codes */
enum rcz_wc_status {
  RCZ_WC_SUCCESS = 0,
  RCZ_WC_LOC_LEN_ERR = 1,
  RCZ_WC_LOC_QP_OP_ERR = 2,
  RCZ_WC_LOC_PROT_ERR = 4,
  RCZ_WC_WR_FLUSH_ERR = 5,
  RCZ_WC_BAD_RESP_ERR = 7,
  RCZ_WC_REM_INV_REQ_ERR = 9,
  RCZ_WC_REM_ACCESS_ERR = 10,
  RCZ_WC_REM_OP_ERR = 11,
  RCZ_WC_RETRY_EXC_ERR = 12,
  RCZ_WC_RNR_RETRY_EXC_ERR = 13,
  RCZ_WC_HOST_ERR = 21
};

#define RCZ_CQE_FLAG_PHASE 0x01u

/* BTH opcodes, RC transport */
enum rcz_bth_opcode {
  RCZ_OP_SEND_FIRST = 0x00,
  RCZ_OP_SEND_MIDDLE = 0x01,
  RCZ_OP_SEND_LAST = 0x02,
  RCZ_OP_SEND_ONLY = 0x04,
  RCZ_OP_WRITE_FIRST = 0x06,
  RCZ_OP_WRITE_MIDDLE = 0x07,
  RCZ_OP_WRITE_LAST = 0x08,
  RCZ_OP_WRITE_ONLY = 0x0A,
  RCZ_OP_READ_REQUEST = 0x0C,
  RCZ_OP_READ_RESP_FIRST = 0x0D,
  RCZ_OP_READ_RESP_MIDDLE = 0x0E,
  RCZ_OP_READ_RESP_LAST = 0x0F,
  RCZ_OP_READ_RESP_ONLY = 0x10,
  RCZ_OP_ACKNOWLEDGE = 0x11
};

/* AETH syndrome: bit 7 reserved, bits 6:5 type, bits 4:0 value */
#define RCZ_AETH_TYPE_SHIFT   5u
#define RCZ_AETH_TYPE_MASK    0x60u
#define RCZ_AETH_VALUE_SHIFT  0u
#define RCZ_AETH_VALUE_MASK   0x1Fu
#define RCZ_AETH_ACK          0x00u
#define RCZ_AETH_RNR_NAK      0x20u
#define RCZ_AETH_NAK          0x60u
#define RCZ_CREDIT_INVALID    31u

enum rcz_nak_code {
  RCZ_NAK_PSN_SEQ_ERR = 0,
  RCZ_NAK_INVALID_REQ = 1,
  RCZ_NAK_REMOTE_ACCESS = 2,
  RCZ_NAK_REMOTE_OP_ERR = 3
};

/* Wire constants */
#define RCZ_ETHERTYPE_IPV4 0x0800u
#define RCZ_IP_PROTO_UDP   17u
#define RCZ_ROCE_UDP_PORT  4791u
#define RCZ_MAX_FRAME_BYTES 4224u
#define RCZ_MIN_FRAME_BYTES 60u

/* Send queue WQE, 128 bytes */
struct rcz_sq_wqe {
  uint8_t opcode;
  uint8_t flags;
  uint16_t reserved_2;
  uint32_t length;
  uint64_t local_addr;
  uint64_t remote_addr;
  uint32_t rkey;
  uint32_t reserved_28;
  uint8_t reserved_32[32];
  uint8_t inline_data[64];
};

/* Receive queue WQE, 16 bytes */
struct rcz_rq_wqe {
  uint64_t addr;
  uint32_t length;
  uint32_t reserved_12;
};

/* Completion queue entry, 32 bytes */
struct rcz_cqe {
  uint16_t wqe_index;
  uint16_t qpn;
  uint8_t opcode;
  uint8_t status;
  uint8_t flags;
  uint8_t reserved_7;
  uint32_t byte_len;
  uint32_t reserved_12;
  uint8_t reserved_16[16];
};

/* Check layouts */
RCZ_STATIC_ASSERT(sizeof(struct rcz_sq_wqe) == 128, "SQ WQE is 128 bytes");
RCZ_STATIC_ASSERT(offsetof(struct rcz_sq_wqe, length) == 4, "SQ WQE length at 4");
RCZ_STATIC_ASSERT(offsetof(struct rcz_sq_wqe, local_addr) == 8, "SQ WQE local_addr at 8");
RCZ_STATIC_ASSERT(offsetof(struct rcz_sq_wqe, remote_addr) == 16, "SQ WQE remote_addr at 16");
RCZ_STATIC_ASSERT(offsetof(struct rcz_sq_wqe, rkey) == 24, "SQ WQE rkey at 24");
RCZ_STATIC_ASSERT(offsetof(struct rcz_sq_wqe, inline_data) == 64, "SQ WQE inline data at 64");
RCZ_STATIC_ASSERT(sizeof(struct rcz_rq_wqe) == 16, "RQ WQE is 16 bytes");
RCZ_STATIC_ASSERT(offsetof(struct rcz_rq_wqe, length) == 8, "RQ WQE length at 8");
RCZ_STATIC_ASSERT(sizeof(struct rcz_cqe) == 32, "CQE is 32 bytes");
RCZ_STATIC_ASSERT(offsetof(struct rcz_cqe, opcode) == 4, "CQE opcode at 4");
RCZ_STATIC_ASSERT(offsetof(struct rcz_cqe, status) == 5, "CQE status at 5");
RCZ_STATIC_ASSERT(offsetof(struct rcz_cqe, flags) == 6, "CQE flags at 6");
RCZ_STATIC_ASSERT(offsetof(struct rcz_cqe, byte_len) == 8, "CQE byte_len at 8");

#endif
