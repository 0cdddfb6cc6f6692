// =============================================================================
// nr_tmr_check.sv
// Timer wheel instance driven against a firing-time model
// =============================================================================

module nr_tmr_check
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg      = NR_CFG_REDUCED,
    parameter string       Name     = "tmr",
    parameter int unsigned AckTick  = 4,
    parameter int unsigned RnrTick  = 3,
    parameter int unsigned MaxDur   = 3000,
    parameter int unsigned NumOps   = 3000,
    parameter int unsigned SlotSpan = 64
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned Span = 1 << ($clog2(Cfg.tmr_buckets) * Cfg.tmr_levels);

  // A request is kept away from an entry this many cycles before its
  // earliest firing time, because an expiry already on its way cannot be
  // recalled.
  localparam longint Margin = 400;

  // Pipeline latency from the deadline tick to the expiry handshake
  localparam longint Slack = 24;

  localparam int unsigned MaxTickCycles = (AckTick > RnrTick) ? AckTick : RnrTick;
  localparam int unsigned Levels = Cfg.tmr_levels;

  // Lateness bound of the datasheet past one tick: every linked entry is
  // walked at most once per level, a step costs at most 4 * Levels + 2
  // cycles of its own, and a tick of at least twice that keeps the backlog
  // of steps within a factor of two.
  localparam longint DrainBound = 2 * (longint'(Levels) * NumEntries + 4 * Levels + 2);
  localparam longint MaxTick = longint'(MaxTickCycles);

  // Duration of code 0 in the one-bucket phase, in ticks
  localparam int unsigned OneBucketTicks = 40;

  // Moving deadlines: a level 2 and a level 1 duration of the full wheel,
  // both past the span of the small one, at a short tick
  localparam int unsigned MovingLongTicks = 5000;
  localparam int unsigned MovingShortTicks = 100;
  localparam int unsigned MovingRounds = 150;
  localparam int unsigned MovingTick = 8;

  logic                          rst_n;
  nr_csr_t                       csr;
  logic                          tbl_wr_valid;
  nr_tbl_wr_t                    tbl_wr;
  logic                          req_valid;
  logic                          req_ready;
  nr_tmr_req_t                   req;
  logic                          expiry_valid;
  logic                          expiry_ready;
  nr_tmr_expiry_t                expiry;
  logic           [NumSlots-1:0] hold;

  nr_tmr #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr          (tbl_wr),
      .tmr_req_valid   (req_valid),
      .tmr_req_ready   (req_ready),
      .tmr_req         (req),
      .tmr_expiry_valid(expiry_valid),
      .tmr_expiry_ready(expiry_ready),
      .tmr_expiry      (expiry),
      .hold            (hold)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  int unsigned table_ticks     [         2] [32];
  bit          armed           [NumEntries];
  longint      earliest        [NumEntries];
  longint      latest          [NumEntries];
  longint      cycle;
  longint      last_change     [NumEntries];
  int unsigned rng;
  int unsigned fired;
  int unsigned cancels;
  int unsigned arms;
  int unsigned relinks;
  longint      worst_late;
  longint      heavy_late;
  longint      strict_late;
  longint      full_late;
  longint      one_bucket_late;
  longint      moving_late;
  int unsigned one_bucket_arms;
  int unsigned span_fired;
  longint      armed_ticks     [NumEntries];
  longint      slack_now;
  int unsigned ready_percent;
  longint      wait_cycles;

  function automatic int unsigned next_random();
    return nr_unit_pkg::lcg(rng);
  endfunction

  // Tick lengths in cycles, changed only while nothing is armed
  int unsigned tick_cycles[2];

  function automatic int unsigned tick_of(int unsigned kind);
    return tick_cycles[kind];
  endfunction

  task automatic set_ticks(int unsigned ack_cycles, int unsigned rnr_cycles);
    tick_cycles[0] = ack_cycles;
    tick_cycles[1] = rnr_cycles;
    @(negedge clk);
    observe();
    csr.ack_tick = ack_cycles;
    csr.rnr_tick = rnr_cycles;
    // The running countdown finishes at the old length
    for (int unsigned settle = 0; settle < 2 * MaxTickCycles + 4; settle++) idle_cycle();
  endtask

  task automatic fail(string message);
    nr_unit_pkg::count_error(errors, 10, Name, cycle, message);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Driver helpers
  // ---------------------------------------------------------------------------

  // Every helper runs from a negedge. Inputs set there are sampled at the
  // next posedge, whose index is cycle + 1.
  task automatic idle_cycle();
    @(negedge clk);
    observe();
  endtask

  // Expiry handshake seen at the coming posedge
  task automatic observe();
    int unsigned entry;
    longint      at;
    expiry_ready = ((next_random() % 100) < ready_percent);
    if (expiry_valid && expiry_ready && rst_n) begin
      at    = cycle + 1;
      entry = 32'({expiry.kind, expiry.slot[$clog2(NumSlots)-1:0]});
      if (32'(expiry.slot) >= NumSlots) begin
        fail($sformatf("expiry for slot %0d out of range", expiry.slot));
      end else if (!armed[entry]) begin
        fail($sformatf("expiry for entry %0d that is not armed", entry));
      end else if (at < earliest[entry]) begin
        fail($sformatf("entry %0d fired %0d cycles early", entry, earliest[entry] - at));
      end else begin
        if (at - earliest[entry] > worst_late) worst_late = at - earliest[entry];
        if (at > latest[entry] + slack_now) begin
          fail($sformatf("entry %0d fired %0d cycles late", entry, at - latest[entry]));
        end
        armed[entry] = 1'b0;
        last_change[entry] = at;
        fired++;
        if (armed_ticks[entry] >= longint'(Span)) span_fired++;
      end
    end
  endtask

  task automatic load_tables();
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned code = 0; code < 32; code++) begin
        @(negedge clk);
        observe();
        tbl_wr_valid = 1'b1;
        tbl_wr.addr  = (kind == 0 ? REG_ACK_TIMER_TABLE : REG_RNR_TIMER_TABLE) + 20'(4 * code);
        tbl_wr.data  = table_ticks[kind][code];
      end
    end
    @(negedge clk);
    observe();
    tbl_wr_valid = 1'b0;
  endtask

  // One request, held until accepted
  task automatic request(int unsigned entry, bit cancel, int unsigned code, bit late_ok = 1'b0);
    longint start;
    int unsigned kind;
    longint duration;
    kind = entry / NumSlots;
    @(negedge clk);
    observe();
    req_valid  = 1'b1;
    req        = '0;
    req.slot   = nr_slot_t'(entry % NumSlots);
    req.kind   = nr_tmr_kind_e'(kind);
    req.cancel = cancel;
    req.code   = 5'(code);
    start      = cycle;
    while (!req_ready) begin
      @(negedge clk);
      observe();
    end
    if (cycle - start > wait_cycles) wait_cycles = cycle - start;
    if (!late_ok && armed[entry] && cycle + 1 >= earliest[entry]) begin
      fail($sformatf("request for entry %0d accepted after its firing time", entry));
    end
    if (cancel) begin
      armed[entry] = 1'b0;
      cancels++;
    end else begin
      duration = longint'(table_ticks[kind][code]) * tick_of(kind);
      if (armed[entry] && cycle + 1 + duration < earliest[entry]) relinks++;
      armed[entry]    = 1'b1;
      armed_ticks[entry] = longint'(table_ticks[kind][code]);
      earliest[entry] = cycle + 1 + duration;
      latest[entry]   = cycle + 1 + duration + longint'(tick_of(kind));
      arms++;
    end
    last_change[entry] = cycle + 1;
    @(negedge clk);
    observe();
    req_valid = 1'b0;
  endtask

  // Entries near their firing time are left alone
  function automatic bit touchable(int unsigned entry);
    return !armed[entry] || (earliest[entry] > cycle + Margin);
  endfunction

  function automatic int unsigned pick_code(int unsigned kind);
    int unsigned choice;
    choice = next_random() % 100;
    if (choice < 45) return 1 + next_random() % 9;
    if (choice < 80) return 10 + next_random() % 10;
    if (choice < 97) return 20 + next_random() % 8;
    if (kind == 0 && choice < 99) return 31;
    return 28 + next_random() % 3;
  endfunction

  task automatic check_overdue();
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (armed[entry] && cycle > latest[entry] + slack_now + 4) begin
        fail($sformatf("entry %0d missed its deadline", entry));
        armed[entry] = 1'b0;
      end
    end
  endtask

  // Hold must cover every armed entry not yet due, and be low once nothing
  // is armed. A due entry may already sit in the expiry queue.
  function automatic bit due_later(int unsigned entry);
    return armed[entry] && cycle > last_change[entry] + 1 && cycle + 2 < earliest[entry];
  endfunction

  always @(negedge clk) begin
    if (rst_n && !done) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        if ((due_later(slot) || due_later(NumSlots + slot)) && !hold[slot]) begin
          fail($sformatf("hold low for armed slot %0d", slot));
        end
      end
    end
  end

  task automatic check_idle();
    for (int unsigned settle = 0; settle < 64; settle++) idle_cycle();
    if (hold != '0) fail("hold still set with nothing armed");
    if (expiry_valid) fail("expiry pending with nothing armed");
  endtask

`ifdef NR_TMR_TRACE
  int trace_entry = -1;
  string trace_name;
  initial begin
    void'($value$plusargs("trace=%d", trace_entry));
    if (!$value$plusargs("trace_name=%s", trace_name)) trace_name = "";
  end
  always @(posedge clk) begin
    if (trace_name == Name && u_dut.s3_valid_q && u_dut.s3_q.entry == trace_entry) begin
      $display(
          "%s c%0d S3 op=%0d dl=%0d armed=%0d linked=%0d ins=%0d upd=%0d rep=%0d fire=%0d drop=%0d unl=%0d lvl=%0d bkt=%0d drain=%0d ref=%0d",
          Name, cycle, u_dut.s3_q.op, u_dut.s3_q.deadline, u_dut.s3_meta_q.armed,
          u_dut.s3_meta_q.linked, u_dut.s3_insert_q, u_dut.s3_update_q, u_dut.s3_replay_q,
          u_dut.s3_fire_q, u_dut.s3_drop_q, u_dut.s3_unlink_q, u_dut.s3_level_q, u_dut.s3_bucket_q,
          u_dut.s3_drain_q, u_dut.ref_q[u_dut.s3_q.entry[$clog2(NumEntries)-1]]);
    end
    if (trace_name == Name && req_valid && req_ready && {req.kind, req.slot[$clog2(
            NumSlots
        )-1:0]} == trace_entry)
      $display("%s c%0d REQ cancel=%0d code=%0d", Name, cycle, req.cancel, req.code);
  end
`endif

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic reset_model();
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      armed[entry]       = 1'b0;
      earliest[entry]    = 0;
      latest[entry]      = 0;
      last_change[entry] = 0;
    end
  endtask

  // Slot reuse: a long timer is cancelled or overtaken by a short one
  task automatic directed_reuse();
    int unsigned entry;
    for (int unsigned round = 0; round < 8; round++) begin
      entry = (round * 37 + 5) % NumEntries;
      request(entry, 1'b0, (round % 2 == 0) ? 31 : 27);
      for (int unsigned gap = 0; gap < 20 + round * 10; gap++) idle_cycle();
      if (round % 4 < 2) request(entry, 1'b1, 0);
      request(entry, 1'b0, 2 + round);
    end
    while (fired < 8) begin
      idle_cycle();
      if (cycle % 256 == 0) check_overdue();
      if (cycle > 400000) begin
        fail("directed reuse timers never fired");
        break;
      end
    end
    for (int unsigned round = 0; round < 8; round++) begin
      entry = (round * 37 + 5) % NumEntries;
      if (armed[entry]) fail($sformatf("reused entry %0d still armed", entry));
    end
  endtask

  // Three short timers fire while expiries are stalled. Of the two not on
  // the port, one is cancelled and one armed again for longer, and neither
  // queued expiry may come out.
  task automatic directed_stale();
    int unsigned entries     [3];
    int unsigned offered;
    int unsigned touched;
    longint      limit;
    longint      late_before;
    late_before   = worst_late;
    entries       = '{1, 2, 3};
    ready_percent = 0;
    slack_now     = 4000;
    foreach (entries[index]) request(entries[index], 1'b0, 1);
    for (int unsigned gap = 0; gap < 4 * MaxTickCycles + 40; gap++) idle_cycle();
    if (u_dut.expiry_count < 3) fail("stalled expiries did not queue up");
    offered = expiry_valid ? 32'({expiry.kind, expiry.slot[$clog2(NumSlots)-1:0]}) : NumEntries;
    touched = 0;
    foreach (entries[index]) begin
      if (entries[index] != offered) begin
        request(entries[index], touched == 0, 12, 1'b1);
        touched++;
      end
    end
    ready_percent = 100;
    limit = cycle + 1100 * MaxTick;
    while (cycle < limit && (armed[1] || armed[2] || armed[3])) idle_cycle();
    if (armed[1] || armed[2] || armed[3]) fail("a timer armed again never fired");
    slack_now  = Slack;
    worst_late = late_before;
  endtask

  // Every entry of both kinds is armed for one duration within a few ticks,
  // so a few buckets of each wheel hold them all. Every expiry must come
  // within one tick plus the drain bound of its deadline.
  task automatic directed_full_bucket();
    longint late_before;
    longint limit;
    bit     busy;
    late_before = worst_late;
    worst_late  = 0;
    slack_now   = DrainBound;
    for (int unsigned slot = 0; slot < SlotSpan; slot++) begin
      request(slot, 1'b0, 10);
      request(NumSlots + slot, 1'b0, 10);
    end
    limit = cycle + longint'(table_ticks[0][10] + table_ticks[1][10] + 4) * MaxTick + DrainBound;
    do begin
      idle_cycle();
      busy = 1'b0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) busy |= armed[entry];
    end while (busy && cycle < limit);
    if (busy) fail("timers of a full bucket never fired");
    check_overdue();
    full_late  = worst_late;
    worst_late = late_before;
    slack_now  = Slack;
  endtask

  // Tables of falling durations make every arm of the phase fall due in the
  // same tick, or the next one where the arms straddle a tick edge. Each
  // wheel then drains one bucket that holds all its entries, which is the
  // worst case for the lateness bound.
  task automatic directed_one_bucket();
    int unsigned saved       [2] [32];
    int unsigned code        [2];
    int unsigned next_slot   [2];
    int unsigned kind;
    longint      late_before;
    longint      start;
    longint      limit;
    bit          busy;
    saved       = table_ticks;
    late_before = worst_late;
    worst_late  = 0;
    slack_now   = DrainBound;
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned c = 0; c < 32; c++) table_ticks[k][c] = OneBucketTicks - c;
    end
    load_tables();

    start           = cycle;
    next_slot[0]    = 0;
    next_slot[1]    = 0;
    kind            = 0;
    one_bucket_arms = 0;
    forever begin
      for (int unsigned k = 0; k < 2; k++) code[k] = int'((cycle + 1 - start) / tick_of(k));
      if (code[0] > 30 || code[1] > 30) break;
      if (next_slot[0] >= SlotSpan && next_slot[1] >= SlotSpan) break;
      if (next_slot[kind] < SlotSpan) begin
        request(kind * NumSlots + next_slot[kind], 1'b0, code[kind]);
        next_slot[kind]++;
        one_bucket_arms++;
      end
      kind = 1 - kind;
    end

    limit = cycle + longint'(OneBucketTicks + 4) * MaxTick + DrainBound;
    do begin
      idle_cycle();
      busy = 1'b0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) busy |= armed[entry];
    end while (busy && cycle < limit);
    if (busy) fail("timers due in one bucket never fired");
    check_overdue();
    one_bucket_late = worst_late;
    worst_late      = late_before;
    slack_now       = Slack;
    table_ticks     = saved;
    load_tables();
  endtask

  // Re-arms that keep moving a deadline later, as the ACK timer does on
  // progress. The entries sit at level 1 and level 2 of a full wheel (past
  // the span of the small one) when their buckets drain, and each must be
  // linked again by its remaining time and fire only at its last deadline.
  task automatic directed_moving_deadline();
    int unsigned saved       [2] [32];
    int unsigned entries     [4];
    int unsigned codes       [4];
    int unsigned rounds;
    int unsigned fired_start;
    longint      late_before;
    longint      limit;
    bit          busy;
    saved             = table_ticks;
    late_before       = worst_late;
    worst_late        = 0;
    table_ticks[0][2] = MovingLongTicks;
    table_ticks[0][3] = MovingShortTicks;
    table_ticks[1][2] = MovingLongTicks;
    table_ticks[1][3] = MovingShortTicks;
    load_tables();
    set_ticks(MovingTick, MovingTick);

    fired_start = fired;
    entries     = '{7, NumSlots + 9, 11, NumSlots + 13};
    codes       = '{2, 2, 3, 3};
    foreach (entries[index]) request(entries[index], 1'b0, codes[index]);

    // Each entry is armed again with its own code at half its duration, so
    // its deadline never comes while the re-arms go on
    for (rounds = 0; rounds < MovingRounds; rounds++) begin
      for (int unsigned gap = 0; gap < MovingShortTicks / 2 * MovingTick; gap++) idle_cycle();
      for (int unsigned index = 2; index < 4; index++) request(entries[index], 1'b0, codes[index]);
      if (rounds % (MovingLongTicks / MovingShortTicks) == 0) begin
        for (int unsigned index = 0; index < 2; index++)
        request(entries[index], 1'b0, codes[index]);
      end
    end
    if (fired != fired_start) fail("a timer fired while its deadline kept moving");

    limit = cycle + longint'(MovingLongTicks + 4) * MovingTick + 1000;
    do begin
      idle_cycle();
      busy = 1'b0;
      foreach (entries[index]) busy |= armed[entries[index]];
    end while (busy && cycle < limit);
    if (busy) fail("a timer whose deadline moved never fired");
    check_overdue();
    moving_late = worst_late;
    worst_late  = late_before;
    set_ticks(AckTick, RnrTick);
    table_ticks = saved;
    load_tables();
  endtask

  // Durations past the wheel span park at the top level until in range
  task automatic directed_span();
    int unsigned entry;
    for (int unsigned code = 28; code < 31; code++) begin
      entry = NumSlots + code;
      request(entry, 1'b0, code);
    end
  endtask

  // The cap bounds how many entries can share a bucket, so that a bucket
  // drains within a tick and the one-tick bound can be checked.
  task automatic random_traffic(int unsigned count, int unsigned gap_percent,
                                int unsigned armed_cap);
    int unsigned entry;
    int unsigned kind;
    int unsigned armed_count;
    for (int unsigned op = 0; op < count; op++) begin
      entry = (next_random() % 2) * NumSlots + next_random() % SlotSpan;
      kind = entry / NumSlots;
      armed_count = 0;
      foreach (armed[index]) armed_count += armed[index];
      if (touchable(entry) && (armed[entry] || armed_count < armed_cap)) begin
        if (armed[entry] && next_random() % 100 < 35) begin
          request(entry, 1'b1, 0);
        end else begin
          request(entry, 1'b0, pick_code(kind));
        end
      end
      while (next_random() % 100 < gap_percent) idle_cycle();
      if (op % 64 == 0) check_overdue();
    end
  endtask

  task automatic drain_all();
    bit busy;
    longint limit;
    limit = cycle + (longint'(MaxDur) + 2) * MaxTick + 1000;
    for (int unsigned entry = 0; entry < NumEntries; entry++) begin
      if (armed[entry] && earliest[entry] > limit) begin
        request(entry, 1'b1, 0);
      end
    end
    do begin
      idle_cycle();
      if (cycle % 256 == 0) check_overdue();
      busy = 1'b0;
      for (int unsigned entry = 0; entry < NumEntries; entry++) busy |= armed[entry];
    end while (busy && cycle < limit + 2000);
    if (busy) begin
      for (int unsigned entry = 0; entry < NumEntries; entry++) begin
        if (armed[entry]) begin
          fail($sformatf(
               "entry %0d still armed after the drain limit, due at %0d", entry, earliest[entry]));
          armed[entry] = 1'b0;
        end
      end
    end
    check_idle();
  endtask

  task automatic fill_tables();
    for (int unsigned kind = 0; kind < 2; kind++) begin
      table_ticks[kind][0] = 0;
      table_ticks[kind][1] = 1;
      for (int unsigned code = 2; code < 10; code++)
      table_ticks[kind][code] = 1 + next_random() % 63;
      for (int unsigned code = 10; code < 20; code++) begin
        table_ticks[kind][code] = 64 + next_random() % 960;
      end
      for (int unsigned code = 20; code < 28; code++) begin
        table_ticks[kind][code] = 1024 + next_random() % (MaxDur - 1024);
      end
      // Past the span of a small wheel, and past several spans
      table_ticks[kind][28] = Span + 3;
      table_ticks[kind][29] = (Span * 5 < MaxDur) ? Span * 5 + 1 : MaxDur;
      table_ticks[kind][30] = MaxDur;
      table_ticks[kind][31] = (kind == 0) ? 32'hffff_ffff : MaxDur - 1;
    end
  endtask

  initial begin
    done            = 1'b0;
    span_fired      = 0;
    heavy_late      = 0;
    strict_late     = 0;
    full_late       = 0;
    one_bucket_late = 0;
    moving_late     = 0;
    one_bucket_arms = 0;
    errors          = 0;
    cycle           = 0;
    fired           = 0;
    cancels         = 0;
    arms            = 0;
    relinks         = 0;
    worst_late      = 0;
    wait_cycles     = 0;
    rst_n           = 1'b0;
    csr             = '0;
    csr.ack_tick    = AckTick;
    csr.rnr_tick    = RnrTick;
    tick_cycles[0]  = AckTick;
    tick_cycles[1]  = RnrTick;
    tbl_wr_valid    = 1'b0;
    tbl_wr          = '0;
    req_valid       = 1'b0;
    req             = '0;
    expiry_ready    = 1'b0;
    ready_percent   = 100;
    slack_now       = Slack;
    reset_model();
    #1;
    rng = seed ^ 32'h5eed_0000 ^ Name.len();
    fill_tables();

    repeat (5) @(negedge clk);
    if (req_ready) fail("request ready during reset");
    rst_n = 1'b1;
    load_tables();

    // The entry words are cleared after reset before the first request
    while (!req_ready) idle_cycle();

    directed_reuse();
    directed_stale();
    directed_span();
    random_traffic(NumOps, 50, 24);
    drain_all();
    directed_full_bucket();
    directed_one_bucket();
    directed_moving_deadline();

    // Heavy load: every entry can be armed, so cascades of whole buckets
    // delay firing past the one-tick bound. Order, loss and never-early are
    // still checked, with lateness bounded loosely.
    slack_now   = 16 * MaxTick;
    strict_late = worst_late;
    worst_late  = 0;
    random_traffic(NumOps, 10, NumEntries);
    drain_all();
    heavy_late    = worst_late;
    worst_late    = strict_late;
    slack_now     = Slack;

    // Backpressure on expiries: only order and lateness under stall
    ready_percent = 40;
    slack_now     = 400;
    random_traffic(NumOps / 2, 60, 24);
    drain_all();
    ready_percent = 100;
    slack_now     = Slack;

    // Reset in mid-traffic, then a request in the first cycle after it. The
    // tables are cleared by reset, so that arm fires on the next tick.
    random_traffic(NumOps / 4, 40, 24);
    @(negedge clk);
    rst_n = 1'b0;
    reset_model();
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned code = 0; code < 32; code++) table_ticks[kind][code] = 0;
    end
    req_valid = 1'b1;
    req       = '0;
    req.slot  = nr_slot_t'(3);
    req.code  = 5'd1;
    for (int unsigned hold_cycle = 0; hold_cycle < 3; hold_cycle++) begin
      @(negedge clk);
      if (req_ready) fail("request ready during reset");
      if (expiry_valid) fail("expiry valid during reset");
      if (hold != '0) fail("hold set during reset");
    end
    rst_n = 1'b1;
    while (!req_ready) begin
      @(negedge clk);
      observe();
    end
    armed[3]       = 1'b1;
    earliest[3]    = cycle + 1;
    latest[3]      = cycle + 1 + longint'(AckTick);
    last_change[3] = cycle + 1;
    @(negedge clk);
    observe();
    req_valid = 1'b0;
    while (armed[3] && cycle < latest[3] + Slack + 8) idle_cycle();
    if (armed[3]) fail("first arm after reset never fired");
    fill_tables();
    load_tables();
    random_traffic(NumOps / 4, 50, 24);
    drain_all();

    if (relinks == 0) fail("no arm ever moved a linked entry earlier");
    if (Span < MaxDur && span_fired == 0) fail("no timer past the wheel span fired");
    $display(
        "%s: %0d arms, %0d cancels, %0d relinks, %0d fired (%0d past the span), latest %0d cycles past the deadline (%0d under heavy load, %0d with every entry in a few buckets, %0d with %0d entries of both wheels falling due together, bound %0d, %0d with moving deadlines), longest request wait %0d",
        Name, arms, cancels, relinks, fired, span_fired, worst_late, heavy_late, full_late,
        one_bucket_late, one_bucket_arms, MaxTick + DrainBound, moving_late, wait_cycles);
    done = 1'b1;
  end

endmodule
