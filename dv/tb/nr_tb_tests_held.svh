// =============================================================================
// nr_tb_tests_held.svh
// Flush of a QP held back from sending
// =============================================================================

  localparam int unsigned HeldCycles = 4000;
  localparam int unsigned FlushSlackCycles = 2000;
  localparam int unsigned SlowRateCode = 63;
  localparam int unsigned SlowRateEntry = 65535;
  localparam int unsigned LongRnrTicks = 100000;
  localparam int unsigned DebtQuantum = 64;
  localparam int unsigned FillerWrs = 128;
  localparam int unsigned FillerSges = 16;

  // First and only request opcodes, one per message
  localparam int StartOpcodes[9] = '{8'h00, 8'h04, 8'h05, 8'h06, 8'h0a, 8'h0b, 8'h0c, 8'h13, 8'h14};

  // ---------------------------------------------------------------------------
  // Frame counts and drops
  // ---------------------------------------------------------------------------

  // Counts frames by direction, destination QPN and opcode, and drops every
  // A-to-B frame toward a QPN of the drop set
  class held_filter extends nr_tb_link_filter;
    bit          drop_qpns [int];
    int unsigned counts    [longint];

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      longint key;
      key = key_of(direction, int'(info.dest_qpn), int'(info.opcode));
      if (counts.exists(key)) counts[key]++;
      else counts[key] = 1;
      return direction == A_TO_B && drop_qpns.exists(int'(info.dest_qpn));
    endfunction

    function longint key_of(nr_tb_direction_e direction, int dest_qpn, int opcode);
      return {31'h0, direction == B_TO_A, 24'(dest_qpn), 8'(opcode)};
    endfunction

    function int unsigned count(nr_tb_direction_e direction, int dest_qpn, int opcode);
      longint key;
      key = key_of(direction, dest_qpn, opcode);
      return counts.exists(key) ? counts[key] : 0;
    endfunction

    function int unsigned frames(nr_tb_direction_e direction, int dest_qpn);
      int unsigned total;
      total = 0;
      for (int op = 0; op < 256; op++) total += count(direction, dest_qpn, op);
      return total;
    endfunction

    function int unsigned messages(int dest_qpn);
      int unsigned total;
      total = 0;
      foreach (StartOpcodes[i]) total += count(A_TO_B, dest_qpn, StartOpcodes[i]);
      return total;
    endfunction
  endclass

  held_filter held;

  task automatic start_held();
    start_env();
    held = new;
    link.add_filter(held);
    env.create_cqs(3, 4);
  endtask

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // A pair with no ACK timer on A, so that an unanswered request stays
  // outstanding, and every A-to-B frame dropped unless pass is set
  task automatic held_pair(output nr_tb_qp qa, output nr_tb_qp qb, input int pmtu, input int sl,
                           input int rate = 0, input int max_rd = 8, input int max_sge = 4,
                           input bit pass = 1'b0, input int min_rnr_timer = 1);
    qa = env.new_qp(0, int'(next_qpn), max_sge);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), max_sge);
    next_qpn++;
    qa.pmtu = pmtu;
    qa.ipv6 = env.rng.chance(500);
    qa.sig_all = env.rng.chance(500);
    qb.sig_all = env.rng.chance(500);
    qa.sl = sl;
    qa.static_rate = rate;
    qa.max_rd = max_rd;
    qa.timeout = 0;
    qb.min_rnr_timer = min_rnr_timer;
    qa.sq_psn = pick_psn();
    qb.sq_psn = pick_psn();
    env.connect(qa, qb);
    if (!pass) held.drop_qpns[qb.qpn] = 1'b1;
    $display("[test] pair %h-%h PMTU %0d %s SQ PSN %06x SL %0d rate code %0d max_rd %0d", qa.qpn,
             qb.qpn, qa.mtu_bytes(), qa.ipv6 ? "IPv6" : "IPv4", qa.sq_psn, sl, rate, max_rd);
  endtask

  // Posts a Read of length bytes into a region of 1 GB pages
  task automatic post_long_read(nr_tb_qp qa, longint unsigned length);
    nr_tb_buffer target;
    nr_tb_wr wr;
    huge_buffer(0, length, target);
    wr = new;
    wr.opcode = WqeRead;
    wr.flags = env.rng.chance(500) ? WqeFlagSignaled : 0;
    wr_count++;
    wr.wr_id = {16'h0, 16'(qa.qpn), 32'(wr_count)};
    wr.add_sge(target.va, 32'(length), target.key);
    wr.raddr = 64'h0000_007f_0000_0000;
    wr.rkey = 32'h0000_1234;
    env.drivers[0].post_send(qa, wr);
  endtask

  // A Send and a Write behind the held message, both rung
  task automatic post_behind(nr_tb_qp qa, nr_tb_qp qb);
    int unsigned mtu;
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeSend, env.rng.range(1, 2 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, env.rng.range(1, 2 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
  endtask

  task automatic wait_messages(nr_tb_qp qb, int unsigned count, string what);
    longint unsigned start;
    start = engines[0].cycle();
    while (held.messages(qb.qpn) < count) begin
      if (engines[0].cycle() - start > 200000) begin
        fail($sformatf("%s: %0d of %0d messages toward QP %h left in 200,000 cycles", what,
                       held.messages(qb.qpn), count, qb.qpn));
      end
      engines[0].wait_cycles(32);
    end
  endtask

  // The held message must not have started HeldCycles later
  task automatic expect_held(nr_tb_qp qb, int unsigned sent, string what);
    engines[0].wait_cycles(HeldCycles);
    if (held.messages(qb.qpn) != sent) begin
      fail($sformatf("%s: %0d messages left, %0d expected before the held one", what,
                     held.messages(qb.qpn), sent));
    end
    $display("[test] %s: %0d messages sent, the next held for %0d cycles", what, sent, HeldCycles);
  endtask

  // Moves the QP to Error, then waits for a flush CQE of each of its wrs
  // posted WRs, in posting order as the model predicts, and for flush done.
  // Flush done must not be read before those CQEs are in the CQ. The bound
  // allows one WQE read and one CQE write for every WR and one more host
  // read, taken one after another, plus FlushSlackCycles for the pipelines
  // and the event read.
  task automatic expect_held_flush(nr_tb_qp qa, int wrs, string what);
    longint unsigned moved;
    longint unsigned bound;
    longint unsigned last_cqe;
    int unsigned read_cycles;
    int unsigned write_cycles;
    int owed;
    int found;
    bit done;
    string outcome;
    read_cycles = int'(plusarg_int("mem_read_latency", 480));
    write_cycles = int'(plusarg_int("mem_write_latency", 100));
    bound = 64'(wrs + 1) * 64'(read_cycles + write_cycles) + 64'(FlushSlackCycles);
    env.drivers[0].to_error(qa);
    moved = engines[0].cycle();
    $display("[test] %s: QP %h moved to Error at cycle %0d, %0d WRs to flush within %0d cycles",
             what, qa.qpn, moved, wrs, bound);
    nr_ref_run();
    owed = nr_ref_pending_qp(0, qa.qpn);
    if (owed != wrs) fail($sformatf("%s: the model owes %0d flush CQEs, not %0d", what, owed, wrs));

    last_cqe = moved;
    do begin
      engines[0].wait_cycles(32);
      env.drivers[0].drain_events();
      done = event_seen(0, EventFlushDone, qa.qpn);
      env.drivers[0].poll_all(found);
      if (nr_ref_pending_qp(0, qa.qpn) != owed) last_cqe = engines[0].cycle();
      owed = nr_ref_pending_qp(0, qa.qpn);
      if (done && owed != 0) begin
        fail($sformatf("%s: flush done read with %0d flush CQEs not yet in the CQ", what, owed));
      end
    end while (!done && engines[0].cycle() - moved <= bound);

    if (!done) begin
      outcome = $sformatf("%s: %0d cycles after the move to Error %0d of %0d flush CQEs owed",
                          what, engines[0].cycle() - moved, owed, wrs);
      if (owed != 0) outcome = {outcome, " (first: ", nr_ref_pending_text(0), ")"};
      fail({outcome, ", no flush done"});
    end
    $display("[test] %s: last flush CQE by cycle %0d, flush done by cycle %0d (%0d after the move)",
             what, last_cqe, engines[0].cycle(), engines[0].cycle() - moved);
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_debt
  // ---------------------------------------------------------------------------

  // A Read of 2^31 - 512 bytes at PMTU 4096 (2^19 PSNs, far inside the
  // window) is charged in full to an SL with a quantum of 64 bytes, which
  // leaves the SL in debt for millions of rounds (interface specification,
  // section 7.3). Its request is lost. A Send and a Write rung behind it must
  // stay held, and a move to Error must flush all three WRs in posting order
  // (section 4.3) and raise flush done (section 8).
  task automatic test_held_flush_debt();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sl;
    start_held();
    sl = int'(env.rng.below(16));
    env.drivers[0].write_reg(RegSlQuantum + 20'(4 * sl), DebtQuantum);
    held_pair(qa, qb, 5, sl);
    post_long_read(qa, (64'd1 << 31) - 512);
    env.drivers[0].ring_sq(qa);
    wait_messages(qb, 1, "long Read");
    post_behind(qa, qb);
    expect_held(qb, 1, "SL in debt");
    expect_held_flush(qa, 3, "SL in debt");
    env.finish("SL in debt");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_window
  // ---------------------------------------------------------------------------

  // At PMTU 256 a Read of 2^31 - 512 bytes takes 2^23 - 2 PSNs, and its
  // request is lost. The QP's SL has a quantum of 0, so every grant takes one
  // message and no debt holds the QP (section 7.3). A Send of three packets
  // behind it would take the outstanding PSNs past 2^23 and must be held
  // (section 9.2), with a Write behind it. A move to Error must flush all
  // three WRs and raise flush done.
  task automatic test_held_flush_window();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sl;
    start_held();
    sl = int'(env.rng.below(16));
    env.drivers[0].write_reg(RegSlQuantum + 20'(4 * sl), 32'd0);
    held_pair(qa, qb, 1, sl);
    post_long_read(qa, (64'd1 << 31) - 512);
    env.drivers[0].ring_sq(qa);
    wait_messages(qb, 1, "long Read");
    message(qa, qb, WqeSend, 3 * 256 - env.rng.below(200), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, env.rng.range(1, 512), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    expect_held(qb, 1, "PSN window");
    expect_held_flush(qa, 3, "PSN window");
    env.finish("PSN window");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_read_limit
  // ---------------------------------------------------------------------------

  // As many Reads as max_rd_atomic (1 to 4), whose requests are lost, then
  // one more Read or atomic that must wait for a credit, and a Send and a
  // Write behind it, all under one doorbell. A move to Error must flush
  // every WR and raise flush done.
  task automatic test_held_flush_read_limit();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int depth;
    int unsigned mtu;
    int op;
    start_held();
    depth = int'(env.rng.range(1, 4));
    held_pair(qa, qb, int'(env.rng.range(1, 5)), int'(env.rng.below(16)), 0, depth);
    mtu = qa.mtu_bytes();
    for (int i = 0; i < depth; i++) begin
      message(qa, qb, WqeRead, env.rng.range(1, 4 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    end
    op = env.rng.chance(500) ? WqeRead : env.rng.chance(500) ? WqeCmpSwap : WqeFetchAdd;
    message(qa, qb, op, env.rng.range(1, 4 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    post_behind(qa, qb);
    wait_messages(qb, depth, "Reads up to the limit");
    expect_held(qb, depth, "Read/Atomic limit");
    expect_held_flush(qa, depth + 3, "Read/Atomic limit");
    env.finish("Read/Atomic limit");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_fence
  // ---------------------------------------------------------------------------

  // One or two Reads or atomics whose requests are lost, then a fenced Send,
  // Write or Read that must wait for their answers (interface
  // specification, section 5.1), and a Send and a Write
  // behind it, all under one doorbell. A move to Error must flush every WR
  // and raise flush done.
  task automatic test_held_flush_fence();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int reads;
    int unsigned mtu;
    int op;
    start_held();
    held_pair(qa, qb, int'(env.rng.range(1, 5)), int'(env.rng.below(16)));
    mtu = qa.mtu_bytes();
    reads = int'(env.rng.range(1, 2));
    for (int i = 0; i < reads; i++) begin
      op = env.rng.chance(700) ? WqeRead : WqeFetchAdd;
      message(qa, qb, op, env.rng.range(1, 4 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    end
    case (env.rng.below(3))
      0: op = WqeSend;
      1: op = WqeWrite;
      default: op = WqeRead;
    endcase
    message(qa, qb, op, env.rng.range(1, 2 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0, null,
            null, WqeFlagFence);
    post_behind(qa, qb);
    wait_messages(qb, reads, "Reads ahead of the fence");
    expect_held(qb, reads, "fence");
    expect_held_flush(qa, reads + 3, "fence");
    env.finish("fence");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_paced
  // ---------------------------------------------------------------------------

  // A QP paced at 65,535 cycles per 64 bytes sends the first packet of a
  // Write of four to eight packets at PMTU 256 and then waits about 262,000
  // cycles for its next grant (section 7.3), with a Send and a Write rung
  // behind it. A move to Error must stop the Write in mid-message, flush
  // all three WRs and raise flush done.
  task automatic test_held_flush_paced();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned packets;
    start_held();
    env.drivers[0].write_reg(RegRateTable + 20'(4 * SlowRateCode), SlowRateEntry);
    held_pair(qa, qb, 1, int'(env.rng.below(16)), SlowRateCode);
    packets = env.rng.range(4, 8);
    message(qa, qb, WqeWrite, 256 * packets - env.rng.below(200), 2, env.rng.chance(500), 0, 1'b1,
            1'b0);
    post_behind(qa, qb);
    wait_messages(qb, 1, "paced Write");
    expect_held(qb, 1, "pacing");
    if (held.frames(A_TO_B, qb.qpn) >= packets) begin
      fail($sformatf("pacing: %0d packets of a %0d-packet paced Write left in %0d cycles",
                     held.frames(A_TO_B, qb.qpn), packets, HeldCycles));
    end
    expect_held_flush(qa, 3, "pacing");
    env.finish("pacing");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_rnr
  // ---------------------------------------------------------------------------

  // B has no receive WR, so A's Send draws an RNR NAK. A's RNR delay for
  // the NAK's timer code is set to 6.4 million cycles and its RNR retry is
  // endless. A Write and a Send rung during the wait must not leave, and a
  // move to Error must flush the NAKed Send and then both WRs (section 9.4)
  // and raise flush done.
  task automatic test_held_flush_rnr();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int code;
    int unsigned mtu;
    longint unsigned start;
    start_held();
    code = int'(env.rng.range(1, 31));
    env.drivers[0].write_reg(RegRnrTimerTable + 20'(4 * code), LongRnrTicks);
    held_pair(qa, qb, int'(env.rng.range(1, 5)), int'(env.rng.below(16)), 0, 8, 4, 1'b1, code);
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeSend, env.rng.range(1, 3 * mtu), 2, env.rng.chance(500), 0, 1'b0);
    start = engines[0].cycle();
    while (held.count(B_TO_A, qa.qpn, OpAck) == 0) begin
      if (engines[0].cycle() - start > 20000) fail("RNR: no RNR NAK in 20,000 cycles");
      engines[0].wait_cycles(32);
    end
    message(qa, qb, WqeWrite, env.rng.range(1, 2 * mtu), 2, env.rng.chance(500), 0, 1'b1, 1'b0);
    message(qa, qb, WqeSend, env.rng.range(1, 2 * mtu), 2, env.rng.chance(500), 0, 1'b0, 1'b0);
    env.drivers[0].ring_sq(qa);
    expect_held(qb, 1, "RNR wait");
    expect_held_flush(qa, 3, "RNR wait");
    env.finish("RNR wait");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_records
  // ---------------------------------------------------------------------------

  // Two filler QPs send 128 Writes each of 16 SGEs, whose packets are lost,
  // so that they hold the 4,096 SGEs of the tracker pool. A Write, a Send
  // and a Write rung on a third QP must then wait for a record, and a move
  // of that QP to Error must flush its three WRs and raise flush done while
  // the fillers still hold the pool. The fillers are moved to Error last.
  task automatic test_held_flush_records();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp fillers[2];
    nr_tb_qp peers[2];
    nr_tb_buffer source;
    nr_tb_buffer sink;
    nr_tb_wr wr;
    int unsigned sent;
    int unsigned mtu;
    longint unsigned start;
    start_held();

    // Fillers
    buffer(0, 64, AccLocalWrite, source);
    buffer(1, 64, AccRemoteWrite, sink);
    for (int f = 0; f < 2; f++) begin
      held_pair(fillers[f], peers[f], int'(env.rng.range(1, 5)), int'(env.rng.below(16)), 0, 8,
                FillerSges);
      for (int i = 0; i < FillerWrs; i++) begin
        wr = new;
        wr.opcode = WqeWrite;
        wr.flags = env.rng.chance(500) ? WqeFlagSignaled : 0;
        wr_count++;
        wr.wr_id = {16'h0, 16'(fillers[f].qpn), 32'(wr_count)};
        for (int s = 0; s < FillerSges; s++) wr.add_sge(source.va + 64'(4 * s), 4, source.key);
        wr.raddr = sink.va;
        wr.rkey = sink.key;
        env.drivers[0].post_send(fillers[f], wr);
      end
      nr_ref_qp_abort_status(0, fillers[f].qpn, WcWrFlushErr);
      env.drivers[0].ring_sq(fillers[f]);
    end
    start = engines[0].cycle();
    do begin
      if (engines[0].cycle() - start > 400000) begin
        fail($sformatf("tracker pool: %0d of %0d filler Writes left in 400,000 cycles", sent,
                       2 * FillerWrs));
      end
      engines[0].wait_cycles(64);
      sent = held.messages(peers[0].qpn) + held.messages(peers[1].qpn);
    end while (sent < 2 * FillerWrs);
    $display("[test] %0d filler Writes of %0d SGEs sent by cycle %0d", sent, FillerSges,
             engines[0].cycle());

    // Target QP
    held_pair(qa, qb, int'(env.rng.range(1, 5)), int'(env.rng.below(16)));
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeWrite, env.rng.range(1, 2 * mtu), 1, env.rng.chance(500), 0, 1'b1, 1'b0);
    post_behind(qa, qb);
    expect_held(qb, 0, "tracker pool");
    expect_held_flush(qa, 3, "tracker pool");

    for (int f = 0; f < 2; f++) env.drivers[0].to_error(fillers[f]);
    env.finish("tracker pool");
  endtask

  // ---------------------------------------------------------------------------
  // held_flush_sqd
  // ---------------------------------------------------------------------------

  // Four Writes of two to six packets are rung and the QP is moved to SQD
  // once the first packet has left. A Send and a Write rung in SQD must not
  // leave (section 4.3), and a move to Error must flush all six WRs, none
  // of which is acknowledged, and raise flush done.
  task automatic test_held_flush_sqd();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    start_held();
    held_pair(qa, qb, int'(env.rng.range(1, 5)), int'(env.rng.below(16)));
    mtu = qa.mtu_bytes();
    for (int i = 0; i < 4; i++) begin
      message(qa, qb, WqeWrite, env.rng.range(mtu + 1, 6 * mtu), 2, env.rng.chance(500), 0, 1'b1,
              1'b0);
    end
    env.drivers[0].ring_sq(qa);
    wait_messages(qb, 1, "Writes before SQD");
    env.drivers[0].modify_ok(qa, AttrState, QpsSqd, "SQD");
    engines[0].wait_cycles(HeldCycles);
    post_behind(qa, qb);
    engines[0].wait_cycles(HeldCycles);
    if (held.messages(qb.qpn) > 4) begin
      fail($sformatf("SQD: %0d messages left, but the two rung in SQD must wait",
                     held.messages(qb.qpn)));
    end
    $display("[test] SQD: %0d of 4 Writes sent before the drain, the Send and Write rung in SQD held",
             held.messages(qb.qpn));
    expect_held_flush(qa, 6, "SQD");
    env.finish("SQD");
  endtask

  // ---------------------------------------------------------------------------
  // error_after_refused_record
  // ---------------------------------------------------------------------------

  // Filler Writes of 16 SGEs, spread over eight QPs, take all but a few
  // SGEs of the tracker pool. 18 to 28 held QPs with 3 to 7 signaled Sends,
  // Writes and Reads each then run out of records part way through their
  // lists, and wait for a record with later requests of theirs in flight.
  // CQE writes take 800 to 2,500 cycles, and every QP is moved to Error by
  // MODIFY_QP commands posted back to back in a drawn order, so the records
  // freed by one flush wake QPs that are about to be flushed. Every WR must
  // complete exactly once with WR_FLUSH_ERR, in posting order per QP
  // (interface specification, sections 4.3 and 5.3).
  localparam int RefusedFillerQps = 8;

  task automatic test_error_after_refused_record();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp all[$];
    nr_tb_qp fillers[$];
    nr_tb_qp peers[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer source;
    nr_tb_buffer sink;
    nr_tb_wr wr;
    int counts[$];
    int order[$];
    int unsigned free_sges;
    int unsigned filler_sges;
    int filler_wrs;
    int sges;
    int qps;
    int wrs;
    int posted;
    int op;
    int partial;
    int idle;
    int unsigned sent;
    int unsigned last_sent;
    longint unsigned start;
    start_held();

    // Fillers
    free_sges = int'(plusarg_int("refused_free_sges", env.rng.range(24, 160)));
    filler_sges = 4096 - free_sges;
    filler_wrs = int'((filler_sges + FillerSges - 1) / FillerSges);
    buffer(0, 64, AccLocalWrite, source);
    buffer(1, 64, AccRemoteWrite, sink);
    for (int f = 0; f < RefusedFillerQps; f++) begin
      held_pair(a, b, int'(env.rng.range(1, 5)), int'(env.rng.below(16)), 0, 8, FillerSges);
      fillers.push_back(a);
      peers.push_back(b);
    end
    for (int i = 0; i < filler_wrs; i++) begin
      sges = filler_sges >= FillerSges ? int'(FillerSges) : int'(filler_sges);
      filler_sges -= sges;
      a = fillers[i%RefusedFillerQps];
      wr = new;
      wr.opcode = WqeWrite;
      wr.flags = WqeFlagSignaled;
      wr_count++;
      wr.wr_id = {16'h0, 16'(a.qpn), 32'(wr_count)};
      for (int s = 0; s < sges; s++) wr.add_sge(source.va + 64'(4 * s), 4, source.key);
      wr.raddr = sink.va;
      wr.rkey = sink.key;
      env.drivers[0].post_send(a, wr);
    end
    foreach (fillers[f]) env.drivers[0].ring_sq(fillers[f]);
    start = engines[0].cycle();
    do begin
      if (engines[0].cycle() - start > 400000) begin
        fail($sformatf("tracker pool: %0d of %0d filler Writes left in 400,000 cycles", sent,
                       filler_wrs));
      end
      engines[0].wait_cycles(64);
      sent = 0;
      foreach (peers[f]) sent += held.messages(peers[f].qpn);
    end while (sent < filler_wrs);
    $display("[test] %0d filler Writes sent by cycle %0d, %0d SGEs of the pool left", sent,
             engines[0].cycle(), free_sges);

    // Held QPs, rung together
    qps = int'(env.rng.range(18, 28));
    posted = 0;
    for (int q = 0; q < qps; q++) begin
      held_pair(a, b, int'(env.rng.range(1, 5)), int'(env.rng.below(16)));
      qa.push_back(a);
      qb.push_back(b);
      wrs = int'(env.rng.range(3, 7));
      counts.push_back(wrs);
      for (int i = 0; i < wrs; i++) begin
        case (env.rng.below(3))
          0: op = WqeSend;
          1: op = WqeWrite;
          default: op = WqeRead;
        endcase
        message(a, b, op, env.rng.range(1, 400), int'(env.rng.range(1, 4)), 1'b1, 0, 1'b0, 1'b0);
      end
      posted += wrs;
    end
    foreach (qa[q]) env.drivers[0].ring_sq(qa[q]);

    // Sending stops at the engine's limits
    last_sent = link.sent[A_TO_B];
    idle = 0;
    start = engines[0].cycle();
    while (idle < 8) begin
      engines[0].wait_cycles(500);
      idle = link.sent[A_TO_B] == last_sent ? idle + 1 : 0;
      last_sent = link.sent[A_TO_B];
      if (engines[0].cycle() - start > 200000) fail("the held QPs kept sending for 200,000 cycles");
    end
    sent = 0;
    partial = 0;
    foreach (qa[q]) begin
      sent += held.messages(qb[q].qpn);
      if (held.messages(qb[q].qpn) != 0 && held.messages(qb[q].qpn) < counts[q]) partial++;
    end
    $display("[test] %0d QPs, %0d of %0d WRs sent by cycle %0d, %0d QPs stopped part way", qps,
             sent, posted, engines[0].cycle(), partial);
    if (sent == posted) fail("every WR was sent, so no QP ran out of records");
    if (partial == 0) fail("no QP was stopped after some of its WRs were sent");

    // Every QP to Error, back to back, with slow CQE writes
    nr_tb_top.u_node_a.u_mem.set_latency(int'(plusarg_int("mem_read_latency", 480)), 800);
    nr_tb_top.u_node_a.u_mem.set_jitter(int'(plusarg_int("mem_read_jitter", 0)), 1700);
    all = {qa, fillers};
    shuffle(order, all.size());
    $display("[test] MODIFY_QP to Error of %0d QPs from cycle %0d", all.size(), engines[0].cycle());
    env.drivers[0].start_posting();
    foreach (order[i]) env.drivers[0].to_error(all[order[i]]);
    env.drivers[0].stop_posting();
    env.finish("every QP to Error after refused records");
  endtask
