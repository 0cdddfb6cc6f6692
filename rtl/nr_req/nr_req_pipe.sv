// =============================================================================
// nr_req_pipe.sv
// Requester slice pipeline, per-slot flags and holds
// =============================================================================

module nr_req_pipe
  import nr_pkg::*;
  import nr_req_pkg::*;
  import nr_sq_state_pkg::*;
#(
    parameter nr_cfg_t     Cfg         = NR_CFG_DEFAULT,
    parameter type         grant_t     = nr_grant_t,
    parameter type         grant_ret_t = nr_grant_ret_t,
    parameter type         rec_hdr_t   = nr_rec_hdr_t,
    parameter type         restart_t   = nr_restart_t,
    parameter type         slice_rsp_t = nr_slice_rsp_t,
    parameter type         batch_t     = logic,
    parameter type         wqe_t       = logic,
    parameter type         pend_t      = logic,
    parameter type         sge_job_t   = logic,
    parameter type         op_t        = logic,
    parameter int unsigned EpochW      = 4,
    parameter int unsigned FifoDepth   = 4,
    parameter int unsigned BatchDepth  = 256,
    parameter int unsigned PendDepth   = 16
) (
    input logic clk,
    input logic rst_n,

    // Slice ops, grants and restarts, queued
    input  logic       op_valid,
    output logic       op_pop,
    input  op_t        op_head,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,
    input  logic       grant_in_valid,
    output logic       grant_pop,
    input  grant_t     grant_head,
    input  logic       grant_accept,
    input  nr_slot_t   grant_slot,
    input  logic       restart_in_valid,
    output logic       restart_pop,
    input  restart_t   restart_head,

    // Parsed WQEs and translation errors
    input  logic         wqe_valid,
    output logic         wqe_pop,
    input  wqe_t         wqe,
    input  logic         error_in_valid,
    output logic         error_pop,
    input  nr_req_fail_t error_head,

    // Refused record request
    input  logic           refuse_valid,
    output logic           refuse_take,
    input  nr_slot_t       refuse_slot,
    input  nr_idx_t        refuse_index,
    input  nr_psn_t        refuse_psn,
    input  nr_rec_status_e refuse_status,

    // Restart engine
    input  logic                  restart_busy,
    input  logic                  restart_finish,
    output logic                  restart_finish_ready,
    input  nr_slot_t              restart_finish_slot,
    output logic                  start_valid,
    output nr_slot_t              start_slot,
    output nr_rec_t               start_rec,
    output nr_psn_t               start_psn,
    output logic     [       2:0] start_pmtu,
    output logic     [  PD_W-1:0] start_pd,
    output logic     [EpochW-1:0] start_epoch,

    // Epoch changes for the lanes
    output logic                  epoch_wr_valid,
    output nr_slot_t              epoch_wr_slot,
    output logic     [EpochW-1:0] epoch_wr_value,

    // Pushes, with the room they need
    output logic                                  batch_p1_push,
    output batch_t                                batch_p1,
    input  logic       [$clog2(BatchDepth+1)-1:0] batch_p1_count,
    output logic                                  hdr_push,
    output rec_hdr_t                              hdr,
    input  logic       [ $clog2(FifoDepth+1)-1:0] hdr_count,
    output logic                                  job_push,
    output sge_job_t                              job,
    input  logic       [ $clog2(FifoDepth+1)-1:0] job_count,
    output logic                                  pend_push,
    output pend_t                                 pend,
    input  logic                                  pend_pop,
    output logic                                  ret_p1_push,
    output grant_ret_t                            ret_p1,
    input  logic       [ $clog2(FifoDepth+1)-1:0] ret_p1_count,
    output logic                                  park_drop,

    // Flag changes from the record responses and the request lane
    input logic     clear_granted_h,
    input logic     taken_h,
    input logic     refuse_first_h,
    input nr_slot_t slot_h,
    input logic     msg_inc,
    input nr_slot_t msg_inc_slot,
    input logic     msg_dec,
    input nr_slot_t msg_dec_slot,

    // Run of the slot at the head of the record responses
    input  nr_slot_t rsp_slot,
    output logic     rsp_run,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = 8;
  localparam int unsigned ReqCountW = $clog2(ReqPerSlot + 1);
  localparam int unsigned MsgLimit = 240;
  localparam int unsigned GrantBatches = 32;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [2:0]        state;
    logic [EpochW-1:0] epoch;
    logic [3:0]        gseq;
    logic              parked;
    nr_addr_t          sq_base;
    logic [3:0]        log_stride;
    logic [3:0]        log_depth;
    nr_idx_t           fetch_index;
    nr_idx_t           read_index;
    nr_psn_t           next_psn;
    logic [2:0]        pmtu;
    logic [PD_W-1:0]   pd;
    logic [15:0]       scq;
    logic [7:0]        flags;
    nr_qpn_t           qpn;
    nr_idx_t           gpi;
    logic [31:0]       quantum;
    logic [31:0]       quantum_left;
    logic              paced;
    logic              msg_open;
    nr_psn_t           msg_first;
    nr_psn_t           msg_end;
  } slice_t;

  function automatic logic [SlotIdxW-1:0] slot_index(nr_slot_t slot);
    return SlotIdxW'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-slot flags
  // ---------------------------------------------------------------------------

  logic           [           NumSlots-1:0][ReqCountW-1:0] req_count;
  logic           [           NumSlots-1:0][   CountW-1:0] msg_count;

  logic                                                    clear_granted_p1;
  logic                                                    set_active_p1;
  logic                                                    issue_p1;
  logic                                                    issue_ordered_p1;
  logic                                                    refuse_done_p1;
  logic                                                    set_restarting_p1;
  logic                                                    clear_restarting_p1;
  logic                                                    set_rnr_wait_p1;
  logic                                                    clear_rnr_wait_p1;
  logic           [           NumSlots-1:0]                req_idle;
  logic           [           NumSlots-1:0]                req_ordered;
  logic           [           NumSlots-1:0]                req_refused;
  logic           [           NumSlots-1:0]                req_run;
  logic           [           NumSlots-1:0]                restarting;
  logic                                                    live_at_p1;
  logic                                                    restarting_at_p1;
  logic                                                    rnr_wait_at_p1;
  logic           [             CountW-1:0]                msg_count_at_p1;

  // ---------------------------------------------------------------------------
  // Slice pipeline: select and read
  // ---------------------------------------------------------------------------

  logic                                                    p1_valid_q;
  nr_req_event_e                                           p1_event_q;
  nr_slot_t                                                p1_slot_q;
  op_t                                                     p1_op_q;
  grant_t                                                  p1_grant_q;
  restart_t                                                p1_restart_q;
  nr_req_fail_t                                            p1_error_q;
  wqe_t                                                    p1_wqe_q;
  nr_idx_t                                                 p1_refuse_index_q;
  nr_psn_t                                                 p1_refuse_psn_q;
  nr_rec_status_e                                          p1_status_q;
  logic                                                    p1_run_q;

  logic                                                    prefer_wqe_q;

  logic           [$clog2(PendDepth+1)-1:0]                pend_used_q;

  logic                                                    room_ret;
  logic                                                    room_batch;
  logic                                                    room_chain;
  logic                                                    room_alloc;
  logic                                                    op_stops;
  logic                                                    sel_op;
  logic                                                    sel_refuse;
  logic                                                    sel_restart;
  logic                                                    sel_error;
  logic                                                    sel_resume;
  logic                                                    sel_wqe;
  logic                                                    sel_grant;
  logic                                                    p0_valid;
  nr_req_event_e                                           p0_event;
  nr_slot_t                                                p0_slot;
  logic                                                    restart_block;

  // A record request in the second stage is counted only at the end of the
  // cycle
  function automatic logic p1_requests(nr_slot_t slot);
    return p1_valid_q && (p1_event_q == EV_WQE || p1_event_q == EV_ERROR) && p1_slot_q == slot;
  endfunction

  function automatic logic busy(nr_slot_t slot);
    return !req_idle[slot_index(slot)] || p1_requests(slot);
  endfunction

  // Room is checked against the push still in the second stage
  assign room_ret = 32'(ret_p1_count) + 2 <= FifoDepth;
  // Grants and resumes leave most of the batch queue to the chains of WQE
  // events. A WQE is taken only with room for its chain, and the data that
  // the fetch has in flight cannot start more chains than that room, so WQE
  // data always drains even while the fetch waits for its reads to be taken.
  assign room_batch = 32'(batch_p1_count) + 2 <= GrantBatches;
  assign room_chain = 32'(batch_p1_count) + 2 <= BatchDepth;
  assign room_alloc = (32'(hdr_count) + 2 <= FifoDepth) && (32'(job_count) + 2 <= FifoDepth) &&
      (32'(pend_used_q) + 2 < PendDepth);

  // State changes that end a grant wait for the slot's record request to
  // be answered, so no refusal can roll the slice back afterwards
  assign op_stops = sets_state(op_head.op, op_head.set_state);
  assign restart_block = p1_valid_q && (p1_event_q == EV_RESTART);

  assign sel_op = op_valid && room_ret && !(op_stops && busy(op_head.slot));
  assign sel_refuse = !sel_op && refuse_valid && room_ret;
  // A slot's finished walk resumes its parked grant before the slot's next
  // restart is taken. Taken the other way round, the resume would clear the
  // new restart's flag and start the grant while that walk still runs.
  // Walks of other slots run side by side.
  assign sel_restart = !sel_op && !sel_refuse && restart_in_valid && room_ret && !restart_busy &&
      !restart_block && !restarting[slot_index(
      restart_head.slot
  )] && !busy(
      restart_head.slot
  );
  assign sel_error = !sel_op && !sel_refuse && !sel_restart && error_in_valid && room_ret &&
      room_alloc && !busy(
      error_head.slot
  );
  assign sel_resume = !sel_op && !sel_refuse && !sel_restart && !sel_error && restart_finish &&
      room_ret && room_batch;
  assign restart_finish_ready = sel_resume;

  // A WQE may join the record requests of its slot in flight up to the
  // limit. It waits for them to drain when it could end the grant (a refetch,
  // a read error or the message limit), or when one of them is a Read or
  // Atomic, whose credit refusal must not pass a later request. It also
  // waits while a state change, restart or error of the slot is queued, so
  // that the count drains for them.
  logic                 wqe_room;
  logic [ReqCountW-1:0] wqe_count;
  logic                 wqe_ordered;
  logic                 wqe_waiter;

  always_comb begin
    nr_slot_t slot;
    slot = wqe.batch.slot;
    wqe_count = req_count[slot_index(slot)] + ReqCountW'(p1_requests(slot));
    wqe_ordered = req_ordered[slot_index(slot)] ||
        (p1_requests(slot) && p1_event_q == EV_WQE &&
         is_ordered(p1_wqe_q.ctrl.opcode, p1_wqe_q.ctrl.flags));
    wqe_waiter = (op_valid && op_stops && op_head.slot == slot) ||
        (restart_in_valid && restart_head.slot == slot) ||
        (error_in_valid && error_head.slot == slot);
    if (req_refused[slot_index(slot)]) begin
      wqe_room = 1'b0;
    end else if (wqe_count == '0) begin
      wqe_room = 1'b1;
    end else begin
      wqe_room = !wqe_ordered && !wqe_waiter && 32'(wqe_count) < ReqPerSlot && !wqe.refetch &&
          !wqe.rd_error && 32'(msg_count[slot_index(slot)]) + 32'(wqe_count) < MsgLimit;
    end
  end

  always_comb begin
    logic others;
    logic wqe_ok;
    logic grant_ok;
    others = sel_op || sel_refuse || sel_restart || sel_error || sel_resume;
    wqe_ok = wqe_valid && room_alloc && room_ret && room_chain && wqe_room;
    grant_ok = grant_in_valid && room_ret && room_batch && !busy(grant_head.slot);
    sel_wqe = !others && wqe_ok && (prefer_wqe_q || !grant_ok);
    sel_grant = !others && grant_ok && !sel_wqe;
  end

  assign op_pop      = sel_op;
  assign restart_pop = sel_restart;
  assign error_pop   = sel_error;
  assign wqe_pop     = sel_wqe;
  assign grant_pop   = sel_grant;

  always_comb begin
    p0_valid = 1'b1;
    p0_event = EV_GRANT;
    p0_slot  = grant_head.slot;
    unique case (1'b1)
      sel_op: begin
        p0_event = EV_OP;
        p0_slot  = op_head.slot;
      end
      sel_refuse: begin
        p0_event = EV_REFUSE;
        p0_slot  = refuse_slot;
      end
      sel_restart: begin
        p0_event = EV_RESTART;
        p0_slot  = restart_head.slot;
      end
      sel_error: begin
        p0_event = EV_ERROR;
        p0_slot  = error_head.slot;
      end
      sel_resume: begin
        p0_event = EV_RESUME;
        p0_slot  = restart_finish_slot;
      end
      sel_wqe: begin
        p0_event = EV_WQE;
        p0_slot  = wqe.batch.slot;
      end
      sel_grant: begin
        p0_event = EV_GRANT;
        p0_slot  = grant_head.slot;
      end
      default: p0_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q   <= 1'b0;
      p1_event_q   <= EV_GRANT;
      p1_slot_q    <= '0;
      prefer_wqe_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid;
      if (p0_valid) begin
        p1_event_q <= p0_event;
        p1_slot_q  <= p0_slot;
      end
      if (sel_wqe || sel_grant) begin
        prefer_wqe_q <= sel_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_op) p1_op_q <= op_head;
    if (sel_grant) p1_grant_q <= grant_head;
    if (sel_wqe) p1_wqe_q <= wqe;
    if (sel_refuse) begin
      p1_refuse_index_q <= refuse_index;
      p1_refuse_psn_q <= refuse_psn;
      p1_status_q <= refuse_status;
    end
    if (sel_restart) p1_restart_q <= restart_head;
    if (sel_error) p1_error_q <= error_head;
    if (p0_valid) p1_run_q <= req_run[slot_index(p0_slot)];
  end

  // ---------------------------------------------------------------------------
  // Slice RAM
  // ---------------------------------------------------------------------------

  slice_t row_in;
  slice_t row_out;
  logic   row_we;

  nr_sq_slice #(
      .row_t   (slice_t),
      .NumSlots(NumSlots)
  ) u_slices (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_valid (p0_valid),
      .read_slot  (p0_slot),
      .slot       (p1_slot_q),
      .row        (row_in),
      .write_valid(row_we),
      .write_row  (row_out)
  );

  // ---------------------------------------------------------------------------
  // Slice pipeline: second stage
  // ---------------------------------------------------------------------------

  logic restart_start;
  logic epoch_we;

  nr_req_decide #(
      .row_t      (slice_t),
      .grant_t    (grant_t),
      .grant_ret_t(grant_ret_t),
      .rec_hdr_t  (rec_hdr_t),
      .restart_t  (restart_t),
      .slice_rsp_t(slice_rsp_t),
      .batch_t    (batch_t),
      .wqe_t      (wqe_t),
      .pend_t     (pend_t),
      .sge_job_t  (sge_job_t),
      .op_t       (op_t),
      .CountW     (CountW),
      .MsgLimit   (MsgLimit)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid           (p1_valid_q),
      .event_kind      (p1_event_q),
      .slot            (p1_slot_q),
      .op              (p1_op_q),
      .grant           (p1_grant_q),
      .wqe             (p1_wqe_q),
      .restart         (p1_restart_q),
      .error           (p1_error_q),
      .refuse_index    (p1_refuse_index_q),
      .refuse_psn      (p1_refuse_psn_q),
      .refuse_status   (p1_status_q),
      .row_in          (row_in),
      .grant_live      (live_at_p1),
      .restarting      (restarting_at_p1),
      .rnr_wait        (rnr_wait_at_p1),
      .msg_count       (msg_count_at_p1),
      .row_out         (row_out),
      .row_we          (row_we),
      .ret_push        (ret_p1_push),
      .ret             (ret_p1),
      .batch_push      (batch_p1_push),
      .batch           (batch_p1),
      .hdr_push        (hdr_push),
      .hdr             (hdr),
      .job_push        (job_push),
      .job             (job),
      .pend_push       (pend_push),
      .pend            (pend),
      .park_drop       (park_drop),
      .restart_start   (restart_start),
      .slice_rsp_valid (slice_rsp_valid),
      .slice_rsp       (slice_rsp),
      .clear_granted   (clear_granted_p1),
      .set_active      (set_active_p1),
      .run             (p1_run_q),
      .issue           (issue_p1),
      .issue_ordered   (issue_ordered_p1),
      .refuse_done     (refuse_done_p1),
      .set_restarting  (set_restarting_p1),
      .clear_restarting(clear_restarting_p1),
      .set_rnr_wait    (set_rnr_wait_p1),
      .clear_rnr_wait  (clear_rnr_wait_p1)
  );

  assign epoch_we = row_we && (row_out.epoch != row_in.epoch);


  // ---------------------------------------------------------------------------
  // Per-slot flags and holds
  // ---------------------------------------------------------------------------

  nr_req_flags #(
      .NumSlots (NumSlots),
      .CountW   (CountW),
      .ReqCountW(ReqCountW)
  ) u_flags (
      .clk                (clk),
      .rst_n              (rst_n),
      .grant_accept       (grant_accept),
      .grant_slot         (grant_slot),
      .p1_valid           (p1_valid_q),
      .p1_slot            (p1_slot_q),
      .return_p1          (ret_p1_push && p1_valid_q && !ret_p1.park_only),
      .clear_granted_p1   (clear_granted_p1),
      .set_active_p1      (set_active_p1),
      .issue_p1           (issue_p1),
      .issue_ordered_p1   (issue_ordered_p1),
      .refuse_done_p1     (refuse_done_p1),
      .set_restarting_p1  (set_restarting_p1),
      .clear_restarting_p1(clear_restarting_p1),
      .set_rnr_wait_p1    (set_rnr_wait_p1),
      .clear_rnr_wait_p1  (clear_rnr_wait_p1),
      .clear_granted_h    (clear_granted_h),
      .taken_h            (taken_h),
      .refuse_first_h     (refuse_first_h),
      .slot_h             (slot_h),
      .msg_inc            (msg_inc),
      .msg_inc_slot       (msg_inc_slot),
      .msg_dec            (msg_dec),
      .msg_dec_slot       (msg_dec_slot),
      .req_idle           (req_idle),
      .req_count          (req_count),
      .req_ordered        (req_ordered),
      .req_refused        (req_refused),
      .req_run            (req_run),
      .msg_count          (msg_count),
      .live_at_p1         (live_at_p1),
      .restarting_at_p1   (restarting_at_p1),
      .restarting         (restarting),
      .rnr_wait_at_p1     (rnr_wait_at_p1),
      .msg_count_at_p1    (msg_count_at_p1),
      .hold               (hold)
  );

  // Outstanding record requests, counted from selection to response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_used_q <= '0;
    end else begin
      pend_used_q <= pend_used_q + $bits(pend_used_q)'(sel_wqe || sel_error) -
          $bits(pend_used_q)'(pend_pop) - $bits(pend_used_q)
          '(p1_valid_q && (p1_event_q == EV_WQE || p1_event_q == EV_ERROR) && !pend_push);
    end
  end


  // ---------------------------------------------------------------------------
  // Outputs to the lanes
  // ---------------------------------------------------------------------------

  assign refuse_take    = sel_refuse;
  assign rsp_run        = req_run[slot_index(rsp_slot)];
  assign epoch_wr_valid = epoch_we;
  assign epoch_wr_slot  = p1_slot_q;
  assign epoch_wr_value = row_out.epoch;
  assign start_valid    = restart_start && p1_valid_q;
  assign start_slot     = p1_slot_q;
  assign start_rec      = p1_restart_q.rec;
  assign start_psn      = p1_restart_q.psn;
  assign start_pmtu     = row_in.pmtu;
  assign start_pd       = row_in.pd;
  assign start_epoch    = row_out.epoch;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  // A request that passed its slot's first refusal belongs to the old run
  request_before_rollback_is_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && hdr_push && req_refused[slot_index(
      p1_slot_q
  )] |-> p1_run_q != req_run[slot_index(
      p1_slot_q
  )])
  else $error("nr_req_pipe record request for slot %0d between refusal and rollback", p1_slot_q);

  // nr_rtx takes an error record out of PSN order, so it must never pass a
  // request of its slot that could still be refused
  error_record_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid_q && hdr_push && hdr.status != WC_SUCCESS && hdr.status != WC_WR_FLUSH_ERR |->
      req_idle[slot_index(
      p1_slot_q
  )])
  else $error("nr_req_pipe error record for slot %0d with record requests outstanding", p1_slot_q);

  pend_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pend_used_q) <= PendDepth)
  else $error("nr_req_pipe more record requests than pending entries");

  one_event_selected :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {sel_op, sel_refuse, sel_restart, sel_error, sel_resume, sel_wqe, sel_grant}
  ))
  else $error("nr_req_pipe two events selected in one cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
