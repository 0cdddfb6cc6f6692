// =============================================================================
// nr_rtx.sv
// Outstanding-request tracker, acknowledgements and restart
// =============================================================================

module nr_rtx
  import nr_pkg::*;
  import nr_rtx_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rx_slot_desc_t = nr_rx_slot_desc_t,
    parameter type rec_hdr_t = nr_rec_hdr_t,
    parameter type rec_alloc_rsp_t = nr_rec_alloc_rsp_t,
    parameter type rec_rd_req_t = nr_rec_rd_req_t,
    parameter type rec_rd_rsp_t = nr_rec_rd_rsp_t,
    parameter type restart_t = nr_restart_t,
    parameter type sent_t = nr_sent_t,
    parameter type wake_t = nr_wake_t,
    parameter type tmr_req_t = nr_tmr_req_t,
    parameter type tmr_expiry_t = nr_tmr_expiry_t,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // ACK, NAK, read responses and atomic acknowledges from nr_ctx
    input  logic          rx_rsp_valid,
    output logic          rx_rsp_ready,
    input  rx_slot_desc_t rx_rsp,

    // Records from nr_req
    input  logic           rec_alloc_valid,
    output logic           rec_alloc_ready,
    input  rec_hdr_t       rec_alloc,
    input  logic           sge_wr_valid,
    output logic           sge_wr_ready,
    input  nr_sge_beat_t   sge_wr,
    output logic           rec_alloc_rsp_valid,
    input  logic           rec_alloc_rsp_ready,
    output rec_alloc_rsp_t rec_alloc_rsp,
    input  logic           rec_rd_valid,
    output logic           rec_rd_ready,
    input  rec_rd_req_t    rec_rd,
    output logic           rec_rd_rsp_valid,
    input  logic           rec_rd_rsp_ready,
    output rec_rd_rsp_t    rec_rd_rsp,
    output logic           rec_sge_valid,
    input  logic           rec_sge_ready,
    output nr_sge_beat_t   rec_sge,

    // Restarts to nr_req, sent packets from it
    output logic     restart_valid,
    input  logic     restart_ready,
    output restart_t restart,
    input  logic     sent_valid,
    output logic     sent_ready,
    input  sent_t    sent,
    output logic     una_valid,
    output nr_una_t  una,

    // Wakes to nr_sched
    output logic  wake_valid,
    input  logic  wake_ready,
    output wake_t wake,

    // Timers
    output logic        tmr_req_valid,
    input  logic        tmr_req_ready,
    output tmr_req_t    tmr_req,
    input  logic        tmr_expiry_valid,
    output logic        tmr_expiry_ready,
    input  tmr_expiry_t tmr_expiry,

    // Answer counts for the ACK expiry hold, registered in nr_top
    input  nr_answer_count_t answers_stored,
    input  nr_answer_count_t answers_dropped,
    output nr_answer_count_t answers_acted,

    // Read-response placement
    output logic            place_xlat_req_valid,
    input  logic            place_xlat_req_ready,
    output nr_xlat_req_t    place_xlat_req,
    input  logic            place_xlat_rsp_valid,
    output logic            place_xlat_rsp_ready,
    input  nr_xlat_rsp_t    place_xlat_rsp,
    output logic            place_wr_req_valid,
    input  logic            place_wr_req_ready,
    output nr_dma_wr_req_t  place_wr_req,
    output logic            place_wr_data_valid,
    input  logic            place_wr_data_ready,
    output nr_dma_wr_data_t place_wr_data,
    input  logic            place_wr_done_valid,
    input  nr_dma_wr_done_t place_wr_done,
    input  logic            place_wr_read_valid,

    // RX buffer release
    output logic         rxb_free_valid,
    input  logic         rxb_free_ready,
    output nr_rxb_span_t rxb_free,

    // Completions and errors
    output logic       cq_valid,
    input  logic       cq_ready,
    output cq_req_t    cq,
    output logic       uevent_valid,
    input  logic       uevent_ready,
    output nr_uevent_t uevent,

    output logic [Cfg.num_slots-1:0] hold,
    output logic [CNT_RTX_NUM-1:0][STAT_W-1:0] counters
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------

  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned RecW = $clog2(NumRecords);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WaitDepth = 64;
  localparam int unsigned WalkDepth = 16;
  localparam int unsigned ExpiryHoldDepth = 16;

  typedef logic [RecW-1:0] rec_t;

  typedef struct packed {
    logic            valid;
    nr_qp_state_e    state;
    nr_qpn_t         qpn;
    logic [2:0]      pmtu;
    logic [4:0]      timeout;
    logic [1:0]      mig;
    logic [15:0]     scq;
    logic            sig_all;
    logic [2:0]      retry_limit;
    logic [2:0]      retry_left;
    logic [2:0]      rnr_limit;
    logic [2:0]      rnr_left;
    logic [4:0]      max_rd;
    logic [4:0]      rd_out;
    logic            credit_wait;
    logic            fence_wait;
    logic            window_wait;
    nr_psn_t         una;
    nr_psn_t         acked_psn;
    nr_psn_t         sent_psn;
    nr_psn_t         next_psn;
    nr_psn_t         end_psn;
    logic            drain_wait;
    logic            err_pending;
    nr_idx_t         err_index;
    logic [7:0]      err_status;
    logic            list_valid;
    rec_t            head;
    rec_t            tail;
    logic            rd_valid;
    rec_t            rd_rec;
    rec_t            rd_tail;
    nr_psn_t         rd_epsn;
    logic            rd_fresh;
    logic            restart_pending;
    nr_psn_t         restart_psn;
    nr_psn_t         recovery_psn;
    logic            rnr_wait;
    logic            rnr_woken;
    logic            dropping;
    nr_idx_t         rnr_index;
    logic            ack_armed;
    logic            exc_wait;
    logic [7:0]      flush_status;
    logic            fatal_held;
    logic            halted;
    logic            flushing;
    logic [PD_W-1:0] pd;
    logic [5:0]      place_pending;
  } slice_t;

  typedef nr_rtx_meta_t meta_t;
  typedef nr_rtx_rd_meta_t rd_meta_t;
  typedef nr_rtx_loop_t loop_t;
  typedef nr_rtx_op_t op_t;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  // Each source keeps its operation at the queue head until it commits, so
  // only its slot and kind travel down the pipeline.
  logic                            slice_head_valid;
  slice_req_t                      slice_head;
  logic                            rx_head_valid;
  rx_slot_desc_t                   rx_head;
  logic                            sent_head_valid;
  sent_t                           sent_head;
  logic                            expiry_head_valid;
  tmr_expiry_t                     expiry_head;
  logic                            expiry_stale;
  logic                            alloc_head_valid;
  rec_hdr_t                        alloc_head;
  logic           [NumSources-1:0] src_pop;
  logic           [NumSources-1:0] src_retry;
  logic                            cq_push;
  cq_req_t                         cq_data;
  logic                            wake_push;
  wake_t                           wake_data;
  logic                            tmr_push;
  tmr_req_t                        tmr_data;
  logic                            restart_push;
  restart_t                        restart_data;
  logic                            decided_restart_push;
  restart_t                        decided_restart;
  logic                            rewind_push;
  logic                            owed_cancel;
  logic                            expiry_owed;
  logic                            owed_send_valid;
  logic                            owed_send_ready;
  restart_t                        owed_send;
  logic                            uevent_push;
  nr_uevent_t                      uevent_data;
  logic                            rsp_push;
  rec_alloc_rsp_t                  rsp_data;
  logic                            rxb_push;
  nr_rxb_span_t                    rxb_data;
  logic                            loop_push;
  loop_t                           loop_data;
  logic                            loop_continue;
  loop_t                           loop_next;
  logic                            loop_head_valid;
  loop_t                           loop_head;
  logic                            loop_pop;
  logic           [ OutCountW-1:0] tmr_count;
  logic                            cq_space;
  logic                            wake_space;
  logic                            restart_space;
  logic                            restart_spare;
  logic                            uevent_space;
  logic                            rsp_space;
  logic                            rxb_space;
  logic                            drop_free_valid;
  logic                            drop_free_ready;
  nr_rxb_span_t                    drop_free;
  logic                            place_free_valid;
  logic                            place_free_ready;
  nr_rxb_span_t                    place_free;
  logic                            free_turn_q;
  logic                            free_take_place;
  logic                            loop_space;
  logic                            wake_room;

  // Wakes for record waiters share the wake queue with the pipeline
  logic                            wake_in_valid;
  wake_t                           wake_in;

  nr_rtx_queues #(
      .rx_slot_desc_t (rx_slot_desc_t),
      .rec_hdr_t      (rec_hdr_t),
      .rec_alloc_rsp_t(rec_alloc_rsp_t),
      .restart_t      (restart_t),
      .sent_t         (sent_t),
      .wake_t         (wake_t),
      .cq_req_t       (cq_req_t),
      .slice_req_t    (slice_req_t),
      .OutDepth       (OutDepth)
  ) u_queues (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req),
      .slice_head_valid   (slice_head_valid),
      .slice_pop          (src_pop[SRC_SLICE]),
      .slice_head         (slice_head),
      .rx_rsp_valid       (rx_rsp_valid),
      .rx_rsp_ready       (rx_rsp_ready),
      .rx_rsp             (rx_rsp),
      .rx_head_valid      (rx_head_valid),
      .rx_pop             (src_pop[SRC_RX]),
      .rx_head            (rx_head),
      .sent_valid         (sent_valid),
      .sent_ready         (sent_ready),
      .sent               (sent),
      .sent_head_valid    (sent_head_valid),
      .sent_pop           (src_pop[SRC_SENT]),
      .sent_head          (sent_head),
      .rec_alloc_valid    (rec_alloc_valid),
      .rec_alloc_ready    (rec_alloc_ready),
      .rec_alloc          (rec_alloc),
      .alloc_head_valid   (alloc_head_valid),
      .alloc_pop          (src_pop[SRC_ALLOC]),
      .alloc_head         (alloc_head),
      .cq_push            (cq_push),
      .cq_data            (cq_data),
      .wake_in_valid      (wake_in_valid),
      .wake_in            (wake_in),
      .restart_push       (restart_push),
      .restart_data       (restart_data),
      .uevent_push        (uevent_push),
      .uevent_data        (uevent_data),
      .rsp_push           (rsp_push),
      .rsp_data           (rsp_data),
      .rxb_push           (rxb_push),
      .rxb_data           (rxb_data),
      .loop_push          (loop_push),
      .loop_data          (loop_data),
      .cq_valid           (cq_valid),
      .cq_ready           (cq_ready),
      .cq                 (cq),
      .wake_valid         (wake_valid),
      .wake_ready         (wake_ready),
      .wake               (wake),
      .restart_valid      (restart_valid),
      .restart_ready      (restart_ready),
      .restart            (restart),
      .uevent_valid       (uevent_valid),
      .uevent_ready       (uevent_ready),
      .uevent             (uevent),
      .rec_alloc_rsp_valid(rec_alloc_rsp_valid),
      .rec_alloc_rsp_ready(rec_alloc_rsp_ready),
      .rec_alloc_rsp      (rec_alloc_rsp),
      .rxb_free_valid     (drop_free_valid),
      .rxb_free_ready     (drop_free_ready),
      .rxb_free           (drop_free),
      .loop_head_valid    (loop_head_valid),
      .loop_pop           (loop_pop),
      .loop_head          (loop_head),
      .cq_space           (cq_space),
      .wake_space         (wake_space),
      .restart_space      (restart_space),
      .restart_spare      (restart_spare),
      .uevent_space       (uevent_space),
      .rsp_space          (rsp_space),
      .rxb_space          (rxb_space),
      .loop_space         (loop_space),
      .wake_room          (wake_room)
  );

  // ---------------------------------------------------------------------------
  // Answers that left the answer path
  // ---------------------------------------------------------------------------

  // Every response popped here was acted on at the decision stage. Answers
  // nr_ctx dropped left the path there.
  nr_answer_count_t answers_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers_acted  <= '0;
      answers_left_q <= '0;
    end else begin
      if (rx_head_valid && src_pop[SRC_RX]) begin
        answers_acted <= answers_acted + 1'b1;
      end
      answers_left_q <= answers_acted + answers_dropped;
    end
  end

  nr_rtx_timer #(
      .tmr_req_t   (tmr_req_t),
      .tmr_expiry_t(tmr_expiry_t),
      .Depth       (OutDepth),
      .HoldDepth   (ExpiryHoldDepth)
  ) u_timer (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (tmr_push),
      .push_data       (tmr_data),
      .count           (tmr_count),
      .tmr_req_valid   (tmr_req_valid),
      .tmr_req_ready   (tmr_req_ready),
      .tmr_req         (tmr_req),
      .tmr_expiry_valid(tmr_expiry_valid),
      .tmr_expiry_ready(tmr_expiry_ready),
      .tmr_expiry      (tmr_expiry),
      .expiry_valid    (expiry_head_valid),
      .expiry_pop      (src_pop[SRC_EXPIRY]),
      .expiry          (expiry_head),
      .expiry_stale    (expiry_stale),
      .answers_stored  (answers_stored),
      .answers_left    (answers_left_q)
  );

  // ---------------------------------------------------------------------------
  // Record pools
  // ---------------------------------------------------------------------------

  logic                                      rec_pool_valid;
  logic                                      rec_pool_take;
  rec_t                                      rec_pool_index;
  logic                                      hdr_we;
  logic                                      link_valid;
  rec_t                                      link_prev;
  logic                                      plan_push;
  logic                                      plan_store;
  logic                                      plan_room;
  logic         [$clog2(Cfg.num_sges+1)-1:0] sge_available;
  logic         [$clog2(Cfg.num_sges+1)-1:0] sges_promised;
  logic                                      release_push;
  logic                                      defer_push;
  rec_t                                      release_rec;
  logic         [                       4:0] release_count;
  logic                                      release_room;
  logic                                      walk_start;
  logic                                      head_walked;
  logic         [                       4:0] walk_count;
  logic                                      job_push;
  logic                                      job_room;
  logic         [                MLEN_W-1:0] place_offset;
  nr_rxb_span_t                              rx_span;
  logic                                      atomic_ack;
  logic                                      placed_valid;
  nr_slot_t                                  placed_slot;
  rec_t                                      placed_rec;
  logic                                      placed_read_done;
  logic                                      placed_error;
  logic                                      placed_write_error;

  // ---------------------------------------------------------------------------
  // Issue and stages 0 and 1
  // ---------------------------------------------------------------------------

  logic                                      s2_valid_q;
  op_t                                       s2_q;
  slice_t                                    s2_slice_q;
  logic                                      tmr_space;
  logic                                      walk_space;
  logic                                      restart_room;
  logic                                      rx_rewinds;
  logic         [            NumSources-1:0] src_room;
  logic                                      loop_room;
  nr_slot_t     [            NumSources-1:0] src_slot;
  logic         [            NumSources-1:0] src_want;
  logic                                      slice_we;
  slice_t                                    slice_wdata;
  meta_t                                     meta_rdata;
  logic                                      meta_we;
  meta_t                                     meta_wdata;
  rd_meta_t                                  rd_meta_rdata;
  rec_t                                      next_rdata;
  rec_t                                      rd_next_rdata;
  logic                                      next_we;
  rec_t                                      next_waddr;
  logic                                      rd_next_we;
  rec_t                                      rd_next_waddr;
  rec_t                                      new_rec;
  logic                                      rx_current_q;
  logic                                      rx_stale_q;
  logic                                      rx_next_bound;
  logic                                      rx_wait_q;
  nr_slot_t                                  rx_wait_slot_q;
  logic                                      rx_held_q;

  // A responder that fails packet k of a Read NAKs at the Read's PSN plus k,
  // past the newest sent PSN, so NAKs are bounded like read responses.
  assign rx_next_bound = (rx_head.desc.opcode >= OP_READ_RSP_FIRST &&
      rx_head.desc.opcode <= OP_READ_RSP_ONLY) ||
      (rx_head.desc.opcode == OP_ACK && rx_head.desc.syndrome[6:5] == AETH_TYPE_NAK);

  // Room by source
  // Each source waits only for the queues it can push, so a full queue stops
  // only its own producers. A full allocation response queue must not stop the
  // sent reports and ACK loops that let nr_req take its head. Any operation
  // can end an SQ drain, so every source needs event room.
  assign tmr_space = 32'(tmr_count) + 3 <= OutDepth;
  assign walk_space = 32'(walk_count) + 3 <= WalkDepth;

  // A go-back restart never waits for the restart queue. The loop pass that
  // decides it owes it in the slot's entry of u_owed, which sends it when
  // the queue has room, so a full queue holds back no response or expiry.
  // A rewind cannot be owed, because the RNR timer armed with it must not
  // wake the QP before nr_req has rewound. Only an RNR NAK ends in a rewind,
  // so it alone claims restart room at issue, never a loop pass. An ACK
  // timeout of a slot that still owes its restart waits, so that a retry is
  // never counted for a restart that has not reached nr_req. Each
  // operation starts at most one loop and sources issue only while no loop
  // is queued or running, so room for three is enough.
  assign restart_room = restart_space && walk_space;
  assign rx_rewinds = rx_head.desc.opcode == OP_ACK && rx_head.desc.syndrome[6:5] == AETH_TYPE_RNR;

  assign src_room[SRC_SLICE] = wake_space && loop_space && uevent_space;
  assign src_room[SRC_EXPIRY] = wake_space && loop_space && uevent_space &&
      !(expiry_head.kind == TMR_ACK && expiry_owed);
  assign src_room[SRC_RX] = rxb_space && tmr_space && loop_space && uevent_space &&
      (restart_room || !rx_rewinds);
  assign src_room[SRC_SENT] = tmr_space && uevent_space;
  assign src_room[SRC_ALLOC] = rsp_space && cq_space && loop_space && uevent_space && plan_room;
  assign src_room[SRC_PLACED] = rxb_space && loop_space && uevent_space;
  assign loop_room = cq_space && wake_space && tmr_space && uevent_space && loop_space &&
      release_room;

  assign src_slot[SRC_SLICE] = slice_head.slot;
  assign src_slot[SRC_EXPIRY] = expiry_head.slot;
  assign src_slot[SRC_RX] = rx_head.slot;
  assign src_slot[SRC_SENT] = sent_head.slot;
  assign src_slot[SRC_ALLOC] = alloc_head.slot;
  assign src_slot[SRC_PLACED] = placed_slot;

  assign src_want[SRC_SLICE] = slice_head_valid;
  assign src_want[SRC_EXPIRY] = expiry_head_valid;
  // Only responses push placement jobs. Placed responses must still issue
  // while the job queue is full, because the jobs behind them wait on them.
  // A response held behind a placing Read issues again only after another
  // operation of its slot, because the response source wins the issue over
  // the placed reports and would otherwise keep the Read from retiring.
  assign src_want[SRC_RX] = rx_head_valid && job_room && !rx_wait_q;
  assign src_want[SRC_SENT] = sent_head_valid;
  assign src_want[SRC_ALLOC] = alloc_head_valid;
  assign src_want[SRC_PLACED] = placed_valid;

  nr_rtx_pipe #(
      .Cfg    (Cfg),
      .slice_t(slice_t)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_room       (src_room),
      .loop_room      (loop_room),
      .src_want       (src_want),
      .src_slot       (src_slot),
      .src_pop        (src_pop),
      .src_retry      (src_retry),
      .loop_head_valid(loop_head_valid),
      .loop_head      (loop_head),
      .loop_pop       (loop_pop),
      .rx_psn         (rx_head.desc.psn),
      .rx_next_bound  (rx_next_bound),
      .loop_continue  (s2_valid_q && loop_continue),
      .loop_next      (loop_next),
      .s2_valid_q     (s2_valid_q),
      .s2_q           (s2_q),
      .s2_slice_q     (s2_slice_q),
      .meta_rdata     (meta_rdata),
      .rd_meta_rdata  (rd_meta_rdata),
      .next_rdata     (next_rdata),
      .rd_next_rdata  (rd_next_rdata),
      .rx_current_q   (rx_current_q),
      .rx_stale_q     (rx_stale_q),
      .slice_we       (slice_we),
      .slice_wdata    (slice_wdata),
      .meta_we        (meta_we),
      .new_rec        (new_rec),
      .meta_wdata     (meta_wdata),
      .next_we        (next_we),
      .next_waddr     (next_waddr),
      .rd_next_we     (rd_next_we),
      .rd_next_waddr  (rd_next_waddr)
  );

  // ---------------------------------------------------------------------------
  // Restarts toward nr_req
  // ---------------------------------------------------------------------------

  // A rewind goes straight to the queue on the room its source claimed, and
  // replaces a go-back of the slot that is still owed. Any record release of
  // a slot also drops its owed go-back, because the release starts at the
  // record that restart names, and the ACK timer armed with it recovers the
  // rest.
  assign rewind_push = decided_restart_push && decided_restart.kind == RESTART_REWIND;
  assign owed_send_ready = !rewind_push && restart_spare && 32'(walk_count) < WalkDepth;

  nr_rtx_owed #(
      .Cfg      (Cfg),
      .restart_t(restart_t)
  ) u_owed (
      .clk         (clk),
      .rst_n       (rst_n),
      .owe_valid   (decided_restart_push && decided_restart.kind == RESTART_GO_BACK),
      .owe_slot    (decided_restart.slot),
      .owe_rec     (decided_restart.rec),
      .owe_psn     (decided_restart.psn),
      .query_slot  (expiry_head.slot),
      .query_owed  (expiry_owed),
      .cancel_valid(owed_cancel),
      .cancel_slot (s2_q.slot),
      .busy_valid  (s2_valid_q),
      .busy_slot   (s2_q.slot),
      .send_valid  (owed_send_valid),
      .send_ready  (owed_send_ready),
      .send        (owed_send)
  );

  assign restart_push = rewind_push || (owed_send_valid && owed_send_ready);
  assign restart_data = rewind_push ? decided_restart : owed_send;

  // ---------------------------------------------------------------------------
  // Record store and placement
  // ---------------------------------------------------------------------------

  // A rewind reads no record, so only a go-back restart starts a walk
  assign walk_start   = restart_push && restart_data.kind == RESTART_GO_BACK;

  nr_rtx_records #(
      .Cfg         (Cfg),
      .rec_hdr_t   (rec_hdr_t),
      .rec_rd_req_t(rec_rd_req_t),
      .rec_rd_rsp_t(rec_rd_rsp_t),
      .WalkDepth   (WalkDepth)
  ) u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .rec_pool_valid    (rec_pool_valid),
      .rec_pool_take     (rec_pool_take),
      .rec_pool_index    (rec_pool_index),
      .hdr_we            (hdr_we),
      .hdr               (alloc_head),
      .link_valid        (link_valid),
      .link_prev         (link_prev),
      .plan_push         (plan_push),
      .plan_store        (plan_store),
      .plan_room         (plan_room),
      .sge_available     (sge_available),
      .sges_promised     (sges_promised),
      .release_push      (release_push),
      .defer_push        (defer_push),
      .release_rec       (release_rec),
      .release_count     (release_count),
      .release_room      (release_room),
      .walk_start        (walk_start),
      .walk_slot         (restart_data.slot),
      .query_slot        (s2_q.slot),
      .query_walking     (head_walked),
      .walk_count        (walk_count),
      .sge_wr_valid      (sge_wr_valid),
      .sge_wr_ready      (sge_wr_ready),
      .sge_wr            (sge_wr),
      .rec_rd_valid      (rec_rd_valid),
      .rec_rd_ready      (rec_rd_ready),
      .rec_rd            (rec_rd),
      .rec_rd_rsp_valid  (rec_rd_rsp_valid),
      .rec_rd_rsp_ready  (rec_rd_rsp_ready),
      .rec_rd_rsp        (rec_rd_rsp),
      .rec_sge_valid     (rec_sge_valid),
      .rec_sge_ready     (rec_sge_ready),
      .rec_sge           (rec_sge),
      .job_valid         (job_push),
      .job_room          (job_room),
      .job_slot          (s2_q.slot),
      .job_rec           (s2_slice_q.rd_rec),
      .job_pd            (s2_slice_q.pd),
      .job_offset        (place_offset),
      .job_span          (rx_span),
      .job_read_done     (rx_head.desc.psn == rd_meta_rdata.last),
      .job_inline        (atomic_ack),
      .job_value         (rx_head.desc.swap_add),
      .xlat_req_valid    (place_xlat_req_valid),
      .xlat_req_ready    (place_xlat_req_ready),
      .xlat_req          (place_xlat_req),
      .xlat_rsp_valid    (place_xlat_rsp_valid),
      .xlat_rsp_ready    (place_xlat_rsp_ready),
      .xlat_rsp          (place_xlat_rsp),
      .wr_req_valid      (place_wr_req_valid),
      .wr_req_ready      (place_wr_req_ready),
      .wr_req            (place_wr_req),
      .wr_data_valid     (place_wr_data_valid),
      .wr_data_ready     (place_wr_data_ready),
      .wr_data           (place_wr_data),
      .wr_done_valid     (place_wr_done_valid),
      .wr_done           (place_wr_done),
      .wr_read_valid     (place_wr_read_valid),
      .free_valid        (place_free_valid),
      .free_ready        (place_free_ready),
      .free_span         (place_free),
      .placed_valid      (placed_valid),
      .placed_ready      (src_pop[SRC_PLACED]),
      .placed_slot       (placed_slot),
      .placed_rec        (placed_rec),
      .placed_read_done  (placed_read_done),
      .placed_error      (placed_error),
      .placed_write_error(placed_write_error)
  );

  assign atomic_ack = (rx_head.desc.opcode == OP_ATOMIC_ACK);

  // Byte offset of a response in its Read: PSN distance times the PMTU
  assign place_offset = MLEN_W'(rx_head.desc.psn - rd_meta_rdata.first) <<
      (7 + 32'(s2_slice_q.pmtu));

  // An atomic acknowledge carries its 8-byte original value inline
  always_comb begin
    rx_span = '0;
    if (atomic_ack) begin
      rx_span.len = PLEN_W'(8);
    end else begin
      rx_span.addr = rx_head.desc.rxb_addr;
      rx_span.len  = rx_head.desc.pay_len;
    end
  end

  // RX buffer release: unplaced responses and placed ones take turns
  assign free_take_place  = place_free_valid && (!drop_free_valid || free_turn_q);
  assign rxb_free_valid   = drop_free_valid || place_free_valid;
  assign rxb_free         = free_take_place ? place_free : drop_free;
  assign place_free_ready = rxb_free_ready && free_take_place;
  assign drop_free_ready  = rxb_free_ready && !free_take_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_turn_q <= 1'b0;
    end else if (rxb_free_valid && rxb_free_ready) begin
      free_turn_q <= !free_take_place;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  logic                     set_error;
  logic                     set_resp_done;
  rec_t                     resp_done_rec;
  logic                     head_resp_done;
  logic                     head_error;
  logic                     head_write_error;
  logic                     waiter_push;
  logic                     alloc_waiting;
  logic   [CNT_RTX_NUM-1:0] count_up;
  slice_t                   ns;
  logic                     hold_next;

  assign slice_we = s2_valid_q;

  nr_rtx_decide #(
      .Cfg            (Cfg),
      .slice_t        (slice_t),
      .rx_slot_desc_t (rx_slot_desc_t),
      .rec_hdr_t      (rec_hdr_t),
      .rec_alloc_rsp_t(rec_alloc_rsp_t),
      .restart_t      (restart_t),
      .sent_t         (sent_t),
      .wake_t         (wake_t),
      .tmr_req_t      (tmr_req_t),
      .tmr_expiry_t   (tmr_expiry_t),
      .cq_req_t       (cq_req_t),
      .slice_req_t    (slice_req_t)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid           (s2_valid_q),
      .op              (s2_q),
      .slice_in        (s2_slice_q),
      .meta_in         (meta_rdata),
      .rd_meta         (rd_meta_rdata),
      .next_rec        (next_rdata),
      .rd_next_rec     (rd_next_rdata),
      .head_resp_done  (head_resp_done),
      .head_error      (head_error),
      .head_write_error(head_write_error),
      .head_walked     (head_walked),
      .rx_current      (rx_current_q),
      .rx_stale        (rx_stale_q),
      .rx_held         (rx_held_q),
      .slice_head      (slice_head),
      .rx_head         (rx_head),
      .sent_head       (sent_head),
      .expiry_head     (expiry_head),
      .expiry_stale    (expiry_stale),
      .alloc_head      (alloc_head),
      .alloc_waiting   (alloc_waiting),
      .placed_rec      (placed_rec),
      .placed_read_done(placed_read_done),
      .placed_error    (placed_error),
      .rec_pool_valid  (rec_pool_valid),
      .rec_pool_index  (rec_pool_index),
      .sge_available   (sge_available),
      .sges_promised   (sges_promised),
      .ns              (ns),
      .src_pop         (src_pop),
      .src_retry       (src_retry),
      .cq_push         (cq_push),
      .cq_data         (cq_data),
      .wake_push       (wake_push),
      .wake_data       (wake_data),
      .tmr_push        (tmr_push),
      .tmr_data        (tmr_data),
      .restart_push    (decided_restart_push),
      .restart_data    (decided_restart),
      .uevent_push     (uevent_push),
      .uevent_data     (uevent_data),
      .rsp_push        (rsp_push),
      .rsp_data        (rsp_data),
      .rxb_push        (rxb_push),
      .rxb_data        (rxb_data),
      .loop_push       (loop_push),
      .loop_data       (loop_data),
      .loop_continue   (loop_continue),
      .loop_next       (loop_next),
      .job_push        (job_push),
      .defer_push      (defer_push),
      .release_push    (release_push),
      .release_rec     (release_rec),
      .release_count   (release_count),
      .rec_pool_take   (rec_pool_take),
      .hdr_we          (hdr_we),
      .link_valid      (link_valid),
      .link_prev       (link_prev),
      .plan_push       (plan_push),
      .plan_store      (plan_store),
      .meta_we         (meta_we),
      .meta_wdata      (meta_wdata),
      .new_rec         (new_rec),
      .next_we         (next_we),
      .next_waddr      (next_waddr),
      .rd_next_we      (rd_next_we),
      .rd_next_waddr   (rd_next_waddr),
      .set_resp_done   (set_resp_done),
      .resp_done_rec   (resp_done_rec),
      .set_error       (set_error),
      .waiter_push     (waiter_push),
      .count_up        (count_up)
  );

  assign slice_wdata = ns;

  // A halted, flushing or exhausted slot owes no restart (u_owed)
  assign owed_cancel = s2_valid_q && (release_push || defer_push || rewind_push || ns.halted ||
      ns.flushing || ns.exc_wait);

  // ---------------------------------------------------------------------------
  // Flags, holds and record waiters
  // ---------------------------------------------------------------------------

  always_comb begin
    hold_next = ns.list_valid || ns.restart_pending || ns.rnr_wait || ns.exc_wait ||
        ns.halted || loop_push || loop_continue || (ns.place_pending != '0);
  end

  nr_rtx_slots #(
      .Cfg      (Cfg),
      .wake_t   (wake_t),
      .WaitDepth(WaitDepth)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .set_resp_done   (set_resp_done),
      .resp_done_rec   (resp_done_rec),
      .set_error       (set_error),
      .error_rec       (placed_rec),
      .set_write_error (src_pop[SRC_PLACED] && placed_write_error),
      .rec_pool_take   (rec_pool_take),
      .rec_pool_index  (rec_pool_index),
      .head_rec        (s2_slice_q.head),
      .head_resp_done  (head_resp_done),
      .head_error      (head_error),
      .head_write_error(head_write_error),
      .s2_valid        (s2_valid_q),
      .s2_slot         (s2_q.slot),
      .hold_next       (hold_next),
      .alloc_head_valid(alloc_head_valid),
      .alloc_slot      (alloc_head.slot),
      .alloc_accept    (rec_alloc_valid && rec_alloc_ready),
      .accept_slot     (rec_alloc.slot),
      .hold            (hold),
      .waiter_push     (waiter_push),
      .alloc_waiting   (alloc_waiting),
      .rec_pool_valid  (rec_pool_valid),
      .wake_push       (wake_push),
      .wake_data       (wake_data),
      .wake_room       (wake_room),
      .wake_in_valid   (wake_in_valid),
      .wake_in         (wake_in)
  );

  // ---------------------------------------------------------------------------
  // Held response
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_wait_q      <= 1'b0;
      rx_wait_slot_q <= '0;
    end else if (s2_valid_q && src_retry[SRC_RX]) begin
      rx_wait_q      <= 1'b1;
      rx_wait_slot_q <= s2_q.slot;
    end else if (s2_valid_q && s2_q.src != SRC_RX && s2_q.slot == rx_wait_slot_q) begin
      rx_wait_q <= 1'b0;
    end
  end

  // The response at the head of the queue has been held before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_held_q <= 1'b0;
    end else if (s2_valid_q && src_retry[SRC_RX]) begin
      rx_held_q <= 1'b1;
    end else if (s2_valid_q && src_pop[SRC_RX]) begin
      rx_held_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice read responses
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_rsp_valid <= 1'b0;
      slice_rsp       <= '0;
    end else begin
      slice_rsp_valid <= s2_valid_q && s2_q.src == SRC_SLICE && slice_head.op == SLICE_READ;
      slice_rsp <= '0;
      slice_rsp.slot <= slice_head.slot;
      slice_rsp.qpc.attr.retry_cnt <= 4'(s2_slice_q.retry_limit);
      slice_rsp.qpc.attr.rnr_retry <= 4'(s2_slice_q.rnr_limit);
      slice_rsp.qpc.attr.max_rd_atomic <= 8'(s2_slice_q.max_rd);
      slice_rsp.qpc.attr.path_mig_state <= 8'(s2_slice_q.mig);
      slice_rsp.qpc.dyn.una_psn <= s2_slice_q.una;
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest unacknowledged PSN to the resend lane
  // ---------------------------------------------------------------------------

  // Every slice write is reported, so the copy in nr_req follows slot loads
  // and RNR rewinds as well as acknowledges
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      una_valid <= 1'b0;
      una       <= '0;
    end else begin
      una_valid <= slice_we;
      una.slot  <= s2_q.slot;
      una.psn   <= slice_wdata.una;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int index = 0; index < CNT_RTX_NUM; index++) begin
        if (count_up[index]) begin
          counters[index] <= counters[index] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  slice_rsp_one_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) slice_rsp_valid |-> !$past(
      slice_rsp_valid
  ) || $past(
      s2_valid_q
  ))
  else $error("nr_rtx slice response without a read");

  // Restarts are decided for the slot in the decision stage only
  restart_for_stage_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      decided_restart_push |-> s2_valid_q && decided_restart.slot == s2_q.slot)
  else $error("nr_rtx restart decided for another slot");

  // A held response waits on a placement of its own slot
  rx_wait_on_placement :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && src_retry[SRC_RX] |-> s2_slice_q.place_pending != '0)
  else $error("nr_rtx response held with no placement in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
