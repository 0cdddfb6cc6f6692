// =============================================================================
// nr_tb_tests_load.svh
// Cache churn, translation thrash, DEREG_MR and QP state tests
// =============================================================================

  localparam int AccBuffer = AccLocalWrite | AccRemoteWrite | AccRemoteRead;
  localparam int CounterCtxFetch = 20;
  localparam int CounterCtxWriteback = 21;
  localparam int CounterCtxDeferred = 22;
  localparam int CounterWalks = 48;

  // ---------------------------------------------------------------------------
  // Messages at given addresses
  // ---------------------------------------------------------------------------

  // Posts one message from qa to qb with its SGEs cut from [local_va,
  // local_va + length) and, for a Write or Read, the remote side at
  // remote_va. A Send or Write with immediate first posts its receive, whose
  // buffer for a Send starts at receive_va.
  task automatic post_message(nr_tb_qp qa, nr_tb_qp qb, int opcode, int unsigned length,
                              int sges, bit signaled, nr_tb_buffer local_buffer,
                              longint unsigned local_va, nr_tb_buffer remote_buffer,
                              longint unsigned remote_va, nr_tb_buffer receive_buffer = null,
                              longint unsigned receive_va = 0, bit ring = 1'b0);
    nr_tb_wr wr;
    nr_tb_wr rwr;
    int rq_sges;
    wr = new;
    wr.opcode = opcode;
    wr.flags = signaled ? WqeFlagSignaled : 0;
    wr.imm = 32'(env.rng.next());
    wr_count++;
    wr.wr_id = {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    split(wr, local_va, length, local_buffer.key, sges);
    if (opcode == WqeWrite || opcode == WqeWriteImm || opcode == WqeRead) begin
      wr.raddr = remote_va;
      wr.rkey  = remote_buffer.key;
    end

    if (opcode == WqeSend || opcode == WqeSendImm || opcode == WqeWriteImm) begin
      rq_sges = ((64 << qb.rq_log_stride) - 16) / 16;
      if (rq_sges > 16) rq_sges = 16;
      rwr = new;
      rwr.wr_id = wr.wr_id ^ 64'h8000_0000_0000_0000;
      if (opcode != WqeWriteImm) begin
        split(rwr, receive_va, length, receive_buffer.key, int'(env.rng.range(1, rq_sges)));
        arm_buffer(receive_buffer, receive_va, length);
      end
      env.drivers[qb.engine].post_recv(qb, rwr);
      env.drivers[qb.engine].ring_rq(qb);
    end
    if (opcode == WqeWrite || opcode == WqeWriteImm) arm_buffer(remote_buffer, remote_va, length);
    env.drivers[qa.engine].post_send(qa, wr);
    if (ring) env.drivers[qa.engine].ring_sq(qa);
  endtask

  // A buffer at a 64-byte aligned offset into a fresh page, so that the
  // areas cut from it never share a line
  task automatic line_buffer(input int engine, input int unsigned length, input int access,
                             output nr_tb_buffer result);
    longint unsigned va;
    va = va_cursor[engine] + 64'(64 * env.rng.below(64));
    va_cursor[engine] = (va + 64'(length) + 64'h2000) & ~64'hfff;
    env.drivers[engine].reg_buffer(result, va, length, access, 7);
  endtask

  // Random order of 0 to count - 1
  function automatic void shuffle(ref int order[$], input int count);
    int pick;
    int held;
    order = {};
    for (int i = 0; i < count; i++) order.push_back(i);
    for (int i = count - 1; i > 0; i--) begin
      pick = int'(env.rng.below(i + 1));
      held = order[i];
      order[i] = order[pick];
      order[pick] = held;
    end
  endfunction

  // A pair with every driver value drawn from the seed
  task automatic random_pair(output nr_tb_qp qa, output nr_tb_qp qb, output int max_sge,
                             input int qpn_a, input int qpn_b, input int timeout);
    int max_rd;
    max_sge = int'(env.rng.range(1, 16));
    max_rd = int'(env.rng.range(1, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), max_sge,
              env.rng.chance(500), pick_psn(), 7, 7, timeout, max_rd,
              int'(env.rng.range(max_rd, 16)), 1, 3, qpn_a, qpn_b);
  endtask

  task automatic read_counters(int engine, int first, int count, output int unsigned values[$]);
    logic [31:0] value;
    values = {};
    for (int i = 0; i < count; i++) begin
      env.drivers[engine].read_counter(first + i, value);
      values.push_back(value);
    end
  endtask

  // ---------------------------------------------------------------------------
  // cache_churn
  // ---------------------------------------------------------------------------

  // 4,096 QP pairs over the 2,048 slots of each engine, 16 QPs to a cache set,
  // with one or two Sends or Writes each way on every pair. Every QP is
  // touched after all of them were created, so at least the QPs beyond 2,048
  // must be fetched and as many written back.
  task automatic test_cache_churn();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int max_sge[$];
    nr_tb_buffer source[2];
    nr_tb_buffer target[2];
    nr_tb_buffer receive[2];
    int order[$];
    int ops[4] = '{WqeSend, WqeSendImm, WqeWrite, WqeWriteImm};
    int pairs;
    int sges;
    int count;
    int op;
    int unsigned slot;
    int unsigned length;
    int unsigned counters[$];
    int unsigned least;
    longint unsigned offset;
    nr_tb_qp from;
    nr_tb_qp to;
    int side;
    int sets;
    int messages;
    int unsigned qpn;
    start_env();
    pairs = int'(plusarg_int("churn_pairs", 4096));
    sets = int'(plusarg_int("churn_sets", 256));
    messages = int'(plusarg_int("churn_messages", 2));
    slot = 512;
    env.create_cqs(3, 4, 14);
    for (int e = 0; e < 2; e++) begin
      line_buffer(e, slot * 32'(pairs), AccBuffer, source[e]);
      line_buffer(e, slot * 32'(pairs), AccBuffer, target[e]);
      line_buffer(e, slot * 32'(pairs), AccBuffer, receive[e]);
    end

    // QPNs 0x1000 up on A and 0x4000 up on B. With +churn_sets=N the QPs fill
    // the first N sets only, 16 to a set when N is pairs / 16.
    env.quick_host_writes(1'b1);
    env.start_posting();
    for (int i = 0; i < pairs; i++) begin
      qpn = 32'(i / sets) * 256 + 32'(i % sets);
      random_pair(a, b, sges, int'(16'h1000 + qpn), int'(16'h4000 + qpn),
                  int'(env.rng.range(15, 18)));
      qa.push_back(a);
      qb.push_back(b);
      max_sge.push_back(sges);
    end
    env.stop_posting();
    env.quick_host_writes(1'b0);
    $display("[test] %0d pairs connected at cycle %0d", pairs, engines[0].cycle());

    // Traffic both ways in a random order, doorbells rung afterwards
    shuffle(order, pairs);
    foreach (order[k]) begin
      for (side = 0; side < 2; side++) begin
        from = side == 0 ? qa[order[k]] : qb[order[k]];
        to = side == 0 ? qb[order[k]] : qa[order[k]];
        offset = 64'(slot) * 64'(order[k]);
        count = int'(env.rng.range(1, messages));
        for (int m = 0; m < count; m++) begin
          op = ops[env.rng.below(4)];
          length = env.rng.range(1, slot);
          post_message(from, to, op, length, int'(env.rng.range(1, max_sge[order[k]])),
                       m == count - 1 || env.rng.chance(500), source[side],
                       source[side].va + offset, target[1-side], target[1-side].va + offset,
                       receive[1-side], receive[1-side].va + offset);
        end
      end
    end
    shuffle(order, pairs);
    foreach (order[k]) begin
      if (env.rng.chance(500)) begin
        env.drivers[0].ring_sq(qa[order[k]]);
        env.drivers[1].ring_sq(qb[order[k]]);
      end else begin
        env.drivers[1].ring_sq(qb[order[k]]);
        env.drivers[0].ring_sq(qa[order[k]]);
      end
    end
    env.finish("cache churn");

    least = pairs > 2048 ? 32'(pairs - 2048) : 0;
    for (int e = 0; e < 2; e++) begin
      read_counters(e, 16, 8, counters);
      $display("[test] engine %s context counters 16 to 23: %p", engines[e].name, counters);
      if (counters[CounterCtxFetch-16] < least || counters[CounterCtxWriteback-16] < least) begin
        fail($sformatf("engine %s: %0d context fetches and %0d writebacks for %0d QPs in 2,048 slots",
                       engines[e].name, counters[CounterCtxFetch-16],
                       counters[CounterCtxWriteback-16], pairs));
      end
      $display("[test] engine %s: %0d doorbells deferred", engines[e].name,
               counters[CounterCtxDeferred-16]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // xlat_thrash
  // ---------------------------------------------------------------------------

  // 1,024 pairs, each QP with its own 8 KB region in four quarters. A Writes
  // from its quarter 0 into B's quarter 0 and Reads B's quarter 1 into its
  // own quarter 1, and B does the same with quarters 2 and 3. About 3,000
  // pages per engine are live against 1,024 translation entries, and a
  // second round runs after the first has completed.
  task automatic test_xlat_thrash();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer regions[2][$];
    nr_tb_buffer region;
    int max_sge[$];
    int order[$];
    int pairs;
    int rounds;
    int sges;
    int unsigned quarter;
    int unsigned length;
    int unsigned source_offset;
    int unsigned target_offset;
    int unsigned counters[$];
    nr_tb_qp from;
    nr_tb_qp to;
    int side;
    int local_quarter;
    int remote_quarter;
    start_env();
    pairs = int'(plusarg_int("xlat_pairs", 1024));
    rounds = int'(plusarg_int("xlat_rounds", 2));
    quarter = 2048;
    env.create_cqs(3, 4, 14);
    env.quick_host_writes(1'b1);
    env.start_posting();
    for (int i = 0; i < pairs; i++) begin
      random_pair(a, b, sges, 16'h0800 + i, 16'h0c00 + i, int'(env.rng.range(15, 17)));
      qa.push_back(a);
      qb.push_back(b);
      max_sge.push_back(sges);
      for (int e = 0; e < 2; e++) begin
        line_buffer(e, 4 * quarter, AccBuffer, region);
        regions[e].push_back(region);
      end
    end
    env.stop_posting();
    env.quick_host_writes(1'b0);
    $display("[test] %0d pairs and %0d regions set up at cycle %0d", pairs, 2 * pairs,
             engines[0].cycle());

    for (int r = 0; r < rounds; r++) begin
      shuffle(order, pairs);
      foreach (order[k]) begin
        for (side = 0; side < 2; side++) begin
          from = side == 0 ? qa[order[k]] : qb[order[k]];
          to = side == 0 ? qb[order[k]] : qa[order[k]];

          // Write from the own quarter into the peer's, Read the peer's next
          // quarter into the own one
          for (int op = 0; op < 2; op++) begin
            local_quarter = 2 * side + op;
            remote_quarter = 2 * side + op;
            source_offset = env.rng.below(quarter);
            target_offset = env.rng.below(quarter);
            length = env.rng.range(1, quarter - (source_offset > target_offset ?
                                                 source_offset : target_offset));
            post_message(from, to, op == 0 ? WqeWrite : WqeRead, length,
                         int'(env.rng.range(1, max_sge[order[k]])), env.rng.chance(500) || op == 1,
                         regions[side][order[k]],
                         regions[side][order[k]].va + 64'(local_quarter * quarter + source_offset),
                         regions[1-side][order[k]],
                         regions[1-side][order[k]].va + 64'(remote_quarter * quarter +
                                                             target_offset));
          end
        end
      end
      shuffle(order, pairs);
      foreach (order[k]) begin
        env.drivers[0].ring_sq(qa[order[k]]);
        env.drivers[1].ring_sq(qb[order[k]]);
      end
      env.wait_completions($sformatf("translation round %0d", r));
      $display("[test] round %0d complete at cycle %0d", r, engines[0].cycle());
    end
    env.finish("translation thrash");

    for (int e = 0; e < 2; e++) begin
      read_counters(e, CounterWalks, 4, counters);
      $display("[test] engine %s translation counters 48 to 51: %p", engines[e].name, counters);
      if (counters[0] < 32'(pairs)) begin
        fail($sformatf("engine %s: %0d page-table reads for %0d regions each touched",
                       engines[e].name, counters[0], pairs));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // dereg_during_walk
  // ---------------------------------------------------------------------------

  // B's target key spans 2 MB of 4 KB pages, and A's Writes go eight pages
  // apart, so nearly every Write needs a page-table read on B. DEREG_MR is
  // issued while such a read is outstanding at B's AXI port. When its result
  // is read, no host access under the key may remain open there, and no byte
  // of the region may change afterwards.
  task automatic test_dereg_during_walk();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_bytes_t image;
    nr_tb_bytes_t later;
    longint unsigned start;
    longint unsigned remote_va;
    int unsigned walks;
    int unsigned open;
    int unsigned length;
    int sges;
    int writes;
    start_wires();
    env.create_cqs(3, 4);
    for (int round = 0; round < 2; round++) begin
      sges = int'(env.rng.range(1, 16));
      make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), sges, 1'b1, pick_psn());
      line_buffer(0, 4096, AccBuffer, source);
      line_buffer(1, 2 << 20, AccRemoteWrite, target);
      writes = 64;
      for (int k = 0; k < writes; k++) begin
        remote_va = (target.va & ~64'hfff) + 64'(4096 * (8 * k + int'(env.rng.below(8))));
        if (remote_va < target.va) remote_va = target.va;
        length = env.rng.range(1, 4096 - int'(remote_va & 64'hfff));
        if (remote_va + 64'(length) > target.va + 64'(target.length)) begin
          length = int'(target.va + 64'(target.length) - remote_va);
        end
        post_message(qa, qb, WqeWrite, length, int'(env.rng.range(1, sges)), 1'b1, source,
                     source.va + 64'(env.rng.below(4096 - length + 1)), target, remote_va);
      end
      nr_ref_qp_abort_status(0, qa.qpn, WcRemAccessErr);
      env.drivers[0].ring_sq(qa);

      // Wait for a page-table read under the key, then a random while
      start = engines[1].cycle();
      forever begin
        if (host_check(1).walks_under_key(int'(target.key)) != 0) begin
          engines[1].wait_cycles(env.rng.below(120));
          if (host_check(1).walks_under_key(int'(target.key)) != 0) break;
        end
        if (engines[1].cycle() - start > 200000) begin
          fail($sformatf("round %0d: no page-table read under key %h was outstanding", round,
                         target.key));
        end
        engines[1].wait_cycles(1);
      end
      walks = host_check(1).walks_under_key(int'(target.key));
      open = host_check(1).open_under_key(int'(target.key));
      $display("[test] round %0d: DEREG_MR %h at cycle %0d with %0d page-table reads and %0d accesses open",
               round, target.key, engines[1].cycle(), walks, open);
      env.drivers[1].dereg_buffer(target);
      open = host_check(1).open_under_key(int'(target.key));
      if (open != 0) begin
        fail($sformatf("round %0d: DEREG_MR %h completed with %0d host accesses under the key open",
                       round, target.key, open));
      end

      image = {};
      later = {};
      foreach (target.pages[i]) image = {image, engines[1].mem_read(target.pages[i], 4096)};
      env.finish($sformatf("DEREG_MR during a walk, round %0d", round));
      foreach (target.pages[i]) later = {later, engines[1].mem_read(target.pages[i], 4096)};
      if (later != image) fail("bytes were written into the region after DEREG_MR completed");
      $display("[test] round %0d: %0d remote-access NAKs", round,
               wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteAccess));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dereg_queued_writes
  // ---------------------------------------------------------------------------

  function automatic void hold_write_address(int engine, bit hold);
    if (engine == 0) nr_tb_top.u_node_a.u_mem.hold_write_address(hold);
    else nr_tb_top.u_node_b.u_mem.hold_write_address(hold);
  endfunction

  // B's write address channel is held closed while A's Writes into a key of
  // B arrive, so their translated placement writes wait inside the engine.
  // DEREG_MR of the key is issued with them waiting, and the channel opens
  // again a random while later. Every write under the key must have its
  // response before the result, and no byte of the region may change after.
  task automatic test_dereg_queued_writes();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_bytes_t image;
    nr_tb_bytes_t later;
    longint unsigned start;
    longint unsigned opened;
    longint unsigned done;
    int unsigned issued;
    int unsigned held;
    int unsigned open;
    int unsigned length;
    int sges;
    start_wires();
    env.create_cqs(3, 4);
    sges = int'(env.rng.range(1, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), sges, 1'b1, pick_psn());
    line_buffer(0, 4096, AccBuffer, source);
    line_buffer(1, 32 * 2048, AccRemoteWrite, target);
    for (int k = 0; k < 32; k++) begin
      length = env.rng.range(1, 2048);
      post_message(qa, qb, WqeWrite, length, int'(env.rng.range(1, sges)), 1'b1, source,
                   source.va + 64'(env.rng.below(4096 - length + 1)), target,
                   target.va + 64'(2048 * k));
    end
    nr_ref_qp_abort_status(0, qa.qpn, WcRemAccessErr);
    hold_write_address(1, 1'b1);
    env.drivers[0].ring_sq(qa);

    // Writes arrive and are translated behind the closed channel
    start = engines[1].cycle();
    while (wires.count(A_TO_B, qb.qpn) < 8) begin
      if (engines[1].cycle() - start > 200000) fail("the Writes did not reach B");
      engines[1].wait_cycles(16);
    end
    engines[1].wait_cycles(2000);
    issued = host_check(1).issued_under_key(int'(target.key));
    $display("[test] DEREG_MR %h at cycle %0d with %0d frames received, %0d accesses under the key issued",
             target.key, engines[1].cycle(), wires.count(A_TO_B, qb.qpn), issued);

    opened = 0;
    fork
      begin
        engines[1].wait_cycles(500 + env.rng.below(2500));
        opened = engines[1].cycle();
        hold_write_address(1, 1'b0);
      end
      begin
        env.drivers[1].dereg_buffer(target);
        done = engines[1].cycle();
      end
    join
    held = host_check(1).issued_under_key(int'(target.key)) - issued;
    open = host_check(1).open_under_key(int'(target.key));
    $display("[test] write address channel opened at cycle %0d, DEREG_MR result read at cycle %0d, %0d writes under the key issued meanwhile",
             opened, done, held);
    if (held == 0) fail("no write under the key was waiting at DEREG_MR, so the case was not reached");
    if (done <= opened) fail("DEREG_MR completed while writes under the key could not be issued");
    if (open != 0) begin
      fail($sformatf("DEREG_MR %h completed with %0d host accesses under the key open", target.key,
                     open));
    end

    foreach (target.pages[i]) image = {image, engines[1].mem_read(target.pages[i], 4096)};
    env.finish("DEREG_MR with queued writes");
    foreach (target.pages[i]) later = {later, engines[1].mem_read(target.pages[i], 4096)};
    if (later != image) fail("bytes were written into the region after DEREG_MR completed");
    $display("[test] %0d remote-access NAKs", wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak,
                                                               NakRemoteAccess));
  endtask

  // ---------------------------------------------------------------------------
  // dereg_reuse_va
  // ---------------------------------------------------------------------------

  // Cuts [0, length) into count pieces at random points
  function automatic void cut(int unsigned length, int count, ref int unsigned starts[$],
                              ref int unsigned sizes[$]);
    int unsigned points[$];
    starts = {};
    sizes = {};
    for (int i = 1; i < count; i++) points.push_back(env.rng.range(1, length - 1));
    points.push_back(0);
    points.push_back(length);
    points.sort();
    for (int i = 0; i < count; i++) begin
      if (points[i+1] == points[i]) continue;
      starts.push_back(points[i]);
      sizes.push_back(points[i+1] - points[i]);
    end
  endfunction

  // A's local buffer and B's target are deregistered after traffic and
  // registered again at the same VA on other pages, first under a new key
  // variant of the same entry, then under the very same key. Every round
  // Writes the first half of the target and Reads the second half, so the
  // translations of the old pages are cached when each key is replaced.
  task automatic test_dereg_reuse_va();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer local_buffer;
    nr_tb_buffer target;
    nr_tb_buffer old_local;
    nr_tb_buffer old_target;
    int unsigned starts[$];
    int unsigned sizes[$];
    int unsigned length;
    int unsigned half;
    int unsigned local_key;
    int unsigned target_key;
    int sges;
    start_wires();
    env.create_cqs(3, 4);
    sges = int'(env.rng.range(1, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), sges, env.rng.chance(500),
              pick_psn(), 7, 7, 14, int'(env.rng.range(1, 16)), 16);
    length = env.rng.range(4 * 4096, 8 * 4096);
    half = length / 2;
    buffer(0, length, AccLocalWrite, local_buffer, qa.pd);
    buffer(1, length, AccRemoteWrite | AccRemoteRead, target, qb.pd);

    for (int round = 0; round < 3; round++) begin
      if (round != 0) begin
        old_local = local_buffer;
        old_target = target;
        env.drivers[0].dereg_buffer(local_buffer);
        env.drivers[1].dereg_buffer(target);
        local_key = local_buffer.key;
        target_key = target.key;
        if (round == 1) begin
          local_key = (local_key & ~32'hff) | ((local_key & 32'hff) % 255 + 1);
          target_key = (target_key & ~32'hff) | ((target_key & 32'hff) % 255 + 1);
        end
        buffer(0, length, AccLocalWrite, local_buffer, qa.pd, 1'b0, old_local.va, local_key);
        buffer(1, length, AccRemoteWrite | AccRemoteRead, target, qb.pd, 1'b0, old_target.va,
               target_key);
        $display("[test] round %0d: keys %h and %h again at VAs %h and %h on new pages", round,
                 local_key, target_key, local_buffer.va, target.va);
      end

      // Writes into the first half, Reads of the second
      cut(half, int'(env.rng.range(1, 4)), starts, sizes);
      foreach (starts[i]) begin
        post_message(qa, qb, WqeWrite, sizes[i], int'(env.rng.range(1, sges)),
                     env.rng.chance(500), local_buffer, local_buffer.va + 64'(starts[i]), target,
                     target.va + 64'(starts[i]));
      end
      cut(length - half, int'(env.rng.range(1, 4)), starts, sizes);
      foreach (starts[i]) begin
        post_message(qa, qb, WqeRead, sizes[i], int'(env.rng.range(1, sges)), i == starts.size() - 1,
                     local_buffer, local_buffer.va + 64'(half + starts[i]), target,
                     target.va + 64'(half + starts[i]));
      end
      env.drivers[0].ring_sq(qa);
      env.finish($sformatf("key reuse, round %0d", round));
    end
  endtask

  // ---------------------------------------------------------------------------
  // qp_transitions
  // ---------------------------------------------------------------------------

  localparam int QpsSqe = 5;
  localparam int AttrPort = 1 << 5;

  // Required and optional attributes of a transition, as the interface
  // specification lists them. Returns 0 for a transition that is not allowed.
  function automatic bit transition(int from, int to, output int required, output int optional);
    required = 0;
    optional = 0;
    if (to == QpsReset || to == QpsErr) return from >= QpsReset && from <= QpsErr;
    case ({
      4'(from), 4'(to)
    })
      {4'(QpsReset), 4'(QpsInit)}: required = AttrPkeyIndex | AttrAccessFlags;
      {4'(QpsInit), 4'(QpsInit)}: optional = AttrPkeyIndex | AttrAccessFlags;
      {4'(QpsInit), 4'(QpsRtr)}: begin
        required = AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn | AttrMaxDestRdAtomic |
            AttrMinRnrTimer;
        optional = AttrAltPath | AttrAccessFlags | AttrPkeyIndex;
      end
      {4'(QpsRtr), 4'(QpsRts)}: begin
        required = AttrSqPsn | AttrMaxQpRdAtomic | AttrRetryCnt | AttrRnrRetry | AttrTimeout;
        optional = AttrCurState | AttrAltPath | AttrAccessFlags | AttrMinRnrTimer |
            AttrPathMigState;
      end
      {4'(QpsRts), 4'(QpsRts)}: begin
        optional = AttrCurState | AttrAccessFlags | AttrAltPath | AttrPathMigState |
            AttrMinRnrTimer;
      end
      {4'(QpsRts), 4'(QpsSqd)}: ;
      {4'(QpsSqd), 4'(QpsSqd)}: begin
        optional = AttrAv | AttrAltPath | AttrAccessFlags | AttrPkeyIndex | AttrMinRnrTimer |
            AttrPathMigState | AttrTimeout | AttrRetryCnt | AttrRnrRetry | AttrMaxQpRdAtomic |
            AttrMaxDestRdAtomic;
      end
      {4'(QpsSqd), 4'(QpsRts)}: begin
        optional = AttrCurState | AttrAccessFlags | AttrAltPath | AttrMinRnrTimer |
            AttrPathMigState;
      end
      {4'(QpsSqe), 4'(QpsRts)}: optional = AttrCurState | AttrAccessFlags;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // MODIFY_QP words as the driver builds them, with the CUR_STATE field
  function automatic void modify_words(nr_tb_qp qp, int mask, int state, int current,
                                       ref logic [31:0] words[$]);
    nr_tb_bytes_t path;
    logic [31:0] scalars;
    logic [31:0] limits;
    path = env.drivers[qp.engine].path_bytes(qp);
    scalars = {
      3'(current), 5'(qp.min_rnr_timer), 4'(qp.rnr_retry), 4'(qp.retry), 8'(qp.pmtu), 8'(state)
    };
    limits = {6'h0, 2'(qp.mig_state), 8'(qp.access), 8'(qp.max_dest_rd), 8'(qp.max_rd)};
    words = {
      32'(qp.qpn), 32'(mask), scalars, 32'(qp.dest_qpn), 32'(qp.sq_psn), 32'(qp.rq_psn), limits
    };
    for (int w = 0; w < 9; w++) words.push_back(32'(get_bytes(path, 4 * w, 4)));
    for (int w = 0; w < 9; w++) words.push_back(32'h0);
  endfunction

  task automatic refuse(nr_tb_qp qp, logic [31:0] words[$], int expected, string what);
    int status;
    env.drivers[qp.engine].cmd(CmdModifyQp, words, status);
    if (status != expected) begin
      fail($sformatf("QP %h, %s: MODIFY_QP mask %h returned status %0d, expected %0d", qp.qpn,
                     what, words[1], status, expected));
    end
  endtask

  // The image the QP should show: the last one with the attributes of mask
  // written from the driver's values
  function automatic nr_tb_bytes_t expected_image(nr_tb_qp qp, nr_tb_bytes_t previous, int mask,
                                                  int state);
    nr_tb_bytes_t image;
    nr_tb_bytes_t path;
    image = previous;
    path = env.drivers[qp.engine].path_bytes(qp);
    image[3] = 8'(state);
    if (mask & AttrDestQpn) image = put_bytes(image, 4, 64'(qp.dest_qpn), 3);
    if (mask & AttrPathMtu) image[7] = 8'(qp.pmtu);
    if (mask & AttrSqPsn) image = put_bytes(image, 8, 64'(qp.sq_psn), 3);
    if (mask & AttrRetryCnt) image[11][3:0] = 4'(qp.retry);
    if (mask & AttrRnrRetry) image[11][7:4] = 4'(qp.rnr_retry);
    if (mask & AttrRqPsn) image = put_bytes(image, 12, 64'(qp.rq_psn), 3);
    if (mask & AttrMinRnrTimer) image[15] = 8'(qp.min_rnr_timer);
    if (mask & AttrAccessFlags) image[42] = 8'(qp.access);
    if (mask & AttrMaxQpRdAtomic) image[44] = 8'(qp.max_rd);
    if (mask & AttrMaxDestRdAtomic) image[45] = 8'(qp.max_dest_rd);
    if (mask & AttrPathMigState) image[46] = 8'(qp.mig_state);
    if (mask & AttrAv) for (int i = 0; i < 33; i++) image[64+i] = path[i];
    if (mask & AttrTimeout) image[97] = path[33];
    if (mask & AttrPkeyIndex) begin
      image[98] = path[34];
      image[99] = path[35];
    end
    return image;
  endfunction

  // Attribute line bytes 0 to 47 and path line bytes 0 to 35
  function automatic string image_difference(nr_tb_bytes_t seen, nr_tb_bytes_t expected);
    string text;
    text = "";
    for (int i = 0; i < 100; i++) begin
      if (i >= 48 && i < 64) continue;
      if (seen[i] != expected[i]) text = {text, $sformatf(" byte %0d %02x not %02x", i, seen[i],
                                                            expected[i])};
    end
    return text;
  endfunction

  task automatic query_expect(nr_tb_qp qp, nr_tb_bytes_t expected, bit state_only, string what,
                              output nr_tb_bytes_t image);
    int status;
    string difference;
    env.drivers[qp.engine].query_qp(qp, image, status);
    if (status != StatusOk) fail($sformatf("QP %h, %s: QUERY_QP returned %0d", qp.qpn, what, status));
    if (state_only) difference = image[3] == expected[3] ? "" :
        $sformatf(" byte 3 %02x not %02x", image[3], expected[3]);
    else difference = image_difference(image, expected);
    if (difference != "") fail($sformatf("QP %h, %s: QUERY_QP differs:%s", qp.qpn, what, difference));
  endtask

  // Random values for every attribute a transition may load
  function automatic void draw_attributes(nr_tb_qp qp);
    qp.pmtu = int'(env.rng.range(1, 5));
    qp.ipv6 = env.rng.chance(500);
    qp.vlan = env.rng.chance(500);
    qp.sl = int'(env.rng.below(16));
    qp.static_rate = int'(env.rng.below(64));
    qp.dest_qpn = int'(env.rng.below(32'h0100_0000));
    qp.sq_psn = env.rng.below(32'h0100_0000);
    qp.rq_psn = env.rng.below(32'h0100_0000);
    qp.retry = int'(env.rng.below(8));
    qp.rnr_retry = int'(env.rng.below(8));
    qp.timeout = int'(env.rng.below(32));
    qp.min_rnr_timer = int'(env.rng.below(32));
    qp.max_rd = int'(env.rng.range(1, 16));
    qp.max_dest_rd = int'(env.rng.range(1, 16));
    qp.access = int'(env.rng.below(16));
    qp.pkey_index = int'(env.rng.below(16));
    qp.mig_state = 0;
  endfunction

  // Brings a fresh QP to a state through the legal path
  task automatic walk_to(nr_tb_qp qp, int state);
    env.drivers[0].create_qp(qp);
    if (state == QpsReset) return;
    if (state == QpsErr) begin
      env.drivers[0].to_error(qp);
      return;
    end
    env.drivers[0].to_init(qp);
    if (state == QpsInit) return;
    env.drivers[0].to_rtr(qp);
    if (state == QpsRtr) return;
    env.drivers[0].to_rts(qp);
    if (state == QpsRts) return;
    env.drivers[0].modify_ok(qp, AttrState, QpsSqd, "SQD");
  endtask

  // Every refusal of one transition: each forbidden mask bit, each missing
  // required one, a wrong CUR_STATE and each attribute out of range, and
  // combinations that show the order of the checks
  task automatic refuse_transition(nr_tb_qp qp, int from, int to);
    logic [31:0] words[$];
    int required;
    int optional;
    int allowed;
    int mask;
    int saved;
    void'(transition(from, to, required, optional));
    allowed = AttrState | AttrPort | required | optional;

    for (int b = 1; b < 32; b++) begin
      if (allowed & (1 << b)) continue;
      modify_words(qp, AttrState | required | (1 << b), to, from, words);
      refuse(qp, words, StatusBadMask, $sformatf("%0d to %0d with mask bit %0d", from, to, b));
    end
    for (int b = 1; b < 21; b++) begin
      if (!(required & (1 << b))) continue;
      modify_words(qp, AttrState | (required & ~(1 << b)), to, from, words);
      refuse(qp, words, StatusBadMask, $sformatf("%0d to %0d without mask bit %0d", from, to, b));
    end
    if (optional & AttrCurState) begin
      modify_words(qp, AttrState | AttrCurState | required, to, (from + 1 + int'(env.rng.below(5))) % 7,
                   words);
      refuse(qp, words, StatusBadState, $sformatf("%0d to %0d with a wrong CUR_STATE", from, to));
    end

    // Values out of range, alone and behind an earlier failure
    mask = AttrState | required | optional & ~(AttrAltPath | AttrCurState | AttrPathMigState);
    if (mask & AttrPathMtu) begin
      saved = qp.pmtu;
      qp.pmtu = env.rng.chance(500) ? 0 : int'(env.rng.range(6, 255));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with PMTU code %0d", from, to, qp.pmtu));
      modify_words(qp, mask | (1 << 19), to, from, words);
      refuse(qp, words, StatusBadMask, $sformatf("%0d to %0d with a bad PMTU and mask bit 19", from,
                                                 to));
      qp.pmtu = saved;
    end
    if (mask & AttrRetryCnt) begin
      saved = qp.retry;
      qp.retry = int'(env.rng.range(8, 15));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with retry count %0d", from, to,
                                                  qp.retry));
      qp.retry = saved;
    end
    if (mask & AttrRnrRetry) begin
      saved = qp.rnr_retry;
      qp.rnr_retry = int'(env.rng.range(8, 15));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with RNR retry count %0d", from, to,
                                                  qp.rnr_retry));
      if (optional & AttrCurState) begin
        modify_words(qp, mask | AttrCurState, to, (from + 1) % 7, words);
        refuse(qp, words, StatusBadState, $sformatf("%0d to %0d with a bad RNR retry and CUR_STATE",
                                                    from, to));
      end
      qp.rnr_retry = saved;
    end
    if (mask & AttrTimeout) begin
      saved = qp.timeout;
      qp.timeout = int'(env.rng.range(32, 255));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with timeout code %0d", from, to,
                                                  qp.timeout));
      qp.timeout = saved;
    end
    if (mask & AttrMaxQpRdAtomic) begin
      saved = qp.max_rd;
      qp.max_rd = env.rng.chance(500) ? 0 : int'(env.rng.range(17, 255));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with max_rd_atomic %0d", from, to,
                                                  qp.max_rd));
      qp.max_rd = saved;
    end
    if (mask & AttrMaxDestRdAtomic) begin
      saved = qp.max_dest_rd;
      qp.max_dest_rd = env.rng.chance(500) ? 0 : int'(env.rng.range(17, 255));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with max_dest_rd_atomic %0d", from,
                                                  to, qp.max_dest_rd));
      qp.max_dest_rd = saved;
    end
    if (mask & AttrPkeyIndex) begin
      saved = qp.pkey_index;
      qp.pkey_index = int'(env.rng.range(16, 65535));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with P_Key index %0d", from, to,
                                                  qp.pkey_index));
      qp.pkey_index = saved;
    end
    if (mask & AttrAv) begin
      saved = qp.static_rate;
      qp.static_rate = int'(env.rng.range(64, 255));
      modify_words(qp, mask, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with static rate %0d", from, to,
                                                  qp.static_rate));
      qp.static_rate = saved;
    end
    if (optional & AttrPathMigState) begin
      saved = qp.mig_state;
      qp.mig_state = 3;
      modify_words(qp, AttrState | required | AttrPathMigState, to, from, words);
      refuse(qp, words, StatusBadParam, $sformatf("%0d to %0d with migration state 3", from, to));
      qp.mig_state = saved;
    end
  endtask

  // From every state the driver can reach, every transition that is not
  // allowed returns BAD_STATE and every refusal of an allowed one its
  // status, and none changes the QP. Each allowed transition is then made
  // from a fresh QP with a random choice of its optional attributes, and
  // QUERY_QP shows what was set. SQ Error cannot be reached by a command,
  // so its row is not exercised.
  task automatic test_qp_transitions();
    nr_tb_qp qp;
    nr_tb_bytes_t baseline;
    nr_tb_bytes_t image;
    nr_tb_bytes_t expected;
    logic [31:0] words[$];
    int from_states[6] = '{QpsReset, QpsInit, QpsRtr, QpsRts, QpsSqd, QpsErr};
    int required;
    int optional;
    int mask;
    int status;
    int from;
    int qpn;
    int made;
    start_env();
    env.create_cqs(3, 4);
    qpn = 16'h0300;
    made = 0;

    foreach (from_states[f]) begin
      from = from_states[f];
      qp = env.new_qp(0, qpn, int'(env.rng.range(1, 16)));
      qpn++;
      draw_attributes(qp);
      walk_to(qp, from);
      env.drivers[0].query_qp(qp, baseline, status);
      if (status != StatusOk) fail($sformatf("QP %h: QUERY_QP returned %0d", qp.qpn, status));
      if (int'(baseline[3]) != from) fail($sformatf("QP %h reads state %0d, not %0d", qp.qpn,
                                                    baseline[3], from));
      if (image_bytes(baseline, 0, 3) != qp.qpn || image_bytes(baseline, 16, 4) != qp.pd ||
          image_bytes(baseline, 20, 2) != qp.scq || image_bytes(baseline, 22, 2) != qp.rcq ||
          longint'(get_bytes(baseline, 24, 8)) != longint'(qp.sq_base) ||
          longint'(get_bytes(baseline, 32, 8)) != longint'(qp.rq_base) ||
          image_bytes(baseline, 40, 1) != (qp.sq_log_stride << 4 | qp.sq_log_depth) ||
          image_bytes(baseline, 41, 1) != (qp.rq_log_stride << 4 | qp.rq_log_depth) ||
          image_bytes(baseline, 43, 1) != int'(qp.sig_all)) begin
        fail($sformatf("QP %h: QUERY_QP differs from what CREATE_QP set", qp.qpn));
      end

      // Transitions that are not allowed, with and without STATE
      for (int to = 0; to < 8; to++) begin
        if (transition(from, to, required, optional)) continue;
        modify_words(qp, AttrState | (env.rng.chance(500) ? AttrAccessFlags : 0), to, from, words);
        refuse(qp, words, StatusBadState, $sformatf("%0d to %0d", from, to));
        if (to == QpsSqe || to == 7) begin
          modify_words(qp, AttrState | (1 << 2), to, from, words);
          refuse(qp, words, StatusBadState, $sformatf("%0d to %0d with mask bit 2", from, to));
        end
      end
      if (!transition(from, from, required, optional)) begin
        modify_words(qp, AttrAccessFlags, from, from, words);
        refuse(qp, words, StatusBadState, $sformatf("%0d without STATE", from));
      end

      // Refusals of the allowed ones
      for (int to = 0; to < 7; to++) begin
        if (!transition(from, to, required, optional)) continue;
        refuse_transition(qp, from, to);
      end

      // QPN range and existence come first
      modify_words(qp, AttrState | AttrAv, 7, from, words);
      words[0] = env.rng.chance(500) ? 32'd1 : 32'h0001_0000 + env.rng.below(32'h00ff_0000);
      refuse(qp, words, StatusBadParam, "QPN out of range");
      words[0] = 32'h0000_fff0 + env.rng.below(15);
      refuse(qp, words, StatusBadResource, "QP that does not exist");
      query_expect(qp, baseline, 1'b0, "after the refusals", image);

      // Each allowed transition from a fresh QP in this state
      for (int to = 0; to < 7; to++) begin
        if (!transition(from, to, required, optional)) continue;
        qp = env.new_qp(0, qpn, int'(env.rng.range(1, 16)));
        qpn++;
        draw_attributes(qp);
        walk_to(qp, from);
        query_expect(qp, baseline, 1'b1, "before the transition", image);
        draw_attributes(qp);
        mask = AttrState | required | (optional & int'(env.rng.next()) &
                                       ~(AttrAltPath | AttrPathMigState)) |
            (env.rng.chance(200) ? AttrPort : 0);
        if (env.rng.chance(200) && (optional & AttrPathMigState)) mask |= AttrPathMigState;
        if (env.rng.chance(300) && to == from && from != QpsReset && from != QpsErr &&
            required == 0) begin
          mask &= ~AttrState;
        end
        modify_words(qp, mask, to, from, words);
        env.drivers[0].cmd(CmdModifyQp, words, status);
        if (status != StatusOk) begin
          fail($sformatf("QP %h: MODIFY_QP %0d to %0d with mask %h returned status %0d", qp.qpn,
                         from, to, mask, status));
        end
        nr_ref_modify_qp(0, qp.qpn, mask | AttrState, to, qp.dest_qpn, qp.retry, qp.rnr_retry,
                         qp.access, qp.max_rd, qp.max_dest_rd);
        expected = expected_image(qp, image, mask, to);
        query_expect(qp, expected, to == QpsReset, $sformatf("%0d to %0d with mask %h", from, to,
                                                              mask), image);
        made++;
      end
    end
    env.finish("QP transitions");
    $display("[test] %0d allowed transitions made", made);
  endtask
