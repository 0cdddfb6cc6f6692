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

  // Record request kinds, in the order of their responses. A paced packet
  // resumed from an open message makes no request and waits for no response.
  typedef enum logic [1:0] {
    PEND_NORMAL,
    PEND_FLUSH,
    PEND_ERROR,
    PEND_RESUME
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

  // Batches a new read chain starts with, and WQEs a grant may have read
  // ahead of its next WQE to allocate
  localparam int unsigned ChainStart = 2;
  localparam int unsigned ReadAhead = 192;

  // Log2 of the batch size: MaxBatch WQEs with a 64-byte stride, one
  // otherwise, never more than the ring
  function automatic logic [1:0] batch_log(logic [3:0] log_depth, logic [3:0] log_stride);
    logic [1:0] size;
    size = (log_stride == '0) ? 2'($clog2(MaxBatch)) : 2'd0;
    if (32'(log_depth) < 32'(size)) size = 2'(log_depth);
    return size;
  endfunction

  // Batches end on multiples of the batch size, which divides the ring, so
  // every batch but the first of a chain is whole and none crosses the ring
  // end. A batch never passes the granted producer index.
  function automatic logic [3:0] batch_count(nr_idx_t index, nr_idx_t gpi, logic [3:0] log_depth,
                                             logic [3:0] log_stride);
    logic [16:0] avail;
    logic [16:0] to_grid;
    logic [16:0] size;
    size    = 17'd1 << batch_log(log_depth, log_stride);
    avail   = 17'(nr_idx_t'(gpi - index));
    to_grid = size - (17'(index) & (size - 17'd1));
    return 4'((avail < to_grid) ? avail : to_grid);
  endfunction

  // WQEs covered by a chain of batches from index, never past gpi
  function automatic nr_idx_t chain_span(nr_idx_t index, nr_idx_t gpi, logic [3:0] log_depth,
                                         logic [3:0] log_stride, logic [2:0] batches);
    logic [16:0] avail;
    logic [16:0] span;
    logic [16:0] size;
    logic [ 1:0] size_log;
    size_log = batch_log(log_depth, log_stride);
    size     = 17'd1 << size_log;
    avail    = 17'(nr_idx_t'(gpi - index));
    span     = size - (17'(index) & (size - 17'd1)) + ((17'(batches) - 17'd1) << size_log);
    return nr_idx_t'((avail < span) ? avail : span);
  endfunction

endpackage
