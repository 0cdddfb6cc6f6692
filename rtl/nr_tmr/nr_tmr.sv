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
  } meta_t;

  typedef enum logic [2:0] {
    OP_ARM    = 3'd0,
    OP_CANCEL = 3'd1,
    OP_WALK   = 3'd2,
    OP_UNLINK = 3'd3
  } op_e;

  typedef struct packed {
    op_e    op;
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

  // now_q counts ticks of each kind. ref_q is the step the wheel has reached,
  // which trails now_q while a backlog of buckets is drained.
  logic  [31:0] duration;
  time_t [ 1:0] now_q;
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
      .now_q          (now_q),
      .ref_q          (ref_q),
      .ref_plus_one_q (ref_plus_one_q),
      .ref_plus_span_q(ref_plus_span_q),
      .step_pending   (step_pending)
  );

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic   [NumEntries-1:0] armed_q;
  logic   [NumEntries-1:0] linked_q;
  logic   [           4:0] arm_pending;
  entry_t [           4:0] arm_pending_entry;

  // Link RAMs: next and previous pointers, deadline and bucket location
  logic                    next_re;
  entry_t                  next_raddr;
  link_t                   next_rdata;
  logic                    next_we;
  entry_t                  next_waddr;
  link_t                   next_wdata;
  logic                    prev_re;
  entry_t                  prev_raddr;
  entry_t                  prev_rdata;
  logic                    prev_we;
  entry_t                  prev_waddr;
  entry_t                  prev_wdata;
  logic                    meta_re;
  entry_t                  meta_raddr;
  meta_t                   meta_rdata;
  logic                    meta_we;
  entry_t                  meta_waddr;
  meta_t                   meta_wdata;

  nr_ram_1r1w #(
      .Depth(NumEntries),
      .Width($bits(link_t))
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata),
      .re   (next_re),
      .raddr(next_raddr),
      .rdata(next_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumEntries),
      .Width(EntryW)
  ) u_prev_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (prev_we),
      .waddr(prev_waddr),
      .wdata(prev_wdata),
      .re   (prev_re),
      .raddr(prev_raddr),
      .rdata(prev_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumEntries),
      .Width($bits(meta_t))
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (meta_we),
      .waddr(meta_waddr),
      .wdata(meta_wdata),
      .re   (meta_re),
      .raddr(meta_raddr),
      .rdata(meta_rdata)
  );

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------

  logic  in_valid_q;
  op_t   in_q;
  logic  in_go;
  logic  ready_en_q;
  logic  req_fire;
  time_t req_deadline;

  assign tmr_req_ready = ready_en_q && (!in_valid_q || in_go);
  assign req_fire = tmr_req_valid && tmr_req_ready;

  // The deadline is taken at acceptance, one tick past the duration, so a
  // timer never fires before its full duration has passed.
  assign req_deadline = now_q[tmr_req.kind] + time_t'(duration) + time_t'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
      in_valid_q <= 1'b0;
      in_q       <= '0;
    end else begin
      ready_en_q <= 1'b1;
      if (req_fire) begin
        in_valid_q    <= 1'b1;
        in_q.op       <= tmr_req.cancel ? OP_CANCEL : OP_ARM;
        in_q.entry    <= entry_of(tmr_req.kind, tmr_req.slot);
        in_q.deadline <= req_deadline;
      end else if (in_go) begin
        in_valid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic s1_valid_q;
  op_t s1_q;
  logic s2_valid_q;
  op_t s2_q;
  meta_t s2_meta_q;
  link_t s2_next_q;
  entry_t s2_prev_q;
  time_t s2_delta_q;
  logic s2_early_q;

  // An entry is issued only when neither later stage holds the same entry, so
  // its RAM words are never read while a write to them is pending.
  function automatic logic entry_busy(entry_t entry, logic s1_valid, entry_t s1_entry,
                                      logic s2_valid, entry_t s2_entry);
    return (s1_valid && s1_entry == entry) || (s2_valid && s2_entry == entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Bucket walk
  // ---------------------------------------------------------------------------

  logic                         walk_active_q;
  logic                         walk_kind_q;
  logic      [      LevelW-1:0] walk_level_q;
  link_t                        walk_cur_q;
  logic                         walk_returning;
  link_t                        walk_candidate;
  logic                         start_want;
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

  assign start_want = (!walk_active_q || walk_done) && (|step_pending);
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

  assign walks_in_flight = 3'((s1_valid_q && s1_q.op == OP_WALK)) +
      3'((s2_valid_q && s2_q.op == OP_WALK));
  assign expiry_room = (32'(expiry_count) + 32'(walks_in_flight)) < ExpiryDepth;

  // The next pointer of a walked entry is issued straight from the RAM output,
  // so a bucket drains at one entry per cycle.
  assign walk_returning = s1_valid_q && s1_q.op == OP_WALK;
  assign walk_candidate = walk_returning ? next_rdata : walk_cur_q;
  assign walk_done = walk_active_q && !walk_candidate.valid && walk_level_q == '0;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // A relink found at the commit stage replays as an unlink and then an arm.
  // Nothing else issues in between, so no later request for the entry can
  // overtake it.
  logic   replay_valid_q;
  logic   replay_arm_q;
  entry_t replay_entry_q;
  time_t  replay_deadline_q;
  logic   replay_go;
  logic   spare_valid_q;
  entry_t spare_entry_q;
  time_t  spare_deadline_q;
  logic   pipe_empty;
  logic   issue_valid;
  op_t    issue_op;

  assign pipe_empty = !s1_valid_q && !s2_valid_q;

  always_comb begin
    replay_go   = 1'b0;
    start_go    = 1'b0;
    detach_go   = 1'b0;
    walk_go     = 1'b0;
    in_go       = 1'b0;
    issue_valid = 1'b0;
    issue_op    = '0;

    if (replay_valid_q) begin
      if (replay_arm_q) begin
        replay_go = !entry_busy(replay_entry_q, s1_valid_q, s1_q.entry, s2_valid_q, s2_q.entry);
      end else begin
        replay_go = pipe_empty;
      end
      issue_valid       = replay_go;
      issue_op.op       = replay_arm_q ? OP_ARM : OP_UNLINK;
      issue_op.entry    = replay_entry_q;
      issue_op.deadline = replay_deadline_q;
    end else if (start_want) begin
      // A step moves the wheel cursor. Stage 1 already places against the
      // moved cursor, but a commit in stage 2 was placed against the old one.
      start_go = !s2_valid_q;
    end else if (walk_active_q && walk_candidate.valid) begin
      walk_go = !entry_busy(walk_candidate.entry, s1_valid_q, s1_q.entry, s2_valid_q, s2_q.entry) &&
          expiry_room;
      issue_valid = walk_go;
      issue_op.op = OP_WALK;
      issue_op.entry = walk_candidate.entry;
    end else if (walk_active_q && walk_level_q != '0) begin
      detach_go = 1'b1;
    end

    if (!replay_valid_q && !start_want && !walk_go && !detach_go && in_valid_q) begin
      in_go       = !entry_busy(in_q.entry, s1_valid_q, s1_q.entry, s2_valid_q, s2_q.entry);
      issue_valid = in_go;
      issue_op    = in_q;
    end
  end

  // RAM reads for the issued operation
  always_comb begin
    next_re    = issue_valid && (issue_op.op == OP_WALK || issue_op.op == OP_UNLINK);
    prev_re    = issue_valid && issue_op.op == OP_UNLINK;
    meta_re    = issue_valid && issue_op.op != OP_CANCEL;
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
      s1_valid_q <= issue_valid;
      if (issue_valid) begin
        s1_q <= issue_op;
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
  // Stage 2: placement
  // ---------------------------------------------------------------------------

  logic                    s2_kind;
  logic                    delta_positive;
  logic      [ LevelW-1:0] place_level;
  logic      [BucketW-1:0] place_bucket;
  time_t                   place_drain;
  head_idx_t               place_head;
  link_t                   place_old_head;

  assign s2_kind    = s2_q.entry[EntryW-1];
  assign place_head = head_of(s2_kind, place_level, place_bucket);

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

  // ---------------------------------------------------------------------------
  // Stage 2: commit
  // ---------------------------------------------------------------------------

  logic      do_insert;
  logic      do_unlink;
  logic      do_fire;
  logic      do_drop;
  logic      do_update;
  logic      do_replay;
  head_idx_t unlink_head;
  logic      unlink_was_head;
  logic      expiry_push;
  logic      push_stale;
  entry_t    req_entry;
  logic      s2_linked;
  logic      s2_armed;
  link_t     unlink_old_head;
  link_t     start_old_head;
  link_t     detach_old_head;

  assign unlink_head     = head_of(s2_kind, s2_meta_q.level, s2_meta_q.bucket);
  assign unlink_was_head = unlink_old_head.valid && unlink_old_head.entry == s2_q.entry;


  always_comb begin
    do_insert = 1'b0;
    do_unlink = 1'b0;
    do_fire   = 1'b0;
    do_drop   = 1'b0;
    do_update = 1'b0;
    do_replay = 1'b0;
    if (s2_valid_q) begin
      case (s2_q.op)
        OP_ARM: begin
          if (!s2_linked) begin
            do_insert = 1'b1;
          end else if (s2_early_q) begin
            do_replay = 1'b1;
          end else begin
            do_update = 1'b1;
          end
        end
        OP_WALK: begin
          if (!s2_armed) begin
            do_drop = 1'b1;
          end else if (!delta_positive) begin
            do_fire = 1'b1;
          end else begin
            do_insert = 1'b1;
          end
        end
        OP_UNLINK: do_unlink = 1'b1;
        default:   ;
      endcase
    end
  end

  // RAM writes
  always_comb begin
    next_we = 1'b0;
    next_waddr = s2_q.entry;
    next_wdata = place_old_head;
    prev_we = 1'b0;
    prev_waddr = place_old_head.entry;
    prev_wdata = s2_q.entry;
    meta_we = 1'b0;
    meta_waddr = s2_q.entry;
    meta_wdata = '{
        deadline: s2_q.deadline,
        drain: place_drain,
        level: place_level,
        bucket: place_bucket
    };

    if (do_insert) begin
      next_we = 1'b1;
      prev_we = place_old_head.valid;
      meta_we = 1'b1;
    end else if (do_update) begin
      meta_we    = 1'b1;
      meta_wdata = s2_meta_q;
      meta_wdata.deadline = s2_q.deadline;
    end else if (do_unlink) begin
      next_we    = !unlink_was_head;
      next_waddr = s2_prev_q;
      next_wdata = s2_next_q;
      prev_we    = s2_next_q.valid;
      prev_waddr = s2_next_q.entry;
      prev_wdata = s2_prev_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Bucket heads and entry flags
  // ---------------------------------------------------------------------------

  nr_tmr_heads #(
      .NumHeads(NumHeads),
      .link_t  (link_t)
  ) u_heads (
      .clk        (clk),
      .rst_n      (rst_n),
      .place_head (place_head),
      .place_old  (place_old_head),
      .insert     (do_insert),
      .insert_link('{valid: 1'b1, entry: s2_q.entry}),
      .unlink_head(unlink_head),
      .unlink_old (unlink_old_head),
      .unlink     (do_unlink && unlink_was_head),
      .unlink_link(s2_next_q),
      .start_head (start_head),
      .start_old  (start_old_head),
      .start      (start_go),
      .detach_head(detach_head),
      .detach_old (detach_old_head),
      .detach     (detach_go)
  );

  nr_tmr_flags #(
      .NumSlots(NumSlots),
      .entry_t (entry_t)
  ) u_flags (
      .clk          (clk),
      .rst_n        (rst_n),
      .commit_valid (s2_valid_q),
      .commit_entry (s2_q.entry),
      .commit_arm   (s2_q.op == OP_ARM),
      .commit_cancel(s2_q.op == OP_CANCEL),
      .commit_fire  (do_fire),
      .commit_insert(do_insert),
      .commit_remove(do_fire || do_drop || do_unlink),
      .armed        (s2_armed),
      .linked       (s2_linked),
      .pending      (arm_pending),
      .pending_entry(arm_pending_entry),
      .armed_bits   (armed_q),
      .linked_bits  (linked_q),
      .hold         (hold)
  );

  // Replay register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_valid_q    <= 1'b0;
      replay_arm_q      <= 1'b0;
      replay_entry_q    <= '0;
      replay_deadline_q <= '0;
      spare_valid_q     <= 1'b0;
      spare_entry_q     <= '0;
      spare_deadline_q  <= '0;
    end else begin
      // The operation issued right behind a relink can need one too, and
      // waits in the spare register.
      if (do_replay && !replay_valid_q) begin
        replay_valid_q    <= 1'b1;
        replay_arm_q      <= 1'b0;
        replay_entry_q    <= s2_q.entry;
        replay_deadline_q <= s2_q.deadline;
      end else if (do_replay) begin
        spare_valid_q    <= 1'b1;
        spare_entry_q    <= s2_q.entry;
        spare_deadline_q <= s2_q.deadline;
      end else if (replay_go && !replay_arm_q) begin
        replay_arm_q <= 1'b1;
      end else if (replay_go) begin
        replay_valid_q    <= spare_valid_q;
        replay_arm_q      <= 1'b0;
        replay_entry_q    <= spare_entry_q;
        replay_deadline_q <= spare_deadline_q;
        spare_valid_q     <= 1'b0;
      end
    end
  end

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_kind_q   <= 1'b0;
      walk_level_q  <= '0;
      walk_cur_q    <= '0;
      last_kind_q   <= 1'b0;
    end else begin
      if (start_go) begin
        walk_active_q <= 1'b1;
        walk_kind_q   <= start_kind;
        walk_level_q  <= start_level;
        walk_cur_q    <= start_old_head;
        last_kind_q   <= start_kind;
      end else if (detach_go) begin
        walk_level_q <= detach_level;
        walk_cur_q   <= detach_old_head;
      end else if (walk_active_q) begin
        if (walk_go) begin
          walk_cur_q.valid <= 1'b0;
        end else begin
          walk_cur_q <= walk_candidate;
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

  assign expiry_push = do_fire;
  assign req_entry = entry_of(tmr_req.kind, tmr_req.slot);
  assign push_stale  = (in_valid_q && in_q.entry == s2_q.entry) ||
      (req_fire && req_entry == s2_q.entry);

  nr_tmr_expiry #(
      .NumSlots    (NumSlots),
      .Depth       (ExpiryDepth),
      .entry_t     (entry_t),
      .tmr_expiry_t(tmr_expiry_t)
  ) u_expiry (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (expiry_push),
      .push_entry      (s2_q.entry),
      .push_stale      (push_stale),
      .req_fire        (req_fire),
      .req_entry       (req_entry),
      .count           (expiry_count),
      .tmr_expiry_valid(tmr_expiry_valid),
      .tmr_expiry_ready(tmr_expiry_ready),
      .tmr_expiry      (tmr_expiry)
  );

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------

  // An arm holds its slot from acceptance, before it reaches the armed bits
  assign arm_pending = {
    spare_valid_q,
    replay_valid_q,
    s2_valid_q && s2_q.op == OP_ARM,
    s1_valid_q && s1_q.op == OP_ARM,
    in_valid_q && in_q.op == OP_ARM
  };
  assign arm_pending_entry = {spare_entry_q, replay_entry_q, s2_q.entry, s1_q.entry, in_q.entry};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  logic [NumEntries-1:0] replay_mask;


  // The replayed arm is outside the wheel until its own commit
  always_comb begin
    replay_mask = '0;
    if (replay_valid_q) begin
      replay_mask[replay_entry_q] = 1'b1;
    end
    if (spare_valid_q) begin
      replay_mask[spare_entry_q] = 1'b1;
    end
    if (s1_valid_q && s1_q.op == OP_ARM) begin
      replay_mask[s1_q.entry] = 1'b1;
    end
    if (s2_valid_q && s2_q.op == OP_ARM) begin
      replay_mask[s2_q.entry] = 1'b1;
    end
  end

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

  expiry_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      expiry_push |-> 32'(expiry_count) < ExpiryDepth)
  else $error("nr_tmr expiry FIFO overflow");

  one_spare :
  assert property (@(posedge clk) disable iff (!rst_n) do_replay |-> !replay_go && !spare_valid_q)
  else $error("nr_tmr relink with both replay registers taken");

  armed_is_linked :
  assert property (@(posedge clk) disable iff (!rst_n) ((armed_q & ~linked_q & ~replay_mask) == '0))
  else $error("nr_tmr armed entry outside the wheel");

  walk_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_q.op == OP_ARM && s2_linked && s2_early_q |->
      !(walk_active_q && s2_meta_q.drain == ref_q[s2_kind]))
  else $error("nr_tmr relink of an entry in the bucket being drained");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
