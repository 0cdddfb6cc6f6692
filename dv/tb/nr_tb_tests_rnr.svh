// =============================================================================
// nr_tb_tests_rnr.svh
// RNR backoff, flush, retry counts and record use
// =============================================================================

  // Posts one receive of at least length bytes on qb and rings its RQ
  task automatic post_receive(nr_tb_qp qb, int unsigned length, nr_tb_buffer given = null);
    nr_tb_wr rwr;
    nr_tb_buffer target;
    target = given;
    if (target == null) buffer(qb.engine, length, AccLocalWrite, target, qb.pd);
    rwr = new;
    wr_count++;
    rwr.wr_id = {16'hcafe, 16'(qb.qpn), 32'(wr_count)};
    rwr.add_sge(target.va, length, target.key);
    env.drivers[qb.engine].post_recv(qb, rwr);
    env.drivers[qb.engine].ring_rq(qb);
  endtask

  // Transmissions of the first packet of a message from engine A
  function automatic int sends_of(nr_tb_qp qb, int unsigned psn);
    return wires.count(A_TO_B, qb.qpn, -1, int'(psn & 32'hffffff));
  endfunction

  // A Send without a receive is followed by two WRs already on the wire
  // when the RNR NAK arrives. Either the driver moves the QP to Error in the
  // backoff, or a finite RNR count runs out. All three WRs complete in
  // posting order, and with a finite count the Send was sent exactly
  // rnr_retry + 1 times.
  task automatic rnr_behind(bit to_error, int rnr_retry);
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    int unsigned send_length;
    int unsigned later_psn;
    start_wires();
    env.create_cqs(3, 4);
    if (rnr_retry < 0) rnr_retry = int'(env.rng.range(1, 3));
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 2, 1'b1, pick_psn(), 7,
              rnr_retry, 14, 8, 16, 31);
    mtu = qa.mtu_bytes();
    send_length = 2 * mtu + env.rng.range(1, mtu);
    later_psn = qa.sq_psn + 32'(packets_of(send_length, mtu));

    // The Send's first packet is held on the link until the WRs behind it
    // have left, so they are on the wire when the RNR NAK comes back.
    link.delay_max = 4000;
    link.delay_frame(A_TO_B, link.sent[A_TO_B] + 1);
    message(qa, qb, WqeSend, send_length, 1, 1'b1, 0, 1'b0, 1'b0);
    message(qa, qb, WqeWrite, 2 * mtu, 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, env.rng.range(1, mtu), 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, 1, 100000, "RNR NAK");
    if (sends_of(qb, later_psn) == 0) begin
      fail($sformatf("the WR behind the Send (PSN %06x) was not on the wire at the RNR NAK",
                     later_psn & 32'hffffff));
    end
    if (to_error) env.drivers[0].to_error(qa);
    env.finish("RNR with WRs behind");
    link.delay_max = int'(plusarg_int("link_delay_max", 2000));
    if (!to_error && sends_of(qb, qa.sq_psn) != rnr_retry + 1) begin
      fail($sformatf("Send sent %0d times with rnr_retry %0d", sends_of(qb, qa.sq_psn), rnr_retry));
    end
  endtask

  task automatic test_rnr_flush_in_flight();
    rnr_behind(1'b1, 7);
  endtask

  task automatic test_rnr_exhausted_in_flight();
    rnr_behind(1'b0, -1);
  endtask

  // Every RNR NAK arrives twice. With rnr_retry 1 the Send must still get
  // its one retry, and with rnr_retry 7 it is sent once per RNR NAK plus once.
  task automatic test_dr23_rnr_duplicate_nak();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int rounds;
    start_wires();
    env.create_cqs(3, 4);
    link.dup_per_mille[B_TO_A] = 1000;
    for (int phase = 0; phase < 2; phase++) begin
      rounds = phase == 0 ? 1 : 3;
      make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 2, 1'b1, pick_psn(), 7,
                phase == 0 ? 1 : 7, 14, 8, 16, 31);
      message(qa, qb, WqeSend, env.rng.range(1, 3 * qa.mtu_bytes()), 1, 1'b1, 0, 1'b0);
      wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, rounds, 200000, "RNR NAK");
      post_receive(qb, 3 * qa.mtu_bytes());
      env.finish("duplicated RNR NAK");
      if (sends_of(qb, qa.sq_psn) != rounds + 1) begin
        fail($sformatf("Send sent %0d times after %0d duplicated RNR NAKs, rnr_retry %0d",
                       sends_of(qb, qa.sq_psn), rounds, qa.rnr_retry));
      end
    end
    link.dup_per_mille[B_TO_A] = 0;
  endtask

  // After the RNR NAK for a Send, forged sequence-error NAKs at the same PSN
  // (as if for the Write behind it) reach the requester during the backoff.
  // They must be dropped uncounted: with retry count 1 and rnr_retry 1 the
  // Send still completes after one resend, and with rnr_retry 7 after one
  // resend per RNR NAK.
  task automatic test_dr23_rnr_sequence_nak();
    nr_tb_qp qa;
    nr_tb_qp qb;
    wire_frame rnr;
    nr_tb_bytes_t forged;
    int rounds;
    start_wires();
    env.create_cqs(3, 4);
    for (int phase = 0; phase < 2; phase++) begin
      rounds = phase == 0 ? 1 : 2;
      make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 2, 1'b1, pick_psn(), 1,
                phase == 0 ? 1 : 7, 14, 8, 16, 31);
      link.delay_max = 4000;
      link.delay_frame(A_TO_B, link.sent[A_TO_B] + 1);
      message(qa, qb, WqeSend, env.rng.range(1, qa.mtu_bytes()), 1, 1'b1, 0, 1'b0, 1'b0);
      message(qa, qb, WqeWrite, env.rng.range(1, qa.mtu_bytes()), 1, 1'b1, 0, 1'b1, 1'b0);
      env.drivers[0].ring_sq(qa);
      for (int r = 1; r <= rounds; r++) begin
        wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, r, 200000, "RNR NAK");
        rnr = null;
        foreach (wires.frames[i]) begin
          if (wires.frames[i].direction == B_TO_A && wires.frames[i].dest_qpn == qa.qpn &&
              wires.frames[i].opcode == OpAck && wires.frames[i].syndrome[6:5] == 2'b01)
            rnr = wires.frames[i];
        end
        forged = forge_syndrome(rnr, 8'h60);
        for (int k = 0; k < 2; k++) begin
          link.inject(B_TO_A, forged, 1'b0, engines[0].cycle());
          engines[0].wait_cycles(200);
        end
      end
      post_receive(qb, qa.mtu_bytes());
      env.finish("sequence-error NAK in RNR backoff");
      link.delay_max = int'(plusarg_int("link_delay_max", 2000));
      if (sends_of(qb, qa.sq_psn) != rounds + 1) begin
        fail($sformatf("Send sent %0d times after %0d RNR NAKs, each followed by two sequence-error NAKs",
                       sends_of(qb, qa.sq_psn), rounds));
      end
    end
  endtask

  // Fails the test when engine A sends the NAKed PSN, or any packet of the
  // QP after the link latency and two frames, before the RNR timer of an
  // RNR NAK has run. The NAK's wire cycle is the earliest it can arrive, and
  // the driver loads RNR code c (c > 0) as c + 1 RNR ticks.
  function automatic void check_rnr_quiet(nr_tb_qp qa, nr_tb_qp qb, string what);
    longint unsigned backoff;
    longint unsigned settle;
    longint unsigned nak_cycle;
    int unsigned nak_psn;
    int unsigned code;
    settle = 64'(link.latency) + 512;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != B_TO_A || wires.frames[i].dest_qpn != qa.qpn ||
          wires.frames[i].opcode != OpAck || wires.frames[i].syndrome[6:5] != 2'b01)
        continue;
      code = wires.frames[i].syndrome[4:0];
      backoff = 64'(code == 0 ? 64 : code + 1) * 64'(plusarg_int("rnr_tick", 64));
      nak_cycle = wires.frames[i].cycle;
      nak_psn = wires.frames[i].psn;
      foreach (wires.frames[k]) begin
        if (wires.frames[k].direction != A_TO_B || wires.frames[k].dest_qpn != qb.qpn ||
            wires.frames[k].cycle <= nak_cycle || wires.frames[k].cycle >= nak_cycle + backoff)
          continue;
        if (wires.frames[k].psn == nak_psn || wires.frames[k].cycle >= nak_cycle + settle) begin
          fail($sformatf("%s: PSN %06x sent at cycle %0d, %0d cycles after the RNR NAK at %06x with a backoff of %0d",
                         what, wires.frames[k].psn, wires.frames[k].cycle,
                         wires.frames[k].cycle - nak_cycle, nak_psn, backoff));
        end
      end
    end
  endfunction

  // A QP in RNR backoff sends nothing until its RNR timer has run, whether
  // a doorbell for a new WR arrives in the backoff (first part) or the QP is
  // paced and its next message waits for its rate when the NAK arrives
  // (second part). No receive is ever posted, so the Send is sent exactly
  // rnr_retry + 1 times and completes with RNR_RETRY_EXC_ERR, and the WRs
  // behind it are flushed.
  task automatic test_dr28_rnr_park();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    start_wires();
    env.create_cqs(3, 4);

    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 2, 1'b1, pick_psn(), 7,
              int'(env.rng.range(2, 3)), 14, 8, 16, 31);
    message(qa, qb, WqeSend, env.rng.range(1, qa.mtu_bytes()), 1, 1'b1, 0, 1'b0);
    for (int r = 1; r <= qa.rnr_retry; r++) begin
      wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, r, 200000, "RNR NAK");
      engines[0].wait_cycles(int'(env.rng.range(1, 2000)));
      message(qa, qb, WqeWrite, env.rng.range(1, 2 * qa.mtu_bytes()), 1, 1'b1);
    end
    env.finish("doorbells in RNR backoff");
    check_rnr_quiet(qa, qb, "doorbell in backoff");
    if (sends_of(qb, qa.sq_psn) != qa.rnr_retry + 1) begin
      fail($sformatf("Send sent %0d times with rnr_retry %0d and doorbells in the backoff",
                     sends_of(qb, qa.sq_psn), qa.rnr_retry));
    end

    // Rate code 30 is 60 cycles per 64 bytes, so after a 4 KB Send the next
    // message waits about 3,840 cycles for its rate, within the backoff
    qa = env.new_qp(0, int'(next_qpn), 2);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), 2);
    next_qpn++;
    qa.pmtu = 3;
    qa.static_rate = 30;
    qa.rnr_retry = int'(env.rng.range(2, 3));
    qa.min_rnr_timer = 31;
    qb.min_rnr_timer = 31;
    qa.sq_psn = pick_psn();
    env.connect(qa, qb);
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeSend, 4 * mtu, 2, 1'b1, 0, 1'b0, 1'b0);
    for (int i = 0; i < 3; i++) message(qa, qb, WqeWrite, mtu, 1, 1'b1, 0, 1'b1, i == 2);
    env.finish("paced QP in RNR backoff");
    check_rnr_quiet(qa, qb, "paced QP in backoff");
    if (sends_of(qb, qa.sq_psn) != qa.rnr_retry + 1) begin
      fail($sformatf("paced Send sent %0d times with rnr_retry %0d", sends_of(qb, qa.sq_psn),
                     qa.rnr_retry));
    end
  endtask

  // A Send whose PSNs wrap gets an RNR NAK and is sent again from its first
  // PSN once the receive is posted.
  task automatic test_rnr_psn_wrap();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned length;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 1, env.rng.chance(500), 2, 1'b1, 32'hffffff - env.rng.below(2), 7, 7, 14, 8,
              16, 31);
    length = 4 * qa.mtu_bytes() + env.rng.range(1, 200);
    message(qa, qb, WqeSend, length, 2, 1'b1, 0, 1'b0);
    message(qa, qb, WqeWrite, 600, 1, 1'b1);
    wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, 1, 100000, "RNR NAK");
    post_receive(qb, length);
    env.finish("RNR across PSN wrap");
    if (sends_of(qb, qa.sq_psn) < 2) fail("the Send was not sent again from its first PSN");
  endtask

  // CQE writes of one CQ of engine A, each with the number of CQEs written
  // before it that the driver had not yet read
  class cqe_pace extends nr_tb_cqe_observer;
    nr_tb_cq         cq;
    int unsigned     read_before;
    int unsigned     written;
    int unsigned     unread_peak;
    longint unsigned unread_sum;
    longint unsigned first_cycle;
    longint unsigned last_cycle;

    function new(nr_tb_cq cq);
      this.cq = cq;
      read_before = cq.seen;
    endfunction

    virtual function void cqe(int engine, int cqn, bit [511:0] line);
      int unsigned unread;
      if (engine != 0 || cqn != cq.cqn) return;
      unread = read_before + written - cq.seen;
      if (written == 0) first_cycle = now_cycle();
      last_cycle = now_cycle();
      unread_sum += longint'(unread);
      if (unread > unread_peak) unread_peak = unread;
      written++;
      $display("[cqe a] cycle %0d cq %0d written wr_id %h qpn %h unread %0d", now_cycle(), cqn,
               line[0+:64], line[16*8+:24], unread);
    endfunction
  endclass

  // Prints the flow table of the completion phase before the completion
  // limit can end the run
  task automatic rnr_flow_report(cqe_pace pace);
    longint unsigned start;
    start = engines[0].cycle();
    while ((nr_ref_pending(0) != 0 || nr_ref_pending(1) != 0) &&
           engines[0].cycle() - start < longint'(env.completion_limit) - 1024) begin
      engines[0].wait_cycles(256);
    end
    $display("[test] %0d CQEs of cq %0d written from cycle %0d to %0d, unread at a write %0.2f on average, %0d at most",
             pace.written, pace.cq.cqn, pace.first_cycle, pace.last_cycle,
             real'(pace.unread_sum) / real'(pace.written > 0 ? pace.written : 1), pace.unread_peak);
    if (pace.written > 1) flow_report("rnr_record_starvation", pace.first_cycle, engines[0].cycle());
  endtask

  // Many QPs loop on RNR NAKs with rnr_retry 7. A Write on another QP to a
  // healthy peer must still complete within a bound, because a QP in RNR
  // backoff holds no tracker record.
  task automatic test_rnr_record_starvation();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer source;
    nr_tb_buffer target;
    cqe_pace pace;
    int qps;
    int found;
    longint unsigned start;
    longint unsigned bound;
    start_wires();
    wires.keep = 1'b0;
    qps = int'(plusarg_int("rnr_qps", 1024));
    bound = plusarg_int("rnr_bound", 20000);
    env.create_cqs(3, 4, 12);
    buffer(0, 64, AccLocalWrite, source, 7);
    buffer(1, 64, AccLocalWrite, target, 7);
    for (int i = 0; i < qps; i++) begin
      make_pair(a, b, 1, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16, 31);
      qa.push_back(a);
      qb.push_back(b);
      message(a, b, WqeSend, 64, 1, 1'b1, 0, 1'b0, 1'b1, source);
    end
    start = engines[0].cycle();
    do begin
      engines[0].wait_cycles(500);
    end while (wires.rnr_naks < 2 * qps && engines[0].cycle() - start < 2_000_000);
    $display("[test] %0d RNR NAKs for %0d QPs", wires.rnr_naks, qps);
    if (wires.rnr_naks < 2 * qps) fail($sformatf("only %0d RNR NAKs for %0d QPs", wires.rnr_naks,
                                                 qps));

    make_pair(a, b, 3, 1'b0, 1, 1'b1, pick_psn());
    message(a, b, WqeWrite, 4096, 1, 1'b1);
    nr_ref_run();
    start = engines[0].cycle();
    do begin
      env.drivers[0].poll_cq(env.drivers[0].cqs[3], found);
      engines[0].wait_cycles(32);
    end while (found == 0 && engines[0].cycle() - start < bound);
    $display("[test] Write beside %0d QPs in RNR backoff completed after %0d cycles", qps,
             engines[0].cycle() - start);
    if (found == 0) fail($sformatf("Write not completed in %0d cycles", bound));

    // Every Send gets its receive, so all complete
    pace = new(env.drivers[0].cqs[3]);
    cqe_observers.push_back(pace);
    flow_start();
    foreach (qb[i]) post_receive(qb[i], 64, target);
    fork
      rnr_flow_report(pace);
    join_none
    env.finish("RNR record starvation");
  endtask
