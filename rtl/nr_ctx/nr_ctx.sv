// =============================================================================
// nr_ctx.sv
// QP context cache, lookup, fill and writeback
// =============================================================================

module nr_ctx
  import nr_pkg::*;
  import nr_ctx_pkg::*;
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

    // RX descriptors from nr_pkt, requests and answers apart
    input  logic     rx_request_valid,
    output logic     rx_request_ready,
    input  rx_desc_t rx_request,
    input  logic     rx_answer_valid,
    output logic     rx_answer_ready,
    input  rx_desc_t rx_answer,

    // Requests and RQ doorbells to nr_rsp, responses to nr_rtx
    output logic          rx_req_valid,
    input  logic          rx_req_ready,
    output rx_slot_desc_t rx_req,
    output logic          rx_rsp_valid,
    input  logic          rx_rsp_ready,
    output rx_slot_desc_t rx_rsp,

    // Answers dropped here, free running, for the ACK timeout hold in nr_rtx
    output nr_answer_count_t answers_dropped,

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
  localparam int unsigned OutDepth = 4;
  localparam int unsigned RxLaneDepth = 4;
  localparam int unsigned OutDelay = 2;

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

  typedef struct packed {
    kind_e            kind;
    lane_e            lane;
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
  // Signals
  // ---------------------------------------------------------------------------

  // Issue stage
  logic                             clearing;
  logic              [    SetW-1:0] clear_set;
  logic                             pick_park;
  logic                             pick_cmd;
  logic                             pick_db_replay;
  logic                             pick_load;
  logic                             issue_fire;
  op_t                              issue_op;
  rx_slot_desc_t                    issue_payload;
  logic              [    SetW-1:0] issue_set;

  // Read stage
  logic                             s1_valid_q;
  op_t                              s1_op_q;
  rx_slot_desc_t                    s1_payload_q;
  logic                             s1_advance;
  logic              [    SetW-1:0] s1_set;
  row_t                             s1_ram_row;
  logic              [    Ways-1:0] s1_miss_pin;
  logic              [    Ways-1:0] s1_miss_claim;
  logic              [  Misses-1:0] s1_miss_match;
  logic                             s1_park_replay;

  // Decision stage
  logic                             s2_valid_q;
  op_t                              s2_op_q;
  rx_slot_desc_t                    s2_payload_q;
  logic                             s2_fire;
  logic              [    SetW-1:0] set;
  row_t                             new_row;
  nr_slot_t                         hit_slot;
  nr_slot_t                         victim_slot;
  logic                             victim_valid;
  nr_lqpn_t                         victim_qpn;
  logic              [   MissW-1:0] free_miss;
  logic                             do_allocate;
  logic                             allocate_create;
  logic                             allocate_claim;
  logic                             allocate_defer;
  logic                             allocate_parks;
  logic                             opcode_response;
  logic                             answer_dropped;
  logic                             do_park_rx;
  rx_slot_desc_t                    park_payload;
  logic                             do_park_db;
  logic                             do_park_cmd;
  logic              [   MissW-1:0] park_entry;
  logic                             do_release;
  logic                             do_job;
  logic              [         1:0] job_kind;
  nr_slot_t                         job_slot;
  nr_lqpn_t                         job_qpn;
  nr_idx_t                          job_pi_kept;
  logic                             job_keep_pi;
  logic                             do_map;
  logic                             map_mark;
  logic                             map_pending;
  logic                             do_cmd_rsp;
  nr_lookup_status_e                cmd_status;
  logic                             cmd_error;
  logic                             cmd_retry;
  nr_slot_t                         cmd_rsp_slot;
  logic                             do_cmd_slice;
  nr_slice_op_e                     cmd_slice_op;
  logic                             do_cmd_query;
  logic                             abort_go;
  logic                             abort_restore;
  logic              [   MissW-1:0] abort_entry;

  // Miss entries
  logic              [  Misses-1:0] miss_valid;
  logic              [  Misses-1:0] miss_filled;
  logic              [  Misses-1:0] miss_victim;
  logic              [  Misses-1:0] miss_write;
  logic              [  Misses-1:0] miss_waiting;
  logic              [  Misses-1:0] miss_failed;
  logic              [  Misses-1:0] miss_restore;
  logic              [  Misses-1:0] miss_deferred;
  logic              [  Misses-1:0] miss_quiet;
  logic              [  Misses-1:0] miss_abort_ready;
  nr_lqpn_t          [  Misses-1:0] miss_qpn;
  nr_lqpn_t          [  Misses-1:0] miss_victim_qpn;
  nr_slot_t          [  Misses-1:0] miss_slot;

  // Fill progress
  logic                             fill_grant;
  logic              [   MissW-1:0] fill_miss;

  // Park queue and doorbell wait
  logic                             park_head_valid;
  logic                             park_head_response;
  nr_lqpn_t                         park_head_qpn;
  logic              [   MissW-1:0] park_head_miss;
  rx_slot_desc_t                    park_data;
  logic              [   ParkW-1:0] park_used;
  logic              [   ParkW-1:0] rq_reserved;
  logic                             db_wait_valid;
  db_wait_t                         db_wait_head;
  logic              [ DbWaitW-1:0] db_wait_count;

  // Output queues
  logic                             req_room;
  logic                             rsp_room;
  logic                             db_room;

  // Fetch, writer and map
  logic                             fetch_ready;
  logic                             image_take;
  logic              [   MissW-1:0] image_miss;
  logic                             image_error;
  logic                             image_quiet;
  logic                             job_space;
  logic                             track_free;
  logic              [  Tracks-1:0] track_valid;
  logic              [  Tracks-1:0] track_poison;
  nr_lqpn_t          [  Tracks-1:0] track_qpn;
  logic                             victim_done_valid;
  logic              [   MissW-1:0] victim_done_miss;
  logic                             victim_done_error;
  logic                             victim_read_valid;
  logic              [   MissW-1:0] victim_read_miss;
  logic                             writeback_done;
  logic                             map_space;
  logic                             load_valid;
  nr_lqpn_t                         load_qpn;
  logic                             load_stale;
  logic              [NumSlots-1:0] hold_any;

  // Commands
  logic                             cmd_issue_valid;
  logic                             cmd_issue_replay;
  logic              [   MissW-1:0] cmd_issue_miss;
  ctx_cmd_req_t                     command;
  logic                             cmd_pin_valid;
  nr_slot_t                         cmd_pin_slot;

  // Unused and helper signals
  logic                             unused_db_wait_ready;
  db_wait_t                         db_wait_entry;
  logic                             unused_csr;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  nr_ctx_issue #(
      .rx_desc_t      (rx_desc_t),
      .db_lookup_req_t(db_lookup_req_t),
      .payload_t      (rx_slot_desc_t),
      .op_t           (op_t),
      .NumSets        (NumSets),
      .Misses         (Misses),
      .ParkDepth      (ParkDepth),
      .DbWaitDepth    (DbWaitDepth),
      .LaneDepth      (RxLaneDepth)
  ) u_issue (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_request_valid  (rx_request_valid),
      .rx_request_ready  (rx_request_ready),
      .rx_request        (rx_request),
      .rx_answer_valid   (rx_answer_valid),
      .rx_answer_ready   (rx_answer_ready),
      .rx_answer         (rx_answer),
      .db_lookup_valid   (db_lookup_valid),
      .db_lookup_ready   (db_lookup_ready),
      .db_lookup         (db_lookup),
      .rq_db_valid       (rq_db_valid),
      .rq_db_ready       (rq_db_ready),
      .rq_db             (rq_db),
      .park_head_valid   (park_head_valid),
      .park_head_miss    (park_head_miss),
      .park_head_qpn     (park_head_qpn),
      .park_head_response(park_head_response),
      .park_used         (park_used),
      .db_wait_valid     (db_wait_valid),
      .db_wait_miss      (db_wait_head.miss),
      .db_wait_qpn       (db_wait_head.qpn),
      .db_wait_pi        (db_wait_head.pi),
      .db_wait_count     (db_wait_count),
      .miss_filled       (miss_filled),
      .miss_abort_ready  (miss_abort_ready),
      .miss_restore      (miss_restore),
      .miss_qpn          (miss_qpn),
      .miss_victim_qpn   (miss_victim_qpn),
      .cmd_valid         (cmd_issue_valid),
      .cmd_replay        (cmd_issue_replay),
      .cmd_miss          (cmd_issue_miss),
      .cmd_op            (command.op),
      .cmd_qpn           (command.qpn),
      .cmd_pi            (command.rq_pi),
      .load_valid        (load_valid),
      .load_qpn          (load_qpn),
      .load_stale        (load_stale),
      .req_room          (req_room),
      .rsp_room          (rsp_room),
      .db_room           (db_room),
      .stage_free        (!s1_valid_q || s1_advance),
      .decide_db         (s2_fire && s2_op_q.kind == KIND_DB && !s2_op_q.replay),
      .decide_rq         (s2_fire && s2_op_q.kind == KIND_RQ_DB),
      .decide_abort      (s2_fire && s2_op_q.kind == KIND_ABORT),
      .clearing          (clearing),
      .clear_set         (clear_set),
      .fire              (issue_fire),
      .pick_park         (pick_park),
      .pick_cmd          (pick_cmd),
      .pick_db_replay    (pick_db_replay),
      .pick_load         (pick_load),
      .op                (issue_op),
      .payload           (issue_payload),
      .rq_reserved       (rq_reserved)
  );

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
  // Decision
  // ---------------------------------------------------------------------------

  nr_ctx_decision #(
      .row_t          (row_t),
      .op_t           (op_t),
      .payload_t      (rx_slot_desc_t),
      .ctx_cmd_req_t  (ctx_cmd_req_t),
      .db_lookup_rsp_t(db_lookup_rsp_t),
      .Ways           (Ways),
      .NumSets        (NumSets),
      .Misses         (Misses),
      .Tracks         (Tracks),
      .OutDepth       (OutDepth),
      .OutDelay       (OutDelay),
      .NumSlots       (NumSlots),
      .ParkDepth      (ParkDepth)
  ) u_decision (
      .clk                (clk),
      .rst_n              (rst_n),
      .s1_advance         (s1_advance),
      .s1_qpn             (s1_op_q.qpn),
      .s1_ram_row         (s1_ram_row),
      .s1_miss_match      (s1_miss_match),
      .s1_miss_pin        (s1_miss_pin),
      .s1_miss_claim      (s1_miss_claim),
      .hold               (hold),
      .hold_any           (hold_any),
      .cmd_pin_valid      (cmd_pin_valid),
      .cmd_pin_slot       (cmd_pin_slot),
      .track_valid        (track_valid),
      .track_poison       (track_poison),
      .track_qpn          (track_qpn),
      .s2_valid           (s2_valid_q),
      .s2_op              (s2_op_q),
      .s2_payload         (s2_payload_q),
      .command            (command),
      .miss_valid         (miss_valid),
      .miss_filled        (miss_filled),
      .miss_waiting       (miss_waiting),
      .miss_failed        (miss_failed),
      .miss_restore       (miss_restore),
      .miss_quiet         (miss_quiet),
      .miss_abort_ready   (miss_abort_ready),
      .miss_slot          (miss_slot),
      .park_used          (park_used),
      .rq_reserved        (rq_reserved),
      .map_pending        (map_pending),
      .job_space          (job_space),
      .track_free         (track_free),
      .map_space          (map_space),
      .fetch_ready        (fetch_ready),
      .writeback_done     (writeback_done),
      .s2_fire            (s2_fire),
      .set                (set),
      .new_row            (new_row),
      .hit_slot           (hit_slot),
      .victim_slot        (victim_slot),
      .victim_valid       (victim_valid),
      .victim_qpn         (victim_qpn),
      .free_miss          (free_miss),
      .do_allocate        (do_allocate),
      .allocate_create    (allocate_create),
      .allocate_claim     (allocate_claim),
      .allocate_defer     (allocate_defer),
      .allocate_parks     (allocate_parks),
      .opcode_response    (opcode_response),
      .answer_dropped     (answer_dropped),
      .do_park_rx         (do_park_rx),
      .park_payload       (park_payload),
      .do_park_db         (do_park_db),
      .do_park_cmd        (do_park_cmd),
      .park_entry         (park_entry),
      .do_release         (do_release),
      .do_job             (do_job),
      .job_kind           (job_kind),
      .job_slot           (job_slot),
      .job_qpn            (job_qpn),
      .job_pi_kept        (job_pi_kept),
      .job_keep_pi        (job_keep_pi),
      .do_map             (do_map),
      .map_mark           (map_mark),
      .do_cmd_rsp         (do_cmd_rsp),
      .cmd_status         (cmd_status),
      .cmd_error          (cmd_error),
      .cmd_retry          (cmd_retry),
      .cmd_rsp_slot       (cmd_rsp_slot),
      .do_cmd_slice       (do_cmd_slice),
      .cmd_slice_op       (cmd_slice_op),
      .do_cmd_query       (do_cmd_query),
      .abort_go           (abort_go),
      .abort_restore      (abort_restore),
      .abort_entry        (abort_entry),
      .issue_valid        (issue_fire),
      .issue_lane         (issue_op.lane),
      .req_room           (req_room),
      .rsp_room           (rsp_room),
      .db_room            (db_room),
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
      .uevent_valid       (uevent_valid),
      .uevent_ready       (uevent_ready),
      .uevent             (uevent),
      .counters           (counters)
  );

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
      .alloc_defer      (allocate_defer),
      .alloc_victim     (victim_valid),
      .alloc_victim_qpn (victim_qpn),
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
      .deferred         (miss_deferred),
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
      .push_response(opcode_response),
      .head_valid   (park_head_valid),
      .head_response(park_head_response),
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
  // Fetch, writer, map and commands
  // ---------------------------------------------------------------------------

  nr_ctx_host #(
      .ctx_cmd_req_t(ctx_cmd_req_t),
      .ctx_cmd_rsp_t(ctx_cmd_rsp_t),
      .slice_req_t  (slice_req_t),
      .slice_rsp_t  (slice_rsp_t),
      .NumSlots     (NumSlots),
      .Ways         (Ways),
      .Misses       (Misses),
      .Tracks       (Tracks)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (csr.ctx_base),
      .fetch_push       (s2_fire && do_allocate && !allocate_create),
      .fetch_ready      (fetch_ready),
      .new_miss         (free_miss),
      .op_qpn           (s2_op_q.qpn),
      .job_valid        (s2_fire && do_job),
      .job_space        (job_space),
      .job_kind         (job_kind),
      .job_slot         (job_slot),
      .job_qpn          (job_qpn),
      .job_pi           (job_pi_kept),
      .job_keep_pi      (job_keep_pi),
      .unpoison_valid   (s2_fire && abort_go && abort_restore),
      .unpoison_miss    (abort_entry),
      .track_free       (track_free),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .image_take       (image_take),
      .image_miss       (image_miss),
      .image_error      (image_error),
      .image_quiet      (image_quiet),
      .victim_done_valid(victim_done_valid),
      .victim_done_miss (victim_done_miss),
      .victim_done_error(victim_done_error),
      .victim_read_valid(victim_read_valid),
      .victim_read_miss (victim_read_miss),
      .fill_grant       (fill_grant),
      .fill_miss        (fill_miss),
      .writeback_done   (writeback_done),
      .miss_filled      (miss_filled),
      .miss_victim      (miss_victim),
      .miss_write       (miss_write),
      .miss_failed      (miss_failed),
      .miss_deferred    (miss_deferred),
      .miss_slot        (miss_slot),
      .map_valid        (s2_fire && do_map),
      .map_space        (map_space),
      .map_mark         (map_mark),
      .map_pending      (map_pending),
      .hold             (hold),
      .hold_any         (hold_any),
      .load_valid       (load_valid),
      .load_ready       (issue_fire && pick_load),
      .load_qpn         (load_qpn),
      .load_stale       (load_stale),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .ctx_cmd_ready    (ctx_cmd_ready),
      .ctx_cmd          (ctx_cmd),
      .ctx_cmd_rsp_valid(ctx_cmd_rsp_valid),
      .ctx_cmd_rsp      (ctx_cmd_rsp),
      .cmd_issue_valid  (cmd_issue_valid),
      .cmd_issue_replay (cmd_issue_replay),
      .cmd_issue_miss   (cmd_issue_miss),
      .cmd_issue_take   (issue_fire && pick_cmd),
      .command          (command),
      .cmd_decide_valid (s2_fire && s2_op_q.kind == KIND_CMD),
      .cmd_respond      (do_cmd_rsp),
      .cmd_status       (cmd_status),
      .cmd_error        (cmd_error),
      .cmd_retry        (cmd_retry),
      .cmd_rsp_slot     (cmd_rsp_slot),
      .cmd_park         (do_park_cmd),
      .cmd_park_miss    (park_entry),
      .cmd_create       (allocate_create),
      .cmd_query        (do_cmd_query),
      .cmd_slice        (do_cmd_slice),
      .cmd_slice_op     (cmd_slice_op),
      .cmd_slot         (hit_slot),
      .cmd_pin_valid    (cmd_pin_valid),
      .cmd_pin_slot     (cmd_pin_slot),
      .slice_req_valid  (slice_req_valid),
      .slice_req_ready  (slice_req_ready),
      .slice_req        (slice_req),
      .slice_rsp_valid  (slice_rsp_valid),
      .slice_rsp        (slice_rsp),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data_ready(dma_rd_data_ready),
      .dma_rd_data      (dma_rd_data),
      .dma_wr_req_valid (dma_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       (dma_wr_req),
      .dma_wr_data_valid(dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      (dma_wr_data),
      .dma_wr_done_valid(dma_wr_done_valid),
      .dma_wr_done      (dma_wr_done)
  );

  // ---------------------------------------------------------------------------
  // Dropped answers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers_dropped <= '0;
    end else if (answer_dropped) begin
      answers_dropped <= answers_dropped + 1'b1;
    end
  end

  // Only the context base is used here
  assign unused_csr = ^{
    csr.ackreq_period, csr.ack_tick, csr.rnr_tick, csr.pace_tick, csr.local_mac
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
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
