// =============================================================================
// nr_tb_tests_feature.svh
// QP states, CQs, keys, receive queues and packet filters
// =============================================================================

  localparam int QpsSqd = 4;
  localparam int StatusBadState = 2;
  localparam int StatusBadMask = 3;
  localparam int StatusBadParam = 4;
  localparam int StatusBadResource = 6;
  localparam int StatusHostError = 7;
  localparam int EventFlushDone = 7;
  localparam int AttrCurState = 1 << 1;
  localparam int AttrAltPath = 1 << 14;
  localparam int AttrPathMigState = 1 << 18;

  // ---------------------------------------------------------------------------
  // sqd_drain
  // ---------------------------------------------------------------------------

  // A move to SQD with Writes queued stops at a message boundary and raises
  // SQ drained once everything sent is acknowledged. Back in RTS the rest
  // is sent.
  task automatic test_sqd_drain();
    nr_tb_qp qa;
    nr_tb_qp qb;
    longint unsigned start;
    longint unsigned resumed;
    int unsigned mtu;
    int last_opcode;
    int sent_at_drain;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(2, 16)), env.rng.chance(500),
              pick_psn());
    mtu = qa.mtu_bytes();
    for (int i = 0; i < 24; i++) begin
      message(qa, qb, WqeWrite, env.rng.range(mtu, 6 * mtu), 2, 1'b1, 0, 1'b1, 1'b0);
    end
    env.drivers[0].ring_sq(qa);
    start = engines[0].cycle();
    while (wires.count(A_TO_B, qb.qpn) == 0) begin
      if (engines[0].cycle() - start > 100000) fail("no packet before the move to SQD");
      engines[0].wait_cycles(8);
    end
    engines[0].wait_cycles(env.rng.range(0, 600));
    env.drivers[0].modify_ok(qa, AttrState, QpsSqd, "SQD");
    start = engines[0].cycle();
    while (!event_seen(0, EventSqDrained, qa.qpn)) begin
      if (engines[0].cycle() - start > 200000) fail("no SQ drained event after the move to SQD");
      engines[0].wait_cycles(64);
      env.drivers[0].drain_events();
    end
    sent_at_drain = wires.count(A_TO_B, qb.qpn);
    last_opcode = -1;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction == A_TO_B && int'(wires.frames[i].dest_qpn) == qb.qpn)
        last_opcode = int'(wires.frames[i].opcode);
    end
    if (last_opcode != 8'h08 && last_opcode != OpWriteOnly) begin
      fail($sformatf("the last packet before SQ drained has opcode %02x, not a message end",
                     last_opcode));
    end
    engines[0].wait_cycles(3000);
    if (wires.count(A_TO_B, qb.qpn) != sent_at_drain) fail("packets sent while drained in SQD");
    resumed = engines[0].cycle();
    env.drivers[0].modify_ok(qa, AttrState, QpsRts, "RTS from SQD");
    env.finish("SQD and back");
    $display("[test] %0d packets before the drain, %0d in all, resumed at cycle %0d",
             sent_at_drain, wires.count(A_TO_B, qb.qpn), resumed);
    if (wires.count(A_TO_B, qb.qpn) == sent_at_drain)
      fail("SQD stopped before the first message, so the drain was not exercised");
  endtask

  // ---------------------------------------------------------------------------
  // modify_checks
  // ---------------------------------------------------------------------------

  task automatic expect_modify(nr_tb_qp qp, int mask, int state, int expected, string what);
    int status;
    env.drivers[qp.engine].modify_qp(qp, mask, state, status);
    if (status != expected) begin
      fail($sformatf("%s: MODIFY_QP returned status %0d, expected %0d", what, status, expected));
    end
  endtask

  function automatic int image_bytes(nr_tb_bytes_t image, int offset, int count);
    return int'(get_bytes(image, offset, count));
  endfunction

  // Illegal transitions, missing or forbidden attributes and values out of
  // range are refused with the specified status and change nothing, and
  // QUERY_QP returns what was set.
  task automatic test_modify_checks();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp lone;
    nr_tb_bytes_t image;
    nr_tb_bytes_t original;
    int status;
    int saved;
    int fault;
    start_env();
    env.create_cqs(3, 4);
    lone = env.new_qp(0, int'(next_qpn), 2);
    next_qpn++;
    env.drivers[0].create_qp(lone);
    expect_modify(lone, AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                  AttrMaxDestRdAtomic | AttrMinRnrTimer, QpsRtr, StatusBadState, "Reset to RTR");
    expect_modify(lone, AttrState | AttrPkeyIndex, QpsInit, StatusBadMask,
                  "Reset to Init without ACCESS_FLAGS");
    expect_modify(lone, AttrState | AttrPkeyIndex | AttrAccessFlags | AttrRetryCnt, QpsInit,
                  StatusBadMask, "Reset to Init with RETRY_CNT");
    expect_modify(lone, AttrState, 7, StatusBadState, "state code 7");
    env.drivers[0].to_init(lone);
    expect_modify(lone, AttrState | AttrSqPsn | AttrMaxQpRdAtomic | AttrRetryCnt | AttrRnrRetry |
                  AttrTimeout, QpsRts, StatusBadState, "Init to RTS");
    saved = lone.pmtu;
    lone.pmtu = 6;
    lone.dest_qpn = 16'h0777;
    expect_modify(lone, AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                  AttrMaxDestRdAtomic | AttrMinRnrTimer, QpsRtr, StatusBadParam, "PMTU code 6");
    lone.pmtu = saved;
    lone.max_dest_rd = 17;
    expect_modify(lone, AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                  AttrMaxDestRdAtomic | AttrMinRnrTimer, QpsRtr, StatusBadParam,
                  "max_dest_rd_atomic 17");
    lone.max_dest_rd = 16;
    expect_modify(lone, AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                  AttrMaxDestRdAtomic, QpsRtr, StatusBadMask, "Init to RTR without MIN_RNR_TIMER");
    env.drivers[0].query_qp(lone, image, status);
    if (status != StatusOk) fail($sformatf("QUERY_QP returned %0d", status));
    if (image_bytes(image, 3, 1) != QpsInit) begin
      fail($sformatf("QUERY_QP state %0d after refused commands, expected Init",
                     image_bytes(image, 3, 1)));
    end

    // A QP brought to RTS reads back its attributes
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b1, pick_psn(),
              int'(env.rng.range(0, 7)), int'(env.rng.range(0, 7)), int'(env.rng.range(8, 20)),
              int'(env.rng.range(1, 16)), int'(env.rng.range(1, 16)), int'(env.rng.range(0, 31)));
    env.drivers[0].query_qp(qa, image, status);
    if (status != StatusOk) fail($sformatf("QUERY_QP returned %0d", status));
    if (image_bytes(image, 0, 3) != qa.qpn || image_bytes(image, 3, 1) != QpsRts ||
        image_bytes(image, 4, 3) != qa.dest_qpn || image_bytes(image, 7, 1) != qa.pmtu ||
        image_bytes(image, 8, 3) != int'(qa.sq_psn) ||
        image_bytes(image, 11, 1) != (qa.rnr_retry << 4 | qa.retry) ||
        image_bytes(image, 12, 3) != int'(qa.rq_psn) ||
        image_bytes(image, 15, 1) != qa.min_rnr_timer || image_bytes(image, 16, 4) != qa.pd ||
        image_bytes(image, 20, 2) != qa.scq || image_bytes(image, 22, 2) != qa.rcq ||
        image_bytes(image, 42, 1) != qa.access || image_bytes(image, 43, 1) != int'(qa.sig_all) ||
        image_bytes(image, 44, 1) != qa.max_rd || image_bytes(image, 45, 1) != qa.max_dest_rd) begin
      for (int i = 0; i < 48; i++) $display("[test] image byte %0d: %02x", i, image[i]);
      fail("QUERY_QP attribute line differs from what MODIFY_QP set");
    end
    if (image_bytes(image, 64 + 33, 1) != qa.timeout)
      fail($sformatf("QUERY_QP timeout %0d, set %0d", image_bytes(image, 97, 1), qa.timeout));

    // Attributes that RTS to RTS does not accept
    expect_modify(qa, AttrPathMtu, QpsRts, StatusBadMask, "PATH_MTU in RTS");
    expect_modify(qa, AttrSqPsn, QpsRts, StatusBadMask, "SQ_PSN in RTS");
    expect_modify(qa, AttrState | AttrSqPsn | AttrMaxQpRdAtomic | AttrRetryCnt | AttrRnrRetry |
                  AttrTimeout, QpsRts, StatusBadMask, "RTR-to-RTS attributes in RTS");
    expect_modify(qa, AttrState, QpsInit, StatusBadState, "RTS to Init");
    lone.qpn = 1;
    expect_modify(lone, AttrState, QpsErr, StatusBadParam, "QPN 1");
    lone.qpn = 16'hfff0;
    expect_modify(lone, AttrState, QpsErr, StatusBadResource, "QP that does not exist");

    // CREATE_QP refusals: a missing CQ, a ring clear that fails
    expect_create(int'(next_qpn), 9, 4, StatusBadResource, "missing send CQ");
    expect_create(int'(next_qpn), 3, 9, StatusBadResource, "missing receive CQ");
    fault = host_fault(0, context_address(0, int'(next_qpn)) + 256, 256, 1'b0, 1'b1);
    expect_create(int'(next_qpn), 3, 4, StatusHostError, "ring clear error");
    expect_fault_hit(0, fault, "ring clear");
    clear_faults(0);
    lone.qpn = int'(next_qpn);
    expect_modify(lone, AttrState, QpsErr, StatusBadResource, "QP whose create failed");
    next_qpn++;

    // An alternate path write that fails leaves the QP as it was. The fault
    // is removed before any writeback of the image can meet it.
    env.drivers[0].query_qp(qa, original, status);
    qa.alt_valid = 1'b1;
    qa.alt_ipv6 = qa.ipv6;
    qa.alt_sl = qa.sl;
    qa.alt_flow_label = int'(env.rng.range(1, 20'hfffff));
    qa.alt_traffic_class = 0;
    qa.alt_hop_limit = int'(env.rng.range(2, 63));
    qa.alt_static_rate = 0;
    fault = host_fault(0, context_address(0, qa.qpn) + 128, 64, 1'b0, 1'b1);
    expect_modify(qa, AttrAltPath, QpsRts, StatusHostError, "alternate path write error");
    expect_fault_hit(0, fault, "alternate path write");
    clear_faults(0);
    qa.alt_valid = 1'b0;
    env.drivers[0].query_qp(qa, image, status);
    if (status != StatusOk) fail($sformatf("QUERY_QP returned %0d", status));
    for (int i = 0; i < 192; i++) begin
      if (image[i] != original[i]) begin
        fail($sformatf("image byte %0d is %02x after a failed alternate path write, was %02x", i,
                       image[i], original[i]));
      end
    end

    // Traffic still runs under the attributes first set
    message(qa, qb, WqeWrite, 3000, 2, 1'b1);
    message(qb, qa, WqeSend, 500, 1, 1'b1);
    env.finish("modify checks");

    // A move to Error raises one QP error event and a flush done event
    env.drivers[0].to_error(qa);
    engines[0].wait_cycles(2000);
    env.drivers[0].drain_events();
    if (!event_seen(0, EventFlushDone, qa.qpn)) fail("no flush done event after the move to Error");
    env.finish("QP in Error");
  endtask

  task automatic expect_create(int qpn, int scq, int rcq, int expected, string what);
    nr_tb_qp qp;
    logic [31:0] words[$];
    logic [31:0] cq_word;
    logic [31:0] size_word;
    int status;
    qp = env.new_qp(0, qpn, 2);
    cq_word = {16'(rcq), 16'(scq)};
    size_word = {
      15'h0,
      qp.sig_all,
      4'(qp.rq_log_stride),
      4'(qp.rq_log_depth),
      4'(qp.sq_log_stride),
      4'(qp.sq_log_depth)
    };
    words = {32'(qpn), 32'(qp.pd), cq_word, size_word, 32'h0, 32'h0, 32'h0, 32'h0};
    env.drivers[0].cmd(CmdCreateQp, words, status);
    if (status != expected) begin
      fail($sformatf("%s: CREATE_QP returned status %0d, expected %0d", what, status, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // CQs
  // ---------------------------------------------------------------------------

  // Twenty signaled WRs into a 16-entry CQ that is not polled: 16 CQEs are
  // written, the CQ enters error with a CQ error event, the rest are dropped.
  task automatic test_cq_overrun();
    nr_tb_qp qa;
    nr_tb_qp qb;
    start_wires();
    env.create_cqs(3, 4);
    env.drivers[0].create_cq(9, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(1, 16)), env.rng.chance(500),
              pick_psn(), 7, 7, 14, 8, 16, 1, 9);
    nr_ref_cq_room(0, 9, 16);
    env.drivers[0].check_events = 1'b0;
    for (int i = 0; i < 20; i++) message(qa, qb, WqeWrite, env.rng.range(1, 900), 1, 1'b1, 0, 1'b1,
                                          1'b0);
    env.drivers[0].ring_sq(qa);
    engines[0].wait_cycles(40000);
    env.drivers[0].drain_events();
    env.finish("CQ overrun");
    if (env.drivers[0].cqs[9].seen != 16) begin
      fail($sformatf("CQ of 16 entries returned %0d CQEs", env.drivers[0].cqs[9].seen));
    end
    if (!event_seen(0, EventCqError, 9)) fail("no CQ error event for the overrun");
  endtask

  function automatic int msix_of(int engine, int unsigned vector);
    int unsigned seen_vector;
    longint unsigned cycle;
    int total;
    total = 0;
    while (engines[engine].msix_pop(seen_vector, cycle)) if (seen_vector == vector) total++;
    return total;
  endfunction

  // An armed CQ requests its own vector once for the next CQE and is then
  // disarmed, however many CQEs follow.
  task automatic test_cq_arm_msix();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_cq cq;
    int found;
    int vector;
    int count;
    start_wires();
    env.create_cqs(3, 4);
    vector = int'(env.rng.range(100, 900));
    env.drivers[0].create_cq(9, 6, vector);
    cq = env.drivers[0].cqs[9];
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(1, 16)), env.rng.chance(500),
              pick_psn(), 7, 7, 14, 8, 16, 1, 9);
    void'(msix_of(0, vector));
    for (int round = 1; round <= 3; round++) begin
      env.drivers[0].poll_cq(cq, found, 1'b1);
      for (int i = 0; i < round + 1; i++) message(qa, qb, WqeWrite, env.rng.range(1, 3000), 1, 1'b1);
      env.finish("CQ arming");
      count = msix_of(0, vector);
      if (count != 1) begin
        fail($sformatf("round %0d: armed CQ raised %0d MSI-X requests on vector %0d for %0d CQEs",
                       round, count, vector, round + 1));
      end
    end
    message(qa, qb, WqeWrite, 100, 1, 1'b1);
    env.finish("CQ not armed");
    if (msix_of(0, vector) != 0) fail("disarmed CQ raised an MSI-X request");
  endtask

  // ---------------------------------------------------------------------------
  // signaling_mixed
  // ---------------------------------------------------------------------------

  // QPs that signal every WR beside QPs that signal chosen WRs, over every
  // opcode. Unsignaled successful WRs must leave no CQE.
  task automatic test_signaling_mixed();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int ops[$];
    ops = {WqeSend, WqeSendImm, WqeWrite, WqeWriteImm, WqeRead, WqeFetchAdd, WqeCmpSwap};
    start_wires();
    env.create_cqs(3, 4);
    for (int i = 0; i < 4; i++) begin
      make_pair(a, b, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, i % 2 == 1, pick_psn());
      qa.push_back(a);
      qb.push_back(b);
    end
    for (int m = 0; m < 12; m++) begin
      foreach (qa[i]) begin
        message(qa[i], qb[i], ops[env.rng.below(ops.size())], pick_size(qa[i].mtu_bytes()),
                int'(env.rng.range(1, 4)), env.rng.chance(300));
      end
    end
    foreach (qa[i]) message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1);
    env.finish("signaling");
  endtask

  // ---------------------------------------------------------------------------
  // key_checks
  // ---------------------------------------------------------------------------

  // A buffer under one key with 2 MB or 1 GB pages: the region starts at a
  // random offset into a large page, and only the bytes used are tracked.
  task automatic big_page_buffer(input int engine, input int unsigned length, input int access,
                                 input int page_code, output nr_tb_buffer result);
    nr_tb_driver driver;
    longint unsigned page;
    longint unsigned va;
    longint unsigned first;
    longint unsigned table_base;
    int count;
    logic [31:0] words[$];
    driver = env.drivers[engine];
    page = page_code == 1 ? 64'd2 << 20 : 64'd1 << 30;
    va = 64'h0000_4000_0000_0000 + 64'(engine) * (64'd4 << 30) + page * 64'(driver.next_key) +
         (page - 64'd8192) + 64'(env.rng.below(4096));
    first = va & ~(page - 1);
    count = int'(((va + 64'(length) + page - 1) & ~(page - 1)) - first) / page;
    result = new;
    result.engine = engine;
    result.va = va;
    result.length = length;
    result.access = access;
    result.pd = 7;
    result.key = (driver.next_key << 8) | 32'(env.rng.range(1, 255));
    driver.next_key++;
    for (int i = 0; i < count; i++) result.pages.push_back(driver.alloc(page, page));
    for (longint unsigned at = va & ~64'hfff; at < va + 64'(length); at += PageBytes) begin
      driver.fill_page(result.pages[(at-first)/page] + ((at - first) % page));
    end
    table_base = driver.alloc(64'(8 * count), 64);
    result.table_base = table_base;
    for (int i = 0; i < count; i++) engines[engine].mem_write64(table_base + 64'(8 * i),
                                                                 result.pages[i]);
    words = {
      32'(result.key),
      32'(result.pd),
      32'(access | page_code << 8),
      va[31:0],
      va[63:32],
      32'(length),
      32'h0,
      table_base[31:0],
      table_base[63:32]
    };
    driver.cmd_ok(CmdRegMr, words, $sformatf("REG_MR %h", result.key));
    for (longint unsigned at = va; at < va + 64'(length); at = (at | (page - 1)) + 1) begin
      host_check(engine).add_region(result.pages[(at-first)/page] + ((at - first) % page),
                                    ((at | (page - 1)) + 1 < va + 64'(length) ?
                                     (at | (page - 1)) + 1 : va + 64'(length)) - at,
                                    REGION_MR, result.pd, int'(result.key));
    end
    host_check(engine).add_region(table_base, 64'(8 * count), REGION_PAGE_TABLE, result.pd,
                                  int'(result.key));
    nr_ref_reg_mr(engine, int'(result.key), 7, access, page_code, longint'(va), longint'(length));
    for (int i = 0; i < count; i++) nr_ref_mr_page(engine, int'(result.key), i, longint'(result.pages[i]));
    nr_ref_mr_table(engine, int'(result.key), longint'(table_base), longint'(8 * count));
  endtask

  // Every key check that fails has its outcome, and 2 MB and 1 GB pages
  // translate across their boundaries.
  task automatic test_key_checks();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer local_buffer;
    nr_tb_buffer remote_buffer;
    nr_tb_wr wr;
    start_wires();
    env.create_cqs(3, 4);

    // Large pages on both sides, crossing a page boundary
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b1, pick_psn());
    for (int code = 1; code <= 2; code++) begin
      big_page_buffer(0, 12000, AccLocalWrite, code, local_buffer);
      big_page_buffer(1, 12000, AccRemoteWrite | AccRemoteRead, code, remote_buffer);
      message(qa, qb, WqeWrite, 12000, 3, 1'b1, 0, 1'b1, 1'b1, local_buffer, remote_buffer);
      big_page_buffer(0, 12000, AccLocalWrite, 3 - code, local_buffer);
      message(qa, qb, WqeRead, 12000, 2, 1'b1, 0, 1'b1, 1'b1, local_buffer, remote_buffer);
    end
    env.finish("large pages");

    // Write past the end of the region
    make_pair(qa, qb, 3, 1'b0, 2, 1'b1, pick_psn());
    buffer(1, 1000, AccRemoteWrite, remote_buffer, qb.pd);
    buffer(0, 1001, AccLocalWrite, local_buffer, qa.pd);
    message(qa, qb, WqeWrite, 1001, 1, 1'b1, 0, 1'b1, 1'b1, local_buffer, remote_buffer);
    message(qa, qb, WqeWrite, 10, 1, 1'b1);

    // Write into a region registered for remote read only
    make_pair(qa, qb, 3, 1'b0, 2, 1'b1, pick_psn());
    buffer(1, 800, AccRemoteRead, remote_buffer, qb.pd);
    message(qa, qb, WqeWrite, 800, 1, 1'b1, 0, 1'b1, 1'b1, null, remote_buffer);
    message(qa, qb, WqeWrite, 10, 1, 1'b1);

    // Remote region of another PD
    make_pair(qa, qb, 3, 1'b0, 2, 1'b1, pick_psn());
    buffer(1, 800, AccRemoteWrite, remote_buffer, 8);
    message(qa, qb, WqeWrite, 800, 1, 1'b1, 0, 1'b1, 1'b1, null, remote_buffer);
    message(qa, qb, WqeWrite, 10, 1, 1'b1);

    // Local SGE of another PD
    make_pair(qa, qb, 3, 1'b0, 2, 1'b1, pick_psn());
    buffer(0, 800, AccLocalWrite, local_buffer, 8);
    message(qa, qb, WqeWrite, 800, 1, 1'b1, 0, 1'b1, 1'b1, local_buffer);
    message(qa, qb, WqeWrite, 10, 1, 1'b1);

    // Read into a local region without local write
    make_pair(qa, qb, 3, 1'b0, 2, 1'b1, pick_psn());
    buffer(0, 800, 0, local_buffer, qa.pd);
    message(qa, qb, WqeRead, 800, 1, 1'b1, 0, 1'b1, 1'b1, local_buffer);
    // The Write behind may reach the responder before the Read fails at its
    // placement, and either outcome is legal, so it carries no payload.
    message(qa, qb, WqeWrite, 0, 1, 1'b1);
    env.finish("key checks");
  endtask

  // ---------------------------------------------------------------------------
  // Receive queues
  // ---------------------------------------------------------------------------

  // Sends and Writes with immediate consume receive WQEs of 1 to 16 SGEs
  task automatic test_recv_sges();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int ops[$];
    ops = {WqeSend, WqeSendImm, WqeWriteImm};
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 16, 1'b1, pick_psn());
    for (int i = 0; i < 24; i++) begin
      message(qa, qb, ops[env.rng.below(3)], pick_size(qa.mtu_bytes()), 16, 1'b1);
      if (env.rng.chance(300)) message(qb, qa, ops[env.rng.below(3)], pick_size(qa.mtu_bytes()),
                                       16, 1'b1);
    end
    env.finish("receive SGEs");
  endtask

  // A Send longer than its receive buffer: invalid-request NAK, the receive
  // completes with LOC_LEN_ERR, both QPs to Error.
  task automatic test_recv_too_small();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned length;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b1, pick_psn());
    message(qa, qb, WqeSend, 700, 2, 1'b1);
    length = env.rng.range(2 * qa.mtu_bytes(), 6000);
    post_receive(qb, length - env.rng.range(1, length / 2));
    message(qa, qb, WqeSend, length, 3, 1'b1, 0, 1'b0);
    message(qa, qb, WqeWrite, 100, 1, 1'b1);
    env.finish("receive too small");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakInvalidRequest) == 0)
      fail("no invalid-request NAK on the wire");
  endtask

  // ---------------------------------------------------------------------------
  // destroy_reuse
  // ---------------------------------------------------------------------------

  // DESTROY_QP with Writes in flight returns BUSY. After a move to Reset the
  // QP is destroyed, created again under the same QPN, and carries traffic.
  task automatic test_destroy_reuse();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp again;
    nr_tb_qp peer;
    int status;
    int qpn;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(2, 16)), env.rng.chance(500),
              pick_psn());
    for (int i = 0; i < 16; i++) message(qa, qb, WqeWrite, 8000, 2, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    cmd_status(0, CmdDestroyQp, {32'(qa.qpn)}, status);
    if (status != StatusBusy) fail($sformatf("DESTROY_QP with traffic returned %0d", status));
    env.finish("before destroy");
    env.drivers[0].modify_ok(qa, AttrState, QpsReset, "Reset");
    env.drivers[0].destroy_qp(qa, status);
    if (status != StatusOk) fail($sformatf("DESTROY_QP after Reset returned %0d", status));
    env.drivers[1].modify_ok(qb, AttrState, QpsReset, "Reset");
    env.drivers[1].destroy_qp(qb, status);
    if (status != StatusOk) fail($sformatf("DESTROY_QP of the peer returned %0d", status));

    qpn = qa.qpn;
    again = env.new_qp(0, qpn, 2);
    peer = env.new_qp(1, qb.qpn, 2);
    again.sq_psn = pick_psn();
    peer.sq_psn = pick_psn();
    again.pmtu = 2;
    env.connect(again, peer);
    message(again, peer, WqeSend, 3000, 2, 1'b1);
    message(peer, again, WqeWrite, 3000, 2, 1'b1);
    env.finish("QPN reused");
  endtask

  task automatic cmd_status(int engine, int op, logic [31:0] words[$], output int status);
    env.drivers[engine].cmd(op, words, status);
  endtask

  // ---------------------------------------------------------------------------
  // evict_timer_read
  // ---------------------------------------------------------------------------

  // While a long Read is outstanding (ACK timer armed, responses arriving),
  // both engines fill the QPs' cache sets with other QPs. The Read must
  // complete, and the QPs must work after the churn.
  task automatic test_evict_timer_read();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int max_rd;
    start_wires();
    env.create_cqs(3, 4);
    max_rd = int'(env.rng.range(1, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(4, 16)), env.rng.chance(500),
              pick_psn(), 7, 7, 14, max_rd, int'(env.rng.range(max_rd, 16)));
    message(qa, qb, WqeRead, 96 * 1024 + env.rng.below(4096), 4, 1'b1);
    message(qb, qa, WqeRead, 40 * 1024, 2, 1'b1);
    while (wires.count(B_TO_A, qa.qpn, OpReadFirst) == 0) begin
      if (engines[0].cycle() > 400000) fail("no read response before the churn");
      engines[0].wait_cycles(16);
    end
    fork
      fill_set(0, qa.qpn);
      fill_set(1, qb.qpn);
    join
    env.finish("eviction during a Read");
    message(qa, qb, WqeRead, 5000, 2, 1'b1);
    message(qb, qa, WqeSend, 2000, 2, 1'b1);
    env.finish("after the churn");
  endtask

  // ---------------------------------------------------------------------------
  // dr18_pinned_set
  // ---------------------------------------------------------------------------

  // Eight QPs of one cache set on engine A have Sends looping on RNR NAKs,
  // so requester work would pin every way. Requester work may hold seven, so
  // a ninth QP of the set still serves B's Writes through the eighth way.
  // Once the receives are posted every Send completes.
  task automatic test_dr18_pinned_set();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer source;
    int set;
    int found;
    longint unsigned start;
    start_wires();
    env.create_cqs(3, 4, 12);
    set = int'(env.rng.range(16, 200));
    buffer(0, 64, AccLocalWrite, source, 7);
    for (int k = 0; k < 8; k++) begin
      make_pair(a, b, 1, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16, 31, 3, (k + 64) << 8 | set,
                16'h3000 + (k << 8) + set);
      qa.push_back(a);
      qb.push_back(b);
      message(a, b, WqeSend, 64, 1, 1'b1, 0, 1'b0, 1'b1, source);
    end
    while (wires.rnr_naks < 14) begin
      if (engines[0].cycle() > 2_000_000) fail("the Sends did not loop on RNR NAKs");
      engines[0].wait_cycles(200);
    end

    // Inbound Writes to a ninth QP of the same set
    make_pair(a, b, 3, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16, 1, 3, 72 << 8 | set,
              16'h3800 + set);
    for (int i = 0; i < 4; i++) message(b, a, WqeWrite, 3000, 1, 1'b1);
    nr_ref_run();
    start = engines[0].cycle();
    found = 0;
    while (env.drivers[1].cqs[3].seen < 4) begin
      if (engines[0].cycle() - start > 100000) begin
        fail($sformatf("%0d of 4 Writes to a QP of a set pinned by requester work completed",
                       env.drivers[1].cqs[3].seen));
      end
      env.drivers[1].poll_cq(env.drivers[1].cqs[3], found);
      engines[0].wait_cycles(64);
    end
    foreach (qb[i]) post_receive(qb[i], 64);
    env.finish("pinned set");
  endtask

  // ---------------------------------------------------------------------------
  // dereg_in_flight
  // ---------------------------------------------------------------------------

  // B deregisters the key of A's Write target while the Writes are in
  // flight. Every Write before the deregistration completes, the first one
  // after it ends in REM_ACCESS_ERR, the rest flush, and no byte lands in
  // the region after DEREG_MR has completed.
  task automatic test_dereg_in_flight();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_bytes_t image;
    nr_tb_bytes_t later;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(2, 5)), env.rng.chance(500), 1, 1'b1, pick_psn());
    buffer(1, 32768, AccRemoteWrite, target, qb.pd, 1'b1);
    for (int i = 0; i < 24; i++) begin
      buffer(0, 32768, AccLocalWrite, source, qa.pd, 1'b1);
      message(qa, qb, WqeWrite, 32768, 1, 1'b1, 0, 1'b1, 1'b0, source, target);
    end
    nr_ref_qp_abort_status(0, qa.qpn, WcRemAccessErr);
    env.drivers[0].ring_sq(qa);
    while (wires.count(A_TO_B, qb.qpn) < 40) begin
      if (engines[0].cycle() > 400000) fail("the Writes did not start");
      engines[0].wait_cycles(16);
    end
    env.drivers[1].dereg_buffer(target);
    foreach (target.pages[i]) image = {image, engines[1].mem_read(target.pages[i], 4096)};
    env.finish("DEREG_MR in flight");
    foreach (target.pages[i]) later = {later, engines[1].mem_read(target.pages[i], 4096)};
    if (later != image) fail("bytes were written into the region after DEREG_MR completed");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteAccess) == 0)
      fail("no remote-access NAK, so DEREG_MR came after the last Write");
  endtask
