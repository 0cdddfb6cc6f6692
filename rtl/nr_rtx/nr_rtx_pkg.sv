// =============================================================================
// nr_rtx_pkg.sv
// Tracker operations, loop passes and record fields
// =============================================================================

package nr_rtx_pkg;
  import nr_pkg::*;

  // ---------------------------------------------------------------------------
  // Counter indices
  // ---------------------------------------------------------------------------

  localparam int unsigned CntRetries = 0;
  localparam int unsigned CntRnrNaks = 1;
  localparam int unsigned CntNaks = 2;
  localparam int unsigned CntImplicit = 3;
  localparam int unsigned CntTimeouts = 4;
  localparam int unsigned CntIgnored = 5;
  localparam int unsigned CntCqes = 6;
  localparam int unsigned CntRestarts = 7;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    KIND_PLAIN  = 2'd0,
    KIND_READ   = 2'd1,
    KIND_ATOMIC = 2'd2
  } nr_rtx_kind_e;

  typedef enum logic [1:0] {
    EXC_NONE  = 2'd0,
    EXC_RETRY = 2'd1,
    EXC_RNR   = 2'd2
  } nr_rtx_exc_e;

  // Fields of a record used to acknowledge and complete it
  typedef struct packed {
    nr_psn_t      first;
    nr_psn_t      last;
    nr_rtx_kind_e kind;
    logic         signaled;
    logic [63:0]  wr_id;
    nr_idx_t      wqe_index;
    logic [7:0]   wc_opcode;
    logic [31:0]  length;
    logic [4:0]   num_sge;
  } nr_rtx_meta_t;

  typedef struct packed {
    nr_psn_t first;
    nr_psn_t last;
  } nr_rtx_rd_meta_t;

  // ---------------------------------------------------------------------------
  // Pipeline operations
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    SRC_SLICE  = 3'd0,
    SRC_EXPIRY = 3'd1,
    SRC_RX     = 3'd2,
    SRC_SENT   = 3'd3,
    SRC_ALLOC  = 3'd4,
    SRC_PLACED = 3'd5,
    SRC_LOOP   = 3'd6
  } nr_rtx_src_e;

  localparam int unsigned NumSources = 6;

  typedef enum logic [2:0] {
    END_NONE    = 3'd0,
    END_RESTART = 3'd1,
    END_RNR     = 3'd2,
    END_FATAL   = 3'd3,
    END_EXHAUST = 3'd4
  } nr_rtx_end_e;

  typedef enum logic [2:0] {
    LOOP_ACK       = 3'd0,
    LOOP_FLUSH_ACK = 3'd1,
    LOOP_FLUSH_RNR = 3'd2,
    LOOP_FLUSH     = 3'd3,
    LOOP_RNR_DROP  = 3'd4
  } nr_rtx_mode_e;

  // A loop pops one record per pass and runs its end action once no more
  // records are covered. A response of the oldest Read refills the retry
  // counters without moving the ACK timer.
  typedef struct packed {
    nr_slot_t     slot;
    nr_rtx_mode_e mode;
    nr_psn_t      ack_psn;
    nr_rtx_end_e  action;
    nr_psn_t      action_psn;
    logic [7:0]   status;
    nr_rtx_exc_e  counted;
    logic         progress;
    logic         refill;
  } nr_rtx_loop_t;

  typedef struct packed {
    nr_rtx_src_e  src;
    nr_slot_t     slot;
    nr_rtx_loop_t loop;
  } nr_rtx_op_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic psn_ge(nr_psn_t a, nr_psn_t b);
    return !psn_diff(a, b) [PSN_W-1];
  endfunction

  function automatic logic [7:0] wc_opcode_of(logic [7:0] wqe_opcode);
    case (wqe_opcode)
      WQE_WRITE, WQE_WRITE_IMM: return WC_OP_RDMA_WRITE;
      WQE_READ:                 return WC_OP_RDMA_READ;
      WQE_CMP_SWAP:             return WC_OP_COMP_SWAP;
      WQE_FETCH_ADD:            return WC_OP_FETCH_ADD;
      default:                  return WC_OP_SEND;
    endcase
  endfunction

endpackage
