// =============================================================================
// nr_cmd_uevent.sv
// Unit event intake, pending bits per slot
// =============================================================================

module nr_cmd_uevent
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg     = NR_CFG_DEFAULT,
    parameter int unsigned Sources = NUM_UEV_SRC
) (
    input logic clk,
    input logic rst_n,

    // Unit events, one taken per cycle
    input  logic       [Sources-1:0] uevent_valid,
    output logic       [Sources-1:0] uevent_ready,
    input  nr_uevent_t [Sources-1:0] uevent,

    // QP jobs for the executor, and the way back for one that met a busy set
    output logic       job_valid,
    input  logic       job_take,
    output nr_uevent_t job,
    input  logic       requeue,
    input  nr_uevent_t requeue_data,

    // Moves to SQ Error or Error, and to Reset, from the executor
    output logic     flush_arm_ready,
    input  logic     flush_arm_valid,
    input  nr_lqpn_t flush_arm_qpn,
    input  nr_idx_t  flush_arm_last,
    input  logic     flush_arm_unfetched,
    input  logic     flush_drop_valid,
    input  nr_lqpn_t flush_drop_qpn,

    // Send completions done in nr_cq, and its write progress
    input logic            [1:0] sq_done_valid,
    input nr_lqpn_t        [1:0] sq_done_qpn,
    input nr_idx_t         [1:0] sq_done_index,
    input nr_cq_progress_t       cq_progress,

    // Events that need no command go straight to the event FIFO
    output logic        direct_valid,
    input  logic        direct_ready,
    output nr_event_e   direct_type,
    output logic [23:0] direct_id
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned CountW = $clog2(NumSlots + 1);
  localparam int unsigned DirectDepth = 4;

  typedef struct packed {
    nr_event_e   kind;
    logic [23:0] id;
  } direct_t;

  typedef enum logic [1:0] {
    TICKET_IDLE,
    TICKET_SLOT,
    TICKET_QPN,
    TICKET_READY
  } ticket_e;

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  logic       [                        Sources-1:0] grant;
  logic       [(Sources > 1 ? $clog2(Sources) : 1)-1:0] grant_index;
  nr_uevent_t                                       granted;
  logic                                             granted_qp;
  logic                                             accept;
  logic                                             direct_space;
  logic                                             direct_push;
  direct_t                                          direct_in;
  direct_t                                          direct_out;
  logic       [          $clog2(DirectDepth+1)-1:0] unused_direct_count;

  logic     flush_watched;
  logic     flush_done_valid;
  logic     flush_done_push;
  nr_lqpn_t flush_done_qpn;

  assign granted    = uevent[grant_index];
  assign granted_qp = (granted.kind == UEV_QP_ERROR) || (granted.kind == UEV_RETRY_EXC) ||
      (granted.kind == UEV_MIG_REQ);

  // A QP job is always taken, because its slot has a place in the ticket
  // ring. A put-back takes the RAM write ports for its cycle. A released
  // flush done takes the direct queue ahead of unit events.
  assign accept = (uevent_valid != '0) && !requeue &&
      (granted_qp || (direct_space && !flush_done_valid));
  assign uevent_ready = accept ? grant : '0;

  // ---------------------------------------------------------------------------
  // Flush done
  // ---------------------------------------------------------------------------

  nr_cmd_flush u_flush (
      .clk         (clk),
      .rst_n       (rst_n),
      .arm_ready   (flush_arm_ready),
      .arm_valid   (flush_arm_valid),
      .arm_qpn     (flush_arm_qpn),
      .arm_last    (flush_arm_last),
      .arm_unfetched(flush_arm_unfetched),
      .drop_valid  (flush_drop_valid),
      .drop_qpn    (flush_drop_qpn),
      .held_valid  (accept && granted.kind == UEV_FLUSH_DONE),
      .held_qpn    (granted.qpn[LQPN_W-1:0]),
      .held_watched(flush_watched),
      .cqe_valid   (sq_done_valid),
      .cqe_qpn     (sq_done_qpn),
      .cqe_index   (sq_done_index),
      .cq_progress (cq_progress),
      .done_valid  (flush_done_valid),
      .done_ready  (flush_done_push),
      .done_qpn    (flush_done_qpn)
  );

  assign flush_done_push = flush_done_valid && direct_space;

  nr_rr_arb #(
      .Width(Sources)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (uevent_valid),
      .advance    (accept),
      .grant      (grant),
      .grant_index(grant_index)
  );

  // ---------------------------------------------------------------------------
  // Direct events
  // ---------------------------------------------------------------------------

  always_comb begin
    direct_in.id = granted.qpn;
    if (flush_done_valid) begin
      direct_in.kind = EV_FLUSH_DONE;
      direct_in.id   = 24'(flush_done_qpn);
    end else begin
      unique case (granted.kind)
        UEV_SQ_DRAINED: direct_in.kind = EV_SQ_DRAINED;
        UEV_FLUSH_DONE: direct_in.kind = EV_FLUSH_DONE;
        UEV_CQ_OVERRUN, UEV_CQE_WR_ERR: begin
          direct_in.kind = EV_CQ_ERROR;
          direct_in.id   = 24'(granted.cqn);
        end
        UEV_CTX_WR_ERR: direct_in.kind = EV_DEV_FATAL;
        default:        direct_in.kind = EV_QP_ERROR;
      endcase
    end
  end

  // A flush done of a watched QP waits for its last flush completion
  assign direct_push = flush_done_push ||
      (accept && !granted_qp && !(granted.kind == UEV_FLUSH_DONE && flush_watched));

  nr_fifo #(
      .T    (direct_t),
      .Depth(DirectDepth)
  ) u_direct (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(direct_push),
      .push_ready(direct_space),
      .push_data (direct_in),
      .pop_valid (direct_valid),
      .pop_ready (direct_ready),
      .pop_data  (direct_out),
      .count     (unused_direct_count)
  );

  assign direct_type = direct_out.kind;
  assign direct_id   = direct_out.id;

  // ---------------------------------------------------------------------------
  // Pending bits and the ticket ring
  // ---------------------------------------------------------------------------

  // A slot enters the ring when its first event arrives. Later events of the
  // slot only set their bit, so the ring never holds a slot twice and the
  // units never wait on the executor.
  logic                    qp_push;
  nr_uevent_t              qp_in;
  logic     [NumSlots-1:0] error_q;
  logic     [NumSlots-1:0] retry_q;
  logic     [NumSlots-1:0] migrate_q;
  logic                    slot_pending;
  logic     [  CountW-1:0] count_q;
  nr_slot_t                write_ptr_q;
  nr_slot_t                read_ptr_q;
  ticket_e                 ticket_q;
  nr_slot_t                ticket_slot_q;
  nr_lqpn_t                ticket_qpn_q;
  nr_slot_t                ring_slot;
  nr_lqpn_t                stored_qpn;
  logic                    ring_read;
  logic                    ring_write;
  logic                    unused_cqn;

  assign qp_push      = requeue || (accept && granted_qp);
  assign qp_in        = requeue ? requeue_data : granted;
  assign slot_pending = (error_q[qp_in.slot] || retry_q[qp_in.slot] || migrate_q[qp_in.slot]) &&
      !(job_take && ticket_slot_q == qp_in.slot);
  assign ring_write   = qp_push && !slot_pending;
  assign ring_read    = (ticket_q == TICKET_IDLE) && (count_q != '0);
  assign unused_cqn   = ^qp_in.cqn;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(SLOT_W)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (ring_write),
      .waddr(write_ptr_q),
      .wdata(qp_in.slot),
      .re   (ring_read),
      .raddr(read_ptr_q),
      .rdata(ring_slot)
  );

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(LQPN_W)
  ) u_qpn (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (ring_write),
      .waddr(qp_in.slot),
      .wdata(qp_in.qpn[LQPN_W-1:0]),
      .re   (ticket_q == TICKET_SLOT),
      .raddr(ring_slot),
      .rdata(stored_qpn)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q       <= '0;
      retry_q       <= '0;
      migrate_q     <= '0;
      count_q       <= '0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      ticket_q      <= TICKET_IDLE;
      ticket_slot_q <= '0;
      ticket_qpn_q  <= '0;
    end else begin
      if (job_take) begin
        error_q[ticket_slot_q]   <= 1'b0;
        retry_q[ticket_slot_q]   <= 1'b0;
        migrate_q[ticket_slot_q] <= 1'b0;
      end
      if (qp_push) begin
        unique case (qp_in.kind)
          UEV_QP_ERROR:  error_q[qp_in.slot] <= 1'b1;
          UEV_RETRY_EXC: retry_q[qp_in.slot] <= 1'b1;
          default:       migrate_q[qp_in.slot] <= 1'b1;
        endcase
      end

      if (ring_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ring_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (ring_write && !ring_read) begin
        count_q <= count_q + 1'b1;
      end else if (!ring_write && ring_read) begin
        count_q <= count_q - 1'b1;
      end

      unique case (ticket_q)
        TICKET_IDLE: begin
          if (ring_read) ticket_q <= TICKET_SLOT;
        end
        TICKET_SLOT: begin
          ticket_slot_q <= ring_slot;
          ticket_q      <= TICKET_QPN;
        end
        TICKET_QPN: begin
          ticket_qpn_q <= stored_qpn;
          ticket_q     <= TICKET_READY;
        end
        TICKET_READY: begin
          if (job_take) ticket_q <= TICKET_IDLE;
        end
        default: ticket_q <= TICKET_IDLE;
      endcase
    end
  end

  // An error beats a retry run-out, so a QP with both is moved to Error
  // without a migration. A run-out beats the peer's migration request,
  // because it migrates an Armed QP as well.
  assign job_valid = (ticket_q == TICKET_READY);

  always_comb begin
    job      = '0;
    job.kind = error_q[ticket_slot_q] ? UEV_QP_ERROR :
        retry_q[ticket_slot_q] ? UEV_RETRY_EXC : UEV_MIG_REQ;
    job.slot = ticket_slot_q;
    job.qpn  = QPN_W'(ticket_qpn_q);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A later event of a pending slot is merged, which is right only while the
  // slot still holds the same QP. The units hold a slot while its error is
  // outstanding, and this shadow copy checks it in simulation.
  nr_lqpn_t shadow_qpn[NumSlots];

  always_ff @(posedge clk) begin
    if (rst_n && ring_write) shadow_qpn[qp_in.slot] <= qp_in.qpn[LQPN_W-1:0];
  end

  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  merged_same_qp :
  assert property (@(posedge clk) disable iff (!rst_n)
      qp_push && slot_pending |-> shadow_qpn[qp_in.slot] == qp_in.qpn[LQPN_W-1:0])
  else $error("nr_cmd_uevent slot %0d has events of two QPs", qp_in.slot);

  ring_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_write |-> count_q < CountW'(NumSlots) || ring_read)
  else $error("nr_cmd_uevent ticket ring overflow");

  job_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid |-> error_q[ticket_slot_q] || retry_q[ticket_slot_q] || migrate_q[ticket_slot_q])
  else $error("nr_cmd_uevent job for a slot with no pending event");

  take_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> job_valid)
  else $error("nr_cmd_uevent job taken while none is offered");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
