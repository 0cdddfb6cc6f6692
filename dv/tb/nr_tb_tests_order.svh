// =============================================================================
// nr_tb_tests_order.svh
// Fence, ACK timer, flush order and command race tests
// =============================================================================

  import "DPI-C" function void nr_ref_qp_abort_flush_ok(
    int engine,
    int qpn
  );


  // ---------------------------------------------------------------------------
  // Flow tables
  // ---------------------------------------------------------------------------

  task automatic flow_start();
    nr_tb_top.u_node_a.u_dut.u_flow.history_start();
    nr_tb_top.u_node_b.u_dut.u_flow.history_start();
  endtask

  function automatic void flow_report(string title, longint unsigned start, longint unsigned stop);
    void'(nr_tb_top.u_node_a.u_dut.u_flow.report(title, start, stop));
    void'(nr_tb_top.u_node_b.u_dut.u_flow.report(title, start, stop));
  endfunction

  // ---------------------------------------------------------------------------
  // Port log helpers
  // ---------------------------------------------------------------------------

  // First beat of the first request toward dest_qpn with the given PSN, or 0
  function automatic longint unsigned first_sent(nr_tb_port_log log, int dest_qpn,
                                                 int unsigned psn);
    foreach (log.sent[i]) begin
      if (int'(log.sent[i].dest_qpn) == dest_qpn && log.sent[i].psn == psn &&
          is_request(log.sent[i].opcode))
        return log.sent[i].first_cycle;
    end
    return 0;
  endfunction

  // Cycle at which the read responses first to last have all arrived in PSN
  // order at the requester, as the requester accepts them, or 0
  function automatic longint unsigned responses_in_order(nr_tb_port_log log, int dest_qpn,
                                                         int unsigned first, int unsigned last);
    int unsigned expected;
    expected = first;
    foreach (log.received[i]) begin
      if (int'(log.received[i].dest_qpn) != dest_qpn || !is_read_response(log.received[i].opcode))
        continue;
      if (log.received[i].psn != expected) continue;
      if (expected == last) return log.received[i].last_cycle;
      expected = (expected + 1) & 32'h00ff_ffff;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Work requests with the fence flag
  // ---------------------------------------------------------------------------

  // A Send or Write of length bytes from source, with the fence flag as given
  task automatic flagged_message(nr_tb_qp qa, nr_tb_qp qb, int opcode, nr_tb_buffer source,
                                 int unsigned length, int sges, bit fence, bit signaled);
    nr_tb_wr wr;
    nr_tb_wr rwr;
    nr_tb_buffer target;
    wr = new;
    wr.opcode = opcode;
    wr.flags = (signaled ? WqeFlagSignaled : 0) | (fence ? WqeFlagFence : 0);
    wr.imm = 32'(env.rng.next());
    wr_count++;
    wr.wr_id = {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    split(wr, source.va, length, source.key, sges);
    if (opcode == WqeWrite) begin
      buffer(qb.engine, length, AccRemoteWrite, target, qb.pd);
      wr.raddr = target.va;
      wr.rkey  = target.key;
      arm_buffer(target, target.va, length);
    end else begin
      rwr = new;
      rwr.wr_id = wr.wr_id ^ 64'h8000_0000_0000_0000;
      buffer(qb.engine, length, AccLocalWrite, target, qb.pd);
      rwr.add_sge(target.va, length, target.key);
      env.drivers[qb.engine].post_recv(qb, rwr);
      env.drivers[qb.engine].ring_rq(qb);
      arm_buffer(target, target.va, length);
    end
    env.drivers[qa.engine].post_send(qa, wr);
  endtask

  // ---------------------------------------------------------------------------
  // fence_after_read
  // ---------------------------------------------------------------------------

  // One round: a 64 KB Read into a local buffer, then a fenced Send and a
  // fenced Write of bytes from that buffer, then a second 64 KB Read followed
  // by an unfenced Send and Write from other buffers. Returns the number of
  // fenced WRs whose first packet left before the Read's last response.
  task automatic fence_round(nr_tb_qp qa, nr_tb_qp qb, int sges, nr_tb_port_log log,
                             string what, output int early);
    nr_tb_buffer landing;
    nr_tb_buffer other;
    nr_tb_buffer remote;
    int unsigned mtu;
    int unsigned psn;
    int unsigned read_first[2];
    int unsigned read_last[2];
    int unsigned follow[2][2];
    int unsigned length;
    longint unsigned done;
    longint unsigned left;
    mtu = qa.mtu_bytes();
    psn = qa.sq_psn;
    length = 1 + env.rng.below(4096);
    for (int r = 0; r < 2; r++) begin
      buffer(0, 65536, AccLocalWrite, landing, qa.pd);
      buffer(1, 65536, AccRemoteRead, remote, qb.pd);
      message(qa, qb, WqeRead, 65536, int'(env.rng.range(1, sges)), env.rng.chance(500), 0, 1'b1,
              1'b0, landing, remote);
      read_first[r] = psn;
      read_last[r] = (psn + 32'(packets_of(65536, mtu)) - 1) & 32'h00ff_ffff;
      psn = (read_last[r] + 1) & 32'h00ff_ffff;
      if (r == 1) buffer(0, length, AccLocalWrite, other, qa.pd);
      for (int k = 0; k < 2; k++) begin
        follow[r][k] = psn;
        flagged_message(qa, qb, k == 0 ? WqeSend : WqeWrite, r == 0 ? landing : other, length,
                        int'(env.rng.range(1, sges)), r == 0, env.rng.chance(500));
        psn = (psn + 32'(packets_of(length, mtu))) & 32'h00ff_ffff;
      end
    end
    message(qa, qb, WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish(what);

    early = 0;
    for (int r = 0; r < 2; r++) begin
      done = responses_in_order(log, qa.qpn, read_first[r], read_last[r]);
      if (done == 0) fail($sformatf("%s: Read %06x..%06x never arrived in order", what,
                                    read_first[r], read_last[r]));
      for (int k = 0; k < 2; k++) begin
        left = first_sent(log, qb.qpn, follow[r][k]);
        if (left == 0) fail($sformatf("%s: no packet with PSN %06x left", what, follow[r][k]));
        $display("[test] %s: %s %s at PSN %06x left at cycle %0d, Read %06x..%06x complete at %0d",
                 what, r == 0 ? "fenced" : "unfenced", k == 0 ? "Send" : "Write", follow[r][k],
                 left, read_first[r], read_last[r], done);
        if (r == 0 && left <= done) early++;
      end
    end
  endtask

  // The next PSN of a QP is kept by hand, so a pair is used for one round
  task automatic test_fence_after_read();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log log;
    int sges;
    int early;
    int total;
    start_env();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    total = 0;
    drawn_pair(qa, qb, sges);
    fence_round(qa, qb, sges, log, "fence", early);
    total += early;
    drawn_pair(qa, qb, sges);
    link.drop_per_mille[A_TO_B] = env.rng.range(10, 40);
    link.drop_per_mille[B_TO_A] = env.rng.range(10, 40);
    $display("[test] fence under loss: drop %0d and %0d per mille", link.drop_per_mille[A_TO_B],
             link.drop_per_mille[B_TO_A]);
    fence_round(qa, qb, sges, log, "fence under loss", early);
    total += early;
    link.drop_per_mille[A_TO_B] = 0;
    link.drop_per_mille[B_TO_A] = 0;
    $display("[test] %s", link.summary());
    if (total != 0) begin
      fail($sformatf("%0d fenced WRs left before the last response of the Read ahead of them",
                     total));
    end
  endtask

  // ---------------------------------------------------------------------------
  // ack_timer_long_read
  // ---------------------------------------------------------------------------

  // Read requests toward dest_qpn, in order
  function automatic void read_requests(nr_tb_port_log log, int dest_qpn,
                                        ref nr_tb_frame_info found[$]);
    found = {};
    foreach (log.sent[i]) begin
      if (int'(log.sent[i].dest_qpn) == dest_qpn && log.sent[i].opcode == OpReadRequest)
        found.push_back(log.sent[i]);
    end
  endfunction

  // Arrival of the response with the given PSN toward dest_qpn, or 0
  function automatic longint unsigned response_arrival(nr_tb_port_log log, int dest_qpn,
                                                       int unsigned psn);
    foreach (log.received[i]) begin
      if (int'(log.received[i].dest_qpn) == dest_qpn && log.received[i].psn == psn &&
          is_read_response(log.received[i].opcode))
        return log.received[i].last_cycle;
    end
    return 0;
  endfunction

  // A 4 MB Read at PMTU 256 whose transfer outlasts its ACK timeout. The ACK
  // tick is drawn, so that the timeout sits at different levels of the timer
  // wheel.
  task automatic test_ack_timer_long_read();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log log;
    nr_tb_frame_info requests[$];
    int ack_tick;
    int code;
    int unsigned length;
    longint unsigned timeout;
    longint unsigned transfer;
    start_env();
    env.create_cqs(3, 4);
    ack_tick = 4 << env.rng.below(5);
    env.drivers[0].write_reg(RegAckTick, 32'(ack_tick));
    code = 14;
    while (((64'd1 << (code + 1)) >> 7) * 64'(ack_tick) <= 40000) code++;
    timeout = ((64'd1 << code) >> 7) * 64'(ack_tick);
    log = new(0);
    add_port_observer(log);

    make_pair(qa, qb, 1, env.rng.chance(500), 16, env.rng.chance(500), pick_psn(), 7, 7, code);
    length = (4 << 20) + env.rng.below(4096);
    $display("[test] long Read: %0d bytes, ACK tick %0d cycles, code %0d, timeout %0d cycles",
             length, ack_tick, code, timeout);
    message(qa, qb, WqeRead, length, int'(env.rng.range(1, 16)), 1'b1);
    env.finish("long Read");
    read_requests(log, qb.qpn, requests);
    transfer = response_arrival(log, qa.qpn, (qa.sq_psn + 32'(packets_of(length, 256)) - 1) &
                                32'h00ff_ffff);
    if (requests.size() == 0 || transfer == 0) fail("long Read: request or last response not seen");
    transfer -= requests[0].first_cycle;
    $display("[test] long Read: %0d Read requests, transfer %0d cycles", requests.size(),
             transfer);
    if (transfer <= timeout) begin
      fail($sformatf("long Read: transfer of %0d cycles is not longer than the timeout %0d",
                     transfer, timeout));
    end
    if (requests.size() != 1) begin
      fail($sformatf("long Read restarted %0d times with a timeout of %0d cycles",
                     requests.size() - 1, timeout));
    end
  endtask

  // Drops every frame toward one QP from its response with PSN from on, for
  // span cycles (span 0 for ever)
  class response_cut_span extends nr_tb_link_filter;
    int unsigned     dest_qpn;
    int unsigned     from;
    longint unsigned span;
    longint unsigned start;
    bit              active;
    int unsigned     dropped;

    function new(int unsigned dest_qpn, int unsigned from, longint unsigned span);
      this.dest_qpn = dest_qpn;
      this.from = from;
      this.span = span;
    endfunction

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != B_TO_A || info.dest_qpn != dest_qpn) return 1'b0;
      if (!active && is_read_response(info.opcode) && info.psn == from) begin
        active = 1'b1;
        start = info.last_cycle;
      end
      if (!active || (span != 0 && info.last_cycle >= start + span)) return 1'b0;
      dropped++;
      return 1'b1;
    endfunction
  endclass

  // A Read cut after k responses. Every resend must start at the first
  // missing PSN with the remaining length, the first one no sooner than the
  // ACK timeout after the last response that arrived. With a cut that ends,
  // the Read completes; with an endless one, it fails after exactly retry
  // restarts.
  task automatic cut_read(nr_tb_port_log log, int ack_tick, bit endless);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_frame_info requests[$];
    response_cut_span cut;
    int unsigned mtu;
    int unsigned length;
    int unsigned count;
    int unsigned k;
    int unsigned missing;
    int retry;
    int code;
    longint unsigned timeout;
    longint unsigned last_arrival;
    longint unsigned delay;
    string what;
    what = endless ? "endless cut" : "cut that ends";
    retry = int'(env.rng.range(2, 7));
    code = 1;
    while (((64'd1 << code) >> 7) * 64'(ack_tick) < 4000) code++;
    timeout = ((64'd1 << code) >> 7) * 64'(ack_tick);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 16, env.rng.chance(500),
              pick_psn(), retry, 7, code);
    mtu = qa.mtu_bytes();
    count = int'(env.rng.range(8, 64));
    length = count * mtu - env.rng.below(mtu);
    k = env.rng.range(1, count - 2);
    missing = (qa.sq_psn + k) & 32'h00ff_ffff;
    cut = new(qa.qpn, missing, endless ? 0 : timeout * 64'(env.rng.range(1, retry - 1)) + timeout / 2);
    link.add_filter(cut);
    if (endless) nr_ref_fail_wr(0, qa.qpn, int'(qa.sq_pi % 65536), WcRetryExcErr, 0);
    $display("[test] %s: %0d-byte Read of %0d responses cut from PSN %06x, retry %0d, timeout %0d cycles, cut %0d cycles",
             what, length, count, missing, retry, timeout, cut.span);
    message(qa, qb, WqeRead, length, int'(env.rng.range(1, 16)), 1'b1);
    env.finish(what);

    read_requests(log, qb.qpn, requests);
    last_arrival = response_arrival(log, qa.qpn, (missing - 1) & 32'h00ff_ffff);
    if (requests.size() < 2 || last_arrival == 0) begin
      fail($sformatf("%s: %0d Read requests, response %06x at cycle %0d", what, requests.size(),
                     (missing - 1) & 32'h00ff_ffff, last_arrival));
    end
    delay = requests[1].first_cycle - last_arrival;
    $display("[test] %s: %0d resends, the first %0d cycles after the last response", what,
             requests.size() - 1, delay);
    for (int i = 1; i < requests.size(); i++) begin
      if (requests[i].psn != missing || requests[i].dma_length != length - k * mtu) begin
        fail($sformatf("%s: resend %0d at PSN %06x for %0d bytes, expected %06x for %0d", what, i,
                       requests[i].psn, requests[i].dma_length, missing, length - k * mtu));
      end
    end
    if (delay < timeout) begin
      fail($sformatf("%s: restart %0d cycles after the last response, timeout %0d", what, delay,
                     timeout));
    end
    if (endless && requests.size() - 1 != retry) begin
      fail($sformatf("%s: %0d resends with retry count %0d", what, requests.size() - 1, retry));
    end
    if (!endless && requests.size() - 1 > retry) begin
      fail($sformatf("%s: %0d resends with retry count %0d", what, requests.size() - 1, retry));
    end
  endtask

  // The two cut Reads alone, without the long Read ahead of them
  task automatic test_ack_timer_read_cut();
    nr_tb_port_log log;
    int ack_tick;
    start_env();
    env.create_cqs(3, 4);
    ack_tick = 4 << env.rng.below(5);
    env.drivers[0].write_reg(RegAckTick, 32'(ack_tick));
    log = new(0);
    add_port_observer(log);
    $display("[test] cut Reads: ACK tick %0d cycles", ack_tick);
    cut_read(log, ack_tick, 1'b0);
    cut_read(log, ack_tick, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Commands with event and CQE times
  // ---------------------------------------------------------------------------

  class timed_event;
    logic [31:0]     value;
    longint unsigned cycle;
  endclass

  class cqe_times extends nr_tb_cqe_observer;
    longint unsigned cycle[int][int unsigned];
    int unsigned     status[int][int unsigned];

    virtual function void cqe(int engine, int cqn, bit [511:0] line);
      int qpn;
      int unsigned index;
      if (engine != 0 || line[61*8+7]) return;
      qpn = int'(line[16*8+:24]);
      index = line[24*8+:16];
      if (!cycle.exists(qpn) || !cycle[qpn].exists(index)) begin
        cycle[qpn][index] = now_cycle();
        status[qpn][index] = line[62*8+:8];
      end
    endfunction
  endclass

  timed_event timed_events[$];

  // Reads the event FIFO once, keeping the driver's lists as drain_events does
  task automatic poll_events(nr_tb_driver driver);
    logic [31:0] count;
    logic [31:0] value;
    timed_event record;
    driver.read_reg(RegEventCount, count);
    for (int i = 0; i < int'(count); i++) begin
      driver.read_reg(RegEvent, value);
      if (!value[31]) break;
      record = new;
      record.value = value;
      record.cycle = driver.engine.cycle();
      timed_events.push_back(record);
      if (int'(value[27:24]) != EventCmdDone) driver.events.push_back(value);
      if (int'(value[27:24]) == EventQpError) driver.qp_errors.push_back(int'(value[23:0]));
    end
  endtask

  // MODIFY_QP of one state with the given mask, submitted as the driver
  // does it but with the event FIFO read between the result polls, so that
  // each event is stamped with the cycle it was read
  task automatic timed_modify(nr_tb_driver driver, nr_tb_qp qp, int mask, int state,
                              output int status);
    logic [31:0] words[$];
    logic [31:0] scalars;
    logic [31:0] limits;
    logic [31:0] result;
    nr_tb_bytes_t path;
    int unsigned polls;
    path = driver.path_bytes(qp);
    scalars = {
      3'h0, 5'(qp.min_rnr_timer), 4'(qp.rnr_retry), 4'(qp.retry), 8'(qp.pmtu), 8'(state)
    };
    limits = {6'h0, 2'(qp.mig_state), 8'(qp.access), 8'(qp.max_dest_rd), 8'(qp.max_rd)};
    words = {
      32'(qp.qpn), 32'(mask), scalars, 32'(qp.dest_qpn), 32'(qp.sq_psn), 32'(qp.rq_psn), limits
    };
    for (int w = 0; w < 9; w++) words.push_back(32'(get_bytes(path, 4 * w, 4)));
    foreach (words[i]) begin
      if (driver.mailbox.exists(i) && driver.mailbox[i] == words[i]) continue;
      driver.write_reg(RegMailbox + 20'(4 * i), words[i]);
      driver.mailbox[i] = words[i];
    end
    driver.token = (driver.token + 1) % 256;
    driver.write_reg(RegCmdSubmit, {16'h0, 8'(driver.token), 8'(CmdModifyQp)});
    $display("[test] engine %s: MODIFY_QP %h mask %h state %0d submitted at cycle %0d",
             driver.name(), qp.qpn, mask, state, driver.engine.cycle());
    polls = 0;
    do begin
      driver.read_reg(RegCmdResult, result);
      if (!result[31]) poll_events(driver);
      polls++;
      if (polls == CmdPollLimit) fail("MODIFY_QP got no result");
    end while (!result[31]);
    if (int'(result[15:8]) != driver.token || int'(result[7:0]) != CmdModifyQp) begin
      fail($sformatf("engine %s: result %h for MODIFY_QP token %0d", driver.name(), result,
                     driver.token));
    end
    status = int'(result[23:16]);
    driver.cmd_count++;
    $display("[test] engine %s: MODIFY_QP %h status %0d at cycle %0d", driver.name(), qp.qpn,
             status, driver.engine.cycle());
    poll_events(driver);
  endtask

  function automatic longint unsigned event_cycle(int kind, int number);
    foreach (timed_events[i]) begin
      if (int'(timed_events[i].value[27:24]) == kind && int'(timed_events[i].value[23:0]) == number)
        return timed_events[i].cycle;
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // flush_done_order
  // ---------------------------------------------------------------------------

  // Every request frame of A is dropped, so nothing is acknowledged. WRs are
  // posted and rung, the QP is moved to Error with its event FIFO read as the
  // command runs, and more WRs are posted after the move. The flush done
  // event must be read only after the flush CQE of every WR below the
  // producer index of the move has been written.
  task automatic test_flush_done_order();
    nr_tb_qp qa;
    nr_tb_qp qb;
    cqe_times times;
    int sges;
    int ahead;
    int behind;
    int status;
    int unsigned moved_pi;
    int late;
    int done_events;
    longint unsigned flush_done;
    longint unsigned limit;
    int ops[$];
    start_env();
    env.create_cqs(3, 4);
    times = new;
    cqe_observers.push_back(times);
    drawn_pair(qa, qb, sges, 7, 7, 20);
    link.drop_per_mille[A_TO_B] = 1000;
    ops = {WqeSend, WqeWrite, WqeSendImm, WqeWriteImm, WqeRead};
    message(qa, qb, WqeWrite, 65536, int'(env.rng.range(1, sges)), env.rng.chance(500), 0, 1'b1,
            1'b0);
    ahead = int'(env.rng.range(8, 40));
    for (int i = 0; i < ahead; i++) begin
      message(qa, qb, ops[env.rng.below(ops.size())], pick_size(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), env.rng.chance(500), 0, 1'b1, 1'b0);
    end
    env.drivers[0].ring_sq(qa);
    engines[0].wait_cycles(env.rng.range(200, 3000));
    moved_pi = qa.sq_pi;
    timed_modify(env.drivers[0], qa, AttrState, QpsErr, status);
    if (status != StatusOk) fail($sformatf("MODIFY_QP to Error returned status %0d", status));
    nr_ref_modify_qp(0, qa.qpn, AttrState, QpsErr, qa.dest_qpn, qa.retry, qa.rnr_retry, qa.access,
                     qa.max_rd, qa.max_dest_rd);
    behind = int'(env.rng.range(1, 16));
    for (int i = 0; i < behind; i++) begin
      message(qa, qb, ops[env.rng.below(ops.size())], pick_size(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), env.rng.chance(500), 0, 1'b1, 1'b0);
    end
    env.drivers[0].ring_sq(qa);
    limit = engines[0].cycle() + 200000;
    while (event_cycle(EventFlushDone, qa.qpn) == 0 && engines[0].cycle() < limit) begin
      poll_events(env.drivers[0]);
    end
    flush_done = event_cycle(EventFlushDone, qa.qpn);
    env.finish("flush done order");
    link.drop_per_mille[A_TO_B] = 0;
    poll_events(env.drivers[0]);

    $display("[test] %0d WRs below producer index %0d at the move, %0d posted after, flush done read at cycle %0d",
             moved_pi, moved_pi, behind, flush_done);
    if (flush_done == 0) fail("no flush done event for the QP within 200,000 cycles");
    late = 0;
    for (int unsigned i = 0; i < moved_pi; i++) begin
      if (!times.cycle.exists(qa.qpn) || !times.cycle[qa.qpn].exists(i)) begin
        fail($sformatf("no CQE write seen for WQE %0d", i));
      end
      if (times.cycle[qa.qpn][i] >= flush_done) begin
        if (late == 0) begin
          $display("[test] first late flush CQE: WQE %0d written at cycle %0d, status %0d", i,
                   times.cycle[qa.qpn][i], times.status[qa.qpn][i]);
        end
        late++;
      end
    end
    done_events = 0;
    foreach (env.drivers[0].events[i]) begin
      if (int'(env.drivers[0].events[i][27:24]) == EventFlushDone &&
          int'(env.drivers[0].events[i][23:0]) == qa.qpn)
        done_events++;
    end
    if (done_events != 1) fail($sformatf("%0d flush done events for QP %h", done_events, qa.qpn));
    if (late != 0) begin
      fail($sformatf("%0d of %0d flush CQEs below the producer index of the move were written after the flush done event was read",
                     late, moved_pi));
    end
  endtask

  // ---------------------------------------------------------------------------
  // modify_near_internal_error
  // ---------------------------------------------------------------------------

  // Waits for the first remote-access NAK that B sends toward qpn, or fails
  task automatic wait_fatal_nak(int qpn, int unsigned limit, output longint unsigned cycle);
    longint unsigned start;
    start = engines[0].cycle();
    cycle = 0;
    while (cycle == 0) begin
      foreach (wires.frames[i]) begin
        if (wires.frames[i].direction == B_TO_A && int'(wires.frames[i].dest_qpn) == qpn &&
            wires.frames[i].opcode == OpAck && wires.frames[i].syndrome[6:5] == SyndromeNak &&
            wires.frames[i].syndrome[4:0] == NakRemoteAccess) begin
          cycle = wires.frames[i].cycle;
          break;
        end
      end
      if (cycle != 0) break;
      if (engines[0].cycle() - start > 64'(limit)) fail("no remote-access NAK seen");
      engines[0].wait_cycles(1);
    end
  endtask

  // A Write with a wrong rkey variant moves both QPs to Error. A MODIFY_QP of
  // a kind drawn per round (to Error, RTS to RTS, RTS to SQD) is submitted at
  // a drawn offset from the cycle the NAK leaves B. A move to Error must
  // return OK. The other two return OK when they run before the internal
  // move and BAD_STATE after it. The QP must end in Error with every WR
  // completed once and one QP error event. The failing WR completes with
  // REM_ACCESS_ERR, or with WR_FLUSH_ERR when the move to Error ran first.
  task automatic test_modify_near_internal_error();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_wr wr;
    nr_tb_bytes_t image;
    longint unsigned nak;
    int kind;
    int offset;
    int status;
    int mask;
    int state;
    int rounds;
    int max_rd;
    int later;
    string names[3];
    names = '{"Error", "RTS to RTS", "SQD"};
    start_wires();
    env.create_cqs(3, 4);
    rounds = 6;
    for (int r = 0; r < rounds; r++) begin
      max_rd = int'(env.rng.range(1, 16));
      make_pair(a, b, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(1, 16)),
                1'b1, pick_psn(), 7, 7, 14, max_rd, int'(env.rng.range(max_rd, 16)));
      qa.push_back(a);
      qb.push_back(b);
      message(a, b, WqeWrite, pick_size(a.mtu_bytes()), 1, 1'b1);
      env.wait_completions("modify race setup");
      nr_ref_qp_abort_status(0, a.qpn, WcRemAccessErr);
      nr_ref_qp_abort_flush_ok(0, a.qpn);

      buffer(0, 700, AccLocalWrite, source, a.pd);
      buffer(1, 700, AccRemoteWrite, target, b.pd);
      wr = new;
      wr.opcode = WqeWrite;
      wr.flags = WqeFlagSignaled;
      wr.wr_id = 64'hbad0 + 64'(r);
      split(wr, source.va, 700, source.key, 1);
      wr.raddr = target.va;
      wr.rkey  = target.key ^ 32'h1;
      env.drivers[0].post_send(a, wr);
      later = int'(env.rng.range(1, 3));
      for (int i = 0; i < later; i++) begin
        message(a, b, i % 2 ? WqeSend : WqeWrite, pick_size(a.mtu_bytes()), 1, 1'b1, 0, 1'b1,
                1'b0);
      end
      env.drivers[0].ring_sq(a);

      kind = int'(env.rng.below(3));
      offset = int'(env.rng.below(400));
      wait_fatal_nak(a.qpn, 100000, nak);
      while (engines[0].cycle() < nak + 64'(offset)) engines[0].wait_cycles(1);
      mask = kind == 1 ? AttrState | AttrMinRnrTimer : AttrState;
      state = kind == 0 ? QpsErr : kind == 1 ? QpsRts : QpsSqd;
      $display("[test] round %0d: MODIFY_QP to %s %0d cycles after the NAK left B", r, names[kind],
               offset);
      timed_modify(env.drivers[0], a, mask, state, status);
      if (kind == 0 && status != StatusOk) begin
        fail($sformatf("round %0d: MODIFY_QP to Error returned status %0d", r, status));
      end
      if (kind != 0 && status != StatusOk && status != StatusBadState) begin
        fail($sformatf("round %0d: MODIFY_QP to %s returned status %0d", r, names[kind], status));
      end
      if (kind == 0) begin
        nr_ref_modify_qp(0, a.qpn, AttrState, QpsErr, a.dest_qpn, a.retry, a.rnr_retry, a.access,
                         a.max_rd, a.max_dest_rd);
      end
      message(a, b, WqeWrite, 64, 1, 1'b1);
    end
    env.finish("modify near internal error");

    foreach (qa[r]) begin
      env.drivers[0].query_qp(qa[r], image, status);
      if (status != StatusOk || image[3] != QpsErr) begin
        fail($sformatf("QP %h ends in state %0d (QUERY_QP status %0d)", qa[r].qpn, image[3],
                       status));
      end
      env.drivers[1].query_qp(qb[r], image, status);
      if (status != StatusOk || image[3] != QpsErr) begin
        fail($sformatf("peer QP %h ends in state %0d (QUERY_QP status %0d)", qb[r].qpn, image[3],
                       status));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // tx_gapless_lanes
  // ---------------------------------------------------------------------------

  // Multi-packet requests, a go-back-N resend after a lost request, and
  // Read responses in both directions, with ready gaps on every AXI channel
  // and a stalled MAC. The MAC model fails the run on any gap in a frame.
  task automatic test_tx_gapless_lanes();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sges;
    int mem_stall;
    int mac_stall;
    int reads[2];
    int restarts;
    start_wires();
    env.create_cqs(3, 4);
    mem_stall = int'(plusarg_int("mem_stall_per_mille", env.rng.range(100, 400)));
    mac_stall = int'(plusarg_int("mac_tx_stall_per_mille", env.rng.range(100, 500)));
    for (int e = 0; e < 2; e++) begin
      engines[e].mem_set_stall_per_mille(mem_stall);
      engines[e].mac_set_tx_stall_per_mille(mac_stall);
    end
    $display("[test] AXI ready gaps %0d per mille, MAC stalls %0d per mille", mem_stall, mac_stall);
    drawn_pair(qa, qb, sges);
    link.drop_frame(A_TO_B, 3);
    link.drop_frame(B_TO_A, 9);
    for (int m = 0; m < 4; m++) begin
      message(qa, qb, m % 2 ? WqeSend : WqeWrite, 3 * qa.mtu_bytes() + env.rng.below(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), 1'b1);
      message(qa, qb, WqeRead, 5 * qa.mtu_bytes() + env.rng.below(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), 1'b1);
      message(qb, qa, WqeRead, 5 * qa.mtu_bytes() + env.rng.below(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), 1'b1);
      message(qb, qa, WqeWrite, 2 * qa.mtu_bytes() + 1, int'(env.rng.range(1, sges)), 1'b1);
    end
    env.finish("gapless lanes");
    reads[0] = wires.count(B_TO_A, qa.qpn, OpReadMiddle);
    reads[1] = wires.count(A_TO_B, qb.qpn, OpReadMiddle);
    restarts = int'(retry_check.restarts);
    $display("[test] read middles %0d and %0d, restarts %0d, %s", reads[0], reads[1], restarts,
             link.summary());
    if (reads[0] == 0 || reads[1] == 0 || restarts == 0) begin
      fail("a lane was not exercised: Read responses each way and a resend are needed");
    end
  endtask
