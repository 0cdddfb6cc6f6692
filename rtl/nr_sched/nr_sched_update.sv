// =============================================================================
// nr_sched_update.sv
// Scheduler slice update pipeline
// =============================================================================

module nr_sched_update
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots    = 2048,
    parameter type         op_t        = logic,
    parameter type         grant_ret_t = nr_grant_ret_t,
    parameter type         wake_t      = nr_wake_t,
    parameter type         slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Event heads, highest priority first
    input  logic              op_valid,
    output logic              op_pop,
    input  op_t               op_head,
    input  logic              ret_valid,
    output logic              ret_pop,
    input  grant_ret_t        ret_head,
    input  logic              wake_valid,
    output logic              wake_pop,
    input  wake_t             wake_head,
    input  logic              lookup_valid,
    output logic              lookup_pop,
    // The slot names the QP from here on, not the QPN
    // verilator lint_off UNUSEDSIGNAL
    input  nr_db_lookup_rsp_t lookup_head,
    // verilator lint_on UNUSEDSIGNAL
    input  logic              recwake_valid,
    output logic              recwake_pop,
    input  nr_slot_t          recwake_slot,
    input  logic              due_valid,
    output logic              due_pop,
    input  nr_slot_t          due_slot,

    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Phase of the slot in the second stage
    output logic            u1_valid,
    output nr_slot_t        u1_slot,
    output logic            u1_tracked,
    input  nr_sched_phase_e phase,
    output logic            phase_we,
    output nr_sched_phase_e phase_new,

    output logic       append_valid,
    output logic [4:0] append_list,

    // A listed QP moved to SQ Error or Error, and the SL of its list
    output logic       exempt_valid,
    output logic [3:0] exempt_sl,

    output logic                 row_wr_valid,
    output nr_idx_t              row_wr_pi,
    output nr_sched_mode_e       row_wr_mode,
    output logic           [5:0] row_wr_rate,
    output logic           [3:0] row_wr_sl,
    output logic                 mode_wr_valid,
    output nr_sched_mode_e       mode_wr,

    output logic        return_valid,
    output logic        return_clear,
    output logic        return_run,
    output logic [ 3:0] return_sl,
    output logic [ 5:0] return_rate,
    output logic [31:0] return_left,

    output logic record_wake
);

  localparam logic [4:0] RecordList = 5'd16;
  localparam logic [4:0] RestartList = 5'd17;

  // A refusal for want of records can be reported after the wake that
  // freed them. A QP refused within this many cycles of a record wake is
  // queued again at once rather than left waiting for the next wake.
  localparam int unsigned RecordWindow = 1023;

  typedef enum logic [1:0] {
    WAIT_CREDIT,
    WAIT_RECORD,
    WAIT_WINDOW,
    WAIT_RNR
  } wait_e;

  typedef struct packed {
    nr_idx_t    pi;
    nr_idx_t    returned;
    logic [3:0] sl;
    logic [5:0] rate;
    logic [2:0] state;
    logic       restart_pending;
    logic       credit_woken;
    logic       window_woken;
    logic       rnr_woken;
    logic       rnr_parked;
    logic       msg_open;
    wait_e      wait_kind;
  } slice_t;

  typedef enum logic [2:0] {
    EV_OP,
    EV_RET,
    EV_WAKE,
    EV_DB,
    EV_RECWAKE,
    EV_DUE
  } event_e;

  function automatic nr_sched_mode_e mode_of(logic [2:0] state);
    unique case (state)
      QPS_RTS:          return SCHED_RUN;
      QPS_SQE, QPS_ERR: return SCHED_FLUSH;
      default:          return SCHED_STOP;
    endcase
  endfunction

  // The grant side sees a QP in SQD as running while a paced message is
  // open, so the message finishes before the QP stops
  function automatic nr_sched_mode_e grant_mode_of(logic [2:0] state, logic open);
    return (state == QPS_SQD && open) ? SCHED_RUN : mode_of(state);
  endfunction

  // ---------------------------------------------------------------------------
  // Select and read
  // ---------------------------------------------------------------------------

  logic       sel_op;
  logic       sel_ret;
  logic       sel_wake;
  logic       sel_db;
  logic       sel_recwake;
  logic       sel_due;
  logic       u0_valid;
  event_e     u0_event;
  nr_slot_t   u0_slot;
  logic       u1_valid_q;
  event_e     u1_event_q;
  nr_slot_t   u1_slot_q;
  logic       u1_db_hit_q;
  logic       u1_db_wake_q;
  nr_idx_t    u1_pi_q;
  // The slot of each event is carried separately
  // verilator lint_off UNUSEDSIGNAL
  op_t        u1_op_q;
  grant_ret_t u1_ret_q;
  wake_t      u1_wake_q;
  // verilator lint_on UNUSEDSIGNAL

  assign sel_op      = op_valid;
  assign sel_ret     = !sel_op && ret_valid;
  assign sel_wake    = !sel_op && !sel_ret && wake_valid;
  assign sel_db      = !sel_op && !sel_ret && !sel_wake && lookup_valid;
  assign sel_recwake = !sel_op && !sel_ret && !sel_wake && !sel_db && recwake_valid;
  assign sel_due     = !sel_op && !sel_ret && !sel_wake && !sel_db && !sel_recwake && due_valid;

  assign op_pop      = sel_op;
  assign ret_pop     = sel_ret;
  assign wake_pop    = sel_wake;
  assign lookup_pop  = sel_db;
  assign recwake_pop = sel_recwake;
  assign due_pop     = sel_due;

  always_comb begin
    u0_valid = 1'b1;
    u0_event = EV_DUE;
    u0_slot  = due_slot;
    unique case (1'b1)
      sel_op: begin
        u0_event = EV_OP;
        u0_slot  = op_head.slot;
      end
      sel_ret: begin
        u0_event = EV_RET;
        u0_slot  = ret_head.slot;
      end
      sel_wake: begin
        u0_event = EV_WAKE;
        u0_slot  = wake_head.slot;
      end
      sel_db: begin
        u0_event = EV_DB;
        u0_slot  = lookup_head.slot;
      end
      sel_recwake: begin
        u0_event = EV_RECWAKE;
        u0_slot  = recwake_slot;
      end
      sel_due: begin
        u0_event = EV_DUE;
        u0_slot  = due_slot;
      end
      default: u0_valid = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q  <= 1'b0;
      u1_event_q  <= EV_DUE;
      u1_slot_q   <= '0;
      u1_db_hit_q <= 1'b0;
      u1_db_wake_q <= 1'b0;
    end else begin
      u1_valid_q <= u0_valid;
      if (u0_valid) begin
        u1_event_q <= u0_event;
        u1_slot_q  <= u0_slot;
      end
      if (sel_db) begin
        u1_db_hit_q  <= lookup_head.status == LOOKUP_HIT;
        u1_db_wake_q <= lookup_head.wake;
      end
    end
  end

  // Only hits carry a producer index for a slot. A deferred doorbell comes
  // back with the fill, and other statuses have no slot.
  always_ff @(posedge clk) begin
    if (sel_op) u1_op_q <= op_head;
    if (sel_ret) u1_ret_q <= ret_head;
    if (sel_wake) u1_wake_q <= wake_head;
    if (sel_db) u1_pi_q <= lookup_head.pi;
  end

  assign u1_valid = u1_valid_q;
  assign u1_slot = u1_slot_q;
  assign u1_tracked = (u1_event_q == EV_DB && u1_db_hit_q) ||
      (u1_event_q == EV_OP && u1_op_q.op == SLICE_FILL);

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
      .read_valid (u0_valid),
      .read_slot  (u0_slot),
      .slot       (u1_slot_q),
      .row        (row_in),
      .write_valid(row_we),
      .write_row  (row_out)
  );

  // ---------------------------------------------------------------------------
  // Second stage
  // ---------------------------------------------------------------------------

  logic           [9:0] record_recent_q;
  logic                 pi_wr_valid;
  logic                 path_wr_valid;
  logic                 open_wr_valid;
  nr_sched_mode_e       mode;
  nr_idx_t              db_pi;

  // A wake carries no index, so the slice keeps its own
  assign db_pi = u1_db_wake_q ? row_in.pi : u1_pi_q;

  always_comb begin
    logic  queue_now;
    logic  wait_now;
    wait_e wait_kind;

    row_out         = row_in;
    row_we          = 1'b0;
    append_valid    = 1'b0;
    append_list     = 5'(row_in.sl);
    phase_we        = 1'b0;
    phase_new       = PHASE_IDLE;
    pi_wr_valid     = 1'b0;
    mode_wr_valid   = 1'b0;
    path_wr_valid   = 1'b0;
    open_wr_valid   = 1'b0;
    record_wake     = 1'b0;
    slice_rsp_valid = 1'b0;
    slice_rsp       = '0;
    exempt_valid    = 1'b0;
    exempt_sl       = row_in.sl;
    return_valid    = 1'b0;
    return_clear    = 1'b0;
    queue_now       = 1'b0;
    wait_now        = 1'b0;
    wait_kind       = WAIT_CREDIT;
    mode            = mode_of(row_in.state);

    if (u1_valid_q) begin
      unique case (u1_event_q)
        EV_OP: begin
          unique case (u1_op_q.op)
            SLICE_FILL: begin
              row_we           = 1'b1;
              row_out          = '0;
              row_out.pi       = u1_op_q.pi;
              row_out.returned = u1_op_q.ci;
              row_out.sl       = u1_op_q.sl;
              row_out.rate     = u1_op_q.rate;
              row_out.state    = u1_op_q.state;
              pi_wr_valid      = 1'b1;
              mode_wr_valid    = 1'b1;
              return_valid     = 1'b1;
              return_clear     = 1'b1;
              append_list      = 5'(u1_op_q.sl);
              mode             = mode_of(u1_op_q.state);
              // A doorbell parked while the set was pinned arrives here,
              // unless the load was for inbound work and waits for a wake
              queue_now        = mode != SCHED_STOP && u1_op_q.pi != u1_op_q.ci &&
                  !u1_op_q.deferred;
            end
            SLICE_MODIFY: begin
              row_we = 1'b1;
              if (u1_op_q.set_path) begin
                row_out.sl   = u1_op_q.sl;
                row_out.rate = u1_op_q.rate;
              end
              if (u1_op_q.set_state) begin
                row_out.state = u1_op_q.state;
                if (u1_op_q.state != QPS_RTS && u1_op_q.state != QPS_SQD) begin
                  row_out.rnr_woken  = 1'b0;
                  row_out.rnr_parked = 1'b0;
                end
                if (u1_op_q.state == QPS_RESET) begin
                  row_out.pi       = '0;
                  row_out.returned = '0;
                  pi_wr_valid      = 1'b1;
                end
              end
              mode_wr_valid = u1_op_q.set_state;
              path_wr_valid = u1_op_q.set_path;
              mode          = mode_of(row_out.state);
              // A flush always takes one grant, and so does a QP whose RNR
              // backoff ended in SQD, because an RNR rewind may have moved
              // the fetch index back behind the last return
              if (phase == PHASE_IDLE) begin
                queue_now = (u1_op_q.set_state && mode == SCHED_FLUSH) ||
                    (mode == SCHED_RUN && row_out.rnr_woken) ||
                    (mode != SCHED_STOP && row_out.pi != row_out.returned &&
                     !row_out.rnr_parked);
              end else if (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD) begin
                // A flush does not wait for credits, and a stopped QP
                // waits only for the end of an RNR backoff
                queue_now = mode == SCHED_FLUSH;
                phase_we  = mode == SCHED_STOP && row_in.wait_kind != WAIT_RNR;
                phase_new = PHASE_IDLE;
              end else if (phase == PHASE_WAITING) begin
                // Re-examine the QPs waiting for records
                record_wake = u1_op_q.set_state;
              end else if (phase == PHASE_QUEUED) begin
                // A listed QP cannot be unlinked, so its SL is served past
                // its debt until the QP is popped
                exempt_valid = u1_op_q.set_state && mode == SCHED_FLUSH &&
                    mode_of(row_in.state) != SCHED_FLUSH;
              end
              append_list = 5'(row_out.sl);
            end
            SLICE_READ: begin
              slice_rsp_valid         = 1'b1;
              slice_rsp.slot          = u1_slot_q;
              slice_rsp.qpc.dyn.sq_pi = row_in.pi;
            end
            default: begin
              row_we  = 1'b1;
              row_out = '0;
            end
          endcase
        end

        EV_RET: begin
          row_we           = 1'b1;
          row_out.returned = u1_ret_q.fetch_index;
          if (u1_ret_q.park_only) begin
            // RNR rewind of a QP without a grant. Its phase stays, and the
            // park keeps the calendar, doorbells and wakes from queueing it.
            // An expiry that overtook the rewind has already ended the wait.
            row_out.rnr_parked = !row_in.rnr_woken && mode != SCHED_FLUSH;
            row_out.msg_open   = 1'b0;
            open_wr_valid      = row_in.state == QPS_SQD;
          end else begin
            row_out.msg_open     = u1_ret_q.msg_open;
            open_wr_valid        = row_in.state == QPS_SQD;
            row_out.credit_woken = 1'b0;
            row_out.window_woken = 1'b0;
            phase_we             = 1'b1;
            phase_new            = PHASE_IDLE;
            return_valid         = 1'b1;
            if (u1_ret_q.reason == GRANT_RNR_WAIT) begin
              row_out.rnr_woken  = 1'b0;
              row_out.rnr_parked = !row_in.rnr_woken && mode != SCHED_FLUSH;
            end
            if (mode == SCHED_FLUSH) begin
              queue_now = row_in.pi != u1_ret_q.fetch_index;
            end else if (row_in.state == QPS_SQD && u1_ret_q.msg_open) begin
              // SQD waits for the paced message to close
              queue_now = 1'b1;
            end else if (mode == SCHED_STOP && u1_ret_q.reason == GRANT_RNR_WAIT) begin
              // An RNR backoff outlasts SQD
              queue_now = row_in.rnr_woken;
              wait_now  = !row_in.rnr_woken;
              wait_kind = WAIT_RNR;
            end else if (mode == SCHED_RUN && row_in.rnr_parked &&
                         u1_ret_q.reason != GRANT_RNR_WAIT) begin
              // A return that trails the rewind of its QP, which leaves the
              // QP idle until its RNR timer runs out
              queue_now = 1'b0;
            end else if (mode == SCHED_RUN) begin
              unique case (u1_ret_q.reason)
                GRANT_RNR_WAIT: begin
                  queue_now = row_in.rnr_woken;
                  wait_now  = !row_in.rnr_woken;
                  wait_kind = WAIT_RNR;
                end
                GRANT_RD_LIMIT: begin
                  queue_now = row_in.credit_woken;
                  wait_now  = !row_in.credit_woken;
                  wait_kind = WAIT_CREDIT;
                end
                GRANT_PSN_WINDOW: begin
                  queue_now = row_in.window_woken;
                  wait_now  = !row_in.window_woken;
                  wait_kind = WAIT_WINDOW;
                end
                GRANT_NO_RECORD: begin
                  queue_now = record_recent_q != '0;
                  wait_now  = record_recent_q == '0;
                  wait_kind = WAIT_RECORD;
                end
                GRANT_STOPPED: begin
                  queue_now = 1'b0;
                end
                default: begin
                  // Re-queue whenever the producer index moved past what was
                  // fetched, so a doorbell during the grant is not lost, and
                  // while a paced message is open
                  queue_now = row_in.pi != u1_ret_q.fetch_index || row_in.restart_pending ||
                      row_in.rnr_woken || u1_ret_q.msg_open;
                  if (row_in.restart_pending) begin
                    append_list = RestartList;
                  end
                end
              endcase
            end
          end
        end

        EV_WAKE: begin
          unique case (u1_wake_q.reason)
            WAKE_RECORD: begin
              record_wake = 1'b1;
            end
            WAKE_CREDIT: begin
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_CREDIT &&
                  !row_in.rnr_parked) begin
                queue_now = 1'b1;
              end else if (phase == PHASE_GRANTED) begin
                row_we               = 1'b1;
                row_out.credit_woken = 1'b1;
              end
            end
            WAKE_WINDOW: begin
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_WINDOW &&
                  !row_in.rnr_parked) begin
                queue_now = 1'b1;
              end else if (phase == PHASE_GRANTED) begin
                row_we               = 1'b1;
                row_out.window_woken = 1'b1;
              end
            end
            WAKE_RNR_EXPIRED: begin
              // The wake can pass the RNR-wait return, so it is kept until
              // that return arrives. An idle QP takes one grant to collect it.
              row_we             = 1'b1;
              row_out.rnr_parked = 1'b0;
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_RNR) begin
                queue_now = 1'b1;
              end else begin
                row_out.rnr_woken = 1'b1;
                queue_now         = (phase == PHASE_IDLE && mode == SCHED_RUN) ||
                    (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD);
              end
            end
            default: begin
              if (!row_in.rnr_parked && ((phase == PHASE_IDLE && mode != SCHED_STOP) ||
                  (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD))) begin
                queue_now   = 1'b1;
                append_list = RestartList;
              end else if (phase != PHASE_QUEUED) begin
                row_we                  = 1'b1;
                row_out.restart_pending = 1'b1;
              end
            end
          endcase
        end

        EV_DB: begin
          // Keep the newer index, counted from the last one fetched, since
          // lookups of one QP can come back out of order
          if (u1_db_hit_q && nr_idx_t'(db_pi - row_in.returned) >=
              nr_idx_t'(row_in.pi - row_in.returned)) begin
            row_we      = 1'b1;
            row_out.pi  = db_pi;
            pi_wr_valid = 1'b1;
            queue_now   = phase == PHASE_IDLE && mode != SCHED_STOP && db_pi != row_in.returned &&
                !row_in.rnr_parked;
          end
        end

        EV_RECWAKE: begin
          if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_RECORD) begin
            queue_now = mode != SCHED_STOP && !row_in.rnr_parked;
            phase_we  = mode == SCHED_STOP || row_in.rnr_parked;
            phase_new = PHASE_IDLE;
          end
        end

        default: begin
          // Pacing bucket came due: back to the ready list, still queued. A
          // QP parked for an RNR backoff goes idle until the timer runs out.
          append_valid = !row_in.rnr_parked;
          phase_we     = row_in.rnr_parked;
          phase_new    = PHASE_IDLE;
          if (mode == SCHED_FLUSH) begin
            append_list = RestartList;
          end
        end
      endcase

      // A flush is granted ahead of the SL lists, so it never waits for
      // the debt of its SL
      if (queue_now) begin
        row_we                  = 1'b1;
        row_out.restart_pending = 1'b0;
        append_valid            = 1'b1;
        phase_we                = 1'b1;
        phase_new               = PHASE_QUEUED;
        if (mode == SCHED_FLUSH) begin
          append_list = RestartList;
        end
      end else if (wait_now) begin
        row_out.wait_kind = wait_kind;
        phase_we          = 1'b1;
        phase_new         = PHASE_WAITING;
        if (wait_kind == WAIT_RECORD) begin
          append_valid = 1'b1;
          append_list  = RecordList;
        end
      end
    end
  end

  // A mode change depends on the event registers alone, so the grant side
  // can patch it into its last stage without the slice read in the path
  assign row_wr_valid = pi_wr_valid || mode_wr_valid || path_wr_valid || open_wr_valid;
  assign mode_wr      = grant_mode_of(row_out.state, row_out.msg_open);
  assign row_wr_pi    = row_out.pi;
  assign row_wr_mode  = grant_mode_of(row_out.state, row_out.msg_open);
  assign row_wr_rate  = row_out.rate;
  assign row_wr_sl    = row_out.sl;
  assign return_run   = mode_of(row_in.state) == SCHED_RUN;
  assign return_sl    = row_in.sl;
  assign return_rate  = row_in.rate;
  assign return_left  = return_clear ? '0 : u1_ret_q.quantum_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_recent_q <= '0;
    end else if (u1_valid_q && u1_event_q == EV_WAKE && u1_wake_q.reason == WAKE_RECORD) begin
      record_recent_q <= 10'(RecordWindow);
    end else if (record_recent_q != '0) begin
      record_recent_q <= record_recent_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  return_of_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      u1_valid_q && u1_event_q == EV_RET && !u1_ret_q.park_only |-> phase == PHASE_GRANTED)
  else $error("nr_sched_update grant return for slot %0d that holds no grant", u1_slot_q);

  queued_not_touched :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_we && u1_event_q != EV_DUE |-> phase != PHASE_QUEUED)
  else $error("nr_sched_update changed a queued slot");

  fill_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      u1_valid_q && u1_event_q == EV_OP && u1_op_q.op == SLICE_FILL |-> phase == PHASE_IDLE)
  else $error("nr_sched_update fill of held slot %0d", u1_slot_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
