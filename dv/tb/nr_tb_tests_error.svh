// =============================================================================
// nr_tb_tests_error.svh
// Host error responses and local protection errors
// =============================================================================

  // ---------------------------------------------------------------------------
  // Context fetch and writeback
  // ---------------------------------------------------------------------------

  function automatic longint unsigned context_address(int engine, int qpn);
    return env.drivers[engine].ctx_base + 64'd512 * 64'(qpn);
  endfunction

  // The QP is evicted cleanly, its image then reads back with an error. The
  // command that needs it fails, a QP error event is raised, and nothing is
  // flushed.
  task automatic test_ctx_fetch_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int fault;
    int status;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(2, 16)), env.rng.chance(500),
              pick_psn());
    message(qa, qb, WqeWrite, 2000, 2, 1'b1);
    message(qa, qb, WqeSend, 300, 1, 1'b1);
    env.finish("before eviction");

    fill_set(0, qa.qpn);
    fault = host_fault(0, context_address(0, qa.qpn), 256, 1'b1, 1'b0);
    env.drivers[0].modify_qp(qa, 0, QpsRts, status);
    $display("[test] MODIFY_QP of the evicted QP returned status %0d", status);
    expect_fault_hit(0, fault, "context fetch error");
    if (status == StatusOk) fail("a command on a QP whose context fetch failed returned OK");
    nr_ref_expect_event(0, qa.qpn);
    env.finish("context fetch error");
  endtask

  // A writeback that fails keeps the slot resident, so a later move to Error
  // flushes from the on-chip state: WRs that already completed get no
  // flush-error CQE.
  task automatic test_ctx_writeback_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int fault;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(1, 16)), env.rng.chance(500),
              pick_psn());
    for (int i = 0; i < 4; i++) message(qa, qb, i % 2 ? WqeSend : WqeWrite, 700, 1, 1'b1);
    env.finish("before eviction");

    fault = host_fault(0, context_address(0, qa.qpn), 256, 1'b0, 1'b1);
    fill_set(0, qa.qpn);
    engines[0].wait_cycles(2000);
    expect_fault_hit(0, fault, "context writeback error");
    env.drivers[0].to_error(qa);
    env.finish("context writeback error");
  endtask

  // ---------------------------------------------------------------------------
  // Requester host errors
  // ---------------------------------------------------------------------------

  // The fourth WQE cannot be read: it completes with LOC_QP_OP_ERR, the QP
  // moves to Error and the WR behind it flushes.
  task automatic test_wqe_read_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    int fault;
    int stride;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    for (int i = 0; i < 3; i++) message(qa, qb, WqeWrite, env.rng.range(1, 5000), 2, 1'b1);
    env.finish("before the WQE error");
    stride = 64 << qa.sq_log_stride;
    fault = host_fault(0, qa.sq_base + 64'((qa.sq_pi % (1 << qa.sq_log_depth)) * stride), 64'(stride),
                       1'b1, 1'b0);
    message(qa, qb, WqeWrite, 1000, 1, 1'b1, 0, 1'b1, 1'b0);
    message(qa, qb, WqeSend, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("WQE read error");
    expect_fault_hit(0, fault, "WQE read error");
  endtask

  // The source page of the second Write reads back with an error
  task automatic test_gather_read_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    int fault;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    message(qa, qb, WqeWrite, env.rng.range(1, 5000), 2, 1'b1);
    env.finish("before the gather error");
    buffer(0, 6000, AccLocalWrite, source, qa.pd);
    fault = host_fault(0, source.pages[source.pages.size()-1], PageBytes, 1'b1, 1'b0);
    message(qa, qb, WqeWrite, 6000, 1, 1'b1, 0, 1'b1, 1'b0, source);
    message(qa, qb, WqeWrite, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("gather read error");
    expect_fault_hit(0, fault, "gather read error");
  endtask

  // The page table of the source buffer reads back with an error, so its
  // translation fails like a failed lkey check.
  task automatic test_page_table_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    int fault;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    message(qa, qb, WqeWrite, 3000, 2, 1'b1);
    env.finish("before the page-table error");
    buffer(0, 9000, AccLocalWrite, source, qa.pd);
    fault = host_fault(0, source.table_base, 64'(8 * source.pages.size()), 1'b1, 1'b0);
    message(qa, qb, WqeWrite, 9000, 2, 1'b1, 0, 1'b1, 1'b0, source);
    message(qa, qb, WqeSend, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("page-table read error");
    expect_fault_hit(0, fault, "page-table read error");
  endtask

  // A Send whose lkey variant does not match completes with LOC_PROT_ERR and
  // its own wr_id, and the WR behind it flushes.
  task automatic test_lkey_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_wr wr;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    message(qa, qb, WqeSend, 500, 2, 1'b1);
    buffer(0, 800, AccLocalWrite, source, qa.pd);
    wr = new;
    wr.opcode = WqeSend;
    wr.flags = WqeFlagSignaled;
    wr.wr_id = 64'h0bad_1ce0_0000_0001;
    wr.add_sge(source.va, 400, source.key);
    wr.add_sge(source.va + 400, 400, source.key ^ 32'h0000_0080);
    env.drivers[0].post_send(qa, wr);
    message(qa, qb, WqeWrite, 200, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("lkey error");
  endtask

  // ---------------------------------------------------------------------------
  // Responder host errors
  // ---------------------------------------------------------------------------

  // The target page of the second Write returns a write error at the
  // responder: remote-operational NAK, both QPs to Error.
  task automatic test_rsp_write_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer target;
    int fault;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 4, 1'b0, pick_psn());
    message(qa, qb, WqeWrite, env.rng.range(1, 5000), 2, 1'b1);
    env.finish("before the write error");
    buffer(1, 5000, AccRemoteWrite, target, qb.pd);
    fault = host_fault(1, target.pages[0], PageBytes, 1'b0, 1'b1);
    message(qa, qb, WqeWrite, 5000, 2, 1'b1, 0, 1'b1, 1'b0, null, target);
    message(qa, qb, WqeWrite, 100, 1, 1'b1, 0, 1'b1, 1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("responder write error");
    expect_fault_hit(1, fault, "responder write error");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteOperational) == 0)
      fail("no remote-operational NAK on the wire");
  endtask

  // Six one-packet Writes in a row, the first of which gets a write error at
  // the responder. No ACK may cover any of them, so the first completes with
  // REM_OP_ERR and the rest flush.
  task automatic test_dr25_write_error_after_ack();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer target;
    int fault;
    int unsigned first;
    int unsigned offset;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), 1, 1'b0, pick_psn());
    buffer(1, 256, AccRemoteWrite, target, qb.pd);
    fault = host_fault(1, target.pages[0], PageBytes, 1'b0, 1'b1);
    first = qa.sq_psn;
    message(qa, qb, WqeWrite, 256, 1, 1'b1, 0, 1'b1, 1'b0, null, target);
    for (int i = 1; i < 6; i++) message(qa, qb, WqeWrite, env.rng.range(1, 256), 1, 1'b1, 0, 1'b1,
                                         1'b0);
    env.drivers[0].ring_sq(qa);
    env.finish("write error after ACK");
    expect_fault_hit(1, fault, "write error after ACK");
    foreach (wires.frames[i]) begin
      if (wires.frames[i].direction != B_TO_A || int'(wires.frames[i].dest_qpn) != qa.qpn) continue;
      if (wires.frames[i].opcode != OpAck || wires.frames[i].syndrome[6:5] != 2'b00) continue;
      offset = (wires.frames[i].psn - first) & 32'hffffff;
      if (offset < 6) begin
        fail($sformatf("ACK for PSN %06x covers the Write at %06x whose write failed",
                       wires.frames[i].psn, first));
      end
    end
  endtask

  // The third page of the Read's source returns a read error at the
  // responder after earlier responses have left.
  task automatic test_read_response_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    int fault;
    int responses;
    start_wires();
    env.create_cqs(3, 4);
    make_pair(qa, qb, int'(env.rng.range(1, 3)), env.rng.chance(500), 4, 1'b0, pick_psn());
    buffer(1, 5 * 4096, AccRemoteRead, source, qb.pd, 1'b1);
    fault = host_fault(1, source.pages[2], PageBytes, 1'b1, 1'b0);
    message(qa, qb, WqeRead, 5 * 4096, 3, 1'b1, 0, 1'b1, 1'b1, null, source);
    message(qa, qb, WqeWrite, 100, 1, 1'b1);
    env.finish("read response error");
    expect_fault_hit(1, fault, "read response error");
    responses = wires.count(B_TO_A, qa.qpn, OpReadFirst) + wires.count(B_TO_A, qa.qpn, OpReadMiddle);
    if (responses == 0) fail("no read response left before the error");
    if (wires.count_aeth(B_TO_A, qa.qpn, SyndromeNak, NakRemoteOperational) == 0)
      fail("no remote-operational NAK on the wire");
  endtask

  // ---------------------------------------------------------------------------
  // CQE write error
  // ---------------------------------------------------------------------------

  // The first slot of a send CQ returns a write error: a CQ error event for
  // that CQ.
  task automatic test_cqe_write_error();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_cq cq;
    int fault;
    start_wires();
    env.create_cqs(3, 4);
    env.drivers[0].create_cq(9, 4);
    cq = env.drivers[0].cqs[9];
    make_pair(qa, qb, int'(env.rng.range(1, 5)), env.rng.chance(500), int'(env.rng.range(1, 16)), env.rng.chance(500),
              pick_psn(), 7, 7, 14, 8, 16, 1, 9);
    fault = host_fault(0, cq.base, 64, 1'b0, 1'b1);
    nr_ref_cq_drop(0, 9);
    message(qa, qb, WqeWrite, 1500, 1, 1'b1);
    env.finish("CQE write error");
    expect_fault_hit(0, fault, "CQE write error");
    if (!event_seen(0, EventCqError, 9)) fail("no CQ error event for CQ 9");
  endtask
