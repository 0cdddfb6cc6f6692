/* =============================================================================
 * nr_regs.h
 * Nanning-RDMA register map and host formats
 * ============================================================================= */

#ifndef NR_REGS_H
#define NR_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Registers (AXI4-Lite byte offsets, 32-bit access)
 * ----------------------------------------------------------------------------- */

#define NR_REG_ID               0x00000u
#define NR_REG_CAPS             0x00004u
#define NR_REG_CTRL             0x00008u
#define NR_REG_STATUS           0x0000cu
#define NR_REG_CTX_BASE_LO      0x00010u
#define NR_REG_CTX_BASE_HI      0x00014u
#define NR_REG_ACKREQ_PERIOD    0x00018u
#define NR_REG_ACK_TICK         0x0001cu
#define NR_REG_RNR_TICK         0x00020u
#define NR_REG_PACE_TICK        0x00024u
#define NR_REG_LOCAL_MAC_LO     0x00028u
#define NR_REG_LOCAL_MAC_HI     0x0002cu
#define NR_REG_EVENT_VECTOR     0x00030u
#define NR_REG_EVENT            0x00034u
#define NR_REG_EVENT_COUNT      0x00038u

#define NR_REG_MAILBOX          0x00100u
#define NR_MAILBOX_WORDS        32u
#define NR_REG_CMD_SUBMIT       0x00180u
#define NR_REG_CMD_RESULT       0x00184u
#define NR_REG_CMD_FREE         0x00188u
#define NR_REG_QUERY_DATA       0x00400u

#define NR_REG_SQ_DOORBELL      0x01000u
#define NR_REG_RQ_DOORBELL      0x01004u
#define NR_REG_CQ_DOORBELL      0x01008u

#define NR_REG_GID_TABLE        0x02000u
#define NR_GID_ENTRY_BYTES      32u
#define NR_REG_PKEY_TABLE       0x02400u
#define NR_REG_ACK_TIMER_TABLE  0x02800u
#define NR_REG_RNR_TIMER_TABLE  0x02880u
#define NR_REG_SL_QUANTUM       0x02900u
#define NR_REG_RATE_TABLE       0x02a00u
#define NR_REG_COUNTERS         0x03000u
#define NR_NUM_COUNTERS         64u
#define NR_CNT_EVENT_DROPS      52u

/* Register fields */
#define NR_STATUS_CMD_OVERFLOW  (1u << 0)
#define NR_CMD_RESULT_VALID     (1u << 31)
#define NR_EVENT_VALID          (1u << 31)

#define NR_DB_WORD(qpn, pi)     ((((uint32_t)(pi) & 0xffffu) << 16) | ((uint32_t)(qpn) & 0xffffu))
#define NR_CQ_DB_WORD(cqn, ci, arm) \
  ((((uint32_t)(arm) & 1u) << 31) | (((uint32_t)(cqn) & 0x3ffu) << 16) | ((uint32_t)(ci) & 0xffffu))
#define NR_CMD_SUBMIT_WORD(op, token) ((((uint32_t)(token) & 0xffu) << 8) | ((uint32_t)(op) & 0xffu))

/* -----------------------------------------------------------------------------
 * Commands and statuses
 * ----------------------------------------------------------------------------- */

enum nr_cmd_op {
  NR_CMD_NOP        = 0,
  NR_CMD_CREATE_QP  = 1,
  NR_CMD_MODIFY_QP  = 2,
  NR_CMD_QUERY_QP   = 3,
  NR_CMD_DESTROY_QP = 4,
  NR_CMD_CREATE_CQ  = 5,
  NR_CMD_DESTROY_CQ = 6,
  NR_CMD_REG_MR     = 7,
  NR_CMD_DEREG_MR   = 8
};

enum nr_cmd_status {
  NR_CMD_OK           = 0,
  NR_CMD_BAD_OPCODE   = 1,
  NR_CMD_BAD_STATE    = 2,
  NR_CMD_BAD_MASK     = 3,
  NR_CMD_BAD_PARAM    = 4,
  NR_CMD_BUSY         = 5,
  NR_CMD_BAD_RESOURCE = 6,
  NR_CMD_HOST_ERROR   = 7
};

enum nr_qp_state {
  NR_QPS_RESET = 0,
  NR_QPS_INIT  = 1,
  NR_QPS_RTR   = 2,
  NR_QPS_RTS   = 3,
  NR_QPS_SQD   = 4,
  NR_QPS_SQE   = 5,
  NR_QPS_ERR   = 6
};

enum nr_mig_state {
  NR_MIG_MIGRATED = 0,
  NR_MIG_REARM    = 1,
  NR_MIG_ARMED    = 2
};

/* MODIFY_QP attribute mask */
#define NR_ATTR_STATE              (1u << 0)
#define NR_ATTR_CUR_STATE          (1u << 1)
#define NR_ATTR_ACCESS_FLAGS       (1u << 3)
#define NR_ATTR_PKEY_INDEX         (1u << 4)
#define NR_ATTR_AV                 (1u << 7)
#define NR_ATTR_PATH_MTU           (1u << 8)
#define NR_ATTR_TIMEOUT            (1u << 9)
#define NR_ATTR_RETRY_CNT          (1u << 10)
#define NR_ATTR_RNR_RETRY          (1u << 11)
#define NR_ATTR_RQ_PSN             (1u << 12)
#define NR_ATTR_MAX_QP_RD_ATOMIC   (1u << 13)
#define NR_ATTR_ALT_PATH           (1u << 14)
#define NR_ATTR_MIN_RNR_TIMER      (1u << 15)
#define NR_ATTR_SQ_PSN             (1u << 16)
#define NR_ATTR_MAX_DEST_RD_ATOMIC (1u << 17)
#define NR_ATTR_PATH_MIG_STATE     (1u << 18)
#define NR_ATTR_DEST_QPN           (1u << 20)

/* Access flags */
#define NR_ACCESS_LOCAL_WRITE   (1u << 0)
#define NR_ACCESS_REMOTE_WRITE  (1u << 1)
#define NR_ACCESS_REMOTE_READ   (1u << 2)
#define NR_ACCESS_REMOTE_ATOMIC (1u << 3)

/* Path MTU codes */
enum nr_mtu { NR_MTU_256 = 1, NR_MTU_512 = 2, NR_MTU_1024 = 3, NR_MTU_2048 = 4, NR_MTU_4096 = 5 };

enum nr_page_size { NR_PAGE_4K = 0, NR_PAGE_2M = 1, NR_PAGE_1G = 2 };

/* Async events */
enum nr_event {
  NR_EV_QP_ERROR     = 1,
  NR_EV_PATH_MIG     = 2,
  NR_EV_SQ_DRAINED   = 3,
  NR_EV_CQ_ERROR     = 4,
  NR_EV_CMD_DONE     = 5,
  NR_EV_PATH_MIG_ERR = 6,
  NR_EV_FLUSH_DONE   = 7
};

/* -----------------------------------------------------------------------------
 * Mailbox word offsets per command
 * ----------------------------------------------------------------------------- */

/* CREATE_QP */
#define NR_MB_CQP_QPN        0u  /* [15:0] local QPN */
#define NR_MB_CQP_PD         1u
#define NR_MB_CQP_CQS        2u  /* [15:0] send CQ, [31:16] receive CQ */
#define NR_MB_CQP_SIZES      3u  /* [3:0] SQ log depth, [7:4] SQ log stride, [11:8] RQ log depth,
                                    [15:12] RQ log stride, [16] signal all */
#define NR_MB_CQP_SQ_BASE    4u  /* 4 low, 5 high */
#define NR_MB_CQP_RQ_BASE    6u  /* 6 low, 7 high */

/* MODIFY_QP */
#define NR_MB_MQP_QPN        0u
#define NR_MB_MQP_MASK       1u
#define NR_MB_MQP_SCALARS    2u  /* [7:0] state, [15:8] path MTU, [19:16] retry count,
                                    [23:20] RNR retry, [28:24] minimum RNR timer,
                                    [31:29] current state for CUR_STATE */
#define NR_MB_MQP_DEST_QPN   3u
#define NR_MB_MQP_SQ_PSN     4u
#define NR_MB_MQP_RQ_PSN     5u
#define NR_MB_MQP_LIMITS     6u  /* [7:0] max_rd_atomic, [15:8] max_dest_rd_atomic,
                                    [23:16] access, [25:24] migration state */
#define NR_MB_MQP_PATH       7u  /* 9 words: bytes 0..35 of struct nr_path */
#define NR_MB_MQP_ALT_PATH   16u /* 9 words */

/* QUERY_QP, DESTROY_QP */
#define NR_MB_QP_QPN         0u

/* CREATE_CQ, DESTROY_CQ */
#define NR_MB_CCQ_CQN        0u
#define NR_MB_CCQ_LOG_SIZE   1u
#define NR_MB_CCQ_VECTOR     2u
#define NR_MB_CCQ_BASE       3u  /* 3 low, 4 high */

/* REG_MR, DEREG_MR */
#define NR_MB_MR_KEY         0u
#define NR_MB_MR_PD          1u
#define NR_MB_MR_FLAGS       2u  /* [3:0] access, [9:8] page size */
#define NR_MB_MR_BASE_VA     3u  /* 3 low, 4 high */
#define NR_MB_MR_LENGTH      5u  /* 5 low, 6 high */
#define NR_MB_MR_PT_BASE     7u  /* 7 low, 8 high */

/* -----------------------------------------------------------------------------
 * Host memory formats (little-endian)
 * ----------------------------------------------------------------------------- */

enum nr_wqe_op {
  NR_WQE_SEND      = 0,
  NR_WQE_SEND_IMM  = 1,
  NR_WQE_WRITE     = 2,
  NR_WQE_WRITE_IMM = 3,
  NR_WQE_READ      = 4,
  NR_WQE_CMP_SWAP  = 5,
  NR_WQE_FETCH_ADD = 6
};

#define NR_WQE_FLAG_SIGNALED  (1u << 0)
#define NR_WQE_FLAG_SOLICITED (1u << 1)
#define NR_WQE_FLAG_FENCE     (1u << 2)

struct nr_wqe_ctrl {   /* byte 0 */
  uint8_t  opcode;
  uint8_t  flags;
  uint8_t  num_sge;
  uint8_t  reserved;
  uint32_t imm;        /* immediate data, wire order */
  uint64_t wr_id;
};

struct nr_wqe_remote { /* byte 16 */
  uint64_t raddr;
  uint32_t rkey;
  uint32_t reserved;
};

struct nr_wqe_atomic { /* byte 32 */
  uint64_t swap_add;
  uint64_t compare;
};

struct nr_sge {        /* byte 48 + 16 * i in a send WQE, 16 + 16 * i in a receive WQE */
  uint64_t addr;
  uint32_t length;
  uint32_t lkey;
};

struct nr_rwqe_ctrl {  /* byte 0 of a receive WQE */
  uint64_t wr_id;
  uint8_t  num_sge;
  uint8_t  reserved[7];
};

#define NR_WQE_DATA_OFFSET  48u
#define NR_RWQE_DATA_OFFSET 16u

enum nr_wc_status {
  NR_WC_SUCCESS           = 0,
  NR_WC_LOC_LEN_ERR       = 1,
  NR_WC_LOC_QP_OP_ERR     = 2,
  NR_WC_LOC_PROT_ERR      = 4,
  NR_WC_WR_FLUSH_ERR      = 5,
  NR_WC_BAD_RESP_ERR      = 7,
  NR_WC_LOC_ACCESS_ERR    = 8,
  NR_WC_REM_INV_REQ_ERR   = 9,
  NR_WC_REM_ACCESS_ERR    = 10,
  NR_WC_REM_OP_ERR        = 11,
  NR_WC_RETRY_EXC_ERR     = 12,
  NR_WC_RNR_RETRY_EXC_ERR = 13
};

enum nr_wc_opcode {
  NR_WC_SEND          = 0,
  NR_WC_RDMA_WRITE    = 1,
  NR_WC_RDMA_READ     = 2,
  NR_WC_COMP_SWAP     = 3,
  NR_WC_FETCH_ADD     = 4,
  NR_WC_RECV          = 128,
  NR_WC_RECV_RDMA_IMM = 129
};

#define NR_CQE_FLAG_IMM   (1u << 0)
#define NR_CQE_FLAG_OWNER (1u << 7)

struct nr_cqe {        /* 64 bytes */
  uint64_t wr_id;
  uint32_t byte_len;
  uint32_t imm;
  uint32_t qpn;
  uint32_t src_qp;
  uint16_t wqe_index;
  uint8_t  reserved[35];
  uint8_t  opcode;
  uint8_t  status;
  uint8_t  flags;
};

struct nr_path {       /* 64 bytes, image line 1 (primary) and 2 (alternate) */
  uint8_t  dmac[6];
  uint16_t vlan;       /* [11:0] VID, [14:12] PCP, [15] tag present */
  uint8_t  dgid[16];
  uint32_t flow_label; /* [19:0] */
  uint8_t  tclass;
  uint8_t  hop_limit;
  uint8_t  sgid_index;
  uint8_t  sl;         /* [3:0] */
  uint8_t  static_rate;
  uint8_t  timeout;    /* local ACK timeout code */
  uint16_t pkey_index;
  uint8_t  reserved[28];
};

#define NR_CTX_IMAGE_BYTES   512u
#define NR_CTX_RING_OFFSET   256u
#define NR_RING_ENTRIES      16u

#endif
