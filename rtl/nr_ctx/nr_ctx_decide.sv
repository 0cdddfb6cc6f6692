// =============================================================================
// nr_ctx_decide.sv
// Context lookup decision outcome
// =============================================================================

module nr_ctx_decide
  import nr_pkg::*;
#(
    parameter type         payload_t = nr_rx_slot_desc_t,
    parameter int unsigned Ways      = 8,
    parameter int unsigned Misses    = 16
) (
    // Operation at the decision stage, by kind
    input logic           op_rx,
    input logic           op_rq_db,
    input logic           op_db,
    input logic           op_cmd,
    input logic           op_load,
    input logic           op_replay,
    input logic           op_invalid,
    input nr_lqpn_t       op_qpn,
    input nr_idx_t        op_pi,
    input payload_t       payload,
    input nr_ctx_cmd_op_e command_op,
    input nr_idx_t        command_rq_pi,
    input logic           command_resets,

    // View of the set
    input logic                          has_hit,
    input logic     [  $clog2(Ways)-1:0] hit_way,
    input nr_slot_t                      hit_slot,
    input logic                          hit_pinned,
    input logic                          has_victim,
    input logic     [  $clog2(Ways)-1:0] victim,
    input nr_slot_t                      victim_slot,
    input logic                          victim_valid,
    input nr_lqpn_t                      victim_qpn,
    input logic                          requester_room,
    input logic                          hit_requester_free,
    input logic                          hit_stale,
    input logic                          has_entry,
    input logic                          entry_waits,
    input logic                          replay_failed,
    input logic                          replay_restore,
    input logic     [$clog2(Misses)-1:0] entry,
    input logic                          has_free_miss,
    input logic     [$clog2(Misses)-1:0] free_miss,
    input logic                          park_room,
    input logic                          map_pending,
    input logic                          load_cleared,

    // Outcome
    output logic                                   do_touch,
    output logic              [  $clog2(Ways)-1:0] touch_way,
    output logic                                   do_allocate,
    output logic                                   allocate_create,
    output logic                                   allocate_claim,
    output logic                                   allocate_defer,
    output logic                                   allocate_parks,
    output logic                                   do_free_way,
    output logic                                   do_dispatch,
    output payload_t                               dispatch_payload,
    output logic                                   do_drop,
    output logic                                   do_park_rx,
    output payload_t                               park_payload,
    output logic                                   do_park_db,
    output logic                                   do_park_cmd,
    output logic              [$clog2(Misses)-1:0] park_entry,
    output logic                                   do_release,
    output logic                                   do_db_rsp,
    output nr_lookup_status_e                      db_status,
    output logic                                   db_wake,
    output logic                                   do_job,
    output logic              [               1:0] job_kind,
    output nr_slot_t                               job_slot,
    output nr_lqpn_t                               job_qpn,
    output nr_idx_t                                job_pi,
    output logic                                   do_map,
    output logic                                   map_mark,
    output logic                                   do_cmd_rsp,
    output nr_lookup_status_e                      cmd_status,
    output logic                                   cmd_error,
    output logic                                   cmd_retry,
    output nr_slot_t                               cmd_rsp_slot,
    output logic                                   do_cmd_slice,
    output nr_slice_op_e                           cmd_slice_op,
    output logic                                   do_cmd_query,
    output logic                                   do_stale_set,
    output logic                                   do_stale_clear,
    output logic              [   CNT_CTX_NUM-1:0] count_event
);

  // Counter positions, except the writeback count kept by nr_ctx
  localparam int unsigned CntDropInvalid = 0;
  localparam int unsigned CntDropNoMiss = 1;
  localparam int unsigned CntDropParkFull = 2;
  localparam int unsigned CntDropSetPinned = 3;
  localparam int unsigned CntMiss = 4;
  localparam int unsigned CntDeferred = 6;
  localparam int unsigned CntBusy = 7;

  // Writer job kinds
  localparam logic [1:0] JobWriteback = 2'd0;
  localparam logic [1:0] JobSqPi = 2'd1;
  localparam logic [1:0] JobRqPi = 2'd2;
  localparam logic [1:0] JobQuery = 2'd3;

  always_comb begin
    do_touch              = 1'b0;
    touch_way             = hit_way;
    do_allocate           = 1'b0;
    allocate_create       = 1'b0;
    allocate_claim        = 1'b0;
    allocate_defer        = 1'b0;
    allocate_parks        = 1'b0;
    do_free_way           = 1'b0;
    do_dispatch           = 1'b0;
    dispatch_payload      = payload;
    do_drop               = 1'b0;
    do_park_rx            = 1'b0;
    park_payload          = payload;
    do_park_db            = 1'b0;
    do_park_cmd           = 1'b0;
    park_entry            = entry;
    do_release            = 1'b0;
    do_db_rsp             = 1'b0;
    db_status             = LOOKUP_HIT;
    db_wake               = 1'b0;
    do_job                = 1'b0;
    job_kind              = JobWriteback;
    job_slot              = victim_slot;
    job_qpn               = victim_qpn;
    job_pi                = op_pi;
    do_map                = 1'b0;
    map_mark              = 1'b0;
    do_cmd_rsp            = 1'b0;
    cmd_status            = LOOKUP_HIT;
    cmd_error             = 1'b0;
    cmd_retry             = 1'b0;
    cmd_rsp_slot          = hit_slot;
    do_cmd_slice          = 1'b0;
    cmd_slice_op          = SLICE_MODIFY;
    do_cmd_query          = 1'b0;
    do_stale_set          = 1'b0;
    do_stale_clear        = 1'b0;
    count_event           = '0;

    dispatch_payload.slot = hit_slot;

    // Waiters of a failed load are dropped, and a command on it fails. A
    // command on a load undone by a failed writeback is issued again as a new
    // lookup, because its own image is good and another way may be free.
    if (op_replay && replay_failed) begin
      do_release                 = 1'b1;
      do_drop                    = op_rx;
      count_event[CntDropNoMiss] = op_rx;
      do_db_rsp                  = op_db;
      db_status                  = LOOKUP_INVALID;
      do_cmd_rsp                 = op_cmd && !replay_restore;
      cmd_status                 = LOOKUP_BUSY;
      cmd_error                  = op_cmd && !replay_restore;
      cmd_retry                  = op_cmd && replay_restore;
    end else if (op_rx || op_rq_db) begin
      if (op_replay) begin
        do_dispatch = 1'b1;
        do_release  = 1'b1;
        do_touch    = 1'b1;
      end else if (op_invalid) begin
        do_drop                     = op_rx;
        count_event[CntDropInvalid] = 1'b1;
      end else if (entry_waits) begin
        if (op_rq_db || park_room) begin
          do_park_rx = 1'b1;
          do_touch   = 1'b1;
        end else begin
          do_drop                      = 1'b1;
          count_event[CntDropParkFull] = 1'b1;
        end
      end else if (has_hit) begin
        do_dispatch = 1'b1;
        do_touch    = 1'b1;
      end else if (op_rq_db) begin
        do_job   = 1'b1;
        job_kind = JobRqPi;
        job_qpn  = op_qpn;
      end else if (!has_free_miss) begin
        do_drop                    = 1'b1;
        count_event[CntDropNoMiss] = 1'b1;
      end else if (!park_room) begin
        do_drop                      = 1'b1;
        count_event[CntDropParkFull] = 1'b1;
      end else if (!has_victim) begin
        do_drop                       = 1'b1;
        count_event[CntDropSetPinned] = 1'b1;
      end else begin
        do_allocate    = 1'b1;
        allocate_defer = map_pending;
        allocate_parks = 1'b1;
        do_park_rx     = 1'b1;
        park_entry     = free_miss;
      end
    end else if (op_db) begin
      if (op_invalid && !op_replay) begin
        do_db_rsp = 1'b1;
        db_status = LOOKUP_INVALID;
      end else if (entry_waits && !op_replay) begin
        do_park_db = 1'b1;
        do_touch   = 1'b1;
      end else if (has_hit) begin
        // A resident QP with no requester work takes on some only while
        // another way of the set stays free of requester holds. Otherwise
        // the doorbell is deferred and its index kept in the row.
        do_db_rsp  = 1'b1;
        do_release = op_replay;
        do_touch   = 1'b1;
        if (!hit_requester_free || requester_room) begin
          do_stale_clear = hit_stale;
          do_map         = hit_stale && map_pending;
        end else begin
          db_status                = LOOKUP_DEFERRED;
          do_stale_set             = 1'b1;
          do_map                   = 1'b1;
          map_mark                 = 1'b1;
          count_event[CntDeferred] = 1'b1;
        end
      end else if (has_free_miss && has_victim && requester_room) begin
        do_allocate    = 1'b1;
        allocate_claim = 1'b1;
        allocate_parks = 1'b1;
        do_park_db     = 1'b1;
        park_entry     = free_miss;
      end else begin
        do_db_rsp                = 1'b1;
        db_status                = LOOKUP_DEFERRED;
        do_job                   = 1'b1;
        job_kind                 = JobSqPi;
        job_qpn                  = op_qpn;
        do_map                   = 1'b1;
        map_mark                 = 1'b1;
        count_event[CntDeferred] = 1'b1;
      end
    end else if (op_cmd) begin
      if (op_invalid) begin
        do_cmd_rsp = 1'b1;
        cmd_status = LOOKUP_INVALID;
      end else if (op_replay) begin
        do_release = 1'b1;
        do_touch   = 1'b1;
        unique case (command_op)
          CTXCMD_MODIFY: do_cmd_slice = 1'b1;
          CTXCMD_QUERY: begin
            do_cmd_query = 1'b1;
            do_job       = 1'b1;
            job_kind     = JobQuery;
            job_slot     = hit_slot;
            job_qpn      = op_qpn;
          end
          default:       do_cmd_rsp = 1'b1;
        endcase
      end else begin
        unique case (command_op)
          CTXCMD_RQ_DB: begin
            dispatch_payload.kind  = RX_RQ_DB;
            dispatch_payload.rq_pi = command_rq_pi;
            dispatch_payload.desc  = '0;
            park_payload           = dispatch_payload;
            if (entry_waits) begin
              do_park_rx = park_room;
              do_touch   = park_room;
              do_cmd_rsp = 1'b1;
              cmd_status = park_room ? LOOKUP_HIT : LOOKUP_BUSY;
            end else if (has_hit) begin
              do_dispatch = 1'b1;
              do_touch    = 1'b1;
              do_cmd_rsp  = 1'b1;
            end else begin
              do_job     = 1'b1;
              job_kind   = JobRqPi;
              job_qpn    = op_qpn;
              do_cmd_rsp = 1'b1;
              cmd_status = LOOKUP_DEFERRED;
            end
          end
          CTXCMD_DESTROY: begin
            do_cmd_rsp = 1'b1;
            if (entry_waits || (has_hit && hit_pinned)) begin
              cmd_status = LOOKUP_BUSY;
            end else if (has_hit) begin
              do_cmd_rsp   = 1'b0;
              do_cmd_slice = 1'b1;
              cmd_slice_op = SLICE_FREE;
              do_free_way  = 1'b1;
              do_touch     = 1'b1;
              do_map       = map_pending;
            end else begin
              cmd_rsp_slot = '0;
              do_map       = map_pending;
            end
          end
          CTXCMD_CREATE: begin
            if (has_entry || (has_hit && hit_pinned)) begin
              do_cmd_rsp = 1'b1;
              cmd_status = LOOKUP_BUSY;
            end else if (has_hit) begin
              do_cmd_slice = 1'b1;
              cmd_slice_op = SLICE_FILL;
              do_touch     = 1'b1;
            end else if (has_free_miss && has_victim) begin
              do_allocate     = 1'b1;
              allocate_create = 1'b1;
              allocate_parks  = 1'b1;
              do_park_cmd     = 1'b1;
              park_entry      = free_miss;
            end else begin
              do_cmd_rsp = 1'b1;
              cmd_status = LOOKUP_BUSY;
            end
          end
          default: begin
            if (entry_waits) begin
              do_park_cmd = 1'b1;
              do_touch    = 1'b1;
            end else if (has_hit && command_op == CTXCMD_QUERY) begin
              do_cmd_query = 1'b1;
              do_job       = 1'b1;
              job_kind     = JobQuery;
              job_slot     = hit_slot;
              job_qpn      = op_qpn;
              do_touch     = 1'b1;
            end else if (has_hit) begin
              // A move to Reset also drops a deferred doorbell
              do_cmd_slice   = 1'b1;
              do_touch       = 1'b1;
              do_stale_clear = command_resets && hit_stale;
              do_map         = command_resets && hit_stale && map_pending;
            end else if (has_free_miss && has_victim) begin
              do_allocate    = 1'b1;
              allocate_defer = map_pending;
              allocate_parks = 1'b1;
              do_park_cmd    = 1'b1;
              park_entry     = free_miss;
            end else begin
              do_cmd_rsp = 1'b1;
              cmd_status = LOOKUP_BUSY;
            end
          end
        endcase
      end
      count_event[CntBusy] = do_cmd_rsp && (cmd_status == LOOKUP_BUSY) && !cmd_error;
    end else if (op_load) begin
      if (op_invalid || load_cleared) begin
        do_map = 1'b0;
      end else if (has_hit && hit_stale) begin
        // Deferred doorbell of a resident QP, answered once there is room
        if (requester_room) begin
          do_db_rsp      = 1'b1;
          do_touch       = 1'b1;
          do_stale_clear = 1'b1;
          do_map         = map_pending;
        end
      end else if (has_entry) begin
        // A load in progress may be a deferred one, so try again later
        do_map = 1'b0;
      end else if (has_hit) begin
        // Loaded for inbound work with the index kept back. Wake the slot
        // once it may take requester work.
        if (!hit_requester_free || requester_room) begin
          do_db_rsp = 1'b1;
          db_wake   = 1'b1;
          do_touch  = 1'b1;
          do_map    = map_pending;
        end
      end else if (has_free_miss && has_victim && requester_room) begin
        do_allocate    = 1'b1;
        allocate_claim = 1'b1;
      end
    end

    // A new way: write the victim back and fetch unless created. A load for
    // inbound work or a command keeps a deferred doorbell out of nr_sched,
    // so the QP stays marked in the map and the loader wakes it later.
    if (do_allocate) begin
      do_touch  = 1'b1;
      touch_way = victim;
      do_job    = victim_valid;
      job_kind  = JobWriteback;
      job_slot  = victim_slot;
      job_qpn   = victim_qpn;
      do_map    = map_pending;
      map_mark  = allocate_defer;
      count_event[CntMiss] = !allocate_create;
    end
  end

`ifndef SYNTHESIS
  // Reset-free combinational block, so the checks are immediate
  always_comb begin
    if (do_allocate) begin
      allocate_has_victim :
      assert (has_victim)
      else $error("nr_ctx_decide allocation without a victim");
    end
  end
`endif

endmodule
