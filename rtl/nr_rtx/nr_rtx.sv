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

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned RecW = $clog2(NumRecords);
  localparam int unsigned OutDepth = 8;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WaitDepth = 64;
  localparam int unsigned WalkDepth = 16;

  typedef logic [SlotIdxW-1:0] slot_idx_t;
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
    logic            window_wait;
    nr_psn_t         una;
    nr_psn_t         sent_psn;
    nr_psn_t         next_psn;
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
    logic            halted;
    logic            flushing;
    logic [PD_W-1:0] pd;
    logic [5:0]      place_pending;
  } slice_t;

  typedef nr_rtx_meta_t meta_t;
  typedef nr_rtx_rd_meta_t rd_meta_t;
  typedef nr_rtx_loop_t loop_t;
  typedef nr_rtx_op_t op_t;

  function automatic slot_idx_t slot_idx(nr_slot_t slot);
    return slot[SlotIdxW-1:0];
  endfunction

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
  logic                            queue_room;
  logic                            wake_room;

  // Wakes for record waiters share the wake queue with the pipeline
  logic                            waiter_wake;
  logic                            wake_in_valid;
  wake_t                           wake_in;

  assign wake_in_valid = wake_push || waiter_wake;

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
      .rxb_free_valid     (rxb_free_valid),
      .rxb_free_ready     (rxb_free_ready),
      .rxb_free           (rxb_free),
      .loop_head_valid    (loop_head_valid),
      .loop_pop           (loop_pop),
      .loop_head          (loop_head),
      .room               (queue_room),
      .wake_room          (wake_room)
  );

  nr_rtx_timer #(
      .tmr_req_t   (tmr_req_t),
      .tmr_expiry_t(tmr_expiry_t),
      .Depth       (OutDepth)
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
      .expiry_stale    (expiry_stale)
  );

  // ---------------------------------------------------------------------------
  // Record pool and store
  // ---------------------------------------------------------------------------

  logic                                      rec_pool_valid;
  logic                                      rec_pool_take;
  rec_t                                      rec_pool_index;
  logic         [  $clog2(NumRecords+1)-1:0] rec_available;
  logic                                      hdr_we;
  logic                                      link_valid;
  rec_t                                      link_prev;
  logic                                      plan_push;
  logic                                      plan_store;
  logic                                      plan_room;
  logic                                      plan_ready;
  logic         [$clog2(Cfg.num_sges+1)-1:0] sge_available;
  logic                                      release_push;
  rec_t                                      release_rec;
  logic         [                       4:0] release_count;
  logic                                      release_room;
  logic                                      release_spare;
  logic                                      release_ready;
  logic                                      defer_push;
  logic                                      walk_end;
  logic                                      head_walked;
  logic         [                       4:0] walk_count;
  logic                                      deferred_valid;
  logic                                      deferred_take;
  rec_t                                      deferred_rec;
  logic         [                       4:0] deferred_sges;
  logic                                      pool_free_valid;
  rec_t                                      pool_free_index;
  logic                                      store_release_valid;
  rec_t                                      store_release_rec;
  logic         [                       4:0] store_release_count;
  logic                                      sge_stored;
  logic                                      job_room;
  logic                                      place_rd_valid;
  logic                                      place_rd_ready;
  rec_t                                      place_rd_rec;
  logic                                      place_sge_valid;
  logic                                      place_sge_ready;
  nr_sge_beat_t                              place_sge;
  logic                                      placed_valid;
  nr_slot_t                                  placed_slot;
  rec_t                                      placed_rec;
  nr_rxb_span_t                              placed_span;
  logic                                      placed_read_done;
  logic                                      placed_error;
  logic                                      placed_inline;
  logic                                      atomic_ack;
  logic         [                MLEN_W-1:0] place_offset;
  nr_rxb_span_t                              rx_span;
  logic         [$clog2(Cfg.num_sges+1)-1:0] sges_promised_q;

  nr_rtx_freelist #(
      .Depth(NumRecords)
  ) u_rec_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_valid (pool_free_valid),
      .free_index (pool_free_index),
      .alloc_valid(rec_pool_valid),
      .alloc_ready(rec_pool_take),
      .alloc_index(rec_pool_index),
      .available  (rec_available)
  );

  nr_rtx_store #(
      .Cfg         (Cfg),
      .rec_hdr_t   (rec_hdr_t),
      .rec_rd_req_t(rec_rd_req_t),
      .rec_rd_rsp_t(rec_rd_rsp_t)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .hdr_we          (hdr_we),
      .hdr_rec         (rec_pool_index),
      .hdr             (alloc_head),
      .link_valid      (link_valid),
      .link_prev       (link_prev),
      .plan_valid      (plan_push),
      .plan_ready      (plan_ready),
      .plan_store      (plan_store),
      .plan_rec        (rec_pool_index),
      .plan_room       (plan_room),
      .sge_available   (sge_available),
      .release_valid   (store_release_valid),
      .release_ready   (release_ready),
      .release_rec     (store_release_rec),
      .release_count   (store_release_count),
      .release_room    (release_room),
      .release_spare   (release_spare),
      .rec_free_valid  (pool_free_valid),
      .rec_free_index  (pool_free_index),
      .sge_stored      (sge_stored),
      .place_rd_valid  (place_rd_valid),
      .place_rd_ready  (place_rd_ready),
      .place_rd_rec    (place_rd_rec),
      .place_sge_valid (place_sge_valid),
      .place_sge_ready (place_sge_ready),
      .place_sge       (place_sge),
      .sge_wr_valid    (sge_wr_valid),
      .sge_wr_ready    (sge_wr_ready),
      .sge_wr          (sge_wr),
      .rec_rd_valid    (rec_rd_valid),
      .rec_rd_ready    (rec_rd_ready),
      .rec_rd          (rec_rd),
      .rec_rd_rsp_valid(rec_rd_rsp_valid),
      .rec_rd_rsp_ready(rec_rd_rsp_ready),
      .rec_rd_rsp      (rec_rd_rsp),
      .rec_sge_valid   (rec_sge_valid),
      .rec_sge_ready   (rec_sge_ready),
      .rec_sge         (rec_sge),
      .walk_end        (walk_end)
  );

  // ---------------------------------------------------------------------------
  // Issue and stages 0 and 1
  // ---------------------------------------------------------------------------

  logic                      s2_valid_q;
  op_t                       s2_q;
  slice_t                    s2_slice_q;
  logic                      room_ok;
  nr_slot_t [NumSources-1:0] src_slot;
  logic     [NumSources-1:0] src_want;
  logic                      slice_we;
  slice_t                    slice_wdata;
  meta_t                     meta_rdata;
  logic                      meta_we;
  meta_t                     meta_wdata;
  rd_meta_t                  rd_meta_rdata;
  rec_t                      next_rdata;
  rec_t                      rd_next_rdata;
  logic                      next_we;
  rec_t                      next_waddr;
  logic                      rd_next_we;
  rec_t                      rd_next_waddr;
  rec_t                      new_rec;
  logic                      rx_current_q;
  logic                      rx_stale_q;
  logic                      rx_read_data;

  assign rx_read_data = rx_head.desc.opcode >= OP_READ_RSP_FIRST &&
      rx_head.desc.opcode <= OP_READ_RSP_ONLY;

  // Every queue keeps room for the operations already in flight
  assign room_ok = queue_room && (32'(tmr_count) + 3 <= OutDepth) && plan_room && release_room &&
      job_room && (32'(walk_count) + 3 <= WalkDepth);

  assign src_slot[SRC_SLICE] = slice_head.slot;
  assign src_slot[SRC_EXPIRY] = expiry_head.slot;
  assign src_slot[SRC_RX] = rx_head.slot;
  assign src_slot[SRC_SENT] = sent_head.slot;
  assign src_slot[SRC_ALLOC] = alloc_head.slot;
  assign src_slot[SRC_PLACED] = placed_slot;

  assign src_want[SRC_SLICE] = slice_head_valid;
  assign src_want[SRC_EXPIRY] = expiry_head_valid;
  assign src_want[SRC_RX] = rx_head_valid;
  assign src_want[SRC_SENT] = sent_head_valid;
  assign src_want[SRC_ALLOC] = alloc_head_valid;
  assign src_want[SRC_PLACED] = placed_valid;

  nr_rtx_pipe #(
      .Cfg    (Cfg),
      .slice_t(slice_t)
  ) u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .room_ok        (room_ok),
      .src_want       (src_want),
      .src_slot       (src_slot),
      .src_pop        (src_pop),
      .src_retry      (src_retry),
      .loop_head_valid(loop_head_valid),
      .loop_head      (loop_head),
      .loop_pop       (loop_pop),
      .rx_psn         (rx_head.desc.psn),
      .rx_read_data   (rx_read_data),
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
  // Release behind retransmission reads
  // ---------------------------------------------------------------------------

  // A record retired while nr_req may still read it for a restart of its
  // slot keeps its index and SGEs until that read is over. A rewind reads no
  // record.
  logic walk_start;

  assign walk_start = restart_push && restart_data.kind == RESTART_GO_BACK;

  nr_rtx_defer #(
      .Cfg      (Cfg),
      .WalkDepth(WalkDepth)
  ) u_defer (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_start   (walk_start),
      .walk_slot    (restart_data.slot),
      .walk_end     (walk_end),
      .walk_count   (walk_count),
      .query_slot   (s2_q.slot),
      .query_walking(head_walked),
      .defer_valid  (defer_push),
      .defer_rec    (release_rec),
      .defer_sges   (release_count),
      .release_valid(deferred_valid),
      .release_ready(deferred_take),
      .release_rec  (deferred_rec),
      .release_sges (deferred_sges)
  );

  // Deferred releases join the release queue in cycles the pipeline leaves
  // idle. Records return to the pool from the release walk.
  assign deferred_take = deferred_valid && !release_push && release_spare;
  assign store_release_valid = release_push || deferred_take;
  assign store_release_rec = release_push ? release_rec : deferred_rec;
  assign store_release_count = release_push ? release_count : deferred_sges;

  // ---------------------------------------------------------------------------
  // Stage 2
  // ---------------------------------------------------------------------------

  logic    [ NumRecords-1:0] resp_done_q;
  logic    [ NumRecords-1:0] error_q;
  logic                      set_error;
  logic                      job_push;
  logic    [   NumSlots-1:0] hold_q;
  logic    [   NumSlots-1:0] waiting_q;
  logic                      set_resp_done;
  rec_t                      resp_done_rec;
  logic                      waiter_push;
  logic                      waiter_push_ready;
  logic    [CNT_RTX_NUM-1:0] count_up;
  // Placement and slice READ use a few fields here, the decision module the rest.
  // verilator lint_off UNUSEDSIGNAL
  slice_t                    s;
  // verilator lint_on UNUSEDSIGNAL
  slice_t                    ns;
  logic                      hold_next;
  nr_psn_t                   rx_psn;

  assign s        = s2_slice_q;
  assign rx_psn   = rx_head.desc.psn;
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
      .head_resp_done  (resp_done_q[s2_slice_q.head]),
      .head_error      (error_q[s2_slice_q.head]),
      .head_walked     (head_walked),
      .rx_current      (rx_current_q),
      .rx_stale        (rx_stale_q),
      .slice_head      (slice_head),
      .rx_head         (rx_head),
      .sent_head       (sent_head),
      .expiry_head     (expiry_head),
      .expiry_stale    (expiry_stale),
      .alloc_head      (alloc_head),
      .alloc_waiting   (waiting_q[slot_idx(alloc_head.slot)]),
      .placed_rec      (placed_rec),
      .placed_span     (placed_span),
      .placed_read_done(placed_read_done),
      .placed_error    (placed_error),
      .placed_inline   (placed_inline),
      .rec_pool_valid  (rec_pool_valid),
      .rec_pool_index  (rec_pool_index),
      .sge_available   (sge_available),
      .sges_promised   (sges_promised_q),
      .ns              (ns),
      .src_pop         (src_pop),
      .src_retry       (src_retry),
      .cq_push         (cq_push),
      .cq_data         (cq_data),
      .wake_push       (wake_push),
      .wake_data       (wake_data),
      .tmr_push        (tmr_push),
      .tmr_data        (tmr_data),
      .restart_push    (restart_push),
      .restart_data    (restart_data),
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

  // SGEs promised to accepted records and not yet written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sges_promised_q <= '0;
    end else begin
      sges_promised_q <= sges_promised_q +
          ((plan_push && plan_store) ? $bits(sges_promised_q)'(alloc_head.num_sge) : '0) -
          $bits(sges_promised_q)'(sge_stored);
    end
  end

  // ---------------------------------------------------------------------------
  // Flags, holds and record waiters
  // ---------------------------------------------------------------------------

  logic     waiter_valid;
  nr_slot_t waiter_slot;
  logic     waiter_pop;

  always_comb begin
    hold_next = ns.list_valid || ns.restart_pending || ns.rnr_wait || ns.exc_wait ||
        ns.halted || loop_push || loop_continue || (ns.place_pending != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_done_q <= '0;
      error_q     <= '0;
      hold_q      <= '0;
      waiting_q   <= '0;
    end else begin
      if (set_resp_done) begin
        resp_done_q[resp_done_rec] <= 1'b1;
      end
      if (rec_pool_take) begin
        resp_done_q[rec_pool_index] <= 1'b0;
        error_q[rec_pool_index]     <= 1'b0;
      end
      if (set_error) begin
        error_q[placed_rec] <= 1'b1;
      end
      if (s2_valid_q) begin
        hold_q[slot_idx(s2_q.slot)] <= hold_next;
      end
      if (waiter_push && waiter_push_ready) begin
        waiting_q[slot_idx(alloc_head.slot)] <= 1'b1;
      end
      if (waiter_pop) begin
        waiting_q[slot_idx(waiter_slot)] <= 1'b0;
      end
    end
  end

  nr_fifo #(
      .T    (nr_slot_t),
      .Depth(WaitDepth)
  ) u_waiter_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(waiter_push && waiter_push_ready),
      .push_ready(waiter_push_ready),
      .push_data (alloc_head.slot),
      .pop_valid (waiter_valid),
      .pop_ready (waiter_pop),
      .pop_data  (waiter_slot),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A record waiter is woken when a record is free, in a cycle the pipeline
  // leaves the wake queue alone.
  assign waiter_pop  = waiter_valid && rec_pool_valid && !wake_push && wake_room;
  assign waiter_wake = waiter_pop;

  always_comb begin
    wake_in = wake_data;
    if (!wake_push) begin
      wake_in        = '0;
      wake_in.slot   = waiter_slot;
      wake_in.reason = WAKE_RECORD;
    end
  end

  // Hold from the cycle a record is accepted until the slot is idle
  always_comb begin
    hold = hold_q;
    if (alloc_head_valid) begin
      hold[slot_idx(alloc_head.slot)] = 1'b1;
    end
    if (rec_alloc_valid && rec_alloc_ready) begin
      hold[slot_idx(rec_alloc.slot)] = 1'b1;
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
      slice_rsp.qpc.attr.retry_cnt <= 4'(s.retry_limit);
      slice_rsp.qpc.attr.rnr_retry <= 4'(s.rnr_limit);
      slice_rsp.qpc.attr.max_rd_atomic <= 8'(s.max_rd);
      slice_rsp.qpc.attr.path_mig_state <= 8'(s.mig);
      slice_rsp.qpc.dyn.una_psn <= s.una;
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
  // Read-response placement
  // ---------------------------------------------------------------------------

  // Atomic results are not written to host memory: the original value is
  // not in the RX buffer, and the placement write port has no inline data.
  nr_rtx_place #(
      .Cfg(Cfg)
  ) u_place (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (job_push),
      .job_room      (job_room),
      .job_slot      (s2_q.slot),
      .job_rec       (s.rd_rec),
      .job_pd        (s.pd),
      .job_offset    (place_offset),
      .job_span      (rx_span),
      .job_read_done (rx_psn == rd_meta_rdata.last),
      .job_inline    (atomic_ack),
      .job_value     (rx_head.desc.swap_add),
      .sge_rd_valid  (place_rd_valid),
      .sge_rd_ready  (place_rd_ready),
      .sge_rd_rec    (place_rd_rec),
      .sge_valid     (place_sge_valid),
      .sge_ready     (place_sge_ready),
      .sge_beat      (place_sge),
      .xlat_req_valid(place_xlat_req_valid),
      .xlat_req_ready(place_xlat_req_ready),
      .xlat_req      (place_xlat_req),
      .xlat_rsp_valid(place_xlat_rsp_valid),
      .xlat_rsp_ready(place_xlat_rsp_ready),
      .xlat_rsp      (place_xlat_rsp),
      .wr_req_valid  (place_wr_req_valid),
      .wr_req_ready  (place_wr_req_ready),
      .wr_req        (place_wr_req),
      .wr_data_valid (place_wr_data_valid),
      .wr_data_ready (place_wr_data_ready),
      .wr_data       (place_wr_data),
      .wr_done_valid (place_wr_done_valid),
      .wr_done       (place_wr_done),
      .done_valid    (placed_valid),
      .done_ready    (src_pop[SRC_PLACED]),
      .done_slot     (placed_slot),
      .done_rec      (placed_rec),
      .done_span     (placed_span),
      .done_read_done(placed_read_done),
      .done_inline   (placed_inline),
      .done_error    (placed_error)
  );

  assign atomic_ack   = (rx_head.desc.opcode == OP_ATOMIC_ACK);

  // Byte offset of a response in its Read: PSN distance times the PMTU
  assign place_offset = MLEN_W'(rx_psn - rd_meta_rdata.first) << (7 + 32'(s.pmtu));

  always_comb begin
    rx_span = '0;
    if (atomic_ack) begin
      rx_span.len = PLEN_W'(8);
    end else begin
      rx_span.addr = rx_head.desc.rxb_addr;
      rx_span.len  = rx_head.desc.pay_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  plan_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) plan_push |-> plan_ready)
  else $error("nr_rtx SGE plan queue overflow");

  release_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) store_release_valid |-> release_ready)
  else $error("nr_rtx SGE release queue overflow");

  pool_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_available) <= NumRecords)
  else $error("nr_rtx more free records than the pool holds");

  pool_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pool_take |-> rec_pool_valid)
  else $error("nr_rtx record taken from an empty pool");

  slice_rsp_one_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) slice_rsp_valid |-> !$past(
      slice_rsp_valid
  ) || $past(
      s2_valid_q
  ))
  else $error("nr_rtx slice response without a read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
