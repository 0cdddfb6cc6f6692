// =============================================================================
// nr_ctx_issue.sv
// Lookup input buffers and issue choice
// =============================================================================

module nr_ctx_issue
  import nr_pkg::*;
  import nr_ctx_pkg::*;
#(
    parameter type         rx_desc_t       = nr_rx_desc_t,
    parameter type         db_lookup_req_t = nr_db_lookup_req_t,
    parameter type         payload_t       = nr_rx_slot_desc_t,
    parameter type         op_t            = logic,
    parameter int unsigned NumSets         = 256,
    parameter int unsigned Misses          = 16,
    parameter int unsigned ParkDepth       = 64,
    parameter int unsigned DbWaitDepth     = 4,
    parameter int unsigned LaneDepth       = 4
) (
    input logic clk,
    input logic rst_n,

    // New work
    input  logic           rx_request_valid,
    output logic           rx_request_ready,
    input  rx_desc_t       rx_request,
    input  logic           rx_answer_valid,
    output logic           rx_answer_ready,
    input  rx_desc_t       rx_answer,
    input  logic           db_lookup_valid,
    output logic           db_lookup_ready,
    input  db_lookup_req_t db_lookup,
    input  logic           rq_db_valid,
    output logic           rq_db_ready,
    input  nr_sq_db_t      rq_db,

    // Work that waits inside the unit
    input logic                                       park_head_valid,
    input logic           [       $clog2(Misses)-1:0] park_head_miss,
    input nr_lqpn_t                                   park_head_qpn,
    input logic                                       park_head_response,
    input logic           [  $clog2(ParkDepth+1)-1:0] park_used,
    input logic                                       db_wait_valid,
    input logic           [       $clog2(Misses)-1:0] db_wait_miss,
    input nr_lqpn_t                                   db_wait_qpn,
    input nr_idx_t                                    db_wait_pi,
    input logic           [$clog2(DbWaitDepth+1)-1:0] db_wait_count,
    input logic           [               Misses-1:0] miss_filled,
    input logic           [               Misses-1:0] miss_abort_ready,
    input logic           [               Misses-1:0] miss_restore,
    input nr_lqpn_t       [               Misses-1:0] miss_qpn,
    input nr_lqpn_t       [               Misses-1:0] miss_victim_qpn,
    input logic                                       cmd_valid,
    input logic                                       cmd_replay,
    input logic           [       $clog2(Misses)-1:0] cmd_miss,
    input nr_ctx_cmd_op_e                             cmd_op,
    input nr_lqpn_t                                   cmd_qpn,
    input nr_idx_t                                    cmd_pi,
    input logic                                       load_valid,
    input nr_lqpn_t                                   load_qpn,
    input logic                                       load_stale,

    // Room reserved on the output queues
    input logic req_room,
    input logic rsp_room,
    input logic db_room,

    // Pipeline: room in the read stage, and what the decision retires
    input logic stage_free,
    input logic decide_db,
    input logic decide_rq,
    input logic decide_abort,

    // Choice, with the data of the new work
    output logic                               clearing,
    output logic     [    $clog2(NumSets)-1:0] clear_set,
    output logic                               fire,
    output logic                               pick_park,
    output logic                               pick_cmd,
    output logic                               pick_db_replay,
    output logic                               pick_load,
    output op_t                                op,
    output payload_t                           payload,
    output logic     [$clog2(ParkDepth+1)-1:0] rq_reserved
);

  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned ParkW = $clog2(ParkDepth + 1);
  localparam int unsigned DbWaitW = $clog2(DbWaitDepth + 1);

  logic                                     rx_req_in_valid;
  logic                                     rx_rsp_in_valid;
  rx_desc_t                                 rx_req_in;
  rx_desc_t                                 rx_rsp_in;
  rx_desc_t                                 rx_in;
  logic                                     pick_rx_rsp;
  logic                                     rsp_turn_q;
  logic           [$clog2(LaneDepth+1)-1:0] unused_req_count;
  logic           [$clog2(LaneDepth+1)-1:0] unused_rsp_count;
  db_lookup_req_t                           db_in;
  nr_sq_db_t                                rq_in;
  logic                                     cmd_to_req;
  logic                                     pick_abort;
  logic                                     pick_db;
  logic                                     pick_rq;
  logic                                     pick_rx;
  logic           [              MissW-1:0] abort_pick;
  logic                                     db_in_valid;
  logic                                     rq_in_valid;
  logic                                     clearing_q;
  logic           [               SetW-1:0] clear_set_q;
  logic                                     abort_busy_q;
  logic           [            DbWaitW-1:0] db_reserved_q;
  logic           [              ParkW-1:0] rq_reserved_q;

  // ---------------------------------------------------------------------------
  // Input buffers
  // ---------------------------------------------------------------------------

  // Requests and answers arrive on ports of their own and wait in the lane
  // of their kind, so an answer held by nr_rtx never stops requests, and a
  // request held by nr_rsp never stops answers. Order is kept within each
  // lane only.
  nr_fifo #(
      .T    (rx_desc_t),
      .Depth(LaneDepth)
  ) u_rx_req_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_request_valid),
      .push_ready(rx_request_ready),
      .push_data (rx_request),
      .pop_valid (rx_req_in_valid),
      .pop_ready (fire && pick_rx && !pick_rx_rsp),
      .pop_data  (rx_req_in),
      .count     (unused_req_count)
  );

  nr_fifo #(
      .T    (rx_desc_t),
      .Depth(LaneDepth)
  ) u_rx_rsp_in (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_answer_valid),
      .push_ready(rx_answer_ready),
      .push_data (rx_answer),
      .pop_valid (rx_rsp_in_valid),
      .pop_ready (fire && pick_rx && pick_rx_rsp),
      .pop_data  (rx_rsp_in),
      .count     (unused_rsp_count)
  );

  nr_skid #(
      .T(db_lookup_req_t)
  ) u_db_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_lookup_valid),
      .in_ready (db_lookup_ready),
      .in_data  (db_lookup),
      .out_valid(db_in_valid),
      .out_ready(fire && pick_db),
      .out_data (db_in)
  );

  nr_skid #(
      .T(nr_sq_db_t)
  ) u_rq_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_db_valid),
      .in_ready (rq_db_ready),
      .in_data  (rq_db),
      .out_valid(rq_in_valid),
      .out_ready(fire && pick_rq),
      .out_data (rq_in)
  );

  // ---------------------------------------------------------------------------
  // Tag RAM clear
  // ---------------------------------------------------------------------------

  // The tag RAM holds no reset, so every set is written empty after reset
  // before the first lookup issues.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_set_q <= '0;
    end else if (clearing_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == SetW'(NumSets - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  assign clearing   = clearing_q;
  assign clear_set  = clear_set_q;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  // Failed entries retire through the pipeline, one at a time, because the
  // abort rewrites their tag row.
  assign abort_pick = MissW'(ctx_lowest(CTX_LOWEST_W'(miss_abort_ready)));
  assign cmd_to_req = (cmd_op == CTXCMD_RQ_DB);

  // Replays go first so that parked work leaves ahead of new arrivals. New
  // doorbells take a waiting place, and RQ doorbells a park entry, before
  // they are issued, because neither may be dropped. An RQ doorbell leaves
  // one more entry free for a packet that parks in the same cycle.
  //
  // Work that may leave on an output queue is issued only with a place
  // reserved there, so the decision stage never waits on a unit downstream
  // and a stalled rx_rsp cannot hold back commands or doorbells.
  always_comb begin
    logic taken;
    pick_park      = 1'b0;
    pick_abort     = 1'b0;
    pick_cmd       = 1'b0;
    pick_db_replay = 1'b0;
    pick_db        = 1'b0;
    pick_rq        = 1'b0;
    pick_load      = 1'b0;
    pick_rx        = 1'b0;
    taken          = 1'b0;
    if (park_head_valid && miss_filled[park_head_miss] &&
        (park_head_response ? rsp_room : req_room)) begin
      pick_park = 1'b1;
      taken     = 1'b1;
    end
    if (!taken && (miss_abort_ready != '0) && !abort_busy_q) begin
      pick_abort = 1'b1;
      taken      = 1'b1;
    end
    if (!taken && cmd_valid && (!cmd_to_req || req_room)) begin
      pick_cmd = 1'b1;
      taken    = 1'b1;
    end
    if (!taken && db_wait_valid && miss_filled[db_wait_miss] && db_room) begin
      pick_db_replay = 1'b1;
      taken          = 1'b1;
    end
    if (!taken && db_in_valid && db_room &&
        (32'(db_wait_count) + 32'(db_reserved_q) < DbWaitDepth)) begin
      pick_db = 1'b1;
      taken   = 1'b1;
    end
    if (!taken && rq_in_valid && req_room &&
        (32'(park_used) + 32'(rq_reserved_q) + 1 < ParkDepth)) begin
      pick_rq = 1'b1;
      taken   = 1'b1;
    end
    if (!taken && load_valid && db_room) begin
      pick_load = 1'b1;
      taken     = 1'b1;
    end
    pick_rx_rsp = 1'b0;
    if (!taken && rx_rsp_in_valid && rsp_room && (rsp_turn_q || !rx_req_in_valid || !req_room)) begin
      pick_rx     = 1'b1;
      pick_rx_rsp = 1'b1;
    end else if (!taken && rx_req_in_valid && req_room) begin
      pick_rx = 1'b1;
    end
  end

  assign rx_in = pick_rx_rsp ? rx_rsp_in : rx_req_in;

  assign fire = !clearing_q && stage_free && (pick_park || pick_abort || pick_cmd ||
      pick_db_replay || pick_db || pick_rq || pick_load || pick_rx);

  // ---------------------------------------------------------------------------
  // Issued operation
  // ---------------------------------------------------------------------------

  always_comb begin
    op           = '0;
    payload      = '0;
    payload.kind = RX_PKT;
    if (pick_park) begin
      op.kind   = KIND_RX;
      op.lane   = park_head_response ? LANE_RSP : LANE_REQ;
      op.replay = 1'b1;
      op.miss   = park_head_miss;
      op.qpn    = park_head_qpn;
    end else if (pick_abort) begin
      op.kind = KIND_ABORT;
      op.miss = abort_pick;
      op.qpn  = miss_restore[abort_pick] ? miss_victim_qpn[abort_pick] : miss_qpn[abort_pick];
    end else if (pick_cmd) begin
      op.kind    = KIND_CMD;
      op.lane    = cmd_to_req ? LANE_REQ : LANE_NONE;
      op.replay  = cmd_replay;
      op.miss    = cmd_miss;
      op.qpn     = cmd_qpn;
      op.invalid = (cmd_qpn < LQPN_W'(2));
      op.pi      = cmd_pi;
    end else if (pick_db_replay) begin
      op.kind   = KIND_DB;
      op.lane   = LANE_DB;
      op.replay = 1'b1;
      op.miss   = db_wait_miss;
      op.qpn    = db_wait_qpn;
      op.pi     = db_wait_pi;
    end else if (pick_db) begin
      op.kind    = KIND_DB;
      op.lane    = LANE_DB;
      op.qpn     = db_in.qpn;
      op.invalid = (db_in.qpn < LQPN_W'(2));
      op.pi      = db_in.pi;
    end else if (pick_rq) begin
      op.kind       = KIND_RQ_DB;
      op.lane       = LANE_REQ;
      op.qpn        = rq_in.qpn;
      op.invalid    = (rq_in.qpn < LQPN_W'(2));
      op.pi         = rq_in.pi;
      payload.kind  = RX_RQ_DB;
      payload.rq_pi = rq_in.pi;
    end else if (pick_load) begin
      op.kind    = KIND_LOAD;
      op.lane    = LANE_DB;
      op.qpn     = load_qpn;
      op.invalid = (load_qpn < LQPN_W'(2)) || load_stale;
    end else if (pick_rx) begin
      op.kind = KIND_RX;
      op.lane = pick_rx_rsp ? LANE_RSP : LANE_REQ;
      op.qpn = rx_in.dest_qp[LQPN_W-1:0];
      op.invalid   = (rx_in.dest_qp[QPN_W-1:LQPN_W] != '0) ||
          (rx_in.dest_qp[LQPN_W-1:0] < LQPN_W'(2)) ||
          !(ctx_is_request(rx_in.opcode) || ctx_is_response(rx_in.opcode));
      payload.desc = rx_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Places held between issue and decision
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_q  <= 1'b0;
      db_reserved_q <= '0;
      rq_reserved_q <= '0;
      rsp_turn_q    <= 1'b0;
    end else begin
      // RX lanes take turns while both can issue
      if (fire && pick_rx) begin
        rsp_turn_q <= !pick_rx_rsp;
      end
      if (fire && pick_abort) begin
        abort_busy_q <= 1'b1;
      end else if (decide_abort) begin
        abort_busy_q <= 1'b0;
      end
      if ((fire && pick_db) && !decide_db) begin
        db_reserved_q <= db_reserved_q + 1'b1;
      end else if (!(fire && pick_db) && decide_db) begin
        db_reserved_q <= db_reserved_q - 1'b1;
      end
      if ((fire && pick_rq) && !decide_rq) begin
        rq_reserved_q <= rq_reserved_q + 1'b1;
      end else if (!(fire && pick_rq) && decide_rq) begin
        rq_reserved_q <= rq_reserved_q - 1'b1;
      end
    end
  end

  assign rq_reserved = rq_reserved_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  answers_on_answer_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_answer_valid |-> ctx_is_response(
      rx_answer.opcode
  ))
  else $error("nr_ctx_issue request on the answer port");

  requests_on_request_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_request_valid |-> !ctx_is_response(
      rx_request.opcode
  ))
  else $error("nr_ctx_issue answer on the request port");

  reserved_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(db_wait_count) + 32'(db_reserved_q) <= DbWaitDepth)
  else $error("nr_ctx_issue doorbell wait places overbooked");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
