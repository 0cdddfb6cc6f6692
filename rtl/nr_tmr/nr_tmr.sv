// =============================================================================
// nr_tmr.sv
// ACK timeout and RNR backoff timer wheels
// =============================================================================

module nr_tmr
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type tmr_req_t = nr_tmr_req_t,
    parameter type tmr_expiry_t = nr_tmr_expiry_t
) (
    input logic clk,
    input logic rst_n,

    // Only the two tick lengths of the register block are used here.
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t    csr,
    // verilator lint_on UNUSEDSIGNAL
    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    // Arm and cancel from nr_rtx
    input  logic     tmr_req_valid,
    output logic     tmr_req_ready,
    input  tmr_req_t tmr_req,

    // Expiries to nr_rtx
    output logic        tmr_expiry_valid,
    input  logic        tmr_expiry_ready,
    output tmr_expiry_t tmr_expiry,

    output logic [Cfg.num_slots-1:0] hold
);

  // ---------------------------------------------------------------------------
  // Sizes and types
  // ---------------------------------------------------------------------------

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned EntryW = SlotIdxW + 1;
  localparam int unsigned Levels = Cfg.tmr_levels;
  localparam int unsigned LevelW = (Levels > 1) ? $clog2(Levels) : 1;
  localparam int unsigned BucketW = $clog2(Cfg.tmr_buckets);
  localparam int unsigned SpanW = BucketW * Levels;
  localparam int unsigned HeadIdxW = 1 + LevelW + BucketW;
  localparam int unsigned NumHeads = 2 ** HeadIdxW;
  localparam int unsigned ExpiryDepth = 8;
  localparam int unsigned BankDepth = 512;
  localparam int unsigned ReplayDepth = 3;
  localparam int unsigned ExpiryCountW = $clog2(ExpiryDepth + 1);

  // Deadlines hold a 32-bit table value past the current tick, and are
  // compared as signed differences, so they need two bits beyond it.
  localparam int unsigned TimeW = (SpanW + 2 > 34) ? SpanW + 2 : 34;

  typedef logic [EntryW-1:0] entry_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [HeadIdxW-1:0] head_idx_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
  } link_t;

  typedef struct packed {
    time_t              deadline;
    time_t              drain;
    logic [LevelW-1:0]  level;
    logic [BucketW-1:0] bucket;
    logic               lane;
    logic               armed;
    logic               linked;
  } meta_t;

  typedef enum logic [2:0] {
    OP_ARM    = 3'd0,
    OP_CANCEL = 3'd1,
    OP_WALK   = 3'd2,
    OP_UNLINK = 3'd3
  } op_e;

  typedef struct packed {
    op_e    op;
    logic   lane;
    entry_t entry;
    time_t  deadline;
  } op_t;

  if (Cfg.tmr_buckets != (1 << BucketW) || Levels < 1 || Levels > 2 ** LevelW) begin : g_bad_wheel
    $error("nr_tmr needs a power-of-two bucket count and at least one level");
  end

  // A reduced build ignores the slot bits above its own slot count
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t entry_of(nr_tmr_kind_e kind, nr_slot_t slot);
    return {kind, slot[SlotIdxW-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic head_idx_t head_of(logic kind, logic [LevelW-1:0] level,
                                        logic [BucketW-1:0] bucket);
    return {kind, level, bucket};
  endfunction

  // Bucket index of a time at a level
  function automatic logic [BucketW-1:0] digit(time_t value, logic [LevelW-1:0] level);
    logic [BucketW-1:0] result;
    result = value[BucketW-1:0];
    for (int unsigned index = 1; index < Levels; index++) begin
      if (level == LevelW'(index)) begin
        result = value[BucketW*index+:BucketW];
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Duration tables, tick counters and wheel cursors
  // ---------------------------------------------------------------------------

  // The clock counts ticks of each kind. ref_q is the step the wheel has
  // reached, which trails the tick count while a backlog of buckets drains.
  logic  [31:0] duration;
  time_t [ 1:0] now_plus_one_q;
  time_t [ 1:0] ref_q;
  time_t [ 1:0] ref_plus_one_q;
  time_t [ 1:0] ref_plus_span_q;
  logic  [ 1:0] step_pending;
  logic         start_go;
  logic         start_kind;

  nr_tmr_clock #(
      .TimeW(TimeW),
      .SpanW(SpanW)
  ) u_clock (
      .clk            (clk),
      .rst_n          (rst_n),
      .ack_tick       (csr.ack_tick),
      .rnr_tick       (csr.rnr_tick),
      .tbl_wr_valid   (tbl_wr_valid),
      .tbl_wr         (tbl_wr),
      .lookup_kind    (tmr_req.kind),
      .lookup_code    (tmr_req.code),
      .duration       (duration),
      .step_go        (start_go),
      .step_kind      (start_kind),
      .now_plus_one_q (now_plus_one_q),
      .ref_q          (ref_q),
      .ref_plus_one_q (ref_plus_one_q),
      .ref_plus_span_q(ref_plus_span_q),
      .step_pending   (step_pending)
  );

  // ---------------------------------------------------------------------------
  // Entry RAMs
  // ---------------------------------------------------------------------------

  // Next and previous pointers, and the entry word: deadline, bucket
  // location, armed and linked bits
  logic   next_re;
  entry_t next_raddr;
  link_t  next_rdata;
  logic   next_we;
  entry_t next_waddr;
  link_t  next_wdata;
  logic   prev_re;
  entry_t prev_raddr;
  entry_t prev_rdata;
  logic   prev_we;
  entry_t prev_waddr;
  entry_t prev_wdata;
  logic   meta_re;
  entry_t meta_raddr;
  meta_t  meta_rdata;
  logic   meta_we;
  entry_t meta_waddr;
  meta_t  meta_wdata;

  logic   sweep_active;

  nr_tmr_store #(
      .NumEntries(NumEntries),
      .BankDepth (BankDepth),
      .entry_t   (entry_t),
      .link_t    (link_t),
      .meta_t    (meta_t)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .next_re     (next_re),
      .next_raddr  (next_raddr),
      .next_rdata  (next_rdata),
      .next_we     (next_we),
      .next_waddr  (next_waddr),
      .next_wdata  (next_wdata),
      .prev_re     (prev_re),
      .prev_raddr  (prev_raddr),
      .prev_rdata  (prev_rdata),
      .prev_we     (prev_we),
      .prev_waddr  (prev_waddr),
      .prev_wdata  (prev_wdata),
      .meta_re     (meta_re),
      .meta_raddr  (meta_raddr),
      .meta_rdata  (meta_rdata),
      .meta_we     (meta_we),
      .meta_waddr  (meta_waddr),
      .meta_wdata  (meta_wdata),
      .sweep_active(sweep_active)
  );

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  logic   in_valid_q;
  op_t    in_q;
  logic   in_go;
  logic   ready_en_q;
  logic   req_fire;
  time_t  req_deadline;
  entry_t req_entry;

  assign tmr_req_ready = ready_en_q && (!in_valid_q || in_go);
  assign req_fire      = tmr_req_valid && tmr_req_ready;
  assign req_entry     = entry_of(tmr_req.kind, tmr_req.slot);

  // The deadline is taken at acceptance, one tick past the duration, so a
  // timer never fires before its full duration has passed.
  assign req_deadline  = now_plus_one_q[tmr_req.kind] + time_t'(duration);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
      in_valid_q <= 1'b0;
      in_q       <= '0;
    end else begin
      ready_en_q <= !sweep_active;
      if (req_fire) begin
        in_valid_q    <= 1'b1;
        in_q.op       <= tmr_req.cancel ? OP_CANCEL : OP_ARM;
        in_q.entry    <= req_entry;
        in_q.deadline <= req_deadline;
      end else if (in_go) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic                    s0_valid_q;
  op_t                     s0_q;
  logic                    s1_valid_q;
  op_t                     s1_q;
  logic                    s2_valid_q;
  op_t                     s2_q;
  meta_t                   s2_meta_q;
  link_t                   s2_next_q;
  entry_t                  s2_prev_q;
  time_t                   s2_delta_q;
  logic                    s2_early_q;
  logic                    s3_valid_q;
  // The walk lane of an operation is not needed past stage 1
  // verilator lint_off UNUSEDSIGNAL
  op_t                     s3_q;
  // verilator lint_on UNUSEDSIGNAL
  meta_t                   s3_meta_q;
  link_t                   s3_next_q;
  entry_t                  s3_prev_q;
  head_idx_t               s3_head_q;
  logic      [ LevelW-1:0] s3_level_q;
  logic      [BucketW-1:0] s3_bucket_q;
  time_t                   s3_drain_q;
  logic                    s3_insert_q;
  logic                    s3_update_q;
  logic                    s3_replay_q;
  logic                    s3_fire_q;
  logic                    s3_drop_q;
  logic                    s3_unlink_q;

  // An entry is issued only when stages 0 to 2 do not hold it. The store
  // returns a word written at the edge of its read, so an operation in
  // stage 3 does not block one of the same entry.
  function automatic logic entry_busy(entry_t entry, logic s0_valid, entry_t s0_entry,
                                      logic s1_valid, entry_t s1_entry, logic s2_valid,
                                      entry_t s2_entry);
    return (s0_valid && s0_entry == entry) || (s1_valid && s1_entry == entry) ||
        (s2_valid && s2_entry == entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Bucket walk
  // ---------------------------------------------------------------------------

  // A bucket holds two lists (lanes), walked in turn, because a next pointer
  // comes back two cycles after its read.
  logic                         walk_active_q;
  logic                         walk_kind_q;
  logic      [      LevelW-1:0] walk_level_q;
  logic                         walk_load_q;
  link_t     [             1:0] walk_cur_q;
  link_t     [             1:0] head_link;
  link_t     [             1:0] walk_candidate;
  logic      [             1:0] walk_pending;
  logic      [             1:0] walk_returning;
  logic                         walk_lane;
  link_t                        walk_pick;
  logic                         walk_end;
  logic                         start_want;
  logic                         detach_want;
  logic                         detach_go;
  logic                         walk_go;
  logic                         walk_done;
  logic      [      LevelW-1:0] start_level;
  logic      [      LevelW-1:0] detach_level;
  head_idx_t                    start_head;
  head_idx_t                    detach_head;
  logic      [ExpiryCountW-1:0] expiry_count;
  logic      [             2:0] walks_in_flight;
  logic                         expiry_room;

  // Round robin between the kinds when both have a step due
  logic                         last_kind_q;

  assign start_kind = (step_pending == 2'b11) ? !last_kind_q : step_pending[1];

  // Highest level whose buckets turn over at the next step
  always_comb begin
    start_level = '0;
    for (int unsigned level = 1; level < Levels; level++) begin
      if ((ref_plus_one_q[start_kind] & time_t'((64'd1 << (BucketW * level)) - 1)) == '0) begin
        start_level = LevelW'(level);
      end
    end
  end

  assign detach_level = walk_level_q - 1'b1;
  assign start_head = head_of(
      start_kind, start_level, digit(ref_plus_one_q[start_kind], start_level)
  );
  assign detach_head = head_of(walk_kind_q, detach_level, digit(ref_q[walk_kind_q], detach_level));

  assign walks_in_flight = 3'((s0_valid_q && s0_q.op == OP_WALK)) +
      3'((s1_valid_q && s1_q.op == OP_WALK)) + 3'((s2_valid_q && s2_q.op == OP_WALK)) +
      3'((s3_valid_q && s3_q.op == OP_WALK));
  assign expiry_room = (32'(expiry_count) + 32'(walks_in_flight)) < ExpiryDepth;

  // Both lane heads of a detached bucket arrive from the head RAM one cycle
  // after the detach. After that, the next pointer of a walked entry is in
  // stage 1 two cycles after its issue, and the other lane issues between.
  for (genvar lane = 0; lane < 2; lane++) begin : g_walk_lane
    assign walk_pending[lane]   = s0_valid_q && s0_q.op == OP_WALK && s0_q.lane == lane;
    assign walk_returning[lane] = s1_valid_q && s1_q.op == OP_WALK && s1_q.lane == lane;

    always_comb begin
      if (walk_load_q) begin
        walk_candidate[lane] = head_link[lane];
      end else if (walk_returning[lane]) begin
        walk_candidate[lane] = next_rdata;
      end else begin
        walk_candidate[lane] = walk_cur_q[lane];
      end
    end
  end

  assign walk_lane = !walk_candidate[0].valid;
  assign walk_pick = walk_candidate[walk_lane];
  assign walk_end    = walk_active_q && !walk_candidate[0].valid && !walk_candidate[1].valid &&
      walk_pending == 2'b00;
  assign walk_done = walk_end && walk_level_q == '0;
  assign detach_want = walk_end && walk_level_q != '0;
  assign start_want = (!walk_active_q || walk_done) && (|step_pending);

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // A relink found at the commit stage replays as an unlink and then an arm.
  // Nothing else issues in between, so no later request for the entry can
  // overtake it. The two requests issued behind a relink can need one too,
  // and wait behind it in the replay queue.
  logic   [ReplayDepth-1:0] replay_valid_q;
  entry_t                   replay_entry_q   [ReplayDepth];
  time_t                    replay_deadline_q[ReplayDepth];
  logic                     replay_arm_q;
  logic                     replay_go;
  logic                     replay_coming;
  logic                     pipe_empty;
  logic                     issue_valid;
  op_t                      issue_op;
  logic                     s2_replay;

  assign pipe_empty = !s0_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q;

  // Requests stop once a relink is decided
  assign replay_coming = (s2_valid_q && s2_replay) || (s3_valid_q && s3_replay_q);

  always_comb begin
    replay_go   = 1'b0;
    start_go    = 1'b0;
    detach_go   = 1'b0;
    walk_go     = 1'b0;
    in_go       = 1'b0;
    issue_valid = 1'b0;
    issue_op    = '0;

    if (replay_valid_q[0]) begin
      if (replay_arm_q) begin
        replay_go = !entry_busy(replay_entry_q[0], s0_valid_q, s0_q.entry, s1_valid_q, s1_q.entry,
                                s2_valid_q, s2_q.entry);
      end else begin
        replay_go = pipe_empty;
      end
      issue_valid       = replay_go;
      issue_op.op       = replay_arm_q ? OP_ARM : OP_UNLINK;
      issue_op.entry    = replay_entry_q[0];
      issue_op.deadline = replay_deadline_q[0];
    end else if (start_want) begin
      // A step moves the wheel cursor. Stage 1 already places against the
      // moved cursor, but later stages were placed against the old one.
      start_go = !s2_valid_q && !s3_valid_q;
    end else if (walk_active_q && walk_pick.valid) begin
      walk_go = !entry_busy(walk_pick.entry, s0_valid_q, s0_q.entry, s1_valid_q, s1_q.entry,
                            s2_valid_q, s2_q.entry) && expiry_room;
      issue_valid = walk_go;
      issue_op.op = OP_WALK;
      issue_op.lane = walk_lane;
      issue_op.entry = walk_pick.entry;
    end else if (detach_want) begin
      // Stage 2 owns the head read port while it is valid
      detach_go = !s2_valid_q;
    end

    if (!replay_valid_q[0] && !replay_coming && !start_want && !walk_go && !detach_want &&
        !walk_load_q && in_valid_q) begin
      in_go = !entry_busy(in_q.entry, s0_valid_q, s0_q.entry, s1_valid_q, s1_q.entry, s2_valid_q,
                          s2_q.entry);
      issue_valid = in_go;
      issue_op = in_q;
    end
  end

  // RAM reads for the issued operation, made in stage 0 from the address
  // registers of the store
  always_comb begin
    next_re    = issue_valid && (issue_op.op == OP_WALK || issue_op.op == OP_UNLINK);
    prev_re    = issue_valid && issue_op.op == OP_UNLINK;
    meta_re    = issue_valid;
    next_raddr = issue_op.entry;
    prev_raddr = issue_op.entry;
    meta_raddr = issue_op.entry;
  end

  // ---------------------------------------------------------------------------
  // Stage 1: deadline differences
  // ---------------------------------------------------------------------------

  logic  s1_kind;
  time_t s1_deadline;
  time_t early_diff;
  time_t drain_ahead;
  time_t s1_ref;

  assign s1_kind = s1_q.entry[EntryW-1];
  assign s1_ref = (start_go && start_kind == s1_kind) ? ref_plus_one_q[s1_kind] : ref_q[s1_kind];
  assign s1_deadline = (s1_q.op == OP_WALK) ? meta_rdata.deadline : s1_q.deadline;

  // A relink is made only for a bucket the cursor has not reached. An arm
  // that waited behind the walks can come in behind the cursor, and its
  // entry then sits in a bucket being walked, whose detached list an unlink
  // would corrupt. The walk reads the new deadline instead.
  assign early_diff = s1_deadline - meta_rdata.drain;
  assign drain_ahead = meta_rdata.drain - s1_ref;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_q       <= '0;
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s2_valid_q <= 1'b0;
      s2_q       <= '0;
      s2_meta_q  <= '0;
      s2_next_q  <= '0;
      s2_prev_q  <= '0;
      s2_delta_q <= '0;
      s2_early_q <= 1'b0;
    end else begin
      s0_valid_q <= issue_valid;
      if (issue_valid) begin
        s0_q <= issue_op;
      end
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_q <= s0_q;
      end
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_q          <= s1_q;
        s2_q.deadline <= s1_deadline;
        s2_meta_q     <= meta_rdata;
        s2_next_q     <= next_rdata;
        s2_prev_q     <= prev_rdata;
        s2_delta_q    <= s1_deadline - s1_ref;
        s2_early_q    <= early_diff[TimeW-1] && !drain_ahead[TimeW-1] && (drain_ahead != '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: placement and decision
  // ---------------------------------------------------------------------------

  logic                    s2_kind;
  logic                    delta_positive;
  logic      [ LevelW-1:0] place_level;
  logic      [BucketW-1:0] place_bucket;
  time_t                   place_drain;
  head_idx_t               place_head;
  head_idx_t               unlink_head;
  logic                    s2_insert;
  logic                    s2_update;
  logic                    s2_fire;
  logic                    s2_drop;
  logic                    s2_unlink;
  logic                    head_read;
  head_idx_t               head_read_idx;

  assign s2_kind     = s2_q.entry[EntryW-1];
  assign place_head  = head_of(s2_kind, place_level, place_bucket);
  assign unlink_head = head_of(s2_kind, s2_meta_q.level, s2_meta_q.bucket);

  nr_tmr_place #(
      .TimeW  (TimeW),
      .SpanW  (SpanW),
      .Levels (Levels),
      .BucketW(BucketW)
  ) u_place (
      .delta         (s2_delta_q),
      .deadline      (s2_q.deadline),
      .next_step     (ref_plus_one_q[s2_kind]),
      .span_step     (ref_plus_span_q[s2_kind]),
      .delta_positive(delta_positive),
      .level         (place_level),
      .bucket        (place_bucket),
      .drain         (place_drain)
  );

  // A drained entry that is still armed and not yet due is linked again by
  // its remaining time, like a new arm, because a re-arm may have moved its
  // deadline far past the bucket it sat in.
  always_comb begin
    s2_insert = 1'b0;
    s2_update = 1'b0;
    s2_replay = 1'b0;
    s2_fire   = 1'b0;
    s2_drop   = 1'b0;
    s2_unlink = 1'b0;
    case (s2_q.op)
      OP_ARM: begin
        if (!s2_meta_q.linked) begin
          s2_insert = 1'b1;
        end else if (s2_early_q) begin
          s2_replay = 1'b1;
        end else begin
          s2_update = 1'b1;
        end
      end
      OP_WALK: begin
        if (!s2_meta_q.armed) begin
          s2_drop = 1'b1;
        end else if (!delta_positive) begin
          s2_fire = 1'b1;
        end else begin
          s2_insert = 1'b1;
        end
      end
      OP_UNLINK: s2_unlink = 1'b1;
      default:   ;
    endcase
  end

  // The head read port serves stage 2, or a detach while stage 2 is empty
  always_comb begin
    head_read     = 1'b0;
    head_read_idx = place_head;
    if (s2_valid_q && (s2_insert || s2_unlink)) begin
      head_read     = 1'b1;
      head_read_idx = s2_unlink ? unlink_head : place_head;
    end else if (start_go) begin
      head_read     = 1'b1;
      head_read_idx = start_head;
    end else if (detach_go) begin
      head_read     = 1'b1;
      head_read_idx = detach_head;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q  <= 1'b0;
      s3_q        <= '0;
      s3_meta_q   <= '0;
      s3_next_q   <= '0;
      s3_prev_q   <= '0;
      s3_head_q   <= '0;
      s3_level_q  <= '0;
      s3_bucket_q <= '0;
      s3_drain_q  <= '0;
      s3_insert_q <= 1'b0;
      s3_update_q <= 1'b0;
      s3_replay_q <= 1'b0;
      s3_fire_q   <= 1'b0;
      s3_drop_q   <= 1'b0;
      s3_unlink_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_q        <= s2_q;
        s3_meta_q   <= s2_meta_q;
        s3_next_q   <= s2_next_q;
        s3_prev_q   <= s2_prev_q;
        s3_head_q   <= s2_unlink ? unlink_head : place_head;
        s3_level_q  <= place_level;
        s3_bucket_q <= place_bucket;
        s3_drain_q  <= place_drain;
        s3_insert_q <= s2_insert;
        s3_update_q <= s2_update;
        s3_replay_q <= s2_replay;
        s3_fire_q   <= s2_fire;
        s3_drop_q   <= s2_drop;
        s3_unlink_q <= s2_unlink;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: commit
  // ---------------------------------------------------------------------------

  logic        do_insert;
  logic        do_update;
  logic        do_replay;
  logic        do_fire;
  logic        do_drop;
  logic        do_unlink;
  logic        do_cancel;
  logic  [1:0] commit_valid;
  logic        commit_lane;
  logic        lane;
  link_t       old_head;
  logic        unlink_was_head;
  logic        head_write;
  link_t       head_wdata;
  logic        push_stale;

  assign do_insert       = s3_valid_q && s3_insert_q;
  assign do_update       = s3_valid_q && s3_update_q;
  assign do_replay       = s3_valid_q && s3_replay_q;
  assign do_fire         = s3_valid_q && s3_fire_q;
  assign do_drop         = s3_valid_q && s3_drop_q;
  assign do_unlink       = s3_valid_q && s3_unlink_q;
  assign do_cancel       = s3_valid_q && s3_q.op == OP_CANCEL;

  // An insert takes the lane that the heads pick, an unlink the lane its
  // entry was linked into
  assign lane            = s3_unlink_q ? s3_meta_q.lane : commit_lane;
  assign old_head.valid  = commit_valid[lane];
  assign old_head.entry  = head_link[lane].entry;
  assign unlink_was_head = old_head.valid && old_head.entry == s3_q.entry;

  // Head, pointer and entry word writes
  always_comb begin
    head_write = 1'b0;
    head_wdata = '{valid: 1'b1, entry: s3_q.entry};
    next_we    = 1'b0;
    next_waddr = s3_q.entry;
    next_wdata = old_head;
    prev_we    = 1'b0;
    prev_waddr = old_head.entry;
    prev_wdata = s3_q.entry;
    meta_we    = s3_valid_q && !s3_replay_q;
    meta_waddr = s3_q.entry;
    meta_wdata = s3_meta_q;

    if (do_insert) begin
      head_write = 1'b1;
      next_we = 1'b1;
      prev_we = old_head.valid;
      meta_wdata = '{
          deadline: s3_q.deadline,
          drain: s3_drain_q,
          level: s3_level_q,
          bucket: s3_bucket_q,
          lane: lane,
          armed: 1'b1,
          linked: 1'b1
      };
    end else if (do_update) begin
      meta_wdata.deadline = s3_q.deadline;
      meta_wdata.armed    = 1'b1;
    end else if (do_unlink) begin
      head_write        = unlink_was_head;
      head_wdata        = s3_next_q;
      next_we           = !unlink_was_head;
      next_waddr        = s3_prev_q;
      next_wdata        = s3_next_q;
      prev_we           = s3_next_q.valid;
      prev_waddr        = s3_next_q.entry;
      prev_wdata        = s3_prev_q;
      meta_wdata.armed  = 1'b0;
      meta_wdata.linked = 1'b0;
    end else if (do_fire || do_drop) begin
      meta_wdata.armed  = 1'b0;
      meta_wdata.linked = 1'b0;
    end else if (do_cancel) begin
      meta_wdata.armed = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket heads and slot holds
  // ---------------------------------------------------------------------------

  nr_tmr_heads #(
      .NumHeads(NumHeads),
      .entry_t (entry_t),
      .link_t  (link_t)
  ) u_heads (
      .clk         (clk),
      .rst_n       (rst_n),
      .read        (head_read),
      .read_head   (head_read_idx),
      .read_link   (head_link),
      .commit_head (s3_head_q),
      .commit_valid(commit_valid),
      .commit_lane (commit_lane),
      .write       (head_write),
      .write_lane  (lane),
      .write_link  (head_wdata),
      .write_other (head_link[!lane].entry),
      .insert      (do_insert),
      .detach      (start_go || detach_go),
      .detach_head (start_go ? start_head : detach_head)
  );

  // An expiry that a later request replaces leaves the hold to that request
  nr_tmr_hold #(
      .NumSlots(NumSlots),
      .entry_t (entry_t)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .request       (req_fire),
      .request_cancel(tmr_req.cancel),
      .request_entry (req_entry),
      .fire          (do_fire && !push_stale),
      .fire_entry    (s3_q.entry),
      .hold          (hold)
  );

  // Replay queue. The head replays as an unlink and then an arm.
  logic   [ReplayDepth-1:0] replay_shift_valid;
  entry_t                   replay_shift_entry   [ReplayDepth];
  time_t                    replay_shift_deadline[ReplayDepth];
  logic                     replay_pop;
  logic   [ReplayDepth-1:0] replay_join;

  assign replay_pop  = replay_go && replay_arm_q;

  // A relink joins behind the last one waiting
  assign replay_join = ~replay_shift_valid & {replay_shift_valid[ReplayDepth-2:0], 1'b1};

  always_comb begin
    replay_shift_valid = replay_valid_q;
    replay_shift_entry = replay_entry_q;
    replay_shift_deadline = replay_deadline_q;
    if (replay_pop) begin
      replay_shift_valid = replay_valid_q >> 1;
      for (int unsigned index = 0; index + 1 < ReplayDepth; index++) begin
        replay_shift_entry[index]    = replay_entry_q[index+1];
        replay_shift_deadline[index] = replay_deadline_q[index+1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q <= '0;
      replay_arm_q   <= 1'b0;
      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        replay_entry_q[index]    <= '0;
        replay_deadline_q[index] <= '0;
      end
    end else begin
      replay_valid_q    <= replay_shift_valid;
      replay_entry_q    <= replay_shift_entry;
      replay_deadline_q <= replay_shift_deadline;
      if (replay_pop) begin
        replay_arm_q <= 1'b0;
      end else if (replay_go) begin
        replay_arm_q <= 1'b1;
      end

      for (int unsigned index = 0; index < ReplayDepth; index++) begin
        if (do_replay && replay_join[index]) begin
          replay_valid_q[index]    <= 1'b1;
          replay_entry_q[index]    <= s3_q.entry;
          replay_deadline_q[index] <= s3_q.deadline;
        end
      end
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_kind_q   <= 1'b0;
      walk_level_q  <= '0;
      walk_load_q   <= 1'b0;
      walk_cur_q    <= '0;
      last_kind_q   <= 1'b0;
    end else begin
      walk_load_q <= start_go || detach_go;
      if (start_go) begin
        walk_active_q <= 1'b1;
        walk_kind_q   <= start_kind;
        walk_level_q  <= start_level;
        walk_cur_q    <= '0;
        last_kind_q   <= start_kind;
      end else if (detach_go) begin
        walk_level_q <= detach_level;
        walk_cur_q   <= '0;
      end else if (walk_active_q) begin
        // A lane waiting for its next pointer keeps its empty register
        for (int unsigned index = 0; index < 2; index++) begin
          if (walk_go && walk_lane == index[0]) begin
            walk_cur_q[index].valid <= 1'b0;
          end else if (!walk_pending[index]) begin
            walk_cur_q[index] <= walk_candidate[index];
          end
        end
        if (walk_done) begin
          walk_active_q <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expiries
  // ---------------------------------------------------------------------------

  assign push_stale = (in_valid_q && in_q.entry == s3_q.entry) ||
      (req_fire && req_entry == s3_q.entry);

  nr_tmr_expiry #(
      .NumSlots    (NumSlots),
      .Depth       (ExpiryDepth),
      .entry_t     (entry_t),
      .tmr_expiry_t(tmr_expiry_t)
  ) u_expiry (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (do_fire),
      .push_entry      (s3_q.entry),
      .push_stale      (push_stale),
      .req_fire        (req_fire),
      .req_entry       (req_entry),
      .count           (expiry_count),
      .tmr_expiry_valid(tmr_expiry_valid),
      .tmr_expiry_ready(tmr_expiry_ready),
      .tmr_expiry      (tmr_expiry)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_req_valid && !tmr_req_ready |=> tmr_req_valid && $stable(
      tmr_req
  ))
  else $error("nr_tmr request changed while stalled");

  req_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_req_valid |-> 32'(tmr_req.slot) < NumSlots)
  else $error("nr_tmr slot %0d beyond the slot count", tmr_req.slot);

  not_ready_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active |-> !tmr_req_ready && !s3_valid_q)
  else $error("nr_tmr request or commit while the entry words are cleared");

  expiry_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) do_fire |-> 32'(expiry_count) < ExpiryDepth)
  else $error("nr_tmr expiry FIFO overflow");

  replay_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_replay |-> !replay_valid_q[ReplayDepth-1] && !replay_pop)
  else $error("nr_tmr relink with the replay queue full");

  armed_is_linked :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_meta_q.armed |-> s2_meta_q.linked)
  else $error("nr_tmr armed entry outside the wheel");

  head_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start_go || detach_go) |-> !(s2_valid_q && (s2_insert || s2_unlink)))
  else $error("nr_tmr detach and stage 2 on the head read port");

  walk_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_replay |-> !(walk_active_q && s2_meta_q.drain == ref_q[s2_kind]))
  else $error("nr_tmr relink of an entry in the bucket being drained");

  unlink_in_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) do_unlink |-> old_head.valid)
  else $error("nr_tmr unlink from an empty bucket");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
