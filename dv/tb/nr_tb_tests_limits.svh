// =============================================================================
// nr_tb_tests_limits.svh
// Command refusals and queue limits, pacing, atomic host errors
// =============================================================================

  localparam logic [19:0] RegId = 20'h00000;
  localparam logic [19:0] RegCaps = 20'h00004;
  localparam logic [19:0] RegCtrl = 20'h00008;
  localparam logic [19:0] RegStatus = 20'h0000c;

  localparam int CmdNop = 0;
  localparam int StatusBadOpcode = 1;
  localparam int CounterEventDrops = 52;
  localparam int EventVector = 1000;
  localparam int unsigned QueueFillLimit = 64;

  // ---------------------------------------------------------------------------
  // command_limits
  // ---------------------------------------------------------------------------

  task automatic expect_status(int op, logic [31:0] words[$], int expected, string what);
    int status;
    env.drivers[0].cmd(op, words, status);
    if (status != expected) begin
      fail($sformatf("%s: command %0d returned status %0d, expected %0d", what, op, status,
                     expected));
    end
  endtask

  function automatic logic [31:0] queue_word(int sq_log_depth, int sq_log_stride, int rq_log_depth,
                                             int rq_log_stride);
    return {16'h0, 4'(rq_log_stride), 4'(rq_log_depth), 4'(sq_log_stride), 4'(sq_log_depth)};
  endfunction

  // CREATE_QP words with the given QPN, CQs and log2 strides
  function automatic void create_words(output logic [31:0] words[$], input int unsigned qpn,
                                       input int unsigned scq, input int unsigned rcq,
                                       input int sq_stride, input int rq_stride);
    logic [31:0] cq_word;
    cq_word = {16'(rcq), 16'(scq)};
    words = {32'(qpn), 32'd7, cq_word, queue_word(4, sq_stride, 4, rq_stride), 32'h0010_0000,
             32'h0, 32'h0020_0000, 32'h0};
  endfunction

  // A cheap command with a fixed outcome for the queue phase: NOP, an
  // unknown opcode, QUERY_QP of a QP that does not exist, or DESTROY_CQ of a
  // CQ that does not exist
  function automatic void cheap_command(output int op, output logic [31:0] words[$],
                                        output int expected);
    case (env.rng.below(4))
      0: begin
        op = CmdNop;
        words = {};
        expected = StatusOk;
      end
      1: begin
        op = int'(env.rng.range(9, 255));
        words = {};
        expected = StatusBadOpcode;
      end
      2: begin
        op = CmdQueryQp;
        words = {32'(env.rng.range(16'hf000, 16'hffff))};
        expected = StatusBadResource;
      end
      default: begin
        op = CmdDestroyCq;
        words = {32'(env.rng.range(512, 1023))};
        expected = StatusBadResource;
      end
    endcase
  endfunction

  // Register reads, every refusal of the command table that no other test
  // makes, then the command queue and the event FIFO filled past their
  // room: the submit beyond CMD_FREE is ignored and sets STATUS[0], every
  // accepted command returns its result in order, and the events beyond
  // the 16 the FIFO holds are counted in COUNTERS[52].
  task automatic test_command_limits();
    nr_tb_driver drv;
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp lone;
    nr_tb_buffer region;
    nr_tb_cq cq;
    logic [31:0] words[$];
    logic [31:0] none[$];
    logic [31:0] value;
    logic [31:0] written;
    logic [31:0] results[$];
    int expected_status[$];
    int expected_op[$];
    int unsigned expected_token[$];
    int op;
    int status;
    int expected;
    int sges;
    int accepted;
    int extra;
    int unsigned free;
    int unsigned drops_before;
    int unsigned polls;
    int unsigned cqn;
    start_env();
    env.create_cqs(3, 4);
    drv = env.drivers[0];

    // Registers
    drv.read_reg(RegId, value);
    if (value != 32'h4e52_0001) fail($sformatf("ID reads %h", value));
    drv.read_reg(RegCaps, value);
    if (value != {16'd128, 16'd16}) fail($sformatf("CAPS reads %h, expected 00800010", value));
    written = 32'(env.rng.next());
    drv.write_reg(RegCtrl, written);
    drv.read_reg(RegCtrl, value);
    if (value != written) fail($sformatf("CTRL reads %h after a write of %h", value, written));
    drv.read_reg(RegStatus, value);
    if (value != 0) fail($sformatf("STATUS reads %h before any overflow", value));

    // Opcodes
    none = {};
    expect_status(CmdNop, none, StatusOk, "NOP");
    expect_status(int'(env.rng.range(9, 15)), none, StatusBadOpcode, "opcode 9 to 15");
    expect_status(int'(env.rng.range(16, 255)), none, StatusBadOpcode, "opcode 16 to 255");

    // CREATE_QP ranges, then a QPN that exists
    drawn_pair(qa, qb, sges);
    create_words(words, 0, 3, 4, 1, 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP of QPN 0");
    create_words(words, 1, 3, 4, 1, 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP of QPN 1");
    create_words(words, 32'h1_0000 + env.rng.below(32'hfe_ffff), 3, 4, 1, 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP of a QPN above 65,535");
    create_words(words, next_qpn, 3, 4, int'(env.rng.range(4, 15)), 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP with an SQ log2 stride above 3");
    create_words(words, next_qpn, 3, 4, 1, int'(env.rng.range(4, 15)));
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP with an RQ log2 stride above 3");
    create_words(words, next_qpn, env.rng.range(1024, 32'hffff), 4, 1, 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP with send CQ 1,024 or more");
    create_words(words, next_qpn, 3, env.rng.range(1024, 32'hffff), 1, 1);
    expect_status(CmdCreateQp, words, StatusBadParam, "CREATE_QP with receive CQ 1,024 or more");
    create_words(words, qa.qpn, 3, 4, 1, 1);
    expect_status(CmdCreateQp, words, StatusBadResource, "CREATE_QP of a QPN that exists");

    // QUERY_QP and DESTROY_QP of QPs out of range or absent, and a
    // DESTROY_QP of a QP in Reset with no work
    expect_status(CmdQueryQp, {32'h1_0000 + env.rng.below(32'hfe_ffff)}, StatusBadParam,
                  "QUERY_QP of a QPN above 65,535");
    expect_status(CmdQueryQp, {32'(env.rng.range(16'he000, 16'hefff))}, StatusBadResource,
                  "QUERY_QP of a QP that does not exist");
    expect_status(CmdDestroyQp, {32'(env.rng.below(2))}, StatusBadParam, "DESTROY_QP of QPN 0 or 1");
    expect_status(CmdDestroyQp, {32'(env.rng.range(16'he000, 16'hefff))}, StatusBadResource,
                  "DESTROY_QP of a QP that does not exist");
    lone = env.new_qp(0, int'(next_qpn), int'(env.rng.range(1, 16)));
    next_qpn++;
    drv.create_qp(lone);
    if (env.rng.chance(500)) drv.to_init(lone);
    drv.destroy_qp(lone, status);
    if (status != StatusOk) fail($sformatf("DESTROY_QP of an idle QP returned %0d", status));
    expect_status(CmdQueryQp, {32'(lone.qpn)}, StatusBadResource, "QUERY_QP of a destroyed QP");
    expect_status(CmdDestroyQp, {32'(lone.qpn)}, StatusBadResource, "second DESTROY_QP");

    // CREATE_CQ ranges, a CQ that exists, DESTROY_CQ of one that does not
    words = {32'(env.rng.range(1024, 32'hffff)), 32'd4, 32'd5, 32'h0030_0000, 32'h0};
    expect_status(CmdCreateCq, words, StatusBadParam, "CREATE_CQ of CQN 1,024 or more");
    words = {32'd600, 32'(env.rng.range(16, 31)), 32'd5, 32'h0000_0000, 32'h1};
    expect_status(CmdCreateCq, words, StatusBadParam, "CREATE_CQ with a log2 size above 15");
    words = {32'd600, 32'd4, 32'(env.rng.range(2048, 16'hffff)), 32'h0030_0000, 32'h0};
    expect_status(CmdCreateCq, words, StatusBadParam, "CREATE_CQ with a vector above 2,047");
    words = {32'd3, 32'd4, 32'd5, 32'h0030_0000, 32'h0};
    expect_status(CmdCreateCq, words, StatusBadResource, "CREATE_CQ of a CQ that exists");
    expect_status(CmdDestroyCq, {32'(env.rng.range(512, 1023))}, StatusBadResource,
                  "DESTROY_CQ of a CQ that does not exist");
    cqn = env.rng.range(16, 511);
    drv.create_cq(int'(cqn), int'(env.rng.range(0, 6)));
    cq = drv.cqs[int'(cqn)];
    drv.destroy_cq(cq);
    expect_status(CmdDestroyCq, {32'(cqn)}, StatusBadResource, "second DESTROY_CQ");

    // Keys
    words = {32'h00ff_0000 | 32'(env.rng.range(1, 255)), 32'd7, 32'h0000_0301, 32'h5000_0000,
             32'h0, 32'd4096, 32'h0, 32'h0040_0000, 32'h0};
    expect_status(CmdRegMr, words, StatusBadParam, "REG_MR with page size code 3");
    expect_status(CmdDeregMr, {32'(env.rng.range(3840, 4095)) << 8 | 32'(env.rng.range(1, 255))},
                  StatusBadResource, "DEREG_MR of an entry never registered");
    buffer(0, env.rng.range(1, 9000), AccLocalWrite, region, 7);
    expect_status(CmdDeregMr, {region.key ^ 32'(env.rng.range(1, 255))}, StatusBadResource,
                  "DEREG_MR under another key variant");
    drv.dereg_buffer(region);
    expect_status(CmdDeregMr, {region.key}, StatusBadResource, "second DEREG_MR");

    // Command queue past its room. Results are not read, so the result
    // queue fills and then the command queue.
    drv.drain_events();
    drv.read_counter(CounterEventDrops, value);
    drops_before = value;
    drv.read_reg(RegEventCount, value);
    if (value != 0) fail($sformatf("EVENT_COUNT reads %0d after the FIFO was drained", value));
    engines[0].wait_cycles(500);
    void'(msix_of(0, EventVector));
    accepted = 0;
    for (int unsigned i = 0; i < QueueFillLimit; i++) begin
      drv.read_reg(RegCmdFree, value);
      free = value;
      if (free == 0) begin
        engines[0].wait_cycles(2000);
        drv.read_reg(RegCmdFree, value);
        free = value;
        if (free == 0) break;
      end
      cheap_command(op, words, expected);
      drv.submit(op, words);
      expected_op.push_back(op);
      expected_token.push_back(drv.token);
      expected_status.push_back(expected);
      accepted++;
    end
    if (free != 0) fail($sformatf("CMD_FREE still %0d after %0d unread commands", free, accepted));
    $display("[test] %0d commands accepted before CMD_FREE read 0", accepted);

    drv.read_reg(RegStatus, value);
    if (value[0]) fail("STATUS[0] set before a submit to a full queue");
    cheap_command(op, words, expected);
    drv.submit(op, words);
    drv.read_reg(RegStatus, value);
    if (!value[0]) fail("STATUS[0] clear after a submit to a full queue");
    drv.write_reg(RegStatus, 32'h1);
    drv.read_reg(RegStatus, value);
    if (value[0]) fail("STATUS[0] still set after a write of 1");

    // Results in submission order, none for the ignored submit
    for (int i = 0; i < accepted; i++) begin
      polls = 0;
      do begin
        drv.read_reg(RegCmdResult, value);
        polls++;
        if (polls == CmdPollLimit) fail($sformatf("no result for queued command %0d", i));
      end while (!value[31]);
      results.push_back(value);
      if (int'(value[7:0]) != expected_op[i] || int'(value[15:8]) != int'(expected_token[i] % 256) ||
          int'(value[23:16]) != expected_status[i]) begin
        fail($sformatf("result %0d reads %h, expected opcode %0d token %0d status %0d", i, value,
                       expected_op[i], expected_token[i], expected_status[i]));
      end
    end
    engines[0].wait_cycles(500);
    drv.read_reg(RegCmdResult, value);
    if (value[31]) fail($sformatf("result %h for the submit to a full queue", value));

    // More commands, each result read and no event, until the FIFO has
    // dropped some
    extra = int'(env.rng.range(1, 8)) + (accepted < 16 ? 16 - accepted : 0);
    for (int i = 0; i < extra; i++) begin
      cheap_command(op, words, expected);
      drv.submit(op, words);
      drv.wait_result(op, drv.token, status);
      if (status != expected) begin
        fail($sformatf("command %0d returned status %0d, expected %0d", op, status, expected));
      end
      results.push_back({8'h80, 8'(status), 8'(drv.token), 8'(op)});
    end
    engines[0].wait_cycles(500);
    drv.read_reg(RegEventCount, value);
    if (value != 16) fail($sformatf("EVENT_COUNT reads %0d after %0d commands", value, results.size()));
    drv.read_counter(CounterEventDrops, value);
    if (value - drops_before != 32'(results.size() - 16)) begin
      fail($sformatf("COUNTERS[52] rose by %0d after %0d events into a 16-entry FIFO",
                     value - drops_before, results.size()));
    end
    if (msix_of(0, EventVector) != 1) begin
      fail("the event FIFO did not request its vector exactly once after it left empty");
    end

    // The 16 events kept are the first 16 command-done events
    for (int i = 0; i < 16; i++) begin
      drv.read_reg(RegEvent, value);
      if (!value[31] || int'(value[27:24]) != EventCmdDone || value[23:0] != results[i][23:0]) begin
        fail($sformatf("event %0d reads %h, expected command done with %h", i, value,
                       results[i][23:0]));
      end
    end
    drv.read_reg(RegEvent, value);
    if (value[31]) fail($sformatf("event %h beyond the 16 the FIFO holds", value));
    drv.read_reg(RegEventCount, value);
    if (value != 0) fail($sformatf("EVENT_COUNT reads %0d after the FIFO was read out", value));

    // The engine still carries traffic
    for (int i = 0; i < 6; i++) begin
      message(qa, qb, i % 3 == 2 ? WqeRead : i % 2 ? WqeSend : WqeWrite,
              pick_size(qa.mtu_bytes()), int'(env.rng.range(1, sges)), env.rng.chance(500));
    end
    message(qa, qb, WqeWrite, 64, 1, 1'b1);
    env.finish("command limits");
  endtask

  // ---------------------------------------------------------------------------
  // paced_sl_mix
  // ---------------------------------------------------------------------------

  localparam int unsigned PaceClampCode = 63;
  localparam int unsigned PaceEntryLimit = 65535;
  localparam int PacedPairs = 3;

  // A pair with the run-time values drawn, and the SL and static rate of
  // the requester given
  task automatic paced_pair(output nr_tb_qp qa, output nr_tb_qp qb, output int sges,
                            input int sl, input int rate, input int max_rd);
    sges = int'(env.rng.range(1, 16));
    qa = env.new_qp(0, int'(next_qpn), sges);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), sges);
    next_qpn++;
    qa.pmtu = int'(env.rng.range(1, 5));
    qa.ipv6 = env.rng.chance(500);
    qa.sig_all = env.rng.chance(500);
    qb.sig_all = env.rng.chance(500);
    qa.sl = sl;
    qb.sl = int'(env.rng.below(16));
    qa.static_rate = rate;
    qa.max_rd = max_rd;
    qb.max_rd = int'(env.rng.range(1, 16));
    qa.max_dest_rd = int'(env.rng.range(qb.max_rd, 16));
    qb.max_dest_rd = int'(env.rng.range(max_rd, 16));
    qa.sq_psn = pick_psn();
    qb.sq_psn = pick_psn();
    env.connect(qa, qb);
    $display("[test] pair %h-%h PMTU %0d %s SL %0d rate code %0d max_rd %0d", qa.qpn, qb.qpn,
             qa.mtu_bytes(), qa.ipv6 ? "IPv6" : "IPv4", sl, rate, max_rd);
  endtask

  // First frame of the message whose first PSN is given, or 0
  function automatic longint unsigned first_frame(int dest_qpn, int unsigned psn);
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction == A_TO_B && int'(wires.frames[i].dest_qpn) == dest_qpn &&
          wires.frames[i].opcode < OpAck && wires.frames[i].psn == psn)
        return wires.frames[i].cycle;
    end
    return 0;
  endfunction

  // Paced QPs on drawn SLs and rate codes, one of them on a RATE_TABLE entry
  // above 16 bits, beside unpaced QPs on other SLs that run Reads and
  // atomics at small Read/Atomic limits, fenced WRs, and a QP rung before it
  // reaches RTS. SL quanta are drawn, some of them 0. Every CQE and byte is
  // checked by the model, and each message of a paced QP must start no
  // sooner than its doorbell plus the charges of the messages before it
  // (interface specification, section 7.3).
  task automatic test_paced_sl_mix();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_qp late_a;
    nr_tb_qp late_b;
    int sges[$];
    int rates[$];
    int count;
    int paced;
    int op;
    int unsigned length;
    int unsigned lengths[PacedPairs][$];
    int unsigned entry;
    int unsigned psn;
    int unsigned quantum;
    int ops[$];
    int sge_limit;
    longint unsigned ring_cycle[$];
    longint unsigned due;
    longint unsigned seen;
    longint unsigned slack;
    start_wires();
    env.create_cqs(3, 4);

    // Quanta and the oversized rate entry on both engines
    for (int sl = 0; sl < 16; sl++) begin
      quantum = env.rng.chance(200) ? 0 : env.rng.range(64, 20000);
      env.drivers[0].write_reg(RegSlQuantum + 20'(4 * sl), quantum);
      env.drivers[1].write_reg(RegSlQuantum + 20'(4 * sl), quantum);
    end
    entry = env.rng.range(PaceEntryLimit + 1, 32'h7fff_ffff);
    env.drivers[0].write_reg(RegRateTable + 20'(4 * PaceClampCode), entry);
    env.drivers[1].write_reg(RegRateTable + 20'(4 * PaceClampCode), entry);

    // Paced pairs, the first on the oversized entry, and as many unpaced
    paced = PacedPairs;
    count = 2 * PacedPairs;
    for (int k = 0; k < count; k++) begin
      if (k == 0) rates.push_back(PaceClampCode);
      else if (k < paced) rates.push_back(int'(env.rng.range(1, 40)));
      else rates.push_back(0);
      paced_pair(a, b, sge_limit, int'(env.rng.below(16)), rates[k],
                 k == paced ? 1 : int'(env.rng.range(1, 16)));
      qa.push_back(a);
      qb.push_back(b);
      sges.push_back(sge_limit);
    end

    // A QP rung in Init and RTR sends nothing until RTS
    late_a = env.new_qp(0, int'(next_qpn), 2);
    late_b = env.new_qp(1, int'(next_qpn + 16'h1000), 2);
    next_qpn++;
    late_a.pmtu = int'(env.rng.range(1, 5));
    late_a.sq_psn = pick_psn();
    late_a.dest_qpn = late_b.qpn;
    late_b.dest_qpn = late_a.qpn;
    late_b.rq_psn = late_a.sq_psn;
    late_a.rq_psn = late_b.sq_psn;
    late_b.pmtu = late_a.pmtu;
    env.drivers[1].create_qp(late_b);
    env.drivers[1].to_init(late_b);
    env.drivers[1].to_rtr(late_b);
    env.drivers[1].to_rts(late_b);
    env.drivers[0].create_qp(late_a);
    env.drivers[0].to_init(late_a);
    message(late_a, late_b, WqeSend, env.rng.range(1, 5000), 2, 1'b1);
    env.drivers[0].to_rtr(late_a);
    message(late_a, late_b, WqeWrite, env.rng.range(1, 5000), 2, 1'b1);

    // Paced QPs: Sends and Writes only, so each message has a byte count
    for (int k = 0; k < paced; k++) begin
      for (int m = 0; m < (k == 0 ? 2 : int'(env.rng.range(3, 5))); m++) begin
        op = int'(env.rng.below(4));
        length = k == 0 ? env.rng.range(1, 64) : env.rng.range(1, 2 * qa[k].mtu_bytes() + 100);
        lengths[k].push_back(length);
        message(qa[k], qb[k], op, length, int'(env.rng.range(1, sges[k])), env.rng.chance(500), 0,
                1'b1, 1'b0);
      end
      message(qb[k], qa[k], WqeWrite, env.rng.range(1, 3000), 1, 1'b1);
    end

    // Unpaced QPs: every opcode, some WRs fenced
    ops = {WqeSend, WqeSendImm, WqeWrite, WqeWriteImm, WqeRead, WqeCmpSwap, WqeFetchAdd};
    for (int k = paced; k < count; k++) begin
      for (int m = 0; m < 8; m++) begin
        op = ops[env.rng.below(ops.size())];
        message(qa[k], qb[k], op, pick_size(qa[k].mtu_bytes()), int'(env.rng.range(1, sges[k])),
                env.rng.chance(500), 0, 1'b1, 1'b0, null, null,
                env.rng.chance(250) ? WqeFlagFence : 0);
      end
      message(qa[k], qb[k], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0, null, null, WqeFlagFence);
    end

    for (int k = 0; k < count; k++) begin
      ring_cycle.push_back(engines[0].cycle());
      env.drivers[0].ring_sq(qa[k]);
    end
    engines[0].wait_cycles(3000);
    if (wires.count(A_TO_B, late_b.qpn) != 0) begin
      fail($sformatf("QP %h sent %0d frames before RTS", late_a.qpn, wires.count(A_TO_B,
                                                                                   late_b.qpn)));
    end
    env.drivers[0].to_rts(late_a);
    env.finish("paced SL mix");

    // Pacing lower bound of every paced message after the first
    for (int k = 0; k < paced; k++) begin
      entry = k == 0 ? PaceEntryLimit : 2 * rates[k];
      psn = qa[k].sq_psn;
      due = ring_cycle[k];
      slack = 64'hffff_ffff_ffff_ffff;
      for (int m = 0; m < lengths[k].size(); m++) begin
        seen = first_frame(qb[k].qpn, psn);
        if (seen == 0) fail($sformatf("message %0d of QP %h not seen", m, qa[k].qpn));
        if (seen < due) begin
          fail($sformatf("message %0d of paced QP %h left at cycle %0d, not before %0d allowed",
                         m, qa[k].qpn, seen, due));
        end
        if (m != 0 && seen - due < slack) slack = seen - due;
        due += 64'(entry) * 64'((lengths[k][m] < 64 ? 64 : lengths[k][m] + 63) / 64);
        psn = (psn + 32'(packets_of(lengths[k][m], qa[k].mtu_bytes()))) & 32'hff_ffff;
      end
      $display("[test] paced QP %h, entry %0d cycles per 64 bytes: %0d messages, least slack %0d",
               qa[k].qpn, entry, lengths[k].size(), slack);
    end
  endtask

  // ---------------------------------------------------------------------------
  // atomic_host_error
  // ---------------------------------------------------------------------------

  // An inbound atomic whose host access gets an error response on its read
  // data, its write response or both (SLVERR or DECERR, drawn) is answered
  // with a remote-operational NAK. The requester completes it with
  // REM_OP_ERR, both QPs move to Error and every WR behind it flushes.
  // Two rounds, each on a fresh pair.
  task automatic test_atomic_host_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer target;
    int sges;
    int fault;
    int kind;
    bit decerr;
    int ops[$];
    start_wires();
    env.create_cqs(3, 4);
    ops = {WqeSend, WqeWrite, WqeRead, WqeFetchAdd, WqeCmpSwap};
    for (int round = 0; round < 2; round++) begin
      drawn_pair(qa, qb, sges);
      for (int i = 0; i < int'(env.rng.range(1, 3)); i++) begin
        message(qa, qb, env.rng.chance(500) ? WqeCmpSwap : WqeFetchAdd, 8, 1, 1'b1);
      end
      message(qa, qb, WqeWrite, pick_size(qa.mtu_bytes()), int'(env.rng.range(1, sges)), 1'b1);
      env.finish("atomics before the host error");

      buffer(1, 8, AccRemoteAtomic, target, qb.pd, 1'b1,
             64'h0000_0006_0000_0000 + 64'(round) * 64'h10_0000 + 64'(8 * env.rng.below(512)));
      kind = int'(env.rng.below(3));
      decerr = env.rng.chance(500);
      fault = host_fault(1, target.pages[0], PageBytes, kind != 1, kind != 0, decerr);
      message(qa, qb, round == 0 ? WqeCmpSwap : WqeFetchAdd, 8, 1, 1'b1, 0, 1'b1, 1'b0, null,
              target);
      for (int i = 0; i < int'(env.rng.range(1, 3)); i++) begin
        message(qa, qb, ops[env.rng.below(ops.size())], pick_size(qa.mtu_bytes()),
                int'(env.rng.range(1, sges)), env.rng.chance(500), 0, 1'b1, 1'b0);
      end
      env.drivers[0].ring_sq(qa);
      env.finish("atomic host error");
      expect_fault_hit(1, fault, "atomic host error");
      if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteOperational) == 0)
        fail("no remote-operational NAK for the atomic that met a host error");
      clear_faults(1);
    end
  endtask
