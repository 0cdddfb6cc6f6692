// =============================================================================
// nr_pkg.sv
// Shared configuration, wire formats and unit interfaces
// =============================================================================

package nr_pkg;

  // Each unit uses a part of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_qps;
    int unsigned num_slots;
    int unsigned ctx_ways;
    int unsigned ctx_misses;
    int unsigned park_depth;
    int unsigned num_cqs;
    int unsigned num_keys;
    int unsigned xlat_entries;
    int unsigned xlat_ways;
    int unsigned mpt_misses;
    int unsigned num_records;
    int unsigned num_sges;
    int unsigned rdat_entries;
    int unsigned rxbuf_bytes;
    int unsigned rx_answer_bytes;
    int unsigned rob_bytes;
    int unsigned txbuf_bytes;
    int unsigned rspbuf_bytes;
    int unsigned axi_ids;
    int unsigned num_gids;
    int unsigned num_pkeys;
    int unsigned num_sls;
    int unsigned tmr_levels;
    int unsigned tmr_buckets;
    int unsigned pace_buckets;
    int unsigned cmd_depth;
    int unsigned event_depth;
  } nr_cfg_t;

  localparam nr_cfg_t NR_CFG_DEFAULT = '{
      num_qps:         65536,
      num_slots:       2048,
      ctx_ways:        8,
      ctx_misses:      16,
      park_depth:      64,
      num_cqs:         1024,
      num_keys:        4096,
      xlat_entries:    1024,
      xlat_ways:       4,
      mpt_misses:      16,
      num_records:     1024,
      num_sges:        4096,
      rdat_entries:    256,
      rxbuf_bytes:     65536,
      rx_answer_bytes: 8192,
      rob_bytes:       49152,
      txbuf_bytes:     49152,
      rspbuf_bytes:    40960,
      axi_ids:         64,
      num_gids:        16,
      num_pkeys:       16,
      num_sls:         16,
      tmr_levels:      4,
      tmr_buckets:     64,
      pace_buckets:    64,
      cmd_depth:       8,
      event_depth:     16
  };

  // Layout build: same widths and behaviour, fewer entries
  localparam nr_cfg_t NR_CFG_REDUCED = '{
      num_qps:         65536,
      num_slots:       64,
      ctx_ways:        8,
      ctx_misses:      4,
      park_depth:      8,
      num_cqs:         16,
      num_keys:        64,
      xlat_entries:    64,
      xlat_ways:       4,
      mpt_misses:      4,
      num_records:     64,
      num_sges:        256,
      rdat_entries:    16,
      rxbuf_bytes:     8192,
      rx_answer_bytes: 8192,
      rob_bytes:       16384,
      txbuf_bytes:     8192,
      rspbuf_bytes:    8192,
      axi_ids:         16,
      num_gids:        4,
      num_pkeys:       4,
      num_sls:         16,
      tmr_levels:      4,
      tmr_buckets:     64,
      pace_buckets:    16,
      cmd_depth:       4,
      event_depth:     4
  };

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------

  // Interface widths are fixed at the shipped sizes. A reduced build keeps
  // them and uses fewer entries.
  localparam int unsigned QPN_W = 24;
  localparam int unsigned LQPN_W = 16;
  localparam int unsigned SLOT_W = 11;
  localparam int unsigned NUM_SLOTS_MAX = 2048;
  localparam int unsigned PSN_W = 24;
  localparam int unsigned MSN_W = 24;
  localparam int unsigned CQN_W = 10;
  localparam int unsigned KEY_W = 32;
  localparam int unsigned PD_W = 32;
  localparam int unsigned REC_W = 10;
  localparam int unsigned SGE_W = 12;
  localparam int unsigned RDAT_W = 8;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BYTES_W = 64;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned PLEN_W = 13;
  localparam int unsigned MLEN_W = 32;
  // RX buffer addresses keep the answer area flag in their top bit, two bits
  // above the largest shared ring, so that a consumer's offset arithmetic
  // past the end of a ring never reaches it.
  localparam int unsigned RXB_ADDR_W = 18;
  localparam int unsigned RXB_ANSWER_BIT = RXB_ADDR_W - 1;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned SL_W = 4;
  localparam int unsigned REG_ADDR_W = 20;
  localparam int unsigned VEC_W = 11;
  localparam int unsigned TMR_CODE_W = 5;
  localparam int unsigned STAT_W = 32;
  // Free-running answer counts only need to exceed the answers the path
  // from nr_pkt to the tracker can hold
  localparam int unsigned ANSWER_COUNT_W = 16;

  typedef logic [SLOT_W-1:0] nr_slot_t;
  typedef logic [PSN_W-1:0] nr_psn_t;
  typedef logic [ANSWER_COUNT_W-1:0] nr_answer_count_t;
  typedef logic [QPN_W-1:0] nr_qpn_t;
  typedef logic [LQPN_W-1:0] nr_lqpn_t;
  typedef logic [ADDR_W-1:0] nr_addr_t;
  typedef logic [DATA_W-1:0] nr_data_t;
  typedef logic [BYTES_W-1:0] nr_keep_t;
  typedef logic [REC_W-1:0] nr_rec_t;
  typedef logic [TAG_W-1:0] nr_tag_t;
  typedef logic [IDX_W-1:0] nr_idx_t;
  typedef logic [CQN_W-1:0] nr_cqn_t;

  // ---------------------------------------------------------------------------
  // Wire format: RoCE v2 framing
  // ---------------------------------------------------------------------------

  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86dd;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [15:0] UDP_PORT_ROCEV2 = 16'd4791;
  localparam logic [3:0] BTH_TVER = 4'd0;
  localparam logic [15:0] PKEY_DEFAULT = 16'hffff;

  // Header lengths in bytes
  localparam int unsigned ETH_HDR_LEN = 14;
  localparam int unsigned VLAN_TAG_LEN = 4;
  localparam int unsigned IPV4_HDR_LEN = 20;
  localparam int unsigned IPV6_HDR_LEN = 40;
  localparam int unsigned UDP_HDR_LEN = 8;
  localparam int unsigned BTH_LEN = 12;
  localparam int unsigned RETH_LEN = 16;
  localparam int unsigned AETH_LEN = 4;
  localparam int unsigned ATOMIC_ETH_LEN = 28;
  localparam int unsigned ATOMIC_ACK_ETH_LEN = 8;
  localparam int unsigned IMMDT_LEN = 4;
  localparam int unsigned ICRC_LEN = 4;

  // RC opcodes, BTH byte 0 (transport 3'b000)
  typedef enum logic [7:0] {
    OP_SEND_FIRST       = 8'h00,
    OP_SEND_MIDDLE      = 8'h01,
    OP_SEND_LAST        = 8'h02,
    OP_SEND_LAST_IMM    = 8'h03,
    OP_SEND_ONLY        = 8'h04,
    OP_SEND_ONLY_IMM    = 8'h05,
    OP_WRITE_FIRST      = 8'h06,
    OP_WRITE_MIDDLE     = 8'h07,
    OP_WRITE_LAST       = 8'h08,
    OP_WRITE_LAST_IMM   = 8'h09,
    OP_WRITE_ONLY       = 8'h0a,
    OP_WRITE_ONLY_IMM   = 8'h0b,
    OP_READ_REQ         = 8'h0c,
    OP_READ_RSP_FIRST   = 8'h0d,
    OP_READ_RSP_MIDDLE  = 8'h0e,
    OP_READ_RSP_LAST    = 8'h0f,
    OP_READ_RSP_ONLY    = 8'h10,
    OP_ACK              = 8'h11,
    OP_ATOMIC_ACK       = 8'h12,
    OP_CMP_SWAP         = 8'h13,
    OP_FETCH_ADD        = 8'h14,
    OP_SEND_LAST_INV    = 8'h16,
    OP_SEND_ONLY_INV    = 8'h17
  } nr_opcode_e;

  // BTH, 12 bytes, first field first on the wire
  typedef struct packed {
    logic [7:0]       opcode;
    logic             se;
    logic             mig;
    logic [1:0]       pad_count;
    logic [3:0]       tver;
    logic [15:0]      pkey;
    logic             fecn;
    logic             becn;
    logic [5:0]       resv6;
    logic [QPN_W-1:0] dest_qp;
    logic             ack_req;
    logic [6:0]       resv7;
    logic [PSN_W-1:0] psn;
  } nr_bth_t;

  typedef struct packed {
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] dma_len;
  } nr_reth_t;

  typedef struct packed {
    logic [7:0]       syndrome;
    logic [MSN_W-1:0] msn;
  } nr_aeth_t;

  typedef struct packed {
    logic [63:0] va;
    logic [31:0] rkey;
    logic [63:0] swap_add;
    logic [63:0] compare;
  } nr_atomic_eth_t;

  // AETH syndrome: bit 7 zero, bits 6:5 type, bits 4:0 credit, timer or code
  localparam logic [1:0] AETH_TYPE_ACK = 2'b00;
  localparam logic [1:0] AETH_TYPE_RNR = 2'b01;
  localparam logic [1:0] AETH_TYPE_NAK = 2'b11;
  localparam logic [4:0] AETH_CREDIT_INVALID = 5'b11111;
  localparam logic [4:0] NAK_PSN_SEQ_ERROR = 5'd0;
  localparam logic [4:0] NAK_INVALID_REQUEST = 5'd1;
  localparam logic [4:0] NAK_REMOTE_ACCESS = 5'd2;
  localparam logic [4:0] NAK_REMOTE_OP = 5'd3;
  localparam logic [4:0] NAK_INVALID_RD_REQUEST = 5'd4;

  // Path MTU codes as in the IBA (256 << (code - 1))
  typedef enum logic [2:0] {
    MTU_256  = 3'd1,
    MTU_512  = 3'd2,
    MTU_1024 = 3'd3,
    MTU_2048 = 3'd4,
    MTU_4096 = 3'd5
  } nr_mtu_e;

  // ---------------------------------------------------------------------------
  // Software formats: QP state, work requests, completions
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    QPS_RESET = 3'd0,
    QPS_INIT  = 3'd1,
    QPS_RTR   = 3'd2,
    QPS_RTS   = 3'd3,
    QPS_SQD   = 3'd4,
    QPS_SQE   = 3'd5,
    QPS_ERR   = 3'd6
  } nr_qp_state_e;

  typedef enum logic [1:0] {
    MIG_MIGRATED = 2'd0,
    MIG_REARM    = 2'd1,
    MIG_ARMED    = 2'd2
  } nr_mig_state_e;

  // Access flags (QP enables and memory key rights)
  localparam int unsigned ACC_LOCAL_WRITE = 0;
  localparam int unsigned ACC_REMOTE_WRITE = 1;
  localparam int unsigned ACC_REMOTE_READ = 2;
  localparam int unsigned ACC_REMOTE_ATOMIC = 3;

  // Send WQE opcodes
  typedef enum logic [7:0] {
    WQE_SEND      = 8'd0,
    WQE_SEND_IMM  = 8'd1,
    WQE_WRITE     = 8'd2,
    WQE_WRITE_IMM = 8'd3,
    WQE_READ      = 8'd4,
    WQE_CMP_SWAP  = 8'd5,
    WQE_FETCH_ADD = 8'd6
  } nr_wqe_op_e;

  localparam int unsigned WQE_FLAG_SIGNALED = 0;
  localparam int unsigned WQE_FLAG_SOLICITED = 1;
  localparam int unsigned WQE_FLAG_FENCE = 2;

  // Send WQE: control at byte 0, remote at 16, atomic at 32, data from 48
  localparam int unsigned WQE_DATA_OFFSET = 48;
  localparam int unsigned MAX_SGE = 16;

  // Immediate data as the ImmDt bytes, element 0 first on the wire
  typedef logic [IMMDT_LEN-1:0][7:0] nr_immdt_t;

  typedef struct packed {
    logic [63:0] wr_id;
    nr_immdt_t   imm;
    logic [7:0]  reserved;
    logic [7:0]  num_sge;
    logic [7:0]  flags;
    logic [7:0]  opcode;
  } nr_wqe_ctrl_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [31:0] rkey;
    logic [63:0] raddr;
  } nr_wqe_remote_t;

  typedef struct packed {
    logic [63:0] compare;
    logic [63:0] swap_add;
  } nr_wqe_atomic_t;

  typedef struct packed {
    logic [31:0] lkey;
    logic [31:0] length;
    logic [63:0] addr;
  } nr_sge_t;

  // Receive WQE: control at byte 0, data from 16
  localparam int unsigned RWQE_DATA_OFFSET = 16;

  typedef struct packed {
    logic [55:0] reserved;
    logic [7:0]  num_sge;
    logic [63:0] wr_id;
  } nr_rwqe_ctrl_t;

  // Completion status and opcodes
  typedef enum logic [7:0] {
    WC_SUCCESS           = 8'd0,
    WC_LOC_LEN_ERR       = 8'd1,
    WC_LOC_QP_OP_ERR     = 8'd2,
    WC_LOC_PROT_ERR      = 8'd4,
    WC_WR_FLUSH_ERR      = 8'd5,
    WC_BAD_RESP_ERR      = 8'd7,
    WC_LOC_ACCESS_ERR    = 8'd8,
    WC_REM_INV_REQ_ERR   = 8'd9,
    WC_REM_ACCESS_ERR    = 8'd10,
    WC_REM_OP_ERR        = 8'd11,
    WC_RETRY_EXC_ERR     = 8'd12,
    WC_RNR_RETRY_EXC_ERR = 8'd13
  } nr_wc_status_e;

  typedef enum logic [7:0] {
    WC_OP_SEND          = 8'd0,
    WC_OP_RDMA_WRITE    = 8'd1,
    WC_OP_RDMA_READ     = 8'd2,
    WC_OP_COMP_SWAP     = 8'd3,
    WC_OP_FETCH_ADD     = 8'd4,
    WC_OP_RECV          = 8'd128,
    WC_OP_RECV_RDMA_IMM = 8'd129
  } nr_wc_opcode_e;

  localparam int unsigned CQE_FLAG_IMM = 0;
  localparam int unsigned CQE_FLAG_OWNER = 7;

  // CQE, 64 bytes, byte 0 at the LSB
  typedef struct packed {
    logic [7:0]        flags;
    logic [7:0]        status;
    logic [7:0]        opcode;
    logic [7:0]        reserved0;
    logic [191:0]      reserved1;
    logic [63:0]       reserved2;
    logic [15:0]       reserved3;
    logic [IDX_W-1:0]  wqe_index;
    logic [31:0]       src_qp;
    logic [31:0]       qpn;
    nr_immdt_t         imm;
    logic [31:0]       byte_len;
    logic [63:0]       wr_id;
  } nr_cqe_t;

  // ---------------------------------------------------------------------------
  // QP context image in host memory
  // ---------------------------------------------------------------------------

  // 512 bytes per QP at CTX_BASE + QPN * 512. Bytes 0 to 255 are the context,
  // bytes 256 to 511 the responder's Read/Atomic ring. Every struct below is
  // one 64-byte line with byte 0 at the LSB, and byte arrays in wire order.
  localparam int unsigned CTX_IMAGE_BYTES = 512;
  localparam int unsigned CTX_BYTES = 256;
  localparam int unsigned CTX_RING_OFFSET = 256;
  localparam int unsigned CTX_LINE_ATTR = 0;
  localparam int unsigned CTX_LINE_PATH = 1;
  localparam int unsigned CTX_LINE_ALT_PATH = 2;
  localparam int unsigned CTX_LINE_DYN = 3;

  typedef struct packed {
    logic [127:0]     reserved1;
    logic [7:0]       reserved0;
    logic [7:0]       path_mig_state;
    logic [7:0]       max_dest_rd_atomic;
    logic [7:0]       max_rd_atomic;
    logic [7:0]       flags;
    logic [7:0]       access;
    logic [3:0]       rq_log_stride;
    logic [3:0]       rq_log_depth;
    logic [3:0]       sq_log_stride;
    logic [3:0]       sq_log_depth;
    logic [63:0]      rq_base;
    logic [63:0]      sq_base;
    logic [15:0]      rcq;
    logic [15:0]      scq;
    logic [PD_W-1:0]  pd;
    logic [7:0]       min_rnr_timer;
    logic [PSN_W-1:0] rq_psn;
    logic [3:0]       rnr_retry;
    logic [3:0]       retry_cnt;
    logic [PSN_W-1:0] sq_psn;
    logic [7:0]       pmtu;
    logic [QPN_W-1:0] dest_qpn;
    logic [7:0]       state;
    logic [QPN_W-1:0] qpn;
  } nr_qp_attr_t;

  localparam int unsigned QP_FLAG_SIG_ALL = 0;

  typedef struct packed {
    logic [223:0]     reserved;
    logic [15:0]      pkey_index;
    logic [7:0]       timeout;
    logic [7:0]       static_rate;
    logic [3:0]       reserved_sl;
    logic [3:0]       sl;
    logic [7:0]       sgid_index;
    logic [7:0]       hop_limit;
    logic [7:0]       tclass;
    logic [11:0]      reserved_fl;
    logic [19:0]      flow_label;
    logic [15:0][7:0] dgid;
    logic             vlan_valid;
    logic [2:0]       vlan_pcp;
    logic [11:0]      vlan_id;
    logic [5:0][7:0]  dmac;
  } nr_path_t;

  typedef struct packed {
    logic [95:0]      reserved5;
    logic [7:0]       reserved4;
    logic [7:0]       ring_count;
    logic [7:0]       ring_tail;
    logic [7:0]       ring_head;
    logic [31:0]      write_remaining;
    logic [31:0]      write_rkey;
    logic [63:0]      write_va;
    logic [31:0]      reserved3;
    logic [31:0]      recv_offset;
    logic [7:0]       reserved2;
    logic [MSN_W-1:0] msn;
    logic [7:0]       resp_flags;
    logic [PSN_W-1:0] epsn;
    logic [15:0]      rq_ci;
    logic [15:0]      rq_pi;
    logic [7:0]       reserved1;
    logic [PSN_W-1:0] una_psn;
    logic [7:0]       reserved0;
    logic [PSN_W-1:0] next_psn;
    logic [15:0]      sq_ci;
    logic [15:0]      sq_pi;
  } nr_qp_dyn_t;

  localparam int unsigned RESP_FLAG_NAK_SENT = 0;
  localparam int unsigned RESP_FLAG_SEND_IN_PROGRESS = 1;
  localparam int unsigned RESP_FLAG_WRITE_IN_PROGRESS = 2;

  typedef struct packed {
    nr_qp_dyn_t  dyn;
    nr_path_t    alt_path;
    nr_path_t    path;
    nr_qp_attr_t attr;
  } nr_qpc_t;

  // Read/Atomic ring entry, 16 entries of 16 bytes after the context
  typedef struct packed {
    logic [63:0]      orig_value;
    logic [7:0]       reserved;
    logic [PSN_W-1:0] last_psn;
    logic             valid;
    logic [6:0]       atomic;
    logic [PSN_W-1:0] first_psn;
  } nr_ring_entry_t;

  localparam int unsigned RING_ENTRIES = 16;

  // MODIFY_QP attribute mask, bit positions as in the verbs interface
  localparam int unsigned ATTR_STATE = 0;
  localparam int unsigned ATTR_CUR_STATE = 1;
  localparam int unsigned ATTR_ACCESS_FLAGS = 3;
  localparam int unsigned ATTR_PKEY_INDEX = 4;
  localparam int unsigned ATTR_AV = 7;
  localparam int unsigned ATTR_PATH_MTU = 8;
  localparam int unsigned ATTR_TIMEOUT = 9;
  localparam int unsigned ATTR_RETRY_CNT = 10;
  localparam int unsigned ATTR_RNR_RETRY = 11;
  localparam int unsigned ATTR_RQ_PSN = 12;
  localparam int unsigned ATTR_MAX_QP_RD_ATOMIC = 13;
  localparam int unsigned ATTR_ALT_PATH = 14;
  localparam int unsigned ATTR_MIN_RNR_TIMER = 15;
  localparam int unsigned ATTR_SQ_PSN = 16;
  localparam int unsigned ATTR_MAX_DEST_RD_ATOMIC = 17;
  localparam int unsigned ATTR_PATH_MIG_STATE = 18;
  localparam int unsigned ATTR_DEST_QPN = 20;
  localparam int unsigned ATTR_MASK_W = 32;

  typedef logic [ATTR_MASK_W-1:0] nr_attr_mask_t;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  typedef enum logic [7:0] {
    CMD_NOP        = 8'd0,
    CMD_CREATE_QP  = 8'd1,
    CMD_MODIFY_QP  = 8'd2,
    CMD_QUERY_QP   = 8'd3,
    CMD_DESTROY_QP = 8'd4,
    CMD_CREATE_CQ  = 8'd5,
    CMD_DESTROY_CQ = 8'd6,
    CMD_REG_MR     = 8'd7,
    CMD_DEREG_MR   = 8'd8
  } nr_cmd_op_e;

  typedef enum logic [7:0] {
    CMD_OK            = 8'd0,
    CMD_BAD_OPCODE    = 8'd1,
    CMD_BAD_STATE     = 8'd2,
    CMD_BAD_MASK      = 8'd3,
    CMD_BAD_PARAM     = 8'd4,
    CMD_BUSY          = 8'd5,
    CMD_BAD_RESOURCE  = 8'd6,
    CMD_HOST_ERROR    = 8'd7
  } nr_cmd_status_e;

  localparam int unsigned MAILBOX_WORDS = 32;

  // Async events
  typedef enum logic [3:0] {
    EV_QP_ERROR     = 4'd1,
    EV_PATH_MIG     = 4'd2,
    EV_SQ_DRAINED   = 4'd3,
    EV_CQ_ERROR     = 4'd4,
    EV_CMD_DONE     = 4'd5,
    EV_PATH_MIG_ERR = 4'd6,
    EV_FLUSH_DONE   = 4'd7,
    EV_DEV_FATAL    = 4'd8
  } nr_event_e;

  // ---------------------------------------------------------------------------
  // Register map (AXI4-Lite byte addresses)
  // ---------------------------------------------------------------------------

  localparam logic [REG_ADDR_W-1:0] REG_ID = 20'h0_0000;
  localparam logic [REG_ADDR_W-1:0] REG_CAPS = 20'h0_0004;
  localparam logic [REG_ADDR_W-1:0] REG_CTRL = 20'h0_0008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 20'h0_000c;
  localparam logic [REG_ADDR_W-1:0] REG_CTX_BASE_LO = 20'h0_0010;
  localparam logic [REG_ADDR_W-1:0] REG_CTX_BASE_HI = 20'h0_0014;
  localparam logic [REG_ADDR_W-1:0] REG_ACKREQ_PERIOD = 20'h0_0018;
  localparam logic [REG_ADDR_W-1:0] REG_ACK_TICK = 20'h0_001c;
  localparam logic [REG_ADDR_W-1:0] REG_RNR_TICK = 20'h0_0020;
  localparam logic [REG_ADDR_W-1:0] REG_PACE_TICK = 20'h0_0024;
  localparam logic [REG_ADDR_W-1:0] REG_LOCAL_MAC_LO = 20'h0_0028;
  localparam logic [REG_ADDR_W-1:0] REG_LOCAL_MAC_HI = 20'h0_002c;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT_VECTOR = 20'h0_0030;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT = 20'h0_0034;
  localparam logic [REG_ADDR_W-1:0] REG_EVENT_COUNT = 20'h0_0038;

  // Command mailbox and completion
  localparam logic [REG_ADDR_W-1:0] REG_MAILBOX = 20'h0_0100;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_SUBMIT = 20'h0_0180;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_RESULT = 20'h0_0184;
  localparam logic [REG_ADDR_W-1:0] REG_CMD_FREE = 20'h0_0188;
  localparam logic [REG_ADDR_W-1:0] REG_QUERY_DATA = 20'h0_0400;

  // Doorbells
  localparam logic [REG_ADDR_W-1:0] REG_SQ_DOORBELL = 20'h0_1000;
  localparam logic [REG_ADDR_W-1:0] REG_RQ_DOORBELL = 20'h0_1004;
  localparam logic [REG_ADDR_W-1:0] REG_CQ_DOORBELL = 20'h0_1008;

  // Tables written through the register port
  localparam logic [REG_ADDR_W-1:0] REG_GID_TABLE = 20'h0_2000;
  localparam logic [REG_ADDR_W-1:0] REG_PKEY_TABLE = 20'h0_2400;
  localparam logic [REG_ADDR_W-1:0] REG_ACK_TIMER_TABLE = 20'h0_2800;
  localparam logic [REG_ADDR_W-1:0] REG_RNR_TIMER_TABLE = 20'h0_2880;
  localparam logic [REG_ADDR_W-1:0] REG_SL_QUANTUM = 20'h0_2900;
  localparam logic [REG_ADDR_W-1:0] REG_RATE_TABLE = 20'h0_2a00;
  localparam logic [REG_ADDR_W-1:0] REG_COUNTERS = 20'h0_3000;

  localparam int unsigned GID_ENTRY_BYTES = 32;

  // Table write broadcast from the register file to the owning unit
  typedef struct packed {
    logic [REG_ADDR_W-1:0] addr;
    logic [31:0]           data;
  } nr_tbl_wr_t;

  // Scalar registers seen by every unit
  typedef struct packed {
    logic [ADDR_W-1:0] ctx_base;
    logic [15:0]       ackreq_period;
    logic [31:0]       ack_tick;
    logic [31:0]       rnr_tick;
    logic [31:0]       pace_tick;
    logic [47:0]       local_mac;
  } nr_csr_t;

  // Counter block: NUM_COUNTERS words, each unit owns a range
  localparam int unsigned NUM_COUNTERS = 64;
  localparam int unsigned CNT_PKT_BASE = 0;
  localparam int unsigned CNT_PKT_NUM = 16;
  localparam int unsigned CNT_CTX_BASE = 16;
  localparam int unsigned CNT_CTX_NUM = 8;
  localparam int unsigned CNT_RSP_BASE = 24;
  localparam int unsigned CNT_RSP_NUM = 8;
  localparam int unsigned CNT_RTX_BASE = 32;
  localparam int unsigned CNT_RTX_NUM = 8;
  localparam int unsigned CNT_CQ_BASE = 40;
  localparam int unsigned CNT_CQ_NUM = 4;
  localparam int unsigned CNT_DMA_BASE = 44;
  localparam int unsigned CNT_DMA_NUM = 4;
  localparam int unsigned CNT_MPT_BASE = 48;
  localparam int unsigned CNT_MPT_NUM = 4;

  // ---------------------------------------------------------------------------
  // Context slices
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SLICE_FILL   = 2'd0,
    SLICE_MODIFY = 2'd1,
    SLICE_READ   = 2'd2,
    SLICE_FREE   = 2'd3
  } nr_slice_op_e;

  // FILL loads a slice from an image, MODIFY applies the fields under the
  // attribute mask (and a state change) in the unit's pipeline order, READ
  // returns the unit's own fields, FREE marks the slot empty.
  // A FILL with sq_deferred set carries a producer index that was deferred
  // for a pinned set. nr_sched keeps it without queueing the QP until a
  // doorbell answer wakes the slot.
  typedef struct packed {
    nr_slice_op_e  op;
    nr_slot_t      slot;
    nr_attr_mask_t mask;
    logic          sq_deferred;
    nr_qpc_t       qpc;
  } nr_slice_req_t;

  typedef struct packed {
    nr_slot_t slot;
    nr_qpc_t  qpc;
  } nr_slice_rsp_t;

  // Slice owners on the slice bus, and holders of a slot's pin
  typedef enum int unsigned {
    SLICE_PKT   = 0,
    SLICE_SCHED = 1,
    SLICE_REQ   = 2,
    SLICE_RTX   = 3,
    SLICE_RSP   = 4,
    SLICE_RDAT  = 5,
    SLICE_UNITS = 6
  } nr_slice_unit_e;

  typedef enum int unsigned {
    HOLD_SCHED   = 0,
    HOLD_REQ     = 1,
    HOLD_RTX     = 2,
    HOLD_TMR     = 3,
    HOLD_RSP     = 4,
    HOLD_RDAT    = 5,
    HOLD_UNITS   = 6
  } nr_holder_e;

  localparam int unsigned NUM_SLICE_UNITS = SLICE_UNITS;
  localparam int unsigned NUM_HOLDERS = HOLD_UNITS;

  // Unit events arriving at nr_cmd
  typedef enum int unsigned {
    UEV_SRC_RTX = 0,
    UEV_SRC_RSP = 1,
    UEV_SRC_CQ  = 2,
    UEV_SRC_CTX = 3,
    UEV_SOURCES = 4
  } nr_uevent_src_e;

  localparam int unsigned NUM_UEV_SRC = UEV_SOURCES;

  // Completion sources at nr_cq, and RX buffer releases at nr_pkt
  localparam int unsigned CQ_SRC_RTX = 0;
  localparam int unsigned CQ_SRC_RSP = 1;
  localparam int unsigned NUM_CQ_SRC = 2;
  localparam int unsigned RXB_FREE_CTX = 0;
  localparam int unsigned RXB_FREE_RSP = 1;
  localparam int unsigned RXB_FREE_RTX = 2;
  localparam int unsigned NUM_RXB_FREE = 3;

  // ---------------------------------------------------------------------------
  // Context lookup
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    LOOKUP_HIT      = 2'd0,
    LOOKUP_DEFERRED = 2'd1,
    LOOKUP_BUSY     = 2'd2,
    LOOKUP_INVALID  = 2'd3
  } nr_lookup_status_e;

  // Doorbell lookup (nr_sched): a deferred doorbell was written to the image
  typedef struct packed {
    nr_lqpn_t qpn;
    nr_idx_t  pi;
  } nr_db_lookup_req_t;

  // wake: an unasked hit that queues the QP on the producer index already
  // in its slice, and carries no index of its own
  typedef struct packed {
    nr_lookup_status_e status;
    logic              wake;
    nr_slot_t          slot;
    nr_lqpn_t          qpn;
    nr_idx_t           pi;
  } nr_db_lookup_rsp_t;

  typedef enum logic [2:0] {
    CTXCMD_CREATE  = 3'd0,
    CTXCMD_MODIFY  = 3'd1,
    CTXCMD_QUERY   = 3'd2,
    CTXCMD_DESTROY = 3'd3,
    CTXCMD_RQ_DB   = 3'd4
  } nr_ctx_cmd_op_e;

  typedef struct packed {
    nr_ctx_cmd_op_e op;
    nr_lqpn_t       qpn;
    nr_attr_mask_t  mask;
    nr_idx_t        rq_pi;
    nr_qpc_t        qpc;
  } nr_ctx_cmd_req_t;

  // host_error: the context image of the QP could not be read
  typedef struct packed {
    nr_lookup_status_e status;
    logic              host_error;
    nr_slot_t          slot;
    nr_qpc_t           qpc;
  } nr_ctx_cmd_rsp_t;

  // ---------------------------------------------------------------------------
  // Receive descriptors
  // ---------------------------------------------------------------------------

  // Parsed headers of one good packet. RETH and AtomicETH share va and rkey,
  // and the AtomicAckETH original value travels in swap_add.
  typedef struct packed {
    logic [7:0]            opcode;
    logic                  se;
    logic                  mig;
    logic [1:0]            pad_count;
    logic [15:0]           pkey;
    logic                  fecn;
    logic                  becn;
    nr_qpn_t               dest_qp;
    logic                  ack_req;
    nr_psn_t               psn;
    logic [63:0]           va;
    logic [31:0]           rkey;
    logic [31:0]           dma_len;
    logic [7:0]            syndrome;
    logic [MSN_W-1:0]      msn;
    logic [63:0]           swap_add;
    logic [63:0]           compare;
    nr_immdt_t             imm;
    logic                  ipv6;
    logic [15:0][7:0]      src_ip;
    logic [3:0]            gid_index;
    logic [RXB_ADDR_W-1:0] rxb_addr;
    logic [PLEN_W-1:0]     pay_len;
  } nr_rx_desc_t;

  typedef enum logic {
    RX_PKT   = 1'b0,
    RX_RQ_DB = 1'b1
  } nr_rx_kind_e;

  // After lookup: the slot, and for an RQ doorbell the producer index
  typedef struct packed {
    nr_rx_kind_e kind;
    nr_slot_t    slot;
    nr_idx_t     rq_pi;
    nr_rx_desc_t desc;
  } nr_rx_slot_desc_t;

  // RX buffer release and read (byte address modulo the buffer size)
  typedef struct packed {
    logic [RXB_ADDR_W-1:0] addr;
    logic [PLEN_W-1:0]     len;
  } nr_rxb_span_t;

  // ---------------------------------------------------------------------------
  // Transmit descriptors
  // ---------------------------------------------------------------------------

  // One packet for nr_pkt. The path fields come from the nr_pkt slice by slot.
  // Payload follows on the lane's data channel when pay_len is not zero.
  typedef struct packed {
    nr_slot_t          slot;
    logic [7:0]        opcode;
    logic              se;
    logic              ack_req;
    nr_psn_t           psn;
    logic [63:0]       va;
    logic [31:0]       rkey;
    logic [31:0]       dma_len;
    logic [7:0]        syndrome;
    logic [MSN_W-1:0]  msn;
    logic [63:0]       swap_add;
    logic [63:0]       compare;
    nr_immdt_t         imm;
    logic [PLEN_W-1:0] pay_len;
  } nr_tx_desc_t;

  typedef struct packed {
    nr_data_t data;
    logic     last;
  } nr_beat_t;

  // ---------------------------------------------------------------------------
  // DMA clients
  // ---------------------------------------------------------------------------

  typedef enum int unsigned {
    DMA_RD_CTX     = 0,
    DMA_RD_CMD     = 1,
    DMA_RD_MPT     = 2,
    DMA_RD_WQE     = 3,
    DMA_RD_GATHER  = 4,
    DMA_RD_RESTART = 5,
    DMA_RD_RWQE    = 6,
    DMA_RD_RDAT    = 7,
    DMA_RD_RING    = 8,
    DMA_RD_CLIENTS = 9
  } nr_dma_rd_client_e;

  typedef enum int unsigned {
    DMA_WR_CTX     = 0,
    DMA_WR_CMD     = 1,
    DMA_WR_PLACE   = 2,
    DMA_WR_RPLACE  = 3,
    DMA_WR_CQE     = 4,
    DMA_WR_RING    = 5,
    DMA_WR_CLIENTS = 6
  } nr_dma_wr_client_e;

  localparam int unsigned NUM_DMA_RD = DMA_RD_CLIENTS;
  localparam int unsigned NUM_DMA_WR = DMA_WR_CLIENTS;

  // A read of up to 4,096 bytes. Data returns in request order per client,
  // realigned so that the byte at addr is byte 0 of the first beat, with
  // bytes past len zero.
  // The epoch is that of the translation the address came from (zero for
  // clients that use no translation).
  typedef struct packed {
    nr_addr_t          addr;
    logic [PLEN_W-1:0] len;
    logic              epoch;
    nr_tag_t           tag;
  } nr_dma_rd_req_t;

  typedef struct packed {
    nr_data_t data;
    logic     last;
    nr_tag_t  tag;
    logic     error;
  } nr_dma_rd_data_t;

  // A write of up to 4,096 bytes. Inline data comes on the client's write data
  // channel starting at byte 0 of the first beat. An RX buffer source is read
  // by nr_dma from rxb_addr. Inline bytes with keep low are not written,
  // which a context writeback uses to leave the alternate path alone.
  typedef struct packed {
    nr_addr_t              addr;
    logic [PLEN_W-1:0]     len;
    logic                  from_rxb;
    logic [RXB_ADDR_W-1:0] rxb_addr;
    logic                  epoch;
    nr_tag_t               tag;
  } nr_dma_wr_req_t;

  typedef struct packed {
    nr_data_t data;
    nr_keep_t keep;
    logic     last;
  } nr_dma_wr_data_t;

  typedef struct packed {
    nr_tag_t tag;
    logic    error;
  } nr_dma_wr_done_t;

  typedef enum logic [1:0] {
    ATOMIC_CMP_SWAP  = 2'd0,
    ATOMIC_FETCH_ADD = 2'd1
  } nr_atomic_op_e;

  // Operands and result in host byte order
  typedef struct packed {
    nr_atomic_op_e op;
    nr_addr_t      addr;
    logic [63:0]   swap_add;
    logic [63:0]   compare;
    logic          epoch;
    nr_tag_t       tag;
  } nr_dma_atomic_req_t;

  typedef struct packed {
    logic [63:0] orig_value;
    nr_tag_t     tag;
    logic        error;
  } nr_dma_atomic_rsp_t;

  // ---------------------------------------------------------------------------
  // Memory keys and translation
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PAGE_4K = 2'd0,
    PAGE_2M = 2'd1,
    PAGE_1G = 2'd2
  } nr_page_size_e;

  typedef struct packed {
    logic          valid;
    logic [7:0]    variant;
    logic [PD_W-1:0] pd;
    logic [3:0]    access;
    nr_page_size_e page_size;
    logic [63:0]   base_va;
    logic [63:0]   length;
    logic [63:0]   pt_base;
  } nr_mr_entry_t;

  typedef enum logic {
    MR_REG   = 1'b0,
    MR_DEREG = 1'b1
  } nr_mr_op_e;

  typedef struct packed {
    nr_mr_op_e    op;
    logic [31:0]  key;
    nr_mr_entry_t entry;
  } nr_mr_cmd_t;

  typedef struct packed {
    logic [31:0] key;
    logic        error;
  } nr_mr_done_t;

  typedef enum int unsigned {
    XLAT_GATHER  = 0,
    XLAT_RESTART = 1,
    XLAT_PLACE   = 2,
    XLAT_RPLACE  = 3,
    XLAT_RDAT    = 4,
    XLAT_CLIENTS = 5
  } nr_xlat_client_e;

  localparam int unsigned NUM_XLAT = XLAT_CLIENTS;

  // A request covers any length and returns one piece per page or 4 KB
  // boundary, in order for the client (for XLAT_PLACE, for the client and slot).
  typedef struct packed {
    nr_slot_t        slot;
    logic [31:0]     key;
    logic [PD_W-1:0] pd;
    logic [3:0]      access;
    logic [63:0]     va;
    logic [MLEN_W-1:0] len;
    nr_tag_t         tag;
  } nr_xlat_req_t;

  typedef enum logic [2:0] {
    XLAT_OK         = 3'd0,
    XLAT_BAD_KEY    = 3'd1,
    XLAT_BAD_PD     = 3'd2,
    XLAT_BAD_BOUNDS = 3'd3,
    XLAT_BAD_ACCESS = 3'd4,
    XLAT_BAD_PTE    = 3'd5
  } nr_xlat_status_e;

  typedef struct packed {
    nr_slot_t          slot;
    nr_addr_t          pa;
    logic [PLEN_W-1:0] len;
    logic              last;
    nr_xlat_status_e   status;
    logic              epoch;
    nr_tag_t           tag;
  } nr_xlat_rsp_t;

  // Bytes of translated pieces that a client drops without a host access,
  // split by the epoch of each piece
  typedef struct packed {
    logic [1:0][PLEN_W-1:0] len;
  } nr_xlat_release_t;

  // ---------------------------------------------------------------------------
  // Scheduler and requester
  // ---------------------------------------------------------------------------

  typedef struct packed {
    nr_lqpn_t qpn;
    nr_idx_t  pi;
  } nr_sq_db_t;

  // A paced grant takes one packet of a message of several packets
  typedef struct packed {
    nr_slot_t    slot;
    nr_idx_t     pi;
    logic [31:0] quantum;
    logic        paced;
  } nr_grant_t;

  typedef enum logic [2:0] {
    GRANT_SQ_EMPTY   = 3'd0,
    GRANT_QUANTUM    = 3'd1,
    GRANT_RD_LIMIT   = 3'd2,
    GRANT_NO_RECORD  = 3'd3,
    GRANT_RESTARTING = 3'd4,
    GRANT_STOPPED    = 3'd5,
    GRANT_PSN_WINDOW = 3'd6,
    GRANT_RNR_WAIT   = 3'd7
  } nr_grant_reason_e;

  // The quantum left is two's complement and goes negative when the last
  // message of the grant overran it. A return with park_only set ends no
  // grant: it reports an RNR rewind of a QP that held none, with the fetch
  // index moved back and the reason GRANT_RNR_WAIT. msg_open is set when a
  // paced grant ended inside a message, whose WQE is then at fetch_index.
  typedef struct packed {
    nr_slot_t         slot;
    nr_idx_t          fetch_index;
    nr_grant_reason_e reason;
    logic             park_only;
    logic             msg_open;
    logic [31:0]      quantum_left;
  } nr_grant_ret_t;

  // Scheduler slot phases and the grant modes that follow from QP state
  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_QUEUED,
    PHASE_GRANTED,
    PHASE_WAITING
  } nr_sched_phase_e;

  typedef enum logic [1:0] {
    SCHED_STOP,
    SCHED_RUN,
    SCHED_FLUSH
  } nr_sched_mode_e;

  // WAKE_RNR_EXPIRED ends the RNR wait that a GRANT_RNR_WAIT return parked
  typedef enum logic [2:0] {
    WAKE_CREDIT      = 3'd0,
    WAKE_RECORD      = 3'd1,
    WAKE_RESTART     = 3'd2,
    WAKE_WINDOW      = 3'd3,
    WAKE_RNR_EXPIRED = 3'd4
  } nr_wake_reason_e;

  typedef struct packed {
    nr_slot_t        slot;
    nr_wake_reason_e reason;
  } nr_wake_t;

  // ---------------------------------------------------------------------------
  // Tracker records
  // ---------------------------------------------------------------------------

  // Written by nr_req for each accepted WQE, followed by num_sge SGE beats on
  // the SGE channel. A flush record sends nothing and completes with its own
  // status: WR_FLUSH_ERR for a flushed WR, or the error of a WR that failed in
  // nr_req (WQE read, gather, key check), which also moves the QP to Error.
  typedef struct packed {
    nr_slot_t          slot;
    logic [63:0]       wr_id;
    nr_idx_t           wqe_index;
    logic [7:0]        opcode;
    logic              signaled;
    logic              solicited;
    logic              fence;
    logic              flush;
    nr_wc_status_e     status;
    nr_immdt_t         imm;
    logic [63:0]       raddr;
    logic [31:0]       rkey;
    logic [63:0]       swap_add;
    logic [63:0]       compare;
    logic [MLEN_W-1:0] length;
    nr_psn_t           first_psn;
    nr_psn_t           num_psn;
    logic [4:0]        num_sge;
  } nr_rec_hdr_t;

  // A message that would take the PSNs outstanding past half the PSN space
  // is refused with REC_PSN_WINDOW and woken by WAKE_WINDOW.
  typedef enum logic [2:0] {
    REC_OK         = 3'd0,
    REC_NO_CREDIT  = 3'd1,
    REC_NO_RECORD  = 3'd2,
    REC_STOPPED    = 3'd3,
    REC_PSN_WINDOW = 3'd4
  } nr_rec_status_e;

  typedef struct packed {
    nr_slot_t       slot;
    nr_rec_status_e status;
    nr_rec_t        rec;
  } nr_rec_alloc_rsp_t;

  typedef struct packed {
    nr_sge_t sge;
    logic    last;
  } nr_sge_beat_t;

  // Record read for retransmission: the header, then its SGEs in order
  typedef struct packed {
    nr_slot_t slot;
    nr_rec_t  rec;
  } nr_rec_rd_req_t;

  typedef struct packed {
    nr_slot_t    slot;
    nr_rec_t     rec;
    nr_rec_t     next;
    logic        next_valid;
    logic        retired;
    nr_rec_hdr_t hdr;
  } nr_rec_rd_rsp_t;

  // A go-back-N restart resends from PSN psn inside record rec. An RNR rewind
  // drops every record of the slot and sets the fetch index to wqe_index and
  // the next PSN to psn, so the WQEs are fetched again after the backoff.
  typedef enum logic {
    RESTART_GO_BACK = 1'b0,
    RESTART_REWIND  = 1'b1
  } nr_restart_kind_e;

  typedef struct packed {
    nr_slot_t         slot;
    nr_restart_kind_e kind;
    nr_rec_t          rec;
    nr_idx_t          wqe_index;
    nr_psn_t          psn;
  } nr_restart_t;

  // Packet handed to nr_pkt, for the ACK timer and the window
  typedef struct packed {
    nr_slot_t slot;
    nr_psn_t  psn;
    logic     ack_req;
  } nr_sent_t;

  // Oldest unacknowledged PSN of a slot, from nr_rtx to the resend lane
  typedef struct packed {
    nr_slot_t slot;
    nr_psn_t  psn;
  } nr_una_t;

  // ---------------------------------------------------------------------------
  // Timers
  // ---------------------------------------------------------------------------

  typedef enum logic {
    TMR_ACK = 1'b0,
    TMR_RNR = 1'b1
  } nr_tmr_kind_e;

  typedef struct packed {
    nr_slot_t                slot;
    nr_tmr_kind_e            kind;
    logic                    cancel;
    logic [TMR_CODE_W-1:0]   code;
  } nr_tmr_req_t;

  typedef struct packed {
    nr_slot_t     slot;
    nr_tmr_kind_e kind;
  } nr_tmr_expiry_t;

  // ---------------------------------------------------------------------------
  // Responder to Read/Atomic unit
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RSPOP_ACK        = 3'd0,
    RSPOP_NAK        = 3'd1,
    RSPOP_READ       = 3'd2,
    RSPOP_ATOMIC     = 3'd3,
    RSPOP_DUP_READ   = 3'd4,
    RSPOP_DUP_ATOMIC = 3'd5
  } nr_rsp_op_e;

  // One response obligation of a responder QP, in PSN order
  typedef struct packed {
    nr_rsp_op_e        op;
    nr_slot_t          slot;
    nr_psn_t           psn;
    logic [7:0]        syndrome;
    logic [MSN_W-1:0]  msn;
    logic [63:0]       va;
    logic [31:0]       rkey;
    logic [31:0]       dma_len;
    logic [7:0]        opcode;
    logic [63:0]       swap_add;
    logic [63:0]       compare;
    logic [2:0]        pmtu;
    nr_psn_t           num_rsp;
    logic [PD_W-1:0]   pd;
    logic [7:0]        max_dest_rd_atomic;
    nr_qpn_t           qpn;
    logic [4:0]        ring_index;
    logic [4:0]        ring_count;
  } nr_rsp_op_t;

  // ---------------------------------------------------------------------------
  // Completions and events
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [15:0] cqn;
    nr_cqe_t     cqe;
  } nr_cq_req_t;

  typedef enum logic [1:0] {
    CQCMD_CREATE  = 2'd0,
    CQCMD_DESTROY = 2'd1,
    CQCMD_DOORBELL = 2'd2,
    CQCMD_QUERY    = 2'd3
  } nr_cq_cmd_op_e;

  typedef struct packed {
    nr_cq_cmd_op_e op;
    logic [15:0]   cqn;
    logic [63:0]   base;
    logic [4:0]    log_size;
    logic [VEC_W-1:0] vector;
    nr_idx_t       ci;
    logic          arm;
  } nr_cq_cmd_t;

  typedef struct packed {
    logic [15:0]    cqn;
    nr_cmd_status_e status;
  } nr_cq_cmd_rsp_t;

  // Error or event raised by a unit, handled by nr_cmd
  typedef enum logic [3:0] {
    UEV_QP_ERROR    = 4'd0,
    UEV_RETRY_EXC   = 4'd1,
    UEV_SQ_DRAINED  = 4'd2,
    UEV_CQ_OVERRUN  = 4'd3,
    UEV_FLUSH_DONE  = 4'd4,
    UEV_CQE_WR_ERR  = 4'd5,
    UEV_CTX_RD_ERR  = 4'd6,
    UEV_CTX_WR_ERR  = 4'd7,
    UEV_MIG_REQ     = 4'd8
  } nr_uevent_e;

  typedef struct packed {
    nr_uevent_e  kind;
    nr_slot_t    slot;
    nr_qpn_t     qpn;
    logic [15:0] cqn;
  } nr_uevent_t;

  // CQE write progress, for the flush done hold in nr_cmd. Both idle and
  // taken describe the nr_rtx completion port in the previous cycle.
  typedef struct packed {
    logic    rtx_idle;
    logic    rtx_taken;
    nr_tag_t issued;
    nr_tag_t answered;
  } nr_cq_progress_t;

  typedef struct packed {
    logic [VEC_W-1:0] vector;
  } nr_msix_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Payload bytes per packet for an MTU code
  function automatic logic [PLEN_W-1:0] mtu_bytes(logic [2:0] code);
    return PLEN_W'(13'd128 << code);
  endfunction

  // Answers to the engine's own requests: Read responses, ACK, atomic ACK
  function automatic logic opcode_is_answer(logic [7:0] opcode);
    return opcode >= 8'(OP_READ_RSP_FIRST) && opcode <= 8'(OP_ATOMIC_ACK);
  endfunction

  // PSN a minus b modulo 2^24, read as signed
  function automatic logic signed [PSN_W-1:0] psn_diff(nr_psn_t a, nr_psn_t b);
    return PSN_W'(a - b);
  endfunction

  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // ASAP7 RAM macros
  // ---------------------------------------------------------------------------

  // Arrays of more bits than this go to macros in the ASAP7 build, because
  // the flow refuses larger flop memories
`ifdef NR_ASAP7
  localparam bit RAM_MACROS = 1'b1;
`else
  localparam bit RAM_MACROS = 1'b0;
`endif
  localparam int unsigned RAM_FLOP_LIMIT = 4096;

  function automatic bit ram_uses_macro(int unsigned depth, int unsigned width);
    return RAM_MACROS && depth * width > RAM_FLOP_LIMIT;
  endfunction

  // Macro tables for the nr_ram wrappers. Single-port wrappers choose among
  // the fakeram macros, two-port wrappers among the fakeregfile macros.
  function automatic int unsigned ram_macro_count(bit two_port);
    return two_port ? 3 : 9;
  endfunction

  function automatic int unsigned ram_macro_depth(bit two_port, int unsigned macro);
    if (two_port) begin
      case (macro)
        0:       return 128;
        1:       return 64;
        default: return 32;
      endcase
    end
    case (macro)
      0:       return 2048;
      1:       return 256;
      2:       return 64;
      3:       return 128;
      4:       return 256;
      5:       return 256;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned ram_macro_width(bit two_port, int unsigned macro);
    if (two_port) begin
      case (macro)
        0:       return 64;
        1:       return 64;
        default: return 46;
      endcase
    end
    case (macro)
      0:       return 39;
      1:       return 256;
      2:       return 256;
      3:       return 64;
      4:       return 34;
      5:       return 32;
      6:       return 28;
      7:       return 25;
      default: return 21;
    endcase
  endfunction

  // Footprints in square micrometres from the kit LEF, each with a 2 um
  // placement halo, so that many small macros do not beat one large one
  function automatic int unsigned ram_macro_footprint(bit two_port, int unsigned macro);
    if (two_port) begin
      case (macro)
        0:       return 465;
        1:       return 396;
        default: return 210;
      endcase
    end
    case (macro)
      0:       return 4151;
      1:       return 3278;
      2:       return 1892;
      3:       return 530;
      4:       return 595;
      5:       return 569;
      6:       return 186;
      7:       return 171;
      default: return 145;
    endcase
  endfunction

  // Smallest total footprint that tiles depth by width
  function automatic int unsigned ram_macro_pick(bit two_port, int unsigned depth,
                                                 int unsigned width);
    int unsigned best_cost = '1;
    int unsigned best = 0;
    for (int unsigned macro = 0; macro < ram_macro_count(two_port); macro++) begin
      int unsigned tile_depth = ram_macro_depth(two_port, macro);
      int unsigned tile_width = ram_macro_width(two_port, macro);
      int unsigned tile_rows = (depth + tile_depth - 1) / tile_depth;
      int unsigned tile_columns = (width + tile_width - 1) / tile_width;
      int unsigned cost = tile_rows * tile_columns * ram_macro_footprint(two_port, macro);
      if (cost < best_cost) begin
        best_cost = cost;
        best      = macro;
      end
    end
    return best;
  endfunction

endpackage
