// =============================================================================
// nr_tb_test.sv
// Top-level tests and their selection
// =============================================================================

module nr_tb_test;

  import nr_tb_pkg::*;
  import nr_tb_drv_pkg::*;
  import nr_tb_chk_pkg::*;

  localparam int unsigned ReadyWaitCycles = 64;
  localparam int unsigned IdleCycles = 2000;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  task automatic expect_rx_ready(nr_tb_engine engine);
    for (int unsigned i = 0; i < ReadyWaitCycles && !engine.mac_rx_ready_seen(); i++) begin
      engine.wait_cycles(1);
    end
    if (!engine.mac_rx_ready_seen()) begin
      fail($sformatf(
           "engine %s: s_axis_rx_tready not high %0d cycles after reset",
           engine.name,
           ReadyWaitCycles
           ));
    end
  endtask

  // The read is started before reset ends, so the BFM drives ARVALID in the
  // first cycle after the release.
  task automatic read_after_reset(nr_tb_engine engine);
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned aborts;
    aborts = engine.axil_aborts();
    engine.read32(20'h00000, data, resp);
    if (engine.axil_aborts() != aborts)
      fail($sformatf("engine %s: register read aborted", engine.name));
    $display("[test] engine %s: register 0x00000 reads %h, response %0d", engine.name, data, resp);
  endtask

  // ---------------------------------------------------------------------------
  // reset_idle
  // ---------------------------------------------------------------------------

  // Both engines leave reset with a register read in their first cycle, engine
  // A is then reset alone while B runs on, and neither engine may send a
  // frame or an MSI-X request while nothing is configured.
  task automatic test_reset_idle();
    fork
      read_after_reset(engines[0]);
      read_after_reset(engines[1]);
    join
    expect_rx_ready(engines[0]);
    expect_rx_ready(engines[1]);

    fork
      engines[0].reset(8);
      begin
        engines[0].wait_cycles(2);
        read_after_reset(engines[0]);
      end
      engines[1].wait_cycles(40);
    join
    expect_rx_ready(engines[0]);

    engines[0].wait_cycles(IdleCycles);
    for (int i = 0; i < 2; i++) begin
      if (engines[i].mac_tx_frames() != 0) begin
        fail($sformatf(
             "engine %s sent %0d frames while idle", engines[i].name, engines[i].mac_tx_frames()));
      end
      if (engines[i].msix_count() != 0) begin
        fail($sformatf(
             "engine %s raised %0d MSI-X requests while idle",
             engines[i].name,
             engines[i].msix_count()
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Traffic helpers
  // ---------------------------------------------------------------------------

  nr_tb_env        env;
  longint unsigned va_cursor[2] = '{64'h0000_0000_2000_0000, 64'h0000_0000_2000_0000};
  longint unsigned wr_count;

  // Frame log for the measuring tests
  class frame_record;
    nr_tb_direction_e direction;
    longint unsigned  cycle;
    int unsigned      length;
    int unsigned      opcode;
    int unsigned      psn;
    int unsigned      syndrome;
    int unsigned      payload;
  endclass

  class frame_log extends nr_tb_frame_observer;
    frame_record records[$];

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      frame_record record;
      int offset;
      int ether_type;
      int ip_end;
      int bth;
      int ext;
      record = new;
      record.direction = direction;
      record.cycle = cycle;
      record.length = frame.size();
      offset = 12;
      ether_type = {frame[offset], frame[offset+1]};
      if (ether_type == 16'h8100) begin
        offset += 4;
        ether_type = {frame[offset], frame[offset+1]};
      end
      offset += 2;
      if (ether_type == 16'h0800) begin
        ip_end = offset + int'({frame[offset+2], frame[offset+3]});
        bth = offset + 4 * int'(frame[offset][3:0]) + 8;
      end else begin
        ip_end = offset + 40 + int'({frame[offset+4], frame[offset+5]});
        bth = offset + 40 + 8;
      end
      record.opcode = frame[bth];
      record.psn = {frame[bth+9], frame[bth+10], frame[bth+11]};
      ext = 0;
      case (record.opcode)
        8'h06, 8'h0a, 8'h0c: ext = 16;
        8'h0b: ext = 20;
        8'h03, 8'h05, 8'h09: ext = 4;
        8'h0d, 8'h0f, 8'h10, 8'h11: ext = 4;
        8'h12: ext = 12;
        8'h13, 8'h14: ext = 28;
        default: ext = 0;
      endcase
      record.syndrome = frame.size() > bth + 12 ? frame[bth+12] : 0;
      record.payload  = ip_end - (bth + 12 + ext) - int'(frame[bth+1][5:4]) - 4;
      records.push_back(record);
    endfunction
  endclass

  task automatic start_env();
    env = new;
    start_checks(env);
    env.setup();
    if (plusarg_int("soak_flow_cycle", 0) != 0) begin
      fork
        flow_window("run", plusarg_int("soak_flow_cycle", 0));
      join_none
    end
  endtask

  // With +buffer_pool_kb=n, buffers without a given VA or key are carved
  // from one MR of n KB per engine and PD that has every access right. A
  // run then registers a few keys, which the layout configuration (64 keys)
  // needs for tests that register a key per buffer.
  nr_tb_buffer     pools      [int];
  longint unsigned pool_cursor[int];

  task automatic pool_buffer(input int engine, input int unsigned length, input int pd,
                             input bit aligned, output nr_tb_buffer result);
    int id;
    int unsigned bytes;
    int first;
    int last;
    longint unsigned va;
    nr_tb_buffer pool;
    id = 65536 * engine + pd;
    if (!pools.exists(id)) begin
      bytes = 1024 * int'(plusarg_int("buffer_pool_kb", 0));
      env.drivers[engine].reg_buffer(pool, va_cursor[engine], bytes,
                                     AccLocalWrite | AccRemoteWrite | AccRemoteRead |
                                     AccRemoteAtomic, pd);
      va_cursor[engine] = (va_cursor[engine] + 64'(bytes) + 64'h2000) & ~64'hfff;
      pools[id] = pool;
      pool_cursor[id] = pool.va;
    end
    pool = pools[id];

    // Same offsets and gaps as a buffer of its own
    va = pool_cursor[id] + (aligned ? 0 : 64'(env.rng.below(4096)));
    pool_cursor[id] = (va + 64'(length) + 64'h2000) & ~64'hfff;
    if (va + 64'(length) > pool.va + 64'(pool.length)) begin
      fail($sformatf("engine %0d: buffer pool of PD %0d is used up", engine, pd));
      return;
    end
    result = new;
    result.engine = engine;
    result.va = va;
    result.length = length;
    result.key = pool.key;
    result.pd = pd;
    result.access = pool.access;
    result.table_base = pool.table_base;
    first = int'(((va & ~64'hfff) - pool.va) >> 12);
    last = int'(((va + 64'(length == 0 ? 1 : length) - 1) - pool.va) >> 12);
    for (int i = first; i <= last; i++) result.pages.push_back(pool.pages[i]);
  endtask

  // A buffer at a random byte offset into a fresh VA range of the engine
  task automatic buffer(input int engine, input int unsigned length, input int access,
                        output nr_tb_buffer result, input int pd = 7, input bit aligned = 1'b0,
                        input longint unsigned va = 0, input int unsigned key = 0);
    if (va == 0 && key == 0 && plusarg_int("buffer_pool_kb", 0) != 0) begin
      pool_buffer(engine, length, pd, aligned, result);
      return;
    end
    if (va == 0) begin
      va = va_cursor[engine] + (aligned ? 0 : 64'(env.rng.below(4096)));
      va_cursor[engine] = (va + 64'(length) + 64'h2000) & ~64'hfff;
    end
    env.drivers[engine].reg_buffer(result, va, length, access, pd, key);
  endtask

  // Cuts [va, va + length) into count SGEs of random sizes
  function automatic void split(nr_tb_wr wr, longint unsigned va, int unsigned length,
                                int unsigned key, int count);
    int unsigned left;
    int unsigned piece;
    if (count > int'(length)) count = int'(length);
    if (count < 1) count = 1;
    left = length;
    for (int i = 0; i < count; i++) begin
      if (i == count - 1) piece = left;
      else piece = left / int'(count - i) == 0 ? 0 : env.rng.range(1, 2 * left / (count - i));
      if (piece > left) piece = left;
      wr.add_sge(va, piece, key);
      va += 64'(piece);
      left -= piece;
    end
  endfunction

  // Posts one message from qa to its peer qb with fresh buffers on both sides.
  // The receive for a Send or a Write with immediate is posted first unless
  // post_recv is clear. Flags beyond the completion request are ORed in.
  task automatic message(nr_tb_qp qa, nr_tb_qp qb, int opcode, int unsigned length, int sges,
                         bit signaled, input longint unsigned wr_id = 0, bit post_recv = 1'b1,
                         bit ring = 1'b1, nr_tb_buffer local_given = null,
                         nr_tb_buffer remote_given = null, int flags = 0);
    nr_tb_driver requester;
    nr_tb_driver responder;
    nr_tb_buffer local_buffer;
    nr_tb_buffer remote_buffer;
    nr_tb_buffer receive_buffer;
    nr_tb_wr wr;
    nr_tb_wr rwr;
    int rq_sges;
    int remote_access;

    requester = env.drivers[qa.engine];
    responder = env.drivers[qb.engine];
    wr = new;
    wr.opcode = opcode;
    wr.flags = (signaled ? WqeFlagSignaled : 0) | flags;
    wr.imm = 32'(env.rng.next());
    wr_count++;
    wr.wr_id = wr_id != 0 ? wr_id : {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    if (opcode == WqeCmpSwap || opcode == WqeFetchAdd) length = 8;
    rq_sges = 1 << qb.rq_log_stride;
    rq_sges = (64 * rq_sges - 16) / 16;
    if (rq_sges > 16) rq_sges = 16;

    local_buffer  = local_given;
    remote_buffer = remote_given;
    if (local_buffer == null) begin
      buffer(qa.engine, length, AccLocalWrite, local_buffer, qa.pd, opcode >= WqeCmpSwap);
    end
    case (opcode)
      WqeWrite, WqeWriteImm: remote_access = AccRemoteWrite;
      WqeRead: remote_access = AccRemoteRead;
      WqeCmpSwap, WqeFetchAdd: remote_access = AccRemoteAtomic;
      default: remote_access = 0;
    endcase
    if (remote_buffer == null && remote_access != 0) begin
      buffer(qb.engine, length, remote_access, remote_buffer, qb.pd, opcode >= WqeCmpSwap);
    end
    split(wr, local_buffer.va, length, local_buffer.key, opcode >= WqeCmpSwap ? 1 : sges);
    if (remote_access != 0) begin
      wr.raddr = remote_buffer.va;
      wr.rkey  = remote_buffer.key;
    end
    if (opcode == WqeCmpSwap) begin
      wr.compare = env.rng.chance(500) ? responder.engine.mem_read64(
          remote_buffer.pages[0] + (remote_buffer.va & 'hfff)) : env.rng.next();
      wr.swap_add = env.rng.next();
    end else if (opcode == WqeFetchAdd) begin
      wr.swap_add = env.rng.next();
    end

    if (post_recv && opcode != WqeWrite && opcode != WqeRead && opcode < WqeCmpSwap) begin
      rwr = new;
      rwr.wr_id = wr.wr_id ^ 64'h8000_0000_0000_0000;
      if (opcode == WqeWriteImm) begin
        rwr.sges = {};
      end else begin
        buffer(qb.engine, length + env.rng.below(64), AccLocalWrite, receive_buffer, qb.pd);
        split(rwr, receive_buffer.va, receive_buffer.length, receive_buffer.key, int'(env.rng.range(
              1, rq_sges < sges ? rq_sges : sges)));
      end
      responder.post_recv(qb, rwr);
      responder.ring_rq(qb);
      if (opcode != WqeWriteImm) arm_buffer(receive_buffer, receive_buffer.va, length);
    end
    if (opcode == WqeWrite || opcode == WqeWriteImm) arm_buffer(remote_buffer, remote_buffer.va, length);
    requester.post_send(qa, wr);
    if (ring) requester.ring_sq(qa);
  endtask

  // A pair of connected QPs with fresh numbers
  int unsigned next_qpn = 16'h0200;

  task automatic pair(output nr_tb_qp qa, output nr_tb_qp qb, input int pmtu = 3,
                      input bit ipv6 = 1'b0, input int max_sge = 4, input bit sig_all = 1'b0,
                      input int unsigned psn = 0, input bit random_psn = 1'b1, input int retry = 7,
                      input int rnr_retry = 7, input int timeout = 14, input int max_rd = 8);
    qa = env.new_qp(0, int'(next_qpn), max_sge);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), max_sge);
    qa.retry = retry;
    qb.retry = retry;
    qa.rnr_retry = rnr_retry;
    qb.rnr_retry = rnr_retry;
    qa.timeout = timeout;
    qb.timeout = timeout;
    qa.max_rd = max_rd;
    qb.max_rd = max_rd;
    next_qpn++;
    qa.pmtu = pmtu;
    qa.ipv6 = ipv6;
    qa.sig_all = sig_all;
    qb.sig_all = sig_all;
    qa.sq_psn = random_psn ? 32'(env.rng.next()) & 32'hffffff : psn;
    qb.sq_psn = random_psn ? 32'(env.rng.next()) & 32'hffffff : psn;
    env.connect(qa, qb);
  endtask

  // A pair with each run-time value that the test does not fix drawn from
  // the seed. sges returns the SGE limit of both QPs.
  task automatic drawn_pair(output nr_tb_qp qa, output nr_tb_qp qb, output int sges,
                             input int retry = 7, input int rnr_retry = 7, input int timeout = 14,
                             input int max_rd = 0);
    int depth;
    sges = int'(env.rng.range(1, 16));
    depth = max_rd != 0 ? max_rd : int'(env.rng.range(1, 16));
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), sges, env.rng.chance(500),
              pick_psn(), retry, rnr_retry, timeout, depth, int'(env.rng.range(depth, 16)));
  endtask

  function automatic int pick_size(int unsigned mtu);
    case (env.rng.below(
        6
    ))
      0: return 1;
      1: return int'(mtu) - 1;
      2: return int'(mtu);
      3: return int'(mtu) + 1;
      4: return int'(env.rng.range(1, 64));
      default: return int'(env.rng.range(1, 3 * mtu + 100));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Example sequence of the requirements
  // ---------------------------------------------------------------------------

  // QP 0x000101 on A toward 0x00a042 on B, PMTU 1024, SQ PSN 0xfffffa and
  // RQ PSN 0xfffff0. WQEs 0 to 35 are small unsignaled messages, WQE 36 is
  // the 70,000-byte message with wr_id 37 at VA 0x10000f3c, lkey 0x21.
  task automatic example_sequence(int opcode);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_cq cq;
    int found;

    env.create_cqs(3, 4);
    qa = env.new_qp(0, 'h000101, 8);
    qb = env.new_qp(1, 'h00a042, 8);
    qa.sq_psn = 'hfffffa;
    qb.sq_psn = 'hfffff0;
    qa.pmtu = 3;
    env.connect(qa, qb);

    for (int i = 0; i < 36; i++) begin
      message(qa, qb, opcode == WqeRead ? WqeWrite : opcode, env.rng.range(1, 3000),
              int'(env.rng.range(1, 8)), 1'b0, 0, 1'b1, 1'b0);
    end
    buffer(0, 70000, AccLocalWrite, source, 7, 1'b0, 64'h1000_0f3c, 32'h21);
    if (opcode != WqeSend) begin
      buffer(1, 70000, opcode == WqeRead ? AccRemoteRead : AccRemoteWrite, target, 7, 1'b0,
             64'h7f_0000, 32'h9a);
    end
    message(qa, qb, opcode, 70000, 1, 1'b1, 37, 1'b1, 1'b0, source, target);
    if (qa.sq_pi != 37) fail($sformatf("example sequence posted %0d WQEs", qa.sq_pi));
    env.drivers[0].ring_sq(qa);

    env.finish("example sequence");
    cq = env.drivers[0].cqs[3];
    if (cq.seen != 1) fail($sformatf("poll_cq(3) returned %0d CQEs, expected 1", cq.seen));
    env.drivers[0].poll_cq(cq, found);
  endtask

  task automatic test_send_basic();
    start_env();
    example_sequence(WqeSend);
  endtask

  task automatic test_write_basic();
    start_env();
    example_sequence(WqeWrite);
  endtask

  task automatic test_read_basic();
    start_env();
    example_sequence(WqeRead);
  endtask

  // ---------------------------------------------------------------------------
  // Immediate data and sizes around the PMTU
  // ---------------------------------------------------------------------------

  task automatic imm_sizes(int opcode);
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned sizes[$];
    int unsigned mtu;
    start_env();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b1, pick_psn());
    mtu = qa.mtu_bytes();
    sizes = {1, 4, mtu - 1, mtu, mtu + 1, 2 * mtu, 3 * mtu + 5, 16 * mtu + 3};
    foreach (sizes[i]) message(qa, qb, opcode, sizes[i], 1 + i % 4, 1'b1);
    foreach (sizes[i]) message(qb, qa, opcode, sizes[i], 1 + i % 3, 1'b1);
    env.finish("immediate");
  endtask

  // ---------------------------------------------------------------------------
  // Sweep over PMTU, IP version, SGE count and signaling
  // ---------------------------------------------------------------------------

  task automatic traffic_sweep(int messages, bit with_reads, bit make_cqs = 1'b1);
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int sge_counts[4];
    int ops[$];
    int k;
    int max_rd;
    if (make_cqs) env.create_cqs(3, 4);
    sge_counts = '{1, int'(env.rng.range(2, 15)), int'(env.rng.range(2, 15)), 16};
    k = 0;
    for (int pmtu = 1; pmtu <= 5; pmtu++) begin
      for (int ip = 0; ip < 2; ip++) begin
        max_rd = int'(env.rng.range(1, 16));
        make_pair(a, b, pmtu, ip == 1, sge_counts[k%4], k % 2 == 1, pick_psn(), 7, 7, 14, max_rd,
                  int'(env.rng.range(max_rd, 16)));
        qa.push_back(a);
        qb.push_back(b);
        k++;
      end
    end
    ops = {WqeSend, WqeWrite, WqeSendImm, WqeWriteImm};
    if (with_reads) ops = {ops, WqeRead, WqeFetchAdd, WqeCmpSwap};
    for (int m = 0; m < messages; m++) begin
      foreach (qa[i]) begin
        message(qa[i], qb[i], ops[env.rng.below(ops.size())], pick_size(qa[i].mtu_bytes()),
                int'(env.rng.range(1, sge_counts[i%4])), env.rng.chance(500));
        if (env.rng.chance(500)) begin
          message(qb[i], qa[i], ops[env.rng.below(ops.size())], pick_size(qa[i].mtu_bytes()),
                  int'(env.rng.range(1, sge_counts[i%4])), env.rng.chance(500));
        end
      end
    end
    // Unsignaled WRs complete only through a later signaled one
    foreach (qa[i]) begin
      message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1);
      message(qb[i], qa[i], WqeWrite, 64, 1, 1'b1);
    end
  endtask

  task automatic test_send_write_sweep();
    start_env();
    traffic_sweep(4, 1'b0);
    env.finish("sweep");
  endtask

  task automatic test_loss_random();
    start_env();
    traffic_sweep(3, plusarg_int("with_reads", 0) != 0);
    env.finish("loss");
    $display("[test] %s", link.summary());
  endtask

  // ---------------------------------------------------------------------------
  // PSN wrap and page crossings
  // ---------------------------------------------------------------------------

  task automatic test_psn_wrap_mid_message();
    nr_tb_qp qa;
    nr_tb_qp qb;
    start_env();
    env.create_cqs(3, 4);
    pair(qa, qb, 1, 1'b0, 4, 1'b1, 24'hfffffd, 1'b0);
    message(qa, qb, WqeSend, 2000, 3, 1'b1);
    message(qa, qb, WqeWrite, 2000, 2, 1'b1);
    message(qb, qa, WqeWriteImm, 1500, 1, 1'b1);
    message(qb, qa, WqeSend, 300, 1, 1'b1);
    pair(qa, qb, 5, 1'b1, 4, 1'b1, 24'hffffff, 1'b0);
    message(qa, qb, WqeWrite, 9000, 4, 1'b1);
    message(qb, qa, WqeSendImm, 4097, 2, 1'b1);
    env.finish("PSN wrap");
  endtask

  task automatic test_write_unaligned_pages();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    start_env();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 16, env.rng.chance(500),
              pick_psn());
    for (int i = 0; i < 6; i++) begin
      message(qa, qb, i % 2 ? WqeSend : WqeWrite, env.rng.range(4000, 20000), 16, 1'b1);
    end
    buffer(0, 8200, AccLocalWrite, source, 7, 1'b0, 64'h1000_0f3c);
    buffer(1, 8200, AccRemoteWrite, target, 7, 1'b0, 64'h3000_0ffd);
    message(qa, qb, WqeWrite, 8200, 1, 1'b1, 0, 1'b1, 1'b1, source, target);
    env.finish("unaligned pages");
  endtask

  // ---------------------------------------------------------------------------
  // RNR and errors
  // ---------------------------------------------------------------------------

  // Pair 1 retries RNR forever and gets its receive late. Pair 2 has
  // rnr_retry 2 and never gets one, so its Send fails and the rest flush.
  task automatic test_rnr_retry();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp qc;
    nr_tb_qp qd;
    nr_tb_wr rwr;
    nr_tb_buffer target;
    int found;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    message(qa, qb, WqeSend, 3000, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b0);
    nr_ref_run();
    env.drivers[0].engine.wait_cycles(20000);
    env.drivers[0].poll_all(found);
    if (found != 0) fail("Send completed before its receive was posted");

    rwr = new;
    rwr.wr_id = 64'h7777;
    buffer(1, 3000, AccLocalWrite, target, qb.pd);
    rwr.add_sge(target.va, 3000, target.key);
    env.drivers[1].post_recv(qb, rwr);
    env.drivers[1].ring_rq(qb);

    drawn_pair(qc, qd, sges, 7, 2);
    for (int i = 0; i < 3; i++) message(qc, qd, WqeSend, 100, 1, 1'b1, 0, 1'b0);
    env.finish("RNR");
  endtask

  // rnr_retry 7 and no receive: the Send waits until MODIFY to Error, which
  // flushes it and the WRs behind it.
  task automatic test_rnr_infinite_modify_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int found;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    message(qa, qb, WqeSend, 2000, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b0);
    message(qa, qb, WqeWrite, 500, 1, 1'b0);
    message(qa, qb, WqeSend, 100, 1, 1'b1, 0, 1'b0);
    nr_ref_run();
    env.drivers[0].engine.wait_cycles(30000);
    env.drivers[0].poll_all(found);
    if (found != 0) fail("a WR completed while its QP waited on RNR");
    env.drivers[0].to_error(qa);
    message(qa, qb, WqeWrite, 64, 1, 1'b0);
    env.finish("RNR then Error");
  endtask

  // Every frame is dropped, so the first WR ends in RETRY_EXC_ERR after
  // exactly retry_cnt retransmissions and the rest flush.
  task automatic test_retry_exhausted();
    nr_tb_qp qa;
    nr_tb_qp qb;
    frame_log log;
    int first_psn;
    int sends;
    start_env();
    log = new;
    link.add_observer(log);
    env.create_cqs(3, 4);
    pair(qa, qb, 3, 1'b0, 2, 1'b0, 0, 1'b1, 3, 7, 10);
    nr_ref_link_dead(1);
    link.drop_per_mille[A_TO_B] = 1000;
    link.drop_per_mille[B_TO_A] = 1000;
    message(qa, qb, WqeWrite, 1500, 1, 1'b1);
    message(qa, qb, WqeSend, 100, 1, 1'b0);
    env.finish("retry exhausted");
    first_psn = int'(qa.sq_psn);
    sends = 0;
    foreach (log.records[i]) begin
      if (log.records[i].direction == A_TO_B && log.records[i].psn == first_psn) sends++;
    end
    $display("[test] PSN %06x sent %0d times with retry count %0d", first_psn, sends, qa.retry);
    if (sends != qa.retry + 1) begin
      fail($sformatf("first packet sent %0d times, expected %0d", sends, qa.retry + 1));
    end
  endtask

  // The second Write carries an rkey whose variant does not match, so both
  // QPs move to Error and everything behind it flushes.
  task automatic test_remote_access_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_wr wr;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    message(qa, qb, WqeWrite, 700, int'(env.rng.range(1, sges)), 1'b1);
    buffer(0, 700, AccLocalWrite, source);
    buffer(1, 700, AccRemoteWrite, target);
    wr = new;
    wr.opcode = WqeWrite;
    wr.flags = WqeFlagSignaled;
    wr.wr_id = 64'hbad0;
    split(wr, source.va, 700, source.key, 1);
    wr.raddr = target.va;
    wr.rkey  = target.key ^ 32'h1;
    env.drivers[0].post_send(qa, wr);
    message(qa, qb, WqeSend, 100, 1, 1'b0);
    env.finish("remote access error");
  endtask

  // ---------------------------------------------------------------------------
  // Read, atomics and their recovery
  // ---------------------------------------------------------------------------

  task automatic test_atomics();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    for (int i = 0; i < 8; i++) message(qa, qb, i % 2 ? WqeCmpSwap : WqeFetchAdd, 8, 1, 1'b1);
    for (int i = 0; i < 4; i++) message(qb, qa, i % 2 ? WqeCmpSwap : WqeFetchAdd, 8, 1, 1'b1);
    env.finish("atomics");
  endtask

  // The first atomic response is dropped. Later responses cover its PSN, so
  // the requester resends it, and the responder must answer the duplicate
  // from the saved value after executing the later atomics.
  task automatic test_atomic_dup_after_later();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges, 7, 7, 14, int'(env.rng.range(4, 16)));
    for (int i = 0; i < 4; i++) message(qa, qb, WqeFetchAdd, 8, 1, 1'b1, 0, 1'b1, 1'b0);
    link.drop_frame(B_TO_A, 1);
    env.drivers[0].ring_sq(qa);
    env.finish("duplicate atomic");
  endtask

  // A read response in the middle of a 20-packet response is dropped
  task automatic test_read_nak_mid_response();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int unsigned mtu;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    mtu = qa.mtu_bytes();
    link.drop_frame(B_TO_A, 7);
    message(qa, qb, WqeRead, 19 * mtu + env.rng.range(1, mtu), int'(env.rng.range(1, sges)), 1'b1);
    message(qa, qb, WqeRead, 700, 1, 1'b1);
    env.finish("read NAK");
  endtask

  // Eight QPs at PMTU 4096 each Read 64 KB from 0x40 past a 4 KB boundary,
  // so every response packet needs two host reads (review case DR-24). Each
  // Read is rung as it is posted.
  task automatic test_dr24_read_posted();
    nr_tb_qp     qa        [8];
    nr_tb_qp     qb        [8];
    nr_tb_buffer remote;
    start_env();
    env.create_cqs(3, 4);
    foreach (qa[i]) pair(qa[i], qb[i], 5, 1'b0, 1, 1'b0);
    foreach (qa[i]) begin
      buffer(1, 65536, AccRemoteRead, remote, qb[i].pd, 1'b0,
             64'h3_0000_0000 + 64'(i) * 64'h2_0000 + 64'h40);
      message(qa[i], qb[i], WqeRead, 65536, 1, 1'b1, 0, 1'b1, 1'b1, null, remote);
    end
    env.finish("DR-24 Read reservation");
  endtask

  // With max_rd_atomic 1 each Read completes while the next one waits on
  // the credit, so a lost wake hangs the QP.
  task automatic test_dr02_credit_wake_race();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    // max_rd_atomic is set on the move to RTS, because RTS to RTS may not
    // change it
    drawn_pair(qa, qb, sges, 7, 7, 14, 1);
    for (int i = 0; i < 12; i++) begin
      message(qa, qb, i % 3 == 2 ? WqeFetchAdd : WqeRead, env.rng.range(1, 3000), 1, i == 11);
    end
    env.finish("credit wake");
  endtask

  // ---------------------------------------------------------------------------
  // Doorbells
  // ---------------------------------------------------------------------------

  // Doorbells arrive one WQE at a time while grants are in flight
  task automatic test_dr01_doorbell_during_grant();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int sges;
    start_env();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges);
    for (int i = 0; i < 40; i++) begin
      message(qa, qb, i % 2 ? WqeWrite : WqeSend, env.rng.range(1, 1200), 1, 1'b1);
      env.drivers[0].engine.wait_cycles(env.rng.range(0, 40));
    end
    env.finish("doorbell during grant");
  endtask

  // ---------------------------------------------------------------------------
  // Backpressure on every interface
  // ---------------------------------------------------------------------------

  // CQs are armed once, so each CQ that receives a CQE must request its
  // vector exactly once, after that CQE.
  task automatic test_backpressure();
    int found;
    int counts[int];
    int unsigned vector;
    longint unsigned cycle;
    start_env();
    env.create_cqs(3, 4);
    for (int e = 0; e < 2; e++) begin
      foreach (env.drivers[e].cqs[cqn])
      env.drivers[e].poll_cq(env.drivers[e].cqs[cqn], found, 1'b1);
    end
    backpressure_traffic();
    for (int e = 0; e < 2; e++) begin
      counts.delete();
      while (engines[e].msix_pop(
          vector, cycle
      )) begin
        if (counts.exists(int'(vector))) counts[int'(vector)]++;
        else counts[int'(vector)] = 1;
      end
      foreach (env.drivers[e].cqs[cqn]) begin
        if ((counts.exists(
                cqn
            ) ? counts[cqn] : 0) != (env.drivers[e].cqs[cqn].seen != 0 ? 1 : 0)) begin
          fail($sformatf(
               "engine %s: CQ %0d with %0d CQEs raised %0d MSI-X requests after one arm",
               engines[e].name,
               cqn,
               env.drivers[e].cqs[cqn].seen,
               counts.exists(
                   cqn
               ) ? counts[cqn] : 0
               ));
        end
      end
      foreach (counts[v]) begin
        if (v != 1000 && !env.drivers[e].cqs.exists(v)) begin
          fail($sformatf("engine %s: MSI-X vector %0d belongs to no CQ or event", engines[e].name, v
               ));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Checks the first-cycle rule of the interface specification on engine A.
  // Edges are counted from the first rising edge after rst_n rises. The
  // internal reset ends at edge 2 and the readies rise after edge 3, so a
  // transfer whose valid is high at edge 4 or later must be taken at the
  // first such edge. The register BFM may hold a channel back by a random
  // delay, so each channel is expected at the later of edge 4 and the first
  // edge at which its valid is high.
  task automatic check_first_cycle();
    localparam int FirstEdge = 4;
    localparam int WatchEdges = 12;
    int edges;
    int ready_edge;
    int read_edge;
    int write_edge;
    int data_edge;
    int read_offer;
    int write_offer;
    int data_offer;
    @(posedge nr_tb_top.u_node_a.rst_n);
    edges = 0;
    ready_edge = 0;
    read_edge = 0;
    write_edge = 0;
    data_edge = 0;
    read_offer = 0;
    write_offer = 0;
    data_offer = 0;
    while (edges < WatchEdges) begin
      @(posedge nr_tb_top.clk);
      edges++;
      if (ready_edge == 0 && nr_tb_top.u_node_a.s_axis_rx_tready) ready_edge = edges;
      if (read_offer == 0 && nr_tb_top.u_node_a.s_axil_arvalid) read_offer = edges;
      if (write_offer == 0 && nr_tb_top.u_node_a.s_axil_awvalid) write_offer = edges;
      if (data_offer == 0 && nr_tb_top.u_node_a.s_axil_wvalid) data_offer = edges;
      if (read_edge == 0 && nr_tb_top.u_node_a.s_axil_arvalid && nr_tb_top.u_node_a.s_axil_arready)
        read_edge = edges;
      if (write_edge == 0 && nr_tb_top.u_node_a.s_axil_awvalid && nr_tb_top.u_node_a.s_axil_awready)
        write_edge = edges;
      if (data_edge == 0 && nr_tb_top.u_node_a.s_axil_wvalid && nr_tb_top.u_node_a.s_axil_wready)
        data_edge = edges;
    end
    $display(
        "[test] after reset: rx_tready at edge %0d, AR offered %0d taken %0d, AW %0d %0d, W %0d %0d",
        ready_edge, read_offer, read_edge, write_offer, write_edge, data_offer, data_edge);
    if (ready_edge != FirstEdge) begin
      fail(
          $sformatf(
          "s_axis_rx_tready first high at edge %0d after reset, expected %0d", ready_edge, FirstEdge
          ));
    end
    if (read_offer == 0 || read_edge != (read_offer > FirstEdge ? read_offer : FirstEdge)) begin
      fail($sformatf(
           "AXI4-Lite read offered at edge %0d and taken at edge %0d after reset",
           read_offer,
           read_edge
           ));
    end
    if (write_offer == 0 || write_edge != (write_offer > FirstEdge ? write_offer : FirstEdge)) begin
      fail($sformatf(
           "AXI4-Lite write address offered at edge %0d and taken at edge %0d after reset",
           write_offer,
           write_edge
           ));
    end
    if (data_offer == 0 || data_edge != (data_offer > FirstEdge ? data_offer : FirstEdge)) begin
      fail($sformatf(
           "AXI4-Lite write data offered at edge %0d and taken at edge %0d after reset",
           data_offer,
           data_edge
           ));
    end
  endtask

  task automatic reset_engine_a();
    logic [31:0] data;
    logic [ 1:0] resp;
    fork
      engines[0].reset(8);
      check_first_cycle();
      begin
        @(negedge nr_tb_top.u_node_a.rst_n);
        engines[0].read32(20'h00000, data, resp);
      end
      begin
        @(negedge nr_tb_top.u_node_a.rst_n);
        engines[0].write32(20'h00008, 32'h5a5a_0001, resp);
      end
    join
    if (data != 32'h4e52_0001) fail($sformatf("ID reads %h after reset", data));
  endtask

  // A fresh driver for engine A after its reset. Memory already handed out
  // stays allocated, and the context images start from a zeroed area.
  task automatic reload_engine_a();
    nr_tb_driver fresh;
    fresh = new(0);
    fresh.heap = env.drivers[0].heap;
    fresh.next_key = env.drivers[0].next_key;
    fresh.ctx_base = fresh.alloc(64'd512 * 65536, 4096);
    env.drivers[0] = fresh;
    fresh.setup();
    fresh.create_cq(3, 10);
    fresh.create_cq(4, 10);
  endtask

  task automatic test_reset_first_cycle();
    nr_tb_qp qa;
    nr_tb_qp qb;
    start_env();
    reset_engine_a();
    // Reset clears the registers and tables, so the driver loads them again
    env.drivers[0].setup();
    env.create_cqs(3, 4);
    pair(qa, qb, 3, 1'b0, 2, 1'b1);
    message(qa, qb, WqeSend, 3000, 2, 1'b1);
    message(qb, qa, WqeWrite, 3000, 2, 1'b1);
    env.finish("after reset");
  endtask

  // B writes to A and A is reset in the middle. B's QP must end with
  // RETRY_EXC_ERR and flushes, a new pair must then run in both directions.
  task automatic test_reset_mid_traffic();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_qp qc;
    nr_tb_qp qd;
    int found;
    start_env();
    env.create_cqs(3, 4);
    pair(qa, qb, 3, 1'b0, 2, 1'b1, 0, 1'b1, 2, 7, 12);
    nr_ref_qp_abort(1, qb.qpn);
    env.drivers[0].check_events = 1'b0;
    for (int i = 0; i < 40; i++) message(qb, qa, WqeWrite, env.rng.range(500, 4000), 2, 1'b1);
    do begin
      env.drivers[1].poll_all(found);
      engines[1].wait_cycles(16);
    end while (env.drivers[1].cqs[3].seen < 3 && engines[1].cycle() < 300000);
    $display("[test] resetting engine a after %0d CQEs on b", env.drivers[1].cqs[3].seen);
    reset_engine_a();
    reload_engine_a();
    pair(qc, qd, 4, 1'b1, 2, 1'b1);
    message(qc, qd, WqeSend, 5000, 2, 1'b1);
    message(qd, qc, WqeWrite, 5000, 2, 1'b1);
    env.finish("reset in traffic");
  endtask

  // ---------------------------------------------------------------------------
  // Performance targets
  // ---------------------------------------------------------------------------

  // Figures are taken at the stream ports of the shipped configuration. A
  // window runs from the first beat of one frame to the first beat of a
  // later one, and holds the payload of the frames that start inside it.
  // Each measuring test prints one line of the form
  //   [perf] <test>: <figure> <unit> (target <value>) window <cycles> cycles
  localparam real BusBytes = 64.0;
  localparam int unsigned SteadyWindowCycles = 20000;
  localparam int unsigned RampCycles = 2000;

  function automatic bit is_write_request(int unsigned opcode);
    return opcode >= 8'h06 && opcode <= 8'h0b;
  endfunction

  function automatic bit is_read_response(int unsigned opcode);
    return opcode >= 8'h0d && opcode <= 8'h10;
  endfunction

  // Payload share of the frames chosen by kind (0 Write requests, 1 Read
  // responses). The window opens at the first frame that starts RampCycles
  // after the first one. It closes at the first frame that starts after half
  // of the QPs have sent their last frame, so that at least half of them
  // have data queued throughout, whatever order the scheduler serves them
  // in. Each QP sends frames_per_qp frames. A resent frame is counted in the
  // payload but not again toward its QP's last frame.
  task automatic steady_share(input string test, input nr_tb_port_log log, input int kind,
                              input int frames_per_qp, input int qps, output real share,
                              output longint unsigned window);
    int unsigned sent_by[int unsigned];
    int unsigned finished;
    int unsigned frames;
    longint unsigned first;
    longint unsigned start;
    longint unsigned stop;
    longint unsigned bytes;
    bit opened;
    bit any;
    nr_tb_frame_info info;
    finished = 0;
    frames = 0;
    opened = 1'b0;
    any = 1'b0;
    bytes = 0;
    first = 0;
    start = 0;
    stop = 0;
    foreach (log.sent[i]) begin
      info = log.sent[i];
      if (kind == 0 ? !is_write_request(info.opcode) : !is_read_response(info.opcode)) continue;
      if (!any) first = info.first_cycle;
      any = 1'b1;
      if (!opened && info.first_cycle >= first + RampCycles) begin
        opened = 1'b1;
        start = info.first_cycle;
      end
      if (opened && 2 * finished >= 32'(qps)) begin
        stop = info.first_cycle;
        break;
      end
      if (opened) begin
        bytes += longint'(info.payload);
        frames++;
      end
      sent_by[info.dest_qpn] = sent_by.exists(info.dest_qpn) ? sent_by[info.dest_qpn] + 1 : 1;
      if (sent_by[info.dest_qpn] == frames_per_qp) finished++;
    end
    window = stop > start ? stop - start : 0;
    share = window != 0 ? real'(bytes) / (BusBytes * real'(window)) : 0.0;
    flow_report(test, start, stop);
    $display("[perf] %s: first frame at cycle %0d, window from %0d to %0d, %0d frames, %0d bytes, %0d of %0d QPs done",
             test, first, start, stop, frames, bytes, finished, qps);
    if (window < SteadyWindowCycles) begin
      fail($sformatf("%s: steady window of %0d cycles is under %0d", test, window,
                     SteadyWindowCycles));
    end
  endtask

  // Source and target buffers of one QP pair
  nr_tb_buffer perf_source[$];
  nr_tb_buffer perf_target[$];

  task automatic perf_pairs(output nr_tb_qp qa[$], output nr_tb_qp qb[$], input int count,
                            input int length, input int target_access, input int timeout = 14);
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer buf_a;
    nr_tb_buffer buf_b;
    qa = {};
    qb = {};
    perf_source = {};
    perf_target = {};
    env.start_posting();
    for (int i = 0; i < count; i++) begin
      pair(a, b, 5, 1'b0, 1, 1'b0, 0, 1'b1, 7, 7, timeout);
      qa.push_back(a);
      qb.push_back(b);
      buffer(0, length, AccLocalWrite, buf_a, 7, 1'b1);
      buffer(1, length, target_access, buf_b, 7, 1'b1);
      perf_source.push_back(buf_a);
      perf_target.push_back(buf_b);
    end
    env.stop_posting();
  endtask

  task automatic report_figure(string test, real value, string unit, string target,
                               longint unsigned window, bit met, string detail = "");
    $display("[perf] %s: %0.2f %s (target %s) window %0d cycles%s %s", test, value, unit, target,
             window, detail, met ? "met" : "missed");
    if (!met) fail($sformatf("%s: %0.2f %s, target %s", test, value, unit, target));
  endtask

  // RDMA Write at PMTU 4096 over 64 QPs, one 64 KB message each by default
  task automatic test_perf_write_4k();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_port_log log;
    real share;
    longint unsigned window;
    int messages;
    int qps;
    start_env();
    env.create_cqs(3, 4);
    messages = int'(plusarg_int("perf_messages", 1));
    qps = int'(plusarg_int("perf_qps", 64));
    perf_pairs(qa, qb, qps, 65536, AccRemoteWrite);
    log = new(0);
    add_port_observer(log);
    for (int m = 0; m < messages; m++) begin
      foreach (qa[i]) begin
        message(qa[i], qb[i], WqeWrite, 65536, 1, m == messages - 1, 0, 1'b1, 1'b0,
                perf_source[i], perf_target[i]);
      end
    end
    flow_start();
    foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);
    env.finish("perf_write_4k");
    steady_share("perf_write_4k", log, 0, messages * 16, qps, share, window);
    report_figure("perf_write_4k", 100.0 * share, "% of bus capacity", "92", window,
                  share >= 0.92);
  endtask

  // 64-byte RDMA Writes over 1,024 QPs. A first round of one signaled Write
  // per QP loads every context and translation, and the measured rounds of
  // one Write per QP start once it has completed. The window holds the
  // middle three quarters of the measured packets. Twelve rounds give a
  // window of about 27,600 cycles at the target rate. By default every
  // round is posted first and each QP's doorbell is rung once, so a QP
  // sends its twelve Writes in one grant. With +perf_spread=1 each Write
  // rings its own doorbell as it is posted, round after round over the
  // QPs, and every eighth Write is signaled.
  localparam int unsigned ContextFetchCounter = 20;

  task automatic test_perf_small_writes();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_port_log log;
    longint unsigned start;
    longint unsigned stop;
    logic [31:0] fetches_before[2];
    logic [31:0] fetches_after[2];
    int measured[$];
    int qps;
    int rounds;
    int first;
    int last;
    bit spread;
    real rate;
    start_env();
    env.create_cqs(3, 4, 12);
    qps = int'(plusarg_int("perf_qps", 1024));
    rounds = int'(plusarg_int("perf_messages", 12));
    spread = plusarg_int("perf_spread", 0) != 0;
    perf_pairs(qa, qb, qps, 64, AccRemoteWrite);
    foreach (qa[i]) begin
      message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b1, perf_source[i], perf_target[i]);
    end
    env.wait_completions("perf_small_writes warm-up");
    foreach (fetches_before[e]) env.drivers[e].read_counter(ContextFetchCounter, fetches_before[e]);
    log = new(0);
    add_port_observer(log);
    if (spread) begin
      flow_start();
      for (int m = 0; m < rounds; m++) begin
        foreach (qa[i]) begin
          message(qa[i], qb[i], WqeWrite, 64, 1, m == rounds - 1 || (m * qps + i) % 8 == 7, 0,
                  1'b1, 1'b1, perf_source[i], perf_target[i]);
        end
      end
    end else begin
      for (int m = 0; m < rounds; m++) begin
        foreach (qa[i]) begin
          message(qa[i], qb[i], WqeWrite, 64, 1, m == rounds - 1, 0, 1'b1, 1'b0, perf_source[i],
                  perf_target[i]);
        end
      end
      flow_start();
      foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);
    end
    env.finish("perf_small_writes");

    // Contexts must stay resident
    foreach (fetches_after[e]) begin
      env.drivers[e].read_counter(ContextFetchCounter, fetches_after[e]);
      if (fetches_after[e] != fetches_before[e]) begin
        fail($sformatf("perf_small_writes: engine %s fetched %0d contexts in the measured rounds",
                       engines[e].name, fetches_after[e] - fetches_before[e]));
      end
    end

    // Packet rate
    foreach (log.sent[i]) if (log.sent[i].opcode == 8'h0a) measured.push_back(i);
    if (measured.size() < 16) fail($sformatf("perf_small_writes: %0d packets seen", measured.size()));
    first = measured[measured.size()/8];
    last = measured[measured.size()-measured.size()/8-1];
    start = log.sent[first].first_cycle;
    stop = log.sent[last].first_cycle;
    rate = real'(stop - start) / real'(measured.size() - 2 * (measured.size() / 8) - 1);
    flow_report("perf_small_writes", start, stop);
    if (stop - start < SteadyWindowCycles) begin
      fail($sformatf("perf_small_writes: steady window of %0d cycles is under %0d", stop - start,
                     SteadyWindowCycles));
    end
    report_figure("perf_small_writes", rate, "cycles per packet", "3", stop - start, rate <= 3.0,
                  $sformatf(" packets %0d", measured.size()));
  endtask

  // The case of the NAK budget: one-packet 4 KB Writes on one QP, each with
  // AckReq, from one page-aligned SGE so that a resend needs one host read.
  // Request PSN lost is dropped once, and the ACKs of the 16 PSNs before it
  // are dropped, so that the NAK acknowledges 16 records. The time runs from
  // the cycle the NAK's last beat is accepted on s_axis_rx to the first beat
  // of the resent frame on m_axis_tx.
  task automatic test_perf_nak_restart();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_port_log log;
    nr_tb_nak_filter filter;
    longint unsigned nak_cycle;
    longint unsigned resent_cycle;
    longint unsigned limit;
    int unsigned lost;
    int unsigned acked_before;
    int unsigned acked_by_nak;
    bit acked_seen;
    start_env();
    env.create_cqs(3, 4);
    pair(qa, qb, 5, 1'b0, 1, 1'b0);
    buffer(0, 4096, AccLocalWrite, source, 7, 1'b1);
    buffer(1, 4096, AccRemoteWrite, target, 7, 1'b1);
    lost = (qa.sq_psn + 24) & 32'h00ff_ffff;
    filter = new(lost, 16);
    link.add_filter(filter);
    log = new(0);
    add_port_observer(log);
    for (int m = 0; m < 48; m++) begin
      message(qa, qb, WqeWrite, 4096, 1, m == 47, 0, 1'b1, 1'b0, source, target);
    end
    flow_start();
    env.drivers[0].ring_sq(qa);
    env.finish("perf_nak_restart");
    if (log.sent.size() != 0) flow_report("perf_nak_restart", log.sent[0].first_cycle, engines[0].cycle());

    nak_cycle = 0;
    acked_seen = 1'b0;
    foreach (log.received[i]) begin
      if (log.received[i].opcode != 8'h11) continue;
      if (log.received[i].syndrome == 8'h60 && log.received[i].psn == lost) begin
        nak_cycle = log.received[i].last_cycle;
        break;
      end
      if (log.received[i].syndrome[7:5] == 3'b000) begin
        acked_before = log.received[i].psn;
        acked_seen = 1'b1;
      end
    end
    resent_cycle = 0;
    foreach (log.sent[i]) begin
      if (nak_cycle != 0 && log.sent[i].first_cycle > nak_cycle && log.sent[i].psn == lost) begin
        resent_cycle = log.sent[i].first_cycle;
        break;
      end
    end
    if (!filter.lost_dropped || nak_cycle == 0 || resent_cycle == 0) begin
      fail($sformatf("perf_nak_restart: no NAK for PSN %h and resend seen", lost));
    end

    // The budget holds for a NAK that acknowledges at most 16 records, and
    // 16 is the case it states, so any other count is not a measurement.
    acked_by_nak = acked_seen ? (lost - 1 - acked_before) & 32'hffffff : 0;
    if (acked_by_nak != 16) begin
      fail($sformatf("perf_nak_restart: the NAK acknowledges %0d records instead of 16",
                     acked_by_nak));
    end
    limit = 200 + plusarg_int("mem_read_latency", 480);
    report_figure("perf_nak_restart", real'(resent_cycle - nak_cycle), "cycles", $sformatf(
                  "%0d", limit), resent_cycle - nak_cycle, resent_cycle - nak_cycle <= limit,
                  $sformatf(" records acknowledged by the NAK %0d", acked_by_nak));
  endtask

  // A resend of short packets: 64 one-packet Writes of 256 bytes on one QP,
  // each from the same page-aligned source so that its resend takes one host
  // read, and request 9 lost once. The NAK restarts the QP at that PSN and
  // the retransmission lane resends the 56 packets from it. The 32 packets of
  // 256 bytes that fill the lane's 8 KB buffer need one host read each, all
  // issued after the restart, so the last of them leaves within the NAK
  // budget plus the wire time of the packets before it.
  task automatic test_perf_resend_burst();
    localparam int unsigned Messages = 64;
    localparam int unsigned Burst = 32;
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_port_log log;
    nr_tb_nak_filter filter;
    longint unsigned nak_cycle;
    longint unsigned resent[Burst];
    longint unsigned limit;
    longint unsigned first_limit;
    longint unsigned frame;
    int unsigned lost;
    int unsigned found;
    int unsigned distance;
    start_env();
    env.create_cqs(3, 4);
    pair(qa, qb, 1, 1'b0, 1, 1'b0);
    buffer(0, 256, AccLocalWrite, source, 7, 1'b1);
    buffer(1, 256, AccRemoteWrite, target, 7, 1'b1);
    lost = (qa.sq_psn + 8) & 32'h00ff_ffff;
    filter = new(lost, 0);
    link.add_filter(filter);
    log = new(0);
    add_port_observer(log);
    for (int m = 0; m < int'(Messages); m++) begin
      message(qa, qb, WqeWrite, 256, 1, m == int'(Messages) - 1, 0, 1'b1, 1'b0, source, target);
    end
    flow_start();
    env.drivers[0].ring_sq(qa);
    env.finish("perf_resend_burst");

    // NAK of the lost PSN, then the first resend of each PSN from it
    nak_cycle = 0;
    foreach (log.received[i]) begin
      if (log.received[i].opcode == 8'h11 && log.received[i].syndrome == 8'h60 &&
          log.received[i].psn == lost) begin
        nak_cycle = log.received[i].last_cycle;
        break;
      end
    end
    foreach (resent[k]) resent[k] = 0;
    found = 0;
    foreach (log.sent[i]) begin
      if (nak_cycle == 0 || log.sent[i].first_cycle <= nak_cycle) continue;
      if (!is_request(log.sent[i].opcode)) continue;
      distance = (log.sent[i].psn - lost) & 32'h00ff_ffff;

      // First sends that leave between the NAK and the restart are not resends
      if (found == 0 && distance != 0) continue;
      if (distance < Burst && resent[distance] == 0) begin
        resent[distance] = log.sent[i].first_cycle;
        found++;
      end
    end
    if (log.sent.size() != 0) flow_report("perf_resend_burst", nak_cycle, engines[0].cycle());
    if (!filter.lost_dropped || nak_cycle == 0 || found != Burst) begin
      fail($sformatf("perf_resend_burst: NAK of PSN %h seen at %0d, %0d of %0d resends seen",
                     lost, nak_cycle, found, Burst));
    end

    // A frame of 256 bytes with its headers, FCS, preamble and gap takes six
    // cycles at the port rate.
    frame = 6;
    first_limit = 200 + plusarg_int("mem_read_latency", 480);
    limit = first_limit + (Burst - 1) * frame;
    report_figure("perf_resend_burst", real'(resent[Burst-1] - nak_cycle), "cycles", $sformatf(
                  "%0d", limit), resent[Burst-1] - nak_cycle, resent[Burst-1] - nak_cycle <= limit,
                  $sformatf(" first resend after %0d cycles", resent[0] - nak_cycle));

    // The NAK budget itself holds for the first resend
    report_figure("perf_resend_burst first resend", real'(resent[0] - nak_cycle), "cycles",
                  $sformatf("%0d", first_limit), resent[0] - nak_cycle,
                  resent[0] - nak_cycle <= first_limit);
  endtask

  // Smallest ACK timeout code whose timeout, as the driver loads the table,
  // is at least the given number of cycles
  function automatic int ack_timeout_code(longint unsigned cycles);
    longint unsigned ticks;
    for (int code = 1; code < 32; code++) begin
      ticks = (64'd1 << code) >> 7;
      if (ticks == 0) ticks = 1;
      if (ticks * plusarg_int("ack_tick", 64) >= cycles) return code;
    end
    return 31;
  endfunction

  // A stated figure, not a target: RDMA Reads of 64 KB at PMTU 4096 over 16
  // QPs, payload of B's read responses as a share of bus capacity. At line
  // rate one 64 KB Read of every QP takes 16 x 1,024 = 16,384 cycles of
  // responses.
  task automatic test_perf_read_64k();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_port_log log;
    real share;
    longint unsigned window;
    longint unsigned round;
    int messages;
    int qps;
    int timeout;
    start_env();
    env.create_cqs(3, 4);
    messages = int'(plusarg_int("perf_messages", 4));
    qps = int'(plusarg_int("perf_qps", 16));

    // The ACK timeout is set as a driver sets it, above the expected
    // response time. Read responses do not restart the timer, and a QP's
    // next Read waits behind one Read of every other QP, so the timeout is
    // twice the line-rate time of that round to leave room for headers,
    // host reads and a responder below line rate.
    round = 64'(qps) * 65536 / 64;
    timeout = ack_timeout_code(2 * round);
    $display("[test] perf_read_64k: ACK timeout code %0d for a round of %0d cycles", timeout,
             round);
    perf_pairs(qa, qb, qps, 65536, AccRemoteRead, timeout);
    log = new(1);
    add_port_observer(log);
    for (int m = 0; m < messages; m++) begin
      foreach (qa[i]) begin
        message(qa[i], qb[i], WqeRead, 65536, 1, m == messages - 1, 0, 1'b1, 1'b0, perf_source[i],
                perf_target[i]);
      end
    end
    flow_start();
    foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);
    env.finish("perf_read_64k");
    steady_share("perf_read_64k", log, 1, messages * 16, qps, share, window);
    $display("[perf] perf_read_64k: %0.2f %% of bus capacity (stated figure, no target) window %0d cycles",
             100.0 * share, window);
  endtask

  // Flow tables of both engines over the 12,000 cycles from the given cycle
  task automatic flow_window(string title, longint unsigned first);
    while (engines[0].cycle() < first) engines[0].wait_cycles(256);
    flow_start();
    engines[0].wait_cycles(12000);
    flow_report(title, first, engines[0].cycle());
  endtask

  // ---------------------------------------------------------------------------
  // Soak
  // ---------------------------------------------------------------------------

  // Sends, Writes, Reads and atomics from A over 64 QPs, in rounds that fit
  // the queues, with the link faults of the plusargs. Each QP keeps its own
  // buffers by role, so that no message reads bytes an earlier message of
  // another role may still be writing.
  task automatic test_soak();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    nr_tb_buffer send_source[$];
    nr_tb_buffer write_target[$];
    nr_tb_buffer read_source[$];
    nr_tb_buffer read_target[$];
    nr_tb_buffer atomic_target[$];
    nr_tb_buffer atomic_result[$];
    nr_tb_buffer receive_target[$];
    nr_tb_buffer buf_x;
    nr_tb_wr rwr;
    longint unsigned receive_id;
    int total;
    int qps;
    int per_round;
    int posted;
    int op;
    int unsigned length;
    int unsigned limit;
    start_env();
    env.create_cqs(3, 4, 12);
    total = int'(plusarg_int("soak_messages", 50000));
    qps = int'(plusarg_int("soak_qps", 64));
    per_round = int'(plusarg_int("soak_round", 16));
    limit = 16384;
    for (int i = 0; i < qps; i++) begin
      pair(a, b, 1 + i % 5, i % 2 == 1, 4, 1'b0);
      qa.push_back(a);
      qb.push_back(b);
      buffer(0, limit, AccLocalWrite, buf_x, 7);
      send_source.push_back(buf_x);
      buffer(1, limit, AccRemoteWrite, buf_x, 7);
      write_target.push_back(buf_x);
      buffer(1, limit, AccRemoteRead, buf_x, 7);
      read_source.push_back(buf_x);
      buffer(0, limit, AccLocalWrite, buf_x, 7);
      read_target.push_back(buf_x);
      buffer(1, 64, AccRemoteAtomic, buf_x, 7, 1'b1);
      atomic_target.push_back(buf_x);
      buffer(0, 64, AccLocalWrite, buf_x, 7, 1'b1);
      atomic_result.push_back(buf_x);
      buffer(1, limit, AccLocalWrite, buf_x, 7);
      receive_target.push_back(buf_x);
    end
    receive_id = 64'hc000_0000_0000_0000;
    posted = 0;
    while (posted < total) begin
      for (int r = 0; r < per_round && posted < total; r++) begin
        foreach (qa[i]) begin
          if (posted >= total) break;
          op = int'(env.rng.below(7));
          length = env.rng.chance(500) ? env.rng.range(1, 512) : env.rng.range(1, limit);
          // Receives come from one buffer per QP, so message() is told
          // not to register a fresh one for each Send
          if (op == WqeSend || op == WqeSendImm || op == WqeWriteImm) begin
            rwr = new;
            rwr.wr_id = receive_id++;
            if (op != WqeWriteImm) begin
              rwr.add_sge(receive_target[i].va, length, receive_target[i].key);
              arm_buffer(receive_target[i], receive_target[i].va, length);
            end
            env.drivers[1].post_recv(qb[i], rwr);
            env.drivers[1].ring_rq(qb[i]);
          end
          case (op)
            WqeSend, WqeSendImm:
            message(qa[i], qb[i], op, length, int'(env.rng.range(1, 4)), env.rng.chance(250), 0,
                    1'b0, 1'b0, send_source[i]);
            WqeWrite, WqeWriteImm:
            message(qa[i], qb[i], op, length, int'(env.rng.range(1, 4)), env.rng.chance(250), 0,
                    1'b0, 1'b0, send_source[i], write_target[i]);
            WqeRead:
            message(qa[i], qb[i], op, length, int'(env.rng.range(1, 4)), env.rng.chance(250), 0,
                    1'b1, 1'b0, read_target[i], read_source[i]);
            default:
            message(qa[i], qb[i], op, 8, 1, env.rng.chance(250), 0, 1'b1, 1'b0, atomic_result[i],
                    atomic_target[i]);
          endcase
          posted++;
        end
      end
      // The last WR of each QP in a round is signaled, so every unsignaled
      // WR before it completes through it
      foreach (qa[i]) begin
        message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0, send_source[i],
                write_target[i]);
        env.drivers[0].ring_sq(qa[i]);
      end
      env.wait_completions("soak");
      $display("[test] soak: %0d of %0d messages complete at cycle %0d", posted, total,
               engines[0].cycle());
    end
    env.finish("soak");
    $display("[test] %s", link.summary());
  endtask

  `include "nr_tb_tests_common.svh"
  `include "nr_tb_tests_read.svh"
  `include "nr_tb_tests_error.svh"
  `include "nr_tb_tests_rnr.svh"
  `include "nr_tb_tests_feature.svh"
  `include "nr_tb_tests_path.svh"
  `include "nr_tb_tests_load.svh"
  `include "nr_tb_tests_order.svh"
  `include "nr_tb_tests_limits.svh"
  `include "nr_tb_tests_checks.svh"
  `include "nr_tb_tests_fence.svh"
  `include "nr_tb_tests_recovery.svh"
  `include "nr_tb_tests_state.svh"
  `include "nr_tb_tests_held.svh"
  `include "nr_tb_tests_perf.svh"
  `include "nr_tb_tests_select.svh"

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------

  initial begin
    string name;
    bit found;
    name = plusarg_string("test", "reset_idle");
    #(ClockPeriodPs / 4);
    $display("[test] %s, seed %0d", name, seed());

    // Every test runs in a fork of its own. Verilator inlines each task at
    // its call, and the fork makes each test a coroutine of its own, which
    // the build spreads over many files. One coroutine of every test took
    // GCC over half an hour even at -O0, in passes that grow faster than
    // the function.
    case (name)
      "reset_idle":                 fork test_reset_idle(); join
      "send_basic":                 fork test_send_basic(); join
      "write_basic":                fork test_write_basic(); join
      "read_basic":                 fork test_read_basic(); join
      "send_imm":                   fork imm_sizes(WqeSendImm); join
      "write_imm":                  fork imm_sizes(WqeWriteImm); join
      "send_write_sweep":           fork test_send_write_sweep(); join
      "loss_random":                fork test_loss_random(); join
      "psn_wrap_mid_message":       fork test_psn_wrap_mid_message(); join
      "write_unaligned_pages":      fork test_write_unaligned_pages(); join
      "rnr_retry":                  fork test_rnr_retry(); join
      "rnr_infinite_modify_error":  fork test_rnr_infinite_modify_error(); join
      "retry_exhausted":            fork test_retry_exhausted(); join
      "remote_access_error":        fork test_remote_access_error(); join
      "atomics":                    fork test_atomics(); join
      "atomic_dup_after_later":     fork test_atomic_dup_after_later(); join
      "read_nak_mid_response":      fork test_read_nak_mid_response(); join
      "dr24_read_posted":           fork test_dr24_read_posted(); join
      "dr02_credit_wake_race":      fork test_dr02_credit_wake_race(); join
      "dr01_doorbell_during_grant": fork test_dr01_doorbell_during_grant(); join
      "backpressure":               fork test_backpressure(); join
      "reset_first_cycle":          fork test_reset_first_cycle(); join
      "reset_mid_traffic":          fork test_reset_mid_traffic(); join
      "perf_write_4k":              fork test_perf_write_4k(); join
      "perf_small_writes":          fork test_perf_small_writes(); join
      "perf_nak_restart":           fork test_perf_nak_restart(); join
      "perf_resend_burst":          fork test_perf_resend_burst(); join
      "perf_read_64k":              fork test_perf_read_64k(); join
      "soak":                       fork test_soak(); join
      default: begin
        run_directed_test(name, found);
        if (!found) fail($sformatf("unknown test %s", name));
      end
    endcase
    pass();
  end

endmodule
