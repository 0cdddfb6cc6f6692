// =============================================================================
// nr_req_pipe.sv
// Requester slice pipeline, per-slot flags and holds
// =============================================================================

module nr_req_pipe
  import nr_pkg::*;
  import nr_req_pkg::*;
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
    input  logic                    wqe_valid,
    output logic                    wqe_pop,
    input  wqe_t                    wqe,
    input  logic                    error_in_valid,
    output logic                    error_pop,
    input  logic [SLOT_W+PSN_W-1:0] error_head,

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
    output logic                                 batch_p1_push,
    output batch_t                               batch_p1,
    input  logic       [$clog2(FifoDepth+1)-1:0] batch_p1_count,
    output logic                                 hdr_push,
    output rec_hdr_t                             hdr,
    input  logic       [$clog2(FifoDepth+1)-1:0] hdr_count,
    output logic                                 job_push,
    output sge_job_t                             job,
    input  logic       [$clog2(FifoDepth+1)-1:0] job_count,
    output logic                                 pend_push,
    output pend_t                                pend,
    input  logic                                 pend_pop,
    output logic                                 ret_p1_push,
    output grant_ret_t                           ret_p1,
    input  logic       [$clog2(FifoDepth+1)-1:0] ret_p1_count,
    output logic                                 park_drop,

    // Flag changes from the record responses and the request lane
    input logic     clear_granted_h,
    input logic     clear_busy_h,
    input nr_slot_t slot_h,
    input logic     msg_inc,
    input nr_slot_t msg_inc_slot,
    input logic     msg_dec,
    input nr_slot_t msg_dec_slot,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = 4;
  localparam int unsigned MsgLimit = 14;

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
    nr_psn_t           next_psn;
    logic [2:0]        pmtu;
    logic [PD_W-1:0]   pd;
    logic [15:0]       scq;
    logic [7:0]        flags;
    nr_qpn_t           qpn;
    nr_idx_t           gpi;
    logic [31:0]       quantum;
    logic [31:0]       quantum_left;
  } slice_t;

  typedef enum logic [2:0] {
    EV_OP,
    EV_REFUSE,
    EV_RESTART,
    EV_ERROR,
    EV_RESUME,
    EV_WQE,
    EV_GRANT
  } event_e;

  function automatic logic [SlotIdxW-1:0] slot_index(nr_slot_t slot);
    return SlotIdxW'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-slot flags
  // ---------------------------------------------------------------------------

  logic                                     clear_granted_p1;
  logic                                     set_active_p1;
  logic                                     set_busy_p1;
  logic                                     clear_busy_p1;
  logic                                     set_restarting_p1;
  logic                                     clear_restarting_p1;
  logic                                     set_rnr_wait_p1;
  logic                                     clear_rnr_wait_p1;
  logic           [           NumSlots-1:0] alloc_busy;
  logic                                     live_at_p1;
  logic                                     restarting_at_p1;
  logic                                     rnr_wait_at_p1;
  logic           [             CountW-1:0] msg_count_at_p1;

  // ---------------------------------------------------------------------------
  // Slice pipeline: select and read
  // ---------------------------------------------------------------------------

  logic                                     p1_valid_q;
  event_e                                   p1_event_q;
  nr_slot_t                                 p1_slot_q;
  // The slot of these event registers is carried in p1_slot_q
  // verilator lint_off UNUSEDSIGNAL
  op_t                                      p1_op_q;
  grant_t                                   p1_grant_q;
  restart_t                                 p1_restart_q;
  // verilator lint_on UNUSEDSIGNAL
  wqe_t                                     p1_wqe_q;
  nr_idx_t                                  p1_refuse_index_q;
  nr_psn_t                                  p1_refuse_psn_q;
  nr_rec_status_e                           p1_status_q;
  nr_psn_t                                  p1_error_psn_q;

  logic                                     resume_valid_q;
  nr_slot_t                                 resume_slot_q;
  logic                                     prefer_wqe_q;

  logic           [$clog2(PendDepth+1)-1:0] pend_used_q;

  logic                                     room_ret;
  logic                                     room_batch;
  logic                                     room_alloc;
  logic                                     op_stops;
  logic                                     sel_op;
  logic                                     sel_refuse;
  logic                                     sel_restart;
  logic                                     sel_error;
  logic                                     sel_resume;
  logic                                     sel_wqe;
  logic                                     sel_grant;
  logic                                     p0_valid;
  event_e                                   p0_event;
  nr_slot_t                                 p0_slot;
  logic                                     restart_block;

  // A record request in the second stage sets its slot's busy flag only at
  // the end of the cycle
  function automatic logic busy(nr_slot_t slot);
    return alloc_busy[slot_index(slot)] ||
        (p1_valid_q && (p1_event_q == EV_WQE || p1_event_q == EV_ERROR) && p1_slot_q == slot);
  endfunction

  // Room is checked against the push still in the second stage
  assign room_ret = 32'(ret_p1_count) + 2 <= FifoDepth;
  assign room_batch = 32'(batch_p1_count) + 2 <= FifoDepth;
  assign room_alloc = (32'(hdr_count) + 2 <= FifoDepth) && (32'(job_count) + 2 <= FifoDepth) &&
      (32'(pend_used_q) + 2 < PendDepth);

  // State changes that end a grant wait for the slot's record request to
  // be answered, so no refusal can roll the slice back afterwards
  assign op_stops = op_head.op == SLICE_MODIFY && op_head.set_state;
  assign restart_block = p1_valid_q && (p1_event_q == EV_RESTART);

  assign sel_op = op_valid && room_ret && !(op_stops && busy(op_head.slot));
  assign sel_refuse = !sel_op && refuse_valid && room_ret;
  // A finished walk resumes its parked grant before the next restart is
  // taken. Taken the other way round, the resume would clear the new
  // restart's flag and start the grant while that walk still runs.
  assign sel_restart = !sel_op && !sel_refuse && restart_in_valid && !restart_busy &&
      !restart_block && !resume_valid_q && !busy(
      restart_head.slot
  );
  assign sel_error = !sel_op && !sel_refuse && !sel_restart && error_in_valid && room_ret &&
      room_alloc && !busy(
      error_head[PSN_W+:SLOT_W]
  );
  assign sel_resume = !sel_op && !sel_refuse && !sel_restart && !sel_error && resume_valid_q &&
      room_ret && room_batch;

  always_comb begin
    logic others;
    logic wqe_ok;
    logic grant_ok;
    others = sel_op || sel_refuse || sel_restart || sel_error || sel_resume;
    wqe_ok = wqe_valid && room_alloc && room_ret && !busy(wqe.batch.slot);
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
        p0_slot  = error_head[PSN_W+:SLOT_W];
      end
      sel_resume: begin
        p0_event = EV_RESUME;
        p0_slot  = resume_slot_q;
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
    if (sel_error) p1_error_psn_q <= error_head[PSN_W-1:0];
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

  always_comb begin
    logic rts;
    logic flushing;
    logic grant_live;
    logic [2:0] new_state;
    logic start_grant;
    nr_idx_t gpi;
    logic [31:0] quantum;

    row_out             = row_in;
    row_we              = 1'b0;
    ret_p1_push         = 1'b0;
    ret_p1              = '0;
    ret_p1.slot         = p1_slot_q;
    ret_p1.fetch_index  = row_in.fetch_index;
    batch_p1_push       = 1'b0;
    batch_p1            = '0;
    hdr_push            = 1'b0;
    hdr                 = '0;
    job_push            = 1'b0;
    job                 = '0;
    pend_push           = 1'b0;
    pend                = '0;
    park_drop           = 1'b0;
    restart_start       = 1'b0;
    clear_granted_p1    = 1'b0;
    set_busy_p1         = 1'b0;
    set_active_p1       = 1'b0;
    clear_busy_p1       = 1'b0;
    set_restarting_p1   = 1'b0;
    clear_restarting_p1 = 1'b0;
    set_rnr_wait_p1     = 1'b0;
    clear_rnr_wait_p1   = 1'b0;
    slice_rsp_valid     = 1'b0;
    slice_rsp           = '0;
    start_grant         = 1'b0;
    gpi                 = p1_grant_q.pi;
    quantum             = p1_grant_q.quantum;
    new_state           = row_in.state;
    rts                 = row_in.state == QPS_RTS;
    flushing            = (row_in.state == QPS_SQE) || (row_in.state == QPS_ERR);
    grant_live          = live_at_p1;

    if (p1_valid_q) begin
      unique case (p1_event_q)
        EV_OP: begin
          unique case (p1_op_q.op)
            SLICE_FILL: begin
              clear_rnr_wait_p1   = 1'b1;
              row_we              = 1'b1;
              row_out             = '0;
              row_out.epoch       = row_in.epoch + 1'b1;
              row_out.gseq        = row_in.gseq;
              row_out.state       = p1_op_q.state;
              row_out.sq_base     = p1_op_q.sq_base;
              row_out.log_stride  = p1_op_q.log_stride;
              row_out.log_depth   = p1_op_q.log_depth;
              row_out.fetch_index = p1_op_q.sq_ci;
              row_out.next_psn    = p1_op_q.sq_psn;
              row_out.pmtu        = p1_op_q.pmtu;
              row_out.pd          = p1_op_q.pd;
              row_out.scq         = p1_op_q.scq;
              row_out.flags       = p1_op_q.flags;
              row_out.qpn         = p1_op_q.qpn;
            end
            SLICE_MODIFY: begin
              row_we = 1'b1;
              if (p1_op_q.set_sq_psn) begin
                row_out.next_psn = p1_op_q.sq_psn;
              end
              if (p1_op_q.set_pmtu) begin
                row_out.pmtu = p1_op_q.pmtu;
              end
              if (p1_op_q.set_state) begin
                new_state     = p1_op_q.state;
                row_out.state = new_state;
                // Leaving RTS ends the grant and drops the slot's work in
                // flight. Records already written finish in nr_rtx.
                if (new_state != QPS_RTS && new_state != QPS_SQD) begin
                  clear_rnr_wait_p1 = 1'b1;
                  row_out.epoch = row_in.epoch + 1'b1;
                  row_out.parked = 1'b0;
                  if (grant_live) begin
                    ret_p1_push      = 1'b1;
                    ret_p1.reason    = GRANT_STOPPED;
                    clear_granted_p1 = 1'b1;
                  end
                end
                if (new_state == QPS_RESET) begin
                  row_out.fetch_index = '0;
                  row_out.next_psn    = '0;
                end
              end
            end
            SLICE_READ: begin
              slice_rsp_valid                  = 1'b1;
              slice_rsp.slot                   = p1_slot_q;
              slice_rsp.qpc.attr.qpn           = row_in.qpn;
              slice_rsp.qpc.attr.state         = 8'(row_in.state);
              slice_rsp.qpc.attr.pmtu          = 8'(row_in.pmtu);
              slice_rsp.qpc.attr.pd            = row_in.pd;
              slice_rsp.qpc.attr.scq           = row_in.scq;
              slice_rsp.qpc.attr.sq_base       = row_in.sq_base;
              slice_rsp.qpc.attr.sq_log_depth  = row_in.log_depth;
              slice_rsp.qpc.attr.sq_log_stride = row_in.log_stride;
              slice_rsp.qpc.attr.flags         = row_in.flags;
              slice_rsp.qpc.attr.sq_psn        = row_in.next_psn;
              slice_rsp.qpc.dyn.sq_ci          = row_in.fetch_index;
              slice_rsp.qpc.dyn.next_psn       = row_in.next_psn;
            end
            default: begin
              // FREE: a new epoch makes anything still in flight stale
              row_we        = 1'b1;
              row_out.epoch = row_in.epoch + 1'b1;
            end
          endcase
        end

        EV_GRANT: begin
          row_we               = 1'b1;
          row_out.gseq         = row_in.gseq + 1'b1;
          row_out.gpi          = p1_grant_q.pi;
          row_out.quantum      = p1_grant_q.quantum;
          row_out.quantum_left = p1_grant_q.quantum;
          set_active_p1        = 1'b1;
          if (rnr_wait_at_p1) begin
            // First grant after a rewind: the QP waits out its RNR backoff
            ret_p1_push       = 1'b1;
            ret_p1.reason     = GRANT_RNR_WAIT;
            clear_granted_p1  = 1'b1;
            clear_rnr_wait_p1 = 1'b1;
          end else if (restarting_at_p1) begin
            row_out.parked = 1'b1;
          end else begin
            start_grant = 1'b1;
          end
        end

        EV_RESUME: begin
          row_we              = 1'b1;
          row_out.parked      = 1'b0;
          clear_restarting_p1 = 1'b1;
          gpi                 = row_in.gpi;
          quantum             = row_in.quantum;
          start_grant         = row_in.parked;
        end

        EV_WQE: begin
          if (p1_wqe_q.batch.epoch != row_in.epoch || p1_wqe_q.batch.gseq != row_in.gseq ||
              p1_wqe_q.batch.index != row_in.fetch_index || !grant_live) begin
            // Stale read from a grant that already ended
            park_drop = p1_wqe_q.multi;
          end else if (p1_wqe_q.rd_error) begin
            // Host error on the WQE read: the WR completes with
            // LOC_QP_OP_ERR through an error record and the WRs after it
            // are flushed from the next index
            row_we              = 1'b1;
            row_out.epoch       = row_in.epoch + 1'b1;
            row_out.gseq        = row_in.gseq + 1'b1;
            row_out.state       = flushing ? row_in.state : QPS_ERR;
            row_out.fetch_index = row_in.fetch_index + 1'b1;
            ret_p1.fetch_index  = row_in.fetch_index + 1'b1;
            ret_p1_push         = 1'b1;
            ret_p1.reason       = GRANT_STOPPED;
            clear_granted_p1    = 1'b1;
            hdr.slot            = p1_slot_q;
            hdr.wqe_index       = p1_wqe_q.batch.index;
            hdr.flush           = 1'b1;
            hdr.status          = WC_LOC_QP_OP_ERR;
            hdr.first_psn       = row_in.next_psn;
            hdr_push            = 1'b1;
            set_busy_p1         = 1'b1;
            pend_push           = 1'b1;
            pend.kind           = PEND_ERROR;
            pend.msg.slot       = p1_slot_q;
          end else if ((!p1_wqe_q.batch.flush && !rts) || p1_wqe_q.refetch ||
                       32'(msg_count_at_p1) >= MsgLimit) begin
            // SQD, a multi-SGE WQE that found the park taken, or too many
            // messages of this QP in flight: stop here and read this WQE
            // again on the next grant
            park_drop          = p1_wqe_q.multi;
            ret_p1_push        = 1'b1;
            ret_p1.reason      = rts ? GRANT_QUANTUM : GRANT_STOPPED;
            ret_p1.fetch_index = p1_wqe_q.batch.index;
            clear_granted_p1   = 1'b1;
            row_we             = 1'b1;
            row_out.gseq       = row_in.gseq + 1'b1;
          end else begin
            row_we = 1'b1;
            row_out.fetch_index = row_in.fetch_index + 1'b1;
            row_out.quantum_left = p1_wqe_q.batch.quantum;
            set_busy_p1 = 1'b1;

            hdr.slot = p1_slot_q;
            hdr.wr_id = p1_wqe_q.ctrl.wr_id;
            hdr.wqe_index = p1_wqe_q.batch.index;
            hdr.opcode = p1_wqe_q.ctrl.opcode;
            hdr.signaled = p1_wqe_q.ctrl.flags[WQE_FLAG_SIGNALED] || row_in.flags[QP_FLAG_SIG_ALL];
            hdr.solicited = p1_wqe_q.ctrl.flags[WQE_FLAG_SOLICITED];
            hdr.flush = p1_wqe_q.batch.flush;
            hdr.imm = p1_wqe_q.ctrl.imm;
            hdr.status = p1_wqe_q.batch.flush ? WC_WR_FLUSH_ERR : WC_SUCCESS;
            hdr.raddr = p1_wqe_q.remote.raddr;
            hdr.rkey = p1_wqe_q.remote.rkey;
            hdr.swap_add = p1_wqe_q.atomic.swap_add;
            hdr.compare = p1_wqe_q.atomic.compare;
            hdr.length = p1_wqe_q.length;
            hdr.first_psn = row_in.next_psn;
            hdr.num_psn = p1_wqe_q.num_psn;
            hdr.num_sge = p1_wqe_q.batch.flush ? '0 : 5'(p1_wqe_q.ctrl.num_sge);
            hdr_push = 1'b1;

            if (!p1_wqe_q.batch.flush) begin
              row_out.next_psn = row_in.next_psn + p1_wqe_q.num_psn;
            end

            job.sge0 = p1_wqe_q.sge0;
            job.multi = p1_wqe_q.multi;
            job.count = hdr.num_sge;
            job.to_gather = (p1_wqe_q.ctrl.opcode != WQE_READ) &&
                (p1_wqe_q.ctrl.opcode != WQE_CMP_SWAP) && (p1_wqe_q.ctrl.opcode != WQE_FETCH_ADD);
            job_push = hdr.num_sge != '0;
            park_drop = p1_wqe_q.multi && hdr.num_sge == '0;

            pend_push = 1'b1;
            pend.kind = p1_wqe_q.batch.flush ? PEND_FLUSH : PEND_NORMAL;
            pend.batch = p1_wqe_q.batch;
            pend.num_sge = hdr.num_sge;
            pend.to_gather = job.to_gather;
            pend.batch_last = p1_wqe_q.batch_last;
            pend.end_grant = p1_wqe_q.end_grant;
            pend.msg.slot = p1_slot_q;
            pend.msg.epoch = row_in.epoch;
            pend.msg.op = p1_wqe_q.ctrl.opcode;
            pend.msg.pmtu = p1_wqe_q.batch.pmtu;
            pend.msg.psn = row_in.next_psn;
            pend.msg.offset = '0;
            pend.msg.length = p1_wqe_q.length;
            pend.msg.raddr = p1_wqe_q.remote.raddr;
            pend.msg.rkey = p1_wqe_q.remote.rkey;
            pend.msg.imm = p1_wqe_q.ctrl.imm;
            pend.msg.swap_add = p1_wqe_q.atomic.swap_add;
            pend.msg.compare = p1_wqe_q.atomic.compare;
            pend.msg.solicited = p1_wqe_q.ctrl.flags[WQE_FLAG_SOLICITED];
            pend.msg.pd = row_in.pd;
          end
        end

        EV_REFUSE: begin
          // Roll back to the refused WQE, which is read again later
          row_we              = 1'b1;
          row_out.fetch_index = p1_refuse_index_q;
          row_out.next_psn    = p1_refuse_psn_q;
          row_out.gseq        = row_in.gseq + 1'b1;
          clear_busy_p1       = 1'b1;
          ret_p1.fetch_index  = p1_refuse_index_q;
          unique case (p1_status_q)
            REC_NO_CREDIT:  ret_p1.reason = GRANT_RD_LIMIT;
            REC_NO_RECORD:  ret_p1.reason = GRANT_NO_RECORD;
            REC_PSN_WINDOW: ret_p1.reason = GRANT_PSN_WINDOW;
            default:        ret_p1.reason = GRANT_STOPPED;
          endcase
          if (grant_live) begin
            ret_p1_push      = 1'b1;
            clear_granted_p1 = 1'b1;
          end
        end

        EV_RESTART: begin
          row_we        = 1'b1;
          row_out.epoch = row_in.epoch + 1'b1;
          row_out.gseq  = row_in.gseq + 1'b1;
          if (p1_restart_q.kind == RESTART_REWIND) begin
            // RNR rewind: the records are gone, so the WQEs are read again
            // from the saved index once the backoff ends
            row_out.fetch_index = p1_restart_q.wqe_index;
            row_out.next_psn    = p1_restart_q.psn;
            ret_p1.fetch_index  = p1_restart_q.wqe_index;
            if (grant_live) begin
              ret_p1_push      = 1'b1;
              ret_p1.reason    = GRANT_RNR_WAIT;
              clear_granted_p1 = 1'b1;
            end else begin
              set_rnr_wait_p1 = rts || row_in.state == QPS_SQD;
            end
          end else begin
            set_restarting_p1 = 1'b1;
            restart_start     = 1'b1;
            // A live grant waits, parked, until the resend is set up
            if (grant_live) begin
              row_out.parked = 1'b1;
            end
          end
        end

        default: begin
          // Translation error: stop the QP and report the failed message.
          // A QP already stopped reports nothing more, because its records
          // are being flushed.
          row_we        = 1'b1;
          row_out.epoch = row_in.epoch + 1'b1;
          row_out.gseq  = row_in.gseq + 1'b1;
          row_out.state = QPS_ERR;
          if (grant_live) begin
            ret_p1_push      = 1'b1;
            ret_p1.reason    = GRANT_STOPPED;
            clear_granted_p1 = 1'b1;
          end
          hdr.slot      = p1_slot_q;
          hdr.wqe_index = row_in.fetch_index;
          hdr.flush     = 1'b1;
          hdr.status    = WC_LOC_PROT_ERR;
          hdr.first_psn = p1_error_psn_q;
          hdr_push      = !flushing;
          set_busy_p1   = !flushing;
          pend_push     = !flushing;
          pend.kind     = PEND_ERROR;
          pend.msg.slot = p1_slot_q;
        end
      endcase

      // Start of a grant: first read, an empty queue, or a stopped QP
      if (start_grant) begin
        if (!rts && !flushing) begin
          ret_p1_push      = 1'b1;
          ret_p1.reason    = GRANT_STOPPED;
          clear_granted_p1 = 1'b1;
        end else if (row_in.fetch_index == gpi) begin
          ret_p1_push      = 1'b1;
          ret_p1.reason    = GRANT_SQ_EMPTY;
          clear_granted_p1 = 1'b1;
        end else begin
          batch_p1_push = 1'b1;
          batch_p1.slot = p1_slot_q;
          batch_p1.epoch = row_out.epoch;
          batch_p1.gseq = row_out.gseq;
          batch_p1.flush = flushing;
          batch_p1.index = row_in.fetch_index;
          batch_p1.count =
              batch_count(row_in.fetch_index, gpi, row_in.log_depth, row_in.log_stride);
          batch_p1.gpi = gpi;
          batch_p1.quantum = quantum;
          batch_p1.base = row_in.sq_base;
          batch_p1.log_stride = row_in.log_stride;
          batch_p1.log_depth = row_in.log_depth;
          batch_p1.pmtu = row_in.pmtu;
        end
      end

      ret_p1.quantum_left = row_out.quantum_left;
    end
  end

  assign epoch_we = row_we && (row_out.epoch != row_in.epoch);

  // A finished walk waits here for its turn in the slice pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resume_valid_q <= 1'b0;
      resume_slot_q  <= '0;
    end else begin
      if (sel_resume) begin
        resume_valid_q <= 1'b0;
      end
      if (restart_finish) begin
        resume_valid_q <= 1'b1;
        resume_slot_q  <= restart_finish_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-slot flags and holds
  // ---------------------------------------------------------------------------

  nr_req_flags #(
      .NumSlots(NumSlots),
      .CountW  (CountW)
  ) u_flags (
      .clk                (clk),
      .rst_n              (rst_n),
      .grant_accept       (grant_accept),
      .grant_slot         (grant_slot),
      .p1_valid           (p1_valid_q),
      .p1_slot            (p1_slot_q),
      .return_p1          (ret_p1_push && p1_valid_q),
      .clear_granted_p1   (clear_granted_p1),
      .set_active_p1      (set_active_p1),
      .set_busy_p1        (set_busy_p1),
      .clear_busy_p1      (clear_busy_p1),
      .set_restarting_p1  (set_restarting_p1),
      .clear_restarting_p1(clear_restarting_p1),
      .set_rnr_wait_p1    (set_rnr_wait_p1),
      .clear_rnr_wait_p1  (clear_rnr_wait_p1),
      .clear_granted_h    (clear_granted_h),
      .clear_busy_h       (clear_busy_h),
      .slot_h             (slot_h),
      .msg_inc            (msg_inc),
      .msg_inc_slot       (msg_inc_slot),
      .msg_dec            (msg_dec),
      .msg_dec_slot       (msg_dec_slot),
      .alloc_busy         (alloc_busy),
      .live_at_p1         (live_at_p1),
      .restarting_at_p1   (restarting_at_p1),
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
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
