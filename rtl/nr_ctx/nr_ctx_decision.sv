// =============================================================================
// nr_ctx_decision.sv
// Lookup decision stage, tag row update and counters
// =============================================================================

module nr_ctx_decision
  import nr_pkg::*;
  import nr_ctx_pkg::*;
#(
    parameter type         row_t           = logic,
    parameter type         op_t            = logic,
    parameter type         payload_t       = nr_rx_slot_desc_t,
    parameter type         ctx_cmd_req_t   = nr_ctx_cmd_req_t,
    parameter type         db_lookup_rsp_t = nr_db_lookup_rsp_t,
    parameter int unsigned Ways            = 8,
    parameter int unsigned NumSets         = 256,
    parameter int unsigned Misses          = 16,
    parameter int unsigned Tracks          = 20,
    parameter int unsigned OutDepth        = 4,
    parameter int unsigned OutDelay        = 2,
    parameter int unsigned NumSlots        = 2048,
    parameter int unsigned ParkDepth       = 64
) (
    input logic clk,
    input logic rst_n,

    // Read stage
    input logic                  s1_advance,
    input nr_lqpn_t              s1_qpn,
    input row_t                  s1_ram_row,
    input logic     [Misses-1:0] s1_miss_match,
    input logic     [  Ways-1:0] s1_miss_pin,
    input logic     [  Ways-1:0] s1_miss_claim,

    // Pins and host writes in flight
    input logic     [NUM_HOLDERS-1:0][NumSlots-1:0] hold,
    input logic     [   NumSlots-1:0]               hold_any,
    input logic                                     cmd_pin_valid,
    input nr_slot_t                                 cmd_pin_slot,
    input logic     [     Tracks-1:0]               track_valid,
    input logic     [     Tracks-1:0]               track_poison,
    input nr_lqpn_t [     Tracks-1:0]               track_qpn,

    // Operation in the decision stage and the state it decides on
    input logic                                   s2_valid,
    input op_t                                    s2_op,
    input payload_t                               s2_payload,
    input ctx_cmd_req_t                           command,
    input logic         [             Misses-1:0] miss_valid,
    input logic         [             Misses-1:0] miss_filled,
    input logic         [             Misses-1:0] miss_waiting,
    input logic         [             Misses-1:0] miss_failed,
    input logic         [             Misses-1:0] miss_restore,
    input logic         [             Misses-1:0] miss_quiet,
    input logic         [             Misses-1:0] miss_abort_ready,
    input nr_slot_t     [             Misses-1:0] miss_slot,
    input logic         [$clog2(ParkDepth+1)-1:0] park_used,
    input logic         [$clog2(ParkDepth+1)-1:0] rq_reserved,
    input logic                                   map_pending,
    input logic                                   job_space,
    input logic                                   track_free,
    input logic                                   map_space,
    input logic                                   fetch_ready,
    input logic                                   writeback_done,

    // Decision
    output logic                                    s2_fire,
    output logic              [$clog2(NumSets)-1:0] set,
    output row_t                                    new_row,
    output nr_slot_t                                hit_slot,
    output nr_slot_t                                victim_slot,
    output logic                                    victim_valid,
    output nr_lqpn_t                                victim_qpn,
    output logic              [ $clog2(Misses)-1:0] free_miss,
    output logic                                    do_allocate,
    output logic                                    allocate_create,
    output logic                                    allocate_claim,
    output logic                                    allocate_defer,
    output logic                                    allocate_parks,
    output logic                                    opcode_response,
    output logic                                    answer_dropped,
    output logic                                    do_park_rx,
    output payload_t                                park_payload,
    output logic                                    do_park_db,
    output logic                                    do_park_cmd,
    output logic              [ $clog2(Misses)-1:0] park_entry,
    output logic                                    do_release,
    output logic                                    do_job,
    output logic              [                1:0] job_kind,
    output nr_slot_t                                job_slot,
    output nr_lqpn_t                                job_qpn,
    output nr_idx_t                                 job_pi_kept,
    output logic                                    job_keep_pi,
    output logic                                    do_map,
    output logic                                    map_mark,
    output logic                                    do_cmd_rsp,
    output nr_lookup_status_e                       cmd_status,
    output logic                                    cmd_error,
    output logic                                    cmd_retry,
    output nr_slot_t                                cmd_rsp_slot,
    output logic                                    do_cmd_slice,
    output nr_slice_op_e                            cmd_slice_op,
    output logic                                    do_cmd_query,
    output logic                                    abort_go,
    output logic                                    abort_restore,
    output logic              [ $clog2(Misses)-1:0] abort_entry,

    // Output queues, with places reserved at issue
    input  logic           issue_valid,
    input  lane_e          issue_lane,
    output logic           req_room,
    output logic           rsp_room,
    output logic           db_room,
    output logic           rx_req_valid,
    input  logic           rx_req_ready,
    output payload_t       rx_req,
    output logic           rx_rsp_valid,
    input  logic           rx_rsp_ready,
    output payload_t       rx_rsp,
    output logic           db_lookup_rsp_valid,
    input  logic           db_lookup_rsp_ready,
    output db_lookup_rsp_t db_lookup_rsp,
    output logic           rxb_free_valid,
    input  logic           rxb_free_ready,
    output nr_rxb_span_t   rxb_free,

    // Host error outcomes and counters
    output logic                                     uevent_valid,
    input  logic                                     uevent_ready,
    output nr_uevent_t                               uevent,
    output logic       [CNT_CTX_NUM-1:0][STAT_W-1:0] counters
);

  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned TagW = LQPN_W - SetW;
  localparam int unsigned AgeW = Ways * (Ways - 1) / 2;
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned Pins = OutDepth + OutDelay;

  // Counter position of completed writebacks, the rest are set by u_decide
  localparam int unsigned CntWriteback = 5;

  // Writer job kind of a victim writeback, as in u_decide
  localparam logic [1:0] JobWriteback = 2'd0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic logic [AgeW-1:0] touch(logic [AgeW-1:0] age, logic [WayW-1:0] way);
    logic [AgeW-1:0] result;
    result = age;
    for (int unsigned low = 0; low < Ways; low++) begin
      for (int unsigned high = low + 1; high < Ways; high++) begin
        if (WayW'(low) == way) begin
          result[ctx_age_index(Ways, low, high)] = 1'b0;
        end else if (WayW'(high) == way) begin
          result[ctx_age_index(Ways, low, high)] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic nr_slot_t slot_of(logic [SetW-1:0] set_index, logic [WayW-1:0] way);
    return SLOT_W'({set_index, way});
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // Last decision, also the tag write log
  logic                                last_valid_q;
  logic              [       SetW-1:0] last_set_q;
  row_t                                last_row_q;
  logic                                last_touched_q;
  logic              [       WayW-1:0] last_way_q;
  logic                                last_retag_q;
  logic                                last_claim_q;
  logic                                last_allocated_q;
  logic                                last_cleared_q;
  logic              [      MissW-1:0] last_miss_q;

  // View of the set and the outcome
  logic              [       TagW-1:0] tag;
  row_t                                row;
  logic              [       Ways-1:0] hit;
  logic              [       Ways-1:0] pins;
  logic              [       Ways-1:0] free_of_requester;
  logic                                has_hit;
  logic              [       WayW-1:0] hit_way;
  logic                                has_entry;
  logic              [      MissW-1:0] entry;
  logic                                entry_waits;
  logic                                has_free_miss;
  logic                                has_victim;
  logic              [       WayW-1:0] victim;
  logic                                requester_room;
  logic                                park_room;
  logic                                s2_poisoned;
  logic                                s2_after_same_qpn;
  logic                                s2_resources;
  logic                                do_touch;
  logic              [       WayW-1:0] touch_way;
  logic                                do_free_way;
  nr_lookup_status_e                   db_status;
  logic                                db_wake;
  nr_idx_t                             job_pi;
  logic                                hit_stale;
  logic                                victim_stale;
  logic                                do_stale_set;
  logic                                do_stale_clear;
  logic                                command_resets;
  logic              [CNT_CTX_NUM-1:0] count_event;
  logic              [       WayW-1:0] abort_way;
  logic                                abort_event;
  logic                                event_space;
  nr_uevent_t                          event_data;
  logic              [            1:0] unused_event_count;
  logic                                touch_any;
  logic              [       WayW-1:0] touch_way_any;
  logic              [     STAT_W-1:0] counter_q          [CNT_CTX_NUM];
  logic                                do_dispatch;
  payload_t                            dispatch_payload;
  logic                                do_drop;
  logic                                drop_space;
  nr_rxb_span_t                        drop_span;
  logic                                do_db_rsp;
  db_lookup_rsp_t                      db_answer;
  logic              [       Pins-1:0] req_pin_valid;
  nr_slot_t          [       Pins-1:0] req_pin_slot;
  logic              [       Pins-1:0] rsp_pin_valid;
  nr_slot_t          [       Pins-1:0] rsp_pin_slot;
  logic              [       Pins-1:0] db_pin_valid;
  nr_slot_t          [       Pins-1:0] db_pin_slot;
  logic                                unused_input;

  // The command's QPN came in with the operation
  assign unused_input = ^command.qpn;

  // ---------------------------------------------------------------------------
  // Decision: view of the set
  // ---------------------------------------------------------------------------

  assign set = s2_op.qpn[SetW-1:0];
  assign tag = s2_op.qpn[LQPN_W-1:SetW];

  nr_ctx_view #(
      .row_t   (row_t),
      .Ways    (Ways),
      .NumSets (NumSets),
      .Misses  (Misses),
      .Tracks  (Tracks),
      .Pins    (Pins),
      .NumSlots(NumSlots)
  ) u_view (
      .clk              (clk),
      .rst_n            (rst_n),
      .s1_advance       (s1_advance),
      .s1_qpn           (s1_qpn),
      .s1_ram_row       (s1_ram_row),
      .s1_miss_match    (s1_miss_match),
      .s1_miss_pin      (s1_miss_pin),
      .s1_miss_claim    (s1_miss_claim),
      .hold             (hold),
      .req_pin_valid    (req_pin_valid),
      .req_pin_slot     (req_pin_slot),
      .rsp_pin_valid    (rsp_pin_valid),
      .rsp_pin_slot     (rsp_pin_slot),
      .db_pin_valid     (db_pin_valid),
      .db_pin_slot      (db_pin_slot),
      .cmd_pin_valid    (cmd_pin_valid),
      .cmd_pin_slot     (cmd_pin_slot),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .s2_valid         (s2_valid),
      .s2_fire          (s2_fire),
      .s2_qpn           (s2_op.qpn),
      .last_valid       (last_valid_q),
      .last_set         (last_set_q),
      .last_row         (last_row_q),
      .last_touched     (last_touched_q),
      .last_way         (last_way_q),
      .last_retag       (last_retag_q),
      .last_claim       (last_claim_q),
      .last_allocated   (last_allocated_q),
      .last_miss        (last_miss_q),
      .miss_valid       (miss_valid),
      .row              (row),
      .hit              (hit),
      .pins             (pins),
      .free_of_requester(free_of_requester),
      .has_hit          (has_hit),
      .hit_way          (hit_way),
      .has_entry        (has_entry),
      .entry            (entry),
      .has_victim       (has_victim),
      .victim           (victim),
      .requester_room   (requester_room),
      .poisoned         (s2_poisoned),
      .after_same_qpn   (s2_after_same_qpn)
  );

  assign victim_valid = row.valid[victim];
  assign victim_qpn = {row.tag[victim], set};

  assign entry_waits   = has_entry &&
      (!miss_filled[entry] || miss_waiting[entry] || miss_failed[entry]);
  assign has_free_miss = (miss_valid != '1);
  assign free_miss = MissW'(ctx_lowest(CTX_LOWEST_W'(~miss_valid)));
  assign hit_slot = slot_of(set, hit_way);
  assign victim_slot = slot_of(set, victim);

  assign park_room = (32'(park_used) + 32'(rq_reserved) < ParkDepth);
  assign opcode_response = (s2_payload.kind == RX_PKT) && ctx_is_response(s2_payload.desc.opcode);
  assign answer_dropped = s2_fire && do_drop && opcode_response;

  // ---------------------------------------------------------------------------
  // Decision: outcome
  // ---------------------------------------------------------------------------

  nr_ctx_decide #(
      .payload_t(payload_t),
      .Ways     (Ways),
      .Misses   (Misses)
  ) u_decide (
      .op_rx             (s2_op.kind == KIND_RX),
      .op_rq_db          (s2_op.kind == KIND_RQ_DB),
      .op_db             (s2_op.kind == KIND_DB),
      .op_cmd            (s2_op.kind == KIND_CMD),
      .op_load           (s2_op.kind == KIND_LOAD),
      .op_replay         (s2_op.replay),
      .op_invalid        (s2_op.invalid),
      .op_qpn            (s2_op.qpn),
      .op_pi             (s2_op.pi),
      .payload           (s2_payload),
      .command_op        (command.op),
      .command_rq_pi     (command.rq_pi),
      .command_resets    (command_resets),
      .has_hit           (has_hit),
      .hit_way           (hit_way),
      .hit_slot          (hit_slot),
      .hit_pinned        (pins[hit_way]),
      .has_victim        (has_victim && !s2_poisoned),
      .victim            (victim),
      .victim_slot       (victim_slot),
      .victim_valid      (victim_valid),
      .victim_qpn        (victim_qpn),
      .requester_room    (requester_room),
      .hit_requester_free(free_of_requester[hit_way]),
      .hit_stale         (hit_stale),
      .has_entry         (has_entry),
      .entry_waits       (entry_waits),
      .replay_failed     (miss_failed[s2_op.miss]),
      .replay_restore    (miss_restore[s2_op.miss]),
      .entry             (entry),
      .has_free_miss     (has_free_miss),
      .free_miss         (free_miss),
      .park_room         (park_room),
      .map_pending       (map_pending),
      .load_cleared      (s2_after_same_qpn && last_cleared_q),
      .do_touch          (do_touch),
      .touch_way         (touch_way),
      .do_allocate       (do_allocate),
      .allocate_create   (allocate_create),
      .allocate_claim    (allocate_claim),
      .allocate_defer    (allocate_defer),
      .allocate_parks    (allocate_parks),
      .do_free_way       (do_free_way),
      .do_dispatch       (do_dispatch),
      .dispatch_payload  (dispatch_payload),
      .do_drop           (do_drop),
      .do_park_rx        (do_park_rx),
      .park_payload      (park_payload),
      .do_park_db        (do_park_db),
      .do_park_cmd       (do_park_cmd),
      .park_entry        (park_entry),
      .do_release        (do_release),
      .do_db_rsp         (do_db_rsp),
      .db_status         (db_status),
      .db_wake           (db_wake),
      .do_job            (do_job),
      .job_kind          (job_kind),
      .job_slot          (job_slot),
      .job_qpn           (job_qpn),
      .job_pi            (job_pi),
      .do_map            (do_map),
      .map_mark          (map_mark),
      .do_cmd_rsp        (do_cmd_rsp),
      .cmd_status        (cmd_status),
      .cmd_error         (cmd_error),
      .cmd_retry         (cmd_retry),
      .cmd_rsp_slot      (cmd_rsp_slot),
      .do_cmd_slice      (do_cmd_slice),
      .cmd_slice_op      (cmd_slice_op),
      .do_cmd_query      (do_cmd_query),
      .do_stale_set      (do_stale_set),
      .do_stale_clear    (do_stale_clear),
      .count_event       (count_event)
  );

  // Deferred doorbells of resident QPs
  assign command_resets = (command.op == CTXCMD_MODIFY) && command.mask[ATTR_STATE] &&
      (command.qpc.attr.state[2:0] == 3'(QPS_RESET));
  assign hit_stale = has_hit && row.stale_valid && (row.stale_way == hit_way);
  assign victim_stale = row.stale_valid && (row.stale_way == victim);

  // An evicted stale way writes its deferred producer index into the image,
  // because its nr_sched slice still holds the older one.
  assign job_keep_pi = do_allocate && victim_stale && (job_kind == JobWriteback);
  assign job_pi_kept = job_keep_pi ? row.stale_pi : job_pi;

  // ---------------------------------------------------------------------------
  // Decision: abort of a failed entry
  // ---------------------------------------------------------------------------

  // A failed fetch frees the way. A failed writeback puts the victim's tag
  // back and marks the way stuck, once no other entry is loading the victim.
  // An abort that finds new waiters does nothing and is issued again.
  assign abort_entry = s2_op.miss;
  assign abort_restore = miss_restore[abort_entry];
  assign abort_way = miss_slot[abort_entry][WayW-1:0];
  assign abort_go      = (s2_op.kind == KIND_ABORT) && miss_abort_ready[abort_entry] &&
      !(abort_restore && has_entry);
  assign abort_event = abort_go && (abort_restore || !miss_quiet[abort_entry]);
  assign touch_any = do_touch || abort_go;
  assign touch_way_any = abort_go ? abort_way : touch_way;

  always_comb begin
    event_data      = '0;
    event_data.kind = abort_restore ? UEV_CTX_WR_ERR : UEV_CTX_RD_ERR;
    event_data.slot = miss_slot[abort_entry];
    event_data.qpn  = QPN_W'(s2_op.qpn);
  end

  nr_fifo #(
      .T    (nr_uevent_t),
      .Depth(2)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && abort_event),
      .push_ready(event_space),
      .push_data (event_data),
      .pop_valid (uevent_valid),
      .pop_ready (uevent_ready),
      .pop_data  (uevent),
      .count     (unused_event_count)
  );

  always_comb begin
    db_answer        = '0;
    db_answer.status = db_status;
    db_answer.wake   = db_wake;
    db_answer.slot   = (db_status == LOOKUP_HIT) ? hit_slot : '0;
    db_answer.qpn    = s2_op.qpn;
    db_answer.pi     = (s2_op.kind == KIND_LOAD) ? row.stale_pi : s2_op.pi;
  end

  // Resources a decision may need are checked together. Places on the
  // output queues were reserved at issue and are not checked here.
  assign s2_resources = (s2_op.kind == KIND_ABORT) ? event_space :
      (job_space && track_free && map_space && fetch_ready && drop_space);

  assign s2_fire = s2_valid && s2_resources;

  // New row and the write log
  always_comb begin
    new_row = row;
    if (do_allocate) begin
      new_row.valid[victim] = 1'b1;
      new_row.tag[victim]   = tag;
    end
    if (do_free_way) begin
      new_row.valid[hit_way] = 1'b0;
    end
    if (do_stale_set) begin
      new_row.stale_valid = 1'b1;
      new_row.stale_way   = hit_way;
      new_row.stale_pi    = s2_op.pi;
    end
    if (do_stale_clear || (do_free_way && hit_stale) || (do_allocate && victim_stale)) begin
      new_row.stale_valid = 1'b0;
    end
    if (abort_go) begin
      new_row.valid[abort_way] = abort_restore;
      new_row.tag[abort_way]   = tag;
      new_row.stuck[abort_way] = abort_restore;
    end
    if (touch_any) begin
      new_row.age = touch(row.age, touch_way_any);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q     <= 1'b0;
      last_set_q       <= '0;
      last_row_q       <= '0;
      last_touched_q   <= 1'b0;
      last_way_q       <= '0;
      last_retag_q     <= 1'b0;
      last_claim_q     <= 1'b0;
      last_allocated_q <= 1'b0;
      last_cleared_q   <= 1'b0;
      last_miss_q      <= '0;
    end else if (s2_fire) begin
      last_valid_q <= 1'b1;
      last_set_q <= set;
      last_row_q <= new_row;
      last_touched_q <= touch_any;
      last_way_q <= touch_way_any;
      last_retag_q <= do_allocate || do_free_way || abort_go;
      last_claim_q     <= allocate_claim || (s2_op.kind == KIND_DB) ||
          (s2_op.kind == KIND_LOAD && do_db_rsp) || (do_dispatch && opcode_response);
      last_allocated_q <= do_allocate;
      last_cleared_q <= do_map && !map_mark;
      last_miss_q <= free_miss;
    end
  end

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  assign drop_span.addr = s2_payload.desc.rxb_addr;
  assign drop_span.len  = s2_payload.desc.pay_len;

  nr_ctx_out #(
      .rx_slot_desc_t (payload_t),
      .db_lookup_rsp_t(db_lookup_rsp_t),
      .Depth          (OutDepth),
      .Delay          (OutDelay)
  ) u_out (
      .clk                (clk),
      .rst_n              (rst_n),
      .issue_valid        (issue_valid),
      .issue_lane         (issue_lane),
      .decide_valid       (s2_fire),
      .decide_lane        (s2_op.lane),
      .req_room           (req_room),
      .rsp_room           (rsp_room),
      .db_room            (db_room),
      .req_push           (s2_fire && do_dispatch && !opcode_response),
      .rsp_push           (s2_fire && do_dispatch && opcode_response),
      .dispatch           (dispatch_payload),
      .slot               (hit_slot),
      .db_push            (s2_fire && do_db_rsp),
      .db_answer          (db_answer),
      .drop_push          (s2_fire && do_drop),
      .drop_span          (drop_span),
      .drop_space         (drop_space),
      .rx_req_valid       (rx_req_valid),
      .rx_req_ready       (rx_req_ready),
      .rx_req             (rx_req),
      .rx_rsp_valid       (rx_rsp_valid),
      .rx_rsp_ready       (rx_rsp_ready),
      .rx_rsp             (rx_rsp),
      .db_lookup_rsp_valid(db_lookup_rsp_valid),
      .db_lookup_rsp_ready(db_lookup_rsp_ready),
      .db_lookup_rsp      (db_lookup_rsp),
      .rxb_free_valid     (rxb_free_valid),
      .rxb_free_ready     (rxb_free_ready),
      .rxb_free           (rxb_free),
      .req_pin_valid      (req_pin_valid),
      .req_pin_slot       (req_pin_slot),
      .rsp_pin_valid      (rsp_pin_valid),
      .rsp_pin_slot       (rsp_pin_slot),
      .db_pin_valid       (db_pin_valid),
      .db_pin_slot        (db_pin_slot)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < CNT_CTX_NUM; index++) begin
        counter_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < CNT_CTX_NUM; index++) begin
        if (s2_fire && count_event[index]) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
      if (writeback_done) begin
        counter_q[CntWriteback] <= counter_q[CntWriteback] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < CNT_CTX_NUM; index++) begin
      counters[index] = counter_q[index];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  victim_unpinned :
  assert property (@(posedge clk) disable iff (!rst_n) s2_fire && do_allocate |-> !pins[victim])
  else $error("nr_ctx pinned slot chosen as victim");

  victim_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && do_allocate |-> !hold_any[victim_slot])
  else $error("nr_ctx held slot %0d chosen as victim", victim_slot);

  requester_way_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && do_allocate && allocate_claim |-> $countones(
      free_of_requester
  ) >= 2)
  else $error("nr_ctx requester work took the last way free of requester holds");

  requester_hit_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && do_db_rsp && db_status == LOOKUP_HIT && free_of_requester[hit_way] |-> $countones(
      free_of_requester
  ) >= 2)
  else $error("nr_ctx doorbell hit took the last way free of requester holds");

  stale_resident :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && row.stale_valid |-> row.valid[row.stale_way])
  else $error("nr_ctx deferred doorbell recorded for an empty way");

  replay_hits :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid && s2_op.replay |-> has_hit && hit_slot == miss_slot[s2_op.miss])
  else $error("nr_ctx replay did not find its filled slot");

  abort_own_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && abort_go |-> row.valid[abort_way] && !row.stuck[abort_way] &&
      (abort_restore ? !has_hit : hit[abort_way]))
  else $error("nr_ctx abort of a way that its entry does not hold");

  stuck_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire |-> (new_row.stuck & row.stuck) == row.stuck && (new_row.valid & row.stuck) == row.stuck)
  else $error("nr_ctx stuck way released or evicted");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
