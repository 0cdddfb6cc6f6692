// =============================================================================
// nr_tb_tests_state.svh
// QP reuse, flush completion and immediate data tests
// =============================================================================

  localparam int WqeFlagSolicited = 2;
  localparam int OpSendOnlyImm = 8'h05;
  localparam int unsigned FlushDoneLimit = 50000;

  // ---------------------------------------------------------------------------
  // Frame record and drops
  // ---------------------------------------------------------------------------

  // Keeps the header fields of every frame, and drops the A-to-B frames
  // toward drop_qpn or also_qpn (of opcode drop_opcode when it is set) once
  // pass_left of them have gone through
  class state_filter extends nr_tb_link_filter;
    nr_tb_frame_info  frames     [$];
    nr_tb_direction_e directions [$];
    int               drop_qpn    = -1;
    int               also_qpn    = -1;
    int               drop_opcode = -1;
    int               pass_left   = 0;
    int unsigned      dropped;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      frames.push_back(info);
      directions.push_back(direction);
      if (direction != A_TO_B) return 1'b0;
      if (int'(info.dest_qpn) != drop_qpn && int'(info.dest_qpn) != also_qpn) return 1'b0;
      if (drop_opcode >= 0 && int'(info.opcode) != drop_opcode) return 1'b0;
      if (pass_left > 0) begin
        pass_left--;
        return 1'b0;
      end
      dropped++;
      return 1'b1;
    endfunction

    function int count(nr_tb_direction_e direction, int dest_qpn, int opcode = -1);
      int total;
      total = 0;
      foreach (frames[i]) begin
        if (directions[i] != direction || int'(frames[i].dest_qpn) != dest_qpn) continue;
        if (opcode >= 0 && int'(frames[i].opcode) != opcode) continue;
        total++;
      end
      return total;
    endfunction
  endclass

  state_filter states;

  task automatic start_states();
    start_env();
    states = new;
    link.add_filter(states);
  endtask

  task automatic wait_frames(nr_tb_direction_e direction, int dest_qpn, int opcode, int count,
                             int unsigned limit, string what);
    longint unsigned start;
    start = engines[0].cycle();
    while (states.count(direction, dest_qpn, opcode) < count) begin
      if (engines[0].cycle() - start > 64'(limit)) begin
        fail($sformatf("%s: %0d of %0d frames toward QP %h seen in %0d cycles", what,
                       states.count(direction, dest_qpn, opcode), count, dest_qpn, limit));
      end
      engines[0].wait_cycles(16);
    end
  endtask

  // ---------------------------------------------------------------------------
  // imm_wire_order
  // ---------------------------------------------------------------------------

  // Drops every Send Only with Immediate from B toward qpn and keeps the
  // first one, so that the test can deliver it with other ImmDt bytes
  class immediate_capture extends nr_tb_frame_observer;
    int           qpn;
    nr_tb_bytes_t first;
    bit           seen;

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      int ip;
      int bth;
      if (direction != B_TO_A) return;
      ip  = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
      bth = {frame[ip-2], frame[ip-1]} == 16'h86dd ? ip + 48 : ip + 4 * int'(frame[ip][3:0]) + 8;
      if (frame[bth] != OpSendOnlyImm || int'({frame[bth+5], frame[bth+6], frame[bth+7]}) != qpn)
        return;
      link.drop_frame(direction, number);
      if (seen) return;
      first = frame;
      seen  = 1'b1;
    endfunction
  endclass

  // The captured frame with ImmDt set to value and a fresh ICRC
  function automatic nr_tb_bytes_t with_immediate(nr_tb_bytes_t frame, logic [31:0] value);
    int ip;
    int bth;
    int size;
    bit ipv6;
    logic [31:0] crc;
    ip = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
    ipv6 = {frame[ip-2], frame[ip-1]} == 16'h86dd;
    bth = ipv6 ? ip + 48 : ip + 4 * int'(frame[ip][3:0]) + 8;
    size = ipv6 ? ip + 40 + int'({frame[ip+4], frame[ip+5]}) :
        ip + int'({frame[ip+2], frame[ip+3]});
    crc = icrc_of(frame, ip, ipv6, bth, size);
    if ({frame[size-1], frame[size-2], frame[size-3], frame[size-4]} != crc) begin
      fail($sformatf("ICRC of a captured frame is %02x%02x%02x%02x, computed %08x",
                     frame[size-4], frame[size-3], frame[size-2], frame[size-1], crc));
    end
    $display("[test] Send with Immediate of B carries ImmDt %02x %02x %02x %02x, delivered as %08x",
             frame[bth+12], frame[bth+13], frame[bth+14], frame[bth+15], value);
    for (int i = 0; i < 4; i++) frame[bth+12+i] = value[8*(3-i)+:8];
    crc = icrc_of(frame, ip, ipv6, bth, size);
    for (int i = 0; i < 4; i++) frame[size-4+i] = crc[8*i+:8];
    return frame;
  endfunction

  // One message with the given immediate (WQE bytes 4 to 7 little-endian in
  // imm). A Send gets a receive buffer, a Write a target and an empty receive.
  task automatic immediate_message(nr_tb_qp qa, nr_tb_qp qb, int opcode, int unsigned length,
                                   int unsigned imm, int flags);
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_wr wr;
    nr_tb_wr rwr;
    wr = new;
    wr.opcode = opcode;
    wr.flags = flags;
    wr.imm = imm;
    wr_count++;
    wr.wr_id = {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    rwr = new;
    rwr.wr_id = wr.wr_id ^ 64'h8000_0000_0000_0000;
    if (length != 0) begin
      buffer(qa.engine, length, AccLocalWrite, source, qa.pd);
      split(wr, source.va, length, source.key, 2);
    end
    if (opcode == WqeWriteImm) begin
      buffer(qb.engine, length == 0 ? 64 : length, AccRemoteWrite, target, qb.pd);
      wr.raddr = target.va;
      wr.rkey  = target.key;
      if (length != 0) arm_buffer(target, target.va, length);
    end else begin
      buffer(qb.engine, length + 64, AccLocalWrite, target, qb.pd);
      rwr.add_sge(target.va, length + 64, target.key);
      arm_buffer(target, target.va, length);
    end
    env.drivers[qb.engine].post_recv(qb, rwr);
    env.drivers[qb.engine].ring_rq(qb);
    env.drivers[qa.engine].post_send(qa, wr);
    env.drivers[qa.engine].ring_sq(qa);
  endtask

  // A sends a Send and Writes with Immediate whose WQE bytes 4 to 7 are
  // given, solicited or not, and the ImmDt and SE of the last or only
  // packet of each are compared with the WQE (interface specification,
  // section 5.1). B then sends a Send with Immediate whose ImmDt is set on
  // the link to 55 66 77 88, and the receive CQE of A must hold those bytes
  // at offsets 12 to 15 (section 5.3), which the reference model checks.
  task automatic test_imm_wire_order();
    nr_tb_qp qa;
    nr_tb_qp qb;
    immediate_capture capture;
    longint unsigned limit;
    string problems[$];
    int unsigned wire_order[$];
    bit solicited[$];
    int opcodes[$];
    int unsigned lengths[$];
    int unsigned mtu;
    int unsigned imm;
    int found;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    mtu = qa.mtu_bytes();

    // Messages of A
    opcodes = {WqeSendImm, WqeWriteImm, WqeWriteImm, WqeWriteImm, WqeSendImm};
    lengths = {int'(env.rng.range(1, 3 * mtu)), 0, mtu + 88, int'(env.rng.range(1, 2 * mtu)),
               int'(env.rng.range(mtu + 1, 3 * mtu))};
    wire_order = {32'h11223344, 32'(env.rng.next()), 32'(env.rng.next()), 32'(env.rng.next()),
                  32'(env.rng.next())};
    solicited = {1'b1, 1'b1, 1'b1, 1'b0, 1'b0};
    foreach (opcodes[i]) begin
      imm = {wire_order[i][7:0], wire_order[i][15:8], wire_order[i][23:16], wire_order[i][31:24]};
      immediate_message(qa, qb, opcodes[i], lengths[i], imm,
                        WqeFlagSignaled | (solicited[i] ? WqeFlagSolicited : 0));
    end
    env.wait_completions("messages of A");

    // ImmDt and SE of the packets of A, one per message in PSN order
    begin
      int index;
      int unsigned last_psn;
      string kind;
      index = 0;
      foreach (states.frames[i]) begin
        if (states.directions[i] != A_TO_B || int'(states.frames[i].dest_qpn) != qb.qpn) continue;
        if (!states.frames[i].has_immediate) continue;
        if (index > 0 && states.frames[i].psn == last_psn) continue;
        last_psn = states.frames[i].psn;
        if (index >= wire_order.size()) begin
          problems.push_back($sformatf("request %0d with immediate data toward QP %h, %0d posted",
                                       index + 1, qb.qpn, wire_order.size()));
          break;
        end
        if (opcodes[index] == WqeSendImm) kind = "Send";
        else kind = "Write";
        $display("[test] %s of %0d bytes: ImmDt %08x SE %0d, WQE bytes 4 to 7 %08x solicited %0d",
                 kind, lengths[index],
                 states.frames[i].immediate, states.frames[i].solicited, wire_order[index],
                 solicited[index]);
        if (states.frames[i].immediate != wire_order[index]) begin
          problems.push_back($sformatf(
                             "message %0d of A carries ImmDt %08x, WQE bytes 4 to 7 are %08x",
                             index, states.frames[i].immediate, wire_order[index]));
        end
        if (states.frames[i].solicited != solicited[index]) begin
          problems.push_back($sformatf("message %0d of A (opcode %02x) has SE %0d, solicited %0d",
                                       index, states.frames[i].opcode, states.frames[i].solicited,
                                       solicited[index]));
        end
        index++;
      end
      if (index != wire_order.size()) begin
        problems.push_back($sformatf("%0d of %0d messages with immediate data seen", index,
                                     wire_order.size()));
      end
    end
    foreach (problems[i]) $display("[test] %s", problems[i]);

    // Send with Immediate of B, delivered with ImmDt 55 66 77 88
    capture = new;
    capture.qpn = qa.qpn;
    link.add_observer(capture);
    immediate_message(qb, qa, WqeSendImm, int'(env.rng.range(1, mtu)), 32'h88776655,
                      WqeFlagSignaled);
    limit = engines[0].cycle() + 20000;
    while (!capture.seen && engines[0].cycle() < limit) engines[0].wait_cycles(16);
    if (!capture.seen) fail("no Send Only with Immediate of B seen");
    link.inject(B_TO_A, with_immediate(capture.first, 32'h55667788), 1'b0, engines[0].cycle());
    env.finish("immediate data");
    if (problems.size() != 0) begin
      fail($sformatf("%0d immediate data faults, first: %s", problems.size(), problems[0]));
    end
    found = env.drivers[0].cqs[4].seen;
    if (found != 1) fail($sformatf("%0d receive CQEs on A, expected 1", found));
  endtask

  // ---------------------------------------------------------------------------
  // reset_reuse_qp
  // ---------------------------------------------------------------------------

  // A second handle on a QP after a move to Reset: the creation attributes
  // and queues of the first, fresh connection attributes and indices
  function automatic nr_tb_qp reborn(nr_tb_qp qp);
    nr_tb_qp fresh;
    fresh = env.new_qp(qp.engine, qp.qpn);
    fresh.pd = qp.pd;
    fresh.scq = qp.scq;
    fresh.rcq = qp.rcq;
    fresh.sq_log_depth = qp.sq_log_depth;
    fresh.sq_log_stride = qp.sq_log_stride;
    fresh.rq_log_depth = qp.rq_log_depth;
    fresh.rq_log_stride = qp.rq_log_stride;
    fresh.sig_all = qp.sig_all;
    fresh.sq_base = qp.sq_base;
    fresh.rq_base = qp.rq_base;
    fresh.pmtu = qp.pmtu;
    fresh.ipv6 = qp.ipv6;
    fresh.retry = qp.retry;
    fresh.rnr_retry = qp.rnr_retry;
    fresh.timeout = qp.timeout;
    fresh.max_rd = qp.max_rd;
    fresh.max_dest_rd = qp.max_dest_rd;
    fresh.min_rnr_timer = qp.min_rnr_timer;
    return fresh;
  endfunction

  // Compares the attribute line of a QUERY_QP image with the values the QP
  // was created and connected with (interface specification, section 6.2)
  task automatic expect_image(nr_tb_qp qp, string what, output nr_tb_bytes_t image);
    int status;
    string faults;
    faults = "";
    env.drivers[qp.engine].query_qp(qp, image, status);
    if (status != StatusOk) begin
      fail($sformatf("%s: QUERY_QP %h returned status %0d", what, qp.qpn, status));
    end
    if (get_bytes(image, 0, 3) != 64'(qp.qpn)) faults = {faults, " QPN"};
    if (image[3] != QpsRts) faults = {faults, $sformatf(" state %0d", image[3])};
    if (get_bytes(image, 4, 3) != 64'(qp.dest_qpn)) faults = {faults, " destination QPN"};
    if (image[7] != 8'(qp.pmtu)) faults = {faults, " path MTU"};
    if (get_bytes(image, 16, 4) != 64'(qp.pd)) faults = {faults, " PD"};
    if (get_bytes(image, 20, 2) != 64'(qp.scq)) faults = {faults, " send CQ"};
    if (get_bytes(image, 22, 2) != 64'(qp.rcq)) begin
      faults = {faults, $sformatf(" receive CQ %0d", get_bytes(image, 22, 2))};
    end
    if (get_bytes(image, 24, 8) != qp.sq_base) faults = {faults, " SQ base"};
    if (get_bytes(image, 32, 8) != qp.rq_base) begin
      faults = {faults, $sformatf(" RQ base %h", get_bytes(image, 32, 8))};
    end
    if (image[40] != {4'(qp.sq_log_stride), 4'(qp.sq_log_depth)}) faults = {faults, " SQ sizes"};
    if (image[41] != {4'(qp.rq_log_stride), 4'(qp.rq_log_depth)}) begin
      faults = {faults, $sformatf(" RQ sizes %02x", image[41])};
    end
    if (image[43][0] != qp.sig_all) faults = {faults, " signal-all flag"};
    $display("[test] %s: QUERY_QP %h on engine %s, migration state %0d", what, qp.qpn,
             env.drivers[qp.engine].name(), image[46]);
    if (faults != "") begin
      fail($sformatf("%s: QUERY_QP %h on engine %s differs from its attributes in:%s", what,
                     qp.qpn, env.drivers[qp.engine].name(), faults));
    end
  endtask

  // A pair runs traffic both ways, both QPs move to Reset and back to RTS
  // with new PSNs, and runs traffic again from SQ and RQ index 0. The QUERY_QP
  // images before and after must keep the creation attributes, every WR
  // completes on its CQ, and every packet of the pair carries MigReq set
  // exactly when its sender's image holds migration state 0 (Migrated).
  task automatic test_reset_reuse_qp();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp qc;
    nr_tb_qp qd;
    nr_tb_bytes_t image_a;
    nr_tb_bytes_t image_b;
    int ops[$];
    int mark;
    int wrong;
    int unsigned mtu;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, env.rng.chance(500),
              pick_psn());
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeSendImm, pick_size(mtu), 2, 1'b1);
    message(qb, qa, WqeSendImm, pick_size(mtu), 2, 1'b1);
    env.wait_completions("first connection");
    expect_image(qa, "first connection", image_a);
    expect_image(qb, "first connection", image_b);

    // Reset and back to RTS
    env.drivers[0].modify_ok(qa, AttrState, QpsReset, "Reset");
    env.drivers[1].modify_ok(qb, AttrState, QpsReset, "Reset");
    qc = reborn(qa);
    qd = reborn(qb);
    qc.dest_qpn = qd.qpn;
    qd.dest_qpn = qc.qpn;
    qc.sq_psn = pick_psn();
    qd.sq_psn = pick_psn();
    qd.rq_psn = qc.sq_psn;
    qc.rq_psn = qd.sq_psn;
    for (int e = 0; e < 2; e++) host_check(e).forget_qp(e == 0 ? qc.qpn : qd.qpn);
    env.drivers[0].qps[qc.qpn] = qc;
    env.drivers[1].qps[qd.qpn] = qd;
    fork
      begin
        env.drivers[0].to_init(qc);
        env.drivers[0].to_rtr(qc);
        env.drivers[0].to_rts(qc);
      end
      begin
        env.drivers[1].to_init(qd);
        env.drivers[1].to_rtr(qd);
        env.drivers[1].to_rts(qd);
      end
    join
    $display("[test] pair %h-%h back in RTS, SQ PSN %06x and %06x", qc.qpn, qd.qpn, qc.sq_psn,
             qd.sq_psn);
    expect_image(qc, "after Reset", image_a);
    expect_image(qd, "after Reset", image_b);

    // Traffic on the reused QPs
    mark = states.frames.size();
    ops = {WqeSend, WqeWrite, WqeRead, WqeFetchAdd};
    message(qc, qd, ops[env.rng.below(ops.size())], pick_size(mtu), 2, 1'b1);
    message(qd, qc, WqeSendImm, 600, 2, 1'b1);
    message(qc, qd, WqeSendImm, pick_size(mtu), 2, 1'b1);
    env.finish("reused QP");

    // MigReq of every frame of the pair since the move back to RTS
    wrong = 0;
    for (int i = mark; i < states.frames.size(); i++) begin
      bit expected;
      if (states.directions[i] == A_TO_B && int'(states.frames[i].dest_qpn) == qd.qpn) begin
        expected = image_a[46] == 8'd0;
      end else if (states.directions[i] == B_TO_A &&
                   int'(states.frames[i].dest_qpn) == qc.qpn) begin
        expected = image_b[46] == 8'd0;
      end else begin
        continue;
      end
      if (states.frames[i].mig_req != expected) begin
        if (wrong == 0) begin
          $display("[test] %s frame opcode %02x PSN %06x has MigReq %0d, migration state %0d",
                   states.directions[i] == A_TO_B ? "a2b" : "b2a", states.frames[i].opcode,
                   states.frames[i].psn, states.frames[i].mig_req,
                   states.directions[i] == A_TO_B ? image_a[46] : image_b[46]);
        end
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%0d frames of the reused pair carry the wrong MigReq", wrong));
  endtask

  // ---------------------------------------------------------------------------
  // flush_done_fetched
  // ---------------------------------------------------------------------------

  longint unsigned event_empty_cycle;
  longint unsigned flush_empty_cycle[int];

  // Reads the event FIFO once. When a batch starts with a flush done and the
  // FIFO was read empty just before, the cycle of that empty read is kept,
  // because the first event-vector MSI-X request after it then marks the
  // cycle the flush done entered the FIFO.
  task automatic poll_events_stamped(nr_tb_driver driver);
    logic [31:0] count;
    longint unsigned start;
    int queued;
    start = driver.engine.cycle();
    driver.read_reg(RegEventCount, count);
    if (count == 0) begin
      event_empty_cycle = start;
      return;
    end
    queued = timed_events.size();
    poll_events(driver);
    if (timed_events.size() > queued && event_empty_cycle != 0 &&
        int'(timed_events[queued].value[27:24]) == EventFlushDone) begin
      flush_empty_cycle[int'(timed_events[queued].value[23:0])] = event_empty_cycle;
    end
    event_empty_cycle = 0;
  endtask

  // Submits a MODIFY_QP to Error without waiting for its result
  task automatic submit_to_error(nr_tb_driver driver, nr_tb_qp qp);
    logic [31:0] words[$];
    words = {32'(qp.qpn), 32'(AttrState), 32'(QpsErr)};
    foreach (words[i]) begin
      if (driver.mailbox.exists(i) && driver.mailbox[i] == words[i]) continue;
      driver.write_reg(RegMailbox + 20'(4 * i), words[i]);
      driver.mailbox[i] = words[i];
    end
    driver.token = (driver.token + 1) % 256;
    driver.write_reg(RegCmdSubmit, {16'h0, 8'(driver.token), 8'(CmdModifyQp)});
  endtask

  // Posts count signaled Reads on each QP of A, waits until every request has
  // left, and moves the QPs to Error back to back. B's answers are all lost,
  // and no ACK timer runs, so every Read is fetched and in flight at the
  // move. Flush done of each QP must not enter the event FIFO before the
  // write response of the last flush CQE on its send CQ, which no other QP
  // uses (interface specification, section 8).
  task automatic flush_done_round(nr_tb_qp qa[$], nr_tb_qp qb[$], int unsigned write_latency,
                                  int unsigned most, string what, ref string problems[$]);
    begin
      nr_tb_driver driver;
      int reads[$];
      int unsigned tokens[$];
      int submitted;
      int answered;
      logic [31:0] result;
      logic [31:0] dropped;
      string source;
      longint unsigned limit;
      longint unsigned cycle;
      longint unsigned entry;
      longint unsigned response;
      longint unsigned msix[$];
      int unsigned vector;
      int pending;

      driver = env.drivers[0];
      engines[0].mem_set_latency(480, write_latency);
      foreach (qa[i]) begin
        reads.push_back(int'(env.rng.range(i == 0 && qa.size() == 1 ? 3 : 1, most)));
        for (int k = 0; k < reads[i]; k++) begin
          message(qa[i], qb[i], WqeRead, int'(env.rng.range(1, 3 * qa[i].mtu_bytes())), 1, 1'b1, 0,
                  1'b1, 1'b0);
        end
        driver.ring_sq(qa[i]);
      end
      foreach (qa[i]) wait_frames(A_TO_B, qb[i].qpn, OpReadRequest, reads[i], 100000, what);
      engines[0].wait_cycles(500);

      // Moves back to back, events read as they come
      while (engines[0].msix_pop(vector, cycle)) begin
      end
      driver.drain_events();
      event_empty_cycle = 0;
      submitted = 0;
      answered = 0;
      limit = engines[0].cycle() + 200000;
      while (answered < qa.size()) begin
        if (engines[0].cycle() > limit) fail($sformatf("%s: MODIFY_QP results missing", what));
        if (submitted < qa.size() && submitted - answered < 4) begin
          submit_to_error(driver, qa[submitted]);
          tokens.push_back(driver.token);
          submitted++;
        end

        // Each move raises three events, so the FIFO is read on every pass
        poll_events_stamped(driver);
        driver.read_reg(RegCmdResult, result);
        if (!result[31]) continue;
        if (int'(result[15:8]) != tokens[answered] || int'(result[7:0]) != CmdModifyQp ||
            int'(result[23:16]) != StatusOk) begin
          fail($sformatf("%s: MODIFY_QP %h to Error gave result %h", what, qa[answered].qpn,
                         result));
        end
        nr_ref_modify_qp(0, qa[answered].qpn, AttrState, QpsErr, qa[answered].dest_qpn,
                         qa[answered].retry, qa[answered].rnr_retry, qa[answered].access,
                         qa[answered].max_rd, qa[answered].max_dest_rd);
        driver.cmd_count++;
        answered++;
      end
      $display("[test] %s: %0d QPs moved to Error by cycle %0d", what, qa.size(),
               engines[0].cycle());

      // Flush done of every QP, then every CQE write response
      do begin
        pending = 0;
        foreach (qa[i]) if (event_cycle(EventFlushDone, qa[i].qpn) == 0) pending++;
        if (pending == 0) break;
        if (engines[0].cycle() > limit) break;
        poll_events_stamped(driver);
      end while (1);
      engines[0].wait_cycles(write_latency + 2000);
      while (engines[0].msix_pop(vector, cycle)) if (vector == EventVector) msix.push_back(cycle);
      driver.read_counter(52, dropped);
      if (dropped != 0) fail($sformatf("%s: %0d events dropped at a full event FIFO", what, dropped));

      foreach (qa[i]) begin
        longint unsigned read_at;
        read_at = event_cycle(EventFlushDone, qa[i].qpn);
        if (read_at == 0) begin
          problems.push_back($sformatf("%s: no flush done for QP %h", what, qa[i].qpn));
          continue;
        end
        entry = read_at;
        if (flush_empty_cycle.exists(qa[i].qpn)) begin
          foreach (msix[m]) begin
            if (msix[m] < flush_empty_cycle[qa[i].qpn]) continue;
            if (msix[m] <= read_at) entry = msix[m];
            break;
          end
        end
        if (host_check(0).cq_responses[qa[i].scq].size() < reads[i]) begin
          problems.push_back($sformatf(
                             "%s: QP %h has %0d CQE write responses on CQ %0d, %0d WRs flushed",
                             what, qa[i].qpn, host_check(0).cq_responses[qa[i].scq].size(),
                             qa[i].scq, reads[i]));
          continue;
        end
        response = host_check(0).cq_responses[qa[i].scq][reads[i]-1];
        if (entry == read_at) source = "read";
        else source = "MSI-X";
        $display("[test] %s: QP %h, %0d Reads, last flush CQE write response at cycle %0d, flush done in the FIFO by cycle %0d (%s)",
                 what, qa[i].qpn, reads[i], response, entry, source);
        if (entry < response) begin
          problems.push_back($sformatf(
                             "%s: flush done of QP %h in the event FIFO by cycle %0d, %0d cycles before the write response of its last flush CQE",
                             what, qa[i].qpn, entry, response - entry));
        end
      end
    end
  endtask

  task automatic test_flush_done_fetched();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    string problems[$];
    int count;
    int cqn;
    start_states();
    env.create_cqs(3, 4);
    link.drop_per_mille[B_TO_A] = 1000;
    cqn = 16;

    for (int round = 0; round < 3; round++) begin
      count = round < 2 ? 1 : int'(env.rng.range(18, 28));
      qa.delete();
      qb.delete();
      env.quick_host_writes(1'b1);
      for (int i = 0; i < count; i++) begin
        env.drivers[0].create_cq(cqn, 8);
        make_pair(a, b, int'(env.rng.range(1, 5)), env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7,
                  0, 8, 16, 1, cqn);
        qa.push_back(a);
        qb.push_back(b);
        cqn++;
      end
      case (round)
        0: flush_done_round(qa, qb, 30, 7, "write latency 30", problems);
        1: flush_done_round(qa, qb, env.rng.range(800, 2500), 7, "slow writes", problems);
        default: flush_done_round(qa, qb, 100, 3, $sformatf("%0d QPs", count), problems);
      endcase
    end
    env.quick_host_writes(1'b0);
    env.finish("flush done");
    foreach (problems[i]) $display("[test] %s", problems[i]);
    if (problems.size() != 0) begin
      fail($sformatf("%0d flush done faults, first: %s", problems.size(), problems[0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // recv_flush_cut_send
  // ---------------------------------------------------------------------------

  // A Send completes, then a 16-packet Send is cut after 2 to 14 packets by
  // the link, while B has that Send's receive WR and two more posted. B is
  // moved to Error and one more receive WR is posted. Every receive WR from
  // the cut one on must complete with WR_FLUSH_ERR in posting order
  // (interface specification, section 4.3). A's Send runs out of retries.
  task automatic test_recv_flush_cut_send();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    int cut;
    int sent;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b1, pick_psn(), 1, 7,
              10);
    mtu = qa.mtu_bytes();
    message(qa, qb, WqeSend, pick_size(mtu), 2, 1'b1);
    env.wait_completions("first Send");

    cut = int'(env.rng.range(2, 14));
    states.drop_qpn = qb.qpn;
    states.pass_left = cut;
    sent = states.count(A_TO_B, qb.qpn);
    message(qa, qb, WqeSend, 16 * mtu - env.rng.below(mtu), 3, 1'b1);
    post_receive(qb, 16 * mtu);
    post_receive(qb, 16 * mtu);
    nr_ref_qp_abort(0, qa.qpn);
    wait_frames(A_TO_B, qb.qpn, -1, sent + cut + 1, 20000, "cut Send");
    engines[0].wait_cycles(1000);
    $display("[test] %0d of 16 packets of the Send passed, moving QP %h of B to Error at cycle %0d",
             cut, qb.qpn, engines[0].cycle());
    env.drivers[1].to_error(qb);
    post_receive(qb, 64);
    env.completion_limit = FlushDoneLimit;
    env.finish("cut Send");
  endtask

  // ---------------------------------------------------------------------------
  // post_after_reset
  // ---------------------------------------------------------------------------

  // One key per engine, a pair in RTS and four 100-byte Sends of two SGEs
  // with one doorbell, as soon as the commands allow after the reset that
  // ended at cycle start
  task automatic sends_after_reset(longint unsigned start, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    longint unsigned rung;
    buffer(0, 100, AccLocalWrite, source);
    buffer(1, 164, AccLocalWrite, target);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 2, 1'b0, pick_psn());
    for (int i = 0; i < 4; i++) post_receive(qb, 164, target);
    for (int i = 0; i < 4; i++) message(qa, qb, WqeSend, 100, 2, 1'b1, 0, 1'b0, 1'b0, source);
    env.drivers[0].ring_sq(qa);
    rung = engines[0].cycle() - start;
    $display("[test] %s: four Sends rung %0d cycles after reset", what, rung);
    if (rung > 5000) fail($sformatf("%s: Sends rung %0d cycles after reset, too late", what, rung));
    env.wait_completions(what);
  endtask

  // Work is posted right after the reset at the start and again right after
  // a reset of A alone. Host reads answer after 20 to 60 cycles, so that
  // the first ACKs return while the engine still fills its tables after
  // reset. Every WR must complete, and no assertion of the design may fire.
  task automatic test_post_after_reset();
    int unsigned read_cycles;
    int unsigned write_cycles;
    longint unsigned start;
    start_states();
    read_cycles = env.rng.range(20, 60);
    write_cycles = env.rng.range(10, 40);
    for (int e = 0; e < 2; e++) engines[e].mem_set_latency(read_cycles, write_cycles);
    $display("[test] host read latency %0d, write latency %0d cycles", read_cycles, write_cycles);
    env.create_cqs(3, 4);
    sends_after_reset(0, "first reset");

    reset_engine_a();
    start = engines[0].cycle();
    reload_engine_a();
    engines[0].mem_set_latency(read_cycles, write_cycles);
    sends_after_reset(start, "reset of A");
    env.finish("work after reset");
  endtask

  // ---------------------------------------------------------------------------
  // window_wait_flush
  // ---------------------------------------------------------------------------

  // Registers length bytes at a 1 GB aligned VA with 1 GB pages. No page is
  // filled or tracked, because nothing is ever placed there.
  task automatic huge_buffer(int engine, longint unsigned length, output nr_tb_buffer result);
    nr_tb_driver driver;
    longint unsigned page_table;
    logic [31:0] words[$];
    driver = env.drivers[engine];
    result = new;
    result.engine = engine;
    result.va = 64'h0000_0040_0000_0000;
    result.length = 32'(length);
    result.access = AccLocalWrite;
    result.pd = 7;
    result.key = (driver.next_key << 8) | 32'h5a;
    driver.next_key++;
    for (int i = 0; i < 2; i++) result.pages.push_back(driver.alloc(64'd1 << 30, 64'd1 << 30));
    page_table = driver.alloc(16, 64);
    result.table_base = page_table;
    for (int i = 0; i < 2; i++) driver.engine.mem_write64(page_table + 64'(8 * i), result.pages[i]);
    words = {
      result.key,
      32'(result.pd),
      32'(AccLocalWrite | 2 << 8),
      result.va[31:0],
      result.va[63:32],
      length[31:0],
      length[63:32],
      page_table[31:0],
      page_table[63:32]
    };
    driver.cmd_ok(CmdRegMr, words, $sformatf("REG_MR %h with 1 GB pages", result.key));
    host_check(engine).add_region(page_table, 16, REGION_PAGE_TABLE, result.pd, int'(result.key));
    nr_ref_reg_mr(engine, int'(result.key), result.pd, AccLocalWrite, 2, longint'(result.va),
                  longint'(length));
    for (int i = 0; i < 2; i++) begin
      nr_ref_mr_page(engine, int'(result.key), i, longint'(result.pages[i]));
    end
    nr_ref_mr_table(engine, int'(result.key), longint'(page_table), 16);
  endtask

  // At PMTU 256 a Read of 2^31 - 512 bytes takes 2^23 - 2 PSNs, and its
  // request is lost, so it stays outstanding with no ACK timer. A three-packet
  // Send behind it would take the outstanding PSNs past 2^23 and must be
  // held back (interface specification, section 9.2). After 6,000 cycles the
  // QP is moved to Error. The Read and then the Send must complete with
  // WR_FLUSH_ERR (section 4.3), and flush done must follow (section 8).
  task automatic test_window_wait_flush();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer target;
    nr_tb_wr wr;
    longint unsigned length;
    longint unsigned limit;
    int sends;
    int found;
    string outcome;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 1, env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7, 0);
    length = (64'd1 << 31) - 512;
    huge_buffer(0, length, target);
    states.drop_qpn = qb.qpn;
    states.drop_opcode = OpReadRequest;

    wr = new;
    wr.opcode = WqeRead;
    wr.flags = WqeFlagSignaled;
    wr_count++;
    wr.wr_id = {16'h0, 16'(qa.qpn), 32'(wr_count)};
    wr.add_sge(target.va, 32'(length), target.key);
    wr.raddr = 64'h0000_007f_0000_0000;
    wr.rkey = 32'h0000_1234;
    env.drivers[0].post_send(qa, wr);
    env.drivers[0].ring_sq(qa);
    wait_frames(A_TO_B, qb.qpn, OpReadRequest, 1, 20000, "long Read");
    message(qa, qb, WqeSend, 3 * 256 - env.rng.below(200), 1, 1'b1);

    engines[0].wait_cycles(6000);
    sends = 0;
    for (int op = OpSendFirst; op <= OpSendOnlyImm; op++) sends += states.count(A_TO_B, qb.qpn, op);
    if (sends != 0) fail($sformatf("%0d Send packets left past the 2^23 PSN window", sends));
    $display("[test] Send held back at the PSN window, moving QP %h to Error at cycle %0d",
             qa.qpn, engines[0].cycle());
    env.drivers[0].to_error(qa);

    // Flush CQEs and flush done
    nr_ref_run();
    limit = engines[0].cycle() + FlushDoneLimit;
    do begin
      engines[0].wait_cycles(64);
      env.drivers[0].poll_all(found);
      env.drivers[0].drain_events();
    end while ((nr_ref_pending(0) != 0 || !event_seen(0, EventFlushDone, qa.qpn)) &&
               engines[0].cycle() < limit);
    if (nr_ref_pending(0) != 0 || !event_seen(0, EventFlushDone, qa.qpn)) begin
      outcome = $sformatf("%0d cycles after the move to Error: %0d flush CQEs owed",
                          FlushDoneLimit, nr_ref_pending(0));
      if (nr_ref_pending(0) != 0) outcome = {outcome, " (first: ", nr_ref_pending_text(0), ")"};
      if (event_seen(0, EventFlushDone, qa.qpn)) outcome = {outcome, ", flush done raised"};
      else outcome = {outcome, ", no flush done"};
      fail(outcome);
    end
    env.finish("window wait");
  endtask

  // ---------------------------------------------------------------------------
  // window_hold_flush and credit_wait_flush
  // ---------------------------------------------------------------------------

  // Posts and rings a signaled Read of 2^31 - 512 bytes from qa into a new
  // region of 1 GB pages. At PMTU 256 it takes 2^23 - 2 PSNs.
  task automatic long_read(nr_tb_qp qa);
    nr_tb_buffer target;
    nr_tb_wr wr;
    longint unsigned length;
    length = (64'd1 << 31) - 512;
    huge_buffer(qa.engine, length, target);
    wr = new;
    wr.opcode = WqeRead;
    wr.flags = WqeFlagSignaled;
    wr_count++;
    wr.wr_id = {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    wr.add_sge(target.va, 32'(length), target.key);
    wr.raddr = 64'h0000_007f_0000_0000;
    wr.rkey = 32'h0000_1234;
    env.drivers[qa.engine].post_send(qa, wr);
    env.drivers[qa.engine].ring_sq(qa);
  endtask

  // Moves the QPs of A to Error, then waits until every send WR of engine A
  // has completed as the model predicts and flush done was raised for each
  task automatic flush_held(nr_tb_qp qps[$], string what);
    longint unsigned limit;
    int found;
    int missing;
    string outcome;
    foreach (qps[i]) begin
      $display("[test] %s: moving QP %h to Error at cycle %0d", what, qps[i].qpn,
               engines[0].cycle());
      env.drivers[0].to_error(qps[i]);
    end
    nr_ref_run();
    limit = engines[0].cycle() + FlushDoneLimit;
    do begin
      engines[0].wait_cycles(64);
      env.drivers[0].poll_all(found);
      env.drivers[0].drain_events();
      missing = 0;
      foreach (qps[i]) if (!event_seen(0, EventFlushDone, qps[i].qpn)) missing++;
    end while ((nr_ref_pending(0) != 0 || missing != 0) && engines[0].cycle() < limit);
    if (nr_ref_pending(0) != 0 || missing != 0) begin
      outcome = $sformatf("%s: %0d cycles after the move to Error, %0d flush CQEs owed", what,
                          FlushDoneLimit, nr_ref_pending(0));
      if (nr_ref_pending(0) != 0) outcome = {outcome, " (first: ", nr_ref_pending_text(0), ")"};
      outcome = {outcome, $sformatf(", flush done missing for %0d of %0d QPs", missing,
                                    qps.size())};
      fail(outcome);
    end
  endtask

  // As window_wait_flush, with a quantum of 0 for the SL of the QP, which
  // takes one message per grant and keeps no debt from the long Read
  // (interface specification, section 7.3). The Send is therefore offered
  // and must be held at the 2^23 PSN window (section 9.2) for 6,000 cycles.
  // After the move to Error the Read and then the Send complete with
  // WR_FLUSH_ERR (section 4.3), and flush done follows (section 8).
  task automatic test_window_hold_flush();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp held[$];
    int sends;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 1, env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7, 0);
    env.drivers[0].write_reg(RegSlQuantum + 20'(4 * qa.sl), 32'd0);
    states.drop_qpn = qb.qpn;
    states.drop_opcode = OpReadRequest;
    long_read(qa);
    wait_frames(A_TO_B, qb.qpn, OpReadRequest, 1, 20000, "long Read");
    message(qa, qb, WqeSend, 3 * 256 - env.rng.below(200), 1, 1'b1);

    engines[0].wait_cycles(6000);
    sends = 0;
    for (int op = OpSendFirst; op <= OpSendOnlyImm; op++) sends += states.count(A_TO_B, qb.qpn, op);
    if (sends != 0) fail($sformatf("%0d Send packets left past the 2^23 PSN window", sends));
    $display("[test] Send held back at the PSN window");
    held.push_back(qa);
    flush_held(held, "window wait");
    env.finish("window wait");
  endtask

  // QP A has max_rd_atomic 1 and a Read whose request is lost, so the WR
  // behind it (a Read, or a fenced Send) waits for a Read credit. QP X,
  // also on SL 0, then sends a Read of 2^31 - 512 bytes, also lost, which
  // leaves the SL about 2^31 bytes in debt (section 7.3). Both QPs are moved
  // to Error. Every WR of both must complete with WR_FLUSH_ERR in posting
  // order (section 4.3) and flush done must follow for each (section 8),
  // without waiting for the debt to be paid off.
  task automatic test_credit_wait_flush();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp xa;
    nr_tb_qp xb;
    nr_tb_qp held[$];
    bit fenced;
    int sends;
    start_states();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 1, env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7, 0, 1);
    make_pair(xa, xb, 1, env.rng.chance(500), 1, 1'b0, pick_psn(), 7, 7, 0);
    states.drop_qpn = qb.qpn;
    states.also_qpn = xb.qpn;
    states.drop_opcode = OpReadRequest;

    fenced = env.rng.chance(500);
    message(qa, qb, WqeRead, env.rng.range(256, 4096), 1, 1'b1, 0, 1'b1, 1'b0);
    if (fenced) begin
      message(qa, qb, WqeSend, env.rng.range(1, 1024), 1, 1'b1, 0, 1'b1, 1'b1, null, null,
              WqeFlagFence);
    end else begin
      message(qa, qb, WqeRead, env.rng.range(256, 4096), 1, 1'b1);
    end
    wait_frames(A_TO_B, qb.qpn, OpReadRequest, 1, 20000, "first Read");
    engines[0].wait_cycles(2000);
    long_read(xa);
    wait_frames(A_TO_B, xb.qpn, OpReadRequest, 1, 20000, "long Read");

    engines[0].wait_cycles(3000);
    sends = 0;
    for (int op = OpSendFirst; op <= OpSendOnlyImm; op++) sends += states.count(A_TO_B, qb.qpn, op);
    if (sends != 0 || states.count(A_TO_B, qb.qpn, OpReadRequest) != 1) begin
      fail($sformatf("the %s behind the first Read left with max_rd_atomic 1",
                     fenced ? "fenced Send" : "second Read"));
    end
    $display("[test] %s held for a Read credit", fenced ? "fenced Send" : "second Read");
    held.push_back(qa);
    held.push_back(xa);
    flush_held(held, "credit wait");
    env.finish("credit wait");
  endtask
