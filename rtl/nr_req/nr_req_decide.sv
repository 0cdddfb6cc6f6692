// =============================================================================
// nr_req_decide.sv
// Second stage of the requester slice pipeline
// =============================================================================

module nr_req_decide
  import nr_pkg::*;
  import nr_req_pkg::*;
  import nr_sq_state_pkg::*;
#(
    parameter type         row_t       = logic,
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
    parameter int unsigned CountW      = 4,
    parameter int unsigned MsgLimit    = 14
) (
    input logic clk,
    input logic rst_n,

    // Event in the second stage and the slice row read for it
    input logic           valid,
    input nr_req_event_e  event_kind,
    input nr_slot_t       slot,
    // Their slot is the slot input, and the restart engine takes the
    // record from the first stage
    // verilator lint_off UNUSEDSIGNAL
    input op_t            op,
    input grant_t         grant,
    input wqe_t           wqe,
    input restart_t       restart,
    input nr_req_fail_t   error,
    // verilator lint_on UNUSEDSIGNAL
    input nr_idx_t        refuse_index,
    input nr_psn_t        refuse_psn,
    input nr_rec_status_e refuse_status,
    input logic           run,
    input row_t           row_in,

    // Per-slot flags as seen by this event
    input logic              grant_live,
    input logic              restarting,
    input logic              rnr_wait,
    input logic [CountW-1:0] msg_count,

    // Slice write back
    output row_t row_out,
    output logic row_we,

    // Results
    output logic       ret_push,
    output grant_ret_t ret,
    output logic       batch_push,
    output batch_t     batch,
    output logic       hdr_push,
    output rec_hdr_t   hdr,
    output logic       job_push,
    output sge_job_t   job,
    output logic       pend_push,
    output pend_t      pend,
    output logic       park_drop,
    output logic       restart_start,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Flag changes
    output logic clear_granted,
    output logic set_active,
    output logic issue,
    output logic issue_ordered,
    output logic refuse_done,
    output logic set_restarting,
    output logic clear_restarting,
    output logic set_rnr_wait,
    output logic clear_rnr_wait
);

  always_comb begin
    logic rts;
    logic flushing;
    logic [2:0] new_state;
    logic start_grant;
    nr_idx_t gpi;
    logic [31:0] quantum;
    logic report;
    logic signed [32:0] quantum_after;
    logic last_wqe;
    logic ends_quantum;
    nr_idx_t next_index;
    nr_idx_t chain_from;
    nr_idx_t ahead;
    logic [2:0] chain_batches;
    logic extend;
    logic [32:0] quantum_wqes;
    logic paced;
    logic payload;
    logic split;
    logic open_drain;
    nr_psn_t msg_first;
    nr_psn_t msg_end;
    logic [31:0] offset;
    logic [31:0] bytes_left;
    logic [31:0] mtu;
    logic [31:0] pkt_bytes;
    logic msg_done;

    row_out          = row_in;
    row_we           = 1'b0;
    ret_push         = 1'b0;
    ret              = '0;
    ret.slot         = slot;
    ret.fetch_index  = row_in.fetch_index;
    batch_push       = 1'b0;
    batch            = '0;
    hdr_push         = 1'b0;
    hdr              = '0;
    job_push         = 1'b0;
    job              = '0;
    pend_push        = 1'b0;
    pend             = '0;
    park_drop        = 1'b0;
    restart_start    = 1'b0;
    clear_granted    = 1'b0;
    issue            = 1'b0;
    issue_ordered    = 1'b0;
    set_active       = 1'b0;
    refuse_done      = 1'b0;
    set_restarting   = 1'b0;
    clear_restarting = 1'b0;
    set_rnr_wait     = 1'b0;
    clear_rnr_wait   = 1'b0;
    slice_rsp_valid  = 1'b0;
    slice_rsp        = '0;
    start_grant      = 1'b0;
    gpi              = grant.pi;
    quantum          = grant.quantum;
    new_state        = row_in.state;
    report           = 1'b0;
    quantum_after    = 33'(signed'(row_in.quantum_left));
    last_wqe         = 1'b0;
    ends_quantum     = 1'b0;
    next_index       = wqe.batch.index + 1'b1;
    chain_from       = next_index;
    ahead            = '0;
    chain_batches    = 3'(ChainStart);
    extend           = 1'b0;
    quantum_wqes     = '0;
    rts              = sq_runs(row_in.state);
    flushing         = sq_flushes(row_in.state);

    // Paced packet of an open or a new message
    paced            = (event_kind == EV_GRANT) ? grant.paced : row_in.paced;
    payload          = (wqe.ctrl.opcode != WQE_READ) && (wqe.ctrl.opcode != WQE_CMP_SWAP) &&
        (wqe.ctrl.opcode != WQE_FETCH_ADD);
    // SQD lets an open message finish before the QP stops
    open_drain       = row_in.msg_open && row_in.state == QPS_SQD;
    split            = !wqe.batch.flush &&
        (row_in.msg_open || (wqe.batch.paced && payload && wqe.num_psn > 24'd1));
    msg_first        = row_in.msg_open ? row_in.msg_first : row_in.next_psn;
    msg_end          = row_in.msg_open ? row_in.msg_end : row_in.next_psn + wqe.num_psn;
    offset           = 32'(nr_psn_t'(row_in.next_psn - msg_first)) << (7 + wqe.batch.pmtu);
    bytes_left       = wqe.length - offset;
    mtu              = 32'(mtu_bytes(wqe.batch.pmtu));
    pkt_bytes        = (bytes_left < mtu) ? bytes_left : mtu;
    msg_done         = nr_psn_t'(row_in.next_psn + 1'b1) == msg_end;

    if (valid) begin
      unique case (event_kind)
        EV_OP: begin
          unique case (op.op)
            SLICE_FILL: begin
              clear_rnr_wait      = 1'b1;
              row_we              = 1'b1;
              row_out             = '0;
              row_out.epoch       = row_in.epoch + 1'b1;
              row_out.gseq        = row_in.gseq;
              row_out.state       = op.state;
              row_out.sq_base     = op.sq_base;
              row_out.log_stride  = op.log_stride;
              row_out.log_depth   = op.log_depth;
              row_out.fetch_index = op.sq_ci;
              row_out.next_psn    = op.sq_psn;
              row_out.pmtu        = op.pmtu;
              row_out.pd          = op.pd;
              row_out.scq         = op.scq;
              row_out.flags       = op.flags;
              row_out.qpn         = op.qpn;
            end
            SLICE_MODIFY: begin
              row_we = 1'b1;
              if (op.set_sq_psn) begin
                row_out.next_psn = op.sq_psn;
              end
              if (op.set_pmtu) begin
                row_out.pmtu = op.pmtu;
              end
              if (op.set_state) begin
                new_state     = op.state;
                row_out.state = new_state;
                // Leaving RTS ends the grant and drops the slot's work in
                // flight. Records already written finish in nr_rtx.
                if (sq_drops_work(new_state)) begin
                  clear_rnr_wait = 1'b1;
                  row_out.epoch  = row_in.epoch + 1'b1;
                  row_out.parked = 1'b0;
                  // The open message already has its record, which the flush
                  // completes, so the flush reads from the WQE after it
                  if (row_in.msg_open) begin
                    row_out.fetch_index = row_in.fetch_index + 1'b1;
                    row_out.msg_open    = 1'b0;
                  end
                  ret.fetch_index = row_out.fetch_index;
                  if (grant_live) begin
                    ret_push      = 1'b1;
                    ret.reason    = GRANT_STOPPED;
                    clear_granted = 1'b1;
                  end
                end
                if (sq_resets(new_state)) begin
                  row_out.fetch_index = '0;
                  row_out.next_psn    = '0;
                  row_out.msg_open    = 1'b0;
                end
              end
            end
            SLICE_READ: begin
              slice_rsp_valid                  = 1'b1;
              slice_rsp.slot                   = slot;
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
          row_out.gpi          = grant.pi;
          row_out.quantum      = grant.quantum;
          row_out.quantum_left = grant.quantum;
          row_out.paced        = grant.paced;
          set_active           = 1'b1;
          if (rnr_wait) begin
            // First grant after a rewind: the QP waits out its RNR backoff
            ret_push       = 1'b1;
            ret.reason     = GRANT_RNR_WAIT;
            clear_granted  = 1'b1;
            clear_rnr_wait = 1'b1;
          end else if (restarting) begin
            row_out.parked = 1'b1;
          end else begin
            start_grant = 1'b1;
          end
        end

        EV_RESUME: begin
          row_we           = 1'b1;
          row_out.parked   = 1'b0;
          clear_restarting = 1'b1;
          gpi              = row_in.gpi;
          quantum          = row_in.quantum;
          start_grant      = row_in.parked;
        end

        EV_WQE: begin
          if (wqe.batch.epoch != row_in.epoch || wqe.batch.gseq != row_in.gseq ||
              wqe.batch.index != row_in.fetch_index || !grant_live) begin
            // Stale read from a grant that already ended
            park_drop = wqe.multi;
          end else if (wqe.rd_error) begin
            // Host error on the WQE read: the WR completes with
            // LOC_QP_OP_ERR through an error record and the WRs after it
            // are flushed from the next index
            row_we              = 1'b1;
            row_out.epoch       = row_in.epoch + 1'b1;
            row_out.gseq        = row_in.gseq + 1'b1;
            row_out.state       = flushing ? row_in.state : QPS_ERR;
            row_out.fetch_index = row_in.fetch_index + 1'b1;
            row_out.msg_open    = 1'b0;
            ret.fetch_index     = row_in.fetch_index + 1'b1;
            ret_push            = 1'b1;
            ret.reason          = GRANT_STOPPED;
            clear_granted       = 1'b1;
            hdr.slot            = slot;
            hdr.wqe_index       = wqe.batch.index;
            hdr.signaled        = 1'b1;
            hdr.flush           = 1'b1;
            hdr.status          = WC_LOC_QP_OP_ERR;
            hdr.first_psn       = row_in.next_psn;
            hdr_push            = 1'b1;
            issue               = 1'b1;
            pend_push           = 1'b1;
            pend.kind           = PEND_ERROR;
            pend.msg.slot       = slot;
          end else if ((!wqe.batch.flush && !rts && !open_drain) || wqe.refetch ||
                       32'(msg_count) >= MsgLimit) begin
            // SQD, a multi-SGE WQE that found the park taken, or too many
            // messages of this QP in flight: stop here and read this WQE
            // again on the next grant
            park_drop       = wqe.multi;
            ret_push        = 1'b1;
            ret.reason      = (rts || open_drain) ? GRANT_QUANTUM : GRANT_STOPPED;
            ret.fetch_index = wqe.batch.index;
            clear_granted   = 1'b1;
            row_we          = 1'b1;
            row_out.gseq    = row_in.gseq + 1'b1;
          end else begin
            // The quantum is charged at least one beat, so empty messages
            // still count. Reads of the grant past the WQE that uses it up
            // are dropped by the new grant sequence.
            if (!wqe.batch.flush) begin
              quantum_after = 33'(signed'(row_in.quantum_left)) -
                  33'((wqe.length < 32'(DATA_W / 8)) ? 32'(DATA_W / 8) : wqe.length);
            end
            // WQEs the quantum can still take, rounded up
            quantum_wqes = 33'(quantum_after + 33'sd63) >> 6;
            last_wqe = next_index == wqe.batch.gpi;
            ends_quantum = !wqe.batch.flush && quantum_after <= 0 && !last_wqe;

            row_we = 1'b1;
            row_out.fetch_index = row_in.fetch_index + 1'b1;
            row_out.quantum_left = 32'(quantum_after);
            if (ends_quantum) begin
              row_out.gseq = row_in.gseq + 1'b1;
            end
            issue = 1'b1;
            issue_ordered = !wqe.batch.flush && is_ordered(wqe.ctrl.opcode, wqe.ctrl.flags);

            hdr.slot = slot;
            hdr.wr_id = wqe.ctrl.wr_id;
            hdr.wqe_index = wqe.batch.index;
            hdr.opcode = wqe.ctrl.opcode;
            hdr.signaled = wqe.ctrl.flags[WQE_FLAG_SIGNALED] || row_in.flags[QP_FLAG_SIG_ALL];
            hdr.solicited = wqe.ctrl.flags[WQE_FLAG_SOLICITED];
            hdr.fence = wqe.ctrl.flags[WQE_FLAG_FENCE];
            hdr.flush = wqe.batch.flush;
            hdr.imm = wqe.ctrl.imm;
            hdr.status = wqe.batch.flush ? WC_WR_FLUSH_ERR : WC_SUCCESS;
            hdr.raddr = wqe.remote.raddr;
            hdr.rkey = wqe.remote.rkey;
            hdr.swap_add = wqe.atomic.swap_add;
            hdr.compare = wqe.atomic.compare;
            hdr.length = wqe.length;
            hdr.first_psn = row_in.next_psn;
            hdr.num_psn = wqe.num_psn;
            hdr.num_sge = wqe.batch.flush ? '0 : 5'(wqe.ctrl.num_sge);
            hdr_push = 1'b1;

            if (!wqe.batch.flush) begin
              row_out.next_psn = row_in.next_psn + wqe.num_psn;
            end

            job.sge0 = wqe.sge0;
            job.multi = wqe.multi;
            job.count = hdr.num_sge;
            job.to_rtx = 1'b1;
            job.to_gather = (wqe.ctrl.opcode != WQE_READ) &&
                (wqe.ctrl.opcode != WQE_CMP_SWAP) && (wqe.ctrl.opcode != WQE_FETCH_ADD);
            job_push = hdr.num_sge != '0;
            park_drop = wqe.multi && hdr.num_sge == '0;

            pend_push = 1'b1;
            pend.kind = wqe.batch.flush ? PEND_FLUSH : PEND_NORMAL;
            pend.batch = wqe.batch;
            pend.batch.quantum = 32'(quantum_after);
            pend.num_sge = hdr.num_sge;
            pend.to_gather = job.to_gather;
            pend.batch_last = ends_quantum || last_wqe;
            pend.end_grant = ends_quantum;

            // Keep the chain of reads going from the end of each batch. After
            // a tail read the batch was cut short, so a new chain starts
            // behind the WQE, and so it does from a read index left behind
            // the WQE. Reads run ahead only as far as the quantum could
            // still reach at 64 bytes a WQE, rounded up, so that a grant
            // with quantum left always has a read that can end it.
            chain_from = row_in.read_index;
            if (wqe.batch.tail || row_in.read_index - next_index > nr_idx_t'(2 * ReadAhead)) begin
              chain_from = next_index;
            end
            ahead = chain_from - next_index;
            if (!wqe.batch.tail && 32'(ahead) + 2 * MaxBatch > ReadAhead) begin
              chain_batches = 3'd1;
            end
            extend = wqe.batch_last && !ends_quantum && !last_wqe &&
                chain_from != wqe.batch.gpi && 32'(ahead) < ReadAhead &&
                (wqe.batch.flush || quantum_wqes > 33'(ahead));
            if (extend) begin
              row_out.read_index = chain_from + chain_span(
                  chain_from, wqe.batch.gpi, row_in.log_depth, row_in.log_stride, chain_batches);
              batch_push = 1'b1;
              batch = wqe.batch;
              batch.tail = 1'b0;
              batch.num_sge = '0;
              batch.index = chain_from;
              batch.count =
                  batch_count(chain_from, wqe.batch.gpi, row_in.log_depth, row_in.log_stride);
              batch.more = chain_batches - 1'b1;
            end
            pend.msg.slot = slot;
            pend.msg.epoch = row_in.epoch;
            pend.msg.op = wqe.ctrl.opcode;
            pend.msg.pmtu = wqe.batch.pmtu;
            pend.msg.psn = row_in.next_psn;
            pend.msg.offset = '0;
            pend.msg.length = wqe.length;
            pend.msg.raddr = wqe.remote.raddr;
            pend.msg.rkey = wqe.remote.rkey;
            pend.msg.imm = wqe.ctrl.imm;
            pend.msg.swap_add = wqe.atomic.swap_add;
            pend.msg.compare = wqe.atomic.compare;
            pend.msg.solicited = wqe.ctrl.flags[WQE_FLAG_SOLICITED];
            pend.msg.pd = row_in.pd;
            pend.msg.wr_id = wqe.ctrl.wr_id;
            pend.msg.wqe_index = wqe.batch.index;

            // Paced message of several packets: this grant sends one
            // packet. The first one writes the record for the whole
            // message, later ones resume from the open message without a
            // record request. Every such packet ends its grant.
            if (split) begin
              quantum_after = 33'(signed'(row_in.quantum_left)) -
                  33'((pkt_bytes < 32'(DATA_W / 8)) ? 32'(DATA_W / 8) : pkt_bytes);
              row_out.quantum_left = 32'(quantum_after);
              row_out.gseq = row_in.gseq + 1'b1;
              row_out.next_psn = row_in.next_psn + 1'b1;
              row_out.msg_open = !msg_done;
              row_out.msg_first = msg_first;
              row_out.msg_end = msg_end;
              row_out.fetch_index = msg_done ? row_in.fetch_index + 1'b1 : row_in.fetch_index;
              extend = 1'b0;
              batch_push = 1'b0;
              row_out.read_index = row_out.fetch_index;
              pend.batch.quantum = 32'(quantum_after);
              pend.batch_last = 1'b1;
              pend.end_grant = !(msg_done && last_wqe);
              pend.keep = !msg_done;
              pend.msg.psn = row_in.next_psn;
              pend.msg.offset = offset;
              pend.msg.single = 1'b1;
              if (row_in.msg_open) begin
                hdr_push = 1'b0;
                issue_ordered = 1'b0;
                pend.kind = PEND_RESUME;
                job.to_rtx = 1'b0;
              end
            end
          end
        end

        EV_REFUSE: begin
          // Roll back to the refused WQE, which is read again later
          row_we              = 1'b1;
          row_out.fetch_index = refuse_index;
          row_out.next_psn    = refuse_psn;
          row_out.gseq        = row_in.gseq + 1'b1;
          row_out.msg_open    = 1'b0;
          refuse_done         = 1'b1;
          ret.fetch_index     = refuse_index;
          unique case (refuse_status)
            REC_NO_CREDIT:  ret.reason = GRANT_RD_LIMIT;
            REC_NO_RECORD:  ret.reason = GRANT_NO_RECORD;
            REC_PSN_WINDOW: ret.reason = GRANT_PSN_WINDOW;
            default:        ret.reason = GRANT_STOPPED;
          endcase
          if (grant_live) begin
            ret_push      = 1'b1;
            clear_granted = 1'b1;
          end
        end

        EV_RESTART: begin
          row_we        = 1'b1;
          row_out.epoch    = row_in.epoch + 1'b1;
          row_out.gseq     = row_in.gseq + 1'b1;
          row_out.msg_open = 1'b0;
          if (restart.kind == RESTART_REWIND) begin
            // RNR rewind: the records are gone, so the WQEs are read again
            // from the saved index once the backoff ends
            row_out.fetch_index = restart.wqe_index;
            row_out.next_psn    = restart.psn;
            ret.fetch_index  = restart.wqe_index;
            if (grant_live) begin
              ret_push      = 1'b1;
              ret.reason    = GRANT_RNR_WAIT;
              clear_granted = 1'b1;
            end else begin
              // Without a grant the scheduler is told by a return that ends
              // none, so it parks the QP until the RNR timer runs out
              set_rnr_wait  = rts || row_in.state == QPS_SQD;
              ret_push      = set_rnr_wait;
              ret.reason    = GRANT_RNR_WAIT;
              ret.park_only = 1'b1;
            end
          end else begin
            set_restarting = 1'b1;
            restart_start  = 1'b1;
            // The walk resends the open message to its end, so the next
            // grant starts at the WQE after it
            if (row_in.msg_open) begin
              row_out.fetch_index = row_in.fetch_index + 1'b1;
              row_out.next_psn    = row_in.msg_end;
            end
            // A live grant waits, parked, until the resend is set up
            if (grant_live) begin
              row_out.parked = 1'b1;
            end
          end
        end

        default: begin
          // Translation error: stop the QP and report the failed message.
          // A QP already stopped reports nothing more, because its records
          // are being flushed. A report from an older epoch is dropped,
          // because a restart or rewind since then sends the message again.
          report        = !flushing && (error.epoch == ReqEpochW'(row_in.epoch));
          row_we        = report;
          row_out.epoch = row_in.epoch + 1'b1;
          row_out.gseq  = row_in.gseq + 1'b1;
          row_out.state = QPS_ERR;
          if (row_in.msg_open) begin
            row_out.fetch_index = row_in.fetch_index + 1'b1;
            row_out.msg_open    = 1'b0;
          end
          ret.fetch_index = row_out.fetch_index;
          if (report && grant_live) begin
            ret_push      = 1'b1;
            ret.reason    = GRANT_STOPPED;
            clear_granted = 1'b1;
          end
          hdr.slot      = slot;
          hdr.wr_id     = error.wr_id;
          hdr.wqe_index = error.wqe_index;
          hdr.opcode    = error.opcode;
          hdr.signaled  = 1'b1;
          hdr.flush     = 1'b1;
          hdr.status    = WC_LOC_PROT_ERR;
          hdr.first_psn = error.psn;
          hdr_push      = report;
          issue         = report;
          pend_push     = report;
          pend.kind     = PEND_ERROR;
          pend.msg.slot = slot;
        end
      endcase

      // Start of a grant: first read, an empty queue, or a stopped QP
      if (start_grant) begin
        if (!rts && !flushing && !open_drain) begin
          ret_push      = 1'b1;
          ret.reason    = GRANT_STOPPED;
          clear_granted = 1'b1;
        end else if (row_in.fetch_index == gpi) begin
          ret_push      = 1'b1;
          ret.reason    = GRANT_SQ_EMPTY;
          clear_granted = 1'b1;
        end else begin
          row_out.read_index = row_in.fetch_index + chain_span(
              row_in.fetch_index, gpi, row_in.log_depth, row_in.log_stride, 3'(ChainStart));
          batch_push = 1'b1;
          batch.slot = slot;
          batch.epoch = row_out.epoch;
          batch.gseq = row_out.gseq;
          batch.flush = flushing;
          batch.index = row_in.fetch_index;
          batch.count = batch_count(row_in.fetch_index, gpi, row_in.log_depth, row_in.log_stride);
          batch.more = 3'(ChainStart - 1);
          batch.gpi = gpi;
          batch.quantum = quantum;
          batch.base = row_in.sq_base;
          batch.log_stride = row_in.log_stride;
          batch.log_depth = row_in.log_depth;
          batch.pmtu = row_in.pmtu;
          batch.paced = paced && !flushing;
          // A paced grant or an open message takes one WQE
          if (batch.paced || row_in.msg_open) begin
            row_out.read_index = row_in.fetch_index + 1'b1;
            batch.count = 4'd1;
            batch.more = '0;
          end
        end
      end

      // A returned grant is no longer parked behind a restart walk, so the
      // walk's resume cannot start it and return it a second time
      if (clear_granted && row_in.parked) begin
        row_we         = 1'b1;
        row_out.parked = 1'b0;
      end

      ret.quantum_left = row_out.quantum_left;
      ret.msg_open = row_out.msg_open;
      pend.run = run;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  record_with_pend :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_push |-> pend_push && issue)
  else $error("nr_req_decide record request without its pending entry");

  pend_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> hdr_push || pend.kind == PEND_RESUME)
  else $error("nr_req_decide pending entry without its record request");

  flush_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_push && hdr.flush |-> hdr.status != WC_SUCCESS && hdr.num_sge == '0)
  else $error("nr_req_decide flush record with a success status or SGEs");

  error_record_stops :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_push && hdr.status != WC_SUCCESS && hdr.status != WC_WR_FLUSH_ERR |->
      row_we && (row_out.state == QPS_ERR || row_out.state == QPS_SQE))
  else $error("nr_req_decide error record without a move to Error");

  resume_of_live_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && event_kind == EV_RESUME && row_in.parked |-> grant_live)
  else $error("nr_req_decide resume of a parked grant already returned on slot %0d", slot);

  batch_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) batch_push |-> batch.count != '0)
  else $error("nr_req_decide empty WQE read batch");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
