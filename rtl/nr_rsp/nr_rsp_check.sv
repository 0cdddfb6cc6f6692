// =============================================================================
// nr_rsp_check.sv
// Responder request checks and next slice state
// =============================================================================

module nr_rsp_check
  import nr_pkg::*;
#(
    parameter type item_t  = logic,
    parameter type slice_t = logic,
    parameter type work_t  = logic
) (
    input item_t                    item,
    input slice_t                   cur,
    input logic   [ 5:1][PSN_W-1:0] num_rsp_by_mtu,
    input logic                     slot_error,
    input logic                     slot_stopped_by_entry,
    input logic   [15:0]            table_pkey,

    output slice_t                   next,
    output logic                     write_slice,
    output logic                     clear_error,
    output logic                     rsp_read,
    output work_t                    result,
    output logic                     result_valid,
    output logic                     va_advance,
    output logic                     flush_step,
    output logic   [CNT_RSP_NUM-1:0] count
);

  // Counter positions
  localparam int unsigned CntAccepted = 0;
  localparam int unsigned CntDropState = 1;
  localparam int unsigned CntDropPkey = 2;
  localparam int unsigned CntDropPath = 3;
  localparam int unsigned CntSeqNak = 4;
  localparam int unsigned CntDuplicate = 5;
  localparam int unsigned CntRnrNak = 6;
  localparam int unsigned CntFatal = 7;

  typedef enum logic [2:0] {
    OUT_NONE,
    OUT_DROP,
    OUT_SEQ_NAK,
    OUT_DUPLICATE,
    OUT_RNR,
    OUT_FATAL,
    OUT_ACCEPT
  } nr_rsp_outcome_e;

  // Slice-only migration state between a peer's migration request and the
  // load of the alternate path. Code 3 is refused at the command interface,
  // so it never comes from an image.
  localparam logic [1:0] MigLoading = 2'd3;

  typedef enum logic [1:0] {
    DROP_STATE,
    DROP_PKEY,
    DROP_PATH,
    DROP_QUIET
  } nr_rsp_drop_e;


  // Header fields the responder does not check, such as FECN and the pad count
  // verilator lint_off UNUSEDSIGNAL
  nr_rx_desc_t     desc;
  // verilator lint_on UNUSEDSIGNAL
  nr_rsp_outcome_e outcome;
  nr_rsp_drop_e    drop_reason;

  // Opcode classes
  logic            op_send;
  logic            op_write;
  logic            op_read;
  logic            op_atomic;
  logic            op_first;
  logic            op_middle;
  logic            op_last;
  logic            op_only;
  logic            op_imm;
  logic            op_known;

  always_comb begin
    op_send   = 1'b0;
    op_write  = 1'b0;
    op_read   = 1'b0;
    op_atomic = 1'b0;
    op_first  = 1'b0;
    op_middle = 1'b0;
    op_last   = 1'b0;
    op_only   = 1'b0;
    op_imm    = 1'b0;
    op_known  = 1'b1;
    unique case (item.rx.desc.opcode)
      OP_SEND_FIRST: begin
        op_send  = 1'b1;
        op_first = 1'b1;
      end
      OP_SEND_MIDDLE: begin
        op_send   = 1'b1;
        op_middle = 1'b1;
      end
      OP_SEND_LAST, OP_SEND_LAST_INV: begin
        op_send = 1'b1;
        op_last = 1'b1;
      end
      OP_SEND_LAST_IMM: begin
        op_send = 1'b1;
        op_last = 1'b1;
        op_imm  = 1'b1;
      end
      OP_SEND_ONLY, OP_SEND_ONLY_INV: begin
        op_send = 1'b1;
        op_only = 1'b1;
      end
      OP_SEND_ONLY_IMM: begin
        op_send = 1'b1;
        op_only = 1'b1;
        op_imm  = 1'b1;
      end
      OP_WRITE_FIRST: begin
        op_write = 1'b1;
        op_first = 1'b1;
      end
      OP_WRITE_MIDDLE: begin
        op_write  = 1'b1;
        op_middle = 1'b1;
      end
      OP_WRITE_LAST: begin
        op_write = 1'b1;
        op_last  = 1'b1;
      end
      OP_WRITE_LAST_IMM: begin
        op_write = 1'b1;
        op_last  = 1'b1;
        op_imm   = 1'b1;
      end
      OP_WRITE_ONLY: begin
        op_write = 1'b1;
        op_only  = 1'b1;
      end
      OP_WRITE_ONLY_IMM: begin
        op_write = 1'b1;
        op_only  = 1'b1;
        op_imm   = 1'b1;
      end
      OP_READ_REQ:               op_read = 1'b1;
      OP_CMP_SWAP, OP_FETCH_ADD: op_atomic = 1'b1;
      default:                   op_known = 1'b0;
    endcase
  end

  // Check terms
  logic                 state_ok;
  logic                 pkey_ok;
  logic                 path_ok;
  logic                 mig_request;
  logic    [ PSN_W-1:0] psn_delta;
  logic                 psn_expected;
  logic                 psn_duplicate;
  logic    [PLEN_W-1:0] pmtu_len;
  logic                 sequence_ok;
  logic                 length_ok;
  logic                 enable_ok;
  logic                 atomic_aligned;
  logic                 wqe_needed;
  logic                 wqe_posted;
  logic    [ PSN_W-1:0] num_rsp;
  logic    [      31:0] remaining_after;
  logic    [      31:0] offset_after;
  nr_idx_t              wqe_index;
  logic    [      15:0] wqe_mask;
  logic    [      31:0] wqe_offset;
  nr_idx_t              cut_index;
  logic    [      31:0] cut_offset;
  logic    [PLEN_W-1:0] wqe_read_len;
  logic                 message_end;
  logic                 flush_pass;

  assign desc = item.rx.desc;

  always_comb begin
    logic [7:0] src_low[4];
    for (int i = 0; i < 4; i++) begin
      src_low[i] = desc.src_ip[12+i];
    end

    state_ok = (cur.state == QPS_RTR || cur.state == QPS_RTS || cur.state == QPS_SQD) &&
        !slot_error;

    pkey_ok = (desc.pkey[14:0] == table_pkey[14:0]) && (desc.pkey[15] || table_pkey[15]) &&
        (table_pkey[14:0] != '0);

    // A request that starts a migration, and every request until the
    // alternate path is loaded, can come from either path.
    mig_request = desc.mig && cur.mig_state == 2'(MIG_ARMED);
    path_ok = ((8'(desc.gid_index) == cur.sgid_index) &&
               ({src_low[0], src_low[1], src_low[2], src_low[3]} == cur.dgid_low)) ||
        mig_request || (cur.mig_state == MigLoading);

    psn_delta = desc.psn - cur.epsn;
    psn_expected = (psn_delta == '0);
    psn_duplicate = psn_delta[PSN_W-1];

    pmtu_len = mtu_bytes(cur.pmtu);
    remaining_after = cur.write_remaining - 32'(desc.pay_len);
    offset_after = cur.recv_offset + 32'(desc.pay_len);

    // Opcode sequence against the message in progress
    sequence_ok = 1'b0;
    if (op_first || op_only || op_read || op_atomic) begin
      sequence_ok = !cur.send_busy && !cur.write_busy;
    end else if (op_send) begin
      sequence_ok = cur.send_busy;
    end else if (op_write) begin
      sequence_ok = cur.write_busy;
    end

    // Payload length for the packet position
    length_ok = 1'b1;
    if (op_first || op_middle) begin
      length_ok = (desc.pay_len == pmtu_len);
    end else if (op_last || op_only) begin
      length_ok = (desc.pay_len <= pmtu_len);
    end
    if (op_send && op_last) begin
      length_ok = length_ok && (desc.pay_len != '0);
    end
    if (op_write && op_first) begin
      length_ok = length_ok && (desc.dma_len > 32'(desc.pay_len));
    end
    if (op_write && op_middle) begin
      length_ok = length_ok && (cur.write_remaining > 32'(desc.pay_len));
    end
    if (op_write && op_last) begin
      length_ok = length_ok && (cur.write_remaining == 32'(desc.pay_len));
    end
    if (op_write && op_only) begin
      length_ok = length_ok && (desc.dma_len == 32'(desc.pay_len));
    end

    enable_ok = 1'b1;
    if (op_write) begin
      enable_ok = cur.access[ACC_REMOTE_WRITE];
    end else if (op_read) begin
      enable_ok = cur.access[ACC_REMOTE_READ];
    end else if (op_atomic) begin
      enable_ok = cur.access[ACC_REMOTE_ATOMIC];
    end
    atomic_aligned = !op_atomic || (desc.va[2:0] == 3'b000);

    wqe_needed = (op_send && (op_first || op_only)) || (op_write && op_imm);
    wqe_posted = (cur.rq_pi != cur.rq_ci);

    num_rsp = (cur.pmtu >= 3'd1 && cur.pmtu <= 3'd5) ? num_rsp_by_mtu[cur.pmtu] : num_rsp_by_mtu[1];

    // Receive WQE of the packet: a Send past its first packet uses the one
    // its first packet consumed.
    wqe_index = (op_send && !(op_first || op_only)) ? cur.rq_ci - 1'b1 : cur.rq_ci;
    wqe_mask = (16'd1 << cur.rq_log_depth) - 1'b1;
    wqe_offset = 32'(wqe_index & wqe_mask) << (6 + cur.rq_log_stride);
    cut_index = cur.rq_ci - 1'b1;
    cut_offset = 32'(cut_index & wqe_mask) << (6 + cur.rq_log_stride);
    wqe_read_len = ((PLEN_W'(64) << cur.rq_log_stride) > PLEN_W'(RWQE_DATA_OFFSET + 16 * MAX_SGE)) ?
        PLEN_W'(RWQE_DATA_OFFSET + 16 * MAX_SGE) : (PLEN_W'(64) << cur.rq_log_stride);

    message_end = op_last || op_only || op_read || op_atomic;
  end

  always_comb begin
    next                      = cur;
    write_slice               = 1'b0;
    clear_error               = 1'b0;
    rsp_read                  = 1'b0;
    result                    = '0;
    result_valid              = 1'b0;
    outcome                   = OUT_NONE;
    drop_reason               = DROP_QUIET;
    count                     = '0;
    flush_step                = 1'b0;

    result.slot               = item.rx.slot;
    result.qpn                = cur.qpn;
    result.src_qp             = cur.dest_qpn;
    result.pd                 = cur.pd;
    result.rcq                = cur.rcq;
    result.psn                = desc.psn;
    result.msn                = cur.msn;
    result.rxb_addr           = desc.rxb_addr;
    result.free_rxb           = !item.is_slice && !item.is_flush && item.rx.kind == RX_PKT;
    result.pay_len            = desc.pay_len;
    result.va                 = desc.va;
    result.rkey               = desc.rkey;
    result.dma_len            = desc.dma_len;
    result.opcode             = desc.opcode;
    result.swap_add           = desc.swap_add;
    result.compare            = desc.compare;
    result.pmtu               = cur.pmtu;
    result.num_rsp            = num_rsp;
    result.max_dest_rd_atomic = cur.max_dest_rd_atomic;
    result.ring_index         = cur.ring_head;
    result.ring_count         = cur.ring_count;
    result.rq_base            = cur.rq_base;
    result.rwqe_offset        = wqe_offset;
    result.rwqe_len           = wqe_read_len;
    result.imm                = desc.imm;
    result.wqe_index          = wqe_index;

    if (item.is_slice) begin
      // Slice commands
      unique case (item.cmd.op)
        SLICE_FILL: begin
          next        = item.cmd.image;
          write_slice = 1'b1;
          clear_error = 1'b1;
        end
        SLICE_MODIFY: begin
          write_slice = 1'b1;
          if (item.cmd.mask[ATTR_STATE]) begin
            next.state = item.cmd.image.state;
          end
          if (item.cmd.mask[ATTR_ACCESS_FLAGS]) begin
            next.access = item.cmd.image.access;
          end
          if (item.cmd.mask[ATTR_PKEY_INDEX] || item.cmd.mask[ATTR_AV]) begin
            next.pkey_index = item.cmd.image.pkey_index;
          end
          if (item.cmd.mask[ATTR_AV]) begin
            next.sgid_index = item.cmd.image.sgid_index;
            next.dgid_low   = item.cmd.image.dgid_low;
          end
          if (item.cmd.mask[ATTR_PATH_MTU]) begin
            next.pmtu = item.cmd.image.pmtu;
          end
          if (item.cmd.mask[ATTR_RQ_PSN]) begin
            next.epsn     = item.cmd.image.epsn;
            next.nak_sent = 1'b0;
          end
          if (item.cmd.mask[ATTR_MIN_RNR_TIMER]) begin
            next.min_rnr_timer = item.cmd.image.min_rnr_timer;
          end
          if (item.cmd.mask[ATTR_MAX_DEST_RD_ATOMIC]) begin
            next.max_dest_rd_atomic = item.cmd.image.max_dest_rd_atomic;
          end
          if (item.cmd.mask[ATTR_DEST_QPN]) begin
            next.dest_qpn = item.cmd.image.dest_qpn;
          end
          if (item.cmd.mask[ATTR_PATH_MIG_STATE]) begin
            next.mig_state = item.cmd.image.mig_state;
          end
          // Reset keeps what CREATE_QP set
          if (item.cmd.mask[ATTR_STATE] && item.cmd.image.state == QPS_RESET) begin
            next               = '0;
            next.qpn           = cur.qpn;
            next.pd            = cur.pd;
            next.rcq           = cur.rcq;
            next.rq_base       = cur.rq_base;
            next.rq_log_depth  = cur.rq_log_depth;
            next.rq_log_stride = cur.rq_log_stride;
            clear_error        = 1'b1;
          end
        end
        SLICE_READ: rsp_read = 1'b1;
        default: ;
      endcase
    end else if (item.is_flush) begin
      // Nothing but the flush below
    end else if (item.rx.kind == RX_RQ_DB) begin
      next.rq_pi  = item.rx.rq_pi;
      write_slice = 1'b1;
    end else begin
      // Requests, in check order
      result_valid = 1'b1;
      if (!state_ok) begin
        outcome     = OUT_DROP;
        drop_reason = DROP_STATE;
      end else if (!pkey_ok) begin
        outcome     = OUT_DROP;
        drop_reason = DROP_PKEY;
      end else if (!path_ok) begin
        outcome     = OUT_DROP;
        drop_reason = DROP_PATH;
      end else if (psn_duplicate) begin
        outcome = OUT_DUPLICATE;
      end else if (!psn_expected) begin
        outcome = cur.nak_sent ? OUT_DROP : OUT_SEQ_NAK;
      end else if (!op_known || !sequence_ok || !length_ok || !atomic_aligned) begin
        outcome = OUT_FATAL;
      end else if (!enable_ok) begin
        outcome = OUT_FATAL;
      end else if (wqe_needed && !wqe_posted) begin
        outcome = OUT_RNR;
      end else begin
        outcome = OUT_ACCEPT;
      end

      // Peer migration request, raised once. The MODIFY that loads the
      // alternate path ends MigLoading.
      if (state_ok && pkey_ok && mig_request) begin
        result.mig_req = 1'b1;
        next.mig_state = MigLoading;
        write_slice    = 1'b1;
      end

      unique case (outcome)
        OUT_DROP: begin
          unique case (drop_reason)
            DROP_STATE: count[CntDropState] = 1'b1;
            DROP_PKEY:  count[CntDropPkey] = 1'b1;
            DROP_PATH:  count[CntDropPath] = 1'b1;
            default:    ;
          endcase
        end
        OUT_SEQ_NAK: begin
          result.has_rsp   = 1'b1;
          result.op        = RSPOP_NAK;
          result.psn       = cur.epsn;
          result.syndrome  = {1'b0, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR};
          next.nak_sent    = 1'b1;
          write_slice      = 1'b1;
          count[CntSeqNak] = 1'b1;
        end
        OUT_DUPLICATE: begin
          // A duplicate Send or Write is acknowledged at ePSN - 1 and never
          // placed again. Read and Atomic duplicates go to nr_rdat.
          result.has_rsp = 1'b1;
          count[CntDuplicate] = 1'b1;
          if (op_read) begin
            result.op      = RSPOP_DUP_READ;
            result.big_rsp = 1'b1;
          end else if (op_atomic) begin
            result.op      = RSPOP_DUP_ATOMIC;
            result.big_rsp = 1'b1;
          end else begin
            result.op       = RSPOP_ACK;
            result.psn      = cur.epsn - 1'b1;
            result.syndrome = {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID};
          end
        end
        OUT_RNR: begin
          result.has_rsp   = 1'b1;
          result.op        = RSPOP_NAK;
          result.syndrome  = {1'b0, AETH_TYPE_RNR, cur.min_rnr_timer};
          count[CntRnrNak] = 1'b1;
          // The RNR NAK also sets the NAK-sent flag, so the packets already
          // behind it draw no sequence-error NAK while the requester waits.
          next.nak_sent    = 1'b1;
          write_slice      = 1'b1;
        end
        OUT_FATAL: begin
          result.has_rsp = 1'b1;
          result.fatal = 1'b1;
          result.op = RSPOP_NAK;
          result.syndrome = {
            1'b0, AETH_TYPE_NAK, (enable_ok || op_atomic) ? NAK_INVALID_REQUEST : NAK_REMOTE_ACCESS
          };
          count[CntFatal] = 1'b1;
          // The Send in progress consumed its receive WQE at its first
          // packet and is cut here, so this entry flushes that WQE.
          if (cur.send_busy) begin
            result.need_rwqe   = 1'b1;
            result.need_cqe    = 1'b1;
            result.flush       = 1'b1;
            result.wqe_index   = cut_index;
            result.rwqe_offset = cut_offset;
            next.send_busy     = 1'b0;
            next.recv_offset   = '0;
            write_slice        = 1'b1;
          end
        end
        OUT_ACCEPT: begin
          count[CntAccepted] = 1'b1;
          write_slice        = 1'b1;
          next.nak_sent      = 1'b0;
          next.epsn          = cur.epsn + (op_read ? num_rsp : PSN_W'(1));
          if (message_end) begin
            next.msn = cur.msn + 1'b1;
          end
          result.msn     = message_end ? cur.msn + 1'b1 : cur.msn;
          result.msg_end = message_end;

          if (op_read || op_atomic) begin
            result.has_rsp  = 1'b1;
            next.ring_head  = cur.ring_head + 1'b1;
            next.ring_count = (cur.ring_count == 5'd16) ? 5'd16 : cur.ring_count + 1'b1;
            result.big_rsp  = 1'b1;
            result.op       = op_read ? RSPOP_READ : RSPOP_ATOMIC;
          end else begin
            result.has_rsp  = desc.ack_req;
            result.op       = RSPOP_ACK;
            result.syndrome = {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID};
          end

          if (wqe_needed) begin
            next.rq_ci          = cur.rq_ci + 1'b1;
            result.consumes_wqe = 1'b1;
          end

          if (op_send) begin
            result.place_send = (desc.pay_len != '0);
            result.need_rwqe  = 1'b1;
            result.position   = cur.recv_offset;
            result.need_cqe   = op_last || op_only;
            result.imm_valid  = op_imm;
            result.byte_len   = offset_after;
            next.send_busy    = op_first || op_middle;
            next.recv_offset  = (op_first || op_middle) ? offset_after : '0;
          end

          if (op_write) begin
            result.place_write  = (desc.pay_len != '0);
            result.need_rwqe    = op_imm;
            result.need_cqe     = op_imm;
            result.cqe_rdma_imm = 1'b1;
            result.imm_valid    = op_imm;
            result.byte_len     = offset_after;
            result.position     = cur.recv_offset;
            if (op_first || op_only) begin
              result.va   = desc.va;
              result.rkey = desc.rkey;
            end else begin
              result.va   = cur.write_va;
              result.rkey = cur.write_rkey;
            end
            next.write_busy  = op_first || op_middle;
            next.recv_offset = (op_first || op_middle) ? offset_after : '0;
            if (op_first) begin
              next.write_va        = desc.va;
              next.write_rkey      = desc.rkey;
              next.write_remaining = desc.dma_len - 32'(desc.pay_len);
            end else begin
              next.write_remaining = remaining_after;
            end
          end
        end
        default: ;
      endcase
    end

    // A QP in Error completes its posted receive WQEs with a flush error, one
    // per pass. A MODIFY, an RQ doorbell or a flush step does one and queues
    // a flush step for the next. The WQE of a Send cut in mid-message goes
    // first. Its entry consumes nothing, so it is dropped if it is poisoned,
    // because the error that poisons it also completes that WQE.
    flush_pass = (item.is_flush || (item.is_slice && item.cmd.op == SLICE_MODIFY) ||
                  (!item.is_slice && item.rx.kind == RX_RQ_DB)) && next.state == QPS_ERR;
    if (flush_pass && next.send_busy) begin
      next.send_busy   = 1'b0;
      next.recv_offset = '0;
      write_slice      = 1'b1;
    end
    if (flush_pass && cur.send_busy && !slot_stopped_by_entry) begin
      result_valid        = 1'b1;
      result.slot         = item.is_slice ? item.cmd.slot : item.rx.slot;
      result.flush        = 1'b1;
      result.need_rwqe    = 1'b1;
      result.need_cqe     = 1'b1;
      result.consumes_wqe = 1'b0;
      result.free_rxb     = 1'b0;
      result.rq_base      = next.rq_base;
      result.wqe_index    = cut_index;
      result.rwqe_offset  = cut_offset;
      flush_step          = (next.rq_ci != next.rq_pi);
    end else if (flush_pass && next.rq_ci != next.rq_pi) begin
      result_valid        = 1'b1;
      result.slot         = item.is_slice ? item.cmd.slot : item.rx.slot;
      result.flush        = 1'b1;
      result.need_rwqe    = 1'b1;
      result.need_cqe     = 1'b1;
      result.consumes_wqe = 1'b1;
      result.free_rxb     = 1'b0;
      result.rq_base      = next.rq_base;
      result.wqe_index    = next.rq_ci;
      result.rwqe_offset  = 32'(next.rq_ci & wqe_mask) << (6 + next.rq_log_stride);
      flush_step          = (next.rq_ci + 1'b1 != next.rq_pi);
      next.rq_ci          = next.rq_ci + 1'b1;
      write_slice         = 1'b1;
    end
  end


  // The write VA of the next packet: S2 adds the low word and S3 carries
  // into the high word.
  assign va_advance = !item.is_slice && item.rx.kind == RX_PKT && outcome == OUT_ACCEPT &&
      op_write && (op_first || op_middle);

endmodule
