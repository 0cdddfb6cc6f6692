// =============================================================================
// nr_rtx_loop.sv
// Tracker loop passes, record pops and end actions
// =============================================================================

module nr_rtx_loop
  import nr_pkg::*;
  import nr_rtx_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type slice_t = logic,
    parameter type restart_t = nr_restart_t,
    parameter type wake_t = nr_wake_t,
    parameter type tmr_req_t = nr_tmr_req_t,
    parameter type cq_req_t = nr_cq_req_t
) (
    input logic clk,
    input logic rst_n,

    // Loop pass in stage 2 with its slice and head records
    input logic                                       valid,
    input nr_rtx_loop_t                               lp,
    input slice_t                                     slice_in,
    input nr_rtx_meta_t                               meta_in,
    input nr_psn_t                                    rd_first,
    input logic         [$clog2(Cfg.num_records)-1:0] next_rec,
    input logic         [$clog2(Cfg.num_records)-1:0] rd_next_rec,
    input logic                                       head_resp_done,
    input logic                                       head_error,
    input logic                                       head_write_error,
    input logic                                       head_walked,

    // Slice update and queue pushes. Tasks called only from the pass block
    // write them, which lint counts as a second process.
    // verilator lint_off MULTIDRIVEN
    output slice_t       ns,
    output logic         cq_push,
    output cq_req_t      cq_data,
    output logic         wake_push,
    output wake_t        wake_data,
    output logic         tmr_push,
    output tmr_req_t     tmr_data,
    output logic         restart_push,
    output restart_t     restart_data,
    output logic         uevent_push,
    output nr_uevent_t   uevent_data,
    output logic         loop_push,
    output nr_rtx_loop_t loop_data,
    output logic         loop_continue,
    output nr_rtx_loop_t loop_next,

    // Retired records
    output logic                               defer_push,
    output logic                               release_push,
    output logic [$clog2(Cfg.num_records)-1:0] release_rec,
    output logic [                        4:0] release_count,
    output logic [            CNT_RTX_NUM-1:0] count_up
    // verilator lint_on MULTIDRIVEN
);

  typedef nr_rtx_end_e end_e;
  typedef nr_rtx_exc_e exc_kind_e;

  slice_t       s;
  nr_rtx_meta_t m;
  logic         head_is_read;
  logic         head_covered;
  logic         head_poppable;
  logic         head_failed;
  nr_psn_t      rd_expected;

  assign s             = slice_in;
  assign m             = meta_in;
  assign head_is_read  = (m.kind != KIND_PLAIN);
  assign head_covered  = psn_ge(lp.ack_psn, m.last);
  assign head_poppable = s.list_valid && (head_is_read ? head_resp_done : head_covered);
  assign rd_expected   = s.rd_fresh ? rd_first : s.rd_epsn;
  assign head_failed   = s.err_pending && s.list_valid && m.wqe_index == s.err_index;

  // An acknowledge at or past the recovery PSN answers a packet first sent
  // after the restart
  logic ack_past_recovery;
  assign ack_past_recovery = psn_ge(lp.ack_psn, s.recovery_psn);

  // ---------------------------------------------------------------------------
  // Record pop and timers
  // ---------------------------------------------------------------------------

  // Release of the head record: free, Read credit and queue
  task automatic release_head(input logic wake_credit);
    release_rec   = s.head;
    release_count = m.num_sge;
    if (head_walked) begin
      defer_push = 1'b1;
    end else begin
      release_push = 1'b1;
    end
    if (s.head == s.tail) begin
      ns.list_valid = 1'b0;
    end
    ns.head = next_rec;
    if (head_is_read) begin
      ns.rd_out = s.rd_out - 1'b1;
      if (s.credit_wait && wake_credit && (!s.fence_wait || s.rd_out == 5'd1)) begin
        ns.credit_wait   = 1'b0;
        ns.fence_wait    = 1'b0;
        wake_push        = 1'b1;
        wake_data.slot   = lp.slot;
        wake_data.reason = WAKE_CREDIT;
      end
      if (s.rd_valid && s.rd_rec == s.head) begin
        ns.rd_valid = (s.rd_rec != s.rd_tail);
        ns.rd_rec   = rd_next_rec;
        ns.rd_fresh = 1'b1;
      end
    end
  endtask

  // Pop of the head record with its completion
  task automatic pop_head(input logic [7:0] status_in);
    logic [7:0] status;
    status = status_in;
    if (status_in == WC_SUCCESS && head_error) begin
      status = WC_LOC_PROT_ERR;
    end else if (status_in == WC_SUCCESS && head_write_error) begin
      status = WC_LOC_QP_OP_ERR;
    end
    release_head(1'b1);
    if (m.signaled || s.sig_all || status != WC_SUCCESS) begin
      cq_push               = 1'b1;
      cq_data.cqn           = s.scq;
      cq_data.cqe.wr_id     = m.wr_id;
      cq_data.cqe.status    = status;
      cq_data.cqe.opcode    = m.wc_opcode;
      cq_data.cqe.byte_len  = m.length;
      cq_data.cqe.qpn       = 32'(s.qpn);
      cq_data.cqe.wqe_index = m.wqe_index;
      count_up[CntCqes]     = 1'b1;
    end
  endtask

  task automatic cancel_timer(input nr_tmr_kind_e kind);
    tmr_push        = 1'b1;
    tmr_data.slot   = lp.slot;
    tmr_data.kind   = kind;
    tmr_data.cancel = 1'b1;
    tmr_data.code   = '0;
  endtask

  task automatic arm_ack();
    if (s.timeout != '0) begin
      tmr_push        = 1'b1;
      tmr_data.slot   = lp.slot;
      tmr_data.kind   = TMR_ACK;
      tmr_data.cancel = 1'b0;
      tmr_data.code   = s.timeout;
      ns.ack_armed    = 1'b1;
    end
  endtask

  // QP error: no more retries or responses until the flush
  task automatic halt_qp();
    uevent_push        = 1'b1;
    uevent_data.kind   = UEV_QP_ERROR;
    uevent_data.slot   = lp.slot;
    uevent_data.qpn    = s.qpn;
    uevent_data.cqn    = s.scq;
    ns.halted          = 1'b1;
    ns.restart_pending = 1'b0;
    ns.ack_armed       = 1'b0;
    if (s.ack_armed) begin
      cancel_timer(TMR_ACK);
    end
  endtask

  // RNR rewind: the NAKed message and every later one are released, and
  // nr_req fetches them again from the saved SQ index and PSN.
  task automatic rnr_rewind();
    restart_push           = 1'b1;
    restart_data.slot      = lp.slot;
    restart_data.kind      = RESTART_REWIND;
    restart_data.rec       = nr_rec_t'(s.head);
    restart_data.wqe_index = m.wqe_index;
    restart_data.psn       = m.first;
    ns.rnr_wait            = 1'b1;
    ns.rnr_woken           = 1'b0;
    ns.dropping            = 1'b1;
    ns.rnr_index           = m.wqe_index;
    ns.restart_psn         = m.first;
    ns.restart_pending     = 1'b0;
    ns.window_wait         = 1'b0;
    ns.una                 = m.first;
    ns.sent_psn            = m.first - 1'b1;
    ns.next_psn            = m.first;
    loop_push              = 1'b1;
    loop_data              = lp;
    loop_data.mode         = LOOP_RNR_DROP;
  endtask

  // End of an acknowledge loop: partial acknowledge, then the end action
  task automatic loop_end();
    end_e            action;
    nr_psn_t         action_psn;
    logic            progress;
    logic      [2:0] retry_left;
    logic      [2:0] rnr_left;
    exc_kind_e       exc;
    exc_kind_e       counted;
    action     = lp.action;
    action_psn = lp.action_psn;
    progress   = lp.progress;
    counted    = lp.counted;

    // Inside a partly acknowledged record
    if (s.list_valid && !head_is_read && psn_ge(
            lp.ack_psn, m.first
        ) && psn_ge(
            lp.ack_psn, s.una
        )) begin
      ns.una   = lp.ack_psn + 1'b1;
      progress = 1'b1;
    end

    // A restart ends once everything sent up to it is acknowledged
    if (s.restart_pending && psn_ge(ns.una, s.recovery_psn)) begin
      ns.restart_pending = 1'b0;
    end

    // An acknowledge past a Read still missing responses means they were lost.
    // A Read with all its responses in may still be waiting on its writes.
    // While a restart is pending, only an acknowledge at or past its recovery
    // PSN is known to follow the resend of the Read.
    if (s.list_valid && head_is_read && s.rd_valid && s.rd_rec == s.head && head_covered &&
        action == END_NONE && (!ns.restart_pending || ack_past_recovery) && !s.rnr_wait) begin
      action                = END_RESTART;
      action_psn            = rd_expected;
      counted               = EXC_RETRY;
      count_up[CntImplicit] = 1'b1;
    end

    // A NAK past the oldest Read or Atomic still missing responses restarts
    // at its first missing response, because the NAK acknowledges only
    // request PSNs and the pops stop at that record.
    if (action == END_RESTART && s.list_valid && head_is_read && s.rd_valid &&
        s.rd_rec == s.head && psn_ge(
            action_psn, rd_expected
        )) begin
      action_psn = rd_expected;
    end

    // Progress refills the counters before this event's own retry is taken
    retry_left    = (progress || lp.refill) ? s.retry_limit : s.retry_left;
    rnr_left      = (progress || lp.refill) ? s.rnr_limit : s.rnr_left;
    ns.retry_left = retry_left;
    ns.rnr_left   = rnr_left;
    exc           = EXC_NONE;
    if (counted == EXC_RETRY) begin
      if (retry_left == '0) begin
        exc = EXC_RETRY;
      end else begin
        ns.retry_left = retry_left - 1'b1;
        count_up[CntRetries] = 1'b1;
      end
    end else if (counted == EXC_RNR) begin
      if (rnr_left == '0) begin
        exc = EXC_RNR;
      end else begin
        ns.rnr_left = rnr_left - 1'b1;
      end
    end
    if (exc != EXC_NONE) begin
      action = END_EXHAUST;
    end

    case (action)
      // A NAK that is also progress arms the timer again with its whole
      // timeout. Otherwise the restart leaves the timer as it is: one that
      // fired stays idle until a packet of the resend is reported sent, so a
      // resend that waits longer than the timeout takes no second retry.
      END_RESTART: begin
        if (progress && counted == EXC_RETRY && ns.list_valid && !s.rnr_wait &&
            psn_ge(s.sent_psn, ns.una)) begin
          arm_ack();
        end
        if (s.list_valid) begin
          restart_push           = 1'b1;
          restart_data.slot      = lp.slot;
          restart_data.kind      = RESTART_GO_BACK;
          restart_data.rec       = nr_rec_t'(s.head);
          restart_data.wqe_index = '0;
          restart_data.psn       = action_psn;
          wake_push              = 1'b1;
          wake_data.slot         = lp.slot;
          wake_data.reason       = WAKE_RESTART;
          ns.restart_pending     = 1'b1;
          ns.restart_psn         = action_psn;
          ns.recovery_psn        = s.next_psn;
          ns.window_wait         = 1'b0;
          count_up[CntRestarts]  = 1'b1;
          if (s.rd_valid && s.rd_rec == s.head) begin
            ns.rd_epsn  = action_psn;
            ns.rd_fresh = 1'b0;
          end else if (s.rd_valid) begin
            ns.rd_fresh = 1'b1;
          end
        end
      end
      END_RNR: begin
        tmr_push        = 1'b1;
        tmr_data.slot   = lp.slot;
        tmr_data.kind   = TMR_RNR;
        tmr_data.cancel = 1'b0;
        tmr_data.code   = lp.status[4:0];
        if (s.list_valid) begin
          rnr_rewind();
        end
      end
      END_FATAL: begin
        // With placements in flight, or a Read or Atomic ahead of the NAKed
        // WR still owed responses, the records stay until the flush. The
        // NAK's PSN is kept in the restart PSN, which a halted QP does not
        // use, so the flush completes the records before it and gives the
        // kept status to the NAKed WR.
        if (s.list_valid && s.place_pending == '0 && psn_ge(m.last, lp.action_psn)) begin
          pop_head(lp.status);
        end else if (s.list_valid) begin
          ns.flush_status = lp.status;
          ns.fatal_held   = 1'b1;
          ns.restart_psn  = lp.action_psn;
        end
        halt_qp();
      end
      END_EXHAUST: begin
        uevent_push        = 1'b1;
        uevent_data.kind   = UEV_RETRY_EXC;
        uevent_data.slot   = lp.slot;
        uevent_data.qpn    = s.qpn;
        uevent_data.cqn    = s.scq;
        ns.exc_wait        = 1'b1;
        ns.flush_status    = (exc == EXC_RNR) ? WC_RNR_RETRY_EXC_ERR : WC_RETRY_EXC_ERR;
        ns.restart_pending = 1'b0;
        if (exc == EXC_RNR && s.list_valid) begin
          // The drop pass cancels the ACK timer
          rnr_rewind();
        end else begin
          ns.ack_armed = 1'b0;
          if (s.ack_armed) begin
            cancel_timer(TMR_ACK);
          end
        end
      end
      default: begin
        // Progress, or a response of the oldest Read, moves the ACK timer on
        // while a sent PSN is still unacknowledged. Packets not yet sent do
        // not count, so a paced message leaves the timer cancelled between
        // its packets.
        if (progress || lp.refill) begin
          if (ns.list_valid && !s.rnr_wait && psn_ge(s.sent_psn, ns.una)) begin
            arm_ack();
          end else if (s.ack_armed) begin
            cancel_timer(TMR_ACK);
            ns.ack_armed = 1'b0;
          end
        end
        if (progress) begin
          if (s.window_wait) begin
            ns.window_wait   = 1'b0;
            wake_push        = 1'b1;
            wake_data.slot   = lp.slot;
            wake_data.reason = WAKE_WINDOW;
          end
        end
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Pass
  // ---------------------------------------------------------------------------

  always_comb begin
    ns            = s;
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
    loop_push     = 1'b0;
    loop_data     = '0;
    loop_continue = 1'b0;
    loop_next     = '0;
    defer_push    = 1'b0;
    release_push  = 1'b0;
    release_rec   = '0;
    release_count = '0;
    count_up      = '0;

    if (valid) begin
      case (lp.mode)
        LOOP_FLUSH_ACK: begin
          cancel_timer(TMR_ACK);
          ns.ack_armed = 1'b0;
          loop_continue    = 1'b1;
          loop_next    = lp;
          loop_next.mode = LOOP_FLUSH_RNR;
        end
        LOOP_FLUSH_RNR: begin
          cancel_timer(TMR_RNR);
          ns.rnr_wait        = 1'b0;
          ns.restart_pending = 1'b0;
          ns.exc_wait        = 1'b0;
          ns.halted          = 1'b0;
          ns.window_wait     = 1'b0;
          loop_continue      = 1'b1;
          loop_next          = lp;
          loop_next.mode     = LOOP_FLUSH;
        end
        LOOP_FLUSH, LOOP_RNR_DROP: begin
          // Records released by an RNR rewind complete through the flush
          // records that nr_req fetches again, so they are dropped here.
          if (lp.mode == LOOP_RNR_DROP && s.ack_armed) begin
            cancel_timer(TMR_ACK);
            ns.ack_armed = 1'b0;
          end
          if (s.list_valid && s.place_pending == '0 && (lp.mode == LOOP_FLUSH || !s.flushing)) begin
            if (s.dropping) begin
              release_head(1'b0);
            end else if (head_failed) begin
              pop_head(s.err_status);
              cq_data.cqe.byte_len = '0;
              ns.err_pending       = 1'b0;
            end else if (s.fatal_held && !psn_ge(m.last, s.restart_psn)) begin
              // Acknowledged by the fatal NAK of a later WR, unless it is a
              // Read or Atomic that never had all its answers
              pop_head((!head_is_read || head_resp_done) ? WC_SUCCESS : WC_WR_FLUSH_ERR);
            end else begin
              pop_head((s.flush_status != WC_SUCCESS) ? s.flush_status : WC_WR_FLUSH_ERR);
              ns.flush_status = WC_SUCCESS;
            end
            if (s.head != s.tail) begin
              loop_continue = 1'b1;
              loop_next = lp;
            end
          end
          if (!ns.list_valid) begin
            ns.rd_valid    = 1'b0;
            ns.rd_out      = '0;
            ns.credit_wait = 1'b0;
            ns.fence_wait  = 1'b0;
            ns.dropping    = 1'b0;
            ns.fatal_held  = 1'b0;
          end

          // Flush of the held records done
          if (lp.mode == LOOP_FLUSH && !ns.list_valid && s.place_pending == '0) begin
            uevent_push      = 1'b1;
            uevent_data.kind = UEV_FLUSH_DONE;
            uevent_data.slot = lp.slot;
            uevent_data.qpn  = s.qpn;
            uevent_data.cqn  = s.scq;
          end
        end
        default: begin
          if (head_failed && !s.flushing && !s.halted) begin
            pop_head(s.err_status);
            cq_data.cqe.byte_len = '0;
            ns.una               = m.last + 1'b1;
            ns.err_pending       = 1'b0;
            halt_qp();
          end else if (head_poppable && !s.flushing && head_is_read &&
                       (head_error || head_write_error)) begin
            // A Read or atomic whose response could not be placed completes
            // with LOC_PROT_ERR, or LOC_QP_OP_ERR when a placement write
            // failed, and moves the QP to Error, so later WRs flush.
            pop_head(WC_SUCCESS);
            ns.una = m.last + 1'b1;
            halt_qp();
          end else if (head_poppable && !s.flushing) begin
            pop_head(WC_SUCCESS);
            ns.una             = m.last + 1'b1;
            loop_continue      = 1'b1;
            loop_next          = lp;
            loop_next.progress = 1'b1;
          end else begin
            loop_end();
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  pop_from_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_push || defer_push |-> valid && s.list_valid)
  else $error("nr_rtx_loop record retired from an empty list");

  restart_with_records :
  assert property (@(posedge clk) disable iff (!rst_n) restart_push |-> s.list_valid)
  else $error("nr_rtx_loop restart with no record outstanding");

  restart_inside_record :
  assert property (@(posedge clk) disable iff (!rst_n) valid && restart_push |-> psn_ge(
      restart_data.psn, m.first
  ) && psn_ge(
      m.last, restart_data.psn
  ))
  else $error("nr_rtx_loop restart PSN outside its record");

  una_only_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && !(restart_push && restart_data.kind == RESTART_REWIND) |-> psn_ge(
      ns.una, s.una
  ))
  else $error("nr_rtx_loop oldest unacknowledged PSN moved back");

  // A Read or Atomic owed responses keeps the oldest unacknowledged PSN at or
  // before its request, so this also covers the records waiting for answers.
  logic sent_unacknowledged;
  assign sent_unacknowledged = ns.list_valid && psn_ge(ns.sent_psn, ns.una);

  // A timeout restart leaves the timer idle until its resend is reported
  ack_timer_while_unacknowledged :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && lp.mode == LOOP_ACK && !loop_continue && !loop_push && sent_unacknowledged &&
      !ns.rnr_wait && !ns.exc_wait && !ns.halted && !ns.flushing && !ns.dropping &&
      !ns.restart_pending && s.timeout != '0 |-> ns.ack_armed)
  else $error("nr_rtx_loop ACK timer idle with a sent PSN unacknowledged");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
