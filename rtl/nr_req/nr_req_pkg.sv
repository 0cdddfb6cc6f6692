// =============================================================================
// nr_req_pkg.sv
// Requester record kinds and WQE batch sizing
// =============================================================================

package nr_req_pkg;
  import nr_pkg::*;

  // WQEs read in one burst when the stride is 64 bytes
  localparam int unsigned MaxBatch = 8;

  // Record requests in flight per slot
  localparam int unsigned ReqPerSlot = 8;

  // Record request kinds, in the order of their responses
  typedef enum logic [1:0] {
    PEND_NORMAL,
    PEND_FLUSH,
    PEND_ERROR
  } nr_req_pend_e;

  // Slice pipeline events, highest priority first
  typedef enum logic [2:0] {
    EV_OP,
    EV_REFUSE,
    EV_RESTART,
    EV_ERROR,
    EV_RESUME,
    EV_WQE,
    EV_GRANT
  } nr_req_event_e;

  // WQEs that nr_rtx can refuse for Read/Atomic credit
  function automatic logic is_ordered(logic [7:0] opcode, logic [7:0] flags);
    return opcode == WQE_READ || opcode == WQE_CMP_SWAP || opcode == WQE_FETCH_ADD ||
        flags[WQE_FLAG_FENCE];
  endfunction

  // Slot epoch, bumped whenever the slot's work in flight is dropped
  localparam int unsigned ReqEpochW = 4;

  // A message that failed its gather, as the lanes report it
  typedef struct packed {
    nr_slot_t             slot;
    logic [ReqEpochW-1:0] epoch;
    nr_psn_t              psn;
    logic [63:0]          wr_id;
    nr_idx_t              wqe_index;
    logic [7:0]           opcode;
  } nr_req_fail_t;

  // Up to MaxBatch WQEs per read when the stride is 64 bytes, never past
  // the end of the ring or the granted producer index
  function automatic logic [3:0] batch_count(nr_idx_t index, nr_idx_t gpi, logic [3:0] log_depth,
                                             logic [3:0] log_stride);
    logic [16:0] avail;
    logic [16:0] to_wrap;
    logic [16:0] count;
    avail   = 17'(nr_idx_t'(gpi - index));
    to_wrap = (17'd1 << log_depth) - (17'(index) & ((17'd1 << log_depth) - 17'd1));
    count   = (log_stride == '0) ? 17'(MaxBatch) : 17'd1;
    if (avail < count) count = avail;
    if (to_wrap < count) count = to_wrap;
    return 4'(count);
  endfunction

endpackage
