// =============================================================================
// nr_tb_tests_path.svh
// Path migration, static-rate pacing and SL shares
// =============================================================================

  // ---------------------------------------------------------------------------
  // path_migration
  // ---------------------------------------------------------------------------

  // Drops every frame of A until one leaves with the alternate path's hop
  // limit, which it lets through. The link decides a frame's fate after the
  // observers have seen it.
  class path_gate extends wire_log;
    int unsigned dest_qpn;
    int unsigned hop_limit;
    bit          armed;
    longint unsigned opened_cycle;

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      super.observe(direction, cycle, number, frame);
      if (armed && direction == A_TO_B && frames[$].dest_qpn == dest_qpn &&
          frames[$].hop_limit == hop_limit) begin
        armed = 1'b0;
        opened_cycle = cycle;
        link.drop_per_mille[A_TO_B] = 0;
      end
    endfunction
  endclass

  // The retries of a Write run out on the primary path with migration
  // Armed. The QP loads its alternate path (other GID and IP version, flow
  // label, traffic class, hop limit, SL and static rate), the Write
  // completes over it and path migrated is raised. The peer, Armed too,
  // follows on the migration request. A second run-out without migration
  // armed ends in Error after exactly the programmed retries.
  task automatic test_path_migration();
    nr_tb_qp qa;
    nr_tb_qp qb;
    path_gate gate;
    int first;
    int second;
    int checked;
    start_env();
    gate = new;
    wires = gate;
    link.add_observer(gate);
    env.create_cqs(3, 4);
    qa = env.new_qp(0, int'(next_qpn), 2);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), 2);
    next_qpn++;
    qa.pmtu = int'(env.rng.range(1, 4));
    qa.ipv6 = 1'b0;
    qa.retry = int'(env.rng.range(1, 3));
    qa.timeout = 10;
    qa.sq_psn = pick_psn();
    for (int side = 0; side < 2; side++) begin
      nr_tb_qp qp;
      qp = side == 0 ? qa : qb;
      qp.alt_valid = 1'b1;
      qp.alt_ipv6 = 1'b1;
      qp.alt_sl = int'(env.rng.range(1, 15));
      qp.alt_flow_label = int'(env.rng.range(1, 20'hfffff));
      qp.alt_traffic_class = int'(env.rng.range(1, 255)) & 8'hfc;
      qp.alt_hop_limit = int'(env.rng.range(2, 63));
      qp.alt_static_rate = int'(env.rng.range(0, 3));
    end
    env.connect(qa, qb);
    qa.mig_state = 2;
    qb.mig_state = 2;
    env.drivers[0].modify_ok(qa, AttrAltPath | AttrPathMigState, QpsRts, "alternate path");
    env.drivers[1].modify_ok(qb, AttrAltPath | AttrPathMigState, QpsRts, "alternate path");

    gate.dest_qpn = qb.qpn;
    gate.hop_limit = qa.alt_hop_limit;
    gate.armed = 1'b1;
    link.drop_per_mille[A_TO_B] = 1000;
    first = int'(qa.sq_psn);
    message(qa, qb, WqeWrite, 3 * qa.mtu_bytes() + 17, 2, 1'b1);
    env.finish("path migration");
    if (gate.armed) fail("no frame left on the alternate path");
    if (gate.count(A_TO_B, qb.qpn, -1, first) < qa.retry + 2) begin
      fail($sformatf("first PSN sent %0d times, expected %0d on the primary path and one more",
                     gate.count(A_TO_B, qb.qpn, -1, first), qa.retry + 1));
    end
    if (!event_seen(0, EventPathMigrated, qa.qpn)) fail("no path migrated event on the requester");

    checked = 0;
    foreach (gate.frames[i]) begin
      if (gate.frames[i].direction != A_TO_B || gate.frames[i].dest_qpn != qb.qpn ||
          gate.frames[i].cycle < gate.opened_cycle)
        continue;
      if (!gate.frames[i].ipv6 || gate.frames[i].hop_limit != qa.alt_hop_limit ||
          gate.frames[i].flow_label != qa.alt_flow_label ||
          gate.frames[i].traffic_class != qa.alt_traffic_class ||
          gate.frames[i].dest_ip[0] != 8'hfd || gate.frames[i].source_ip[0] != 8'hfd) begin
        fail($sformatf(
             "frame %0d after migration: IPv%0d hop %0d flow %05x class %02x, alternate path has hop %0d flow %05x class %02x",
             gate.frames[i].number, gate.frames[i].ipv6 ? 6 : 4, gate.frames[i].hop_limit,
             gate.frames[i].flow_label, gate.frames[i].traffic_class, qa.alt_hop_limit,
             qa.alt_flow_label, qa.alt_traffic_class));
      end
      checked++;
    end
    if (checked == 0) fail("no frame seen after migration");
    if (!event_seen(1, EventPathMigrated, qb.qpn))
      fail("the responder did not follow the migration request");

    // Second run-out with the QP now Migrated
    link.drop_per_mille[A_TO_B] = 1000;
    second = int'(qa.sq_psn + 32'(packets_of(3 * qa.mtu_bytes() + 17, qa.mtu_bytes()))) & 24'hffffff;
    nr_ref_fail_wr(0, qa.qpn, int'(qa.sq_pi), WcRetryExcErr, 0);
    message(qa, qb, WqeWrite, 500, 1, 1'b1);
    env.finish("second run-out");
    link.drop_per_mille[A_TO_B] = 0;
    if (gate.count(A_TO_B, qb.qpn, -1, second) != qa.retry + 1) begin
      fail($sformatf("after migration the first PSN was sent %0d times with retry count %0d",
                     gate.count(A_TO_B, qb.qpn, -1, second), qa.retry));
    end
  endtask

  // ---------------------------------------------------------------------------
  // static_rate_pacing
  // ---------------------------------------------------------------------------

  // Frame bytes per cycle of one QP between its first and last frame
  function automatic real wire_rate(int dest_qpn, output longint unsigned first,
                                    output longint unsigned last);
    longint unsigned bytes;
    int count;
    bytes = 0;
    count = 0;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != A_TO_B || int'(wires.frames[i].dest_qpn) != dest_qpn)
        continue;
      if (count == 0) first = wires.frames[i].cycle;
      else bytes += 64'(wires.frames[i].length);
      last = wires.frames[i].cycle;
      count++;
    end
    if (count < 2 || last == first) return 0.0;
    return real'(bytes) / real'(last - first);
  endfunction

  // A paced QP sends at most 64 bytes per RATE_TABLE entry cycles on
  // average. The driver loads entry c with 2c cycles.
  task automatic test_static_rate_pacing();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int code;
    real rate;
    real limit;
    longint unsigned first;
    longint unsigned last;
    start_wires();
    env.create_cqs(3, 4);
    code = int'(env.rng.range(4, 20));
    qa = env.new_qp(0, int'(next_qpn), 1);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), 1);
    next_qpn++;
    qa.pmtu = int'(env.rng.range(3, 5));
    qa.static_rate = code;
    qa.sq_psn = pick_psn();
    env.connect(qa, qb);
    for (int i = 0; i < 4; i++) message(qa, qb, WqeWrite, 32768, 1, i == 3, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("static rate");
    rate = wire_rate(qb.qpn, first, last);
    limit = 64.0 / real'(2 * code);
    $display("[test] rate code %0d: %0.3f bytes per cycle over %0d cycles, limit %0.3f", code,
             rate, last - first, limit);
    if (rate == 0.0) fail("no frames to measure");
    if (rate > 1.05 * limit) begin
      fail($sformatf("paced QP sent %0.3f bytes per cycle, limit %0.3f for rate code %0d", rate,
                     limit, code));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dr27_paced_message
  // ---------------------------------------------------------------------------

  // A paced QP sends a 70,000-byte Write at PMTU 1024 (69 packets) and then
  // a 4 KB Write. The move to SQD comes after the first packet of the long
  // Write, so the QP must finish that message at its rate and stop before
  // the next one. Back in RTS the second Write completes.
  task automatic test_dr27_paced_message();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int code;
    int sent_at_drain;
    int last_opcode;
    real rate;
    real limit;
    longint unsigned start;
    longint unsigned first;
    longint unsigned last;
    start_wires();
    env.create_cqs(3, 4);
    code = int'(env.rng.range(4, 8));
    qa = env.new_qp(0, int'(next_qpn), 2);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), 2);
    next_qpn++;
    qa.pmtu = 3;
    qa.static_rate = code;
    qa.sq_psn = pick_psn();
    env.connect(qa, qb);
    message(qa, qb, WqeWrite, 70000, 2, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, 4096, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    start = engines[0].cycle();
    while (wires.count(A_TO_B, qb.qpn) == 0) begin
      if (engines[0].cycle() - start > 100000) fail("no packet before the move to SQD");
      engines[0].wait_cycles(8);
    end
    env.drivers[0].modify_ok(qa, AttrState, QpsSqd, "SQD");
    if (wires.count(A_TO_B, qb.qpn) >= 69) fail("the long Write ended before the move to SQD");
    start = engines[0].cycle();
    while (!event_seen(0, EventSqDrained, qa.qpn)) begin
      if (engines[0].cycle() - start > 400000) fail("no SQ drained event after the move to SQD");
      engines[0].wait_cycles(64);
      env.drivers[0].drain_events();
    end
    sent_at_drain = wires.count(A_TO_B, qb.qpn);
    rate = wire_rate(qb.qpn, first, last);
    limit = 64.0 / real'(2 * code);
    last_opcode = -1;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction == A_TO_B && int'(wires.frames[i].dest_qpn) == qb.qpn)
        last_opcode = int'(wires.frames[i].opcode);
    end
    $display("[test] rate code %0d: %0d packets at the drain, %0.3f bytes per cycle, limit %0.3f",
             code, sent_at_drain, rate, limit);
    if (sent_at_drain != 69 || last_opcode != 8'h08) begin
      fail($sformatf("SQD drained after %0d packets ending with opcode %02x, not at the end of the 69-packet Write",
                     sent_at_drain, last_opcode));
    end
    if (rate > 1.05 * limit) begin
      fail($sformatf("paced QP sent %0.3f bytes per cycle, limit %0.3f for rate code %0d", rate,
                     limit, code));
    end
    engines[0].wait_cycles(3000);
    if (wires.count(A_TO_B, qb.qpn) != sent_at_drain) fail("packets sent while drained in SQD");
    env.drivers[0].modify_ok(qa, AttrState, QpsRts, "RTS from SQD");
    env.finish("paced message across SQD");
    if (wires.count(A_TO_B, qb.qpn) != 69 + 4) begin
      fail($sformatf("%0d packets in all, expected 73", wires.count(A_TO_B, qb.qpn)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // drr_sl_shares
  // ---------------------------------------------------------------------------

  // Two backlogged QPs on SLs with quanta of 4 KB and 12 KB share a port
  // that the MAC slows to below what either could send alone. Over the time
  // both are sending, the second gets three quarters of the bytes.
  task automatic test_drr_sl_shares();
    nr_tb_qp qa[2];
    nr_tb_qp qb[2];
    longint unsigned first[2];
    longint unsigned last[2];
    longint unsigned start;
    longint unsigned stop;
    longint unsigned bytes[2];
    real share;
    start_wires();
    env.create_cqs(3, 4);
    env.drivers[0].write_reg(RegSlQuantum + 20'd4, 32'd4096);
    env.drivers[0].write_reg(RegSlQuantum + 20'd8, 32'd12288);
    for (int i = 0; i < 2; i++) begin
      qa[i] = env.new_qp(0, int'(next_qpn), 1);
      qb[i] = env.new_qp(1, int'(next_qpn + 16'h1000), 1);
      next_qpn++;
      qa[i].pmtu = 5;
      qa[i].sl = i + 1;
      qa[i].sq_psn = pick_psn();
      env.connect(qa[i], qb[i]);
      for (int m = 0; m < 8; m++) message(qa[i], qb[i], WqeWrite, 65536, 1, m == 7, 0, 1'b1, 1'b0);
    end
    engines[0].mac_set_tx_stall_per_mille(700);
    env.drivers[0].ring_sq(qa[0]);
    env.drivers[0].ring_sq(qa[1]);
    env.finish("SL shares");
    engines[0].mac_set_tx_stall_per_mille(0);
    for (int i = 0; i < 2; i++) void'(wire_rate(qb[i].qpn, first[i], last[i]));
    start = first[0] > first[1] ? first[0] : first[1];
    stop = last[0] < last[1] ? last[0] : last[1];
    for (int i = 0; i < 2; i++) begin
      bytes[i] = 0;
      foreach (wires.frames[k]) begin
        if (wires.frames[k].direction == A_TO_B && int'(wires.frames[k].dest_qpn) == qb[i].qpn &&
            wires.frames[k].cycle > start && wires.frames[k].cycle <= stop)
          bytes[i] += 64'(wires.frames[k].length);
      end
    end
    if (stop <= start || bytes[0] + bytes[1] == 0) fail("the two QPs never sent at the same time");
    share = real'(bytes[1]) / real'(bytes[0] + bytes[1]);
    $display("[test] SL 2 share %0.3f over %0d cycles (%0d and %0d bytes), expected 0.75", share,
             stop - start, bytes[0], bytes[1]);
    if (share < 0.65 || share > 0.85) begin
      fail($sformatf("SL with quantum 12 KB got %0.3f of the bytes beside one of 4 KB", share));
    end
  endtask
