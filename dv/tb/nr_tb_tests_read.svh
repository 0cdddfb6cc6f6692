// =============================================================================
// nr_tb_tests_read.svh
// RDMA Read lengths, depths, duplicates and buffer reservation
// =============================================================================

  // ---------------------------------------------------------------------------
  // read_sweep
  // ---------------------------------------------------------------------------

  // Reads of every boundary length on pairs of random PMTU, IP version and
  // start PSN, each gathered into 1 to 16 SGEs at unaligned addresses.
  task automatic test_read_sweep();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    int unsigned lengths[$];
    int unsigned big;
    start_wires();
    env.create_cqs(3, 4);
    for (int p = 0; p < 3; p++) begin
      make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 16, env.rng.chance(300),
                pick_psn());
      mtu = qa.mtu_bytes();
      lengths = {0, 1, 63, 64, mtu - 1, mtu, mtu + 1};
      if (p == 0) lengths.push_back(70000);
      if (p == 1) lengths.push_back(1 << 20);
      lengths.shuffle();
      foreach (lengths[i]) begin
        message(qa, qb, WqeRead, lengths[i], int'(env.rng.range(1, 16)), env.rng.chance(500), 0,
                1'b1, 1'b0);
      end
      message(qa, qb, WqeRead, 64, 1, 1'b1, 0, 1'b1, 1'b0);
      env.drivers[0].ring_sq(qa);
    end
    env.finish("read sweep, boundary lengths");

    // One Read of at least 4 MB
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 16, 1'b0, pick_psn());
    big = (4 << 20) + env.rng.below(4096);
    message(qa, qb, WqeRead, big, int'(env.rng.range(1, 16)), 1'b1);
    env.finish("read sweep, 4 MB");
    if (wires.count(A_TO_B, qb.qpn, OpReadRequest) < 1) fail("no Read request on the wire");
  endtask

  // ---------------------------------------------------------------------------
  // read_depths
  // ---------------------------------------------------------------------------

  // Read requests of a QP against the last responses that reached it. A
  // request whose PSN lies inside a Read already seen is a resend of that
  // Read after a restart and is not counted again. The k-th distinct Read
  // (from 0) may leave only after k + 1 - depth distinct Reads have had their
  // last response delivered.
  function automatic void check_read_depth(nr_tb_qp qa, nr_tb_qp qb, int depth);
    int unsigned firsts[$];
    int unsigned spans[$];
    longint unsigned answered[$];
    longint unsigned arrival;
    int unsigned mtu;
    int reads;
    int resends;
    int done;
    bit resend;
    mtu = qa.mtu_bytes();
    resends = 0;

    // Distinct Reads by PSN range
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != A_TO_B || int'(wires.frames[i].dest_qpn) != qb.qpn ||
          wires.frames[i].opcode != OpReadRequest)
        continue;
      resend = 1'b0;
      foreach (firsts[r]) begin
        if (((wires.frames[i].psn - firsts[r]) & 32'h00ff_ffff) < spans[r]) resend = 1'b1;
      end
      if (resend) continue;
      firsts.push_back(wires.frames[i].psn);
      spans.push_back(32'(packets_of(wires.frames[i].dma_length, mtu)));
      answered.push_back(64'hffff_ffff_ffff_ffff);
    end

    // First delivery of each Read's last response
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != B_TO_A || int'(wires.frames[i].dest_qpn) != qa.qpn ||
          !(wires.frames[i].opcode inside {OpReadLast, OpReadOnly}))
        continue;
      arrival = wires.frames[i].cycle + 64'(link.latency);
      foreach (firsts[r]) begin
        if (((wires.frames[i].psn - firsts[r]) & 32'h00ff_ffff) == spans[r] - 1 &&
            arrival < answered[r])
          answered[r] = arrival;
      end
    end

    // Each new Read against the Reads answered before it left
    reads = 0;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != A_TO_B || int'(wires.frames[i].dest_qpn) != qb.qpn ||
          wires.frames[i].opcode != OpReadRequest)
        continue;
      if (reads >= firsts.size() || wires.frames[i].psn != firsts[reads]) begin
        resends++;
        continue;
      end
      done = 0;
      foreach (answered[r]) if (answered[r] <= wires.frames[i].cycle) done++;
      if (reads - done >= depth) begin
        fail($sformatf(
             "QP %h: Read %0d (PSN %06x) left at cycle %0d with %0d Reads answered, depth %0d",
             qa.qpn, reads, wires.frames[i].psn, wires.frames[i].cycle, done, depth));
      end
      reads++;
    end
    if (reads <= depth) begin
      fail($sformatf("QP %h: only %0d Reads for depth %0d, the limit was never reached", qa.qpn,
                     reads, depth));
    end
    $display("[test] QP %h: %0d Reads and %0d resent requests, never more than %0d outstanding",
             qa.qpn, reads, resends, depth);
  endfunction

  task automatic test_read_depths();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int depths[$];
    int reads;
    int limit;
    start_wires();
    env.create_cqs(3, 4);

    // Requester side: depths 1, 16 and one at random, each QP posting more
    // Reads than its depth in one doorbell
    depths = {1, 16, int'(env.rng.range(2, 15))};
    foreach (depths[d]) begin
      make_pair(a, b, int'(env.rng.range(1, 5)), env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7,
                14, depths[d], 16);
      qa.push_back(a);
      qb.push_back(b);
      reads = 2 * depths[d] + 3;
      for (int i = 0; i < reads; i++) begin
        message(a, b, WqeRead, env.rng.range(1, 3 * a.mtu_bytes()), 1, i == reads - 1 ||
                env.rng.chance(200), 0, 1'b1, 1'b0);
      end
    end
    foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);
    env.finish("read depths, requester");
    foreach (qa[i]) check_read_depth(qa[i], qb[i], depths[i]);

    // Responder side: the requester allows 16, the responder fewer. The
    // requests are held on the link and delivered back to back, so the one
    // past max_dest_rd_atomic finds every earlier Read outstanding.
    limit = int'(env.rng.range(1, 15));
    make_pair(a, b, int'(env.rng.range(1, 5)), env.rng.chance(500), 1, 1'b1, pick_psn(), 7, 7, 18,
              16, limit);
    link.delay_max = 12000;
    link.delay_frame(A_TO_B, link.sent[A_TO_B] + 1);
    for (int i = 0; i <= limit; i++) begin
      message(a, b, WqeRead, 8 * a.mtu_bytes() + env.rng.below(a.mtu_bytes()), 1, 1'b1, 0, 1'b1,
              1'b0);
    end
    message(a, b, WqeRead, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    nr_ref_fail_wr(0, a.qpn, limit, WcRemInvReqErr, 1);
    env.drivers[0].ring_sq(a);
    env.finish("read depths, responder");
    link.delay_max = int'(plusarg_int("link_delay_max", 2000));
    if (wires.count_aeth(B_TO_A, a.qpn, SyndromeNak, NakInvalidRequest) != 1) begin
      fail($sformatf("responder sent %0d invalid-request NAKs for max_dest_rd_atomic %0d",
                     wires.count_aeth(B_TO_A, a.qpn, SyndromeNak, NakInvalidRequest), limit));
    end
  endtask

  // ---------------------------------------------------------------------------
  // read_duplicates
  // ---------------------------------------------------------------------------

  // A duplicated Read request inside the head Read, one inside a queued Read,
  // and a reissued Read after the responder finished it.
  task automatic test_read_duplicates();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    start_wires();
    env.create_cqs(3, 4);

    // Inside the head Read: its request arrives twice
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b1, pick_psn());
    mtu = qa.mtu_bytes();
    link.duplicate_frame(A_TO_B, link.sent[A_TO_B] + 1);
    message(qa, qb, WqeRead, 20 * mtu + env.rng.below(mtu), int'(env.rng.range(1, 4)), 1'b1);
    env.finish("duplicate inside the head Read");
    if (wires.count(A_TO_B, qb.qpn, OpReadRequest) != 1)
      fail("the head Read was requested more than once");

    // Inside a queued Read: the second of three requests arrives twice
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b1, pick_psn());
    mtu = qa.mtu_bytes();
    link.duplicate_frame(A_TO_B, link.sent[A_TO_B] + 2);
    for (int i = 0; i < 3; i++) begin
      message(qa, qb, WqeRead, 6 * mtu + env.rng.below(mtu), int'(env.rng.range(1, 4)), 1'b1, 0,
              1'b1, 1'b0);
    end
    env.drivers[0].ring_sq(qa);
    env.finish("duplicate inside a queued Read");

    // After the Read completed: the only response of the first Read is lost,
    // so the second Read's responses reveal the gap and the requester asks
    // for the first one again.
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b1, pick_psn());
    mtu = qa.mtu_bytes();
    link.drop_frame(B_TO_A, link.sent[B_TO_A] + 1);
    message(qa, qb, WqeRead, env.rng.range(1, mtu), 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeRead, 3 * mtu, 2, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("duplicate after the Read completed");
    if (wires.count(A_TO_B, qb.qpn, OpReadRequest, int'(qa.sq_psn)) < 2)
      fail("the first Read was not requested again after its response was lost");
  endtask

  // ---------------------------------------------------------------------------
  // read_dup_held
  // ---------------------------------------------------------------------------

  // Four QPs of A send Reads of 1 to 8 responses while two more send
  // Atomics, all toward B, whose host reads take 1,500 to 2,500 cycles
  // (+held_read_latency, +held_read_jitter). Every QP keeps two Reads or
  // Atomics outstanding (+held_depth). With nothing copied, B's first
  // response to a Read then left 7,340 cycles after its request at the
  // median and 9,176 at most (seed 2, ACK timeout of 262,144 cycles).
  // The Read QPs time out after 2,048 cycles (+held_ack_cycles), below that
  // answer time and above an eighth of it, and the link
  // copies A's frames (+link_dup_per_mille, toward B only), so copies of
  // many Reads reach B before it has answered them. Nothing is lost, so
  // every WR must complete with SUCCESS and every Atomic must be executed
  // once by B's host.
  task automatic test_read_dup_held();
    nr_tb_qp readers[$];
    nr_tb_qp atomics[$];
    nr_tb_qp peers[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_port_log sent_a;
    nr_tb_port_log seen_b;
    int timeout;
    int depth;
    int rounds;
    int responses;
    int unsigned mtu;
    bit first_sent[longint unsigned];
    int unsigned requests_sent;
    int unsigned requests_seen;
    int unsigned resends;
    longint unsigned posted;
    longint unsigned executed;
    start_env();
    env.create_cqs(3, 4);
    sent_a = new(0);
    seen_b = new(1);
    add_port_observer(sent_a);
    add_port_observer(seen_b);
    engines[1].mem_set_latency(int'(plusarg_int("held_read_latency", 1500)),
                               int'(plusarg_int("mem_write_latency", 100)));
    nr_tb_top.u_node_b.u_mem.set_jitter(int'(plusarg_int("held_read_jitter", 1000)), 0);
    link.dup_per_mille[B_TO_A] = 0;
    timeout = ack_timeout_code(plusarg_int("held_ack_cycles", 2048));
    depth = int'(plusarg_int("held_depth", 2));

    // Read QPs with the short timeout, Atomic QPs with the default one
    for (int i = 0; i < 4; i++) begin
      make_pair(a, b, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b1, pick_psn(), 7, 7,
                timeout, depth, 16);
      readers.push_back(a);
      peers.push_back(b);
    end
    for (int i = 0; i < 2; i++) begin
      make_pair(a, b, int'(env.rng.range(1, 3)), env.rng.chance(500), 1, 1'b1, pick_psn(), 7, 7,
                14, depth, 16);
      atomics.push_back(a);
      peers.push_back(b);
    end

    posted = 0;
    executed = nr_tb_top.u_node_b.u_mem.atomic_count;
    rounds = int'(plusarg_int("held_rounds", 10));
    for (int r = 0; r < rounds; r++) begin
      foreach (readers[i]) begin
        mtu = readers[i].mtu_bytes();
        responses = int'(env.rng.range(1, 8));
        message(readers[i], peers[i], WqeRead, (responses - 1) * mtu + env.rng.range(1, mtu),
                int'(env.rng.range(1, 4)), 1'b1, 0, 1'b1, 1'b0);
      end
      foreach (atomics[i]) begin
        message(atomics[i], peers[readers.size() + i], env.rng.chance(500) ? WqeFetchAdd :
                WqeCmpSwap, 8, 1, 1'b1, 0, 1'b1, 1'b0);
        posted++;
      end
    end
    foreach (readers[i]) env.drivers[0].ring_sq(readers[i]);
    foreach (atomics[i]) env.drivers[0].ring_sq(atomics[i]);
    env.finish("duplicate Reads held behind host reads and Atomics");

    // Copies made by A's restarts and by the link
    resends = 0;
    requests_sent = 0;
    foreach (sent_a.sent[i]) begin
      if (sent_a.sent[i].opcode != OpReadRequest) continue;
      requests_sent++;
      if (first_sent.exists({32'(sent_a.sent[i].dest_qpn), 32'(sent_a.sent[i].psn)})) resends++;
      else first_sent[{32'(sent_a.sent[i].dest_qpn), 32'(sent_a.sent[i].psn)}] = 1'b1;
    end
    requests_seen = 0;
    foreach (seen_b.received[i]) if (seen_b.received[i].opcode == OpReadRequest) requests_seen++;
    executed = nr_tb_top.u_node_b.u_mem.atomic_count - executed;
    $display("[test] A sent %0d Read requests, %0d of them again after a restart, B received %0d, host of B executed %0d of %0d Atomics, %s",
             requests_sent, resends, requests_seen, executed, posted, link.summary());
    if (executed != posted) begin
      fail($sformatf("host of B executed %0d of %0d Atomics", executed, posted));
    end
    if (resends == 0) fail("A sent no Read request again, so its timeouts made no copy");
    if (requests_seen <= requests_sent) fail("the link made no copy of a Read request");
  endtask

  // ---------------------------------------------------------------------------
  // dr24_read_reservation
  // ---------------------------------------------------------------------------

  // PMTU 4096, eight QPs each Read 64 KB from a VA 0x40 past a 4 KB boundary,
  // all rung at once.
  task automatic test_dr24_read_reservation();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer source;
    nr_tb_buffer target;
    longint unsigned va;
    start_wires();
    env.create_cqs(3, 4);
    for (int i = 0; i < 8; i++) begin
      make_pair(a, b, 5, env.rng.chance(500), 1, 1'b0, pick_psn());
      qa.push_back(a);
      qb.push_back(b);
      va = va_cursor[1] + 64'h40;
      va_cursor[1] = (va + 64'd65536 + 64'h2000) & ~64'hfff;
      buffer(1, 65536, AccRemoteRead, source, 7, 1'b0, va);
      buffer(0, 65536, AccLocalWrite, target, 7);
      message(a, b, WqeRead, 65536, 1, 1'b1, 0, 1'b1, 1'b0, target, source);
    end
    foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);
    env.finish("read reservation");
  endtask

  // ---------------------------------------------------------------------------
  // atomic_ack_lost_nak, read_rsp_lost_nak
  // ---------------------------------------------------------------------------

  // Drops the responses of the leading Read or Atomic from the cut PSN on,
  // once each, the request at the lost PSN once, and every ACK below the
  // lost PSN until the NAK passes, so the first response that reaches the
  // requester is the sequence-error NAK at the lost PSN.
  class response_cut extends nr_tb_link_filter;
    int unsigned requester_qpn;
    int unsigned responder_qpn;
    int unsigned cut_psn;
    int unsigned cut_count;
    int unsigned lost;
    bit          lost_dropped;
    bit          nak_passed;
    bit          cut_dropped   [int unsigned];
    int unsigned acks_dropped;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      int unsigned distance;
      if (direction == A_TO_B) begin
        if (info.dest_qpn != responder_qpn || lost_dropped) return 1'b0;
        if (!is_request(info.opcode) || info.psn != lost) return 1'b0;
        lost_dropped = 1'b1;
        return 1'b1;
      end
      if (info.dest_qpn != requester_qpn) return 1'b0;
      distance = (info.psn - cut_psn) & 32'h00ff_ffff;
      if (is_response(info.opcode) && info.opcode != OpAck && distance < cut_count) begin
        if (cut_dropped.exists(info.psn)) return 1'b0;
        cut_dropped[info.psn] = 1'b1;
        return 1'b1;
      end
      if (info.opcode != OpAck || nak_passed) return 1'b0;
      if (info.syndrome[6:5] == SyndromeNak && info.syndrome[4:0] == NakSequence &&
          info.psn == lost) begin
        nak_passed = 1'b1;
        return 1'b0;
      end
      if (info.syndrome[6:5] == 2'b00 && psn_before(info.psn, lost)) begin
        acks_dropped++;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

  // A Read or Atomic, then single-packet Sends and Writes on one QP. The
  // responses of the first WR are lost from a drawn PSN on, and so is the
  // second request behind it, so the responder NAKs a PSN past the first WR.
  // The NAK completes none of its PSNs, so the requester must resend from its
  // first missing response, and the responder answers a duplicate Atomic from
  // the saved result.
  task automatic response_lost_nak(bit atomic);
    nr_tb_qp qa;
    nr_tb_qp qb;
    response_cut cut;
    int sges;
    int unsigned mtu;
    int unsigned first_psn;
    int unsigned responses;
    int unsigned length;
    int unsigned restart_psn;
    int unsigned newest;
    int nak_frame;
    int resend_frame;
    int unsigned first_opcode;
    start_wires();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    mtu = qa.mtu_bytes();
    first_psn = qa.sq_psn;
    responses = atomic ? 1 : env.rng.range(1, 8);
    length = atomic ? 8 : (responses - 1) * mtu + env.rng.range(1, mtu);

    cut = new;
    cut.requester_qpn = qa.qpn;
    cut.responder_qpn = qb.qpn;
    cut.cut_psn = (first_psn + env.rng.range(0, responses - 1)) & 32'h00ff_ffff;
    cut.cut_count = (first_psn + responses - cut.cut_psn) & 32'h00ff_ffff;
    cut.lost = (first_psn + responses + 1) & 32'h00ff_ffff;
    restart_psn = cut.cut_psn;
    link.add_filter(cut);
    $display("[test] %s of %0d responses at PSN %06x, responses lost from %06x, request %06x lost",
             atomic ? "Atomic" : "Read", responses, first_psn, cut.cut_psn, cut.lost);

    if (atomic) begin
      message(qa, qb, env.rng.chance(500) ? WqeCmpSwap : WqeFetchAdd, 8, 1, 1'b1, 0, 1'b1, 1'b0);
    end else begin
      message(qa, qb, WqeRead, length, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b1, 1'b0);
    end
    for (int i = 0; i < 4; i++) begin
      message(qa, qb, i % 2 ? WqeWrite : WqeSend, env.rng.range(1, mtu), 1, env.rng.chance(500),
              0, 1'b1, 1'b0);
    end
    env.drivers[0].ring_sq(qa);
    env.finish(atomic ? "Atomic response lost before a NAK" : "Read response lost before a NAK");

    // The loss pattern took place
    if (!cut.lost_dropped || cut.cut_dropped.size() != cut.cut_count) begin
      fail($sformatf("drops not taken: request %0d, responses %0d of %0d", cut.lost_dropped,
                     cut.cut_dropped.size(), cut.cut_count));
    end

    // The NAK at the lost PSN, then the first resent request
    nak_frame = -1;
    resend_frame = -1;
    newest = (first_psn - 1) & 32'h00ff_ffff;
    first_opcode = 0;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction == B_TO_A && int'(wires.frames[i].dest_qpn) == qa.qpn &&
          wires.frames[i].opcode == OpAck && wires.frames[i].syndrome[6:5] == SyndromeNak &&
          wires.frames[i].syndrome[4:0] == NakSequence && wires.frames[i].psn == cut.lost &&
          nak_frame < 0) begin
        nak_frame = i;
      end
      if (wires.frames[i].direction != A_TO_B || int'(wires.frames[i].dest_qpn) != qb.qpn ||
          !is_request(wires.frames[i].opcode)) continue;
      if (psn_before(newest, wires.frames[i].psn)) begin
        if (wires.frames[i].psn == first_psn) first_opcode = wires.frames[i].opcode;
        newest = wires.frames[i].psn;
      end else if (nak_frame >= 0 && resend_frame < 0) begin
        resend_frame = i;
      end
    end
    if (nak_frame < 0) fail($sformatf("no sequence-error NAK at PSN %06x", cut.lost));
    if (resend_frame < 0) fail("no request resent after the NAK");
    $display("[test] NAK at %06x, first resent request opcode %02x PSN %06x, %0d ACKs dropped",
             cut.lost, wires.frames[resend_frame].opcode, wires.frames[resend_frame].psn,
             cut.acks_dropped);
    if (wires.frames[resend_frame].psn != restart_psn ||
        wires.frames[resend_frame].opcode != first_opcode) begin
      fail($sformatf("resend starts with opcode %02x PSN %06x, expected PSN %06x",
                     wires.frames[resend_frame].opcode, wires.frames[resend_frame].psn,
                     restart_psn));
    end
  endtask

  task automatic test_atomic_ack_lost_nak();
    response_lost_nak(1'b1);
  endtask

  task automatic test_read_rsp_lost_nak();
    response_lost_nak(1'b0);
  endtask
