// =============================================================================
// nr_rdat.sv
// Response ordering, Read and Atomic execution
// =============================================================================

module nr_rdat
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rsp_op_t = nr_rsp_op_t,
    parameter type tx_desc_t = nr_tx_desc_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Only the context base is used, for the Read/Atomic ring
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t csr,
    // verilator lint_on UNUSEDSIGNAL

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    // Only the operation, slot, state and ring head are used here
    // verilator lint_off UNUSEDSIGNAL
    input  slice_req_t slice_req,
    // verilator lint_on UNUSEDSIGNAL
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Response obligations from nr_rsp
    input  logic    rsp_op_valid,
    output logic    rsp_op_ready,
    input  rsp_op_t rsp_op,

    // QP error raised through nr_rsp
    output logic       qp_error_valid,
    input  logic       qp_error_ready,
    output nr_uevent_t qp_error,

    // ACK lane to nr_pkt
    output logic     tx_ack_desc_valid,
    input  logic     tx_ack_desc_ready,
    output tx_desc_t tx_ack_desc,

    // Response lane to nr_pkt
    output logic     tx_rsp_desc_valid,
    input  logic     tx_rsp_desc_ready,
    output tx_desc_t tx_rsp_desc,
    output logic     tx_rsp_data_valid,
    input  logic     tx_rsp_data_ready,
    output nr_beat_t tx_rsp_data,
    output logic     tx_rsp_data_whole,

    // Read source translation and reads
    output logic            read_xlat_req_valid,
    input  logic            read_xlat_req_ready,
    output nr_xlat_req_t    read_xlat_req,
    input  logic            read_xlat_rsp_valid,
    output logic            read_xlat_rsp_ready,
    input  nr_xlat_rsp_t    read_xlat_rsp,
    output nr_xlat_release_t read_xlat_release,
    output logic            read_rd_req_valid,
    input  logic            read_rd_req_ready,
    output nr_dma_rd_req_t  read_rd_req,
    input  logic            read_rd_data_valid,
    output logic            read_rd_data_ready,
    input  nr_dma_rd_data_t read_rd_data,

    // Atomics
    output logic               atomic_req_valid,
    input  logic               atomic_req_ready,
    output nr_dma_atomic_req_t atomic_req,
    input  logic               atomic_rsp_valid,
    output logic               atomic_rsp_ready,
    input  nr_dma_atomic_rsp_t atomic_rsp,

    // Read/Atomic ring in the host image
    output logic            ring_rd_req_valid,
    input  logic            ring_rd_req_ready,
    output nr_dma_rd_req_t  ring_rd_req,
    input  logic            ring_rd_data_valid,
    output logic            ring_rd_data_ready,
    input  nr_dma_rd_data_t ring_rd_data,
    output logic            ring_wr_req_valid,
    input  logic            ring_wr_req_ready,
    output nr_dma_wr_req_t  ring_wr_req,
    output logic            ring_wr_data_valid,
    input  logic            ring_wr_data_ready,
    output nr_dma_wr_data_t ring_wr_data,
    input  logic            ring_wr_done_valid,
    input  nr_dma_wr_done_t ring_wr_done,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingWrites = 4;
  localparam int unsigned PoolEntries = Cfg.rdat_entries;
  localparam int unsigned PoolIndexW = $clog2(PoolEntries);

  // ---------------------------------------------------------------------------
  // Slice port
  // ---------------------------------------------------------------------------

  // The ring indices live in the nr_rsp slice, which returns them, so a READ
  // here returns an empty image one cycle later.
  logic                    slice_ready_q;
  logic     [NumSlots-1:0] stopped_q;
  logic     [NumSlots-1:0] failed_q;
  logic                    slice_restart;
  logic                    slice_cancel;
  logic     [NumSlots-1:0] cancel_q;
  logic     [NumSlots-1:0] closing_q;
  logic     [NumSlots-1:0] pool_held_q;
  logic     [NumSlots-1:0] ring_held_q;
  logic     [NumSlots-1:0] discard;
  logic                    slice_rsp_valid_q;
  nr_slot_t                slice_rsp_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_ready_q     <= 1'b0;
      slice_rsp_valid_q <= 1'b0;
      slice_rsp_slot_q  <= '0;
    end else begin
      slice_ready_q     <= 1'b1;
      slice_rsp_valid_q <= slice_req_valid && slice_req.op == SLICE_READ;
      slice_rsp_slot_q  <= slice_req.slot;
    end
  end

  assign slice_req_ready = slice_ready_q;
  assign slice_rsp_valid = slice_rsp_valid_q;

  always_comb begin
    slice_rsp      = '0;
    slice_rsp.slot = slice_rsp_slot_q;
  end

  // A move to SQ Error, Error or Reset cancels the QP's work. A load, a free
  // or the move from Reset to Init starts the slot afresh. A QP that has
  // already answered a request with a fatal NAK, its own or one of nr_rsp,
  // keeps the responses ahead of that NAK on a move to an error state,
  // because the requester completes those requests before the NAK.
  logic slice_state;
  logic slice_error;
  logic slice_keep;

  assign slice_state = slice_req_valid && slice_req.op == SLICE_MODIFY &&
      slice_req.mask[ATTR_STATE];
  assign slice_error = slice_req.qpc.attr.state == 8'(QPS_SQE) ||
      slice_req.qpc.attr.state == 8'(QPS_ERR);
  assign slice_keep = closing_q[slice_req.slot[SlotIndexW-1:0]] ||
      (stopped_q[slice_req.slot[SlotIndexW-1:0]] && !failed_q[slice_req.slot[SlotIndexW-1:0]]);
  assign slice_cancel = slice_state && ((slice_error && !slice_keep) ||
      slice_req.qpc.attr.state == 8'(QPS_RESET));
  assign slice_restart = slice_req_valid && (slice_req.op == SLICE_FILL ||
      slice_req.op == SLICE_FREE || (slice_state && slice_req.qpc.attr.state == 8'(QPS_INIT)));


  // ---------------------------------------------------------------------------
  // Intake
  // ---------------------------------------------------------------------------

  // An ACK or NAK of a QP with nothing queued goes to the ACK lane. Anything
  // else joins the response queue behind the QP's earlier obligations.
  logic     [NumSlots-1:0] queued_q;
  logic     [NumSlots-1:0] ack_held_q;
  logic                    op_plain;
  logic                    op_direct;
  logic                    queue_push_ready;
  logic                    pend_valid_q;
  tx_desc_t                pend_q;
  logic                    pend_is_ack_q;
  logic                    out_valid_q;
  tx_desc_t                out_q;
  logic                    pend_to_out;
  logic                    pend_merge;
  logic                    pend_load;
  logic                    rsp_fire;
  logic                    new_is_ack;
  tx_desc_t                new_desc;

  logic                    op_discard;
  logic                    op_fatal;

  // A QP stopped by a NAK for too many Reads and Atomics sends nothing more
  assign op_plain = (rsp_op.op == RSPOP_ACK) || (rsp_op.op == RSPOP_NAK);
  assign op_fatal = (rsp_op.op == RSPOP_NAK) && rsp_op.syndrome[6:5] == AETH_TYPE_NAK &&
      (rsp_op.syndrome[4:0] == NAK_INVALID_REQUEST || rsp_op.syndrome[4:0] == NAK_REMOTE_ACCESS ||
       rsp_op.syndrome[4:0] == NAK_REMOTE_OP);
  assign op_direct = op_plain && !queued_q[rsp_op.slot[SlotIndexW-1:0]];
  assign op_discard = op_direct && stopped_q[rsp_op.slot[SlotIndexW-1:0]];
  assign new_is_ack = (rsp_op.op == RSPOP_ACK);

  assign pend_to_out = pend_valid_q && (!out_valid_q || tx_ack_desc_ready);
  assign pend_merge  = op_direct && !op_discard && new_is_ack && pend_valid_q && !pend_to_out &&
      pend_is_ack_q && (pend_q.slot == rsp_op.slot);
  assign pend_load = op_direct && !op_discard && (!pend_valid_q || pend_to_out);

  assign rsp_op_ready = op_discard ? 1'b1 :
      op_direct ? (pend_merge || pend_load) : queue_push_ready;
  assign rsp_fire = rsp_op_valid && rsp_op_ready;

  always_comb begin
    new_desc          = '0;
    new_desc.slot     = rsp_op.slot;
    new_desc.opcode   = OP_ACK;
    new_desc.psn      = rsp_op.psn;
    new_desc.syndrome = rsp_op.syndrome;
    new_desc.msn      = rsp_op.msn;
  end

  // ---------------------------------------------------------------------------
  // ACK lane
  // ---------------------------------------------------------------------------

  // Consecutive ACKs of a QP merge in the pending register, never in the
  // output register, because the lane holds its payload once valid.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q  <= 1'b0;
      pend_is_ack_q <= 1'b0;
      out_valid_q   <= 1'b0;
    end else begin
      if (pend_to_out) begin
        out_valid_q <= 1'b1;
      end else if (tx_ack_desc_ready) begin
        out_valid_q <= 1'b0;
      end
      if (rsp_op_valid && pend_load) begin
        pend_valid_q  <= 1'b1;
        pend_is_ack_q <= new_is_ack;
      end else if (pend_to_out) begin
        pend_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pend_to_out) begin
      out_q <= pend_q;
    end
    if (rsp_op_valid && (pend_load || pend_merge)) begin
      pend_q <= new_desc;
    end
  end

  assign tx_ack_desc_valid = out_valid_q;
  assign tx_ack_desc       = out_q;

  // ---------------------------------------------------------------------------
  // Stopped QPs
  // ---------------------------------------------------------------------------

  logic             stop_valid;
  logic             stop_ready;
  nr_slot_t         stop_slot;
  nr_qpn_t          stop_qpn;
  nr_uevent_t       stop_event;
  logic             stop_failed;
  // The FIFO's own ready covers its occupancy
  // verilator lint_off UNUSEDSIGNAL
  logic       [1:0] stop_count;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    stop_event      = '0;
    stop_event.kind = UEV_QP_ERROR;
    stop_event.slot = stop_slot;
    stop_event.qpn  = stop_qpn;
  end

  nr_fifo #(
      .T    (nr_uevent_t),
      .Depth(2)
  ) u_stop (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(stop_valid),
      .push_ready(stop_ready),
      .push_data (stop_event),
      .pop_valid (qp_error_valid),
      .pop_ready (qp_error_ready),
      .pop_data  (qp_error),
      .count     (stop_count)
  );

  // A QP stopped by a failed Read or Atomic also discards the responses
  // already queued behind it. One stopped by its limit still sends them.
  // A cancelled QP is stopped and failed until it restarts. Its entries that
  // are still in the pool then stay cancelled, and the next obligation of the
  // slot waits in execution until the last of them has been freed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= '0;
      failed_q  <= '0;
      cancel_q  <= '0;
      closing_q <= '0;
    end else begin
      cancel_q <= cancel_q & pool_held_q;
      if (rsp_fire && op_fatal) begin
        closing_q[rsp_op.slot[SlotIndexW-1:0]] <= 1'b1;
      end
      if (slice_restart) begin
        stopped_q[slice_req.slot[SlotIndexW-1:0]] <= 1'b0;
        failed_q[slice_req.slot[SlotIndexW-1:0]]  <= 1'b0;
        closing_q[slice_req.slot[SlotIndexW-1:0]] <= 1'b0;
      end
      if (slice_cancel) begin
        stopped_q[slice_req.slot[SlotIndexW-1:0]] <= 1'b1;
        failed_q[slice_req.slot[SlotIndexW-1:0]]  <= 1'b1;
        cancel_q[slice_req.slot[SlotIndexW-1:0]]  <= 1'b1;
      end
      if (stop_valid) begin
        stopped_q[stop_slot[SlotIndexW-1:0]] <= 1'b1;
        if (stop_failed) begin
          failed_q[stop_slot[SlotIndexW-1:0]] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read and Atomic execution
  // ---------------------------------------------------------------------------

  logic                            queue_push;
  logic           [  QueueDepth:0] exec_live_valid;
  nr_slot_t       [  QueueDepth:0] exec_live_slot;
  logic                            alloc_valid;
  nr_slot_t                        alloc_slot;
  logic           [PoolIndexW-1:0] alloc_index;
  logic                            alloc_ring;
  logic                            retire_valid;
  nr_slot_t                        retire_slot;
  logic           [PoolIndexW-1:0] retire_index;
  logic                            free_valid;
  nr_slot_t                        free_slot;
  logic           [PoolIndexW-1:0] free_index;
  logic                            tail_load_valid;
  logic           [           4:0] tail_load_value;
  logic                            ring_push_valid;
  logic                            ring_push_ready;
  nr_qpn_t                         ring_push_qpn;
  logic           [           3:0] ring_push_index;
  nr_ring_entry_t                  ring_push_entry;
  logic           [PoolIndexW-1:0] ring_push_pool;
  logic                            ring_done_valid;
  logic           [PoolIndexW-1:0] ring_done_pool;
  logic                            lookup_valid;
  nr_qpn_t                         lookup_qpn;
  nr_psn_t                         lookup_psn;
  logic           [           3:0] lookup_head;
  logic           [           4:0] lookup_count;
  logic                            lookup_done;
  logic                            lookup_found;
  logic           [          63:0] lookup_value;

  assign queue_push = rsp_fire && !op_direct;
  assign discard    = failed_q | cancel_q;

  // A load or a move to Reset puts the QP's Read/Atomic numbering where
  // nr_rsp puts it, with nothing outstanding
  assign tail_load_valid = slice_req_valid && (slice_req.op == SLICE_FILL ||
      (slice_req.op == SLICE_MODIFY && slice_req.mask[ATTR_STATE] &&
       slice_req.qpc.attr.state == 8'(QPS_RESET)));
  assign tail_load_value = (slice_req.op == SLICE_FILL) ? slice_req.qpc.dyn.ring_head[4:0] : '0;

  nr_rdat_ring #(
      .Depth  (RingDepth),
      .Writes (RingWrites),
      .Entries(PoolEntries)
  ) u_ring (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_base          (csr.ctx_base),
      .push_valid        (ring_push_valid),
      .push_ready        (ring_push_ready),
      .push_qpn          (ring_push_qpn),
      .push_index        (ring_push_index),
      .push_entry        (ring_push_entry),
      .push_pool         (ring_push_pool),
      .lookup_valid      (lookup_valid),
      .lookup_qpn        (lookup_qpn),
      .lookup_psn        (lookup_psn),
      .lookup_head       (lookup_head),
      .lookup_count      (lookup_count),
      .lookup_done       (lookup_done),
      .lookup_found      (lookup_found),
      .lookup_value      (lookup_value),
      .ring_rd_req_valid (ring_rd_req_valid),
      .ring_rd_req_ready (ring_rd_req_ready),
      .ring_rd_req       (ring_rd_req),
      .ring_rd_data_valid(ring_rd_data_valid),
      .ring_rd_data_ready(ring_rd_data_ready),
      .ring_rd_data      (ring_rd_data),
      .ring_wr_req_valid (ring_wr_req_valid),
      .ring_wr_req_ready (ring_wr_req_ready),
      .ring_wr_req       (ring_wr_req),
      .ring_wr_data_valid(ring_wr_data_valid),
      .ring_wr_data_ready(ring_wr_data_ready),
      .ring_wr_data      (ring_wr_data),
      .ring_wr_done_valid(ring_wr_done_valid),
      .ring_wr_done      (ring_wr_done),
      .retire_valid      (ring_done_valid),
      .retire_pool       (ring_done_pool)
  );

  nr_rdat_exec #(
      .Cfg       (Cfg),
      .QueueDepth(QueueDepth),
      .rsp_op_t  (rsp_op_t),
      .tx_desc_t (tx_desc_t)
  ) u_exec (
      .clk                (clk),
      .rst_n              (rst_n),
      .push_valid         (queue_push),
      .push_ready         (queue_push_ready),
      .push_op            (rsp_op),
      .ack_held           (ack_held_q),
      .stopped            (stopped_q),
      .failed             (discard),
      .cancel             (cancel_q),
      .cancel_valid       (slice_cancel),
      .cancel_slot        (slice_req.slot),
      .ring_held          (ring_held_q),
      .tail_load_valid    (tail_load_valid),
      .tail_load_slot     (slice_req.slot),
      .tail_load_value    (tail_load_value),
      .stop_valid         (stop_valid),
      .stop_ready         (stop_ready),
      .stop_slot          (stop_slot),
      .stop_qpn           (stop_qpn),
      .stop_failed        (stop_failed),
      .ring_push_valid    (ring_push_valid),
      .ring_push_ready    (ring_push_ready),
      .ring_push_qpn      (ring_push_qpn),
      .ring_push_index    (ring_push_index),
      .ring_push_entry    (ring_push_entry),
      .ring_push_pool     (ring_push_pool),
      .ring_done_valid    (ring_done_valid),
      .ring_done_pool     (ring_done_pool),
      .lookup_valid       (lookup_valid),
      .lookup_qpn         (lookup_qpn),
      .lookup_psn         (lookup_psn),
      .lookup_head        (lookup_head),
      .lookup_count       (lookup_count),
      .lookup_done        (lookup_done),
      .lookup_found       (lookup_found),
      .lookup_value       (lookup_value),
      .tx_rsp_desc_valid  (tx_rsp_desc_valid),
      .tx_rsp_desc_ready  (tx_rsp_desc_ready),
      .tx_rsp_desc        (tx_rsp_desc),
      .tx_rsp_data_valid  (tx_rsp_data_valid),
      .tx_rsp_data_ready  (tx_rsp_data_ready),
      .tx_rsp_data        (tx_rsp_data),
      .tx_rsp_data_whole  (tx_rsp_data_whole),
      .read_xlat_req_valid(read_xlat_req_valid),
      .read_xlat_req_ready(read_xlat_req_ready),
      .read_xlat_req      (read_xlat_req),
      .read_xlat_rsp_valid(read_xlat_rsp_valid),
      .read_xlat_rsp_ready(read_xlat_rsp_ready),
      .read_xlat_rsp      (read_xlat_rsp),
      .read_xlat_release  (read_xlat_release),
      .read_rd_req_valid  (read_rd_req_valid),
      .read_rd_req_ready  (read_rd_req_ready),
      .read_rd_req        (read_rd_req),
      .read_rd_data_valid (read_rd_data_valid),
      .read_rd_data_ready (read_rd_data_ready),
      .read_rd_data       (read_rd_data),
      .atomic_req_valid   (atomic_req_valid),
      .atomic_req_ready   (atomic_req_ready),
      .atomic_req         (atomic_req),
      .atomic_rsp_valid   (atomic_rsp_valid),
      .atomic_rsp_ready   (atomic_rsp_ready),
      .atomic_rsp         (atomic_rsp),
      .live_valid         (exec_live_valid),
      .live_slot          (exec_live_slot),
      .alloc_valid        (alloc_valid),
      .alloc_slot         (alloc_slot),
      .alloc_index        (alloc_index),
      .alloc_ring         (alloc_ring),
      .retire_valid       (retire_valid),
      .retire_slot        (retire_slot),
      .retire_index       (retire_index),
      .free_valid         (free_valid),
      .free_slot          (free_slot),
      .free_index         (free_index)
  );

  // ---------------------------------------------------------------------------
  // Queued and held slots
  // ---------------------------------------------------------------------------

  // Two copies of the pool entry last allocated to each slot, one read when
  // an entry's last response leaves and one when an entry is freed. The
  // entry is the slot's last one when the copy matches. An allocation in the
  // read cycle is not yet in the copy, so it blocks the release. A third RAM
  // keeps the slot's last new Read or Atomic, whose release frees the ring.
  logic     [PoolIndexW-1:0] last_sent;
  logic     [PoolIndexW-1:0] last_freed;
  logic     [PoolIndexW-1:0] last_ring;
  logic                      ring_check_q;
  logic                      retire_check_q;
  nr_slot_t                  retire_slot_q;
  logic     [PoolIndexW-1:0] retire_index_q;
  logic                      free_check_q;
  nr_slot_t                  free_slot_q;
  logic     [PoolIndexW-1:0] free_index_q;
  logic                      retire_waiting;
  logic                      ack_out_fire;
  logic                      ack_out_last;
  logic     [  NumSlots-1:0] accept_onehot;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(PoolIndexW)
  ) u_last_sent (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid),
      .waddr(alloc_slot[SlotIndexW-1:0]),
      .wdata(alloc_index),
      .re   (retire_valid),
      .raddr(retire_slot[SlotIndexW-1:0]),
      .rdata(last_sent)
  );

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(PoolIndexW)
  ) u_last_freed (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid),
      .waddr(alloc_slot[SlotIndexW-1:0]),
      .wdata(alloc_index),
      .re   (free_valid),
      .raddr(free_slot[SlotIndexW-1:0]),
      .rdata(last_freed)
  );

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(PoolIndexW)
  ) u_last_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid && alloc_ring),
      .waddr(alloc_slot[SlotIndexW-1:0]),
      .wdata(alloc_index),
      .re   (free_valid),
      .raddr(free_slot[SlotIndexW-1:0]),
      .rdata(last_ring)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_check_q <= 1'b0;
      retire_slot_q  <= '0;
      retire_index_q <= '0;
      free_check_q   <= 1'b0;
      ring_check_q   <= 1'b0;
      free_slot_q    <= '0;
      free_index_q   <= '0;
    end else begin
      retire_check_q <= retire_valid && !(alloc_valid && alloc_slot == retire_slot);
      retire_slot_q  <= retire_slot;
      retire_index_q <= retire_index;
      free_check_q   <= free_valid && !(alloc_valid && alloc_slot == free_slot);
      ring_check_q   <= free_valid && !(alloc_valid && alloc_ring && alloc_slot == free_slot);
      free_slot_q    <= free_slot;
      free_index_q   <= free_index;
    end
  end

  // Obligations not yet in the pool also keep the slot queued
  always_comb begin
    retire_waiting = 1'b0;
    for (int i = 0; i <= QueueDepth; i++) begin
      if (exec_live_valid[i] && exec_live_slot[i] == retire_slot_q) begin
        retire_waiting = 1'b1;
      end
    end
  end

  assign ack_out_fire = out_valid_q && tx_ack_desc_ready;
  assign ack_out_last = !(pend_valid_q && pend_q.slot == out_q.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q    <= '0;
      ack_held_q  <= '0;
      pool_held_q <= '0;
      ring_held_q <= '0;
    end else begin
      if (retire_check_q && last_sent == retire_index_q && !retire_waiting) begin
        queued_q[retire_slot_q[SlotIndexW-1:0]] <= 1'b0;
      end
      if (queue_push) begin
        queued_q[rsp_op.slot[SlotIndexW-1:0]] <= 1'b1;
      end
      if (free_check_q && last_freed == free_index_q) begin
        pool_held_q[free_slot_q[SlotIndexW-1:0]] <= 1'b0;
      end
      if (alloc_valid) begin
        pool_held_q[alloc_slot[SlotIndexW-1:0]] <= 1'b1;
      end
      if (ring_check_q && last_ring == free_index_q) begin
        ring_held_q[free_slot_q[SlotIndexW-1:0]] <= 1'b0;
      end
      if (alloc_valid && alloc_ring) begin
        ring_held_q[alloc_slot[SlotIndexW-1:0]] <= 1'b1;
      end
      if (ack_out_fire && ack_out_last) begin
        ack_held_q[out_q.slot[SlotIndexW-1:0]] <= 1'b0;
      end
      if (rsp_op_valid && pend_load) begin
        ack_held_q[rsp_op.slot[SlotIndexW-1:0]] <= 1'b1;
      end
    end
  end

  always_comb begin
    accept_onehot = '0;
    if (rsp_fire) begin
      accept_onehot[rsp_op.slot[SlotIndexW-1:0]] = 1'b1;
    end
  end

  assign hold = queued_q | ack_held_q | pool_held_q | accept_onehot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  rsp_op_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_op_valid && !rsp_op_ready |=> rsp_op_valid && $stable(
      rsp_op
  ))
  else $error("nr_rdat rsp_op changed before it was accepted");

  ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_ack_desc_valid && !tx_ack_desc_ready |=> tx_ack_desc_valid && $stable(
      tx_ack_desc
  ))
  else $error("nr_rdat ACK lane changed under stall");

  merge_same_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_op_valid && pend_merge |-> pend_valid_q && pend_q.slot == rsp_op.slot)
  else $error("nr_rdat merged ACKs of two QPs");

  nr_psn_t merge_delta;
  assign merge_delta = rsp_op.psn - pend_q.psn;

  merge_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_op_valid && pend_merge |-> !merge_delta[PSN_W-1])
  else $error("nr_rdat merged an older ACK over a newer one");

  error_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qp_error_valid && !qp_error_ready |=> qp_error_valid && $stable(
      qp_error
  ))
  else $error("nr_rdat QP error changed before it was accepted");

  direct_not_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_rsp_desc_valid |-> !ack_held_q[tx_rsp_desc.slot[SlotIndexW-1:0]])
  else $error("nr_rdat response offered while an ACK of the QP waits");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
