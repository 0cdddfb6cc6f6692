// =============================================================================
// nr_rdat_exec.sv
// Response queue and Read/Atomic execution
// =============================================================================

module nr_rdat_exec
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter int unsigned QueueDepth = 8,
    parameter int unsigned ReplayDepth = 32,
    parameter type rsp_op_t = nr_rsp_op_t,
    parameter type tx_desc_t = nr_tx_desc_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    push_valid,
    output logic    push_ready,
    input  rsp_op_t push_op,

    input logic [Cfg.num_slots-1:0] ack_held,
    input logic [Cfg.num_slots-1:0] stopped,
    input logic [Cfg.num_slots-1:0] failed,
    input logic [Cfg.num_slots-1:0] ring_held,

    // Slots whose cancelled entries are still in the pool, and a cancel now
    input logic [Cfg.num_slots-1:0] cancel,
    input logic                     cancel_valid,
    input nr_slot_t                 cancel_slot,

    // Sequence number of the next Read or Atomic whose last response has not
    // left, loaded for a slot on FILL and Reset
    input logic           tail_load_valid,
    input nr_slot_t       tail_load_slot,
    input logic     [4:0] tail_load_value,

    // Read or Atomic beyond max_dest_rd_atomic, which stops the QP
    output logic     stop_valid,
    input  logic     stop_ready,
    output nr_slot_t stop_slot,
    output nr_qpn_t  stop_qpn,
    output logic     stop_failed,

    // Read/Atomic ring: entry writes, duplicate lookups, writes still open
    output logic                                          ring_push_valid,
    input  logic                                          ring_push_ready,
    output nr_qpn_t                                       ring_push_qpn,
    output logic           [                         3:0] ring_push_index,
    output nr_ring_entry_t                                ring_push_entry,
    output logic           [$clog2(Cfg.rdat_entries)-1:0] ring_push_pool,
    input  logic                                          ring_done_valid,
    input  logic           [$clog2(Cfg.rdat_entries)-1:0] ring_done_pool,
    output logic                                          lookup_valid,
    output nr_qpn_t                                       lookup_qpn,
    output nr_psn_t                                       lookup_psn,
    output logic           [                         3:0] lookup_head,
    output logic           [                         4:0] lookup_count,
    input  logic                                          lookup_done,
    input  logic                                          lookup_found,
    input  logic           [                        63:0] lookup_value,

    output logic     tx_rsp_desc_valid,
    input  logic     tx_rsp_desc_ready,
    output tx_desc_t tx_rsp_desc,
    output logic     tx_rsp_data_valid,
    input  logic     tx_rsp_data_ready,
    output nr_beat_t tx_rsp_data,
    output logic     tx_rsp_data_whole,

    output logic            read_xlat_req_valid,
    input  logic            read_xlat_req_ready,
    output nr_xlat_req_t    read_xlat_req,
    input  logic            read_xlat_rsp_valid,
    output logic            read_xlat_rsp_ready,
    input  nr_xlat_rsp_t    read_xlat_rsp,
    output nr_xlat_release_t read_xlat_release,
    output logic            read_rd_req_valid,
    input  logic            read_rd_req_ready,
    output nr_dma_rd_req_t  read_rd_req,
    input  logic            read_rd_data_valid,
    output logic            read_rd_data_ready,
    input  nr_dma_rd_data_t read_rd_data,

    output logic               atomic_req_valid,
    input  logic               atomic_req_ready,
    output nr_dma_atomic_req_t atomic_req,
    input  logic               atomic_rsp_valid,
    output logic               atomic_rsp_ready,
    input  nr_dma_atomic_rsp_t atomic_rsp,

    // Obligations not yet in the pool, pool allocations, entries whose last
    // response has left, and entries freed
    output logic     [                QueueDepth:0] live_valid,
    output nr_slot_t [                QueueDepth:0] live_slot,
    output logic                                    alloc_valid,
    output nr_slot_t                                alloc_slot,
    output logic     [$clog2(Cfg.rdat_entries)-1:0] alloc_index,
    output logic                                    alloc_ring,
    output logic                                    retire_valid,
    output nr_slot_t                                retire_slot,
    output logic     [$clog2(Cfg.rdat_entries)-1:0] retire_index,
    output logic                                    free_valid,
    output nr_slot_t                                free_slot,
    output logic     [$clog2(Cfg.rdat_entries)-1:0] free_index
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned PoolEntries = Cfg.rdat_entries;
  localparam int unsigned PoolIndexW = $clog2(PoolEntries);
  localparam logic [7:0] SyndromeAck = {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID};

  typedef enum logic [2:0] {
    JOB_PACKET,
    JOB_READ,
    JOB_ATOMIC,
    JOB_REPLAY,
    JOB_DROP
  } nr_rdat_job_e;

  typedef struct packed {
    nr_rdat_job_e        kind;
    nr_slot_t            slot;
    nr_psn_t             psn;
    logic [7:0]          syndrome;
    logic [MSN_W-1:0]    msn;
    nr_psn_t             num_rsp;
    logic                counted;
    logic                indexed;
    nr_qpn_t             qpn;
    logic [4:0]          ring_index;
    nr_psn_t             end_psn;
    logic [PoolIndexW:0] position;
  } nr_rdat_job_t;

  // What the fetch stage needs of a Read or Atomic
  typedef struct packed {
    logic                  atomic;
    logic                  cmp_swap;
    nr_slot_t              slot;
    logic [PoolIndexW-1:0] index;
    nr_psn_t               psn;
    logic [2:0]            pmtu;
    logic [63:0]           va;
    logic [31:0]           rkey;
    logic [PD_W-1:0]       pd;
    logic [31:0]           dma_len;
    logic [63:0]           swap_add;
    logic [63:0]           compare;
    nr_psn_t               end_psn;
    logic [4:0]            ring_index;
    logic                  counted;
    logic                  indexed;
    logic [PoolIndexW:0]   position;
  } nr_rdat_fetch_t;


  // ---------------------------------------------------------------------------
  // Response queue
  // ---------------------------------------------------------------------------

  logic    queue_valid;
  logic    queue_pop;
  rsp_op_t queue_head;
  logic    queue_head_cancelled;
  logic    head_drop;
  logic    head_wait;

  nr_rdat_respq #(
      .Depth   (QueueDepth),
      .rsp_op_t(rsp_op_t)
  ) u_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (push_valid),
      .push_ready    (push_ready),
      .push_op       (push_op),
      .head_valid    (queue_valid),
      .pop           (queue_pop),
      .head          (queue_head),
      .head_cancelled(queue_head_cancelled),
      .cancel_valid  (cancel_valid),
      .cancel_slot   (cancel_slot),
      .live_valid    (live_valid[QueueDepth-1:0]),
      .live_slot     (live_slot[QueueDepth-1:0])
  );

  // ---------------------------------------------------------------------------
  // Execution
  // ---------------------------------------------------------------------------

  // One obligation at a time: a Read or Atomic is checked against the limit,
  // then takes a pool entry and goes to the fetch stage, which translates and
  // reads it packet by packet. nr_rsp passes a Read or Atomic on only after
  // every earlier payload write of its QP has its response, so nothing here
  // waits for them (ordering rule 3).
  typedef enum logic [2:0] {
    E_IDLE,
    E_COUNT,
    E_FIND,
    E_PROBE,
    E_PATCH,
    E_PUSH
  } nr_rdat_exec_state_e;

  nr_rdat_exec_state_e                  state_q;
  logic                                 cur_valid_q;
  rsp_op_t                              cur_q;
  logic                                 replay_push;
  logic                                 replay_ready;
  logic                                 replay_valid;
  logic                                 replay_found;
  logic                [          63:0] replay_value;
  logic                                 cur_over_q;
  logic                                 cur_drop_q;
  logic                                 cur_merged_q;
  nr_psn_t                              cur_end_q;
  logic                                 find_match_q;
  nr_psn_t                              find_offset_q;
  logic                [PoolIndexW-1:0] find_index_q;
  logic                                 within_read;
  logic                                 head_ok;
  logic                                 head_cut;
  logic                                 within_taken;
  logic                                 cut_set;
  logic                                 cut_valid_q;
  logic                [PoolIndexW-1:0] cut_index_q;
  nr_psn_t                              cut_psn_q;
  logic                                 head_indexed;
  logic                [           4:0] retire_ring_index;
  logic                                 retire_indexed;
  logic                [           4:0] outstanding;
  logic                                 fetch_push;
  logic                                 fetch_push_ready;
  nr_rdat_fetch_t                       fetch_in;
  logic                                 queued_valid;
  logic                                 queued_ready;
  nr_rdat_fetch_t                       queued;
  logic                                 probe_valid;
  logic                [PoolIndexW-1:0] probe_index;
  logic                                 probe_pending;
  logic                                 probe_fetched;
  nr_slot_t                             probe_slot;
  nr_psn_t                              probe_psn;
  nr_psn_t                              probe_end;
  logic                                 probe_atomic;
  logic                [           4:0] probe_ring_index;
  logic                                 probe_counted;
  logic                                 probe_indexed;
  logic                                 patch;
  logic                                 patch_ok;
  nr_rdat_fetch_t                       patch_fetch;
  nr_rdat_job_t                         patch_job;
  logic                                 lane_stop_valid;
  logic                [  PoolIndexW:0] push_position;
  logic                [  PoolIndexW:0] probe_position;
  logic                                 restart;
  logic                [  PoolIndexW:0] restart_position;
  logic                [  PoolIndexW:0] restart_distance;
  logic                [  PoolIndexW:0] restart_position_q;
  logic                                 cut_rewind_q;
  logic                                 cut_epoch_q;
  logic                                 rewind_busy;
  logic                                 rewind_done;
  logic                                 fetch_epoch;
  logic                [  PoolIndexW:0] fetch_taken;
  logic                [  PoolIndexW:0] fetch_since_atomic;
  nr_slot_t                             lane_stop_slot;
  nr_qpn_t                              lane_stop_qpn;
  nr_psn_t                              lane_offset;
  logic                                 lane_sent_valid;
  nr_psn_t                              lane_sent_psn;
  logic                                 head_keep;
  logic                                 taken_keep;
  logic                                 keep;

  // ---------------------------------------------------------------------------
  // Entry pool
  // ---------------------------------------------------------------------------

  // Every obligation leaving execution takes a pool entry. The response lane
  // works on the oldest entry not yet sent, and an entry is freed once its
  // last response has left and, for a new Read or Atomic, its ring write has
  // its response.
  logic                                 job_push;
  logic                                 job_push_ready;
  nr_rdat_job_t                         job_in;
  logic                                 job_pop;
  logic                                 job_pop_done;
  logic                                 job_valid;
  // The end PSN is only compared for a duplicate Read
  // verilator lint_off UNUSEDSIGNAL
  nr_rdat_job_t                         job;
  // verilator lint_on UNUSEDSIGNAL
  logic                [PoolIndexW-1:0] job_index;

  nr_rdat_pool #(
      .Entries(PoolEntries),
      .job_t  (nr_rdat_job_t)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_valid (job_push),
      .push_ready (job_push_ready),
      .push_job   (job_in),
      .push_slot  (cur_q.slot),
      .push_fetch (fetch_push),
      .push_index (alloc_index),
      .probe_index(probe_index),
      .probe_fetch(probe_fetched),
      .patch_valid(patch),
      .patch_index(probe_index),
      .patch_job  (patch_job),
      .head_valid (job_valid),
      .head       (job),
      .head_index (job_index),
      .pop        (job_pop),
      .pop_done   (job_pop_done),
      .done_valid (ring_done_valid),
      .done_index (ring_done_pool),
      .free_valid (free_valid),
      .free_index (free_index),
      .free_slot  (free_slot)
  );

  assign alloc_valid = job_push;
  assign alloc_slot = cur_q.slot;
  assign alloc_ring = job_in.indexed;

  // An obligation taken before its QP was cancelled is dropped. One taken
  // after a restart waits until the cancelled entries of its slot are gone,
  // so that they never pass the new connection's work.
  assign head_drop = stopped[queue_head.slot[SlotIndexW-1:0]] || queue_head_cancelled ||
      (cancel_valid && cancel_slot == queue_head.slot);
  assign head_wait = cancel[queue_head.slot[SlotIndexW-1:0]] && !head_drop;
  assign queue_pop = (state_q == E_IDLE) && queue_valid && !head_wait;

  always_comb begin
    job_in          = '0;
    job_in.slot     = cur_q.slot;
    job_in.psn      = cur_q.psn;
    job_in.syndrome = cur_q.syndrome;
    job_in.msn      = cur_q.msn;
    job_in.num_rsp  = cur_q.num_rsp;
    unique case (cur_q.op)
      RSPOP_ACK, RSPOP_NAK:       job_in.kind = JOB_PACKET;
      RSPOP_READ, RSPOP_DUP_READ: job_in.kind = JOB_READ;
      RSPOP_ATOMIC:               job_in.kind = JOB_ATOMIC;
      default:                    job_in.kind = JOB_DROP;
    endcase
    job_in.qpn        = cur_q.qpn;
    job_in.ring_index = cur_q.ring_index;
    job_in.end_psn    = cur_end_q;
    job_in.position   = push_position;
    job_in.indexed    = (cur_q.op == RSPOP_READ) || (cur_q.op == RSPOP_ATOMIC);
    job_in.counted    = job_in.indexed;
    // A duplicate Atomic takes its entry at once and is answered from the
    // ring once its value has been read
    if (cur_q.op == RSPOP_DUP_ATOMIC) begin
      job_in.kind     = JOB_REPLAY;
      job_in.syndrome = SyndromeAck;
    end
    // A new Read or Atomic beyond the QP's limit is refused, and no longer
    // counts against it.
    if (cur_over_q) begin
      job_in.kind     = JOB_PACKET;
      job_in.syndrome = {1'b0, AETH_TYPE_NAK, NAK_INVALID_REQUEST};
      job_in.counted  = 1'b0;
    end
    // Nothing more is sent for a stopped QP, nor for a duplicate that
    // restarted a Read or left it to send its own responses
    if (cur_drop_q || cur_merged_q) begin
      job_in.kind    = JOB_DROP;
      job_in.counted = 1'b0;
    end
  end

  always_comb begin
    fetch_in            = '0;
    fetch_in.atomic     = (job_in.kind == JOB_ATOMIC);
    fetch_in.cmp_swap   = (cur_q.opcode == OP_CMP_SWAP);
    fetch_in.slot       = cur_q.slot;
    fetch_in.index      = alloc_index;
    fetch_in.psn        = cur_q.psn;
    fetch_in.pmtu       = cur_q.pmtu;
    fetch_in.va         = cur_q.va;
    fetch_in.rkey       = cur_q.rkey;
    fetch_in.pd         = cur_q.pd;
    fetch_in.dma_len    = cur_q.dma_len;
    fetch_in.swap_add   = cur_q.swap_add;
    fetch_in.compare    = cur_q.compare;
    fetch_in.end_psn    = cur_end_q;
    fetch_in.ring_index = cur_q.ring_index;
    fetch_in.counted    = job_in.counted;
    fetch_in.indexed    = job_in.indexed;
    fetch_in.position   = push_position;
  end

  // ---------------------------------------------------------------------------
  // Queued Reads and Atomics
  // ---------------------------------------------------------------------------

  // Reads are taken at the rate nr_rsp passes them and wait here, in pool
  // order, for the fetch stage, so a long Read does not hold up the intake.
  nr_rdat_intake #(
      .Entries(PoolEntries),
      .fetch_t(nr_rdat_fetch_t)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (fetch_push),
      .push_ready      (fetch_push_ready),
      .push_entry      (fetch_in),
      .head_valid      (queued_valid),
      .head            (queued),
      .head_pop        (queued_ready),
      .push_position   (push_position),
      .rewind          (rewind_done),
      .rewind_position (restart_position_q),
      .find_valid      (state_q == E_FIND),
      .find_slot       (cur_q.slot),
      .find_end        (cur_end_q),
      .probe_valid     (probe_valid),
      .probe_index     (probe_index),
      .probe_pending   (probe_pending),
      .probe_slot      (probe_slot),
      .probe_psn       (probe_psn),
      .probe_end       (probe_end),
      .probe_atomic    (probe_atomic),
      .probe_ring_index(probe_ring_index),
      .probe_counted   (probe_counted),
      .probe_indexed   (probe_indexed),
      .probe_position  (probe_position),
      .patch_valid     (patch),
      .restart_valid   (restart),
      .patch_entry     (patch_fetch)
  );

  // ---------------------------------------------------------------------------
  // Read/Atomic limit
  // ---------------------------------------------------------------------------

  // nr_rsp numbers the new Reads and Atomics of a QP (ring_index, modulo 32).
  // The tail RAM keeps, per slot, the number of the oldest one whose last
  // response has not left, so the head's own number less the tail is the
  // count ahead of it. Open ring writes do not count, because a requester
  // within its limit may already have seen the last response.
  assign head_indexed = (queue_head.op == RSPOP_READ) || (queue_head.op == RSPOP_ATOMIC);

  nr_rdat_limit #(
      .Cfg(Cfg)
  ) u_limit (
      .clk               (clk),
      .rst_n             (rst_n),
      .load_valid        (tail_load_valid),
      .load_slot         (tail_load_slot),
      .load_value        (tail_load_value),
      .retire_valid      (retire_valid && retire_indexed && !failed[retire_slot[SlotIndexW-1:0]]),
      .retire_slot       (retire_slot),
      .retire_ring_index (retire_ring_index),
      .read_valid        (queue_pop),
      .read_slot         (queue_head.slot),
      .compare_slot      (cur_q.slot),
      .compare_ring_index(cur_q.ring_index),
      .outstanding       (outstanding)
  );

  // ---------------------------------------------------------------------------
  // Duplicate Atomics
  // ---------------------------------------------------------------------------

  // A duplicate Atomic's ring read must follow the ring writes of the QP's
  // earlier Reads and Atomics (ordering rule 8). The table issues it once
  // the pool has freed the QP's last new Read or Atomic allocated before the
  // duplicate, and keeps the value against the duplicate's pool entry, so
  // only the lane waits, and only at that entry.
  assign replay_push = job_push && job_in.kind == JOB_REPLAY;

  nr_rdat_replay #(
      .Cfg  (Cfg),
      .Depth(ReplayDepth)
  ) u_replay (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (alloc_valid),
      .alloc_slot  (alloc_slot),
      .alloc_index (alloc_index),
      .alloc_ring  (alloc_ring),
      .ring_held   (ring_held),
      .find_valid  (queue_pop && queue_head.op == RSPOP_DUP_ATOMIC),
      .find_slot   (queue_head.slot),
      .push_valid  (replay_push),
      .push_ready  (replay_ready),
      .push_slot   (cur_q.slot),
      .push_qpn    (cur_q.qpn),
      .push_psn    (cur_q.psn),
      .push_head   (cur_q.ring_index[3:0]),
      .push_count  (cur_q.ring_count),
      .free_valid  (free_valid),
      .free_index  (free_index),
      .lookup_valid(lookup_valid),
      .lookup_qpn  (lookup_qpn),
      .lookup_psn  (lookup_psn),
      .lookup_head (lookup_head),
      .lookup_count(lookup_count),
      .lookup_done (lookup_done),
      .lookup_found(lookup_found),
      .lookup_value(lookup_value),
      .head_valid  (job_valid && job.kind == JOB_REPLAY),
      .head_index  (job_index),
      .value_valid (replay_valid),
      .value_found (replay_found),
      .value       (replay_value)
  );

  // A stop raised by the lane for a failed Read or Atomic goes first
  assign fetch_push = job_push && (job_in.kind == JOB_READ || job_in.kind == JOB_ATOMIC);
  assign job_push = (state_q == E_PUSH) && job_push_ready &&
      (job_in.kind != JOB_REPLAY || replay_ready) &&
      ((job_in.kind != JOB_READ && job_in.kind != JOB_ATOMIC) || fetch_push_ready) &&
      (!cur_over_q || (stop_ready && !lane_stop_valid));

  assign stop_valid = lane_stop_valid || (job_push && cur_over_q);
  assign stop_slot = lane_stop_valid ? lane_stop_slot : cur_q.slot;
  assign stop_qpn = lane_stop_valid ? lane_stop_qpn : cur_q.qpn;
  assign stop_failed = lane_stop_valid;

  // ---------------------------------------------------------------------------
  // Duplicate Read inside a Read in progress
  // ---------------------------------------------------------------------------

  // A Read is in progress from its allocation until its last response is
  // handed to the lane. E_FIND compares the duplicate with the oldest entry
  // not yet sent, and E_PATCH checks that the entry is still there and that
  // the duplicate's PSN lies inside it. The restart index finds the other
  // Reads in progress.
  always_ff @(posedge clk) begin
    if (state_q == E_FIND) begin
      find_match_q <= job_valid && job.kind == JOB_READ && job.slot == cur_q.slot &&
          job.end_psn == cur_end_q;
      find_offset_q <= cur_q.psn - job.psn;
      find_index_q <= job_index;
    end
  end

  assign within_read = find_match_q && job_valid && (job_index == find_index_q) &&
      (find_offset_q < job.num_rsp);

  // A Read that the fetch stage has taken, found by the restart index, is
  // still in progress while its pool index lies past the lane's entry and
  // before the next allocation and that entry was allocated for the fetch
  // stage. An entry reused by a packet without a fetch keeps stale key words
  // and can lie inside the range, so both are checked.
  always_comb begin
    nr_psn_t               offset;
    nr_psn_t               span;
    logic [PoolIndexW-1:0] ahead;
    logic [PoolIndexW-1:0] unsent;
    offset       = cur_q.psn - probe_psn;
    span         = probe_end - probe_psn;
    ahead        = probe_index - job_index;
    unsent       = alloc_index - job_index;
    within_taken = (state_q == E_PATCH) && probe_valid && !probe_pending && !probe_atomic &&
        probe_fetched && probe_slot == cur_q.slot && probe_end == cur_end_q && offset < span &&
        probe_index != job_index && ahead < unsent;
  end

  // A duplicate inside a Read that the fetch stage has not taken yet
  // rewrites that Read from its own PSN and RETH, and sends nothing itself.
  // The Read at the head of the pool is left alone while a cut is set on it.
  always_comb begin
    nr_psn_t offset;
    nr_psn_t span;
    offset = cur_q.psn - probe_psn;
    span = probe_end - probe_psn;
    patch_ok = (state_q == E_PATCH) && probe_valid && probe_pending && !probe_atomic &&
        probe_slot == cur_q.slot && probe_end == cur_end_q && offset < span &&
        !(cut_valid_q && cut_index_q == probe_index);
  end

  assign patch = patch_ok;

  // A restart rewrites the Read it cuts from the duplicate's PSN and RETH,
  // keeping its ring number and place in arrival order. The pool entry keeps
  // the Read's own order position too, because a later cut at the head of
  // the pool returns the fetch stage to it.
  always_comb begin
    patch_fetch            = fetch_in;
    patch_fetch.index      = probe_index;
    patch_fetch.ring_index = probe_ring_index;
    patch_fetch.counted    = probe_counted;
    patch_fetch.indexed    = probe_indexed;
    patch_fetch.position   = probe_position;
    if (restart) begin
      patch_fetch.index      = job_index;
      patch_fetch.ring_index = job.ring_index;
      patch_fetch.counted    = job.counted;
      patch_fetch.indexed    = job.indexed;
      patch_fetch.position   = job.position;
    end
    patch_job              = job_in;
    patch_job.kind         = JOB_READ;
    patch_job.ring_index   = probe_ring_index;
    patch_job.counted      = probe_counted;
    patch_job.indexed      = probe_indexed;
    patch_job.position     = probe_position;
  end

  // A duplicate inside a Read that has handed no response at or after the
  // duplicate's PSN to the lane leaves that Read as it is and sends nothing,
  // because the Read still sends those responses once. Only the Read at the
  // head of the pool can have handed any on. A cut at or before the
  // duplicate's PSN on the same Read stops it short of them, so there the
  // duplicate runs in its own entry.
  nr_psn_t cut_order;
  logic    cut_reached;

  assign cut_order   = cur_q.psn - cut_psn_q;
  assign cut_reached = cut_valid_q && !cut_order[PSN_W-1];
  assign head_keep   = (state_q == E_PATCH) && !patch_ok && within_read &&
      lane_offset <= find_offset_q && !(cut_reached && cut_index_q == job_index);
  assign taken_keep  = !patch_ok && !within_read && within_taken &&
      !(cut_reached && cut_index_q == probe_index);

  assign keep = head_keep || taken_keep;

  // A duplicate inside the Read at the head of the pool that has handed on
  // a response at or after its PSN cuts that Read, so it sends no packet
  // from the duplicate's PSN on. One Read is cut at a time. An earlier cut
  // of the same Read that lies before the new one is kept, and a duplicate
  // inside another Read while a cut is set runs in its own entry.
  assign head_ok  = (state_q == E_PATCH) && !patch_ok && !head_keep && within_read &&
      (!cut_valid_q || cut_index_q == job_index);
  assign head_cut = head_ok && (!cut_valid_q || (cut_order[PSN_W-1] && !cut_rewind_q));

  // A cut set on the entry the lane pops in the same cycle would outlive it
  assign cut_set = head_cut && !job_pop;

  // The cut Read restarts in its own entry when the fetch stage can return
  // to it: it has been taken no further back than the pool reaches, and no
  // Atomic lies among the entries taken from its order position on, because
  // an Atomic must never be executed twice. Otherwise the duplicate runs in a
  // pool entry of its own.
  assign restart_position = job.position;
  assign restart_distance = fetch_taken - restart_position;
  assign restart = cut_set && !cut_valid_q && !rewind_busy &&
      restart_distance <= (PoolIndexW + 1)'(PoolEntries) &&
      fetch_since_atomic >= restart_distance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_valid_q        <= 1'b0;
      cut_index_q        <= '0;
      cut_psn_q          <= '0;
      cut_rewind_q       <= 1'b0;
      cut_epoch_q        <= 1'b0;
      restart_position_q <= '0;
    end else if (cut_set) begin
      cut_valid_q        <= 1'b1;
      cut_index_q        <= job_index;
      cut_psn_q          <= cur_q.psn;
      cut_rewind_q       <= restart;
      cut_epoch_q        <= !fetch_epoch;
      restart_position_q <= restart_position;
    end else if (job_pop && job_index == cut_index_q) begin
      cut_valid_q  <= 1'b0;
      cut_rewind_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= E_IDLE;
      cur_valid_q  <= 1'b0;
      cur_over_q   <= 1'b0;
      cur_drop_q   <= 1'b0;
      cur_merged_q <= 1'b0;
    end else begin
      unique case (state_q)
        E_IDLE: begin
          cur_over_q   <= 1'b0;
          cur_drop_q   <= 1'b0;
          cur_merged_q <= 1'b0;
          if (queue_pop) begin
            cur_valid_q <= 1'b1;
            state_q     <= head_indexed ? E_COUNT : E_PUSH;
            if (queue_head.op == RSPOP_DUP_READ) begin
              state_q <= E_FIND;
            end
            if (head_drop) begin
              cur_drop_q <= 1'b1;
              state_q    <= E_PUSH;
            end
          end
        end
        E_COUNT: begin
          if (8'(outstanding) >= cur_q.max_dest_rd_atomic) begin
            cur_over_q <= 1'b1;
            state_q    <= E_PUSH;
          end else begin
            state_q <= E_PUSH;
          end
        end
        E_FIND:  state_q <= E_PROBE;
        E_PROBE: state_q <= E_PATCH;
        E_PATCH: begin
          // A duplicate Read that restarts no Read runs at once behind the
          // QP's entries. Waiting for them to be freed would change nothing
          // on the wire but would hold every QP behind it.
          cur_merged_q <= patch_ok || restart || keep;
          state_q      <= E_PUSH;
        end
        E_PUSH: begin
          if (job_push) begin
            cur_valid_q <= 1'b0;
            state_q     <= E_IDLE;
          end
        end
        default: state_q <= E_IDLE;
      endcase

      // A cancel reaches the obligation in execution as well
      if (state_q != E_IDLE && cancel_valid && cancel_slot == cur_q.slot) begin
        cur_drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      cur_q     <= queue_head;
      cur_end_q <= queue_head.psn + queue_head.num_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch, payload buffer and response lane
  // ---------------------------------------------------------------------------

  nr_rdat_read #(
      .Cfg      (Cfg),
      .fetch_t  (nr_rdat_fetch_t),
      .job_t    (nr_rdat_job_t),
      .tx_desc_t(tx_desc_t)
  ) u_read (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (queued_valid),
      .entry_ready        (queued_ready),
      .entry              (queued),
      .replay_valid       (replay_valid),
      .replay_found       (replay_found),
      .replay_value       (replay_value),
      .job_valid          (job_valid),
      .job                (job),
      .job_index          (job_index),
      .job_read           (job.kind == JOB_READ),
      .job_atomic         (job.kind == JOB_ATOMIC),
      .job_replay         (job.kind == JOB_REPLAY),
      .job_drop           (job.kind == JOB_DROP),
      .job_pop            (job_pop),
      .job_pop_done       (job_pop_done),
      .cut_valid          (cut_valid_q),
      .cut_rewind         (cut_rewind_q),
      .cut_epoch          (cut_epoch_q),
      .cut_index          (cut_index_q),
      .cut_psn            (cut_psn_q),
      .next_offset        (lane_offset),
      .sent_valid         (lane_sent_valid),
      .sent_psn           (lane_sent_psn),
      .rewind_valid       (restart),
      .rewind_position    (restart_position),
      .rewind_busy        (rewind_busy),
      .rewind_done        (rewind_done),
      .current_epoch      (fetch_epoch),
      .taken              (fetch_taken),
      .since_atomic       (fetch_since_atomic),
      .ack_held           (ack_held),
      .failed             (failed),
      .tail_load_valid    (tail_load_valid),
      .read_xlat_req_valid(read_xlat_req_valid),
      .read_xlat_req_ready(read_xlat_req_ready),
      .read_xlat_req      (read_xlat_req),
      .read_xlat_rsp_valid(read_xlat_rsp_valid),
      .read_xlat_rsp_ready(read_xlat_rsp_ready),
      .read_xlat_rsp      (read_xlat_rsp),
      .read_xlat_release  (read_xlat_release),
      .read_rd_req_valid  (read_rd_req_valid),
      .read_rd_req_ready  (read_rd_req_ready),
      .read_rd_req        (read_rd_req),
      .read_rd_data_valid (read_rd_data_valid),
      .read_rd_data_ready (read_rd_data_ready),
      .read_rd_data       (read_rd_data),
      .atomic_req_valid   (atomic_req_valid),
      .atomic_req_ready   (atomic_req_ready),
      .atomic_req         (atomic_req),
      .atomic_rsp_valid   (atomic_rsp_valid),
      .atomic_rsp_ready   (atomic_rsp_ready),
      .atomic_rsp         (atomic_rsp),
      .stop_valid         (lane_stop_valid),
      .stop_ready         (stop_ready),
      .stop_slot          (lane_stop_slot),
      .stop_qpn           (lane_stop_qpn),
      .ring_push_valid    (ring_push_valid),
      .ring_push_ready    (ring_push_ready),
      .ring_push_qpn      (ring_push_qpn),
      .ring_push_index    (ring_push_index),
      .ring_push_entry    (ring_push_entry),
      .ring_push_pool     (ring_push_pool),
      .tx_rsp_desc_valid  (tx_rsp_desc_valid),
      .tx_rsp_desc_ready  (tx_rsp_desc_ready),
      .tx_rsp_desc        (tx_rsp_desc),
      .tx_rsp_data_valid  (tx_rsp_data_valid),
      .tx_rsp_data_ready  (tx_rsp_data_ready),
      .tx_rsp_data        (tx_rsp_data),
      .tx_rsp_data_whole  (tx_rsp_data_whole),
      .retire_valid       (retire_valid),
      .retire_slot        (retire_slot),
      .retire_index       (retire_index),
      .retire_indexed     (retire_indexed),
      .retire_ring_index  (retire_ring_index)
  );

  // ---------------------------------------------------------------------------
  // Live obligations
  // ---------------------------------------------------------------------------

  // The obligation in execution follows the queued ones
  assign live_valid[QueueDepth] = cur_valid_q;
  assign live_slot[QueueDepth]  = cur_q.slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Pool entries whose Atomic has asked for its translation, which issues it
  // unless the translation fails, until the entry is allocated again
  logic [PoolEntries-1:0] atomic_asked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_asked_q <= '0;
    end else begin
      if (read_xlat_req_valid && read_xlat_req_ready && queued_valid && queued.atomic) begin
        atomic_asked_q[queued.index] <= 1'b1;
      end
      if (fetch_push) begin
        atomic_asked_q[alloc_index] <= 1'b0;
      end
    end
  end

  // Newest read response sent from each pool entry, taken from the lane's
  // sends rather than from its record offset
  logic    [PoolEntries-1:0] sent_any_q;
  nr_psn_t                   sent_last_q[PoolEntries];
  logic    [ PoolIndexW-1:0] keep_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_any_q <= '0;
    end else begin
      if (lane_sent_valid) begin
        sent_any_q[job_index] <= 1'b1;
      end
      if (job_push) begin
        sent_any_q[alloc_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lane_sent_valid && (!sent_any_q[job_index] ||
                            psn_diff(lane_sent_psn, sent_last_q[job_index]) > 0)) begin
      sent_last_q[job_index] <= lane_sent_psn;
    end
  end

  assign keep_index = head_keep ? job_index : probe_index;

  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  keep_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      keep |-> !sent_any_q[keep_index] || psn_diff(sent_last_q[keep_index], cur_q.psn) < 0)
  else $error("nr_rdat_exec Read left uncut after a response at or past the duplicate was sent");

  keep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> !patch && !cut_set && !restart)
  else $error("nr_rdat_exec duplicate both left its Read uncut and restarted it");

  keep_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_keep |-> job.kind == JOB_READ && job.slot == cur_q.slot && job.end_psn == cur_end_q)
  else $error("nr_rdat_exec left uncut a job other than the duplicate's Read");

  taken_keep_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      taken_keep |-> probe_fetched && probe_slot == cur_q.slot && probe_end == cur_end_q)
  else $error("nr_rdat_exec left uncut a taken entry other than the duplicate's Read");

  atomic_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_valid && queued.atomic |-> !atomic_asked_q[queued.index])
  else $error("nr_rdat_exec Atomic taken again after its translation was requested");

  stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) stop_valid |-> stop_ready)
  else $error("nr_rdat_exec stop raised without room");

  cut_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_cut |-> job.kind == JOB_READ && job.slot == cur_q.slot && job.end_psn == cur_end_q)
  else $error("nr_rdat_exec cut a job other than the duplicate's Read");

  limit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == E_COUNT |-> outstanding <= 5'd16)
  else $error("nr_rdat_exec more than 16 Reads and Atomics ahead of one");

  fetch_with_pool :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_push |-> fetch_push_ready)
  else $error("nr_rdat_exec fetch entry pushed without room");

  patch_or_cut :
  assert property (@(posedge clk) disable iff (!rst_n) !(patch && head_cut))
  else $error("nr_rdat_exec duplicate both restarted in place and cut");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
