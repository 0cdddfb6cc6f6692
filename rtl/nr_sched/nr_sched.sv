// =============================================================================
// nr_sched.sv
// Doorbells, SL deficit round robin and pacing
// =============================================================================

module nr_sched
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type grant_t = nr_grant_t,
    parameter type grant_ret_t = nr_grant_ret_t,
    parameter type wake_t = nr_wake_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Only the pacing tick applies here
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t    csr,
    // verilator lint_on UNUSEDSIGNAL
    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    // SQ doorbells from nr_cmd
    input  logic      sq_db_valid,
    output logic      sq_db_ready,
    input  nr_sq_db_t sq_db,

    // Doorbell lookups in nr_ctx
    output logic              db_lookup_valid,
    input  logic              db_lookup_ready,
    output nr_db_lookup_req_t db_lookup,
    input  logic              db_lookup_rsp_valid,
    output logic              db_lookup_rsp_ready,
    input  nr_db_lookup_rsp_t db_lookup_rsp,

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Grants to nr_req and their returns
    output logic       grant_valid,
    input  logic       grant_ready,
    output grant_t     grant,
    input  logic       grant_ret_valid,
    output logic       grant_ret_ready,
    input  grant_ret_t grant_ret,

    // Wakes and restarts from nr_rtx
    input  logic  wake_valid,
    output logic  wake_ready,
    input  wake_t wake,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned DbDepth = 8;
  localparam int unsigned DbIdxW = $clog2(DbDepth);
  localparam int unsigned FifoDepth = 4;
  localparam logic [4:0] RecordList = 5'd16;

  // A refusal for want of records can be reported after the wake that
  // freed them. A QP refused within this many cycles of a record wake is
  // queued again at once rather than left waiting for the next wake.
  localparam int unsigned RecordWindow = 1023;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_QUEUED,
    PHASE_GRANTED,
    PHASE_WAITING
  } phase_e;

  typedef enum logic [1:0] {
    WAIT_CREDIT,
    WAIT_RECORD,
    WAIT_WINDOW,
    WAIT_RNR
  } wait_e;

  localparam logic [1:0] ModeStop = 2'd0;
  localparam logic [1:0] ModeRun = 2'd1;
  localparam logic [1:0] ModeFlush = 2'd2;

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
    wait_e      wait_kind;
  } slice_t;

  typedef struct packed {
    nr_slice_op_e op;
    nr_slot_t     slot;
    logic         set_state;
    logic         set_path;
    logic [2:0]   state;
    logic [3:0]   sl;
    logic [5:0]   rate;
    nr_idx_t      pi;
    nr_idx_t      ci;
  } op_t;

  typedef enum logic [2:0] {
    EV_OP,
    EV_RET,
    EV_WAKE,
    EV_DB,
    EV_RECWAKE,
    EV_DUE
  } event_e;

  function automatic logic [1:0] mode_of(logic [2:0] state);
    unique case (state)
      QPS_RTS:          return ModeRun;
      QPS_SQE, QPS_ERR: return ModeFlush;
      default:          return ModeStop;
    endcase
  endfunction

  function automatic logic [SlotIdxW-1:0] slot_index(nr_slot_t slot);
    return SlotIdxW'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Doorbell queue
  // ---------------------------------------------------------------------------

  // A doorbell for a QP already queued behind the head only moves that
  // entry's producer index, so repeated doorbells take no room. The head is
  // left alone because it is on offer to the lookup.
  nr_lqpn_t [DbDepth-1:0] db_qpn_q;
  nr_idx_t  [DbDepth-1:0] db_pi_q;
  logic     [ DbIdxW-1:0] db_head_q;
  logic     [   DbIdxW:0] db_count_q;
  logic                   db_ready_q;
  logic     [DbDepth-1:0] db_match;
  logic                   db_merge;
  logic     [ DbIdxW-1:0] db_merge_index;
  logic                   db_push;
  logic                   db_pop;
  logic     [   DbIdxW:0] db_count_next;

  always_comb begin
    db_match       = '0;
    db_merge       = 1'b0;
    db_merge_index = '0;
    for (int i = 1; i < DbDepth; i++) begin
      logic [DbIdxW-1:0] index;
      index = db_head_q + DbIdxW'(i);
      db_match[i] = (i < 32'(db_count_q)) && (db_qpn_q[index] == sq_db.qpn);
      if (db_match[i] && !db_merge) begin
        db_merge       = 1'b1;
        db_merge_index = index;
      end
    end
  end

  assign sq_db_ready     = db_ready_q;
  assign db_push         = sq_db_valid && db_ready_q;
  assign db_lookup_valid = db_count_q != '0;
  assign db_lookup.qpn   = db_qpn_q[db_head_q];
  assign db_lookup.pi    = db_pi_q[db_head_q];
  assign db_pop          = db_lookup_valid && db_lookup_ready;

  assign db_count_next   = db_count_q + (DbIdxW + 1)'(db_push && !db_merge) - (DbIdxW + 1)'(db_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_head_q  <= '0;
      db_count_q <= '0;
      db_ready_q <= 1'b0;
    end else begin
      if (db_pop) begin
        db_head_q <= db_head_q + 1'b1;
      end
      db_count_q <= db_count_next;
      db_ready_q <= 32'(db_count_next) < DbDepth;
    end
  end

  always_ff @(posedge clk) begin
    if (db_push) begin
      if (db_merge) begin
        db_pi_q[db_merge_index] <= sq_db.pi;
      end else begin
        db_qpn_q[db_head_q+DbIdxW'(db_count_q)] <= sq_db.qpn;
        db_pi_q[db_head_q+DbIdxW'(db_count_q)]  <= sq_db.pi;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  op_t                                         op_in;
  logic                                        op_valid;
  logic                                        op_pop;
  op_t                                         op_head;
  logic                                        lookup_valid;
  logic                                        lookup_pop;
  // The slot names the QP from here on, not the QPN
  // verilator lint_off UNUSEDSIGNAL
  nr_db_lookup_rsp_t                           lookup_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                                        ret_valid;
  logic                                        ret_pop;
  grant_ret_t                                  ret_head;
  logic                                        wake_in_valid;
  logic                                        wake_pop;
  wake_t                                       wake_head;

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic              [$clog2(FifoDepth+1)-1:0] ops_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] lookups_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] rets_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] wakes_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    op_in           = '0;
    op_in.op        = slice_req.op;
    op_in.slot      = slice_req.slot;
    op_in.set_state = slice_req.mask[ATTR_STATE];
    op_in.set_path  = slice_req.mask[ATTR_AV];
    op_in.state     = slice_req.qpc.attr.state[2:0];
    op_in.sl        = slice_req.qpc.path.sl;
    op_in.rate      = slice_req.qpc.path.static_rate[5:0];
    op_in.pi        = slice_req.qpc.dyn.sq_pi;
    op_in.ci        = slice_req.qpc.dyn.sq_ci;
  end

  nr_fifo #(
      .T    (op_t),
      .Depth(FifoDepth)
  ) u_ops (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (op_in),
      .pop_valid (op_valid),
      .pop_ready (op_pop),
      .pop_data  (op_head),
      .count     (ops_count_unused)
  );

  nr_fifo #(
      .T    (nr_db_lookup_rsp_t),
      .Depth(FifoDepth)
  ) u_lookups (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(db_lookup_rsp_valid),
      .push_ready(db_lookup_rsp_ready),
      .push_data (db_lookup_rsp),
      .pop_valid (lookup_valid),
      .pop_ready (lookup_pop),
      .pop_data  (lookup_head),
      .count     (lookups_count_unused)
  );

  nr_fifo #(
      .T    (grant_ret_t),
      .Depth(FifoDepth)
  ) u_rets (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_ret_valid),
      .push_ready(grant_ret_ready),
      .push_data (grant_ret),
      .pop_valid (ret_valid),
      .pop_ready (ret_pop),
      .pop_data  (ret_head),
      .count     (rets_count_unused)
  );

  nr_fifo #(
      .T    (wake_t),
      .Depth(FifoDepth)
  ) u_wakes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wake_valid),
      .push_ready(wake_ready),
      .push_data (wake),
      .pop_valid (wake_in_valid),
      .pop_ready (wake_pop),
      .pop_data  (wake_head),
      .count     (wakes_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Update pipeline: select and read
  // ---------------------------------------------------------------------------

  logic       cfg_ready;
  logic       recwake_valid;
  logic       recwake_pop;
  nr_slot_t   recwake_slot;
  logic       due_valid;
  logic       due_pop;
  nr_slot_t   due_slot;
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
  // The slot of each event is carried separately
  // verilator lint_off UNUSEDSIGNAL
  op_t        u1_op_q;
  grant_ret_t u1_ret_q;
  wake_t      u1_wake_q;
  // verilator lint_on UNUSEDSIGNAL
  nr_idx_t    u1_pi_q;

  assign sel_op      = op_valid && cfg_ready;
  assign sel_ret     = !sel_op && ret_valid;
  assign sel_wake    = !sel_op && !sel_ret && wake_in_valid;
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
      u1_valid_q <= 1'b0;
      u1_event_q <= EV_DUE;
      u1_slot_q  <= '0;
    end else begin
      u1_valid_q <= u0_valid;
      if (u0_valid) begin
        u1_event_q <= u0_event;
        u1_slot_q  <= u0_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sel_op) u1_op_q <= op_head;
    if (sel_ret) u1_ret_q <= ret_head;
    if (sel_wake) u1_wake_q <= wake_head;
    if (sel_db) begin
      u1_pi_q <= lookup_head.pi;
    end
  end

  // Only hits carry a producer index for a slot. A deferred doorbell comes
  // back with the fill, and other statuses have no slot.
  logic u1_db_hit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_db_hit_q <= 1'b0;
    end else if (sel_db) begin
      u1_db_hit_q <= lookup_head.status == LOOKUP_HIT;
    end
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
      .read_valid (u0_valid),
      .read_slot  (u0_slot),
      .slot       (u1_slot_q),
      .row        (row_in),
      .write_valid(row_we),
      .write_row  (row_out)
  );

  // ---------------------------------------------------------------------------
  // Update pipeline: second stage
  // ---------------------------------------------------------------------------

  phase_e   [NumSlots-1:0] phase_q;
  phase_e                  phase;
  logic                    append_valid;
  logic     [         4:0] append_list;
  logic                    phase_we;
  phase_e                  phase_new;
  logic                    pi_wr_valid;
  logic                    cfg_valid;
  logic                    record_wake;
  logic     [         9:0] record_recent_q;
  logic                    popped_valid;
  nr_slot_t                popped_slot;
  logic                    settled_valid;
  nr_slot_t                settled_slot;
  logic                    settled_queued;

  assign phase = phase_q[slot_index(u1_slot_q)];

  always_comb begin
    logic  [1:0] mode;
    logic        queue_now;
    logic        wait_now;
    wait_e       wait_kind;

    row_out         = row_in;
    row_we          = 1'b0;
    append_valid    = 1'b0;
    append_list     = 5'(row_in.sl);
    phase_we        = 1'b0;
    phase_new       = PHASE_IDLE;
    pi_wr_valid     = 1'b0;
    cfg_valid       = 1'b0;
    record_wake     = 1'b0;
    slice_rsp_valid = 1'b0;
    slice_rsp       = '0;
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
              cfg_valid        = 1'b1;
              // A doorbell parked while the set was pinned arrives here
              queue_now        = mode_of(u1_op_q.state) != ModeStop && u1_op_q.pi != u1_op_q.ci;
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
                  row_out.rnr_woken = 1'b0;
                end
                if (u1_op_q.state == QPS_RESET) begin
                  row_out.pi       = '0;
                  row_out.returned = '0;
                  pi_wr_valid      = 1'b1;
                end
              end
              cfg_valid = u1_op_q.set_path || u1_op_q.set_state;
              mode      = mode_of(row_out.state);
              // A flush always takes one grant, and so does a QP whose RNR
              // backoff ended in SQD, because an RNR rewind may have moved
              // the fetch index back behind the last return
              if (phase == PHASE_IDLE) begin
                queue_now = (u1_op_q.set_state && mode == ModeFlush) ||
                    (mode == ModeRun && row_out.rnr_woken) ||
                    (mode != ModeStop && row_out.pi != row_out.returned);
              end else if (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD) begin
                // A flush does not wait for credits, and a stopped QP
                // waits only for the end of an RNR backoff
                queue_now = mode == ModeFlush;
                phase_we  = mode == ModeStop && row_in.wait_kind != WAIT_RNR;
                phase_new = PHASE_IDLE;
              end else if (phase == PHASE_WAITING) begin
                // Re-examine the QPs waiting for records
                record_wake = u1_op_q.set_state;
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
          row_we               = 1'b1;
          row_out.returned     = u1_ret_q.fetch_index;
          row_out.credit_woken = 1'b0;
          row_out.window_woken = 1'b0;
          phase_we             = 1'b1;
          phase_new            = PHASE_IDLE;
          if (u1_ret_q.reason == GRANT_RNR_WAIT) begin
            row_out.rnr_woken = 1'b0;
          end
          if (mode == ModeFlush) begin
            queue_now = row_in.pi != u1_ret_q.fetch_index;
          end else if (mode == ModeStop && u1_ret_q.reason == GRANT_RNR_WAIT) begin
            // An RNR backoff outlasts SQD
            queue_now = row_in.rnr_woken;
            wait_now  = !row_in.rnr_woken;
            wait_kind = WAIT_RNR;
          end else if (mode == ModeRun) begin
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
                // fetched, so a doorbell during the grant is not lost
                queue_now = row_in.pi != u1_ret_q.fetch_index || row_in.restart_pending ||
                    row_in.rnr_woken;
              end
            endcase
          end
        end

        EV_WAKE: begin
          unique case (u1_wake_q.reason)
            WAKE_RECORD: begin
              record_wake = 1'b1;
            end
            WAKE_CREDIT: begin
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_CREDIT) begin
                queue_now = 1'b1;
              end else if (phase == PHASE_GRANTED) begin
                row_we               = 1'b1;
                row_out.credit_woken = 1'b1;
              end
            end
            WAKE_WINDOW: begin
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_WINDOW) begin
                queue_now = 1'b1;
              end else if (phase == PHASE_GRANTED) begin
                row_we               = 1'b1;
                row_out.window_woken = 1'b1;
              end
            end
            WAKE_RNR_EXPIRED: begin
              // The wake can pass the RNR-wait return, so it is kept until
              // that return arrives. An idle QP takes one grant to collect it.
              if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_RNR) begin
                queue_now = 1'b1;
              end else begin
                row_we = 1'b1;
                row_out.rnr_woken = 1'b1;
                queue_now         = (phase == PHASE_IDLE && mode == ModeRun) ||
                    (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD);
              end
            end
            default: begin
              if ((phase == PHASE_IDLE && mode != ModeStop) ||
                  (phase == PHASE_WAITING && row_in.wait_kind != WAIT_RECORD)) begin
                queue_now = 1'b1;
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
          if (u1_db_hit_q && nr_idx_t'(u1_pi_q - row_in.returned) >=
              nr_idx_t'(row_in.pi - row_in.returned)) begin
            row_we      = 1'b1;
            row_out.pi  = u1_pi_q;
            pi_wr_valid = 1'b1;
            queue_now   = phase == PHASE_IDLE && mode != ModeStop && u1_pi_q != row_in.returned;
          end
        end

        EV_RECWAKE: begin
          if (phase == PHASE_WAITING && row_in.wait_kind == WAIT_RECORD) begin
            queue_now = mode != ModeStop;
            phase_we  = mode == ModeStop;
            phase_new = PHASE_IDLE;
          end
        end

        default: begin
          // Pacing bucket came due: back to the ready list, still queued
          append_valid = 1'b1;
        end
      endcase

      if (queue_now) begin
        row_we                  = 1'b1;
        row_out.restart_pending = 1'b0;
        append_valid            = 1'b1;
        phase_we                = 1'b1;
        phase_new               = PHASE_QUEUED;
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
  // Phases and holds
  // ---------------------------------------------------------------------------

  // The update pipeline never writes a queued slot's phase and the grant
  // side writes only queued or granted slots it holds, so the writers never
  // meet on one slot
  // Writes go lowest priority first, so the later one wins on a shared slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '{default: PHASE_IDLE};
    end else begin
      if (settled_valid) begin
        phase_q[slot_index(settled_slot)] <= settled_queued ? PHASE_QUEUED : PHASE_IDLE;
      end
      if (popped_valid) begin
        phase_q[slot_index(popped_slot)] <= PHASE_GRANTED;
      end
      if (phase_we) begin
        phase_q[slot_index(u1_slot_q)] <= phase_new;
      end
    end
  end

  // A looked-up doorbell or a fill holds its slot from the handshake that
  // brought it in until its event has passed the update pipeline, because
  // the phase only changes there. The queued slots are tracked beside the
  // two input FIFOs.
  typedef struct packed {
    logic     valid;
    nr_slot_t slot;
  } track_t;

  track_t [        FifoDepth-1:0] db_track_q;
  track_t [        FifoDepth-1:0] op_track_q;
  logic   [$clog2(FifoDepth)-1:0] db_track_in_q;
  logic   [$clog2(FifoDepth)-1:0] db_track_out_q;
  logic   [$clog2(FifoDepth)-1:0] op_track_in_q;
  logic   [$clog2(FifoDepth)-1:0] op_track_out_q;
  logic                           u1_tracked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_track_q     <= '0;
      op_track_q     <= '0;
      db_track_in_q  <= '0;
      db_track_out_q <= '0;
      op_track_in_q  <= '0;
      op_track_out_q <= '0;
    end else begin
      if (db_lookup_rsp_valid && db_lookup_rsp_ready) begin
        db_track_q[db_track_in_q].valid <= db_lookup_rsp.status == LOOKUP_HIT;
        db_track_q[db_track_in_q].slot  <= db_lookup_rsp.slot;
        db_track_in_q                   <= db_track_in_q + 1'b1;
      end
      if (lookup_pop) begin
        db_track_q[db_track_out_q].valid <= 1'b0;
        db_track_out_q                   <= db_track_out_q + 1'b1;
      end
      if (slice_req_valid && slice_req_ready) begin
        op_track_q[op_track_in_q].valid <= slice_req.op == SLICE_FILL;
        op_track_q[op_track_in_q].slot  <= slice_req.slot;
        op_track_in_q                   <= op_track_in_q + 1'b1;
      end
      if (op_pop) begin
        op_track_q[op_track_out_q].valid <= 1'b0;
        op_track_out_q                   <= op_track_out_q + 1'b1;
      end
    end
  end

  assign u1_tracked = u1_valid_q && ((u1_event_q == EV_DB && u1_db_hit_q) ||
      (u1_event_q == EV_OP && u1_op_q.op == SLICE_FILL));

  logic [NumSlots-1:0] tracked;

  always_comb begin
    tracked = '0;
    for (int i = 0; i < FifoDepth; i++) begin
      if (db_track_q[i].valid) begin
        tracked[slot_index(db_track_q[i].slot)] = 1'b1;
      end
      if (op_track_q[i].valid) begin
        tracked[slot_index(op_track_q[i].slot)] = 1'b1;
      end
    end
    if (u1_tracked) begin
      tracked[slot_index(u1_slot_q)] = 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      hold[s] = (phase_q[s] != PHASE_IDLE) || tracked[s];
    end
  end



  // ---------------------------------------------------------------------------
  // Lists, round robin, pacing and grants
  // ---------------------------------------------------------------------------

  nr_sched_grant #(
      .NumSlots  (NumSlots),
      .NumBuckets(Cfg.pace_buckets),
      .grant_t   (grant_t)
  ) u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .pace_tick     (csr.pace_tick),
      .tbl_wr_valid  (tbl_wr_valid),
      .tbl_wr        (tbl_wr),
      .append_valid  (append_valid),
      .append_list   (append_list),
      .append_slot   (u1_slot_q),
      .pi_wr_valid   (pi_wr_valid),
      .pi_wr_slot    (u1_slot_q),
      .pi_wr_value   (row_out.pi),
      .cfg_valid     (cfg_valid),
      .cfg_ready     (cfg_ready),
      .cfg_slot      (u1_slot_q),
      .cfg_rate      (row_out.rate),
      .cfg_mode      (mode_of(row_out.state)),
      .record_wake   (record_wake),
      .recwake_valid (recwake_valid),
      .recwake_ready (recwake_pop),
      .recwake_slot  (recwake_slot),
      .due_valid     (due_valid),
      .due_ready     (due_pop),
      .due_slot      (due_slot),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant         (grant),
      .popped_valid  (popped_valid),
      .popped_slot   (popped_slot),
      .settled_valid (settled_valid),
      .settled_slot  (settled_slot),
      .settled_queued(settled_queued)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  return_of_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      u1_valid_q && u1_event_q == EV_RET |-> phase == PHASE_GRANTED)
  else $error("nr_sched grant return for slot %0d that holds no grant", u1_slot_q);

  phase_writers_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (phase_we && popped_valid |-> u1_slot_q != popped_slot) and
      (phase_we && settled_valid |-> u1_slot_q != settled_slot))
  else $error("nr_sched two phase writes on one slot");

  queued_not_touched :
  assert property (@(posedge clk) disable iff (!rst_n)
      phase_we && u1_event_q != EV_DUE |-> phase != PHASE_QUEUED)
  else $error("nr_sched update pipeline changed a queued slot");

  pop_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n) popped_valid |-> phase_q[slot_index(
      popped_slot
  )] == PHASE_QUEUED)
  else $error("nr_sched popped slot %0d that was not queued", popped_slot);

  fill_of_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      u1_valid_q && u1_event_q == EV_OP && u1_op_q.op == SLICE_FILL |-> phase == PHASE_IDLE)
  else $error("nr_sched fill of held slot %0d", u1_slot_q);

  db_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_lookup_valid && !db_lookup_ready |=> db_lookup_valid && $stable(
      db_lookup
  ))
  else $error("nr_sched doorbell lookup changed under stall");

  cfg_room :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_valid |-> cfg_ready)
  else $error("nr_sched pacing configuration write lost");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
