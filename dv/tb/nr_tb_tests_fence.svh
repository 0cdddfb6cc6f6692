// =============================================================================
// nr_tb_tests_fence.svh
// Fence behind restarts, RNR rewinds, flushes and atomics
// =============================================================================

  localparam int OpAtomicAck = 8'h12;

  // ---------------------------------------------------------------------------
  // Posted work requests
  // ---------------------------------------------------------------------------

  // One posted WR and the PSNs it takes. A Read takes one PSN per response.
  class fence_item;
    int          opcode;
    bit          fence;
    bit          never_sent;
    bit          may_stay;
    int          sges;
    int unsigned first_psn;
    int unsigned last_psn;
    int unsigned index;
    nr_tb_buffer local_buffer;
  endclass

  // The WRs of one QP in posting order. The next PSN is kept by hand, so a
  // plan starts on a fresh pair.
  class fence_plan;
    nr_tb_qp     qa;
    nr_tb_qp     qb;
    int unsigned next_psn;
    fence_item   items    [$];

    function new(nr_tb_qp qa, nr_tb_qp qb);
      this.qa = qa;
      this.qb = qb;
      next_psn = qa.sq_psn;
    endfunction
  endclass

  // Wake delays of every fenced WR measured in the test
  longint unsigned fence_delays[$];
  string fence_late;

  function automatic string wqe_name(int opcode);
    case (opcode)
      WqeSend: return "Send";
      WqeSendImm: return "Send with immediate";
      WqeWrite: return "Write";
      WqeWriteImm: return "Write with immediate";
      WqeRead: return "Read";
      WqeCmpSwap: return "Compare and Swap";
      default: return "Fetch and Add";
    endcase
  endfunction

  function automatic bit reads_remote(int opcode);
    return opcode == WqeRead || opcode == WqeCmpSwap || opcode == WqeFetchAdd;
  endfunction

  // Posts one WR on the plan's QP without ringing. Sends, Writes and
  // atomics get a fresh local buffer unless one is given, Reads a fresh
  // landing buffer, and the buffer is kept with the WR.
  task automatic fence_post(fence_plan plan, int opcode, int unsigned length, int sges, bit fence,
                            bit signaled, nr_tb_buffer local_given = null,
                            nr_tb_buffer remote_given = null, bit post_recv = 1'b1);
    fence_item item;
    nr_tb_buffer local_buffer;
    int unsigned span;
    if (opcode == WqeCmpSwap || opcode == WqeFetchAdd) length = 8;
    local_buffer = local_given;
    if (local_buffer == null) begin
      buffer(plan.qa.engine, length, AccLocalWrite, local_buffer, plan.qa.pd,
             opcode == WqeCmpSwap || opcode == WqeFetchAdd);
    end
    message(plan.qa, plan.qb, opcode, length, sges, signaled, 0, post_recv, 1'b0, local_buffer,
            remote_given, fence ? WqeFlagFence : 0);

    item = new;
    item.opcode = opcode;
    item.fence = fence;
    item.index = plan.qa.sq_pi - 1;
    item.sges = opcode == WqeCmpSwap || opcode == WqeFetchAdd ? 1 : sges;
    if (item.sges > int'(length)) item.sges = int'(length);
    if (item.sges < 1) item.sges = 1;
    item.local_buffer = local_buffer;
    span = opcode == WqeCmpSwap || opcode == WqeFetchAdd ? 1 :
        packets_of(length, plan.qa.mtu_bytes());
    item.first_psn = plan.next_psn;
    item.last_psn = (plan.next_psn + span - 1) & 32'h00ff_ffff;
    plan.next_psn = (item.last_psn + 1) & 32'h00ff_ffff;
    plan.items.push_back(item);
  endtask

  // A Send or Write of bytes [offset, offset + length) of a buffer that an
  // earlier WR fills, so the bytes sent show whether the fence held
  task automatic fence_post_from(fence_plan plan, int opcode, nr_tb_buffer source,
                                 int unsigned offset, int unsigned length, int sges, bit fence,
                                 bit signaled);
    nr_tb_buffer view;
    view = new;
    view.engine = source.engine;
    view.va = source.va + 64'(offset);
    view.length = length;
    view.access = source.access;
    view.pd = source.pd;
    view.key = source.key;
    view.pages = source.pages;
    view.table_base = source.table_base;
    fence_post(plan, opcode, length, sges, fence, signaled, view);
  endtask

  // ---------------------------------------------------------------------------
  // Wire order
  // ---------------------------------------------------------------------------

  // Cycle of the last beat of the response that completes a Read or Atomic
  // in PSN order at the requester's port, or 0
  function automatic longint unsigned answered(nr_tb_port_log log, int qpn, fence_item item);
    int unsigned expected;
    int unsigned opcode;
    expected = item.first_psn;
    foreach (log.received[i]) begin
      if (int'(log.received[i].dest_qpn) != qpn || log.received[i].psn != expected) continue;
      opcode = log.received[i].opcode;
      if (item.opcode == WqeRead ? !is_read_response(opcode) : opcode != OpAtomicAck) continue;
      if (expected == item.last_psn) return log.received[i].last_cycle;
      expected = (expected + 1) & 32'h00ff_ffff;
    end
    return 0;
  endfunction

  // Largest delay from the last response of a Read or Atomic to the first
  // packet of a fenced WR directly behind it (reasoned, see the test plan).
  // The response ahead costs a page-table read and its placement writes. The
  // fenced WQE costs one read of its first 64 bytes, which hold the first
  // SGE, and a second read when it has more SGEs, because the interface
  // specification (section 5.1) reads the rest only then. A Send or Write
  // adds the translation and payload read of its gather and a second packet
  // of beats. 400 cycles cover pipeline, wake, grant and a frame already on
  // the wire.
  function automatic longint unsigned fence_wake_bound(int opcode, int sges);
    longint unsigned reads;
    longint unsigned beats;
    reads = 2 + (sges > 1 ? 1 : 0) + (reads_remote(opcode) ? 0 : 2);
    beats = reads_remote(opcode) ? 64 : 128;
    return reads * (plusarg_int("mem_read_latency", 480) + plusarg_int("mem_read_jitter", 0)) +
        plusarg_int("mem_write_latency", 100) + plusarg_int("mem_write_jitter", 0) + beats + 400;
  endfunction

  // Every WR marked never_sent must not appear on the wire. Every other
  // fenced WR must leave after the last response of each earlier Read and
  // Atomic of its SQ has arrived, and the delay of one directly behind a
  // Read or Atomic is held against the wake bound.
  function automatic void check_fence_order(nr_tb_port_log log, fence_plan plan, string what);
    longint unsigned done;
    longint unsigned latest;
    longint unsigned left;
    longint unsigned delay;
    fence_item item;
    fence_item gate;
    foreach (plan.items[k]) begin
      item = plan.items[k];
      left = first_sent(log, plan.qb.qpn, item.first_psn);
      if (item.never_sent) begin
        if (left != 0) begin
          fail($sformatf("%s: WR %0d (%s, PSN %06x) left at cycle %0d but must never be sent",
                         what, item.index, wqe_name(item.opcode), item.first_psn, left));
        end
        continue;
      end
      if (left == 0) begin
        if (!item.may_stay) begin
          fail($sformatf("%s: WR %0d (%s, PSN %06x) never left", what, item.index,
                         wqe_name(item.opcode), item.first_psn));
        end
        continue;
      end
      if (!item.fence) continue;
      latest = 0;
      gate = null;
      for (int e = 0; e < k; e++) begin
        if (!reads_remote(plan.items[e].opcode)) continue;
        done = answered(log, plan.qa.qpn, plan.items[e]);
        if (done == 0) begin
          fail($sformatf("%s: fenced WR %0d left at cycle %0d, but WR %0d (PSN %06x..%06x) was never answered in order",
                         what, item.index, left, plan.items[e].index, plan.items[e].first_psn,
                         plan.items[e].last_psn));
          continue;
        end
        if (done >= latest) begin
          latest = done;
          gate = plan.items[e];
        end
      end
      if (gate == null) continue;
      if (left <= latest) begin
        fail($sformatf("%s: fenced WR %0d (PSN %06x) left at cycle %0d, before the last response of WR %0d (PSN %06x) arrived at %0d",
                       what, item.index, item.first_psn, left, gate.index, gate.last_psn, latest));
        continue;
      end
      delay = left - latest;
      $display("[test] %s: fenced WR %0d (%s, PSN %06x, %0d SGEs) left %0d cycles after the last response of WR %0d (%s), bound %0d",
               what, item.index, wqe_name(item.opcode), item.first_psn, item.sges, delay,
               gate.index, wqe_name(gate.opcode), fence_wake_bound(item.opcode, item.sges));
      if (k == 0 || !reads_remote(plan.items[k-1].opcode)) continue;
      fence_delays.push_back(delay);
      if (delay > fence_wake_bound(item.opcode, item.sges) && fence_late == "") begin
        fence_late = $sformatf(
            "%s: fenced WR %0d (%s, %0d SGEs) left %0d cycles after the last response of WR %0d (%s), over the reasoned wake bound of %0d",
            what, item.index, wqe_name(item.opcode), item.sges, delay, gate.index,
            wqe_name(gate.opcode), fence_wake_bound(item.opcode, item.sges));
      end
    end
  endfunction

  function automatic void start_fence_test();
    fence_delays = {};
    fence_late = "";
  endfunction

  // The figure of the test, then the wake bound as its verdict
  function automatic void report_fence_delays(string test);
    longint unsigned low;
    longint unsigned high;
    longint unsigned sum;
    if (fence_delays.size() == 0) begin
      fail($sformatf("%s: no fenced WR directly behind a Read or Atomic was measured", test));
      return;
    end
    low = fence_delays[0];
    high = 0;
    sum = 0;
    foreach (fence_delays[i]) begin
      if (fence_delays[i] < low) low = fence_delays[i];
      if (fence_delays[i] > high) high = fence_delays[i];
      sum += fence_delays[i];
    end
    $display("[perf] %s: fence wake %0d to %0d cycles, mean %0d over %0d fenced WRs, bound %0d for a Read or Atomic and %0d for a Send or Write of one SGE, %0d and %0d with more (reasoned)",
             test, low, high, sum / 64'(fence_delays.size()), fence_delays.size(),
             fence_wake_bound(WqeRead, 1), fence_wake_bound(WqeWrite, 1),
             fence_wake_bound(WqeRead, 2), fence_wake_bound(WqeWrite, 2));
    if (fence_late != "") fail(fence_late);
  endfunction

  // ---------------------------------------------------------------------------
  // Link filters
  // ---------------------------------------------------------------------------

  // Drops the first copy of the responses toward a requester QP at the
  // listed PSNs
  class response_drop extends nr_tb_link_filter;
    int unsigned qpn;
    bit          pending[int unsigned];

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != B_TO_A || info.dest_qpn != qpn) return 1'b0;
      if (!(info.opcode inside {OpReadFirst, OpReadMiddle, OpReadLast, OpReadOnly, OpAtomicAck}))
        return 1'b0;
      if (!pending.exists(info.psn)) return 1'b0;
      pending.delete(info.psn);
      return 1'b1;
    endfunction
  endclass

  // Drops every request toward a responder QP while closed is set
  class request_block extends nr_tb_link_filter;
    int unsigned qpn;
    bit          closed;
    int unsigned dropped;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (!closed || direction != A_TO_B || info.dest_qpn != qpn || !is_request(info.opcode))
        return 1'b0;
      dropped++;
      return 1'b1;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // fence_read_restart
  // ---------------------------------------------------------------------------

  // A Read of 3 to 24 responses, then a fenced WR. With a Send or Write the
  // fenced WR carries bytes the Read placed. In the first round a response
  // in the middle is lost, so the next one shows the gap and the Read is
  // restarted from the lost PSN. In the second the last response is lost
  // and the ACK timer restarts the Read. Unfenced WRs follow.
  task automatic fence_restart_round(nr_tb_port_log log, bit lose_last, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    fence_plan plan;
    response_drop filter;
    fence_item read;
    int sges;
    int responses;
    int lost;
    int opcode;
    int unsigned mtu;
    int unsigned length;
    int unsigned offset;
    drawn_pair(qa, qb, sges);
    plan = new(qa, qb);
    mtu = qa.mtu_bytes();
    responses = int'(env.rng.range(3, mtu >= 2048 ? 12 : 24));
    length = 32'(responses - 1) * mtu + env.rng.range(1, mtu);
    lost = lose_last ? responses - 1 : int'(env.rng.range(1, responses - 2));

    fence_post(plan, WqeRead, length, int'(env.rng.range(1, sges)), 1'b0, env.rng.chance(500));
    read = plan.items[0];
    filter = new;
    filter.qpn = qa.qpn;
    filter.pending[(read.first_psn + lost) & 32'h00ff_ffff] = 1'b1;
    link.add_filter(filter);

    case (env.rng.below(4))
      0: opcode = WqeSend;
      1: opcode = WqeWrite;
      2: opcode = WqeRead;
      default: opcode = WqeFetchAdd;
    endcase
    if (opcode == WqeSend || opcode == WqeWrite) begin
      offset = env.rng.below(length);
      fence_post_from(plan, opcode, read.local_buffer, offset,
                      env.rng.range(1, length - offset), int'(env.rng.range(1, sges)), 1'b1,
                      env.rng.chance(500));
    end else begin
      fence_post(plan, opcode, env.rng.range(1, 3 * mtu), int'(env.rng.range(1, sges)), 1'b1,
                 env.rng.chance(500));
    end
    fence_post(plan, WqeWrite, env.rng.range(1, 2 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               env.rng.chance(500));
    fence_post(plan, WqeSend, env.rng.range(1, mtu), 1, 1'b0, 1'b1);
    $display("[test] %s: Read of %0d responses from PSN %06x, response %0d lost, fenced %s",
             what, responses, read.first_psn, lost, wqe_name(opcode));
    env.drivers[0].ring_sq(qa);
    env.finish(what);
    if (filter.pending.size() != 0) fail($sformatf("%s: the response to lose never left B", what));
    check_fence_order(log, plan, what);
  endtask

  task automatic test_fence_read_restart();
    nr_tb_port_log log;
    start_env();
    start_fence_test();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    fence_restart_round(log, 1'b0, "fence behind a Read restarted by a gap");
    fence_restart_round(log, 1'b1, "fence behind a Read restarted by a timeout");
    report_fence_delays("fence_read_restart");
  endtask

  // ---------------------------------------------------------------------------
  // fence_rnr_rewind
  // ---------------------------------------------------------------------------

  // A Read, then a Send that finds no receive, then a Read or Atomic, then a
  // fenced WR that waits for it, then an unfenced Write. The RNR NAK of the
  // Send releases the later Read or Atomic and rewinds the fenced WR. With
  // RNR retry 7 the receive is posted after one to three RNR NAKs and
  // every WR completes, the Send after exactly one resend per RNR NAK. With
  // RNR retry 1 to 3 the Send fails with RNR_RETRY_EXC_ERR and the WRs
  // behind it are flushed without the fenced WR or any later one ever
  // leaving.
  task automatic fence_rnr_round(nr_tb_port_log log, bit exhaust, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    fence_plan plan;
    fence_item send;
    fence_item gate;
    int sges;
    int rounds;
    int max_rd;
    int unsigned mtu;
    int unsigned send_length;
    int unsigned offset;
    int sends;
    string ending;

    sges = int'(env.rng.range(1, 16));
    max_rd = int'(env.rng.range(2, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), sges, env.rng.chance(500),
              pick_psn(), 7, exhaust ? int'(env.rng.range(1, 3)) : 7, 14, max_rd,
              int'(env.rng.range(max_rd, 16)), 31);
    plan = new(qa, qb);
    mtu = qa.mtu_bytes();
    rounds = exhaust ? qa.rnr_retry + 1 : int'(env.rng.range(1, 3));

    fence_post(plan, WqeRead, env.rng.range(1, 4 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               env.rng.chance(500));
    send_length = env.rng.range(1, 3 * mtu);
    fence_post(plan, WqeSend, send_length, int'(env.rng.range(1, sges)), 1'b0, 1'b1, null, null,
               1'b0);
    send = plan.items[1];
    fence_post(plan, env.rng.chance(500) ? WqeRead : WqeFetchAdd, env.rng.range(1, 2 * mtu),
               int'(env.rng.range(1, sges)), 1'b0, env.rng.chance(500));
    gate = plan.items[2];
    if (env.rng.chance(500)) begin
      offset = env.rng.below(gate.local_buffer.length);
      fence_post_from(plan, WqeWrite, gate.local_buffer, offset,
                      env.rng.range(1, gate.local_buffer.length - offset),
                      int'(env.rng.range(1, sges)), 1'b1, env.rng.chance(500));
    end else begin
      fence_post(plan, env.rng.chance(500) ? WqeRead : WqeCmpSwap, env.rng.range(1, 2 * mtu),
                 int'(env.rng.range(1, sges)), 1'b1, env.rng.chance(500));
    end
    fence_post(plan, WqeWrite, env.rng.range(1, 2 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               1'b1);
    if (exhaust) begin
      plan.items[2].may_stay = 1'b1;
      for (int k = 3; k < plan.items.size(); k++) plan.items[k].never_sent = 1'b1;
    end
    ending = exhaust ? "the count runs out" : "the receive is posted";
    $display("[test] %s: Send at PSN %06x, then %s and fenced %s, RNR retry %0d, %0d RNR NAKs before %s",
             what, send.first_psn, wqe_name(gate.opcode), wqe_name(plan.items[3].opcode),
             qa.rnr_retry, rounds, ending);
    env.drivers[0].ring_sq(qa);

    wait_aeth(B_TO_A, qa.qpn, SyndromeRnr, exhaust ? 1 : rounds, 400000, what);
    if (!exhaust) post_receive(qb, send_length);
    env.finish(what);

    sends = sends_of(qb, send.first_psn);
    if (sends != rounds + (exhaust ? 0 : 1)) begin
      fail($sformatf("%s: Send sent %0d times with %0d RNR NAKs and RNR retry %0d", what, sends,
                     wires.count_aeth(B_TO_A, qa.qpn, SyndromeRnr), qa.rnr_retry));
    end
    check_rnr_quiet(qa, qb, what);
    check_fence_order(log, plan, what);
  endtask

  task automatic test_fence_rnr_rewind();
    nr_tb_port_log log;
    start_wires();
    start_fence_test();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    fence_rnr_round(log, 1'b0, "fenced WR rewound by RNR NAKs");
    fence_rnr_round(log, 1'b1, "fenced WR flushed when the RNR count runs out");
    report_fence_delays("fence_rnr_rewind");
  endtask

  // ---------------------------------------------------------------------------
  // fence_flush_error
  // ---------------------------------------------------------------------------

  // Completions of one QP, in the order they are written
  class status_log extends nr_tb_cqe_observer;
    int unsigned qpn;
    int unsigned indices [$];
    int unsigned statuses[$];

    virtual function void cqe(int engine, int cqn, bit [511:0] line);
      if (engine != 0 || int'(line[16*8+:24]) != qpn || line[61*8+7]) return;
      indices.push_back(line[24*8+:16]);
      statuses.push_back(line[62*8+:8]);
    endfunction
  endclass

  // Two rounds, one behind a Read and one behind an Atomic. Every request
  // of the QP is dropped on the link, so the Read or Atomic stays
  // outstanding and the fenced WR behind it waits. MODIFY to Error is
  // issued 0 to 6,000 cycles after the request first left, within the ACK
  // timeout. The Read or Atomic, the fenced WR, the WRs behind it and two
  // WRs posted after the move must all complete with WR_FLUSH_ERR in
  // posting order, and none of the fenced WR or later ones may leave.
  task automatic fence_flush_round(nr_tb_port_log log, int gate_opcode, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    fence_plan plan;
    request_block block;
    status_log statuses;
    int sges;
    int fenced_opcode;
    int unsigned mtu;
    int first_index;
    longint unsigned start;
    drawn_pair(qa, qb, sges);
    plan = new(qa, qb);
    mtu = qa.mtu_bytes();
    block = new;
    block.qpn = qb.qpn;
    block.closed = 1'b1;
    link.add_filter(block);
    statuses = new;
    statuses.qpn = qa.qpn;
    cqe_observers.push_back(statuses);

    first_index = int'(qa.sq_pi);
    fence_post(plan, gate_opcode, env.rng.range(1, 4 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               env.rng.chance(500));
    case (env.rng.below(4))
      0: fenced_opcode = WqeSend;
      1: fenced_opcode = WqeWrite;
      2: fenced_opcode = WqeRead;
      default: fenced_opcode = WqeCmpSwap;
    endcase
    fence_post(plan, fenced_opcode, env.rng.range(1, 2 * mtu), int'(env.rng.range(1, sges)), 1'b1,
               env.rng.chance(500));
    fence_post(plan, WqeWrite, env.rng.range(1, 2 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               env.rng.chance(500));
    fence_post(plan, WqeSend, env.rng.range(1, mtu), 1, 1'b0, 1'b1);
    for (int k = 1; k < plan.items.size(); k++) plan.items[k].never_sent = 1'b1;
    env.drivers[0].ring_sq(qa);

    start = engines[0].cycle();
    while (first_sent(log, qb.qpn, plan.items[0].first_psn) == 0) begin
      if (engines[0].cycle() - start > 100000) begin
        fail($sformatf("%s: the %s never left", what, wqe_name(gate_opcode)));
      end
      engines[0].wait_cycles(16);
    end
    engines[0].wait_cycles(env.rng.below(6000));
    $display("[test] %s: MODIFY to Error at cycle %0d, fenced %s", what, engines[0].cycle(),
             wqe_name(fenced_opcode));
    env.drivers[0].to_error(qa);
    fence_post(plan, WqeWrite, env.rng.range(1, mtu), 1, 1'b0, 1'b0);
    fence_post(plan, WqeFetchAdd, 8, 1, 1'b1, 1'b0);
    plan.items[plan.items.size()-1].never_sent = 1'b1;
    plan.items[plan.items.size()-2].never_sent = 1'b1;
    env.drivers[0].ring_sq(qa);
    env.finish(what);
    block.closed = 1'b0;

    check_fence_order(log, plan, what);
    if (statuses.statuses.size() != plan.items.size()) begin
      fail($sformatf("%s: %0d CQEs for %0d WRs", what, statuses.statuses.size(),
                     plan.items.size()));
    end
    foreach (statuses.statuses[i]) begin
      if (statuses.statuses[i] != WcWrFlushErr || statuses.indices[i] != (first_index + i) % 65536)
      begin
        fail($sformatf("%s: CQE %0d has WQE index %0d and status %0d, expected index %0d and WR_FLUSH_ERR",
                       what, i, statuses.indices[i], statuses.statuses[i],
                       (first_index + i) % 65536));
      end
    end
    $display("[test] %s: %0d requests dropped, %0d flush CQEs in posting order", what,
             block.dropped, statuses.statuses.size());
  endtask

  task automatic test_fence_flush_error();
    nr_tb_port_log log;
    start_env();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    fence_flush_round(log, WqeRead, "fence behind a Read, then MODIFY to Error");
    fence_flush_round(log, env.rng.chance(500) ? WqeFetchAdd : WqeCmpSwap,
                      "fence behind an Atomic, then MODIFY to Error");
  endtask

  // ---------------------------------------------------------------------------
  // fence_after_atomics
  // ---------------------------------------------------------------------------

  // Two to five atomics on one remote word, then three to six fenced WRs in
  // a row: Writes and Sends of the original value the atomic before them
  // returned, fenced atomics on the same word and fenced Reads. A few
  // unfenced WRs follow. The second round runs under link loss.
  task automatic fence_atomic_round(nr_tb_port_log log, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    fence_plan plan;
    nr_tb_buffer target;
    fence_item last_atomic;
    int sges;
    int atomics;
    int fenced;
    int unsigned mtu;
    drawn_pair(qa, qb, sges);
    plan = new(qa, qb);
    mtu = qa.mtu_bytes();
    buffer(1, 8, AccRemoteAtomic, target, qb.pd, 1'b1);
    atomics = int'(env.rng.range(2, 5));
    fenced = int'(env.rng.range(3, 6));

    for (int i = 0; i < atomics; i++) begin
      fence_post(plan, env.rng.chance(500) ? WqeFetchAdd : WqeCmpSwap, 8, 1, 1'b0,
                 env.rng.chance(500), null, target);
      last_atomic = plan.items[plan.items.size()-1];
    end
    for (int i = 0; i < fenced; i++) begin
      case (env.rng.below(4))
        0: fence_post_from(plan, WqeWrite, last_atomic.local_buffer, 0, 8,
                           int'(env.rng.range(1, sges < 4 ? sges : 4)), 1'b1, env.rng.chance(500));
        1: fence_post_from(plan, WqeSend, last_atomic.local_buffer, 0, 8,
                           int'(env.rng.range(1, sges < 4 ? sges : 4)), 1'b1, env.rng.chance(500));
        2: begin
          fence_post(plan, env.rng.chance(500) ? WqeFetchAdd : WqeCmpSwap, 8, 1, 1'b1,
                     env.rng.chance(500), null, target);
          last_atomic = plan.items[plan.items.size()-1];
        end
        default:
        fence_post(plan, WqeRead, env.rng.range(1, 3 * mtu), int'(env.rng.range(1, sges)), 1'b1,
                   env.rng.chance(500));
      endcase
    end
    fence_post(plan, WqeFetchAdd, 8, 1, 1'b0, env.rng.chance(500), null, target);
    fence_post(plan, WqeWrite, env.rng.range(1, 2 * mtu), int'(env.rng.range(1, sges)), 1'b0,
               1'b1);
    $display("[test] %s: %0d atomics, %0d fenced WRs, max_rd_atomic %0d", what, atomics, fenced,
             qa.max_rd);
    env.drivers[0].ring_sq(qa);
    env.finish(what);
    check_fence_order(log, plan, what);
  endtask

  task automatic test_fence_after_atomics();
    nr_tb_port_log log;
    start_env();
    start_fence_test();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    fence_atomic_round(log, "fenced WRs behind atomics");
    link.drop_per_mille[A_TO_B] = env.rng.range(10, 40);
    link.drop_per_mille[B_TO_A] = env.rng.range(10, 40);
    $display("[test] under loss: drop %0d and %0d per mille", link.drop_per_mille[A_TO_B],
             link.drop_per_mille[B_TO_A]);
    fence_atomic_round(log, "fenced WRs behind atomics under loss");
    link.drop_per_mille[A_TO_B] = 0;
    link.drop_per_mille[B_TO_A] = 0;
    $display("[test] %s", link.summary());
    report_fence_delays("fence_after_atomics");
  endtask
