// =============================================================================
// nr_tb_tests_recovery.svh
// Read responder cuts, requester errors and recovery
// =============================================================================

  import "DPI-C" function void nr_ref_flush_wr(
    int engine,
    int qpn,
    int wqe_index
  );

  // ---------------------------------------------------------------------------
  // Port log helpers
  // ---------------------------------------------------------------------------

  // Read responses toward dest_qpn at PSNs first to first + count - 1
  function automatic int read_responses_sent(nr_tb_port_log log, int dest_qpn, int unsigned first,
                                             int unsigned count);
    int total;
    total = 0;
    foreach (log.sent[i]) begin
      if (int'(log.sent[i].dest_qpn) != dest_qpn || !is_read_response(log.sent[i].opcode)) continue;
      if (((log.sent[i].psn - first) & 32'h00ff_ffff) < count) total++;
    end
    return total;
  endfunction

  // Requests toward dest_qpn at or below a PSN sent before, a Read standing
  // for the PSNs of all its responses
  function automatic int resent_requests(nr_tb_port_log log, int dest_qpn, int unsigned mtu);
    nr_tb_frame_info info;
    int unsigned highest;
    int unsigned stop;
    bit started;
    int total;
    started = 1'b0;
    total = 0;
    highest = 0;
    foreach (log.sent[i]) begin
      info = log.sent[i];
      if (int'(info.dest_qpn) != dest_qpn || !is_request(info.opcode)) continue;
      stop = info.psn;
      if (info.opcode == OpReadRequest && info.dma_length > mtu) begin
        stop = (info.psn + (info.dma_length + mtu - 1) / mtu - 1) & 32'h00ff_ffff;
      end
      if (started && !psn_before(highest, info.psn)) total++;
      if (!started || psn_before(highest, stop)) highest = stop;
      started = 1'b1;
    end
    return total;
  endfunction

  task automatic wait_responses(nr_tb_port_log log, int dest_qpn, int unsigned first,
                                int unsigned count, int target, int unsigned limit, string what);
    longint unsigned start;
    start = engines[0].cycle();
    while (read_responses_sent(log, dest_qpn, first, count) < target) begin
      if (engines[0].cycle() - start > 64'(limit)) begin
        fail($sformatf("%s: %0d of %0d responses sent in %0d cycles", what,
                       read_responses_sent(log, dest_qpn, first, count), target, limit));
      end
      engines[0].wait_cycles(8);
    end
  endtask

  // ---------------------------------------------------------------------------
  // read_cut_by_error, read_cut_by_reset
  // ---------------------------------------------------------------------------

  localparam int unsigned CutReadBytes = 1 << 20;
  localparam int unsigned CutQueuedBytes = 65536;
  localparam int CutAfterResponses = 48;
  localparam int unsigned CutWatchCycles = 30000;

  // Ten 4 KB responses fill the 40 KB response payload buffer. Three more
  // are allowed for the frames between that buffer and the port.
  localparam int CutResponseLimit = 13;

  // B answers a 1 MB Read at PMTU 4096 with two 64 KB Reads queued behind it.
  // After 48 responses B's QP moves to Error or Reset, so the rest of the
  // Reads is dropped and DESTROY_QP succeeds. A's QP is moved to Error
  // afterwards and its Reads complete with WR_FLUSH_ERR, or with
  // RETRY_EXC_ERR if the retry count ran out first.
  task automatic read_cut_by_move(int state, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log log;
    nr_tb_buffer source;
    int unsigned total;
    int answered;
    int later_frames;
    int toward_qp;
    int cleared;
    int status;
    longint unsigned moved;
    start_env();
    env.create_cqs(3, 4);
    log = new(1);
    add_port_observer(log);
    make_pair(qa, qb, 5, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16);
    total = 32'(packets_of(CutReadBytes, 4096) + 2 * packets_of(CutQueuedBytes, 4096));

    buffer(1, CutReadBytes, AccRemoteRead, source, qb.pd, 1'b1);
    message(qa, qb, WqeRead, CutReadBytes, 1, 1'b1, 0, 1'b1, 1'b0, null, source);
    for (int i = 0; i < 2; i++) message(qa, qb, WqeRead, CutQueuedBytes, 1, 1'b1, 0, 1'b1, 1'b0);
    nr_ref_qp_abort(0, qa.qpn);
    nr_ref_qp_abort_flush_ok(0, qa.qpn);
    env.drivers[0].ring_sq(qa);

    wait_responses(log, qa.qpn, qa.sq_psn, total, CutAfterResponses, 200000, what);
    if (state == QpsErr) env.drivers[1].to_error(qb);
    else env.drivers[1].modify_ok(qb, AttrState, QpsReset, "Reset");
    moved = engines[0].cycle();
    answered = read_responses_sent(log, qa.qpn, qa.sq_psn, total);
    $display("[test] %s: %0d responses sent when the command returned at cycle %0d", what, answered,
             moved);
    if (answered >= packets_of(CutReadBytes, 4096)) begin
      fail($sformatf("%s: the first Read ended before the move (%0d responses)", what, answered));
    end
    engines[0].wait_cycles(CutWatchCycles);

    // Frames of B after the command, whatever their QPN
    later_frames = 0;
    toward_qp = 0;
    cleared = 0;
    foreach (log.sent[i]) begin
      if (log.sent[i].first_cycle <= moved) continue;
      later_frames++;
      if (int'(log.sent[i].dest_qpn) == qa.qpn) toward_qp++;
      if (log.sent[i].dest_qpn == 0) cleared++;
    end
    $display("[test] %s: %0d frames of B in the %0d cycles after the command, %0d toward QP %h, %0d toward QPN 0",
             what, later_frames, CutWatchCycles, toward_qp, qa.qpn, cleared);
    if (cleared != 0) fail($sformatf("%s: %0d frames toward QPN 0 after the command", what, cleared));
    if (later_frames > CutResponseLimit) begin
      fail($sformatf("%s: %0d frames after the command, at most %0d responses were built", what,
                     later_frames, CutResponseLimit));
    end

    env.drivers[1].destroy_qp(qb, status);
    if (status != StatusOk) begin
      fail($sformatf("%s: DESTROY_QP %h %0d cycles after the move returned status %0d", what,
                     qb.qpn, CutWatchCycles, status));
    end
    env.drivers[0].to_error(qa);
    env.finish(what);
  endtask

  task automatic test_read_cut_by_error();
    read_cut_by_move(QpsErr, "Read cut by Error");
  endtask

  task automatic test_read_cut_by_reset();
    read_cut_by_move(QpsReset, "Read cut by Reset");
  endtask

  // ---------------------------------------------------------------------------
  // read_dup_order
  // ---------------------------------------------------------------------------

  // Keeps the first Read request of engine A toward one QP at one PSN
  class read_request_capture extends nr_tb_frame_observer;
    int unsigned  dest_qpn;
    int unsigned  psn;
    nr_tb_bytes_t raw;
    bit           found;

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      int ip;
      int bth;
      if (found || direction != A_TO_B) return;
      ip = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
      bth = {frame[ip-2], frame[ip-1]} == 16'h0800 ? ip + 4 * int'(frame[ip][3:0]) + 8 : ip + 48;
      if (frame[bth] != OpReadRequest) return;
      if ({frame[bth+5], frame[bth+6], frame[bth+7]} != dest_qpn[23:0]) return;
      if ({frame[bth+9], frame[bth+10], frame[bth+11]} != psn[23:0]) return;
      raw = frame;
      found = 1'b1;
    endfunction
  endclass

  // The same Read request from steps responses further on, with its ICRC
  // computed again
  function automatic nr_tb_bytes_t later_read_request(nr_tb_bytes_t original, int unsigned steps,
                                                      int unsigned mtu);
    nr_tb_bytes_t frame;
    logic [31:0] crc;
    logic [63:0] va;
    logic [31:0] length;
    logic [23:0] psn;
    bit ipv6;
    int ip;
    int bth;
    int size;
    frame = original;
    ip = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
    ipv6 = {frame[ip-2], frame[ip-1]} != 16'h0800;
    bth = ipv6 ? ip + 48 : ip + 4 * int'(frame[ip][3:0]) + 8;
    size = ipv6 ? ip + 40 + int'({frame[ip+4], frame[ip+5]}) : ip + int'({frame[ip+2], frame[ip+3]});
    crc = icrc_of(frame, ip, ipv6, bth, size);
    if ({frame[size-1], frame[size-2], frame[size-3], frame[size-4]} != crc) begin
      fail($sformatf("ICRC of the captured Read request differs from the computed %08x", crc));
    end

    psn = {frame[bth+9], frame[bth+10], frame[bth+11]};
    for (int i = 0; i < 8; i++) va[8*(7-i)+:8] = frame[bth+12+i];
    for (int i = 0; i < 4; i++) length[8*(3-i)+:8] = frame[bth+24+i];
    psn += 24'(steps);
    va += 64'(steps) * 64'(mtu);
    length -= steps * mtu;
    for (int i = 0; i < 3; i++) frame[bth+9+i] = psn[8*(2-i)+:8];
    for (int i = 0; i < 8; i++) frame[bth+12+i] = va[8*(7-i)+:8];
    for (int i = 0; i < 4; i++) frame[bth+24+i] = length[8*(3-i)+:8];
    crc = icrc_of(frame, ip, ipv6, bth, size);
    for (int i = 0; i < 4; i++) frame[size-4+i] = crc[8*i+:8];
    return frame;
  endfunction

  // B's host reads take 1,500 cycles. A sends Read 1 (32 responses at PMTU
  // 256) and Read 2 (8 responses) together. Once B has sent 3 responses of
  // Read 1, a copy of Read 1's request from its PSN + 10 reaches B. B must
  // restart Read 1 there and send Read 2 after it, so no response of Read 1
  // may leave after a response of Read 2 unless A itself asked for Read 1
  // again before it.
  task automatic test_read_dup_order();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log sent_a;
    nr_tb_port_log sent_b;
    read_request_capture capture;
    nr_tb_bytes_t duplicate;
    int unsigned first;
    int unsigned distance;
    int sent_before;
    int second_start;
    longint unsigned injected;
    longint unsigned asked_again;
    start_env();
    env.create_cqs(3, 4);
    sent_a = new(0);
    sent_b = new(1);
    add_port_observer(sent_a);
    add_port_observer(sent_b);
    make_pair(qa, qb, 1, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16);
    engines[1].mem_set_latency(1500, int'(plusarg_int("mem_write_latency", 100)));
    first = qa.sq_psn;
    capture = new;
    capture.dest_qpn = qb.qpn;
    capture.psn = first;
    link.add_observer(capture);

    message(qa, qb, WqeRead, 32 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeRead, 8 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    wait_responses(sent_b, qa.qpn, first, 32, 3, 100000, "Read 1");
    if (!capture.found) fail("Read 1 request not seen on the link");
    duplicate = later_read_request(capture.raw, 10, 256);
    injected = engines[0].cycle();
    sent_before = read_responses_sent(sent_b, qa.qpn, first, 32);
    link.inject(A_TO_B, duplicate, 1'b0, injected);
    $display("[test] duplicate of Read 1 from PSN %06x injected at cycle %0d after %0d responses",
             (first + 10) & 32'h00ff_ffff, injected, sent_before);
    if (sent_before >= 32) fail("Read 1 was answered in full before its duplicate");
    env.finish("duplicate Read order");

    // A's own requests for Read 1 after the injection, if any
    asked_again = 0;
    foreach (sent_a.sent[i]) begin
      if (int'(sent_a.sent[i].dest_qpn) != qb.qpn || sent_a.sent[i].opcode != OpReadRequest) continue;
      if (sent_a.sent[i].first_cycle <= injected) continue;
      if (((sent_a.sent[i].psn - first) & 32'h00ff_ffff) >= 32) continue;
      if (asked_again == 0) asked_again = sent_a.sent[i].first_cycle;
    end

    second_start = -1;
    foreach (sent_b.sent[i]) begin
      if (int'(sent_b.sent[i].dest_qpn) != qa.qpn || !is_read_response(sent_b.sent[i].opcode))
        continue;
      distance = (sent_b.sent[i].psn - first) & 32'h00ff_ffff;
      if (distance >= 32 && distance < 40 && second_start < 0) second_start = i;
      if (distance >= 32 || second_start < 0) continue;
      if (asked_again != 0 && sent_b.sent[i].first_cycle > asked_again) continue;
      fail($sformatf("response of Read 1 at PSN %06x left at cycle %0d after Read 2's response %06x at cycle %0d",
                     sent_b.sent[i].psn, sent_b.sent[i].first_cycle,
                     sent_b.sent[second_start].psn, sent_b.sent[second_start].first_cycle));
      break;
    end
    if (second_start < 0) fail("no response of Read 2 left B");
    $display("[test] A asked for Read 1 again at cycle %0d (0 for never)", asked_again);
  endtask

  // ---------------------------------------------------------------------------
  // place_write_error
  // ---------------------------------------------------------------------------

  // Section 10 gives LOC_QP_OP_ERR for a host error on a placement write
  localparam int PlaceErrorStatus = WcLocQpOpErr;

  // The host answers the placement write of the Read data or of the atomic's
  // original value with SLVERR. The WR completes with an error, the QP moves
  // to Error, and the 64-byte Read behind it is flushed.
  task automatic place_write_round(int opcode, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer target;
    int fault;
    int unsigned length;
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 1, 1'b0, pick_psn());
    length = opcode == WqeRead ? 700 : 8;
    buffer(0, length, AccLocalWrite, target, qa.pd, opcode != WqeRead);
    fault = host_fault(0, target.pages[0], PageBytes, 1'b0, 1'b1);
    nr_ref_fail_wr(0, qa.qpn, int'(qa.sq_pi % 65536), PlaceErrorStatus, 0);
    message(qa, qb, opcode, length, 1, 1'b1, 0, 1'b1, 1'b0, target);
    message(qa, qb, WqeRead, 64, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish(what);
    expect_fault_hit(0, fault, what);
    clear_faults(0);
  endtask

  task automatic test_place_write_error();
    start_env();
    env.create_cqs(3, 4);
    place_write_round(WqeRead, "Read data write error");
    place_write_round(WqeFetchAdd, "Fetch-and-Add result write error");
    place_write_round(WqeCmpSwap, "Compare-and-Swap result write error");
  endtask

  // ---------------------------------------------------------------------------
  // fatal_nak_order
  // ---------------------------------------------------------------------------

  // At PMTU 512 a 1,500-byte Read, a 100-byte Write with an rkey that B
  // refuses, and a Send go out with one doorbell. The Read's last response
  // is lost if B sends it, and B answers the Write with a remote-access NAK at the Write's
  // PSN. The Write completes with REM_ACCESS_ERR, the Read ahead of it, never
  // answered in full, with WR_FLUSH_ERR, and the Send is flushed.
  task automatic test_fatal_nak_order();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_wr wr;
    response_drop filter;
    int unsigned read_psn;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 2, env.rng.chance(500), 1, 1'b0, pick_psn());
    read_psn = qa.sq_psn;
    filter = new;
    filter.qpn = qa.qpn;
    filter.pending[(read_psn + 2) & 32'h00ff_ffff] = 1'b1;
    link.add_filter(filter);

    nr_ref_flush_wr(0, qa.qpn, int'(qa.sq_pi % 65536));
    message(qa, qb, WqeRead, 1500, 1, 1'b1, 0, 1'b1, 1'b0);
    buffer(0, 100, AccLocalWrite, source, qa.pd);
    buffer(1, 100, AccRemoteWrite, target, qb.pd);
    wr = new;
    wr.opcode = WqeWrite;
    wr.flags = WqeFlagSignaled;
    wr.wr_id = 64'h0fa7_0000_0000_0001;
    split(wr, source.va, 100, source.key, 1);
    wr.raddr = target.va;
    wr.rkey = target.key ^ 32'h1;
    env.drivers[0].post_send(qa, wr);
    message(qa, qb, WqeSend, 200, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("fatal NAK behind a Read");

    $display("[test] Read at PSN %06x, its last response %s", read_psn,
             filter.pending.size() == 0 ? "dropped" : "never sent");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteAccess) == 0)
      fail("no remote-access NAK on the wire");
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != B_TO_A || int'(wires.frames[i].dest_qpn) != qa.qpn) continue;
      if (wires.frames[i].opcode != OpAck || wires.frames[i].syndrome[6:5] != SyndromeNak) continue;
      if (wires.frames[i].psn != ((read_psn + 3) & 32'h00ff_ffff)) begin
        fail($sformatf("NAK at PSN %06x, the Write is at %06x", wires.frames[i].psn,
                       (read_psn + 3) & 32'h00ff_ffff));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // resend_gather_error
  // ---------------------------------------------------------------------------

  // A four-packet Send at PMTU 256 and a Write behind it. The Send's fourth
  // packet is lost once, so B NAKs at its PSN when the Write arrives. Only
  // after that packet has left is the source page made to answer reads with
  // SLVERR, so the gather read of the resend fails. The Send completes with
  // LOC_PROT_ERR and the Write is flushed.
  task automatic test_resend_gather_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    int fault;
    int unsigned base;
    longint unsigned start;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, 1, env.rng.chance(500), 1, 1'b0, pick_psn());
    buffer(0, 1024, AccLocalWrite, source, qa.pd, 1'b1);
    base = link.sent[A_TO_B];
    link.drop_frame(A_TO_B, base + 4);
    message(qa, qb, WqeSend, 1024, 1, 1'b1, 0, 1'b1, 1'b0, source);
    message(qa, qb, WqeWrite, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);

    start = engines[0].cycle();
    while (link.sent[A_TO_B] < base + 4) begin
      if (engines[0].cycle() - start > 100000) fail("the Send's fourth packet never left A");
      engines[0].wait_cycles(1);
    end
    fault = host_fault(0, source.pages[0], PageBytes, 1'b1, 1'b0);
    env.finish("gather read error on a resend");
    expect_fault_hit(0, fault, "gather read error on a resend");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakSequence) == 0)
      fail("no sequence-error NAK on the wire");
  endtask

  // ---------------------------------------------------------------------------
  // ack_behind_read_place
  // ---------------------------------------------------------------------------

  // Removes the plain ACKs toward one QP at the listed PSNs, as a responder
  // that coalesces each of them into the next ACK would
  class ack_coalesce extends nr_tb_link_filter;
    int unsigned qpn;
    bit          psns   [int unsigned];
    int unsigned removed;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != B_TO_A || info.dest_qpn != qpn || info.opcode != OpAck) return 1'b0;
      if (info.syndrome[7:5] != 3'b000 || !psns.exists(info.psn)) return 1'b0;
      removed++;
      return 1'b1;
    endfunction
  endclass

  // One QP at PMTU 256 sends groups of a Read of 3 responses, a
  // Fetch-and-Add, a three-packet Write, Reads of 4 and 8 responses and a
  // Send. The Write's own ACK is coalesced into the ACK of the Send, which
  // then arrives while the Reads' responses are still being placed. Nothing
  // is resent and every WR completes with SUCCESS. With duplicates on the
  // link B also acknowledges the duplicate Writes with its newest PSN.
  task automatic ack_round(nr_tb_port_log log, int groups, int dup_per_mille, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    ack_coalesce coalesce;
    int unsigned psn;
    int resent;
    make_pair(qa, qb, 1, 1'b0, 1, 1'b1, pick_psn(), 7, 7, 14, 16, 16);
    coalesce = new;
    coalesce.qpn = qa.qpn;
    link.add_filter(coalesce);
    link.dup_per_mille[A_TO_B] = dup_per_mille;
    link.dup_per_mille[B_TO_A] = dup_per_mille;
    for (int i = 0; i < 2; i++) message(qa, qb, i % 2 ? WqeSend : WqeWrite, 200, 1, 1'b1, 0, 1'b1, 1'b0);
    psn = qa.sq_psn + 2;
    for (int g = 0; g < groups; g++) begin
      message(qa, qb, WqeRead, 3 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qa, qb, WqeFetchAdd, 8, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qa, qb, WqeWrite, 3 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qa, qb, WqeRead, 4 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qa, qb, WqeRead, 8 * 256, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qa, qb, WqeSend, 100, 1, 1'b1, 0, 1'b1, 1'b0);
      coalesce.psns[(psn + 6) & 32'h00ff_ffff] = 1'b1;
      psn += 20;
    end
    env.drivers[0].ring_sq(qa);
    env.finish(what);
    link.dup_per_mille[A_TO_B] = 0;
    link.dup_per_mille[B_TO_A] = 0;
    coalesce.psns.delete();
    resent = resent_requests(log, qb.qpn, 256);
    $display("[test] %s: %0d Write ACKs coalesced, %0d requests resent, %0d restarts in the run so far",
             what, coalesce.removed, resent, retry_check.restarts);
    if (coalesce.removed == 0) fail($sformatf("%s: B sent no ACK at a Write's last PSN", what));
    if (dup_per_mille == 0 && resent != 0) begin
      fail($sformatf("%s: %0d requests resent with no frame lost", what, resent));
    end
  endtask

  task automatic test_ack_behind_read_place();
    nr_tb_port_log log;
    start_env();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    ack_round(log, 4, 0, "ACK behind Read placement");
    ack_round(log, 4, 40, "ACK behind Read placement with duplicates");
    $display("[test] %s", link.summary());
  endtask

  // ---------------------------------------------------------------------------
  // Two-way traffic on six QPs
  // ---------------------------------------------------------------------------

  // Drops a share of the frames of one direction, either its requests or
  // its responses (ACKs, read responses and atomic acknowledges)
  class share_loss extends nr_tb_link_filter;
    nr_tb_direction_e direction;
    bit               requests;
    int unsigned      per_mille;
    int unsigned      dropped;
    nr_tb_random      rng;

    function new(nr_tb_direction_e direction, bit requests, int unsigned per_mille);
      this.direction = direction;
      this.requests = requests;
      this.per_mille = per_mille;
      rng = new("share_loss");
    endfunction

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != this.direction) return 1'b0;
      if (requests ? !is_request(info.opcode) : !is_response(info.opcode)) return 1'b0;
      if (!rng.chance(per_mille)) return 1'b0;
      dropped++;
      return 1'b1;
    endfunction
  endclass

  // Receive drops for lack of buffer room (nr_pkt)
  localparam int unsigned RxRoomDropCounter = 14;

  // Random WRs of every kind both ways on six pairs, every pair with retry
  // count 7, half of the messages up to 512 bytes and half up to 16 KB. The
  // ACK timeout stays at the default, so a QP that hangs is caught by the
  // completion limit and one that restarts without progress by the retry
  // check.
  task automatic six_pair_traffic(int messages);
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int ops[$];
    ops = {WqeSend, WqeWrite, WqeSendImm, WqeWriteImm, WqeRead, WqeFetchAdd, WqeCmpSwap};
    for (int i = 0; i < 6; i++) begin
      make_pair(a, b, 1 + i % 5, i % 2 == 1, 4, 1'b0, pick_psn(), 7, 7, 14, 8, 16);
      qa.push_back(a);
      qb.push_back(b);
    end
    for (int m = 0; m < messages; m++) begin
      foreach (qa[i]) begin
        message(qa[i], qb[i], ops[env.rng.below(ops.size())], traffic_size(),
                int'(env.rng.range(1, 4)), env.rng.chance(500), 0, 1'b1, 1'b0);
        message(qb[i], qa[i], ops[env.rng.below(ops.size())], traffic_size(),
                int'(env.rng.range(1, 4)), env.rng.chance(500), 0, 1'b1, 1'b0);
      end
    end
    foreach (qa[i]) begin
      message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qb[i], qa[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0);
      env.drivers[0].ring_sq(qa[i]);
      env.drivers[1].ring_sq(qb[i]);
    end
  endtask

  function automatic int unsigned traffic_size();
    return env.rng.chance(500) ? env.rng.range(1, 512) : env.rng.range(1, 16384);
  endfunction

  task automatic report_room_drops(string what);
    logic [31:0] drops[2];
    for (int e = 0; e < 2; e++) env.drivers[e].read_counter(RxRoomDropCounter, drops[e]);
    $display("[test] %s: %0d restarts, %0d retry limits reached, COUNTERS[%0d] %0d on A and %0d on B",
             what, retry_check.restarts, retry_check.exhausted, RxRoomDropCounter, drops[0],
             drops[1]);
  endtask

  task automatic lossy_traffic(bit requests, string what);
    share_loss loss;
    start_env();
    env.create_cqs(3, 4);
    loss = new(A_TO_B, requests, int'(plusarg_int("recovery_loss_per_mille", 20)));
    link.add_filter(loss);
    retry_check.answers_kept[requests ? 1 : 0] = 1'b1;
    six_pair_traffic(int'(plusarg_int("recovery_messages", 8)));
    env.finish(what);
    $display("[test] %s: %0d %s of A dropped", what, loss.dropped,
             requests ? "requests" : "answers");
    report_room_drops(what);
    if (loss.dropped == 0) fail($sformatf("%s: no frame was dropped", what));
  endtask

  // A's own answers to B's requests are lost, and nothing else
  task automatic test_ack_past_dropped_read();
    lossy_traffic(1'b0, "A's answers lost");
  endtask

  // A's requests are lost, and nothing else
  task automatic test_request_loss_replay();
    lossy_traffic(1'b1, "A's requests lost");
  endtask

  // A perfect link with legal but unkind host timing on both engines: R held
  // for 2,000 cycles and B for 2,500 in every 20,000, AR, AW and W ready 60 %
  // of the cycles, read data interleaved between IDs, and the MAC's TX held
  // for 3,000 cycles in every 20,000.
  function automatic void unkind_host();
    nr_tb_top.u_node_a.u_mem.set_request_stall_per_mille(400);
    nr_tb_top.u_node_b.u_mem.set_request_stall_per_mille(400);
    nr_tb_top.u_node_a.u_mem.set_interleave(1'b1);
    nr_tb_top.u_node_b.u_mem.set_interleave(1'b1);
    nr_tb_top.u_node_a.u_mem.set_holds(2000, 2500, 20000);
    nr_tb_top.u_node_b.u_mem.set_holds(2000, 2500, 20000);
    nr_tb_top.u_node_a.u_mac.set_tx_hold(3000, 20000);
    nr_tb_top.u_node_b.u_mac.set_tx_hold(3000, 20000);
  endfunction

  task automatic test_unkind_host_timing();
    start_env();
    env.create_cqs(3, 4);
    unkind_host();
    retry_check.answers_kept = '{1'b1, 1'b1};
    six_pair_traffic(int'(plusarg_int("recovery_messages", 8)));
    env.finish("unkind host timing");
    report_room_drops("unkind host timing");
  endtask

  // ---------------------------------------------------------------------------
  // ack_past_room_drop
  // ---------------------------------------------------------------------------

  // Read responses toward a QP at PSNs first to first + count - 1 that
  // reached the receive port of the log's engine
  function automatic int read_responses_received(nr_tb_port_log log, int qpn, int unsigned first,
                                                 int unsigned count);
    int total;
    total = 0;
    foreach (log.received[i]) begin
      if (int'(log.received[i].dest_qpn) != qpn || !is_read_response(log.received[i].opcode))
        continue;
      if (((log.received[i].psn - first) & 32'h00ff_ffff) < count) total++;
    end
    return total;
  endfunction

  // Write responses of a host stay held until released. A host may take as
  // long as it likes, so this is legal, and rows of the RX buffer stay in use.
  function automatic void hold_write_responses(int engine, bit hold);
    int unsigned cycles;
    cycles = hold ? 32'hffff_ffff : 0;
    if (engine == 0) nr_tb_top.u_node_a.u_mem.set_holds(0, cycles, cycles);
    else nr_tb_top.u_node_b.u_mem.set_holds(0, cycles, cycles);
  endfunction

  // Drops the first copy of one request of A toward a QP
  class request_drop_once extends nr_tb_link_filter;
    int unsigned qpn;
    int unsigned psn;
    bit          done;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (done || direction != A_TO_B || info.dest_qpn != qpn || !is_request(info.opcode))
        return 1'b0;
      if (info.psn != psn) return 1'b0;
      done = 1'b1;
      return 1'b1;
    endfunction
  endclass

  localparam int unsigned RoomReadBytes = 8192;

  // At PMTU 4096 one QP of A sends a 144 KB Read (+room_fill_bytes), a Read
  // of 2 responses, an atomic and the later WRs with one doorbell, while the
  // write responses of A's host are held. The first Read's responses take
  // every placement job of A and every row of its RX buffer and answer area,
  // so A drops the second Read's responses for room each time B sends them, while the atomic acknowledge and the ACKs, which take no
  // row, are taken and cover the second Read. The hold ends after hold
  // cycles, fewer than the retry count's worth of ACK timeouts, so every WR
  // must then complete with SUCCESS. A lost request of A is the first copy
  // of the later WR numbered lose (none when negative), and share_loss
  // drops that share of A's requests at random.
  task automatic room_drop_round(int atomic, int later[$], int lose, int unsigned hold,
                                 int unsigned share_loss_per_mille, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log log;
    nr_tb_buffer source;
    request_drop_once lost;
    share_loss loss;
    logic [31:0] drops;
    int unsigned read_psn;
    int unsigned psn;
    int answered;
    int unsigned fill_bytes;
    fill_bytes = int'(plusarg_int("room_fill_bytes", 147456));
    start_env();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    make_pair(qa, qb, 5, env.rng.chance(500), 1, 1'b1, pick_psn(), 7, 7, 14, 8, 16);
    read_psn = (qa.sq_psn + packets_of(fill_bytes, 4096)) & 32'h00ff_ffff;
    psn = read_psn + packets_of(RoomReadBytes, 4096) + 1;
    if (share_loss_per_mille != 0) begin
      loss = new(A_TO_B, 1'b1, share_loss_per_mille);
      link.add_filter(loss);
    end

    buffer(1, fill_bytes, AccRemoteRead, source, qb.pd, 1'b1);
    message(qa, qb, WqeRead, fill_bytes, 1, 1'b1, 0, 1'b1, 1'b0, null, source);
    message(qa, qb, WqeRead, RoomReadBytes, 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, atomic, 8, 1, 1'b1, 0, 1'b1, 1'b0);
    foreach (later[i]) begin
      if (i == lose) begin
        lost = new;
        lost.qpn = qb.qpn;
        lost.psn = psn & 32'h00ff_ffff;
        link.add_filter(lost);
      end
      message(qa, qb, later[i], later[i] == WqeWrite ? 14884 : 100, 1, 1'b1, 0, 1'b1, 1'b0);
      psn += packets_of(later[i] == WqeWrite ? 14884 : 100, 4096);
    end
    hold_write_responses(0, 1'b1);
    env.drivers[0].ring_sq(qa);
    engines[0].wait_cycles(hold);

    // Stimulus reached
    answered = read_responses_received(log, qa.qpn, read_psn, packets_of(RoomReadBytes, 4096));
    env.drivers[0].read_counter(RxRoomDropCounter, drops);
    $display("[test] %s: hold ends at cycle %0d, %0d responses of the Read at PSN %06x received, COUNTERS[%0d] %0d on A",
             what, engines[0].cycle(), answered, read_psn, RxRoomDropCounter, drops);
    hold_write_responses(0, 1'b0);
    if (answered == 0) fail($sformatf("%s: no response of the second Read reached A during the hold", what));
    if (drops == 0) fail($sformatf("%s: A dropped no frame for RX buffer room during the hold", what));
    if (lost != null && !lost.done) fail($sformatf("%s: the chosen request was never sent", what));

    env.finish(what);
    $display("[test] %s: %0d restarts, %0d responses of the Read at PSN %06x received in all",
             what, retry_check.restarts,
             read_responses_received(log, qa.qpn, read_psn, packets_of(RoomReadBytes, 4096)),
             read_psn);
  endtask

  // A Compare and Swap, a Send and a 14,884-byte Write behind the dropped
  // Read, held for 24,000 cycles (under four ACK timeouts)
  task automatic test_ack_past_room_drop();
    room_drop_round(WqeCmpSwap, {WqeSend, WqeWrite}, int'(plusarg_int("room_lose", 0)) - 1,
                    int'(plusarg_int("room_hold", 24000)), 0, "ACK past a Read dropped for room");
  endtask

  // A Fetch and Add and three WRs behind the dropped Read, with 2 % of A's
  // requests lost and the first copy of the last WR lost
  task automatic test_atomic_replay_room_drop();
    room_drop_round(WqeFetchAdd, {WqeSend, WqeWrite, WqeSend},
                    int'(plusarg_int("room_lose", 3)) - 1, int'(plusarg_int("room_hold", 24000)),
                    int'(plusarg_int("room_share_loss", 20)), "atomic replay after a room drop");
  endtask

  // A Fetch and Add, a 14,884-byte Write, a Read and a Send behind the
  // dropped Read on a perfect link. AR, AW and W are ready 60 % of the
  // cycles and read data interleaves on both engines, B's host and both
  // MACs keep the holds of unkind_host_timing, and A's write responses are
  // held as above.
  task automatic test_read_replay_room_drop();
    nr_tb_top.u_node_a.u_mem.set_request_stall_per_mille(400);
    nr_tb_top.u_node_b.u_mem.set_request_stall_per_mille(400);
    nr_tb_top.u_node_a.u_mem.set_interleave(1'b1);
    nr_tb_top.u_node_b.u_mem.set_interleave(1'b1);
    nr_tb_top.u_node_b.u_mem.set_holds(2000, 2500, 20000);
    nr_tb_top.u_node_a.u_mac.set_tx_hold(3000, 20000);
    nr_tb_top.u_node_b.u_mac.set_tx_hold(3000, 20000);
    room_drop_round(WqeFetchAdd, {WqeWrite, WqeRead, WqeSend},
                    int'(plusarg_int("room_lose", 0)) - 1, int'(plusarg_int("room_hold", 24000)),
                    0, "Read replay after a room drop");
  endtask

  // ---------------------------------------------------------------------------
  // Answers dropped for receive buffer room
  // ---------------------------------------------------------------------------

  // Host write responses after 1,100 cycles on both engines unless
  // mem_write_latency says otherwise, a legal host latency. The placement
  // writes then hold receive buffer rows long enough for the engines to drop
  // received frames for room (COUNTERS[14]).
  localparam int unsigned SlowWriteCycles = 1100;

  function automatic void slow_host_writes();
    for (int e = 0; e < 2; e++) begin
      engines[e].mem_set_latency(int'(plusarg_int("mem_read_latency", 480)),
                                 int'(plusarg_int("mem_write_latency", SlowWriteCycles)));
    end
  endfunction

  // The traffic of unkind_host_timing with slow host writes, on a perfect
  // link. Every WR must complete.
  task automatic test_rx_room_host_timing();
    string what;
    what = "room drops, unkind host timing";
    start_env();
    env.create_cqs(3, 4);
    unkind_host();
    slow_host_writes();
    retry_check.answers_kept = '{1'b1, 1'b1};
    six_pair_traffic(int'(plusarg_int("recovery_messages", 8)));
    env.finish(what);
    report_room_drops(what);
  endtask

  // The same host timing with 2 % of A's answers to B's requests lost, so
  // that none of A's requests and none of the answers to them is lost.
  // Every WR must complete.
  task automatic test_rx_room_lost_answers();
    share_loss loss;
    string what;
    what = "room drops, A's answers lost";
    start_env();
    env.create_cqs(3, 4);
    unkind_host();
    slow_host_writes();
    loss = new(A_TO_B, 1'b0, int'(plusarg_int("recovery_loss_per_mille", 20)));
    link.add_filter(loss);
    retry_check.answers_kept[0] = 1'b1;
    six_pair_traffic(int'(plusarg_int("recovery_messages", 8)));
    env.finish(what);
    $display("[test] %s: %0d answers of A dropped", what, loss.dropped);
    report_room_drops(what);
    if (loss.dropped == 0) fail($sformatf("%s: no frame was dropped", what));
  endtask

  // ---------------------------------------------------------------------------
  // Read answers dropped for room on every resend
  // ---------------------------------------------------------------------------

  // Receive drops for the share of the descriptor queue without payload (nr_pkt)
  localparam int unsigned RxShareDropCounter = 15;

  // Both room drop counters of both engines. With +drop_probe the probe's
  // counts must equal them, because both are cleared only by reset.
  task automatic report_room_counters(string what);
    logic [31:0] space;
    logic [31:0] share;
    for (int e = 0; e < 2; e++) begin
      env.drivers[e].read_counter(RxRoomDropCounter, space);
      env.drivers[e].read_counter(RxShareDropCounter, share);
      $display("[test] %s: engine %s COUNTERS[%0d] %0d, COUNTERS[%0d] %0d", what,
               env.drivers[e].name(), RxRoomDropCounter, space, RxShareDropCounter, share);
      foreach (nr_tb_drops_pkg::drop_tallies[t]) begin
        if (nr_tb_drops_pkg::drop_tallies[t].engine != env.drivers[e].name()) continue;
        if (nr_tb_drops_pkg::drop_tallies[t].space_total() != 64'(space) ||
            nr_tb_drops_pkg::drop_tallies[t].share_total() != 64'(share)) begin
          fail($sformatf("%s: drop probe of engine %s counts %0d and %0d, the counters %0d and %0d",
                         what, env.drivers[e].name(),
                         nr_tb_drops_pkg::drop_tallies[t].space_total(),
                         nr_tb_drops_pkg::drop_tallies[t].share_total(), space, share));
        end
      end
    end
  endtask

  // Copies of A's Read requests taken at B's receive port, and the cycles
  // from each to B's first response at or after its PSN on B's transmit
  // port. A copy is a Read request whose PSN lies inside one taken earlier
  // for the same QP. The latest 64 requests of each QP are kept.
  class read_answer_watch extends nr_tb_port_observer;
    typedef struct {
      int unsigned     psn;
      int unsigned     count;
      longint unsigned cycle;
    } read_span_t;

    int unsigned     peer    [int unsigned];
    int unsigned     mtu     [int unsigned];
    read_span_t      asked   [int unsigned][$];
    read_span_t      waiting [int unsigned][$];
    longint unsigned delays  [$];
    int unsigned     requests;
    int unsigned     copies;

    virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                     nr_tb_frame_info info);
      if (engine != 1) return;
      if (!transmit && info.opcode == 8'h0c && peer.exists(info.dest_qpn)) begin
        int unsigned requester;
        read_span_t  span;
        bit          copy;
        requests++;
        requester  = peer[info.dest_qpn];
        span.psn   = info.psn;
        span.count = (info.dma_length + mtu[requester] - 1) / mtu[requester];
        span.cycle = info.last_cycle;
        if (span.count == 0) span.count = 1;
        copy = 1'b0;
        foreach (asked[requester][i]) begin
          if (((span.psn - asked[requester][i].psn) & 32'h00ff_ffff) < asked[requester][i].count)
            copy = 1'b1;
        end
        asked[requester].push_back(span);
        if (asked[requester].size() > 64) void'(asked[requester].pop_front());
        if (copy) begin
          copies++;
          waiting[requester].push_back(span);
        end
      end else if (transmit && info.opcode >= 8'h0d && info.opcode <= 8'h10 &&
                   waiting.exists(info.dest_qpn)) begin
        for (int i = waiting[info.dest_qpn].size() - 1; i >= 0; i--) begin
          read_span_t span;
          span = waiting[info.dest_qpn][i];
          if (((info.psn - span.psn) & 32'h00ff_ffff) >= span.count) continue;
          if (info.first_cycle < span.cycle) continue;
          delays.push_back(info.first_cycle - span.cycle);
          waiting[info.dest_qpn].delete(i);
        end
      end
    endfunction

    function string summary();
      longint unsigned sorted[$];
      sorted = delays;
      sorted.sort();
      if (sorted.size() == 0)
        return $sformatf("B took %0d Read requests of A, %0d of them copies, and answered no copy",
                         requests, copies);
      return $sformatf(
          "B took %0d Read requests of A, %0d of them copies, and sent a response at or after the PSN of %0d copies, after %0d cycles at the median and %0d at most",
          requests, copies, sorted.size(), sorted[sorted.size()/2], sorted[sorted.size()-1]);
    endfunction
  endclass

  // Prints the watch's counts when a run fails
  class read_answer_report extends nr_tb_fail_report;
    read_answer_watch watch;

    virtual function void report();
      $display("[test] %s", watch.summary());
    endfunction
  endclass

  // A's answers and B's Sends share A's receive buffer on a perfect link.
  // Each of room_pairs pairs carries room_sends Sends from B of up to
  // room_send_bytes, and room_requests WRs from A, half of them Reads of
  // more than one response up to room_read_bytes, the rest Sends, Writes
  // and atomics of up to 2,000 bytes, one in eight up to 20,000. A's host
  // answers reads after 40 to 600 cycles and writes after
  // room_write_latency, with the stalls and holds of unkind_host_timing and
  // its write responses held for room_write_hold cycles in every
  // room_hold_period. B's host answers after 40 and 100 cycles, and B's QPs
  // are paced with static rate code room_pace_code, so that B's Sends fill
  // A's buffer while B's transmit port keeps room for its answers. A rings
  // its doorbells room_delay cycles after B, so that the buffer is already
  // full when the first Read is answered. Nothing is lost on the link, so
  // every WR must complete with SUCCESS and no QP may end in RETRY_EXC_ERR.
  //
  // The other knobs default to the form above. room_send_min is the
  // smallest Send of B. With room_peer_mixed a third of B's WRs are Sends,
  // the rest Writes, Reads and atomics of the sizes of A's.
  // room_read_share is the share of Reads in A's WRs (per mille), and a
  // room_read_bytes of 0 draws Reads with the sizes of the other WRs.
  // room_write_jitter adds up to that many cycles to each of A's host
  // writes. With room_ack_cycles_max each pair
  // takes its own ACK timeout code, loaded into the top codes of both timer
  // tables with a duration drawn from room_ack_cycles to room_ack_cycles_max.
  // room_peer_ack_cycles gives B's QPs an ACK timeout of their own.
  // room_rx_idle holds A's receive stream idle in that share of the cycles.
  task automatic test_rx_room_read_resend();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    int ops[$];
    int peer_ops[$];
    int opcode;
    int pairs;
    int sends;
    int requests;
    int timeout;
    int unsigned length;
    int unsigned mtu;
    int unsigned send_bytes;
    int unsigned read_bytes;
    int unsigned send_min;
    int unsigned read_share;
    int unsigned ack_cycles;
    int unsigned ack_cycles_max;
    int unsigned peer_ack_cycles;
    int unsigned tick;
    int unsigned ticks;
    int code;
    bit peer_mixed;
    int pace;
    read_answer_watch watch;
    read_answer_report watch_report;
    string what;
    what = "Read answers dropped for room";
    pace = int'(plusarg_int("room_pace_code", 60));
    pairs = int'(plusarg_int("room_pairs", 12));
    sends = int'(plusarg_int("room_sends", 20));
    requests = int'(plusarg_int("room_requests", 24));
    send_bytes = int'(plusarg_int("room_send_bytes", 8192));
    read_bytes = int'(plusarg_int("room_read_bytes", 16384));
    send_min = int'(plusarg_int("room_send_min", 1));
    read_share = int'(plusarg_int("room_read_share", 500));
    peer_mixed = plusarg_int("room_peer_mixed", 0) != 0;
    ack_cycles = int'(plusarg_int("room_ack_cycles", 2048));
    ack_cycles_max = int'(plusarg_int("room_ack_cycles_max", 0));
    peer_ack_cycles = int'(plusarg_int("room_peer_ack_cycles", 0));
    tick = int'(plusarg_int("ack_tick", 64));

    start_env();
    env.create_cqs(3, 4, 12);

    retry_check.answers_kept = '{1'b1, 1'b1};
    timeout = ack_timeout_code(ack_cycles);

    // Pairs, B's QPs paced
    watch = new;
    add_port_observer(watch);
    watch_report = new;
    watch_report.watch = watch;
    fail_reports.push_back(watch_report);
    for (int i = 0; i < pairs; i++) begin
      a = env.new_qp(0, int'(next_qpn), 4);
      b = env.new_qp(1, int'(next_qpn + 16'h1000), 4);
      next_qpn++;
      a.pmtu = int'(env.rng.range(3, 5));
      a.ipv6 = env.rng.chance(500);
      a.timeout = timeout;
      b.timeout = timeout;

      // Own timeout code of the pair
      if (ack_cycles_max > ack_cycles) begin
        code = 31 - i;
        ticks = (env.rng.range(ack_cycles, ack_cycles_max) + tick - 1) / tick;
        for (int e = 0; e < 2; e++) begin
          env.drivers[e].write_reg(RegAckTimerTable + 20'(4 * code), ticks);
        end
        a.timeout = code;
        b.timeout = code;
        $display("[test] pair %h-%h ACK timeout code %0d, %0d ticks of %0d cycles", a.qpn, b.qpn,
                 code, ticks, tick);
      end
      if (peer_ack_cycles != 0) b.timeout = ack_timeout_code(peer_ack_cycles);
      a.sq_psn = pick_psn();
      b.sq_psn = pick_psn();
      b.static_rate = pace;
      env.connect(a, b);
      watch.peer[b.qpn] = a.qpn;
      watch.mtu[a.qpn] = a.mtu_bytes();
      $display("[test] pair %h-%h PMTU %0d %s SQ PSNs %06x and %06x", a.qpn, b.qpn, a.mtu_bytes(),
               a.ipv6 ? "IPv6" : "IPv4", a.sq_psn, b.sq_psn);
      qa.push_back(a);
      qb.push_back(b);
    end

    // WRs of both engines
    ops = {WqeSend, WqeWrite, WqeFetchAdd, WqeCmpSwap};
    peer_ops = {WqeSend, WqeSend, WqeWrite, WqeRead, WqeFetchAdd, WqeCmpSwap};
    for (int m = 0; m < sends || m < requests; m++) begin
      foreach (qa[i]) begin
        if (m < sends) begin
          opcode = peer_mixed ? peer_ops[env.rng.below(peer_ops.size())] : WqeSend;
          if (opcode == WqeSend) length = env.rng.range(send_min, send_bytes);
          else length = env.rng.chance(125) ? env.rng.range(1, 20000) : env.rng.range(1, 2000);
          message(qb[i], qa[i], opcode, length, int'(env.rng.range(1, 4)), 1'b1, 0, 1'b1, 1'b0);
        end
        if (m >= requests) continue;
        mtu = qa[i].mtu_bytes();
        if (env.rng.chance(read_share)) begin
          opcode = WqeRead;
          if (read_bytes == 0) begin
            length = env.rng.chance(125) ? env.rng.range(1, 20000) : env.rng.range(1, 2000);
          end else begin
            length = env.rng.range(mtu + 1, read_bytes > mtu + 1 ? read_bytes : mtu + 1);
          end
        end else begin
          opcode = ops[env.rng.below(ops.size())];
          length = env.rng.chance(125) ? env.rng.range(1, 20000) : env.rng.range(1, 2000);
        end
        message(qa[i], qb[i], opcode, length, int'(env.rng.range(1, 4)), 1'b1, 0, 1'b1, 1'b0);
      end
    end

    // Unkind host of A, quick host of B
    nr_tb_top.u_node_a.u_mem.set_request_stall_per_mille(400);
    nr_tb_top.u_node_a.u_mem.set_interleave(1'b1);
    nr_tb_top.u_node_a.u_mem.set_holds(2000, int'(plusarg_int("room_write_hold", 5000)),
                                       int'(plusarg_int("room_hold_period", 20000)));
    nr_tb_top.u_node_a.u_mem.set_jitter(560, int'(plusarg_int("room_write_jitter", 0)));
    nr_tb_top.u_node_a.u_mac.set_tx_hold(3000, 20000);
    nr_tb_top.u_node_a.u_mac.set_rx_idle_per_mille(int'(plusarg_int("room_rx_idle", 0)));
    engines[0].mem_set_latency(40, int'(plusarg_int("room_write_latency", 8000)));
    engines[1].mem_set_latency(40, 100);

    // B's Sends first
    foreach (qb[i]) env.drivers[1].ring_sq(qb[i]);
    engines[0].wait_cycles(int'(plusarg_int("room_delay", 4000)));
    foreach (qa[i]) env.drivers[0].ring_sq(qa[i]);

    env.finish(what);
    report_room_drops(what);
    report_room_counters(what);
    $display("[test] %s: %s", what, watch.summary());
  endtask

  // ---------------------------------------------------------------------------
  // Atomic acknowledges lost on the link
  // ---------------------------------------------------------------------------

  // Drops the atomic acknowledge at one PSN toward a QP, its first limit
  // copies, or every copy when limit is negative
  class atomic_answer_drop extends nr_tb_link_filter;
    int unsigned qpn;
    int unsigned psn;
    int          limit;
    int unsigned dropped;
    int unsigned passed;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != B_TO_A || info.dest_qpn != qpn || info.opcode != OpAtomicAck) return 1'b0;
      if (info.psn != psn) return 1'b0;
      if (limit >= 0 && dropped >= limit) begin
        passed++;
        return 1'b0;
      end
      dropped++;
      return 1'b1;
    endfunction
  endclass

  // Plain ACKs toward a QP whose PSN lies past a given PSN
  function automatic int acks_past(int dest_qpn, int unsigned psn);
    int total;
    total = 0;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != B_TO_A || int'(wires.frames[i].dest_qpn) != dest_qpn) continue;
      if (wires.frames[i].opcode != OpAck || wires.frames[i].syndrome[6:5] != 2'b00) continue;
      if (psn_before(psn, wires.frames[i].psn)) total++;
    end
    return total;
  endfunction

  // A Write, an atomic, then a Send, a 14,884-byte Write and a Send on one
  // QP with one doorbell. The atomic acknowledge is lost on its first lost
  // copies, fewer than the retry count, while B acknowledges the later WRs.
  // Each loss costs one restart at the atomic, so the atomic request leaves
  // lost + 1 times, and every WR then completes with the model's result,
  // the atomic executed once.
  task automatic atomic_answer_round(int opcode, string what);
    nr_tb_qp qa;
    nr_tb_qp qb;
    atomic_answer_drop lose;
    int sges;
    int unsigned mtu;
    int unsigned head;
    int sends;
    drawn_pair(qa, qb, sges);
    mtu = qa.mtu_bytes();
    head = env.rng.range(1, 3 * mtu);

    lose = new;
    lose.qpn = qa.qpn;
    lose.psn = (qa.sq_psn + packets_of(head, mtu)) & 32'h00ff_ffff;
    lose.limit = int'(env.rng.range(1, qa.retry - 1));
    link.add_filter(lose);
    $display("[test] %s: atomic at PSN %06x, acknowledge lost %0d times, retry count %0d", what,
             lose.psn, lose.limit, qa.retry);

    message(qa, qb, WqeWrite, head, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, opcode, 8, 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeSend, env.rng.range(1, mtu), 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, 14884, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeSend, env.rng.range(1, mtu), 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish(what);

    sends = wires.count(A_TO_B, qb.qpn, -1, int'(lose.psn));
    $display("[test] %s: atomic sent %0d times, %0d acknowledges lost, %0d passed, %0d ACKs past it",
             what, sends, lose.dropped, lose.passed, acks_past(qa.qpn, lose.psn));
    if (lose.dropped != lose.limit) begin
      fail($sformatf("%s: %0d atomic acknowledges lost, planned %0d", what, lose.dropped,
                     lose.limit));
    end
    if (acks_past(qa.qpn, lose.psn) == 0) fail($sformatf("%s: no ACK past the atomic", what));
    if (sends != lose.limit + 1) begin
      fail($sformatf("%s: atomic sent %0d times with its acknowledge lost %0d times", what, sends,
                     lose.limit));
    end
  endtask

  task automatic test_atomic_answer_lost();
    start_wires();
    env.create_cqs(3, 4);
    atomic_answer_round(WqeFetchAdd, "Fetch and Add answer lost");
    atomic_answer_round(WqeCmpSwap, "Compare and Swap answer lost");
  endtask

  // Sends of an atomic request since the newest plain ACK toward its peer
  // that acknowledged a PSN never acknowledged before. A resend that an
  // earlier ACK past the atomic started and that leaves after that newest
  // ACK is not counted, because its restart was decided before the progress.
  function automatic int sends_since_newest_ack(int dest_qpn, int peer_qpn, int unsigned psn,
                                                int unsigned start_psn);
    int unsigned newest;
    int total;
    bit past;
    bit resent;
    bit early;
    newest = (start_psn - 1) & 32'h00ff_ffff;
    total = 0;
    past = 1'b0;
    resent = 1'b0;
    early = 1'b0;
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction == B_TO_A && int'(wires.frames[i].dest_qpn) == peer_qpn &&
          wires.frames[i].opcode == OpAck && wires.frames[i].syndrome[6:5] == 2'b00) begin
        if (psn_before(newest, wires.frames[i].psn)) begin
          newest = wires.frames[i].psn;
          total = 0;
          early = past && !resent;
        end
        if (!psn_before(wires.frames[i].psn, psn)) past = 1'b1;
      end
      if (wires.frames[i].direction == A_TO_B && int'(wires.frames[i].dest_qpn) == dest_qpn &&
          wires.frames[i].psn == psn) begin
        total++;
        if (past) resent = 1'b1;
      end
    end
    return (early && total > 0) ? total - 1 : total;
  endfunction

  // A Write, a Fetch and Add and three Writes on one QP with a drawn retry
  // count. Every copy of the atomic acknowledge is lost while B acknowledges
  // the later Writes, and the atomic then completes with RETRY_EXC_ERR, the
  // Writes behind it flush, and B executes it once. An ACK past the atomic
  // that acknowledges a PSN never acknowledged before is progress, so the
  // atomic leaves at least retry + 1 times, and at most retry times after the
  // last such ACK, not counting a resend whose restart was decided before it.
  task automatic test_atomic_answer_always_lost();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer local_buffer;
    nr_tb_buffer target;
    nr_tb_wr wr;
    atomic_answer_drop lose;
    int sges;
    int unsigned mtu;
    int unsigned head;
    int atomic_index;
    int sends;
    int late_sends;
    longint unsigned target_addr;
    longint unsigned original;
    longint unsigned result;
    start_wires();
    env.create_cqs(3, 4);
    drawn_pair(qa, qb, sges, int'(env.rng.range(1, 7)));
    mtu = qa.mtu_bytes();
    head = env.rng.range(1, 3 * mtu);

    lose = new;
    lose.qpn = qa.qpn;
    lose.psn = (qa.sq_psn + packets_of(head, mtu)) & 32'h00ff_ffff;
    lose.limit = -1;
    link.add_filter(lose);
    $display("[test] atomic at PSN %06x, every acknowledge lost, retry count %0d", lose.psn,
             qa.retry);

    message(qa, qb, WqeWrite, head, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b1, 1'b0);

    // Fetch and Add with a known add value
    buffer(0, 8, AccLocalWrite, local_buffer, qa.pd, 1'b1);
    buffer(1, 8, AccRemoteAtomic, target, qb.pd, 1'b1);
    target_addr = target.pages[0] + (target.va & 64'hfff);
    original = env.drivers[1].engine.mem_read64(target_addr);
    wr = new;
    wr.opcode = WqeFetchAdd;
    wr.flags = WqeFlagSignaled;
    wr_count++;
    wr.wr_id = {16'(qa.engine), 16'(qa.qpn), 32'(wr_count)};
    split(wr, local_buffer.va, 8, local_buffer.key, 1);
    wr.raddr = target.va;
    wr.rkey = target.key;
    wr.swap_add = env.rng.next();
    atomic_index = int'(qa.sq_pi % 65536);
    env.drivers[0].post_send(qa, wr);

    for (int i = 0; i < 3; i++) begin
      message(qa, qb, WqeWrite, env.rng.range(1, 3 * mtu), int'(env.rng.range(1, sges)), 1'b1, 0,
              1'b1, 1'b0);
    end
    nr_ref_fail_wr(0, qa.qpn, atomic_index, WcRetryExcErr, 0);
    env.drivers[0].ring_sq(qa);
    env.finish("atomic answer always lost");

    sends = wires.count(A_TO_B, qb.qpn, -1, int'(lose.psn));
    late_sends = sends_since_newest_ack(qb.qpn, qa.qpn, lose.psn, qa.sq_psn);
    result = env.drivers[1].engine.mem_read64(target_addr);
    $display("[test] atomic sent %0d times, %0d after the newest ACK, retry count %0d, %0d acknowledges lost, %0d ACKs past it, target %h from %h",
             sends, late_sends, qa.retry, lose.dropped, acks_past(qa.qpn, lose.psn), result,
             original);
    if (acks_past(qa.qpn, lose.psn) == 0) fail("no ACK past the atomic");
    if (lose.dropped != sends) begin
      fail($sformatf("B answered %0d of %0d copies of the atomic", lose.dropped, sends));
    end
    if (sends < qa.retry + 1) begin
      fail($sformatf("atomic sent %0d times with retry count %0d", sends, qa.retry));
    end
    if (late_sends > qa.retry) begin
      fail($sformatf("atomic sent %0d times after the last ACK of a new PSN, retry count %0d",
                     late_sends, qa.retry));
    end
    if (result != original + wr.swap_add) begin
      fail($sformatf("target %h after the run, %h + %h executed once gives %h", result, original,
                     wr.swap_add, original + wr.swap_add));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dereg_during_read_place
  // ---------------------------------------------------------------------------

  // Read responses toward dest_qpn at PSNs first to first + count - 1 that
  // reached the receive port of the log's engine
  function automatic int read_responses_taken(nr_tb_port_log log, int dest_qpn,
                                              int unsigned first, int unsigned count);
    int total;
    total = 0;
    foreach (log.received[i]) begin
      if (int'(log.received[i].dest_qpn) != dest_qpn || !is_read_response(log.received[i].opcode))
        continue;
      if (((log.received[i].psn - first) & 32'h00ff_ffff) < count) total++;
    end
    return total;
  endfunction

  // Bytes of a buffer at an offset, read through its pages
  function automatic nr_tb_bytes_t buffer_bytes(nr_tb_buffer region, int unsigned offset,
                                                int unsigned length);
    nr_tb_bytes_t data;
    longint unsigned at;
    int unsigned piece;
    at = (region.va & 64'hfff) + 64'(offset);
    while (length != 0) begin
      piece = 4096 - int'(at & 64'hfff);
      if (piece > length) piece = length;
      data = {data, engines[region.engine].mem_read(region.pages[at>>12] + (at & 64'hfff), piece)};
      at += 64'(piece);
      length -= piece;
    end
    return data;
  endfunction

  localparam int unsigned LongReadBytes = 256 * 1024;

  // At PMTU 4096 one QP Reads 100 bytes, then 256 KB into a region under one
  // key and 100 bytes behind it with one doorbell. DEREG_MR of that key is
  // issued once 52 to 64 of the 64 responses have reached A's port, plus 0
  // to 400 cycles, so the failed translations fall on the last responses,
  // with the third Read's response placed between them. The 256 KB Read
  // then completes with LOC_PROT_ERR and the third Read with WR_FLUSH_ERR,
  // or both with SUCCESS when every placement came first (interface
  // specification, sections 10 and 11). No byte of the region may change
  // after the DEREG_MR result, and the run must not hang.
  task automatic test_dereg_during_read_place();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_port_log log;
    nr_tb_buffer target;
    nr_tb_buffer source;
    nr_tb_buffer last_local;
    nr_tb_buffer last_source;
    nr_tb_cq cq;
    nr_tb_bytes_t image;
    nr_tb_bytes_t later;
    nr_tb_bytes_t entry;
    int unsigned first;
    int unsigned taken;
    int unsigned delay;
    int statuses[$];
    longint unsigned start;
    longint unsigned issued;
    longint unsigned done;
    start_wires();
    env.create_cqs(3, 4);
    log = new(0);
    add_port_observer(log);
    make_pair(qa, qb, 5, env.rng.chance(500), 1, 1'b1, pick_psn());

    // First Read, completed ahead
    message(qa, qb, WqeRead, 100, 1, 1'b1);
    env.wait_completions("first Read");

    // The 256 KB Read and the one behind it, either of which may end the QP
    first = (qa.sq_psn + 1) & 32'h00ff_ffff;
    buffer(0, LongReadBytes, AccLocalWrite, target, qa.pd);
    buffer(1, LongReadBytes, AccRemoteRead, source, qb.pd);
    buffer(0, 100, AccLocalWrite, last_local, qa.pd);
    buffer(1, 100, AccRemoteRead, last_source, qb.pd);
    message(qa, qb, WqeRead, LongReadBytes, 1, 1'b1, 0, 1'b1, 1'b0, target, source);
    message(qa, qb, WqeRead, 100, 1, 1'b1, 0, 1'b1, 1'b0, last_local, last_source);
    nr_ref_qp_abort_status(0, qa.qpn, WcLocProtErr);
    env.drivers[0].ring_sq(qa);

    // DEREG_MR among the last responses
    taken = env.rng.range(52, 64);
    delay = env.rng.below(401);
    start = engines[0].cycle();
    while (read_responses_taken(log, qa.qpn, first, 64) < int'(taken)) begin
      if (engines[0].cycle() - start > 200000) begin
        fail($sformatf("%0d of %0d responses of the 256 KB Read reached A in 200,000 cycles",
                       read_responses_taken(log, qa.qpn, first, 64), taken));
      end
      engines[0].wait_cycles(4);
    end
    engines[0].wait_cycles(delay);
    issued = engines[0].cycle();
    env.drivers[0].dereg_buffer(target);
    done = engines[0].cycle();
    $display("[test] DEREG_MR %h issued at cycle %0d, %0d cycles after response %0d of 64 reached A, result at cycle %0d",
             target.key, issued, delay, taken, done);
    image = buffer_bytes(target, 0, LongReadBytes);
    env.finish("DEREG_MR while a Read is placed");
    later = buffer_bytes(target, 0, LongReadBytes);
    if (later != image) fail("bytes were placed into the region after DEREG_MR completed");

    // Outcome of the second and third Reads, as the engine wrote them
    cq = env.drivers[0].cqs[3];
    for (int i = 0; i < int'(cq.ci); i++) begin
      entry = engines[0].mem_read(cq.base + 64'(64 * (i % (1 << cq.log_size))), 64);
      if (int'(get_bytes(entry, 16, 3)) == qa.qpn && !entry[61][7]) statuses.push_back(int'(entry[62]));
    end
    $display("[test] CQE statuses of the three Reads: %p", statuses);
    if (statuses.size() != 3) fail($sformatf("%0d send CQEs for three Reads", statuses.size()));
    if (statuses[0] != WcSuccess) fail("the first Read did not complete with SUCCESS");
    if (statuses[1] == WcLocProtErr) begin
      if (statuses[2] != WcWrFlushErr) fail("the Read behind the failed one was not flushed");
    end else if (statuses[1] == WcSuccess) begin
      if (statuses[2] != WcSuccess) fail("the third Read failed after the 256 KB Read succeeded");
      if (image != buffer_bytes(source, 0, LongReadBytes))
        fail("the 256 KB Read completed with SUCCESS but its data differs from the source");
      if (buffer_bytes(last_local, 0, 100) != buffer_bytes(last_source, 0, 100))
        fail("the third Read completed with SUCCESS but its data differs from the source");
      $display("[test] every placement came before DEREG_MR took effect");
    end else begin
      fail($sformatf("the 256 KB Read completed with status %0d", statuses[1]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // dup_read_patch_atomic
  // ---------------------------------------------------------------------------

  // Keeps one to copies_max copies of every Read request of engine A toward
  // one QP, each due at a drawn cycle up to delay_max cycles after the
  // request left, and places them on the link when they are due
  class read_echo extends nr_tb_frame_observer;
    int unsigned     dest_qpn;
    int unsigned     copies_max;
    int unsigned     delay_max;
    int unsigned     echoed;
    nr_tb_bytes_t    copies[$];
    longint unsigned due   [$];
    nr_tb_random     rng;

    function new(int unsigned dest_qpn, int unsigned copies_max, int unsigned delay_max);
      this.dest_qpn = dest_qpn;
      this.copies_max = copies_max;
      this.delay_max = delay_max;
      rng = new("read_echo");
    endfunction

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      int ip;
      int bth;
      int count;
      if (direction != A_TO_B) return;
      ip = {frame[12], frame[13]} == 16'h8100 ? 18 : 14;
      bth = {frame[ip-2], frame[ip-1]} == 16'h0800 ? ip + 4 * int'(frame[ip][3:0]) + 8 : ip + 48;
      if (frame[bth] != OpReadRequest) return;
      if ({frame[bth+5], frame[bth+6], frame[bth+7]} != dest_qpn[23:0]) return;
      count = int'(rng.range(1, copies_max));
      for (int i = 0; i < count; i++) begin
        copies.push_back(frame);
        due.push_back(cycle + 64'(rng.range(1, delay_max)));
      end
    endfunction

    function void send_due(longint unsigned cycle);
      int i;
      i = 0;
      while (i < copies.size()) begin
        if (due[i] > cycle) begin
          i++;
          continue;
        end
        link.inject(A_TO_B, copies[i], 1'b0, cycle);
        copies.delete(i);
        due.delete(i);
        echoed++;
      end
    endfunction
  endclass

  // Random traffic both ways on four pairs at PMTU 256 to 1024. A's first
  // QP sends Reads of up to 12 responses, each of whose requests B receives
  // again one to four times (+echo_copies_max) within 1,500 cycles
  // (+echo_delay_max), besides
  // the link's own drops and copies and the resends of A after gaps in the
  // responses. A's other QPs send Fetch and Add, Compare and Swap, Reads
  // and Writes. Every atomic must be executed exactly once by the host of
  // its responder (requirements, and interface specification, section 9.3),
  // every CQE and both memory images must match the model, and the run
  // must drain.
  task automatic test_dup_read_patch_atomic();
    nr_tb_qp qa[$];
    nr_tb_qp qb[$];
    nr_tb_qp a;
    nr_tb_qp b;
    read_echo echo;
    int ops[$];
    int op;
    int messages;
    longint unsigned posted[2];
    longint unsigned at_start[2];
    longint unsigned executed[2];
    start_env();
    env.create_cqs(3, 4);
    for (int i = 0; i < 4; i++) begin
      make_pair(a, b, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b0, pick_psn(), 7, 7,
                14, 8, 16);
      qa.push_back(a);
      qb.push_back(b);
    end
    echo = new(qb[0].qpn, int'(plusarg_int("echo_copies_max", 4)),
               int'(plusarg_int("echo_delay_max", 1500)));
    link.add_observer(echo);
    fork
      forever begin
        engines[0].wait_cycles(8);
        echo.send_due(engines[0].cycle());
      end
    join_none

    at_start[0] = nr_tb_top.u_node_a.u_mem.atomic_count;
    at_start[1] = nr_tb_top.u_node_b.u_mem.atomic_count;
    posted = '{0, 0};
    ops = {WqeSend, WqeWrite, WqeSendImm, WqeWriteImm, WqeRead, WqeFetchAdd, WqeCmpSwap};
    messages = int'(plusarg_int("recovery_messages", 24));
    for (int m = 0; m < messages; m++) begin
      message(qa[0], qb[0], WqeRead, env.rng.range(1, 12 * qa[0].mtu_bytes()),
              int'(env.rng.range(1, 4)), env.rng.chance(500), 0, 1'b1, 1'b0);
      for (int i = 1; i < 4; i++) begin
        case (env.rng.below(5))
          0, 1: op = WqeFetchAdd;
          2: op = WqeCmpSwap;
          3: op = WqeRead;
          default: op = WqeWrite;
        endcase
        if (op >= WqeCmpSwap) posted[1]++;
        message(qa[i], qb[i], op, env.rng.range(1, 4 * qa[i].mtu_bytes()),
                int'(env.rng.range(1, 4)), env.rng.chance(500), 0, 1'b1, 1'b0);
      end
      foreach (qb[i]) begin
        op = ops[env.rng.below(ops.size())];
        if (op >= WqeCmpSwap) posted[0]++;
        message(qb[i], qa[i], op, traffic_size(), int'(env.rng.range(1, 4)), env.rng.chance(500),
                0, 1'b1, 1'b0);
      end
    end
    foreach (qa[i]) begin
      message(qa[i], qb[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0);
      message(qb[i], qa[i], WqeWrite, 64, 1, 1'b1, 0, 1'b1, 1'b0);
      env.drivers[0].ring_sq(qa[i]);
      env.drivers[1].ring_sq(qb[i]);
    end
    env.finish("duplicate Reads beside atomics");

    executed[0] = nr_tb_top.u_node_a.u_mem.atomic_count - at_start[0];
    executed[1] = nr_tb_top.u_node_b.u_mem.atomic_count - at_start[1];
    $display("[test] %0d Read request copies sent again, %s", echo.echoed, link.summary());
    for (int e = 0; e < 2; e++) begin
      $display("[test] host of engine %s executed %0d atomics for %0d posted by its peer",
               engines[e].name, executed[e], posted[e]);
      if (executed[e] != posted[e]) begin
        fail($sformatf("host of engine %s executed %0d atomics for %0d posted by its peer",
                       engines[e].name, executed[e], posted[e]));
      end
    end
    if (echo.echoed == 0) fail("no Read request was sent again");
  endtask
