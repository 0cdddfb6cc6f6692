// =============================================================================
// nr_rtx_decide.sv
// Tracker stage 2 decisions and slice update
// =============================================================================

module nr_rtx_decide
  import nr_pkg::*;
  import nr_rtx_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type slice_t = logic,
    parameter type rx_slot_desc_t = nr_rx_slot_desc_t,
    parameter type rec_hdr_t = nr_rec_hdr_t,
    parameter type rec_alloc_rsp_t = nr_rec_alloc_rsp_t,
    parameter type restart_t = nr_restart_t,
    parameter type sent_t = nr_sent_t,
    parameter type wake_t = nr_wake_t,
    parameter type tmr_req_t = nr_tmr_req_t,
    parameter type tmr_expiry_t = nr_tmr_expiry_t,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type slice_req_t = nr_slice_req_t
) (
    input logic clk,
    input logic rst_n,

    // Operation in stage 2 with its slice and head records
    input logic                                          valid,
    input nr_rtx_op_t                                    op,
    input slice_t                                        slice_in,
    input nr_rtx_meta_t                                  meta_in,
    input nr_rtx_rd_meta_t                               rd_meta,
    input logic            [$clog2(Cfg.num_records)-1:0] next_rec,
    input logic            [$clog2(Cfg.num_records)-1:0] rd_next_rec,
    input logic                                          head_resp_done,
    input logic                                          head_error,
    input logic                                          head_write_error,
    input logic                                          head_walked,
    input logic                                          rx_current,
    input logic                                          rx_stale,
    input logic                                          rx_held,

    // Heads of the input queues. Their slots are used at issue, the SGE and
    // wire fields of a header by the store, and the responder-only fields of
    // a descriptor nowhere in the tracker.
    // verilator lint_off UNUSEDSIGNAL
    input slice_req_t                                  slice_head,
    input rx_slot_desc_t                               rx_head,
    input sent_t                                       sent_head,
    input tmr_expiry_t                                 expiry_head,
    input logic                                        expiry_stale,
    input rec_hdr_t                                    alloc_head,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                        alloc_waiting,
    input logic          [$clog2(Cfg.num_records)-1:0] placed_rec,
    input logic                                        placed_read_done,
    input logic                                        placed_error,

    // Pools
    input logic                               rec_pool_valid,
    input logic [$clog2(Cfg.num_records)-1:0] rec_pool_index,
    input logic [ $clog2(Cfg.num_sges+1)-1:0] sge_available,
    input logic [ $clog2(Cfg.num_sges+1)-1:0] sges_promised,

    // Slice update and source handshakes
    output slice_t                  ns,
    output logic   [NumSources-1:0] src_pop,
    output logic   [NumSources-1:0] src_retry,

    // Queue pushes
    output logic           cq_push,
    output cq_req_t        cq_data,
    output logic           wake_push,
    output wake_t          wake_data,
    // Set by tasks called only from the decision block, which lint counts as a second process.
    // verilator lint_off MULTIDRIVEN
    output logic           tmr_push,
    // verilator lint_on MULTIDRIVEN
    output tmr_req_t       tmr_data,
    output logic           restart_push,
    output restart_t       restart_data,
    output logic           uevent_push,
    output nr_uevent_t     uevent_data,
    output logic           rsp_push,
    output rec_alloc_rsp_t rsp_data,
    output logic           rxb_push,
    output nr_rxb_span_t   rxb_data,
    output logic           loop_push,
    output nr_rtx_loop_t   loop_data,
    output logic           loop_continue,
    output nr_rtx_loop_t   loop_next,
    output logic           job_push,

    // Record pool, store and flags
    output logic                                       defer_push,
    output logic                                       release_push,
    output logic         [$clog2(Cfg.num_records)-1:0] release_rec,
    output logic         [                        4:0] release_count,
    output logic                                       rec_pool_take,
    output logic                                       hdr_we,
    output logic                                       link_valid,
    output logic         [$clog2(Cfg.num_records)-1:0] link_prev,
    output logic                                       plan_push,
    output logic                                       plan_store,
    output logic                                       meta_we,
    output nr_rtx_meta_t                               meta_wdata,
    output logic         [$clog2(Cfg.num_records)-1:0] new_rec,
    output logic                                       next_we,
    output logic         [$clog2(Cfg.num_records)-1:0] next_waddr,
    output logic                                       rd_next_we,
    output logic         [$clog2(Cfg.num_records)-1:0] rd_next_waddr,
    output logic                                       set_resp_done,
    output logic         [$clog2(Cfg.num_records)-1:0] resp_done_rec,
    output logic                                       set_error,
    output logic                                       waiter_push,
    output logic         [            CNT_RTX_NUM-1:0] count_up
);

  typedef logic [$clog2(Cfg.num_records)-1:0] rec_t;
  typedef nr_rtx_loop_t loop_t;
  typedef nr_rtx_end_e end_e;
  typedef nr_rtx_mode_e loop_mode_e;
  typedef nr_rtx_exc_e exc_kind_e;

  slice_t s;
  logic read_rsp;
  logic atomic_ack;
  logic fatal_nak;
  logic [7:0] fatal_status;
  logic resend_start;
  logic own_error;
  logic sqd_resend;
  logic own_record;
  logic error_halted;
  logic error_rewound;
  logic error_covered;
  logic drained;
  nr_psn_t timeout_psn;
  logic head_placing;
  logic rx_past_head;
  nr_psn_t placed_ack_psn;

  assign s          = slice_in;
  assign atomic_ack = (rx_head.desc.opcode == OP_ATOMIC_ACK);

  // ---------------------------------------------------------------------------
  // Loop passes
  // ---------------------------------------------------------------------------

  slice_t                       loop_ns;
  logic                         loop_cq_push;
  cq_req_t                      loop_cq_data;
  logic                         loop_wake_push;
  wake_t                        loop_wake_data;
  logic                         loop_tmr_push;
  tmr_req_t                     loop_tmr_data;
  logic                         loop_restart_push;
  restart_t                     loop_restart_data;
  logic                         loop_uevent_push;
  nr_uevent_t                   loop_uevent_data;
  logic                         loop_queue;
  loop_t                        loop_queued;
  logic                         loop_defer_push;
  logic                         loop_release_push;
  rec_t                         loop_release_rec;
  logic       [            4:0] loop_release_count;
  logic       [CNT_RTX_NUM-1:0] loop_count_up;

  nr_rtx_loop #(
      .Cfg      (Cfg),
      .slice_t  (slice_t),
      .restart_t(restart_t),
      .wake_t   (wake_t),
      .tmr_req_t(tmr_req_t),
      .cq_req_t (cq_req_t)
  ) u_loop (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid           (valid && op.src == SRC_LOOP),
      .lp              (op.loop),
      .slice_in        (slice_in),
      .meta_in         (meta_in),
      .rd_first        (rd_meta.first),
      .next_rec        (next_rec),
      .rd_next_rec     (rd_next_rec),
      .head_resp_done  (head_resp_done),
      .head_error      (head_error),
      .head_write_error(head_write_error),
      .head_walked     (head_walked),
      .ns              (loop_ns),
      .cq_push         (loop_cq_push),
      .cq_data         (loop_cq_data),
      .wake_push       (loop_wake_push),
      .wake_data       (loop_wake_data),
      .tmr_push        (loop_tmr_push),
      .tmr_data        (loop_tmr_data),
      .restart_push    (loop_restart_push),
      .restart_data    (loop_restart_data),
      .uevent_push     (loop_uevent_push),
      .uevent_data     (loop_uevent_data),
      .loop_push       (loop_queue),
      .loop_data       (loop_queued),
      .loop_continue   (loop_continue),
      .loop_next       (loop_next),
      .defer_push      (loop_defer_push),
      .release_push    (loop_release_push),
      .release_rec     (loop_release_rec),
      .release_count   (loop_release_count),
      .count_up        (loop_count_up)
  );

  // ---------------------------------------------------------------------------
  // Other operations
  // ---------------------------------------------------------------------------

  // Result of the Read/Atomic rules on the head record
  nr_psn_t       rd_expected;
  logic          quiet;
  nr_psn_t       rx_psn;
  logic    [1:0] aeth_type;
  logic    [4:0] aeth_code;

  assign rd_expected = s.rd_fresh ? rd_meta.first : s.rd_epsn;
  assign rx_psn = rx_head.desc.psn;
  assign aeth_type = rx_head.desc.syndrome[6:5];
  assign aeth_code = rx_head.desc.syndrome[4:0];
  // An answer at or past the recovery PSN names a packet first sent after
  // the restart, so it is never left over from before it and acts in full.
  assign quiet = s.rnr_wait || (s.restart_pending && !psn_ge(rx_psn, s.recovery_psn));
  assign resend_start = s.rnr_wait && alloc_head.first_psn == s.restart_psn &&
      alloc_head.wqe_index == s.rnr_index;
  // In SQD only messages sent before the move are taken again after an RNR
  // rewind, and the first new message is refused, which is the boundary.
  assign sqd_resend = s.state == QPS_SQD && !psn_ge(alloc_head.first_psn, s.end_psn);
  assign own_error = alloc_head.flush && alloc_head.status != WC_SUCCESS &&
      alloc_head.status != WC_WR_FLUSH_ERR;

  // A gather that failed after the message took its record names a PSN of
  // that record, so the record itself completes with the error at the head.
  assign own_record = own_error && s.list_valid && !s.flushing && !s.halted &&
      !psn_ge(alloc_head.first_psn, s.next_psn);

  // An error record can reach a QP that stopped after nr_req saw the failure.
  // On a halted QP its WR is still listed, and in an RNR wait its WR was
  // released and is read again from the saved index. The flush completes the
  // WR in both cases, so the error record must not complete it a second time.
  // Only an unreadable WQE at the saved index is new after the RNR backoff.
  assign error_halted = s.halted && s.list_valid && !psn_ge(alloc_head.first_psn, s.next_psn);
  assign error_rewound = s.rnr_wait && psn_ge(
      alloc_head.first_psn, s.restart_psn
  ) && !(resend_start && alloc_head.status == WC_LOC_QP_OP_ERR);
  assign error_covered = own_error && !s.flushing && (error_halted || error_rewound);

  // The responses of a Read at the head acknowledge its PSNs, so a timeout
  // resumes it at its first missing response instead of its first PSN.
  assign timeout_psn = (s.rd_valid && s.rd_rec == s.head && !s.rd_fresh) ? s.rd_epsn : s.una;

  // A placed Read pops the records behind it that an earlier ACK or response
  // acknowledged while the Read was still writing, because that acknowledge
  // stopped at the Read. The pass stops short of the oldest Read still owed
  // responses, so it never restarts and needs no restart room. The three
  // compares run in parallel to keep them off the slice RAM path.
  logic acked_ahead;
  logic acked_past_read;
  logic una_past_read;

  assign acked_ahead     = psn_ge(s.acked_psn, s.una);
  assign acked_past_read = s.rd_valid && psn_ge(s.acked_psn, rd_meta.first);
  assign una_past_read   = s.rd_valid && psn_ge(s.una - 1'b1, rd_meta.first);

  always_comb begin
    if (acked_ahead ? acked_past_read : una_past_read) begin
      placed_ack_psn = rd_meta.first - 1'b1;
    end else if (acked_ahead) begin
      placed_ack_psn = s.acked_psn;
    end else begin
      placed_ack_psn = s.una - 1'b1;
    end
  end

  // A Read or Atomic at the head with all its responses in may still be
  // writing the last of them, so no acknowledge pass can pop it yet.
  assign head_placing = s.list_valid && meta_in.kind != KIND_PLAIN && !head_resp_done &&
      !(s.rd_valid && s.rd_rec == s.head);

  // An ACK, RNR NAK, sequence-error NAK or response gap that acts past the
  // head record. Behind a placing Read it waits at the head of the response
  // queue until the Read retires, because its pops would stop at the Read and
  // its restart or rewind would name a record that does not hold its PSN.
  always_comb begin
    rx_past_head = 1'b0;
    if (rx_head.desc.opcode == OP_ACK) begin
      rx_past_head = !psn_ge(meta_in.last, rx_psn) &&
          (aeth_type == AETH_TYPE_ACK || aeth_type == AETH_TYPE_RNR ||
           (aeth_type == AETH_TYPE_NAK && aeth_code == NAK_PSN_SEQ_ERROR));
    end else if (read_rsp) begin
      rx_past_head = s.rd_valid && psn_ge(rx_psn, rd_expected) && rx_psn != rd_expected;
    end
  end

  // A held ACK or sequence-error NAK that acknowledges PSNs not acknowledged
  // before
  logic held_progress;

  always_comb begin
    held_progress = 1'b0;
    if (rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_ACK) begin
      held_progress = rx_psn != s.acked_psn && psn_ge(rx_psn, s.acked_psn);
    end else if (rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_NAK &&
                 aeth_code == NAK_PSN_SEQ_ERROR) begin
      held_progress = rx_psn - 1'b1 != s.acked_psn && psn_ge(rx_psn - 1'b1, s.acked_psn);
    end
  end

  // Fatal NAK codes and the completion status they give
  always_comb begin
    fatal_nak    = rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_NAK;
    fatal_status = WC_REM_OP_ERR;
    case (aeth_code)
      NAK_INVALID_REQUEST, NAK_INVALID_RD_REQUEST: fatal_status = WC_REM_INV_REQ_ERR;
      NAK_REMOTE_ACCESS:                           fatal_status = WC_REM_ACCESS_ERR;
      NAK_REMOTE_OP:                               fatal_status = WC_REM_OP_ERR;
      default:                                     fatal_nak = 1'b0;
    endcase
  end
  assign read_rsp      = (rx_head.desc.opcode >= OP_READ_RSP_FIRST &&
      rx_head.desc.opcode <= OP_READ_RSP_ONLY) || rx_head.desc.opcode == OP_ATOMIC_ACK;

  task automatic start_loop(input loop_mode_e mode, input nr_psn_t ack_psn, input end_e action,
                            input nr_psn_t action_psn, input logic [7:0] status,
                            input exc_kind_e counted = EXC_NONE);
    loop_push            = 1'b1;
    loop_data.slot       = op.slot;
    loop_data.mode       = mode;
    loop_data.ack_psn    = ack_psn;
    loop_data.action     = action;
    loop_data.action_psn = action_psn;
    loop_data.status     = status;
    loop_data.counted    = counted;
    loop_data.progress   = 1'b0;
    loop_data.refill     = 1'b0;
  endtask

  task automatic arm_ack();
    if (s.timeout != '0) begin
      tmr_push        = 1'b1;
      tmr_data.slot   = op.slot;
      tmr_data.kind   = TMR_ACK;
      tmr_data.cancel = 1'b0;
      tmr_data.code   = s.timeout;
      ns.ack_armed    = 1'b1;
    end
  endtask

  // Image to slice on FILL
  // Only the attribute and path lines of the image are loaded.
  // verilator lint_off UNUSEDSIGNAL
  function automatic slice_t slice_of(nr_qpc_t qpc);
    slice_t result;
    result             = '0;
    result.valid       = 1'b1;
    result.state       = nr_qp_state_e'(qpc.attr.state[2:0]);
    result.qpn         = qpc.attr.qpn;
    result.pmtu        = qpc.attr.pmtu[2:0];
    result.timeout     = qpc.path.timeout[4:0];
    result.mig         = qpc.attr.path_mig_state[1:0];
    result.scq         = qpc.attr.scq;
    result.sig_all     = qpc.attr.flags[QP_FLAG_SIG_ALL];
    result.retry_limit = qpc.attr.retry_cnt[2:0];
    result.retry_left  = qpc.attr.retry_cnt[2:0];
    result.rnr_limit   = qpc.attr.rnr_retry[2:0];
    result.rnr_left    = qpc.attr.rnr_retry[2:0];
    result.max_rd      = (qpc.attr.max_rd_atomic > 8'd16) ? 5'd16 : qpc.attr.max_rd_atomic[4:0];
    result.una         = qpc.dyn.una_psn;
    result.acked_psn   = qpc.dyn.una_psn - 1'b1;
    result.pd          = qpc.attr.pd;
    result.sent_psn    = qpc.dyn.una_psn - 1'b1;
    result.next_psn    = qpc.dyn.una_psn;
    result.end_psn     = qpc.dyn.una_psn;
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    ns            = s;
    src_pop       = '0;
    src_retry     = '0;
    job_push      = 1'b0;
    set_error     = 1'b0;
    cq_push       = 1'b0;
    cq_data       = '0;
    wake_push     = 1'b0;
    wake_data     = '0;
    tmr_push      = 1'b0;
    tmr_data      = '0;
    restart_push  = 1'b0;
    restart_data  = '0;
    uevent_push   = 1'b0;
    uevent_data   = '0;
    rsp_push      = 1'b0;
    rsp_data      = '0;
    rxb_push      = 1'b0;
    rxb_data      = '0;
    loop_push     = 1'b0;
    loop_data     = '0;
    defer_push    = 1'b0;
    release_push  = 1'b0;
    release_rec   = '0;
    release_count = '0;
    rec_pool_take = 1'b0;
    hdr_we        = 1'b0;
    link_valid    = 1'b0;
    link_prev     = s.tail;
    plan_push     = 1'b0;
    plan_store    = 1'b0;
    meta_we       = 1'b0;
    meta_wdata    = '0;
    new_rec       = rec_pool_index;
    next_we       = 1'b0;
    next_waddr    = s.tail;
    rd_next_we    = 1'b0;
    rd_next_waddr = s.rd_tail;
    set_resp_done = 1'b0;
    resp_done_rec = s.rd_rec;
    waiter_push   = 1'b0;
    count_up      = '0;
    drained       = 1'b0;

    if (valid) begin
      if (op.src != SRC_LOOP) begin
        src_pop[op.src] = 1'b1;
      end

      case (op.src)
        // -------------------------------------------------------------------
        SRC_SLICE: begin
          case (slice_head.op)
            SLICE_FILL: ns = slice_of(slice_head.qpc);
            SLICE_FREE: ns = '0;
            SLICE_READ: ;
            default: begin
              if (slice_head.mask[ATTR_SQ_PSN]) begin
                ns.una       = slice_head.qpc.attr.sq_psn;
                ns.acked_psn = slice_head.qpc.attr.sq_psn - 1'b1;
                ns.sent_psn  = slice_head.qpc.attr.sq_psn - 1'b1;
                ns.next_psn  = slice_head.qpc.attr.sq_psn;
                ns.end_psn   = slice_head.qpc.attr.sq_psn;
              end
              if (slice_head.mask[ATTR_TIMEOUT] || slice_head.mask[ATTR_AV]) begin
                ns.timeout = slice_head.qpc.path.timeout[4:0];
              end
              if (slice_head.mask[ATTR_PATH_MTU]) begin
                ns.pmtu = slice_head.qpc.attr.pmtu[2:0];
              end
              if (slice_head.mask[ATTR_RETRY_CNT]) begin
                ns.retry_limit = slice_head.qpc.attr.retry_cnt[2:0];
                ns.retry_left  = slice_head.qpc.attr.retry_cnt[2:0];
              end
              if (slice_head.mask[ATTR_RNR_RETRY]) begin
                ns.rnr_limit = slice_head.qpc.attr.rnr_retry[2:0];
                ns.rnr_left  = slice_head.qpc.attr.rnr_retry[2:0];
              end
              if (slice_head.mask[ATTR_MAX_QP_RD_ATOMIC]) begin
                ns.max_rd = (slice_head.qpc.attr.max_rd_atomic > 8'd16) ? 5'd16 :
                    slice_head.qpc.attr.max_rd_atomic[4:0];
              end
              if (slice_head.mask[ATTR_PATH_MIG_STATE]) begin
                ns.mig = slice_head.qpc.attr.path_mig_state[1:0];
                // Migrated after exhausted retries: go on with fresh counters.
                // After an RNR rewind the resend starts from the saved index.
                if (s.exc_wait && ns.mig == MIG_MIGRATED && !s.flushing && !s.halted) begin
                  ns.exc_wait     = 1'b0;
                  ns.flush_status = WC_SUCCESS;
                  ns.retry_left   = ns.retry_limit;
                  ns.rnr_left     = ns.rnr_limit;
                  if (s.rnr_wait) begin
                    ns.rnr_woken     = 1'b1;
                    wake_push        = 1'b1;
                    wake_data.slot   = op.slot;
                    wake_data.reason = WAKE_RNR_EXPIRED;
                  end else begin
                    start_loop(LOOP_ACK, s.una - 1'b1, END_RESTART, s.una, '0);
                  end
                end
              end
              if (slice_head.mask[ATTR_STATE]) begin
                ns.state = nr_qp_state_e'(slice_head.qpc.attr.state[2:0]);
                ns.drain_wait = (ns.state == QPS_SQD) && (s.state != QPS_SQD || s.drain_wait);
                // Reset keeps what CREATE_QP set
                if (ns.state == QPS_RESET) begin
                  ns         = '0;
                  ns.valid   = 1'b1;
                  ns.qpn     = s.qpn;
                  ns.pd      = s.pd;
                  ns.scq     = s.scq;
                  ns.sig_all = s.sig_all;
                end else if ((ns.state == QPS_ERR || ns.state == QPS_SQE) && !s.flushing) begin
                  ns.flushing = 1'b1;
                  start_loop(LOOP_FLUSH_ACK, s.una, END_NONE, s.una, '0);
                end
              end
            end
          endcase
        end

        // -------------------------------------------------------------------
        SRC_SENT: begin
          // Packets of released records may still leave during an RNR wait
          if (s.valid && !s.rnr_wait && psn_ge(sent_head.psn, s.sent_psn)) begin
            ns.sent_psn = sent_head.psn;
          end
          // The first packet of a go-back-N resend starts the timer again,
          // because the resend can wait a host read longer than the timeout.
          // While a restart is pending an idle timer waits for a packet of
          // the resend, so a first send reported meanwhile cannot start it
          // and run it out before the resend leaves. A report of a packet
          // already acknowledged arms nothing.
          if (s.valid && s.list_valid && !s.rnr_wait && !s.exc_wait && !s.halted &&
              !s.flushing && psn_ge(
                  sent_head.psn, s.una
              ) && ((!s.ack_armed && (!s.restart_pending || !psn_ge(
                  sent_head.psn, s.recovery_psn
              ))) || (s.restart_pending && sent_head.psn == s.restart_psn))) begin
            arm_ack();
          end
        end

        // -------------------------------------------------------------------
        SRC_EXPIRY: begin
          // An expiry overtaken by a later request for its timer is dropped
          if (!expiry_stale && expiry_head.kind == TMR_ACK) begin
            ns.ack_armed = 1'b0;
            if (s.ack_armed && s.list_valid && !s.rnr_wait && !s.exc_wait && !s.halted &&
                !s.flushing) begin
              count_up[CntTimeouts] = 1'b1;
              start_loop(LOOP_ACK, s.una - 1'b1, END_RESTART, timeout_psn, '0, EXC_RETRY);
            end
          end else if (!expiry_stale && expiry_head.kind == TMR_RNR && s.rnr_wait &&
                       !s.rnr_woken && !s.halted && !s.flushing && !s.exc_wait) begin
            // The QP becomes ready again, and RNR wait ends with the resend
            ns.rnr_woken     = 1'b1;
            wake_push        = 1'b1;
            wake_data.slot   = op.slot;
            wake_data.reason = WAKE_RNR_EXPIRED;
          end
        end

        // -------------------------------------------------------------------
        SRC_RX: begin
          if (!s.valid || s.flushing || s.halted || (s.exc_wait && !s.rnr_wait)) begin
            count_up[CntIgnored] = 1'b1;
          end else if (s.rnr_wait) begin
            // During an RNR wait only a fatal NAK acts. Its status goes to the
            // NAKed WR, which is the first one nr_req fetches again.
            count_up[CntRnrNaks] = rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_RNR;
            count_up[CntNaks] = rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_NAK;
            if (fatal_nak && !s.exc_wait && psn_ge(rx_psn, s.restart_psn)) begin
              uevent_push      = 1'b1;
              uevent_data.kind = UEV_QP_ERROR;
              uevent_data.slot = op.slot;
              uevent_data.qpn  = s.qpn;
              uevent_data.cqn  = s.scq;
              ns.halted        = 1'b1;
              ns.flush_status  = fatal_status;
            end
          end else if (rx_current && head_placing && rx_past_head) begin
            src_pop[SRC_RX]   = 1'b0;
            src_retry[SRC_RX] = 1'b1;
            // Progress counts when the answer arrives, so its first hold
            // moves the ACK timer on and refills the counters. Otherwise a
            // Read that writes longer than the timeout restarts the QP.
            if (!rx_held && held_progress) begin
              ns.retry_left = s.retry_limit;
              ns.rnr_left   = s.rnr_limit;
              arm_ack();
            end
          end else if (!rx_current) begin
            // Stale responses are dropped silently, unexpected ones counted
            count_up[CntIgnored] = !rx_stale;
            if (rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_RNR) begin
              count_up[CntRnrNaks] = 1'b1;
            end else if (rx_head.desc.opcode == OP_ACK && aeth_type == AETH_TYPE_NAK) begin
              count_up[CntNaks] = 1'b1;
            end
          end else if (rx_head.desc.opcode == OP_ACK) begin
            case (aeth_type)
              AETH_TYPE_ACK: begin
                start_loop(LOOP_ACK, rx_psn, END_NONE, rx_psn, '0);
                if (psn_ge(rx_psn, s.acked_psn)) begin
                  ns.acked_psn = rx_psn;
                end
                // Only PSNs not acknowledged before are progress, also where
                // the pops stop at a Read or Atomic still owed its answers
                loop_data.progress = rx_psn != s.acked_psn && psn_ge(rx_psn, s.acked_psn);
              end
              AETH_TYPE_RNR: begin
                count_up[CntRnrNaks] = 1'b1;
                if (s.rnr_wait) begin
                  count_up[CntIgnored] = 1'b1;
                end else begin
                  // RNR retry 7 retries forever and is never counted. The rewind
                  // goes back to the NAKed message, so nothing later stays
                  // acknowledged.
                  ns.acked_psn = rx_psn - 1'b1;
                  start_loop(LOOP_ACK, rx_psn - 1'b1, END_RNR, rx_psn, 8'(aeth_code),
                             (s.rnr_limit == 3'd7) ? EXC_NONE : EXC_RNR);
                end
              end
              AETH_TYPE_NAK: begin
                count_up[CntNaks] = 1'b1;
                if (aeth_code == NAK_PSN_SEQ_ERROR) begin
                  // During a restart or an RNR wait the NAK only acknowledges
                  start_loop(LOOP_ACK, rx_psn - 1'b1, quiet ? END_NONE : END_RESTART, rx_psn, '0,
                             quiet ? EXC_NONE : EXC_RETRY);
                  if (psn_ge(rx_psn - 1'b1, s.acked_psn)) begin
                    ns.acked_psn = rx_psn - 1'b1;
                  end
                  loop_data.progress = rx_psn - 1'b1 != s.acked_psn &&
                      psn_ge(rx_psn - 1'b1, s.acked_psn);
                end else if (aeth_code == NAK_INVALID_REQUEST ||
                             aeth_code == NAK_INVALID_RD_REQUEST) begin
                  start_loop(LOOP_ACK, rx_psn - 1'b1, END_FATAL, rx_psn, WC_REM_INV_REQ_ERR);
                end else if (aeth_code == NAK_REMOTE_ACCESS) begin
                  start_loop(LOOP_ACK, rx_psn - 1'b1, END_FATAL, rx_psn, WC_REM_ACCESS_ERR);
                end else if (aeth_code == NAK_REMOTE_OP) begin
                  start_loop(LOOP_ACK, rx_psn - 1'b1, END_FATAL, rx_psn, WC_REM_OP_ERR);
                end else begin
                  count_up[CntIgnored] = 1'b1;
                end
              end
              default: count_up[CntIgnored] = 1'b1;
            endcase
          end else if (read_rsp) begin
            if (!s.rd_valid || !psn_ge(rx_psn, rd_expected)) begin
              count_up[CntIgnored] = 1'b1;
            end else if (rx_psn != rd_expected) begin
              // Gap in the responses of the oldest Read
              count_up[CntImplicit] = !quiet;
              start_loop(LOOP_ACK, rd_expected - 1'b1, quiet ? END_NONE : END_RESTART, rd_expected,
                         '0, quiet ? EXC_NONE : EXC_RETRY);
            end else begin
              ns.rd_epsn  = rx_psn + 1'b1;
              ns.rd_fresh = 1'b0;
              if (psn_ge(rx_psn, s.acked_psn)) begin
                ns.acked_psn = rx_psn;
              end
              // Payload is placed first, and the Read is done when its last
              // response has been written.
              if (rx_head.desc.pay_len != '0 || atomic_ack) begin
                job_push         = 1'b1;
                ns.place_pending = s.place_pending + 1'b1;
              end
              if (rx_psn == rd_meta.last) begin
                set_resp_done = !job_push;
                ns.rd_valid   = (s.rd_rec != s.rd_tail);
                ns.rd_rec     = rd_next_rec;
                ns.rd_fresh   = 1'b1;
              end
              // The acknowledge pass pops records ahead of the Read, refills
              // the counters and moves the ACK timer on. A placed response of
              // the head Read with full counters needs only the timer, and its
              // placement ends the Read.
              if (!job_push || s.head != s.rd_rec || s.err_pending ||
                  s.retry_left != s.retry_limit || s.rnr_left != s.rnr_limit) begin
                start_loop(LOOP_ACK, rx_psn, END_NONE, rx_psn, '0);
                loop_data.refill = 1'b1;
              end else begin
                arm_ack();
              end
            end
          end else begin
            count_up[CntIgnored] = 1'b1;
          end
          if (rx_head.desc.pay_len != '0 && !job_push && !src_retry[SRC_RX]) begin
            rxb_push      = 1'b1;
            rxb_data.addr = rx_head.desc.rxb_addr;
            rxb_data.len  = rx_head.desc.pay_len;
          end
        end

        // -------------------------------------------------------------------
        SRC_PLACED: begin
          ns.place_pending = s.place_pending - 1'b1;
          if (s.dropping && !s.flushing) begin
            // Released records wait for the last placement of the slot
            if (s.place_pending == 6'd1) begin
              start_loop(LOOP_RNR_DROP, s.una, END_NONE, s.una, '0);
            end
          end else begin
            // A halted or flushing QP keeps the outcome for its flush
            set_error     = placed_error;
            set_resp_done = placed_read_done;
            resp_done_rec = placed_rec;
            if (!s.flushing && !s.halted && placed_read_done) begin
              start_loop(LOOP_ACK, placed_ack_psn, END_NONE, s.una, '0);
            end else if (s.flushing && s.place_pending == 6'd1) begin
              // The flush waits for the last placement of the slot
              start_loop(LOOP_FLUSH, s.una, END_NONE, s.una, '0);
            end
          end
        end

        // -------------------------------------------------------------------
        SRC_ALLOC: begin
          rsp_push      = 1'b1;
          rsp_data.slot = alloc_head.slot;
          plan_push     = (alloc_head.num_sge != '0);
          if (own_record) begin
            rsp_data.status = REC_OK;
            plan_push       = 1'b0;
            ns.err_pending  = 1'b1;
            ns.err_index    = alloc_head.wqe_index;
            ns.err_status   = alloc_head.status;
            start_loop(LOOP_ACK, s.una - 1'b1, END_NONE, s.una, '0);
          end else if (error_covered) begin
            rsp_data.status = REC_OK;
            if (!s.halted) begin
              uevent_push      = 1'b1;
              uevent_data.kind = UEV_QP_ERROR;
              uevent_data.slot = op.slot;
              uevent_data.qpn  = s.qpn;
              uevent_data.cqn  = s.scq;
              ns.halted        = 1'b1;
            end
          end else if (!alloc_head.flush && alloc_head.first_psn != s.next_psn) begin
            // A request behind a refused one of its slot is refused as well,
            // in every state, until nr_req sends the refused WQE again. Taken
            // during a flush it would complete ahead of the refused WQE.
            // Flush records are exempt, because nr_req gives them no PSNs.
            rsp_data.status = REC_STOPPED;
          end else if ((s.flushing || alloc_head.flush || resend_start) && s.list_valid) begin
            // Records still to be flushed complete first, so try again later
            src_pop[SRC_ALLOC]   = 1'b0;
            src_retry[SRC_ALLOC] = 1'b1;
            rsp_push             = 1'b0;
            plan_push            = 1'b0;
          end else if (s.flushing || alloc_head.flush) begin
            // Flush records complete at once, behind the records already
            // flushed, and take no record.
            rsp_data.status = REC_OK;
            cq_push = 1'b1;
            cq_data.cqn = s.scq;
            cq_data.cqe.wr_id = alloc_head.wr_id;
            if (own_error) begin
              cq_data.cqe.status = alloc_head.status;
            end else begin
              cq_data.cqe.status = (s.flush_status != WC_SUCCESS) ? s.flush_status :
                  WC_WR_FLUSH_ERR;
              ns.flush_status = WC_SUCCESS;
            end

            // A WR that failed in nr_req moves the QP to Error
            if (own_error && !s.flushing && !s.halted) begin
              uevent_push      = 1'b1;
              uevent_data.kind = UEV_QP_ERROR;
              uevent_data.slot = op.slot;
              uevent_data.qpn  = s.qpn;
              uevent_data.cqn  = s.scq;
              ns.halted        = 1'b1;
            end
            cq_data.cqe.opcode = wc_opcode_of(alloc_head.opcode);
            cq_data.cqe.qpn = 32'(s.qpn);
            cq_data.cqe.wqe_index = alloc_head.wqe_index;
            count_up[CntCqes] = 1'b1;
          end else if (!s.valid || !(s.state == QPS_RTS || sqd_resend) || s.halted ||
                       s.exc_wait || (s.rnr_wait && !resend_start)) begin
            // During an RNR wait only the resend of the saved message is taken
            rsp_data.status = REC_STOPPED;
          end else if (!rec_pool_valid ||
                       32'(sge_available) < 32'(alloc_head.num_sge) + 32'(sges_promised)) begin
            rsp_data.status = REC_NO_RECORD;
            waiter_push     = !alloc_waiting;
          end else if (((alloc_head.opcode == WQE_READ || alloc_head.opcode == WQE_CMP_SWAP ||
                         alloc_head.opcode == WQE_FETCH_ADD) && s.rd_out >= s.max_rd) ||
                       (alloc_head.fence && s.rd_out != '0)) begin
            // A fenced WR waits for every earlier Read and Atomic, and is
            // woken only when the last of them retires.
            rsp_data.status = REC_NO_CREDIT;
            ns.credit_wait  = 1'b1;
            ns.fence_wait   = alloc_head.fence;
          end else if (s.list_valid &&
                       (alloc_head.first_psn + alloc_head.num_psn - s.una) > nr_psn_t'(1 << (PSN_W - 1))) begin
            rsp_data.status = REC_PSN_WINDOW;
            ns.window_wait  = 1'b1;
          end else begin
            rsp_data.status = REC_OK;
            rsp_data.rec = nr_rec_t'(rec_pool_index);
            ns.rnr_wait = 1'b0;
            ns.rnr_woken = 1'b0;
            rec_pool_take = 1'b1;
            hdr_we = 1'b1;
            plan_store = 1'b1;
            meta_we = 1'b1;
            meta_wdata = '{
                first: alloc_head.first_psn,
                last: alloc_head.first_psn + alloc_head.num_psn - 1'b1,
                kind:
                (
                alloc_head.opcode == WQE_READ
                ) ?
                KIND_READ
                : (
                alloc_head.opcode == WQE_CMP_SWAP || alloc_head.opcode == WQE_FETCH_ADD
                ) ?
                KIND_ATOMIC
                :
                KIND_PLAIN,
                signaled: alloc_head.signaled,
                wr_id: alloc_head.wr_id,
                wqe_index: alloc_head.wqe_index,
                wc_opcode: wc_opcode_of(alloc_head.opcode),
                length: alloc_head.length,
                num_sge: alloc_head.num_sge
            };
            link_valid = s.list_valid;
            next_we = s.list_valid;
            ns.list_valid = 1'b1;
            ns.tail = rec_pool_index;
            ns.next_psn = alloc_head.first_psn + alloc_head.num_psn;
            if (psn_ge(ns.next_psn, s.end_psn)) begin
              ns.end_psn = ns.next_psn;
            end
            if (!s.list_valid) begin
              ns.head = rec_pool_index;
            end
            if (meta_wdata.kind != KIND_PLAIN) begin
              ns.rd_out   = s.rd_out + 1'b1;
              rd_next_we  = s.rd_valid;
              ns.rd_valid = 1'b1;
              ns.rd_tail  = rec_pool_index;
              if (!s.rd_valid) begin
                ns.rd_rec   = rec_pool_index;
                ns.rd_fresh = 1'b1;
              end
            end
          end
        end

        // -------------------------------------------------------------------
        default: begin
          ns            = loop_ns;
          cq_push       = loop_cq_push;
          cq_data       = loop_cq_data;
          wake_push     = loop_wake_push;
          wake_data     = loop_wake_data;
          tmr_push      = loop_tmr_push;
          tmr_data      = loop_tmr_data;
          restart_push  = loop_restart_push;
          restart_data  = loop_restart_data;
          uevent_push   = loop_uevent_push;
          uevent_data   = loop_uevent_data;
          loop_push     = loop_queue;
          loop_data     = loop_queued;
          defer_push    = loop_defer_push;
          release_push  = loop_release_push;
          release_rec   = loop_release_rec;
          release_count = loop_release_count;
          count_up      = loop_count_up;
        end
      endcase

      // SQ drained
      drained = ns.valid && ns.drain_wait && ns.state == QPS_SQD && !ns.list_valid &&
          !ns.rnr_wait && !ns.restart_pending && !ns.halted && !ns.exc_wait && !ns.flushing &&
          ns.place_pending == '0;
      if (drained && !uevent_push) begin
        uevent_push      = 1'b1;
        uevent_data.kind = UEV_SQ_DRAINED;
        uevent_data.slot = op.slot;
        uevent_data.qpn  = ns.qpn;
        uevent_data.cqn  = ns.scq;
        ns.drain_wait    = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  restart_outside_rnr_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !(ns.restart_pending && ns.rnr_wait))
  else $error("nr_rtx_decide restart pending during an RNR wait");

  // A slice is defined from its FILL on, so the FILL itself is not checked
  rd_out_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && s.valid && !(op.src == SRC_SLICE && slice_head.op == SLICE_FILL) |->
      s.rd_out <= 5'd16)
  else $error("nr_rtx_decide more than 16 Reads outstanding");

  logic una_behind_read;
  assign una_behind_read = psn_ge(rd_meta.first, ns.una);

  una_behind_owed_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && op.src != SRC_SLICE && s.rd_valid && ns.rd_valid && ns.rd_rec == s.rd_rec &&
      ns.list_valid |-> una_behind_read)
  else $error("nr_rtx_decide acknowledge passed a Read or Atomic still owed responses");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
