// =============================================================================
// nr_ctx.sv
// QP context cache, lookup, fill and writeback
// =============================================================================

module nr_ctx
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rx_desc_t = nr_rx_desc_t,
    parameter type rx_slot_desc_t = nr_rx_slot_desc_t,
    parameter type db_lookup_req_t = nr_db_lookup_req_t,
    parameter type db_lookup_rsp_t = nr_db_lookup_rsp_t,
    parameter type ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type ctx_cmd_rsp_t = nr_ctx_cmd_rsp_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input nr_csr_t csr,

    // RX descriptors from nr_pkt
    input  logic     rx_valid,
    output logic     rx_ready,
    input  rx_desc_t rx_desc,

    // Requests and RQ doorbells to nr_rsp, responses to nr_rtx
    output logic          rx_req_valid,
    input  logic          rx_req_ready,
    output rx_slot_desc_t rx_req,
    output logic          rx_rsp_valid,
    input  logic          rx_rsp_ready,
    output rx_slot_desc_t rx_rsp,

    // Dropped packets release their RX buffer space
    output logic         rxb_free_valid,
    input  logic         rxb_free_ready,
    output nr_rxb_span_t rxb_free,

    // Doorbell lookups from nr_sched
    input  logic           db_lookup_valid,
    output logic           db_lookup_ready,
    input  db_lookup_req_t db_lookup,
    output logic           db_lookup_rsp_valid,
    input  logic           db_lookup_rsp_ready,
    output db_lookup_rsp_t db_lookup_rsp,

    // RQ doorbells from nr_cmd
    input  logic      rq_db_valid,
    output logic      rq_db_ready,
    input  nr_sq_db_t rq_db,

    // Commands from nr_cmd
    input  logic         ctx_cmd_valid,
    output logic         ctx_cmd_ready,
    input  ctx_cmd_req_t ctx_cmd,
    output logic         ctx_cmd_rsp_valid,
    output ctx_cmd_rsp_t ctx_cmd_rsp,

    // Slice bus. slice_req_valid is asserted only in a cycle in which every
    // owner's slice_req_ready is high, and is the transfer itself.
    output logic                             slice_req_valid,
    input  logic       [NUM_SLICE_UNITS-1:0] slice_req_ready,
    output slice_req_t                       slice_req,
    input  logic       [NUM_SLICE_UNITS-1:0] slice_rsp_valid,
    input  slice_rsp_t [NUM_SLICE_UNITS-1:0] slice_rsp,

    // Pins held by the units
    input logic [NUM_HOLDERS-1:0][Cfg.num_slots-1:0] hold,

    // Context fill reads
    output logic            dma_rd_req_valid,
    input  logic            dma_rd_req_ready,
    output nr_dma_rd_req_t  dma_rd_req,
    input  logic            dma_rd_data_valid,
    output logic            dma_rd_data_ready,
    input  nr_dma_rd_data_t dma_rd_data,

    // Writebacks and deferred producer-index writes
    output logic            dma_wr_req_valid,
    input  logic            dma_wr_req_ready,
    output nr_dma_wr_req_t  dma_wr_req,
    output logic            dma_wr_data_valid,
    input  logic            dma_wr_data_ready,
    output nr_dma_wr_data_t dma_wr_data,
    input  logic            dma_wr_done_valid,
    input  nr_dma_wr_done_t dma_wr_done,

    // Host error outcomes, to nr_cmd
    output logic       uevent_valid,
    input  logic       uevent_ready,
    output nr_uevent_t uevent,

    output logic [CNT_CTX_NUM-1:0][STAT_W-1:0] counters
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned Ways = Cfg.ctx_ways;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned NumSets = NumSlots / Ways;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned TagW = LQPN_W - SetW;
  localparam int unsigned AgeW = Ways * (Ways - 1) / 2;
  localparam int unsigned Misses = Cfg.ctx_misses;
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned ParkDepth = Cfg.park_depth;
  localparam int unsigned ParkW = $clog2(ParkDepth + 1);
  localparam int unsigned DbWaitDepth = 4;
  localparam int unsigned DbWaitW = $clog2(DbWaitDepth + 1);
  localparam int unsigned Tracks = Misses + 4;
  localparam int unsigned WaitW = $clog2(ParkDepth + DbWaitDepth + 2);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutDelay = 2;
  localparam int unsigned Pins = OutDepth + OutDelay;

  // Counter position of completed writebacks, the rest are set by u_decide
  localparam int unsigned CntWriteback = 5;

  // Writer job kind of a victim writeback, as in u_decide
  localparam logic [1:0] JobWriteback = 2'd0;

  // A stuck way holds a QP whose writeback failed. It is never a victim.
  // A stale way holds a resident QP whose SQ doorbell was deferred, with
  // the producer index that its nr_sched slice has not seen yet.
  typedef struct packed {
    logic                      stale_valid;
    logic [WayW-1:0]           stale_way;
    nr_idx_t                   stale_pi;
    logic [Ways-1:0]           stuck;
    logic [AgeW-1:0]           age;
    logic [Ways-1:0][TagW-1:0] tag;
    logic [Ways-1:0]           valid;
  } row_t;

  typedef enum logic [2:0] {
    KIND_RX,
    KIND_RQ_DB,
    KIND_DB,
    KIND_CMD,
    KIND_LOAD,
    KIND_ABORT
  } kind_e;

  typedef struct packed {
    kind_e            kind;
    logic             replay;
    logic [MissW-1:0] miss;
    nr_lqpn_t         qpn;
    logic             invalid;
    nr_idx_t          pi;
  } op_t;

  typedef struct packed {
    nr_lqpn_t         qpn;
    nr_idx_t          pi;
    logic [MissW-1:0] miss;
  } db_wait_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned age_index(int unsigned low, int unsigned high);
    return low * Ways - ((low * (low + 1)) >> 1) + (high - low - 1);
  endfunction

  function automatic logic [AgeW-1:0] touch(logic [AgeW-1:0] age, logic [WayW-1:0] way);
    logic [AgeW-1:0] result;
    result = age;
    for (int unsigned low = 0; low < Ways; low++) begin
      for (int unsigned high = low + 1; high < Ways; high++) begin
        if (WayW'(low) == way) begin
          result[age_index(low, high)] = 1'b0;
        end else if (WayW'(high) == way) begin
          result[age_index(low, high)] = 1'b1;
        end
      end
    end
    return result;
  endfunction

  function automatic logic [MissW-1:0] lowest_miss(logic [Misses-1:0] entries);
    logic [MissW-1:0] result;
    result = '0;
    for (int index = Misses - 1; index >= 0; index--) begin
      if (entries[index]) begin
        result = MissW'(index);
      end
    end
    return result;
  endfunction

  function automatic nr_slot_t slot_of(logic [SetW-1:0] set_index, logic [WayW-1:0] way);
    return SLOT_W'({set_index, way});
  endfunction

  function automatic logic is_request(logic [7:0] opcode);
    return (opcode <= 8'h0c) || (opcode == 8'h13) || (opcode == 8'h14) ||
        (opcode == 8'h16) || (opcode == 8'h17);
  endfunction

  function automatic logic is_response(logic [7:0] opcode);
    return (opcode >= 8'h0d) && (opcode <= 8'h12);
  endfunction

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // Issue stage
  logic                                clearing;
  logic              [       SetW-1:0] clear_set;
  logic                                pick_park;
  logic                                pick_abort;
  logic                                pick_cmd;
  logic                                pick_db_replay;
  logic                                pick_db;
  logic                                pick_rq;
  logic                                pick_load;
  logic                                pick_rx;
  logic              [      MissW-1:0] abort_pick;
  logic                                issue_fire;
  op_t                                 issue_op;
  rx_slot_desc_t                       issue_payload;
  logic              [       SetW-1:0] issue_set;
  rx_desc_t                            rx_in;
  db_lookup_req_t                      db_in;
  nr_sq_db_t                           rq_in;

  // Read stage
  logic                                s1_valid_q;
  op_t                                 s1_op_q;
  rx_slot_desc_t                       s1_payload_q;
  logic                                s1_advance;
  logic              [       SetW-1:0] s1_set;
  row_t                                s1_ram_row;
  logic              [       Ways-1:0] s1_miss_pin;
  logic              [       Ways-1:0] s1_miss_claim;
  logic              [     Misses-1:0] s1_miss_match;
  logic                                s1_park_replay;

  // Decision stage
  logic                                s2_valid_q;
  op_t                                 s2_op_q;
  rx_slot_desc_t                       s2_payload_q;
  logic                                s2_poisoned;
  logic                                s2_after_same_qpn;
  logic                                s2_fire;
  logic                                s2_resources;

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

  // Decision outcome
  logic              [       SetW-1:0] set;
  logic              [       TagW-1:0] tag;
  row_t                                row;
  row_t                                new_row;
  logic              [       Ways-1:0] hit;
  logic              [       Ways-1:0] pins;
  logic              [       Ways-1:0] free_of_requester;
  logic                                has_hit;
  logic              [       WayW-1:0] hit_way;
  logic                                has_entry;
  logic              [      MissW-1:0] entry;
  logic                                entry_waits;
  logic                                has_free_miss;
  logic              [      MissW-1:0] free_miss;
  logic                                has_victim;
  logic              [       WayW-1:0] victim;
  logic                                requester_room;
  logic                                park_room;
  logic                                opcode_response;
  nr_slot_t                            hit_slot;
  nr_slot_t                            victim_slot;
  logic                                do_touch;
  logic              [       WayW-1:0] touch_way;
  logic                                do_allocate;
  logic                                allocate_create;
  logic                                allocate_claim;
  logic                                allocate_parks;
  logic                                do_free_way;
  logic                                do_dispatch;
  rx_slot_desc_t                       dispatch_payload;
  logic                                do_drop;
  logic                                do_park_rx;
  rx_slot_desc_t                       park_payload;
  logic                                do_park_db;
  logic                                do_park_cmd;
  logic              [      MissW-1:0] park_entry;
  logic                                do_release;
  logic                                do_db_rsp;
  nr_lookup_status_e                   db_status;
  logic                                do_job;
  logic              [            1:0] job_kind;
  nr_slot_t                            job_slot;
  nr_lqpn_t                            job_qpn;
  nr_idx_t                             job_pi;
  nr_idx_t                             job_pi_kept;
  logic                                job_keep_pi;
  logic                                hit_stale;
  logic                                victim_stale;
  logic                                do_stale_set;
  logic                                do_stale_clear;
  logic                                command_resets;
  logic                                do_map;
  logic                                map_mark;
  logic                                map_pending;
  logic                                do_cmd_rsp;
  nr_lookup_status_e                   cmd_status;
  logic                                cmd_error;
  logic                                cmd_retry;
  nr_slot_t                            cmd_rsp_slot;
  logic                                do_cmd_slice;
  nr_slice_op_e                        cmd_slice_op;
  logic                                do_cmd_query;
  logic              [CNT_CTX_NUM-1:0] count_event;

  // Miss entries
  logic              [     Misses-1:0] miss_valid;
  logic              [     Misses-1:0] miss_filled;
  logic              [     Misses-1:0] miss_victim;
  logic              [     Misses-1:0] miss_write;
  logic              [     Misses-1:0] miss_waiting;
  logic              [     Misses-1:0] miss_failed;
  logic              [     Misses-1:0] miss_restore;
  logic              [     Misses-1:0] miss_quiet;
  logic              [     Misses-1:0] miss_abort_ready;
  nr_lqpn_t          [     Misses-1:0] miss_qpn;
  nr_lqpn_t          [     Misses-1:0] miss_victim_qpn;
  nr_slot_t          [     Misses-1:0] miss_slot;

  // Abort of a failed entry
  logic              [      MissW-1:0] abort_entry;
  logic                                abort_restore;
  logic              [       WayW-1:0] abort_way;
  logic                                abort_go;
  logic                                abort_event;
  logic                                event_space;
  nr_uevent_t                          event_data;
  logic              [            1:0] unused_event_count;
  logic                                touch_any;
  logic              [       WayW-1:0] touch_way_any;
  logic                                fill_grant;
  logic              [      MissW-1:0] fill_miss;

  // Park queue and doorbell wait
  logic                                park_head_valid;
  nr_lqpn_t                            park_head_qpn;
  logic              [      MissW-1:0] park_head_miss;
  rx_slot_desc_t                       park_data;
  logic              [      ParkW-1:0] park_used;
  logic              [      ParkW-1:0] rq_reserved;
  logic                                db_wait_valid;
  db_wait_t                            db_wait_head;
  logic              [    DbWaitW-1:0] db_wait_count;

  // Output queues
  logic                                rx_req_space;
  logic                                rx_rsp_space;
  logic                                db_rsp_space;
  logic                                drop_space;
  logic              [       Pins-1:0] req_pin_valid;
  nr_slot_t          [       Pins-1:0] req_pin_slot;
  logic              [       Pins-1:0] rsp_pin_valid;
  nr_slot_t          [       Pins-1:0] rsp_pin_slot;
  logic              [       Pins-1:0] db_pin_valid;
  nr_slot_t          [       Pins-1:0] db_pin_slot;
  db_lookup_rsp_t                      db_rsp_data;

  // Fetch, writer and map
  logic                                fetch_ready;
  logic                                image_valid;
  logic                                image_take;
  logic              [      MissW-1:0] image_miss;
  nr_qpc_t                             image;
  logic                                image_error;
  logic                                image_quiet;
  logic                                job_space;
  logic                                track_free;
  logic              [     Tracks-1:0] track_valid;
  logic              [     Tracks-1:0] track_poison;
  nr_lqpn_t          [     Tracks-1:0] track_qpn;
  logic                                victim_done_valid;
  logic              [      MissW-1:0] victim_done_miss;
  logic                                victim_done_error;
  logic                                read_valid;
  nr_slot_t                            read_slot;
  logic                                read_grant;
  logic                                victim_read_valid;
  logic              [      MissW-1:0] victim_read_miss;
  logic                                query_valid;
  nr_qpc_t                             query_image;
  logic                                writeback_done;
  logic                                map_space;
  logic                                load_valid;
  nr_lqpn_t                            load_qpn;
  logic                                load_stale;
  logic              [   NumSlots-1:0] hold_any;
  logic              [   NumSlots-1:0] hold_requester;

  // Commands
  logic                                cmd_issue_valid;
  logic                                cmd_issue_replay;
  logic              [      MissW-1:0] cmd_issue_miss;
  ctx_cmd_req_t                        command;
  logic                                cmd_pin_valid;
  nr_slot_t                            cmd_pin_slot;

  // Counters
  logic              [     STAT_W-1:0] counter_q            [CNT_CTX_NUM];
  logic                                unused_db_wait_ready;
  db_wait_t                            db_wait_entry;
  nr_rxb_span_t                        drop_span;
  logic              [            1:0] unused_drop_count;
  logic                                unused_csr;
  logic                                unused_command;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  nr_ctx_issue #(
      .rx_desc_t      (rx_desc_t),
      .db_lookup_req_t(db_lookup_req_t),
      .NumSets        (NumSets),
      .Misses         (Misses),
      .ParkDepth      (ParkDepth),
      .DbWaitDepth    (DbWaitDepth)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_valid        (rx_valid),
      .rx_ready        (rx_ready),
      .rx_desc         (rx_desc),
      .db_lookup_valid (db_lookup_valid),
      .db_lookup_ready (db_lookup_ready),
      .db_lookup       (db_lookup),
      .rq_db_valid     (rq_db_valid),
      .rq_db_ready     (rq_db_ready),
      .rq_db           (rq_db),
      .park_head_valid (park_head_valid),
      .park_head_miss  (park_head_miss),
      .park_used       (park_used),
      .db_wait_valid   (db_wait_valid),
      .db_wait_miss    (db_wait_head.miss),
      .db_wait_count   (db_wait_count),
      .miss_filled     (miss_filled),
      .miss_abort_ready(miss_abort_ready),
      .cmd_valid       (cmd_issue_valid),
      .load_valid      (load_valid),
      .stage_free      (!s1_valid_q || s1_advance),
      .decide_db       (s2_fire && s2_op_q.kind == KIND_DB && !s2_op_q.replay),
      .decide_rq       (s2_fire && s2_op_q.kind == KIND_RQ_DB),
      .decide_abort    (s2_fire && s2_op_q.kind == KIND_ABORT),
      .clearing        (clearing),
      .clear_set       (clear_set),
      .fire            (issue_fire),
      .pick_park       (pick_park),
      .pick_abort      (pick_abort),
      .pick_cmd        (pick_cmd),
      .pick_db_replay  (pick_db_replay),
      .pick_db         (pick_db),
      .pick_rq         (pick_rq),
      .pick_load       (pick_load),
      .pick_rx         (pick_rx),
      .abort_pick      (abort_pick),
      .rx_in           (rx_in),
      .db_in           (db_in),
      .rq_in           (rq_in),
      .rq_reserved     (rq_reserved)
  );

  always_comb begin
    issue_op           = '0;
    issue_payload      = '0;
    issue_payload.kind = RX_PKT;
    if (pick_park) begin
      issue_op.kind   = KIND_RX;
      issue_op.replay = 1'b1;
      issue_op.miss   = park_head_miss;
      issue_op.qpn    = park_head_qpn;
    end else if (pick_abort) begin
      issue_op.kind = KIND_ABORT;
      issue_op.miss = abort_pick;
      issue_op.qpn  = miss_restore[abort_pick] ? miss_victim_qpn[abort_pick] : miss_qpn[abort_pick];
    end else if (pick_cmd) begin
      issue_op.kind    = KIND_CMD;
      issue_op.replay  = cmd_issue_replay;
      issue_op.miss    = cmd_issue_miss;
      issue_op.qpn     = command.qpn;
      issue_op.invalid = (command.qpn < LQPN_W'(2));
      issue_op.pi      = command.rq_pi;
    end else if (pick_db_replay) begin
      issue_op.kind   = KIND_DB;
      issue_op.replay = 1'b1;
      issue_op.miss   = db_wait_head.miss;
      issue_op.qpn    = db_wait_head.qpn;
      issue_op.pi     = db_wait_head.pi;
    end else if (pick_db) begin
      issue_op.kind    = KIND_DB;
      issue_op.qpn     = db_in.qpn;
      issue_op.invalid = (db_in.qpn < LQPN_W'(2));
      issue_op.pi      = db_in.pi;
    end else if (pick_rq) begin
      issue_op.kind       = KIND_RQ_DB;
      issue_op.qpn        = rq_in.qpn;
      issue_op.invalid    = (rq_in.qpn < LQPN_W'(2));
      issue_op.pi         = rq_in.pi;
      issue_payload.kind  = RX_RQ_DB;
      issue_payload.rq_pi = rq_in.pi;
    end else if (pick_load) begin
      issue_op.kind    = KIND_LOAD;
      issue_op.qpn     = load_qpn;
      issue_op.invalid = (load_qpn < LQPN_W'(2)) || load_stale;
    end else if (pick_rx) begin
      issue_op.kind = KIND_RX;
      issue_op.qpn = rx_in.dest_qp[LQPN_W-1:0];
      issue_op.invalid   = (rx_in.dest_qp[QPN_W-1:LQPN_W] != '0) ||
          (rx_in.dest_qp[LQPN_W-1:0] < LQPN_W'(2)) ||
          !(is_request(rx_in.opcode) || is_response(rx_in.opcode));
      issue_payload.desc = rx_in;
    end
  end

  assign issue_set = issue_op.qpn[SetW-1:0];

  // ---------------------------------------------------------------------------
  // Tag RAM
  // ---------------------------------------------------------------------------

  // One read per issued lookup and one write per decision. A read that
  // meets the write of the same set takes the write log instead.
  nr_ram_1r1w #(
      .Depth(NumSets),
      .Width($bits(row_t))
  ) u_tags (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (s2_fire || clearing),
      .waddr(clearing ? clear_set : set),
      .wdata(clearing ? '0 : new_row),
      .re   (issue_fire),
      .raddr(issue_set),
      .rdata(s1_ram_row)
  );

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  assign s1_advance     = s1_valid_q && (!s2_valid_q || s2_fire);
  assign s1_set         = s1_op_q.qpn[SetW-1:0];
  assign s1_park_replay = (s1_op_q.kind == KIND_RX) && s1_op_q.replay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_op_q    <= '0;
    end else if (issue_fire) begin
      s1_valid_q <= 1'b1;
      s1_op_q    <= issue_op;
    end else if (s1_advance) begin
      s1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_fire) begin
      s1_payload_q <= issue_payload;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_op_q    <= '0;
    end else if (s1_advance) begin
      s2_valid_q <= 1'b1;
      s2_op_q    <= s1_op_q;
    end else if (s2_fire) begin
      s2_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_payload_q <= s1_park_replay ? park_data : s1_payload_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision: view of the set
  // ---------------------------------------------------------------------------

  assign set = s2_op_q.qpn[SetW-1:0];
  assign tag = s2_op_q.qpn[LQPN_W-1:SetW];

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
      .s1_qpn           (s1_op_q.qpn),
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
      .s2_valid         (s2_valid_q),
      .s2_fire          (s2_fire),
      .s2_qpn           (s2_op_q.qpn),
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

  assign entry_waits   = has_entry &&
      (!miss_filled[entry] || miss_waiting[entry] || miss_failed[entry]);
  assign has_free_miss = (miss_valid != '1);
  assign free_miss = lowest_miss(~miss_valid);
  assign hit_slot = slot_of(set, hit_way);
  assign victim_slot = slot_of(set, victim);

  assign park_room = (32'(park_used) + 32'(rq_reserved) < ParkDepth);
  assign opcode_response = (s2_payload_q.kind == RX_PKT) && is_response(s2_payload_q.desc.opcode);

  // ---------------------------------------------------------------------------
  // Decision: outcome
  // ---------------------------------------------------------------------------

  nr_ctx_decide #(
      .payload_t(rx_slot_desc_t),
      .Ways     (Ways),
      .Misses   (Misses)
  ) u_decide (
      .op_rx             (s2_op_q.kind == KIND_RX),
      .op_rq_db          (s2_op_q.kind == KIND_RQ_DB),
      .op_db             (s2_op_q.kind == KIND_DB),
      .op_cmd            (s2_op_q.kind == KIND_CMD),
      .op_load           (s2_op_q.kind == KIND_LOAD),
      .op_replay         (s2_op_q.replay),
      .op_invalid        (s2_op_q.invalid),
      .op_qpn            (s2_op_q.qpn),
      .op_pi             (s2_op_q.pi),
      .payload           (s2_payload_q),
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
      .victim_valid      (row.valid[victim]),
      .victim_qpn        ({row.tag[victim], set}),
      .requester_room    (requester_room),
      .hit_requester_free(free_of_requester[hit_way]),
      .hit_stale         (hit_stale),
      .has_entry         (has_entry),
      .entry_waits       (entry_waits),
      .replay_failed     (miss_failed[s2_op_q.miss]),
      .replay_restore    (miss_restore[s2_op_q.miss]),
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
  assign abort_entry = s2_op_q.miss;
  assign abort_restore = miss_restore[abort_entry];
  assign abort_way = miss_slot[abort_entry][WayW-1:0];
  assign abort_go      = (s2_op_q.kind == KIND_ABORT) && miss_abort_ready[abort_entry] &&
      !(abort_restore && has_entry);
  assign abort_event = abort_go && (abort_restore || !miss_quiet[abort_entry]);
  assign touch_any = do_touch || abort_go;
  assign touch_way_any = abort_go ? abort_way : touch_way;

  always_comb begin
    event_data      = '0;
    event_data.kind = abort_restore ? UEV_CTX_WR_ERR : UEV_CTX_RD_ERR;
    event_data.slot = miss_slot[abort_entry];
    event_data.qpn  = QPN_W'(s2_op_q.qpn);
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

  // Resources a decision may need are checked together, by kind
  always_comb begin
    s2_resources = job_space && track_free && map_space && fetch_ready && drop_space;
    unique case (s2_op_q.kind)
      KIND_RX, KIND_RQ_DB, KIND_CMD: s2_resources = s2_resources && rx_req_space && rx_rsp_space;
      KIND_DB, KIND_LOAD: s2_resources = s2_resources && db_rsp_space;
      KIND_ABORT: s2_resources = event_space;
      default: ;
    endcase
  end

  assign s2_fire = s2_valid_q && s2_resources;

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
      new_row.stale_pi    = s2_op_q.pi;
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
      last_claim_q     <= allocate_claim || (s2_op_q.kind == KIND_DB) ||
          (s2_op_q.kind == KIND_LOAD && do_db_rsp) || (do_dispatch && opcode_response);
      last_allocated_q <= do_allocate;
      last_cleared_q <= do_map && !map_mark;
      last_miss_q <= free_miss;
    end
  end

  // ---------------------------------------------------------------------------
  // Miss entries
  // ---------------------------------------------------------------------------

  nr_ctx_miss #(
      .Misses (Misses),
      .Ways   (Ways),
      .NumSets(NumSets),
      .WaitW  (WaitW)
  ) u_miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (s2_fire && do_allocate),
      .alloc_index      (free_miss),
      .alloc_qpn        (s2_op_q.qpn),
      .alloc_slot       (victim_slot),
      .alloc_claim      (allocate_claim),
      .alloc_victim     (row.valid[victim]),
      .alloc_victim_qpn ({row.tag[victim], set}),
      .alloc_fetch      (!allocate_create),
      .alloc_parks      (allocate_parks),
      .park_valid       (s2_fire && (do_park_rx || do_park_db || do_park_cmd)),
      .park_index       (park_entry),
      .release_valid    (s2_fire && do_release),
      .release_index    (s2_op_q.miss),
      .victim_read_valid(victim_read_valid),
      .victim_read_index(victim_read_miss),
      .victim_done_valid(victim_done_valid),
      .victim_done_index(victim_done_miss),
      .victim_done_error(victim_done_error),
      .image_valid      (image_take),
      .image_index      (image_miss),
      .image_error      (image_error),
      .image_quiet      (image_quiet),
      .fill_valid       (fill_grant),
      .fill_index       (fill_miss),
      .abort_valid      (s2_fire && abort_go),
      .abort_index      (abort_entry),
      .lookup_qpn       (s1_op_q.qpn),
      .lookup_set       (s1_set),
      .lookup_match     (s1_miss_match),
      .lookup_pin       (s1_miss_pin),
      .lookup_claim     (s1_miss_claim),
      .valid            (miss_valid),
      .filled           (miss_filled),
      .victim_pending   (miss_victim),
      .write_pending    (miss_write),
      .waiting          (miss_waiting),
      .failed           (miss_failed),
      .restore          (miss_restore),
      .quiet            (miss_quiet),
      .abort_ready      (miss_abort_ready),
      .qpn              (miss_qpn),
      .victim_qpn       (miss_victim_qpn),
      .slot             (miss_slot)
  );

  // ---------------------------------------------------------------------------
  // Park queue and doorbell wait
  // ---------------------------------------------------------------------------

  nr_ctx_park #(
      .T     (rx_slot_desc_t),
      .Depth (ParkDepth),
      .MissW (MissW),
      .CountW(ParkW)
  ) u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_valid   (s2_fire && do_park_rx),
      .push_data    (park_payload),
      .push_qpn     (s2_op_q.qpn),
      .push_miss    (park_entry),
      .head_valid   (park_head_valid),
      .head_qpn     (park_head_qpn),
      .head_miss    (park_head_miss),
      .select       (issue_fire && pick_park),
      .select_data  (park_data),
      .release_entry(s1_advance && s1_park_replay),
      .used         (park_used)
  );

  assign db_wait_entry.qpn  = s2_op_q.qpn;
  assign db_wait_entry.pi   = s2_op_q.pi;
  assign db_wait_entry.miss = park_entry;

  nr_fifo #(
      .T    (db_wait_t),
      .Depth(DbWaitDepth)
  ) u_db_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && do_park_db),
      .push_ready(unused_db_wait_ready),
      .push_data (db_wait_entry),
      .pop_valid (db_wait_valid),
      .pop_ready (issue_fire && pick_db_replay),
      .pop_data  (db_wait_head),
      .count     (db_wait_count)
  );

  // ---------------------------------------------------------------------------
  // Output queues  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  nr_ctx_outq #(
      .T    (rx_slot_desc_t),
      .Depth(OutDepth),
      .Delay(OutDelay)
  ) u_req_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && do_dispatch && !opcode_response),
      .push_space(rx_req_space),
      .push_data (dispatch_payload),
      .push_slot (hit_slot),
      .push_pin  (1'b1),
      .pop_valid (rx_req_valid),
      .pop_ready (rx_req_ready),
      .pop_data  (rx_req),
      .pin_valid (req_pin_valid),
      .pin_slot  (req_pin_slot)
  );

  nr_ctx_outq #(
      .T    (rx_slot_desc_t),
      .Depth(OutDepth),
      .Delay(OutDelay)
  ) u_rsp_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && do_dispatch && opcode_response),
      .push_space(rx_rsp_space),
      .push_data (dispatch_payload),
      .push_slot (hit_slot),
      .push_pin  (1'b1),
      .pop_valid (rx_rsp_valid),
      .pop_ready (rx_rsp_ready),
      .pop_data  (rx_rsp),
      .pin_valid (rsp_pin_valid),
      .pin_slot  (rsp_pin_slot)
  );

  always_comb begin
    db_rsp_data        = '0;
    db_rsp_data.status = db_status;
    db_rsp_data.slot   = (db_status == LOOKUP_HIT) ? hit_slot : '0;
    db_rsp_data.qpn    = s2_op_q.qpn;
    db_rsp_data.pi     = (s2_op_q.kind == KIND_LOAD) ? row.stale_pi : s2_op_q.pi;
  end

  nr_ctx_outq #(
      .T    (db_lookup_rsp_t),
      .Depth(OutDepth),
      .Delay(OutDelay)
  ) u_db_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && do_db_rsp),
      .push_space(db_rsp_space),
      .push_data (db_rsp_data),
      .push_slot (hit_slot),
      .push_pin  (db_status == LOOKUP_HIT),
      .pop_valid (db_lookup_rsp_valid),
      .pop_ready (db_lookup_rsp_ready),
      .pop_data  (db_lookup_rsp),
      .pin_valid (db_pin_valid),
      .pin_slot  (db_pin_slot)
  );

  assign drop_span.addr = s2_payload_q.desc.rxb_addr;
  assign drop_span.len  = s2_payload_q.desc.pay_len;

  nr_fifo #(
      .T    (nr_rxb_span_t),
      .Depth(2)
  ) u_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_fire && do_drop),
      .push_ready(drop_space),
      .push_data (drop_span),
      .pop_valid (rxb_free_valid),
      .pop_ready (rxb_free_ready),
      .pop_data  (rxb_free),
      .count     (unused_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Fetch, writer and map
  // ---------------------------------------------------------------------------

  nr_ctx_fetch #(
      .Misses(Misses),
      .Tracks(Tracks)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (csr.ctx_base),
      .push_valid       (s2_fire && do_allocate && !allocate_create),
      .push_ready       (fetch_ready),
      .push_miss        (free_miss),
      .push_qpn         (s2_op_q.qpn),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .image_valid      (image_valid),
      .image_ready      (image_take),
      .image_miss       (image_miss),
      .image            (image),
      .image_error      (image_error),
      .image_quiet      (image_quiet),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data_ready(dma_rd_data_ready),
      .dma_rd_data      (dma_rd_data)
  );

  nr_ctx_wb #(
      .Misses(Misses),
      .Tracks(Tracks)
  ) u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (csr.ctx_base),
      .job_valid        (s2_fire && do_job),
      .job_space        (job_space),
      .job_kind         (job_kind),
      .job_slot         (job_slot),
      .job_qpn          (job_qpn),
      .job_pi           (job_pi_kept),
      .job_keep_pi      (job_keep_pi),
      .job_miss         (free_miss),
      .track_free       (track_free),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .unpoison_valid   (s2_fire && abort_go && abort_restore),
      .unpoison_miss    (abort_entry),
      .victim_done_valid(victim_done_valid),
      .victim_done_miss (victim_done_miss),
      .victim_done_error(victim_done_error),
      .read_valid       (read_valid),
      .read_slot        (read_slot),
      .read_grant       (read_grant),
      .victim_read_valid(victim_read_valid),
      .victim_read_miss (victim_read_miss),
      .slice_rsp_valid  (slice_rsp_valid),
      .slice_rsp        (slice_rsp),
      .query_valid      (query_valid),
      .query_image      (query_image),
      .dma_wr_req_valid (dma_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       (dma_wr_req),
      .dma_wr_data_valid(dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      (dma_wr_data),
      .dma_wr_done_valid(dma_wr_done_valid),
      .dma_wr_done      (dma_wr_done),
      .writeback_done   (writeback_done)
  );

  always_comb begin
    hold_any = '0;
    for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
      hold_any = hold_any | hold[unit];
    end
    hold_requester = hold[HOLD_SCHED] | hold[HOLD_REQ] | hold[HOLD_RTX] | hold[HOLD_TMR];
  end

  nr_ctx_map #(
      .NumSlots(NumSlots),
      .Ways    (Ways)
  ) u_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (s2_fire && do_map),
      .op_space      (map_space),
      .op_mark       (map_mark),
      .op_qpn        (s2_op_q.qpn),
      .probe_qpn     (s2_op_q.qpn),
      .probe_pending (map_pending),
      .hold_any      (hold_any),
      .hold_requester(hold_requester),
      .load_valid    (load_valid),
      .load_ready    (issue_fire && pick_load),
      .load_qpn      (load_qpn),
      .load_stale    (load_stale)
  );

  // ---------------------------------------------------------------------------
  // Commands and the slice bus
  // ---------------------------------------------------------------------------

  nr_ctx_cmd #(
      .ctx_cmd_req_t(ctx_cmd_req_t),
      .ctx_cmd_rsp_t(ctx_cmd_rsp_t),
      .slice_req_t  (slice_req_t),
      .Misses       (Misses)
  ) u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .ctx_cmd_ready      (ctx_cmd_ready),
      .ctx_cmd            (ctx_cmd),
      .ctx_cmd_rsp_valid  (ctx_cmd_rsp_valid),
      .ctx_cmd_rsp        (ctx_cmd_rsp),
      .issue_valid        (cmd_issue_valid),
      .issue_replay       (cmd_issue_replay),
      .issue_miss         (cmd_issue_miss),
      .issue_take         (issue_fire && pick_cmd),
      .command            (command),
      .decide_valid       (s2_fire && s2_op_q.kind == KIND_CMD),
      .decide_respond     (do_cmd_rsp),
      .decide_status      (cmd_status),
      .decide_error       (cmd_error),
      .decide_retry       (cmd_retry),
      .decide_rsp_slot    (cmd_rsp_slot),
      .decide_park        (do_park_cmd),
      .decide_park_miss   (park_entry),
      .decide_create      (allocate_create),
      .decide_query       (do_cmd_query),
      .decide_slice       (do_cmd_slice),
      .decide_slice_op    (cmd_slice_op),
      .decide_slot        (hit_slot),
      .pin_valid          (cmd_pin_valid),
      .pin_slot           (cmd_pin_slot),
      .query_valid        (query_valid),
      .query_image        (query_image),
      .miss_filled        (miss_filled),
      .miss_victim_pending(miss_victim),
      .miss_write_pending (miss_write),
      .miss_failed        (miss_failed),
      .miss_slot          (miss_slot),
      .read_valid         (read_valid),
      .read_slot          (read_slot),
      .read_grant         (read_grant),
      .image_valid        (image_valid),
      .image_miss         (image_miss),
      .image              (image),
      .image_error        (image_error),
      .image_take         (image_take),
      .fill_valid         (fill_grant),
      .fill_miss          (fill_miss),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req)
  );

  // Only the context base is used here, and the command body stays in u_cmd
  assign unused_csr     = ^{csr.ackreq_period, csr.ack_tick, csr.rnr_tick, csr.pace_tick,
                            csr.local_mac};
  assign unused_command = ^{command.mask, command.qpc};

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
      s2_valid_q && s2_op_q.replay |-> has_hit && hit_slot == miss_slot[s2_op_q.miss])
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

  db_wait_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && do_park_db |-> db_wait_count != DbWaitW'(DbWaitDepth))
  else $error("nr_ctx doorbell wait overflow");

  park_room_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_fire && do_park_rx |-> 32'(park_used) < ParkDepth)
  else $error("nr_ctx park queue overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
