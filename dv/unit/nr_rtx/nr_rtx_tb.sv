// =============================================================================
// nr_rtx_tb.sv
// Tracker testbench with directed retry and completion cases
// =============================================================================

module nr_rtx_tb;
  import nr_pkg::*;

  localparam nr_cfg_t Cfg = NR_CFG_REDUCED;
  localparam int unsigned Settle = 120;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned errors;
  int unsigned checks;
  longint cycle;

  nr_unit_clock #(
      .Bench  ("nr_rtx_tb"),
      .Timeout(500_000)
  ) u_clock (
      .clk(clk)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                              slice_req_valid;
  logic                                              slice_req_ready;
  nr_slice_req_t                                     slice_req;
  logic                                              slice_rsp_valid;
  nr_slice_rsp_t                                     slice_rsp;
  logic                                              rx_rsp_valid;
  logic                                              rx_rsp_ready;
  nr_rx_slot_desc_t                                  rx_rsp;
  logic                                              rec_alloc_valid;
  logic                                              rec_alloc_ready;
  nr_rec_hdr_t                                       rec_alloc;
  logic                                              sge_wr_valid;
  logic                                              sge_wr_ready;
  nr_sge_beat_t                                      sge_wr;
  logic                                              rec_alloc_rsp_valid;
  logic                                              rec_alloc_rsp_ready;
  nr_rec_alloc_rsp_t                                 rec_alloc_rsp;
  logic                                              rec_rd_valid;
  logic                                              rec_rd_ready;
  nr_rec_rd_req_t                                    rec_rd;
  logic                                              rec_rd_rsp_valid;
  logic                                              rec_rd_rsp_ready;
  nr_rec_rd_rsp_t                                    rec_rd_rsp;
  logic                                              rec_sge_valid;
  logic                                              rec_sge_ready;
  nr_sge_beat_t                                      rec_sge;
  logic                                              restart_valid;
  logic                                              restart_ready;
  nr_restart_t                                       restart;
  logic                                              sent_valid;
  logic                                              sent_ready;
  nr_sent_t                                          sent;
  logic                                              una_valid;
  nr_una_t                                           una;
  logic                                              wake_valid;
  logic                                              wake_ready;
  nr_wake_t                                          wake;
  logic                                              tmr_req_valid;
  logic                                              tmr_req_ready;
  nr_tmr_req_t                                       tmr_req;
  logic                                              tmr_expiry_valid;
  logic                                              tmr_expiry_ready;
  nr_tmr_expiry_t                                    tmr_expiry;
  nr_answer_count_t                                  answers_stored;
  nr_answer_count_t                                  answers_acted;
  logic                                              place_xlat_req_valid;
  nr_xlat_req_t                                      place_xlat_req;
  logic                                              place_xlat_rsp_ready;
  logic                                              place_wr_req_valid;
  nr_dma_wr_req_t                                    place_wr_req;
  logic                                              xlat_req_ready;
  logic                                              xlat_rsp_valid;
  nr_xlat_rsp_t                                      xlat_rsp;
  logic                                              wr_req_ready;
  logic                                              wr_data_valid;
  logic                                              wr_data_ready;
  nr_dma_wr_data_t                                   wr_data;
  logic                                              wr_done_valid;
  nr_dma_wr_done_t                                   wr_done;
  logic                                              wr_read_valid;
  logic                                              rxb_free_valid;
  logic                                              rxb_free_ready;
  nr_rxb_span_t                                      rxb_free;
  logic                                              cq_valid;
  logic                                              cq_ready;
  nr_cq_req_t                                        cq;
  logic                                              uevent_valid;
  logic                                              uevent_ready;
  nr_uevent_t                                        uevent;
  logic              [Cfg.num_slots-1:0]             hold;
  logic              [  CNT_RTX_NUM-1:0][STAT_W-1:0] counters;

  nr_rtx #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready),
      .slice_req           (slice_req),
      .slice_rsp_valid     (slice_rsp_valid),
      .slice_rsp           (slice_rsp),
      .rx_rsp_valid        (rx_rsp_valid),
      .rx_rsp_ready        (rx_rsp_ready),
      .rx_rsp              (rx_rsp),
      .rec_alloc_valid     (rec_alloc_valid),
      .rec_alloc_ready     (rec_alloc_ready),
      .rec_alloc           (rec_alloc),
      .sge_wr_valid        (sge_wr_valid),
      .sge_wr_ready        (sge_wr_ready),
      .sge_wr              (sge_wr),
      .rec_alloc_rsp_valid (rec_alloc_rsp_valid),
      .rec_alloc_rsp_ready (rec_alloc_rsp_ready),
      .rec_alloc_rsp       (rec_alloc_rsp),
      .rec_rd_valid        (rec_rd_valid),
      .rec_rd_ready        (rec_rd_ready),
      .rec_rd              (rec_rd),
      .rec_rd_rsp_valid    (rec_rd_rsp_valid),
      .rec_rd_rsp_ready    (rec_rd_rsp_ready),
      .rec_rd_rsp          (rec_rd_rsp),
      .rec_sge_valid       (rec_sge_valid),
      .rec_sge_ready       (rec_sge_ready),
      .rec_sge             (rec_sge),
      .restart_valid       (restart_valid),
      .restart_ready       (restart_ready),
      .restart             (restart),
      .sent_valid          (sent_valid),
      .sent_ready          (sent_ready),
      .sent                (sent),
      .una_valid           (una_valid),
      .una                 (una),
      .wake_valid          (wake_valid),
      .wake_ready          (wake_ready),
      .wake                (wake),
      .tmr_req_valid       (tmr_req_valid),
      .tmr_req_ready       (tmr_req_ready),
      .tmr_req             (tmr_req),
      .tmr_expiry_valid    (tmr_expiry_valid),
      .tmr_expiry_ready    (tmr_expiry_ready),
      .tmr_expiry          (tmr_expiry),
      .answers_stored      (answers_stored),
      .answers_dropped     ('0),
      .answers_acted       (answers_acted),
      .place_xlat_req_valid(place_xlat_req_valid),
      .place_xlat_req_ready(xlat_req_ready),
      .place_xlat_req      (place_xlat_req),
      .place_xlat_rsp_valid(xlat_rsp_valid),
      .place_xlat_rsp_ready(place_xlat_rsp_ready),
      .place_xlat_rsp      (xlat_rsp),
      .place_wr_req_valid  (place_wr_req_valid),
      .place_wr_req_ready  (wr_req_ready),
      .place_wr_req        (place_wr_req),
      .place_wr_data_valid (wr_data_valid),
      .place_wr_data_ready (wr_data_ready),
      .place_wr_data       (wr_data),
      .place_wr_done_valid (wr_done_valid),
      .place_wr_done       (wr_done),
      .place_wr_read_valid (wr_read_valid),
      .rxb_free_valid      (rxb_free_valid),
      .rxb_free_ready      (rxb_free_ready),
      .rxb_free            (rxb_free),
      .cq_valid            (cq_valid),
      .cq_ready            (cq_ready),
      .cq                  (cq),
      .uevent_valid        (uevent_valid),
      .uevent_ready        (uevent_ready),
      .uevent              (uevent),
      .hold                (hold),
      .counters            (counters)
  );

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------

  nr_cq_req_t        seen_cq         [$];
  nr_wake_t          seen_wake       [$];
  nr_restart_t       seen_restart    [$];
  nr_tmr_req_t       seen_tmr        [$];
  nr_uevent_t        seen_uevent     [$];
  int unsigned       flush_done_seen;
  int unsigned       flush_done_owed;
  nr_rec_alloc_rsp_t seen_rsp        [$];
  nr_rxb_span_t      seen_rxb        [$];
  nr_slice_rsp_t     seen_slice      [$];
  int unsigned       stall_percent;
  logic              xlat_refuse;
  int unsigned       rng;
  bit                verbose;
  bit                tmr_block;
  bit                rsp_block;
  bit                restart_block;
  bit                xlat_hold;
  bit                writes_slow;
  bit                writes_fail;
  bit                writes_held;
  bit                sges_held;
  int unsigned       packet_bytes;
  int unsigned       rate_cycles     [2];
  nr_mtu_e           mtu_code;
  nr_restart_t       walk_queue      [$];
  int unsigned       tmr_handshakes;

  function automatic int unsigned next_random();
    return nr_unit_pkg::lcg(rng);
  endfunction

  function automatic logic pick_ready();
    return (next_random() % 100) >= stall_percent;
  endfunction

  // Readies are set at the negedge, and a handshake seen there takes
  // place at the next posedge.
  always @(negedge clk) begin
    cq_ready            = pick_ready();
    wake_ready          = pick_ready();
    restart_ready       = pick_ready() && !restart_block;
    tmr_req_ready       = pick_ready() && !tmr_block;
    uevent_ready        = pick_ready();
    rec_alloc_rsp_ready = pick_ready() && !rsp_block;
    rxb_free_ready      = pick_ready();
    rec_rd_rsp_ready    = pick_ready();
    rec_sge_ready       = pick_ready();
    if (rst_n) begin
      if (cq_valid && cq_ready) seen_cq.push_back(cq);
      if (wake_valid && wake_ready) seen_wake.push_back(wake);
      if (restart_valid && restart_ready) begin
        seen_restart.push_back(restart);
        if (restart.kind == RESTART_GO_BACK) walk_queue.push_back(restart);
      end
      if (tmr_req_valid && tmr_req_ready) begin
        seen_tmr.push_back(tmr_req);
        tmr_handshakes++;
      end
      // Flush done events are counted against the moves to Error
      if (uevent_valid && uevent_ready) begin
        if (uevent.kind == UEV_FLUSH_DONE) flush_done_seen++;
        else seen_uevent.push_back(uevent);
      end
      if (rec_alloc_rsp_valid && rec_alloc_rsp_ready) seen_rsp.push_back(rec_alloc_rsp);
      if (rxb_free_valid && rxb_free_ready) seen_rxb.push_back(rxb_free);
      if (slice_rsp_valid) seen_slice.push_back(slice_rsp);
    end
  end

  // ---------------------------------------------------------------------------
  // Translation and DMA models
  // ---------------------------------------------------------------------------

  function automatic nr_data_t keep_mask(nr_keep_t keep);
    nr_data_t mask;
    for (int index = 0; index < BYTES_W; index++) mask[8*index+:8] = {8{keep[index]}};
    return mask;
  endfunction

  // Translation is the identity, cut at 4 KB boundaries. Host writes
  // complete in order after a random delay.
  nr_xlat_req_t    expected_xlat  [$];
  nr_dma_wr_req_t  expected_wr    [$];
  nr_dma_wr_data_t expected_data  [$];
  nr_xlat_rsp_t    pieces         [$];
  longint          done_due       [$];
  longint          read_due       [$];
  logic            done_error     [$];
  logic            xlat_rsp_fired;
  logic            wr_req_fired;
  int unsigned     writes_seen;

  // Write requests depend on the pieces driven at the negedge, so they are
  // checked at the edge.
  always @(posedge clk) begin
    xlat_rsp_fired <= xlat_rsp_valid && place_xlat_rsp_ready;
    if (rst_n && wr_data_valid && wr_data_ready) begin
      if (expected_data.size() == 0) begin
        fail("unexpected inline write data");
      end else begin
        nr_dma_wr_data_t want;
        want = expected_data.pop_front();
        check(wr_data.keep == want.keep && wr_data.last && (wr_data.data & keep_mask(want.keep
              )) == (want.data & keep_mask(want.keep)), $sformatf(
              "inline data %0h keep %0h, expected %0h keep %0h",
              wr_data.data[63:0],
              wr_data.keep,
              want.data[63:0],
              want.keep
              ));
      end
    end
    wr_req_fired <= place_wr_req_valid && wr_req_ready;
    if (rst_n && place_wr_req_valid && wr_req_ready) begin
      if (expected_wr.size() == 0) begin
        fail("unexpected placement write");
      end else begin
        nr_dma_wr_req_t want;
        want = expected_wr.pop_front();
        check(
            place_wr_req.addr == want.addr && place_wr_req.len == want.len &&
              place_wr_req.from_rxb == want.from_rxb && place_wr_req.rxb_addr == want.rxb_addr,
            $sformatf(
            "placement write %0h+%0d from %0h, expected %0h+%0d from %0h",
            place_wr_req.addr,
            place_wr_req.len,
            place_wr_req.rxb_addr,
            want.addr,
            want.len,
            want.rxb_addr
            ));
      end
    end
  end

  always @(negedge clk) begin
    // A held translation unit takes no request while an answer waits
    xlat_req_ready = pick_ready() && !(xlat_hold && pieces.size() > 0);
    wr_data_ready  = pick_ready();
    wr_req_ready   = pick_ready();
    if (rst_n && place_xlat_req_valid && xlat_req_ready) begin
      nr_xlat_req_t want;
      logic [63:0] va;
      logic [31:0] left;
      if (expected_xlat.size() == 0) begin
        fail("unexpected translation request");
      end else begin
        want = expected_xlat.pop_front();
        check(
            place_xlat_req.key == want.key && place_xlat_req.pd == want.pd &&
              place_xlat_req.va == want.va && place_xlat_req.len == want.len &&
              place_xlat_req.access[ACC_LOCAL_WRITE],
            $sformatf(
            "translation va %0h len %0d, expected va %0h len %0d",
            place_xlat_req.va,
            place_xlat_req.len,
            want.va,
            want.len
            ));
      end
      va   = place_xlat_req.va;
      left = place_xlat_req.len;
      while (left != 0) begin
        nr_xlat_rsp_t piece;
        logic [31:0] size;
        size = 32'd4096 - 32'(va[11:0]);
        if (size > left) size = left;
        piece        = '0;
        piece.slot   = place_xlat_req.slot;
        piece.pa     = va;
        piece.len    = PLEN_W'(size);
        piece.status = xlat_refuse ? XLAT_BAD_ACCESS : XLAT_OK;
        piece.tag    = place_xlat_req.tag;
        left         = left - size;
        piece.last   = (left == 0);
        va           = va + 64'(size);
        pieces.push_back(piece);
      end
    end
    if (xlat_rsp_fired) begin
      void'(pieces.pop_front());
    end
    xlat_rsp_valid = rst_n && pieces.size() > 0;
    xlat_rsp       = (pieces.size() > 0) ? pieces[0] : '0;
    // The handshake register starts from a random value before reset
    if (wr_req_fired && rst_n) begin
      int unsigned delay;
      writes_seen++;
      delay = next_random() % 40 + (writes_slow ? 300 : 0);
      done_due.push_back(cycle + 5 + longint'(delay));
      done_error.push_back(writes_fail);
      read_due.push_back(cycle + 2 + longint'(next_random() % 3));
    end

    // The source data of each write is read out before its response
    wr_read_valid = 1'b0;
    if (read_due.size() > 0 && read_due[0] <= cycle) begin
      void'(read_due.pop_front());
      wr_read_valid = 1'b1;
    end
    wr_done_valid = 1'b0;
    wr_done       = '0;
    if (done_due.size() > 0 && done_due[0] <= cycle && !writes_held) begin
      void'(done_due.pop_front());
      wr_done_valid = 1'b1;
      wr_done.error = done_error.pop_front();
    end
  end

  task automatic fail(string message);
    nr_unit_pkg::count_error(errors, 20, "", cycle, message);
  endtask

  task automatic check(logic condition, string message);
    checks++;
    if (!condition) fail(message);
  endtask

  task automatic settle(int unsigned count = Settle);
    repeat (count) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Input drivers
  // ---------------------------------------------------------------------------

  task automatic drive_slice(nr_slice_req_t request);
    @(negedge clk);
    slice_req_valid = 1'b1;
    slice_req       = request;
    do @(negedge clk); while (!slice_req_ready_seen);
    slice_req_valid = 1'b0;
  endtask

  // Handshakes of the input channels, sampled at the negedge before the edge
  logic slice_req_ready_seen;
  logic rx_ready_seen;
  logic sent_ready_seen;
  logic alloc_ready_seen;
  logic sge_ready_seen;
  logic expiry_ready_seen;
  logic rec_rd_ready_seen;

  always @(posedge clk) begin
    slice_req_ready_seen <= slice_req_valid && slice_req_ready;
    rx_ready_seen        <= rx_rsp_valid && rx_rsp_ready;
    sent_ready_seen      <= sent_valid && sent_ready;
    alloc_ready_seen     <= rec_alloc_valid && rec_alloc_ready;
    sge_ready_seen       <= sge_wr_valid && sge_wr_ready;
    expiry_ready_seen    <= tmr_expiry_valid && tmr_expiry_ready;
    rec_rd_ready_seen    <= rec_rd_valid && rec_rd_ready;
  end

  // The bench stands in for nr_pkt and nr_ctx. Each answer counts as stored
  // when it is driven, unless a case stored it ahead.
  int unsigned answers_early;

  task automatic drive_rx(nr_rx_slot_desc_t desc);
    @(negedge clk);
    if (answers_early != 0) begin
      answers_early--;
    end else begin
      answers_stored++;
    end
    rx_rsp_valid = 1'b1;
    rx_rsp       = desc;
    do @(negedge clk); while (!rx_ready_seen);
    rx_rsp_valid = 1'b0;
  endtask

  task automatic drive_sent(nr_slot_t slot, nr_psn_t psn);
    @(negedge clk);
    sent_valid   = 1'b1;
    sent         = '0;
    sent.slot    = slot;
    sent.psn     = psn;
    sent.ack_req = 1'b1;
    do @(negedge clk); while (!sent_ready_seen);
    sent_valid = 1'b0;
  endtask

  task automatic drive_expiry(nr_slot_t slot, nr_tmr_kind_e kind);
    @(negedge clk);
    tmr_expiry_valid = 1'b1;
    tmr_expiry.slot  = slot;
    tmr_expiry.kind  = kind;
    do @(negedge clk); while (!expiry_ready_seen);
    tmr_expiry_valid = 1'b0;
  endtask

  // SGE beats kept back by a case, as nr_req may send them late
  nr_sge_t held_sges[$];

  task automatic drive_alloc(nr_rec_hdr_t header, nr_sge_t sges[$]);
    @(negedge clk);
    rec_alloc_valid = 1'b1;
    rec_alloc       = header;
    do @(negedge clk); while (!alloc_ready_seen);
    rec_alloc_valid = 1'b0;
    if (sges_held) begin
      held_sges = sges;
      return;
    end
    drive_sges(sges);
  endtask

  task automatic drive_sges(nr_sge_t sges[$]);
    for (int index = 0; index < sges.size(); index++) begin
      sge_wr_valid = 1'b1;
      sge_wr.sge   = sges[index];
      sge_wr.last  = (index == sges.size() - 1);
      do @(negedge clk); while (!sge_ready_seen);
    end
    sge_wr_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of one QP, written from the specification
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_rec_t     rec;
    nr_idx_t     wqe_index;
    logic [63:0] wr_id;
    logic [7:0]  opcode;
    logic        signaled;
    nr_psn_t     first;
    int unsigned count;
    int unsigned length;
    nr_sge_t     sges[$];
  } wr_t;

  wr_t     posted   [$];
  wr_t     released [$];
  nr_psn_t next_psn;
  logic    sig_all;

  function automatic logic [7:0] wc_of(logic [7:0] opcode);
    case (opcode)
      WQE_WRITE, WQE_WRITE_IMM: return WC_OP_RDMA_WRITE;
      WQE_READ:                 return WC_OP_RDMA_READ;
      WQE_CMP_SWAP:             return WC_OP_COMP_SWAP;
      WQE_FETCH_ADD:            return WC_OP_FETCH_ADD;
      default:                  return WC_OP_SEND;
    endcase
  endfunction

  function automatic nr_qpc_t qp_image(nr_psn_t sq_psn, int unsigned retry, int unsigned rnr,
                                       int unsigned max_rd, logic all_signaled);
    nr_qpc_t qpc;
    qpc                             = '0;
    qpc.attr.qpn                    = 24'h000101;
    qpc.attr.state                  = 8'(QPS_RTS);
    qpc.attr.pmtu                   = 8'(mtu_code);
    qpc.attr.scq                    = 16'd3;
    qpc.attr.pd                     = 32'd7;
    qpc.attr.retry_cnt              = 4'(retry);
    qpc.attr.rnr_retry              = 4'(rnr);
    qpc.attr.max_rd_atomic          = 8'(max_rd);
    qpc.attr.sq_psn                 = sq_psn;
    qpc.attr.flags[QP_FLAG_SIG_ALL] = all_signaled;
    qpc.attr.path_mig_state         = 8'(MIG_ARMED);
    qpc.path.timeout                = 8'd14;
    qpc.dyn.una_psn                 = sq_psn;
    return qpc;
  endfunction

  task automatic fill(nr_slot_t slot, nr_psn_t sq_psn, int unsigned retry, int unsigned rnr,
                      int unsigned max_rd, logic all_signaled = 1'b0);
    nr_slice_req_t request;
    request      = '0;
    request.op   = SLICE_FILL;
    request.slot = slot;
    request.qpc  = qp_image(sq_psn, retry, rnr, max_rd, all_signaled);
    drive_slice(request);
    posted.delete();
    next_psn = sq_psn;
    sig_all  = all_signaled;
  endtask

  task automatic modify_state(nr_slot_t slot, nr_qp_state_e state);
    nr_slice_req_t request;
    request                  = '0;
    request.op               = SLICE_MODIFY;
    request.slot             = slot;
    request.mask[ATTR_STATE] = 1'b1;
    request.qpc.attr.state   = 8'(state);
    if (state == QPS_ERR || state == QPS_SQE) flush_done_owed++;
    drive_slice(request);
  endtask

  task automatic modify_migrated(nr_slot_t slot);
    nr_slice_req_t request;
    request                           = '0;
    request.op                        = SLICE_MODIFY;
    request.slot                      = slot;
    request.mask[ATTR_AV]             = 1'b1;
    request.mask[ATTR_PATH_MIG_STATE] = 1'b1;
    request.qpc.attr.path_mig_state   = 8'(MIG_MIGRATED);
    request.qpc.path.timeout          = 8'd14;
    drive_slice(request);
  endtask

  // One WR of the model with its header and SGEs
  task automatic make_wr(nr_slot_t slot, logic [7:0] opcode, int unsigned packets, logic signaled,
                         int unsigned sge_count, output nr_rec_hdr_t header, output wr_t wr);
    int unsigned count;
    int unsigned left;
    count = (sge_count != 0) ? sge_count : 1 + next_random() % 3;
    left  = packets * packet_bytes;
    wr.sges.delete();
    for (int index = 0; index < count; index++) begin
      nr_sge_t sge;
      sge.lkey = 32'h21 + index;
      if (sge_count != 0) begin
        sge.length = (index == count - 1) ? left : packets * packet_bytes / count;
      end else begin
        sge.length = (index == count - 1) ? left : 1 + next_random() % (left / 2 + 1);
      end
      left     = left - sge.length;
      sge.addr = 64'h1000_0000 + 64'(next_random() % 64) * 4096 + 64'h0f3c;
      wr.sges.push_back(sge);
    end
    header           = '0;
    header.slot      = slot;
    header.wr_id     = 64'(next_random()) << 8 | 64'(posted.size());
    header.wqe_index = 16'(next_random());
    header.opcode    = opcode;
    header.signaled  = signaled;
    header.length    = 32'(packets * packet_bytes);
    header.first_psn = next_psn;
    header.num_psn   = nr_psn_t'(packets);
    header.num_sge   = 5'(count);
    wr.rec           = '0;
    wr.wqe_index     = header.wqe_index;
    wr.wr_id         = header.wr_id;
    wr.opcode        = opcode;
    wr.signaled      = signaled;
    wr.first         = next_psn;
    wr.count         = packets;
    wr.length        = header.length;
  endtask

  // Post one WR: header and SGEs, and the expected allocation result
  task automatic post(nr_slot_t slot, logic [7:0] opcode, int unsigned packets, logic signaled,
                      nr_rec_status_e expect_status, output nr_rec_t rec,
                      input int unsigned sge_count = 0);
    nr_rec_hdr_t header;
    wr_t         wr;
    make_wr(slot, opcode, packets, signaled, sge_count, header, wr);
    drive_alloc(header, wr.sges);
    wait_for_rsp(slot, expect_status, rec);
    if (expect_status == REC_OK) begin
      wr.rec = rec;
      posted.push_back(wr);
      next_psn = next_psn + nr_psn_t'(packets);
    end
  endtask

  task automatic wait_for_rsp(nr_slot_t slot, nr_rec_status_e expect_status, output nr_rec_t rec);
    int unsigned waited;
    waited = 0;
    while (seen_rsp.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    rec = '0;
    if (seen_rsp.size() == 0) begin
      fail("no allocation response");
    end else begin
      nr_rec_alloc_rsp_t rsp;
      rsp = seen_rsp.pop_front();
      rec = rsp.rec;
      check(rsp.slot == slot, "allocation response for another slot");
      check(rsp.status == expect_status, $sformatf(
            "allocation status %0d, expected %0d", rsp.status, expect_status));
    end
  endtask

  // Every packet of every posted WR goes to the wire. A Read or Atomic
  // request is one packet, although its responses take all its PSNs.
  task automatic send_all(nr_slot_t slot);
    foreach (posted[index]) begin
      int unsigned packets;
      packets = (posted[index].opcode == WQE_READ || posted[index].opcode == WQE_CMP_SWAP ||
                 posted[index].opcode == WQE_FETCH_ADD) ? 1 : posted[index].count;
      for (int unsigned packet = 0; packet < packets; packet++) begin
        drive_sent(slot, posted[index].first + nr_psn_t'(packet));
      end
    end
  endtask

  function automatic nr_rx_slot_desc_t aeth_desc(nr_slot_t slot, logic [7:0] opcode, nr_psn_t psn,
                                                 logic [7:0] syndrome, int unsigned pay_len = 0);
    nr_rx_slot_desc_t desc;
    desc               = '0;
    desc.kind          = RX_PKT;
    desc.slot          = slot;
    desc.desc.opcode   = opcode;
    desc.desc.psn      = psn;
    desc.desc.syndrome = syndrome;
    desc.desc.pay_len  = PLEN_W'(pay_len);
    desc.desc.rxb_addr = RXB_ADDR_W'(next_random() % 65536) & 16'hffc0;
    return desc;
  endfunction

  task automatic ack(nr_slot_t slot, nr_psn_t psn);
    drive_rx(aeth_desc(slot, OP_ACK, psn, {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID}));
  endtask

  task automatic nak(nr_slot_t slot, nr_psn_t psn, logic [1:0] kind, logic [4:0] code);
    drive_rx(aeth_desc(slot, OP_ACK, psn, {1'b0, kind, code}));
  endtask

  // A read response frees its RX buffer span exactly once
  task automatic read_response(nr_slot_t slot, nr_psn_t psn, logic [7:0] opcode,
                               logic accepted = 1'b1);
    nr_rx_slot_desc_t desc;
    desc = aeth_desc(slot, opcode, psn, 8'd0, packet_bytes);
    if (accepted) expect_placement(psn, desc.desc.rxb_addr, packet_bytes);
    drive_rx(desc);
    expected_rxb.push_back('{addr: desc.desc.rxb_addr, len: desc.desc.pay_len});
  endtask

  // Responses of a Read in order from its first packet
  task automatic answer_read(nr_slot_t slot, nr_psn_t psn, int unsigned packets);
    for (int unsigned packet = 0; packet < packets; packet++) begin
      read_response(slot, psn + nr_psn_t'(packet),
                    (packet == 0) ? OP_READ_RSP_FIRST :
                    (packet == packets - 1) ? OP_READ_RSP_LAST : OP_READ_RSP_MIDDLE);
    end
  endtask

  // Atomic acknowledge with a random original value
  task automatic atomic_ack(nr_slot_t slot, nr_psn_t psn);
    nr_rx_slot_desc_t desc;
    desc = aeth_desc(slot, OP_ATOMIC_ACK, psn, 8'd0);
    desc.desc.swap_add = {32'(next_random()), 32'(next_random())};
    expect_placement(psn, '0, 8, 1'b1, desc.desc.swap_add);
    drive_rx(desc);
  endtask

  // Writes of one response: the SGEs it overlaps, cut at 4 KB boundaries
  task automatic expect_placement(nr_psn_t psn, logic [RXB_ADDR_W-1:0] rxb_addr,
                                  int unsigned length, logic inline_data = 1'b0,
                                  logic [63:0] value = '0);
    wr_t                          wr;
    int unsigned                  offset;
    int unsigned                  prefix;
    logic        [RXB_ADDR_W-1:0] cursor;
    int                           found;
    found = -1;
    foreach (posted[index]) begin
      if ((posted[index].opcode == WQE_READ || posted[index].opcode == WQE_FETCH_ADD ||
           posted[index].opcode == WQE_CMP_SWAP) &&
          nr_psn_t'(psn - posted[index].first) < nr_psn_t'(posted[index].count)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail("placement expected for a PSN outside every Read");
      return;
    end
    wr     = posted[found];
    offset = 32'(nr_psn_t'(psn - wr.first)) * packet_bytes;
    prefix = 0;
    cursor = rxb_addr;
    foreach (wr.sges[index]) begin
      int unsigned start;
      int unsigned stop;
      start = (offset > prefix) ? offset : prefix;
      stop  = (offset + length < prefix + wr.sges[index].length) ? offset + length :
          prefix + wr.sges[index].length;
      if (stop > start) begin
        nr_xlat_req_t request;
        logic [63:0] va;
        int unsigned left;
        request     = '0;
        request.key = wr.sges[index].lkey;
        request.pd  = 32'd7;
        request.va  = wr.sges[index].addr + 64'(start - prefix);
        request.len = stop - start;
        expected_xlat.push_back(request);
        va   = request.va;
        left = request.len;
        while (left != 0) begin
          nr_dma_wr_req_t write;
          int unsigned    size;
          size = 4096 - int'(va[11:0]);
          if (size > left) size = left;
          write          = '0;
          write.addr     = va;
          write.len      = PLEN_W'(size);
          write.from_rxb = !inline_data;
          write.rxb_addr = inline_data ? '0 : cursor;
          expected_wr.push_back(write);
          if (inline_data) begin
            nr_dma_wr_data_t beat;
            beat      = '0;
            beat.data = DATA_W'(value >> (8 * int'(cursor)));
            beat.keep = BYTES_W'((65'd1 << size) - 1);
            beat.last = 1'b1;
            expected_data.push_back(beat);
          end
          cursor = cursor + RXB_ADDR_W'(size);
          va     = va + 64'(size);
          left   = left - size;
        end
      end
      prefix += wr.sges[index].length;
    end
  endtask

  nr_rxb_span_t expected_rxb[$];

  // Pop acknowledged WRs from the model and expect their completions
  task automatic expect_completions(int unsigned count, logic [7:0] status = WC_SUCCESS);
    for (int unsigned index = 0; index < count; index++) begin
      wr_t wr;
      if (posted.size() == 0) begin
        fail("model has no WR left to complete");
        return;
      end
      wr = posted.pop_front();
      if (wr.signaled || sig_all || status != WC_SUCCESS) begin
        expect_cqe(wr, status);
      end
    end
  endtask

  task automatic expect_cqe(wr_t wr, logic [7:0] status);
    nr_cq_req_t got;
    if (seen_cq.size() == 0) begin
      fail($sformatf("missing CQE for wr_id %0h", wr.wr_id));
      return;
    end
    got = seen_cq.pop_front();
    check(got.cqe.wr_id == wr.wr_id, $sformatf(
          "CQE wr_id %0h, expected %0h", got.cqe.wr_id, wr.wr_id));
    check(got.cqe.status == status, $sformatf("CQE status %0d, expected %0d", got.cqe.status, status
          ));
    check(got.cqe.opcode == wc_of(wr.opcode), "CQE opcode");
    check(got.cqn == 16'd3, "CQE for the wrong CQ");
    check(got.cqe.qpn == 32'h000101, "CQE QPN");
  endtask

  task automatic expect_restart(nr_slot_t slot, nr_psn_t psn);
    check(seen_restart.size() == 1, $sformatf("%0d restarts, expected one", seen_restart.size()));
    if (seen_restart.size() > 0) begin
      nr_restart_t got;
      got = seen_restart.pop_front();
      check(got.slot == slot && got.psn == psn, $sformatf(
            "restart from %0h, expected %0h", got.psn, psn));
      check(posted.size() > 0 && got.rec == posted[0].rec, "restart names the wrong record");
    end
    expect_wake(slot, WAKE_RESTART);
  endtask

  // An RNR NAK releases the WR it names and every later one. They move to
  // the released list, from which nr_req would fetch them again.
  task automatic release_from(int unsigned index);
    released.delete();
    while (posted.size() > index) released.push_back(posted.pop_back());
    released.reverse();
    if (released.size() > 0) next_psn = released[0].first;
  endtask

  task automatic expect_rewind(nr_slot_t slot);
    check(seen_restart.size() == 1, $sformatf(
          "%0d restarts, expected one rewind", seen_restart.size()));
    if (seen_restart.size() > 0 && released.size() > 0) begin
      nr_restart_t got;
      got = seen_restart.pop_front();
      check(got.slot == slot && got.kind == RESTART_REWIND, "restart is not a rewind");
      check(got.wqe_index == released[0].wqe_index && got.psn == released[0].first, $sformatf(
            "rewind to index %0d PSN %0h, expected %0d PSN %0h",
            got.wqe_index,
            got.psn,
            released[0].wqe_index,
            released[0].first
            ));
    end
    seen_restart.delete();
  endtask

  // The header nr_req writes for a WR it fetched
  task automatic drive_wr(nr_slot_t slot, wr_t wr, logic flush);
    nr_rec_hdr_t header;
    header           = '0;
    header.slot      = slot;
    header.wr_id     = wr.wr_id;
    header.wqe_index = wr.wqe_index;
    header.opcode    = wr.opcode;
    header.signaled  = wr.signaled;
    header.flush     = flush;
    header.length    = 32'(wr.length);
    header.first_psn = wr.first;
    header.num_psn   = nr_psn_t'(wr.count);
    header.num_sge   = 5'(wr.sges.size());
    drive_alloc(header, wr.sges);
  endtask

  // Resend after the RNR wait: the released WRs are taken again in order
  task automatic repost_released(nr_slot_t slot);
    while (released.size() > 0) begin
      wr_t     wr;
      nr_rec_t rec;
      wr = released.pop_front();
      drive_wr(slot, wr, 1'b0);
      wait_for_rsp(slot, REC_OK, rec);
      wr.rec = rec;
      posted.push_back(wr);
      next_psn = wr.first + nr_psn_t'(wr.count);
    end
  endtask

  // Flush from the saved index: the first WR takes the given status
  task automatic flush_released(nr_slot_t slot, logic [7:0] first_status);
    logic [7:0] status;
    status = first_status;
    while (released.size() > 0) begin
      wr_t     wr;
      nr_rec_t rec;
      wr = released.pop_front();
      drive_wr(slot, wr, 1'b1);
      wait_for_rsp(slot, REC_OK, rec);
      settle(10);
      expect_cqe(wr, status);
      status = WC_WR_FLUSH_ERR;
    end
  endtask

  // Every record is back in the pool
  task automatic expect_pool_full(string name);
    check(32'(u_dut.u_records.rec_available) == Cfg.num_records, $sformatf(
          "%s: %0d records free, expected %0d", name, u_dut.u_records.rec_available, Cfg.num_records
          ));
  endtask

  task automatic expect_wake(nr_slot_t slot, nr_wake_reason_e reason);
    if (seen_wake.size() == 0) begin
      fail($sformatf("missing wake %0d", reason));
    end else begin
      nr_wake_t got;
      got = seen_wake.pop_front();
      check(got.slot == slot && got.reason == reason, $sformatf(
            "wake %0d, expected %0d", got.reason, reason));
    end
  endtask

  task automatic expect_timer(nr_slot_t slot, nr_tmr_kind_e kind, logic cancel, logic [4:0] code);
    if (seen_tmr.size() == 0) begin
      fail($sformatf("missing timer request kind %0d cancel %0d", kind, cancel));
    end else begin
      nr_tmr_req_t got;
      got = seen_tmr.pop_front();
      check(
          got.slot == slot && got.kind == kind && got.cancel == cancel &&
            (cancel || got.code == code),
          $sformatf("timer request kind %0d cancel %0d code %0d", got.kind, got.cancel, got.code));
    end
  endtask

  // Re-arms on progress: one ACK arm of the slot at least, and every arm
  // right behind it, because the request queue may merge them
  task automatic expect_rearms(nr_slot_t slot);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    while (seen_tmr.size() > 0 && seen_tmr[0].slot == slot && seen_tmr[0].kind == TMR_ACK &&
           !seen_tmr[0].cancel) begin
      void'(seen_tmr.pop_front());
    end
  endtask

  task automatic expect_uevent(nr_slot_t slot, nr_uevent_e kind);
    if (seen_uevent.size() == 0) begin
      fail($sformatf("missing unit event %0d", kind));
    end else begin
      nr_uevent_t got;
      got = seen_uevent.pop_front();
      check(got.slot == slot && got.kind == kind && got.qpn == 24'h000101, $sformatf(
            "unit event %0d, expected %0d", got.kind, kind));
    end
  endtask

  // Nothing left unexplained at the end of a case
  task automatic expect_quiet(string name);
    settle();
    if (verbose) $display("cycle %0d: case %s done, %0d errors so far", cycle, name, errors);
    check(seen_cq.size() == 0, $sformatf("%s: %0d extra CQEs", name, seen_cq.size()));
    check(seen_wake.size() == 0, $sformatf("%s: %0d extra wakes", name, seen_wake.size()));
    check(seen_restart.size() == 0, $sformatf("%s: %0d extra restarts", name, seen_restart.size()));
    check(answers_acted == answers_stored && answers_early == 0, $sformatf(
          "%s: %0d answers acted on, %0d stored", name, answers_acted, answers_stored));
    check(seen_uevent.size() == 0, $sformatf("%s: extra unit events", name));
    check(flush_done_seen == flush_done_owed, $sformatf(
          "%s: %0d flush done events for %0d moves to Error", name, flush_done_seen, flush_done_owed
          ));
    flush_done_seen = 0;
    flush_done_owed = 0;
    check(seen_rsp.size() == 0, $sformatf("%s: extra allocation responses", name));
    check(seen_rxb.size() == expected_rxb.size(), $sformatf(
          "%s: %0d RX spans freed, expected %0d", name, seen_rxb.size(), expected_rxb.size()));
    // Spans of placed responses are freed once their writes are read, so the
    // order differs from arrival.
    foreach (expected_rxb[index]) begin
      int where[$];
      where = seen_rxb.find_first_index(x) with (x == expected_rxb[index]);
      check(where.size() == 1, $sformatf("%s: RX span %0h not freed", name, expected_rxb[index].addr
            ));
      if (where.size() == 1) seen_rxb.delete(where[0]);
    end
    check(expected_xlat.size() == 0 && expected_wr.size() == 0 && expected_data.size() == 0,
          $sformatf(
          "%s: %0d translations and %0d writes missing",
          name,
          expected_xlat.size(),
          expected_wr.size()
          ));
    seen_rxb.delete();
    expected_rxb.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Common steps
  // ---------------------------------------------------------------------------

  task automatic send_armed(nr_slot_t slot);
    send_all(slot);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
  endtask

  // Completions, then the ACK timer cancel
  task automatic expect_retired(nr_slot_t slot, int unsigned count, logic rearmed = 1'b0,
                                int unsigned cycles = Settle);
    settle(cycles);
    expect_completions(count);
    if (rearmed) expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
  endtask

  // The timer stays idle until the resend's first packet is reported
  task automatic ack_timeout(nr_slot_t slot, nr_psn_t psn);
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, psn);
    check(seen_tmr.size() == 0, "ACK timer armed by a timeout restart");
    drive_sent(slot, psn);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
  endtask

  // RNR NAK that releases every WR and starts the RNR wait
  task automatic rnr_rewind(nr_slot_t slot, nr_psn_t psn, logic [4:0] code);
    nak(slot, psn, AETH_TYPE_RNR, code);
    settle();
    release_from(0);
    expect_rewind(slot);
    expect_timer(slot, TMR_RNR, 1'b0, code);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
  endtask

  task automatic rnr_expire(nr_slot_t slot);
    drive_expiry(slot, TMR_RNR);
    settle();
    expect_wake(slot, WAKE_RNR_EXPIRED);
  endtask

  task automatic move_to_error(nr_slot_t slot);
    modify_state(slot, QPS_ERR);
    settle();
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_timer(slot, TMR_RNR, 1'b1, 5'd0);
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // Writes across the PSN wrap, acknowledged by coalesced and partial ACKs
  task automatic case_coalesced(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'hfffffa, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 3, 1'b0, REC_OK, rec);
    post(slot, WQE_SEND, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 4, 1'b1, REC_OK, rec);
    send_armed(slot);
    check(hold[slot[5:0]], "hold low with records outstanding");

    // Coalesced ACK covering the first three messages (PSN wraps inside)
    ack(slot, posted[2].first + 1);
    settle();
    expect_completions(3);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // Partial ACK inside the last message: no completion
    ack(slot, posted[0].first + 1);
    settle();
    check(seen_cq.size() == 0, "completion for a partly acknowledged message");
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // A stale ACK changes nothing
    ack(slot, posted[0].first - 2);
    settle();

    ack(slot, posted[0].first + 3);
    expect_retired(slot, 1);
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("coalesced");
  endtask

  // NAK in the middle of a multi-packet read response, and restart filtering
  task automatic case_read_gap(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    int unsigned ignored;
    fill(slot, 24'h000100, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 5, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[1].first;

    // First response also acknowledges the Write
    read_response(slot, first, OP_READ_RSP_FIRST);
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
    settle();
    expect_completions(1);
    expect_rearms(slot);

    // Response first+2 lost: the gap restarts from it
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE, 1'b0);
    settle();
    expect_restart(slot, first + 2);

    // While restart is pending, other PSNs and NAKs are dropped without
    // being counted as unexpected. The NAK names the Read request, the
    // newest packet sent.
    ignored = counters[5];
    read_response(slot, first + 4, OP_READ_RSP_LAST, 1'b0);
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE, 1'b0);
    nak(slot, first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    check(seen_restart.size() == 0, "restart while a restart is pending");
    check(counters[5] == ignored, "response during the restart counted as unexpected");

    // Retransmitted responses complete the Read
    read_response(slot, first + 2, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 4, OP_READ_RSP_LAST);
    expect_retired(slot, 1, 1'b1);
    expect_quiet("read gap");
  endtask

  // Sequence-error NAK restarts once, repeated NAKs are dropped, and the
  // retry counter runs out after exactly the programmed count.
  task automatic case_retry_exhaust(nr_slot_t slot, int unsigned retry);
    nr_rec_t rec;
    fill(slot, 24'h7ffff0, retry, 3, 4);
    post(slot, WQE_SEND, 1, 1'b0, REC_OK, rec);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    send_armed(slot);

    // NAK at the second message acknowledges the first, which is progress
    // and arms the ACK timer again
    nak(slot, posted[1].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    expect_completions(1);
    expect_restart(slot, posted[0].first);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    check(seen_restart.size() == 0, "repeated NAK restarted the QP");

    // Timeouts: retry - 1 more restarts, then the counter is out
    for (int unsigned attempt = 1; attempt < retry; attempt++) begin
      ack_timeout(slot, posted[0].first);
    end
    drive_expiry(slot, TMR_ACK);
    settle();
    check(seen_restart.size() == 0, "restart after the retry count ran out");
    expect_uevent(slot, UEV_RETRY_EXC);

    // The path migrates: fresh counters and a restart
    modify_migrated(slot);
    settle();
    expect_restart(slot, posted[0].first);
    drive_sent(slot, posted[0].first);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    for (int unsigned attempt = 0; attempt < retry; attempt++) begin
      ack_timeout(slot, posted[0].first);
    end
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_uevent(slot, UEV_RETRY_EXC);

    // No alternate path left: Error, first WR with the retry status
    move_to_error(slot);
    expect_completions(1, WC_RETRY_EXC_ERR);
    expect_completions(1, WC_WR_FLUSH_ERR);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("retry exhaust");
  endtask

  // RNR NAKs with rnr_retry 7 never run out. Every RNR NAK releases the
  // records and rewinds nr_req, and a move to Error during the backoff
  // flushes from the saved index.
  task automatic case_rnr_forever(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h000200, 2, 7, 4);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 2, 1'b0, REC_OK, rec);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec);
    send_armed(slot);
    for (int unsigned round = 0; round < 12; round++) begin
      nak(slot, posted[0].first, AETH_TYPE_RNR, 5'(round + 3));
      settle();
      release_from(0);
      expect_rewind(slot);
      expect_timer(slot, TMR_RNR, 1'b0, 5'(round + 3));
      expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
      expect_pool_full("rnr forever");
      check(hold[slot[5:0]], "hold low during the RNR wait");
      // An ACK timeout during the backoff is ignored
      if (round == 2) drive_expiry(slot, TMR_ACK);
      rnr_expire(slot);
      repost_released(slot);
      send_armed(slot);
    end
    check(seen_uevent.size() == 0, "RNR retry 7 ran out");
    rnr_rewind(slot, posted[0].first, 5'd9);
    move_to_error(slot);
    check(seen_cq.size() == 0, "released records completed by the tracker");
    flush_released(slot, WC_WR_FLUSH_ERR);
    // The late RNR expiry is dropped
    drive_expiry(slot, TMR_RNR);
    settle();
    check(seen_restart.size() == 0 && seen_wake.size() == 0, "RNR expiry acted after the flush");
    // A flush record written later completes the same way
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    settle();
    expect_completions(1, WC_WR_FLUSH_ERR);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("rnr forever");
  endtask

  // Credit wake, refused record while the limit is reached
  task automatic case_credit(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h000300, 3, 3, 1);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_NO_CREDIT, rec);
    send_armed(slot);
    first = posted[0].first;
    answer_read(slot, first, 2);
    settle();
    expect_wake(slot, WAKE_CREDIT);
    expect_completions(1);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);

    // Retirement before the request: no refusal and no wake
    post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    atomic_ack(slot, posted[0].first);
    expect_retired(slot, 1, 1'b1);
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    read_response(slot, posted[0].first, OP_READ_RSP_ONLY);
    expect_retired(slot, 1, 1'b1);
    expect_quiet("credit");
  endtask

  // A fenced WR is refused for credit while an earlier Read or Atomic is
  // outstanding, and woken only when the last of them retires.
  task automatic case_fence(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    wr_t         wr;
    fill(slot, 24'h000600, 3, 3, 4);
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec);
    make_wr(slot, WQE_SEND, 1, 1'b1, 1, header, wr);
    header.fence = 1'b1;
    drive_alloc(header, wr.sges);
    wait_for_rsp(slot, REC_NO_CREDIT, rec);
    send_armed(slot);

    // One retirement of two: no wake yet
    read_response(slot, posted[0].first, OP_READ_RSP_ONLY);
    settle();
    expect_completions(1);
    expect_rearms(slot);
    check(seen_wake.size() == 0, "fenced WR woken with an Atomic outstanding");
    atomic_ack(slot, posted[0].first);
    settle();
    expect_wake(slot, WAKE_CREDIT);
    expect_completions(1);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);

    // Sent again it is taken, and so is a fenced WR with nothing ahead
    for (int unsigned index = 0; index < 2; index++) begin
      if (index == 1) begin
        make_wr(slot, WQE_WRITE, 1, 1'b1, 1, header, wr);
        header.fence = 1'b1;
      end
      drive_alloc(header, wr.sges);
      wait_for_rsp(slot, REC_OK, rec);
      wr.rec = rec;
      posted.push_back(wr);
      next_psn = next_psn + 1;
    end
    send_armed(slot);
    ack(slot, posted[1].first);
    expect_retired(slot, 2);
    expect_quiet("fence");
  endtask

  // Fatal NAK completes the WR with its status and reports the QP
  task automatic case_fatal(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h000400, 3, 3, 4, 1'b1);
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    send_armed(slot);
    nak(slot, posted[1].first, AETH_TYPE_NAK, NAK_REMOTE_ACCESS);
    settle();
    expect_completions(1);
    expect_completions(1, WC_REM_ACCESS_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    move_to_error(slot);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_quiet("fatal");
  endtask

  // A WR that failed in nr_req: its error record completes with its own
  // status and wr_id behind the records ahead of it, and moves the QP to Error
  task automatic case_error_record(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    nr_sge_t     none   [$];
    wr_t         failed;
    fill(slot, 24'h000e00, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b0, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);

    failed.wr_id     = 64'h0e11_0000_0000_0077;
    failed.wqe_index = 16'd9;
    failed.opcode    = WQE_WRITE;
    header           = '0;
    header.slot      = slot;
    header.wr_id     = failed.wr_id;
    header.wqe_index = failed.wqe_index;
    header.opcode    = failed.opcode;
    header.signaled  = 1'b0;
    header.flush     = 1'b1;
    header.status    = WC_LOC_PROT_ERR;
    header.first_psn = next_psn;
    drive_alloc(header, none);
    settle();
    check(seen_rsp.size() == 0 && seen_cq.size() == 0 && seen_uevent.size() == 0,
          "error record completed ahead of the records before it");

    ack(slot, posted[1].first);
    expect_retired(slot, 2);
    wait_for_rsp(slot, REC_OK, rec);
    expect_cqe(failed, WC_LOC_PROT_ERR);
    expect_uevent(slot, UEV_QP_ERROR);

    // Later WRs wait for the move to Error
    post(slot, WQE_WRITE, 1, 1'b1, REC_STOPPED, rec);
    move_to_error(slot);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("error record");
  endtask

  // A long Read answered back to back: placements retire while the job
  // queue is full, so the responses behind them are never stuck
  // Response rows go back once their data is read, while the host still
  // holds every write response
  task automatic case_rows_before_response(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h004400, 3, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 2);
    send_armed(slot);
    first       = posted[0].first;
    writes_held = 1'b1;
    answer_read(slot, first, 3);
    settle(300);
    check(done_due.size() != 0 && expected_wr.size() == 0, "rows case: writes not all issued");
    check(seen_rxb.size() == 3, $sformatf(
          "rows case: %0d of 3 RX spans freed with the write responses held", seen_rxb.size()));
    check(seen_cq.size() == 0, "rows case: Read completed before its write responses");
    writes_held = 1'b0;
    expect_retired(slot, 1, 1'b1, 200);
    expect_quiet("rows before response");
  endtask

  task automatic case_long_read(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'hffffea, 3, 3, 4);
    post(slot, WQE_READ, 40, 1'b1, REC_OK, rec, 1);
    send_armed(slot);
    first = posted[0].first;
    answer_read(slot, first, 40);
    expect_retired(slot, 1, 1'b1, 400);
    check(!hold[slot[5:0]], "hold set after the long Read");
    expect_quiet("long read");
  endtask

  // An ACK timeout with part of a Read answered resumes the Read at its
  // first missing response
  task automatic case_timeout_mid_read(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h000f00, 3, 3, 4);
    post(slot, WQE_READ, 5, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[0].first;
    read_response(slot, first, OP_READ_RSP_FIRST);
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
    settle();
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, first + 2);
    expect_rearms(slot);
    read_response(slot, first + 2, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 4, OP_READ_RSP_LAST);
    expect_retired(slot, 1, 1'b1);
    expect_quiet("timeout mid read");
  endtask

  // Refusals: stopped QP, PSN window, empty pool
  task automatic case_refusals(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h000500, 3, 3, 4);
    modify_state(slot, QPS_SQD);
    post(slot, WQE_WRITE, 1, 1'b1, REC_STOPPED, rec);
    settle();
    expect_uevent(slot, UEV_SQ_DRAINED);
    modify_state(slot, QPS_RTS);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    // One message that alone would take the outstanding PSNs past the window
    post(slot, WQE_WRITE, 32'h800010, 1'b1, REC_PSN_WINDOW, rec);
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_wake(slot, WAKE_WINDOW);
    expect_quiet("refusals");
  endtask

  // A Write is refused for want of a record, with a Read and a Send that
  // nr_req sent before the refusal still to come. The Read reaches the
  // tracker during the flush of the move to Error, with records still
  // listed, and the Send once the list is empty. Both are refused, so the
  // flush records that nr_req writes from the refused Write complete the
  // three WRs in posting order.
  task automatic case_refused_flush(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    nr_rec_hdr_t behind_header[2];
    wr_t         refused;
    wr_t         behind       [2];
    nr_sge_t     none         [$];
    int unsigned waited;
    fill(slot, 24'h001300, 3, 3, 16);
    for (int unsigned taken = 0; taken < Cfg.num_records; taken++) begin
      post(slot, WQE_WRITE, 1, 1'(next_random() % 2), REC_OK, rec, 1);
    end
    send_armed(slot);

    // Refused Write and the two requests sent behind it
    make_wr(slot, WQE_WRITE, 1, 1'b1, 1, header, refused);
    next_psn = next_psn + 1;
    make_wr(slot, WQE_READ, 2, 1'b1, 1, behind_header[0], behind[0]);
    next_psn = next_psn + 2;
    make_wr(slot, WQE_SEND, 1, 1'b0, 1, behind_header[1], behind[1]);
    next_psn = refused.first;
    drive_alloc(header, refused.sges);
    wait_for_rsp(slot, REC_NO_RECORD, rec);

    // Read behind it during the flush of the listed records
    modify_state(slot, QPS_ERR);
    waited = 0;
    while (seen_cq.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    check(seen_cq.size() < Cfg.num_records, "refused flush: list flushed before the Read");
    drive_alloc(behind_header[0], behind[0].sges);
    wait_for_rsp(slot, REC_STOPPED, rec);
    settle(Settle + 4 * Cfg.num_records);
    expect_completions(Cfg.num_records, WC_WR_FLUSH_ERR);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_timer(slot, TMR_RNR, 1'b1, 5'd0);
    expect_wake(slot, WAKE_RECORD);

    // Send behind it with the list empty
    drive_alloc(behind_header[1], behind[1].sges);
    wait_for_rsp(slot, REC_STOPPED, rec);
    settle();
    check(seen_cq.size() == 0, "refused flush: CQE for a WR behind the refused one");

    // nr_req flushes from the refused Write
    for (int index = 0; index < 3; index++) begin
      wr_t wr;
      wr               = (index == 0) ? refused : behind[index-1];
      header           = '0;
      header.slot      = slot;
      header.wr_id     = wr.wr_id;
      header.wqe_index = wr.wqe_index;
      header.opcode    = wr.opcode;
      header.signaled  = wr.signaled;
      header.flush     = 1'b1;
      header.status    = WC_WR_FLUSH_ERR;
      header.length    = 32'(wr.length);
      header.first_psn = next_psn;
      header.num_psn   = nr_psn_t'(wr.count);
      drive_alloc(header, none);
      wait_for_rsp(slot, REC_OK, rec);
      settle(10);
      expect_cqe(wr, WC_WR_FLUSH_ERR);
    end
    expect_pool_full("refused flush");
    check(!hold[slot[5:0]], "refused flush: hold set after the flush");
    expect_quiet("refused flush");
  endtask

  // SQD with messages outstanding: new messages are refused, and SQ drained
  // follows the last acknowledge, once
  task automatic case_sqd_drain(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h001000, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    modify_state(slot, QPS_SQD);
    post(slot, WQE_WRITE, 1, 1'b1, REC_STOPPED, rec);
    settle();
    check(seen_uevent.size() == 0, "SQ drained with two records outstanding");

    ack(slot, posted[0].first + 1);
    settle();
    expect_completions(1);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    check(seen_uevent.size() == 0, "SQ drained with a record outstanding");
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_uevent(slot, UEV_SQ_DRAINED);

    // SQD to SQD raises nothing, and RTS takes new messages again
    modify_state(slot, QPS_SQD);
    settle();
    modify_state(slot, QPS_RTS);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_quiet("sqd drain");
  endtask

  // A Read response that cannot be placed completes the Read with
  // LOC_PROT_ERR and moves the QP to Error, so the Write behind it flushes
  // although its ACK came in.
  task automatic case_read_prot(nr_slot_t slot);
    nr_rec_t          rec;
    nr_rx_slot_desc_t desc;
    nr_xlat_req_t     request;
    fill(slot, 24'h001100, 3, 3, 4);
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);

    request     = '0;
    request.key = posted[0].sges[0].lkey;
    request.pd  = 32'd7;
    request.va  = posted[0].sges[0].addr;
    request.len = posted[0].sges[0].length;
    expected_xlat.push_back(request);
    xlat_refuse = 1'b1;
    desc        = aeth_desc(slot, OP_READ_RSP_ONLY, posted[0].first, 8'd0, 1024);
    drive_rx(desc);
    expected_rxb.push_back('{addr: desc.desc.rxb_addr, len: desc.desc.pay_len});
    ack(slot, posted[1].first);
    settle();
    xlat_refuse = 1'b0;
    expect_completions(1, WC_LOC_PROT_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(seen_cq.size() == 0, "Write behind the failed Read completed before the flush");

    move_to_error(slot);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_quiet("read protection");
  endtask

  // A gather that fails after its message took a record: the error record
  // names the message's last PSN, the WR completes from its own record with
  // the error once the WR ahead is acknowledged, and the QP is halted
  task automatic case_gather_error(nr_slot_t slot);
    nr_rec_t     rec;
    fill(slot, 24'h001200, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    drive_sent(slot, posted[0].first);
    drive_sent(slot, posted[1].first);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    drive_error_record(slot, posted[1], posted[1].first + 2);
    wait_for_rsp(slot, REC_OK, rec);
    settle();
    check(seen_cq.size() == 0 && seen_uevent.size() == 0,
          "failed WR completed ahead of the WR before it");

    ack(slot, posted[0].first);
    settle();
    expect_completions(1);
    expect_completions(1, WC_LOC_PROT_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);

    move_to_error(slot);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("gather error");
  endtask

  task automatic case_pool(nr_slot_t slot);
    nr_rec_t rec;
    int unsigned taken;
    fill(slot, 24'h000600, 3, 3, 16);
    for (taken = 0; taken < Cfg.num_records; taken++) begin
      post(slot, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    end
    post(slot, WQE_WRITE, 1, 1'b0, REC_NO_RECORD, rec);
    post(slot, WQE_WRITE, 1, 1'b0, REC_NO_RECORD, rec);
    send_armed(slot);

    // Read one record back for retransmission
    rec_read_back(slot, posted[5]);

    ack(slot, posted[1].first);
    settle(Settle + 20);
    expect_completions(2);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    expect_wake(slot, WAKE_RECORD);
    ack(slot, posted[posted.size()-1].first);
    expect_retired(slot, posted.size(), 1'b0, Settle + 12 * Cfg.num_records);
    expect_quiet("pool");
  endtask

  // Records popped while the pool is empty are taken again at once, while
  // the release walk is still behind. Their new SGE chains must survive the
  // release of the old ones.
  task automatic case_pool_low(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h000f00, 3, 3, 16);
    // Eight records of 12 SGEs keep the release walk busy behind their pop
    for (int unsigned taken = 0; taken < 8; taken++) begin
      post(slot, WQE_WRITE, 4, 1'b1, REC_OK, rec, 12);
    end
    for (int unsigned taken = 8; taken < Cfg.num_records; taken++) begin
      post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec, 1);
    end
    send_armed(slot);
    for (int unsigned round = 0; round < 3; round++) begin
      ack(slot, posted[7].first + posted[7].count - 1);
      for (int unsigned index = 0; index < 8; index++) begin
        while (u_dut.u_records.rec_available == '0) @(negedge clk);
        post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec, 1 + round);
      end
      settle();
      expect_completions(8);
      expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
      send_all(slot);
      settle();
      // Every live record still reads back with its own SGEs
      for (int unsigned index = 0; index + 1 < posted.size(); index++) begin
        rec_read_back(slot, posted[index]);
      end
    end
    ack(slot, posted[posted.size()-1].first);
    expect_retired(slot, posted.size(), 1'b0, Settle + 12 * Cfg.num_records);
    expect_pool_full("pool low");
    check(32'(u_dut.sge_available) == Cfg.num_sges, $sformatf(
          "pool low: %0d SGEs free, expected %0d", u_dut.sge_available, Cfg.num_sges));
    expect_quiet("pool low");
  endtask

  // An RNR NAK behind a Read whose first response is still being placed
  // rewinds to the Read, and its records are released only after the
  // placement is done.
  task automatic case_rnr_placing(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h000d80, 3, 7, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[0].first;
    read_response(slot, first, OP_READ_RSP_FIRST);
    nak(slot, posted[1].first, AETH_TYPE_RNR, 5'd6);
    settle();
    release_from(0);
    expect_rewind(slot);
    expect_rearms(slot);
    expect_timer(slot, TMR_RNR, 1'b0, 5'd6);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(seen_cq.size() == 0, "completion for a record released by the RNR NAK");
    expect_pool_full("rnr placing");
    rnr_expire(slot);
    move_to_error(slot);
    flush_released(slot, WC_WR_FLUSH_ERR);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("rnr placing");
  endtask

  // Pop rate: one coalesced ACK retires 32 records of one SGE, then 48 of
  // three SGEs. Without backpressure the first must take one record per
  // cycle after the first pass, and the second one per three cycles once
  // the release queue is full.
  task automatic case_pop_rate(nr_slot_t slot);
    nr_rec_t rec;
    longint  start;
    longint  took;
    for (int unsigned sges = 1; sges <= 3; sges += 2) begin
      int unsigned count;
      count = (sges == 1) ? 32 : 48;
      fill(slot, 24'h001000, 3, 3, 16);
      for (int unsigned taken = 0; taken < count; taken++) begin
        post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec, sges);
      end
      send_armed(slot);
      ack(slot, posted[count-1].first);
      start = cycle;
      while (seen_cq.size() < int'(count) && cycle < start + 2000) @(negedge clk);
      took = cycle - start;
      $display("nr_rtx_tb: %0d records of %0d SGEs retired in %0d cycles", count, sges, took);
      if (stall_percent == 0) begin
        check(took <= longint'(count * sges) + 12, $sformatf(
              "%0d records of %0d SGEs took %0d cycles", count, sges, took));
      end
      settle();
      expect_completions(count);
      expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
      expect_quiet("pop rate");
    end
  endtask

  // Record reads are captured at the edge, where their handshakes happen
  nr_rec_rd_rsp_t seen_rec_rsp[$];
  nr_sge_beat_t   seen_rec_sge[$];
  bit             reader_busy;

  always @(posedge clk) begin
    if (rst_n && rec_rd_valid && rec_rd_ready) seen_rec_rsp.delete();
    if (rst_n && rec_rd_rsp_valid && rec_rd_rsp_ready) seen_rec_rsp.push_back(rec_rd_rsp);
    if (rst_n && rec_sge_valid && rec_sge_ready) seen_rec_sge.push_back(rec_sge);
  end

  // One record read as nr_req makes it: header, then every SGE
  task automatic read_record(nr_slot_t slot, nr_rec_t rec, output nr_rec_rd_rsp_t rsp,
                             output nr_sge_beat_t sges[$]);
    int unsigned waited;
    while (reader_busy) @(negedge clk);
    reader_busy = 1'b1;
    sges.delete();
    rsp = '0;
    @(negedge clk);
    rec_rd_valid = 1'b1;
    rec_rd.slot  = slot;
    rec_rd.rec   = rec;
    do @(negedge clk); while (!rec_rd_ready_seen);
    rec_rd_valid = 1'b0;
    waited = 0;
    while (seen_rec_rsp.size() == 0 && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (seen_rec_rsp.size() == 0) begin
      fail("no record read response");
    end else begin
      rsp = seen_rec_rsp.pop_front();
      waited = 0;
      while (sges.size() < int'(rsp.hdr.num_sge) && waited < 400) begin
        @(negedge clk);
        waited++;
        while (seen_rec_sge.size() > 0) sges.push_back(seen_rec_sge.pop_front());
      end
      check(sges.size() == int'(rsp.hdr.num_sge), "SGE count of a record read");
    end
    reader_busy = 1'b0;
  endtask

  // The walk nr_req makes for every restart: from the named record through
  // its successors. Cases that need the record contents hold the walks.
  bit             walk_hold;
  nr_rec_rd_rsp_t walk_headers[$];
  nr_sge_beat_t   walk_sges   [$];

  initial begin
    walk_hold   = 1'b0;
    reader_busy = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && !walk_hold && walk_queue.size() > 0) begin
        nr_restart_t    start;
        nr_rec_t        rec;
        bit             more;
        nr_rec_rd_rsp_t rsp;
        nr_sge_beat_t   sges  [$];
        start = walk_queue.pop_front();
        rec   = start.rec;
        more  = 1'b1;
        while (more) begin
          read_record(start.slot, rec, rsp, sges);
          walk_headers.push_back(rsp);
          foreach (sges[index]) walk_sges.push_back(sges[index]);
          more = rsp.next_valid;
          rec  = rsp.next;
        end
      end
    end
  end

  task automatic rec_read_back(nr_slot_t slot, wr_t wr);
    nr_rec_rd_rsp_t got;
    nr_sge_beat_t   sges[$];
    read_record(slot, wr.rec, got, sges);
    check(got.hdr.wr_id == wr.wr_id && got.hdr.first_psn == wr.first && got.rec == wr.rec,
          "record read back with the wrong header");
    check(got.next_valid, "record read back without its successor");
    check(sges.size() == wr.sges.size(), "SGE count read back");
    foreach (wr.sges[index]) begin
      if (index < sges.size()) begin
        check(sges[index].sge == wr.sges[index], $sformatf("SGE %0d read back wrong", index));
        check(sges[index].last == (index == wr.sges.size() - 1), "SGE last flag");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Restart rules found by model checking
  // ---------------------------------------------------------------------------

  // Restart-pending lasts until the oldest unacknowledged PSN reaches the
  // next new PSN of the restart, so an ACK that makes progress short of it
  // does not let a sequence-error NAK restart and count again.
  task automatic case_recovery(nr_slot_t slot);
    nr_rec_t rec;
    int unsigned retries;
    fill(slot, 24'hfffffd, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    retries = counters[0];

    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    expect_restart(slot, posted[0].first);
    ack(slot, posted[0].first);
    settle();
    expect_completions(1);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // The resend is still under way: no restart, no count
    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    check(seen_restart.size() == 0, "sequence-error NAK restarted before the recovery PSN");
    check(counters[0] == retries + 1, $sformatf(
          "%0d retries counted, expected one", counters[0] - retries));

    // Reaching the recovery PSN ends it, and the next NAK restarts again
    ack(slot, posted[1].first + 1);
    expect_retired(slot, 2);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    expect_restart(slot, posted[0].first);
    check(counters[0] == retries + 2, "retry not counted after the recovery PSN");
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_quiet("recovery");
  endtask

  // An implicit NAK that restarts takes a retry: with a retry count of one,
  // the ACK timeout after it exhausts the count.
  task automatic case_implicit_counted(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h000a00, 1, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[0].first;
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE, 1'b0);
    settle();
    expect_restart(slot, first);
    drive_expiry(slot, TMR_ACK);
    settle();
    check(seen_restart.size() == 0, "restart after the implicit NAK used the last retry");
    expect_uevent(slot, UEV_RETRY_EXC);
    move_to_error(slot);
    expect_completions(1, WC_RETRY_EXC_ERR);
    expect_quiet("implicit counted");
  endtask

  // An ACK past a Read still missing responses restarts it once. A second
  // such ACK during the resend is no news and must not restart again.
  task automatic case_second_ack(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    int unsigned retries;
    fill(slot, 24'h000f00, 3, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    first   = posted[0].first;
    retries = counters[0];
    read_response(slot, first, OP_READ_RSP_FIRST);
    ack(slot, posted[1].first);
    settle();
    expect_restart(slot, first + 1);
    ack(slot, posted[1].first);
    settle();
    check(seen_restart.size() == 0, "second ACK past the Read restarted it again");
    check(counters[0] == retries + 1, "retries counted for one lost response");
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 2, OP_READ_RSP_LAST);
    settle();
    expect_completions(1);
    expect_rearms(slot);
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_quiet("second ack");
  endtask

  // A lost middle response of the first of two Reads restarts it. The second
  // Read's responses that overtake the resend are dropped, and after the
  // first Read completes, the resent responses of the second are taken.
  task automatic case_two_reads(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    nr_psn_t     second;
    int unsigned ignored;
    fill(slot, 24'ha0895a, 3, 3, 4);
    post(slot, WQE_READ, 5, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    first   = posted[0].first;
    second  = posted[1].first;
    ignored = counters[5];

    read_response(slot, first, OP_READ_RSP_FIRST);
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE, 1'b0);
    read_response(slot, first + 4, OP_READ_RSP_LAST, 1'b0);
    read_response(slot, second, OP_READ_RSP_FIRST, 1'b0);
    read_response(slot, second + 1, OP_READ_RSP_LAST, 1'b0);
    settle();
    expect_restart(slot, first + 2);

    // Resent responses of both Reads
    read_response(slot, first + 2, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 3, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 4, OP_READ_RSP_LAST);
    settle();
    expect_completions(1);
    expect_rearms(slot);
    answer_read(slot, second, 2);
    expect_retired(slot, 1, 1'b1);
    check(seen_restart.size() == 0, "restart after both Reads completed");
    check(counters[5] == ignored, "response of the second Read counted as unexpected");
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("two reads");
  endtask

  // During the RNR wait a sequence-error NAK neither restarts nor counts,
  // and a second RNR NAK is ignored. The RNR expiry restarts.
  task automatic case_rnr_quiet(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    nr_sge_t     sges    [$];
    int unsigned retries;
    int unsigned ignored;
    fill(slot, 24'h000b00, 1, 3, 4);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    retries = counters[0];
    ignored = counters[5];
    rnr_rewind(slot, posted[0].first, 5'd5);

    // Packets already in flight draw a sequence-error NAK, a repeated RNR
    // NAK and an ACK. A late sent report and the allocation of a WQE fetched
    // before the rewind arrive too.
    nak(slot, released[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    nak(slot, released[0].first, AETH_TYPE_RNR, 5'd6);
    ack(slot, released[1].first);
    drive_sent(slot, released[1].first);
    header           = '0;
    header.slot      = slot;
    header.wr_id     = 64'h5eed;
    header.wqe_index = released[1].wqe_index + 1'b1;
    header.opcode    = WQE_SEND;
    header.length    = 32'd8;
    header.first_psn = released[1].first + 1'b1;
    header.num_psn   = 24'd1;
    header.num_sge   = 5'd1;
    sges.push_back('{lkey: 32'h21, addr: 64'h1000_0000, length: 32'd8});
    drive_alloc(header, sges);
    wait_for_rsp(slot, REC_STOPPED, rec);
    settle();
    check(seen_restart.size() == 0, "NAK restarted the QP during the RNR wait");
    check(seen_tmr.size() == 0, "response during the RNR wait moved a timer");
    check(seen_cq.size() == 0, "completion during the RNR wait");
    check(counters[0] == retries, "retry counted during the RNR wait");
    check(counters[5] == ignored, "response during the RNR wait counted as unexpected");
    seen_tmr.delete();
    rnr_expire(slot);
    // A second expiry before the resend wakes nothing
    drive_expiry(slot, TMR_RNR);
    settle();
    check(seen_wake.size() == 0, "second wake before the resend");
    repost_released(slot);
    send_armed(slot);

    // The retry is still there for the ACK timer
    ack_timeout(slot, posted[0].first);
    check(seen_uevent.size() == 0, "retry count ran out during the RNR wait");
    check(counters[0] == retries + 1, "retries counted around the RNR wait");
    ack(slot, posted[1].first);
    expect_retired(slot, 2);
    expect_quiet("rnr quiet");
  endtask

  // rnr_retry 1: a repeated RNR NAK during the wait is not counted, and the
  // RNR NAK after the resend runs the count out. The NAKed WR completes with
  // RNR_RETRY_EXC_ERR ahead of the flushed ones.
  task automatic case_rnr_exhaust(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'hfffffe, 3, 1, 4);
    post(slot, WQE_WRITE, 2, 1'b0, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);

    // The RNR NAK on the Send acknowledges the Write before it
    nak(slot, posted[1].first, AETH_TYPE_RNR, 5'd4);
    settle();
    expect_completions(1);
    release_from(0);
    expect_rewind(slot);
    expect_timer(slot, TMR_RNR, 1'b0, 5'd4);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    nak(slot, released[0].first, AETH_TYPE_RNR, 5'd4);
    settle();
    check(seen_uevent.size() == 0 && seen_tmr.size() == 0, "repeated RNR NAK counted");
    rnr_expire(slot);
    repost_released(slot);
    send_armed(slot);

    nak(slot, posted[0].first, AETH_TYPE_RNR, 5'd4);
    settle();
    release_from(0);
    expect_uevent(slot, UEV_RETRY_EXC);
    expect_rewind(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_pool_full("rnr exhaust");
    move_to_error(slot);
    flush_released(slot, WC_RNR_RETRY_EXC_ERR);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("rnr exhaust");
  endtask

  // A fatal NAK during the RNR wait stops the QP, and its status goes to the
  // NAKed WR in the flush.
  task automatic case_rnr_fatal(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h000c00, 3, 7, 4);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 2, 1'b0, REC_OK, rec);
    send_armed(slot);
    rnr_rewind(slot, posted[0].first, 5'd7);
    nak(slot, released[0].first, AETH_TYPE_NAK, NAK_REMOTE_ACCESS);
    settle();
    expect_uevent(slot, UEV_QP_ERROR);
    drive_expiry(slot, TMR_RNR);
    settle();
    check(seen_wake.size() == 0, "RNR expiry woke a stopped QP");
    move_to_error(slot);
    flush_released(slot, WC_REM_ACCESS_ERR);
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("rnr fatal");
  endtask

  // Response PSNs: stale ones are dropped silently, unexpected ones counted
  task automatic case_classify(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    int unsigned ignored;
    fill(slot, 24'h000002, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    first   = posted[0].first;
    ignored = counters[5];
    ack(slot, first - 1);
    ack(slot, first - 5);
    ack(slot, first + 2);
    nak(slot, first + 2, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    read_response(slot, first + 5, OP_READ_RSP_ONLY, 1'b0);
    settle();
    check(counters[5] == ignored + 3, $sformatf(
          "%0d responses counted as unexpected, expected 3", counters[5] - ignored));
    check(seen_restart.size() == 0 && seen_cq.size() == 0, "stale or unexpected response acted on");
    ack(slot, first + 1);
    expect_retired(slot, 1);
    expect_quiet("classify");
  endtask

  // An ACK expiry that arrives while newer requests for that timer still wait
  // to reach nr_tmr belongs to an older arm and must not restart the QP.
  task automatic case_stale_expiry(nr_slot_t slot);
    nr_rec_t     rec;
    int unsigned handshakes;
    fill(slot, 24'h000c00, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    tmr_block = 1'b1;
    send_all(slot);
    ack(slot, posted[0].first);
    settle();
    expect_completions(1);
    drive_expiry(slot, TMR_ACK);
    settle();
    check(seen_restart.size() == 0, "stale ACK expiry restarted the QP");

    // The re-arm of the ACK is merged into the arm still queued
    handshakes = tmr_handshakes;
    tmr_block  = 1'b0;
    settle();
    check(tmr_handshakes == handshakes + 1, $sformatf(
          "%0d timer requests after the release, expected one merged arm",
          tmr_handshakes - handshakes));
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // An expiry after the requests went out acts
    ack_timeout(slot, posted[0].first);
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    expect_quiet("stale expiry");
  endtask

  // An ACK expiry waits for the answers stored before it. One that makes
  // progress supersedes it, and one that makes none lets it restart the QP.
  task automatic case_expiry_hold(nr_slot_t slot);
    nr_rec_t            rec;
    nr_psn_t            first;
    logic    [STAT_W-1:0] timeouts_before;
    fill(slot, 24'h00d000, 3, 3, 4);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    first = posted[0].first;
    send_armed(slot);
    timeouts_before = counters[4];

    // Progress stored ahead of the expiry
    answers_early++;
    answers_stored++;
    drive_expiry(slot, TMR_ACK);
    settle();
    check(seen_restart.size() == 0 && seen_wake.size() == 0,
          "ACK expiry acted ahead of an answer stored before it");
    ack(slot, first);
    settle();
    expect_rearms(slot);
    check(seen_restart.size() == 0, "ACK expiry restarted the QP after progress ahead of it");
    check(counters[4] == timeouts_before, "held ACK expiry counted as a timeout");

    // A duplicate stored ahead is no progress
    answers_early++;
    answers_stored++;
    drive_expiry(slot, TMR_ACK);
    settle();
    check(seen_restart.size() == 0, "ACK expiry acted ahead of a duplicate stored before it");
    ack(slot, first);
    settle();
    expect_restart(slot, first + 1);
    check(counters[4] == timeouts_before + 1, "ACK expiry behind a duplicate not counted");
    check(seen_tmr.size() == 0, "ACK timer armed by a timeout restart");
    drive_sent(slot, first + 1);
    drive_sent(slot, first + 2);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // With nothing stored ahead the expiry acts at once
    ack_timeout(slot, first + 1);
    drive_sent(slot, first + 2);
    ack(slot, first + 2);
    expect_retired(slot, 1);
    expect_quiet("expiry hold");
  endtask

  // Three WRs of one slot sent and restarted from the first by a NAK, with
  // the restart walk held
  task automatic held_walk_of_three(nr_slot_t slot, nr_psn_t sq_psn);
    nr_rec_t rec;
    walk_hold = 1'b1;
    walk_headers.delete();
    walk_sges.delete();
    fill(slot, sq_psn, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    expect_restart(slot, posted[0].first);
  endtask

  // Records retired while a restart walk of their slot is still to come keep
  // their contents: another QP cannot take them until the walk has read them.
  task automatic case_record_reuse(nr_slot_t slot, nr_slot_t other);
    nr_rec_t     rec;
    wr_t         first_qp  [$];
    int unsigned taken;
    int unsigned sge_total;
    held_walk_of_three(slot, 24'h000d00);
    first_qp = posted;
    ack(slot, posted[2].first + 1);
    expect_retired(slot, 3);

    // Another QP takes every record it can get
    fill(other, 24'h000e00, 3, 3, 16);
    for (taken = 0; taken < Cfg.num_records - first_qp.size(); taken++) begin
      post(other, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    end
    post(other, WQE_WRITE, 1, 1'b0, REC_NO_RECORD, rec);
    settle();

    // The walk reads the first QP's records unchanged, and then they free
    walk_hold = 1'b0;
    settle(Settle + 60);
    check(walk_headers.size() == first_qp.size(), $sformatf(
          "walk read %0d records, expected %0d", walk_headers.size(), first_qp.size()));
    sge_total = 0;
    foreach (first_qp[index]) begin
      if (index < walk_headers.size()) begin
        check(
            walk_headers[index].rec == first_qp[index].rec &&
                  walk_headers[index].hdr.wr_id == first_qp[index].wr_id &&
                  walk_headers[index].hdr.slot == slot,
            $sformatf("walk record %0d was reused under the read", index));
        check(walk_headers[index].next_valid == (index + 1 < first_qp.size()),
              "walk successor flag");
      end
      foreach (first_qp[index].sges[sge]) begin
        if (sge_total < walk_sges.size()) begin
          check(walk_sges[sge_total].sge == first_qp[index].sges[sge], $sformatf(
                "walk SGE %0d of record %0d overwritten", sge, index));
        end
        sge_total++;
      end
    end
    check(walk_sges.size() == sge_total, "walk SGE count");
    expect_wake(other, WAKE_RECORD);
    post(other, WQE_WRITE, 1, 1'b0, REC_OK, rec);
    send_all(other);
    settle();
    expect_timer(other, TMR_ACK, 1'b0, 5'd14);
    ack(other, posted[posted.size()-1].first);
    settle(Settle + 12 * Cfg.num_records);
    expect_completions(posted.size());
    expect_timer(other, TMR_ACK, 1'b1, 5'd0);
    expect_quiet("record reuse");
  endtask

  // A restart walk held until an ACK has retired the first two of its three
  // records: those two read back retired and the third does not.
  task automatic case_restart_retired(nr_slot_t slot);
    wr_t named[$];
    held_walk_of_three(slot, 24'h000f00);
    named = posted;
    ack(slot, posted[1].first);
    settle();
    expect_completions(2);
    expect_rearms(slot);

    walk_hold = 1'b0;
    settle(Settle + 60);
    check(walk_headers.size() == named.size(), $sformatf(
          "walk read %0d records, expected %0d", walk_headers.size(), named.size()));
    foreach (named[index]) begin
      if (index < walk_headers.size()) begin
        check(walk_headers[index].rec == named[index].rec, "walk read the wrong record");
        check(walk_headers[index].retired == (index < 2), $sformatf(
              "walk record %0d read back with retired %0b", index, walk_headers[index].retired));
      end
    end
    ack(slot, posted[0].first + 1);
    expect_retired(slot, 1);
    expect_quiet("restart retired");
  endtask

  // nr_req leaves the allocation responses untaken. Sent reports, ACKs and
  // completions of the slot go on while the response queue is full.
  task automatic case_rsp_held(nr_slot_t slot);
    nr_rec_t rec;
    wr_t     held[$];
    fill(slot, 24'h001100, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec, 1);

    // Six responses fill the queue up to its room margin
    rsp_block = 1'b1;
    for (int unsigned index = 0; index < 6; index++) begin
      nr_rec_hdr_t header;
      wr_t         wr;
      make_wr(slot, WQE_WRITE, 1, 1'b1, 1, header, wr);
      next_psn = next_psn + 1;
      held.push_back(wr);
      drive_alloc(header, wr.sges);
    end
    settle();
    check(32'(u_dut.u_queues.rsp_count) == 6, $sformatf(
          "%0d allocation responses held, expected 6", u_dut.u_queues.rsp_count));

    send_armed(slot);
    // Every sent PSN is acknowledged, so the records not yet sent leave the
    // timer cancelled until their first packet
    ack(slot, posted[1].first);
    expect_retired(slot, 2);

    rsp_block = 1'b0;
    foreach (held[index]) begin
      wait_for_rsp(slot, REC_OK, rec);
      held[index].rec = rec;
      posted.push_back(held[index]);
    end
    send_armed(slot);
    ack(slot, posted[posted.size()-1].first);
    settle();
    expect_completions(held.size());
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_quiet("responses held");
  endtask

  // The translation unit takes no request while an answer waits. One response
  // overlaps more SGEs than the translation queue holds, so the answers must be
  // taken while the walk of its job still runs.
  task automatic case_walk_answers(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h001200, 3, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 12);
    send_armed(slot);
    xlat_hold = 1'b1;
    answer_read(slot, posted[0].first, 2);
    expect_retired(slot, 1, 1'b1, 600);
    xlat_hold = 1'b0;
    expect_quiet("walk answers");
  endtask

  // A fatal NAK for a later WR that arrives while the Read ahead of it still
  // writes its responses: the Read completes with success after its writes,
  // the NAKed WR takes the NAK's status and the Write behind it flushes. The
  // move to Error comes before the writes are done, so the flush waits.
  task automatic case_fatal_placing(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h001300, 3, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 3);
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    first       = posted[0].first;
    writes_slow = 1'b1;
    answer_read(slot, first, 2);
    nak(slot, posted[1].first, AETH_TYPE_NAK, NAK_INVALID_REQUEST);
    settle();
    check(seen_cq.size() == 0, "completion while the Read ahead of the NAK still writes");
    expect_uevent(slot, UEV_QP_ERROR);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    modify_state(slot, QPS_ERR);
    settle(400);
    writes_slow = 1'b0;
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_timer(slot, TMR_RNR, 1'b1, 5'd0);
    expect_completions(1);
    expect_completions(1, WC_REM_INV_REQ_ERR);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_pool_full("fatal placing");
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("fatal placing");
  endtask

  // A fatal NAK at the PSN of a Write behind a Read that misses its last
  // response (or every response) completes the Write with the NAK's status
  // and the Read, never answered in full, with WC_WR_FLUSH_ERR.
  task automatic case_fatal_behind_read(nr_slot_t slot, int unsigned answered, logic [4:0] code,
                                        logic [7:0] status);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'hfffffd, 3, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 2);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[0].first;
    for (int unsigned index = 0; index < answered; index++) begin
      read_response(slot, first + nr_psn_t'(index),
                    (index == 0) ? OP_READ_RSP_FIRST : OP_READ_RSP_MIDDLE);
    end
    settle();
    if (answered != 0) expect_rearms(slot);

    nak(slot, posted[1].first, AETH_TYPE_NAK, code);
    settle();
    check(seen_cq.size() == 0, "completion before the move to Error");
    expect_uevent(slot, UEV_QP_ERROR);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    move_to_error(slot);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_completions(1, status);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_pool_full("fatal behind a Read");
    check(!hold[slot[5:0]], "hold set after the flush");
    expect_quiet("fatal behind a Read");
  endtask

  // The responses of a Read are lost on every pass while its restart is
  // pending, the Atomic behind it is answered and an ACK covers both. The
  // Read and the Atomic stay unretired and the ACK timer restarts the Read.
  task automatic case_restart_answers_lost(nr_slot_t slot);
    nr_rec_t          rec;
    nr_psn_t          first;
    nr_rx_slot_desc_t desc;
    logic      [63:0] value;
    fill(slot, 24'he4eec7, 3, 3, 4);
    post(slot, WQE_SEND, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_CMP_SWAP, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[1].first;
    ack(slot, posted[0].first + 1);
    settle();
    expect_completions(1);
    expect_rearms(slot);

    // The atomic acknowledge behind the lost responses restarts the Read
    value = {32'(next_random()), 32'(next_random())};
    desc = aeth_desc(slot, OP_ATOMIC_ACK, posted[1].first, 8'd0);
    desc.desc.psn = first + 2;
    desc.desc.swap_add = value;
    drive_rx(desc);
    settle();
    expect_restart(slot, first);

    // The resend meets the same loss, and the peer acknowledges the Send
    send_all(slot);
    settle();
    desc.desc.rxb_addr = '0;
    drive_rx(desc);
    ack(slot, posted[2].first + 1);
    settle();
    check(seen_restart.size() == 0, "restart while the first is pending");
    check(seen_cq.size() == 0, "completion of a Read or Atomic never answered");
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    settle();
    check(seen_tmr.size() == 0 || !seen_tmr[$].cancel, "ACK timer cancelled with a Read unanswered");
    seen_tmr.delete();

    // The timer restarts the Read, and the answers complete every WR
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, first);
    seen_tmr.delete();
    send_all(slot);
    settle();
    answer_read(slot, first, 2);
    expect_placement(first + 2, '0, 8, 1'b1, value);
    drive_rx(desc);
    ack(slot, posted[3].first);
    settle();
    expect_completions(4);
    seen_tmr.delete();
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("restart answers lost");
  endtask

  // The last ACK timer request of the slot in the monitor arms the timer
  function automatic logic ack_timer_left_armed(nr_slot_t slot);
    logic armed;
    armed = 1'b1;
    foreach (seen_tmr[index]) begin
      if (seen_tmr[index].slot == slot && seen_tmr[index].kind == TMR_ACK) begin
        armed = !seen_tmr[index].cancel;
      end
    end
    return armed;
  endfunction

  // A restart from a Read is pending, the resent Read and the Compare and
  // Swap behind it get no answers, and the peer acknowledges a Send first
  // sent after the restart, with the next WR allocated but not sent. The
  // Read and the Compare and Swap stay unretired, the ACK timer stays armed
  // and the ACK restarts the Read as an implicit NAK.
  task automatic case_ack_past_pending_read(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    nr_psn_t     later;
    int unsigned retries;
    fill(slot, 24'he4eec5, 7, 3, 4);
    post(slot, WQE_SEND, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_CMP_SWAP, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    ack(slot, posted[0].first + 1);
    settle();
    expect_completions(1);
    expect_rearms(slot);
    first = posted[0].first;

    // The timer restarts the Read and the resend meets the same loss
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, first);
    retries = counters[0];
    send_all(slot);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    later = posted[3].first;
    drive_sent(slot, later);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    settle();
    seen_tmr.delete();

    // The ACK of the later Send covers both unanswered records
    ack(slot, later);
    settle();
    check(seen_cq.size() == 0, "completion past a Read and an Atomic never answered");
    check(ack_timer_left_armed(slot), "ACK timer cancelled with a Read and an Atomic unanswered");
    expect_restart(slot, first);
    check(counters[0] == retries + 1, "implicit NAK past the pending restart not counted once");
    seen_tmr.delete();

    // Answers to the second resend complete every WR sent
    for (int unsigned index = 0; index < 4; index++) drive_sent(slot, posted[index].first);
    answer_read(slot, first, 2);
    atomic_ack(slot, first + 2);
    ack(slot, later);
    settle();
    expect_completions(4);
    check(!ack_timer_left_armed(slot), "ACK timer armed with no sent PSN unacknowledged");
    seen_tmr.delete();
    drive_sent(slot, posted[0].first);
    ack(slot, posted[0].first);
    settle();
    expect_completions(1);
    seen_tmr.delete();
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("ack past pending read");
  endtask

  // A sequence-error NAK and a response gap at or past the recovery PSN come
  // from packets first sent after the restart, so they restart at once and
  // count a retry, while a restart is still pending.
  task automatic case_nak_past_recovery(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    int unsigned retries;
    fill(slot, 24'hfffffe, 7, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    send_armed(slot);
    first = posted[0].first;
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, first);
    seen_tmr.delete();

    // The resent Read keeps its first response only
    send_all(slot);
    read_response(slot, first, OP_READ_RSP_FIRST);
    settle();
    seen_tmr.delete();

    // A Write sent after the restart loses its second packet
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    drive_sent(slot, posted[1].first);
    drive_sent(slot, posted[1].first + 1);
    drive_sent(slot, posted[1].first + 2);
    settle();
    seen_tmr.delete();
    retries = counters[0];
    nak(slot, posted[1].first + 1, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    expect_restart(slot, first + 1);
    check(counters[0] == retries + 1, "NAK past the recovery PSN not counted");
    seen_tmr.delete();
    read_response(slot, first + 1, OP_READ_RSP_LAST);
    settle();
    expect_completions(1);
    seen_tmr.delete();
    ack(slot, posted[0].first + 2);
    settle();
    expect_completions(1);
    seen_tmr.delete();

    // A Read sent after the restart of a Write loses its first response
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_all(slot);
    settle();
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, posted[0].first);
    drive_sent(slot, posted[0].first);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 1);
    drive_sent(slot, posted[1].first);
    settle();
    seen_tmr.delete();
    retries = counters[0];
    read_response(slot, posted[1].first + 1, OP_READ_RSP_MIDDLE, 1'b0);
    settle();
    expect_completions(1);
    expect_restart(slot, posted[0].first);
    check(counters[0] == retries + 1, "response gap past the recovery PSN not counted");
    seen_tmr.delete();
    first = posted[0].first;
    answer_read(slot, first, 3);
    settle();
    expect_completions(1);
    seen_tmr.delete();
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("nak past recovery");
  endtask

  // The atomic acknowledge of a Fetch and Add is lost on every pass, and
  // the peer acknowledges everything behind it again each time. The first
  // ACK of those PSNs is progress and restarts the atomic, the repeats are
  // not, so the QP reaches RETRY_EXC_ERR after exactly the retry count of
  // restarts without progress. With replay set, the replayed acknowledge
  // arrives on the third pass and completes the atomic and every WR behind
  // it.
  task automatic case_atomic_ack_lost(nr_slot_t slot, int unsigned retry, logic replay);
    nr_rec_t     rec;
    nr_psn_t     first;
    nr_psn_t     last;
    int unsigned restarts;
    fill(slot, 24'h0000b9, retry, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    ack(slot, posted[0].first + 1);
    settle();
    expect_completions(1);
    expect_rearms(slot);
    first = posted[0].first;
    last  = posted[2].first + 1;

    // A timeout first, then the first ACK past the atomic: progress, and no
    // implicit NAK while the restart is pending
    drive_expiry(slot, TMR_ACK);
    settle();
    expect_restart(slot, first);
    restarts = 1;
    send_all(slot);
    ack(slot, last);
    settle();
    check(seen_restart.size() == 0, "ACK short of the recovery PSN restarted the atomic");
    check(seen_cq.size() == 0, "completion past an atomic never answered");
    seen_tmr.delete();

    // Passes whose only answers repeat the ACK
    for (int unsigned attempt = 0; attempt < retry; attempt++) begin
      drive_expiry(slot, TMR_ACK);
      settle();
      expect_restart(slot, first);
      restarts++;
      send_all(slot);
      if (replay && attempt == 1) begin
        atomic_ack(slot, first);
      end
      ack(slot, last);
      settle();
      if (replay && attempt == 1) break;
      check(seen_restart.size() == 0, "repeated ACK restarted the atomic");
      check(ack_timer_left_armed(slot), "ACK timer cancelled with an atomic unanswered");
      seen_tmr.delete();
    end

    if (replay) begin
      expect_completions(3);
      check(!ack_timer_left_armed(slot), "ACK timer armed with every sent PSN acknowledged");
      seen_tmr.delete();
      check(seen_uevent.size() == 0, "retry count ran out while answers arrived");
    end else begin
      check(restarts == retry + 1, $sformatf("%0d restarts before the last timeout", restarts));
      drive_expiry(slot, TMR_ACK);
      settle();
      check(seen_restart.size() == 0, "restart after the retry count ran out");
      expect_uevent(slot, UEV_RETRY_EXC);
      seen_tmr.delete();
      move_to_error(slot);
      expect_completions(1, WC_RETRY_EXC_ERR);
      expect_completions(2, WC_WR_FLUSH_ERR);
    end
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet(replay ? "atomic ack replayed" : "atomic ack lost");
  endtask

  // A sequence-error NAK past an Atomic or Read whose responses are missing
  // acknowledges the Write before it and restarts at the first missing
  // response, inside that record.
  task automatic case_nak_past_response(nr_slot_t slot, logic atomic);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'hfffffe, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    if (atomic) begin
      post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec);
    end else begin
      post(slot, WQE_READ, 3, 1'b1, REC_OK, rec);
    end
    post(slot, WQE_SEND, 1, 1'b0, REC_OK, rec);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[1].first;

    // The Read keeps its first response, the Atomic loses its only one
    if (!atomic) begin
      read_response(slot, first, OP_READ_RSP_FIRST);
      settle();
      expect_completions(1);
      expect_rearms(slot);
    end

    // NAK at the second Write, after the request before it was lost
    nak(slot, posted[atomic ? 3 : 2].first, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle();
    if (atomic) expect_completions(1);
    expect_restart(slot, atomic ? first : first + 1);

    // Responses to the resent request complete it
    if (atomic) begin
      atomic_ack(slot, first);
    end else begin
      read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
      read_response(slot, first + 2, OP_READ_RSP_LAST);
    end
    settle();
    expect_completions(1);
    expect_rearms(slot);

    // The resent Send and Write are acknowledged
    ack(slot, posted[1].first + 1);
    expect_retired(slot, 2);
    expect_quiet(atomic ? "NAK past an Atomic" : "NAK past a Read");
  endtask

  // A sequence-error NAK and a response gap that land behind a Read whose
  // responses are all in but still being written act only once that Read
  // has retired, so the restart names the record that holds its PSN.
  task automatic case_nak_placing(nr_slot_t slot);
    nr_rec_t     rec;
    nr_psn_t     first;
    nr_psn_t     second;
    int unsigned retries;
    fill(slot, 24'hfffffd, 3, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    send_armed(slot);
    first       = posted[0].first;
    retries     = counters[0];
    writes_slow = 1'b1;
    answer_read(slot, first, 2);
    nak(slot, posted[1].first + 1, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR);
    settle(40);
    check(seen_restart.size() == 0, "restart while the Read ahead of the NAK still writes");
    settle(500);
    writes_slow = 1'b0;
    expect_completions(1);
    expect_rearms(slot);
    expect_restart(slot, posted[0].first + 1);
    check(counters[0] == retries + 1, "NAK behind a placing Read not counted once");
    ack(slot, posted[0].first + 2);
    expect_retired(slot, 1);

    // Gap in the responses of the second of two Reads
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 2);
    send_armed(slot);
    first       = posted[0].first;
    second      = posted[1].first;
    writes_slow = 1'b1;
    read_response(slot, first, OP_READ_RSP_ONLY);
    read_response(slot, second + 1, OP_READ_RSP_MIDDLE, 1'b0);
    settle(40);
    check(seen_restart.size() == 0, "restart while the Read ahead of the gap still writes");
    settle(500);
    writes_slow = 1'b0;
    expect_completions(1);
    expect_rearms(slot);
    expect_restart(slot, second);
    answer_read(slot, second, 3);
    expect_retired(slot, 1, 1'b1);
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("nak placing");
  endtask

  // A coalesced ACK past a Read that is still writing its last response
  // completes the Write behind it once the Read has retired
  task automatic case_ack_placing(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h003000, 3, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 3);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    first       = posted[0].first;
    writes_slow = 1'b1;
    answer_read(slot, first, 2);
    ack(slot, posted[1].first + 1);
    settle(540);
    writes_slow = 1'b0;
    expect_completions(2);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("ack placing");
  endtask

  // A coalesced ACK that arrives while earlier Reads and an Atomic are still
  // writing their responses completes the Write between them, and every WR
  // completes with no restart.
  task automatic case_ack_behind_reads(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h000036, 7, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 4, 1'b1, REC_OK, rec, 2);
    post(slot, WQE_READ, 8, 1'b1, REC_OK, rec, 3);
    send_armed(slot);
    writes_slow = 1'b1;

    // Responses in order, the ACK of the Write coalesced into the next Read's
    first = posted[0].first;
    answer_read(slot, first, 3);
    atomic_ack(slot, posted[1].first);
    for (int unsigned index = 3; index < 5; index++) begin
      first = posted[index].first;
      answer_read(slot, first, posted[index].count);
    end
    ack(slot, posted[4].first + 7);
    settle(200);
    writes_slow = 1'b0;
    settle(2500);
    check(seen_restart.size() == 0, "restart on a link that lost nothing");
    expect_completions(5);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("ack behind reads");
  endtask

  // The ACK timer follows progress: an ACK of every sent PSN cancels it
  // although packets are still to be sent, the next packet arms it, a report
  // of an acknowledged packet does not, and every response that advances the
  // oldest Read moves it on.
  task automatic case_ack_timer(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'h7ffffe, 3, 3, 4);
    post(slot, WQE_WRITE, 4, 1'b1, REC_OK, rec);
    first = posted[0].first;
    drive_sent(slot, first);
    drive_sent(slot, first + 1);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    ack(slot, first + 1);
    settle();
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    drive_sent(slot, first + 1);
    settle();
    check(seen_tmr.size() == 0, "report of an acknowledged packet armed the ACK timer");
    drive_sent(slot, first + 2);
    drive_sent(slot, first + 3);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    check(seen_tmr.size() == 0, "second packet armed the ACK timer again");
    ack(slot, first + 3);
    expect_retired(slot, 1);

    // Responses of a Read, one at a time
    post(slot, WQE_READ, 6, 1'b1, REC_OK, rec, 2);
    send_armed(slot);
    first = posted[0].first;
    for (int unsigned index = 0; index < 6; index++) begin
      read_response(
          slot, first + nr_psn_t'(index),
          (index == 0) ? OP_READ_RSP_FIRST : (index == 5) ? OP_READ_RSP_LAST : OP_READ_RSP_MIDDLE);
      settle(40);
      if (index < 5) begin
        expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
        check(seen_tmr.size() == 0, "one response armed the ACK timer twice");
      end
      if (index == 2) begin
        read_response(slot, first + 1, OP_READ_RSP_MIDDLE, 1'b0);
        settle(40);
        check(seen_tmr.size() == 0, "duplicate response moved the ACK timer");
      end
    end
    expect_retired(slot, 1, 1'b1);
    check(!hold[slot[5:0]], "hold set with nothing outstanding");
    expect_quiet("ack timer");
  endtask

  // Zero-length SGEs between and around the SGEs of a Read place nothing
  task automatic case_zero_sges(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    wr_t         wr;
    nr_sge_t     sges   [$];
    fill(slot, 24'h001400, 3, 3, 4);
    make_wr(slot, WQE_READ, 2, 1'b1, 4, header, wr);
    foreach (wr.sges[index]) begin
      nr_sge_t empty;
      empty        = wr.sges[index];
      empty.length = 0;
      empty.lkey   = 32'h41 + index;
      sges.push_back(empty);
      sges.push_back(wr.sges[index]);
    end
    sges.push_back(sges[0]);
    wr.sges        = sges;
    header.num_sge = 5'(sges.size());
    drive_alloc(header, wr.sges);
    wait_for_rsp(slot, REC_OK, rec);
    wr.rec = rec;
    posted.push_back(wr);
    next_psn = next_psn + 2;
    send_armed(slot);
    answer_read(slot, posted[0].first, 2);
    expect_retired(slot, 1, 1'b1, 300);
    expect_quiet("zero-length SGEs");
  endtask

  // Placement rate: a 64-packet Read at PMTU 256 answered back to back. The
  // tracker takes responses as fast as it places them once the job queue is
  // full, so the rate is the spacing of responses 16 to 48 taken.
  task automatic case_place_rate(nr_slot_t slot, int unsigned sge_count,
                                 output int unsigned cycles);
    nr_rec_t rec;
    nr_psn_t first;
    longint  start;
    longint  taken [64];
    packet_bytes = 256;
    mtu_code     = MTU_256;
    fill(slot, 24'h001500, 3, 3, 4);
    post(slot, WQE_READ, 64, 1'b1, REC_OK, rec, sge_count);
    send_armed(slot);
    first = posted[0].first;
    start = cycle;
    for (int unsigned index = 0; index < 64; index++) begin
      read_response(
          slot, first + nr_psn_t'(index),
          (index == 0) ? OP_READ_RSP_FIRST : (index == 63) ? OP_READ_RSP_LAST : OP_READ_RSP_MIDDLE);
      taken[index] = cycle;
    end
    while (seen_cq.size() == 0 && cycle - start < 20000) @(negedge clk);
    cycles = int'(taken[48] - taken[16]);
    $display("nr_rtx_tb: PMTU 256, %0d SGEs: 32 responses taken in %0d cycles, 64 placed in %0d",
             sge_count, cycles, cycle - start);
    expect_retired(slot, 1, 1'b1);
    packet_bytes = 1024;
    mtu_code     = MTU_1024;
    expect_quiet("placement rate");
  endtask

  // Slice READ returns the tracker fields
  task automatic case_slice_read(nr_slot_t slot);
    nr_slice_req_t request;
    fill(slot, 24'h123456, 5, 6, 7);
    request      = '0;
    request.op   = SLICE_READ;
    request.slot = slot;
    drive_slice(request);
    settle();
    check(seen_slice.size() == 1, "one slice response per READ");
    if (seen_slice.size() > 0) begin
      nr_slice_rsp_t got;
      got = seen_slice.pop_front();
      check(
          got.slot == slot && got.qpc.dyn.una_psn == 24'h123456 &&
            got.qpc.attr.retry_cnt == 4'd5 && got.qpc.attr.rnr_retry == 4'd6 &&
            got.qpc.attr.max_rd_atomic == 8'd7 && got.qpc.attr.path_mig_state == 8'(MIG_ARMED) &&
            got.qpc.attr.qpn == '0,
          "slice READ fields");
    end
    seen_slice.delete();
  endtask

  // A two-packet Write sent on a filled slot, then the given number of ACK
  // timeouts while nr_req takes no restart. A timeout restart leaves the
  // timer idle, so a late sent report of the first packet arms it before
  // each later timeout.
  task automatic hold_restarts(nr_slot_t slot, nr_psn_t base, int unsigned timeouts,
                               output nr_psn_t first);
    nr_rec_t rec;
    fill(slot, base, 7, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_armed(slot);
    first = posted[0].first;

    restart_block = 1'b1;
    for (int unsigned attempt = 0; attempt < timeouts; attempt++) begin
      if (attempt != 0) begin
        drive_sent(slot, first);
        settle();
      end
      drive_expiry(slot, TMR_ACK);
      settle();
    end
  endtask

  // An allocation is answered while nr_req takes no restart. The restart
  // queue keeps room for three of its eight entries, so five restarts wait
  // in it, the sixth is owed, and the seventh timeout waits until the owed
  // restart has been sent.
  task automatic case_restart_held(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    hold_restarts(slot, 24'h000500, 7, first);
    check(seen_restart.size() == 0, "restart taken while the queue is held");
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    drive_sent(slot, posted[1].first);
    restart_block = 1'b0;
    settle(100);

    check(seen_restart.size() == 7, $sformatf("%0d restarts, expected 7", seen_restart.size()));
    while (seen_restart.size() > 0) begin
      nr_restart_t got;
      got = seen_restart.pop_front();
      check(
          got.slot == slot && got.kind == RESTART_GO_BACK && got.psn == first &&
                got.rec == posted[0].rec,
          $sformatf("restart from %0h, expected %0h", got.psn, first));
    end
    for (int unsigned attempt = 0; attempt < 7; attempt++) expect_wake(slot, WAKE_RESTART);
    for (int unsigned attempt = 1; attempt < 7; attempt++) expect_timer(slot, TMR_ACK, 1'b0, 5'd14);

    // The last restart left the timer idle, so the ACK has nothing to cancel
    ack(slot, posted[1].first);
    settle();
    expect_completions(2);
    expect_quiet("restart held");
  endtask

  // With the restart queue held full, an ACK must still be taken and
  // complete its WR. Its record release drops the restart the slot owes,
  // so only the five queued restarts reach nr_req.
  task automatic case_restart_owed(nr_slot_t slot);
    nr_psn_t first;
    hold_restarts(slot, 24'h000900, 6, first);
    ack(slot, first + 1);
    settle();
    check(seen_restart.size() == 0, "restart taken while the queue is held");
    expect_completions(1);

    restart_block = 1'b0;
    settle(100);
    check(seen_restart.size() == 5, $sformatf("%0d restarts, expected 5", seen_restart.size()));
    while (seen_restart.size() > 0) begin
      nr_restart_t got;
      got = seen_restart.pop_front();
      check(got.slot == slot && got.kind == RESTART_GO_BACK && got.psn == first, $sformatf(
            "restart from %0h, expected %0h", got.psn, first));
    end
    for (int unsigned attempt = 0; attempt < 6; attempt++) expect_wake(slot, WAKE_RESTART);
    for (int unsigned attempt = 1; attempt < 6; attempt++) expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    expect_quiet("restart owed");
  endtask

  // Reset with records outstanding, a FILL presented through the reset and
  // taken in the first cycle ready rises, then normal traffic.
  task automatic case_reset(nr_slot_t slot);
    nr_rec_t       rec;
    nr_slice_req_t request;
    fill(slot, 24'h000700, 3, 3, 4);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec);
    send_all(slot);
    read_response(slot, posted[1].first, OP_READ_RSP_FIRST);

    @(negedge clk);
    rst_n           = 1'b0;
    answers_stored  = '0;
    answers_early   = 0;
    request         = '0;
    request.op      = SLICE_FILL;
    request.slot    = slot;
    request.qpc     = qp_image(24'h000800, 3, 3, 4, 1'b0);
    slice_req_valid = 1'b1;
    slice_req       = request;
    repeat (3) begin
      @(negedge clk);
      check(
          !slice_req_ready && !rx_rsp_ready && !rec_alloc_ready && !sent_ready &&
            !tmr_expiry_ready && !rec_rd_ready && !sge_wr_ready,
          "input ready during reset");
      check(
          !cq_valid && !wake_valid && !restart_valid && !tmr_req_valid && !uevent_valid &&
            !rec_alloc_rsp_valid && !rxb_free_valid && !place_xlat_req_valid &&
            !place_wr_req_valid,
          "output valid during reset");
      check(hold == '0, "hold set during reset");
    end
    seen_cq.delete();
    seen_wake.delete();
    seen_restart.delete();
    seen_tmr.delete();
    seen_uevent.delete();
    flush_done_seen = 0;
    flush_done_owed = 0;
    seen_rsp.delete();
    seen_rxb.delete();
    seen_slice.delete();
    expected_rxb.delete();
    expected_xlat.delete();
    expected_wr.delete();
    expected_data.delete();
    pieces.delete();
    done_due.delete();
    done_error.delete();
    read_due.delete();
    walk_queue.delete();
    rst_n = 1'b1;
    do @(negedge clk); while (!slice_req_ready_seen);
    slice_req_valid = 1'b0;
    posted.delete();
    next_psn = 24'h000800;
    sig_all  = 1'b0;

    // The pools refill before records are taken again
    settle(Cfg.num_sges + 20);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);
    ack(slot, posted[0].first);
    expect_retired(slot, 1);
    check(seen_tmr.size() == 0, "timer requests left after reset");
    expect_quiet("reset");
  endtask

  // A placement write that fails completes its Read or Atomic with
  // LOC_QP_OP_ERR after the WRs ahead of it and moves the QP to Error, so
  // the Write behind flushes although its ACK came in.
  task automatic case_write_error(nr_slot_t slot, logic atomic);
    nr_rec_t     rec;
    int unsigned writes_before;
    fill(slot, 24'h001300, 3, 3, 4);
    post(slot, WQE_SEND, 1, 1'b0, REC_OK, rec);
    if (atomic) begin
      post(slot, WQE_FETCH_ADD, 1, 1'b1, REC_OK, rec, 1);
    end else begin
      post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    end
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    send_armed(slot);

    // The first write of the Read or the Atomic fails
    writes_before = writes_seen;
    writes_fail   = 1'b1;
    if (atomic) begin
      atomic_ack(slot, posted[1].first);
    end else begin
      read_response(slot, posted[1].first, OP_READ_RSP_FIRST);
    end
    while (writes_seen == writes_before || done_due.size() > 0) @(negedge clk);
    writes_fail = 1'b0;
    if (!atomic) read_response(slot, posted[1].first + 1, OP_READ_RSP_LAST);
    ack(slot, posted[2].first);
    settle();
    expect_completions(1);
    expect_completions(1, WC_LOC_QP_OP_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    while (seen_tmr.size() > 0 && !seen_tmr[0].cancel) void'(seen_tmr.pop_front());
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(seen_cq.size() == 0, "Write behind the failed placement completed before the flush");

    move_to_error(slot);
    expect_completions(1, WC_WR_FLUSH_ERR);
    expect_pool_full(atomic ? "atomic write error" : "read write error");
    expect_quiet(atomic ? "atomic write error" : "read write error");
  endtask

  // A Read whose two responses fail translation, between Reads placed with
  // one write each. Their write responses are held and then return on
  // consecutive cycles, so completions arrive as the jobs around the failed
  // pair end. Every job still reports, the failed Read ends with
  // LOC_PROT_ERR after the first Read, the two behind it are flushed, and a
  // later Read is placed.
  task automatic case_failed_pair(nr_slot_t slot);
    nr_rec_t rec;
    packet_bytes = 256;
    mtu_code     = MTU_256;
    fill(slot, 24'h001700, 3, 3, 4);

    // Only responses of 128 bytes take one write each
    packet_bytes = 128;
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    packet_bytes = 256;
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    packet_bytes = 128;
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    send_armed(slot);

    writes_held = 1'b1;
    read_response(slot, posted[0].first, OP_READ_RSP_ONLY);
    while (expected_wr.size() > 0) @(negedge clk);

    // Refused pieces issue no writes
    packet_bytes = 256;
    xlat_refuse  = 1'b1;
    read_response(slot, posted[1].first, OP_READ_RSP_FIRST);
    read_response(slot, posted[1].first + 1, OP_READ_RSP_LAST);
    expected_wr.delete();
    while (expected_xlat.size() > 0 || pieces.size() > 0) @(negedge clk);
    xlat_refuse  = 1'b0;
    packet_bytes = 128;

    read_response(slot, posted[2].first, OP_READ_RSP_ONLY);
    read_response(slot, posted[3].first, OP_READ_RSP_ONLY);
    while (expected_wr.size() > 0) @(negedge clk);

    // Every held response is due, so they return on consecutive cycles
    settle(60);
    check(done_due.size() == 3, $sformatf(
          "failed pair: %0d write responses held, expected 3", done_due.size()));
    foreach (done_due[index]) begin
      check(done_due[index] <= cycle, "failed pair: held write response not yet due");
    end
    check(seen_cq.size() == 0, "failed pair: completion before the write responses");

    writes_held = 1'b0;
    settle();
    check(!u_dut.u_records.u_place.tail_valid, "failed pair: placement job left without outcome");
    expect_completions(1);
    expect_completions(1, WC_LOC_PROT_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    while (seen_tmr.size() > 0 && !seen_tmr[0].cancel) void'(seen_tmr.pop_front());
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(seen_cq.size() == 0, "failed pair: Reads behind the failed Read completed early");

    move_to_error(slot);
    expect_completions(2, WC_WR_FLUSH_ERR);
    expect_pool_full("failed pair");
    expect_quiet("failed pair");

    // Placement goes on for the next Read
    packet_bytes = 1024;
    mtu_code     = MTU_1024;
    fill(slot, 24'h001780, 3, 3, 4);
    post(slot, WQE_READ, 2, 1'b1, REC_OK, rec, 1);
    send_armed(slot);
    answer_read(slot, posted[0].first, 2);
    expect_retired(slot, 1, 1'b1);
    expect_quiet("failed pair");
  endtask

  // A message held at the PSN window when the QP moves to Error: the Read
  // ahead is flushed, flush done follows, and the held Send completes
  // through its flush record.
  task automatic case_window_error(nr_slot_t slot);
    nr_rec_t     rec;
    nr_rec_hdr_t header;
    wr_t         held;
    fill(slot, 24'h001400, 3, 3, 4);
    post(slot, WQE_READ, 32'h7ffffe, 1'b1, REC_OK, rec, 1);
    send_armed(slot);
    make_wr(slot, WQE_SEND, 3, 1'b1, 1, header, held);
    drive_alloc(header, held.sges);
    wait_for_rsp(slot, REC_PSN_WINDOW, rec);
    settle();

    move_to_error(slot);
    expect_completions(1, WC_WR_FLUSH_ERR);
    drive_wr(slot, held, 1'b1);
    wait_for_rsp(slot, REC_OK, rec);
    settle(10);
    expect_cqe(held, WC_WR_FLUSH_ERR);
    expect_pool_full("window error");
    expect_quiet("window error");
  endtask

  // SGE beats that reach the tracker after the message was acknowledged:
  // the record is released only once its SGEs are stored, so no SGE index
  // is freed twice and every later record reads back its own SGEs.
  task automatic case_late_sges(nr_slot_t slot);
    nr_rec_t rec;
    nr_sge_t late[$];
    fill(slot, 24'h001500, 3, 3, 4);
    sges_held = 1'b1;
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec, 2);
    sges_held = 1'b0;
    late = held_sges;
    send_all(slot);
    ack(slot, posted[0].first + 1);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    expect_completions(1);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    drive_sges(late);
    settle();
    expect_pool_full("late SGEs");
    check(32'(u_dut.sge_available) == Cfg.num_sges, $sformatf(
          "late SGEs: %0d SGEs free, expected %0d", u_dut.sge_available, Cfg.num_sges));

    // Every SGE of the pool taken, then read back
    for (int unsigned taken = 0; taken < Cfg.num_sges / 16; taken++) begin
      post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec, 16);
    end
    send_armed(slot);
    for (int unsigned index = 0; index + 1 < posted.size(); index++) begin
      rec_read_back(slot, posted[index]);
    end
    ack(slot, posted[posted.size()-1].first);
    expect_retired(slot, posted.size(), 1'b0, Settle + Cfg.num_sges);
    expect_pool_full("late SGEs");
    check(32'(u_dut.sge_available) == Cfg.num_sges, $sformatf(
          "late SGEs: %0d SGEs free at the end, expected %0d", u_dut.sge_available, Cfg.num_sges));
    expect_quiet("late SGEs");
  endtask

  // Work taken as soon as the record pool has filled after reset, while the
  // SGE pool still fills: a Write acknowledged and a Read answered before
  // their SGEs can be stored complete normally, and both pools end full.
  task automatic case_post_at_reset(nr_slot_t slot);
    nr_rec_t rec;
    nr_sge_t late_write[$];
    nr_sge_t late_read [$];
    @(negedge clk);
    rst_n          = 1'b0;
    answers_stored = '0;
    answers_early  = 0;
    repeat (3) @(negedge clk);
    seen_tmr.delete();
    rst_n = 1'b1;
    fill(slot, 24'h001600, 3, 3, 4);
    while (!u_dut.u_records.rec_pool_valid) @(negedge clk);

    // The SGE beats wait for the pool, so they follow in the background
    sges_held = 1'b1;
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec, 2);
    late_write = held_sges;
    post(slot, WQE_READ, 1, 1'b1, REC_OK, rec, 1);
    late_read = held_sges;
    sges_held = 1'b0;
    fork
      begin
        drive_sges(late_write);
        drive_sges(late_read);
      end
    join_none
    check(u_dut.u_records.u_store.u_sge_pool.init_q, "SGE pool filled before the case acted");
    send_all(slot);
    ack(slot, posted[0].first);
    read_response(slot, posted[1].first, OP_READ_RSP_ONLY);
    check(u_dut.u_records.u_store.u_sge_pool.init_q, "SGE pool filled before the responses");
    settle(Cfg.num_sges + Settle);
    expect_completions(2);
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    expect_rearms(slot);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    expect_pool_full("post at reset");
    check(32'(u_dut.sge_available) == Cfg.num_sges, $sformatf(
          "post at reset: %0d SGEs free, expected %0d", u_dut.sge_available, Cfg.num_sges));
    expect_quiet("post at reset");
  endtask

  // An ACK behind a Read still writing its data is held, and its first
  // hold moves the ACK timer on once
  task automatic case_ack_held_timer(nr_slot_t slot);
    nr_rec_t rec;
    nr_psn_t first;
    fill(slot, 24'hfffffe, 3, 3, 4);
    post(slot, WQE_READ, 3, 1'b1, REC_OK, rec, 2);
    post(slot, WQE_WRITE, 2, 1'b1, REC_OK, rec);
    send_all(slot);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    first       = posted[0].first;
    writes_held = 1'b1;
    read_response(slot, first, OP_READ_RSP_FIRST);
    read_response(slot, first + 1, OP_READ_RSP_MIDDLE);
    read_response(slot, first + 2, OP_READ_RSP_LAST);
    settle(300);
    expect_rearms(slot);
    check(seen_tmr.size() == 0, "held timer case: extra timer requests after the responses");

    ack(slot, posted[1].first + 1);
    settle(100);
    check(seen_cq.size() == 0, "held timer case: completion before the Read wrote its data");
    if (seen_tmr.size() == 0) begin
      fail("held timer case: ACK behind a writing Read did not move the ACK timer");
    end else begin
      expect_rearms(slot);
    end

    // Another operation of the slot issues the held ACK again
    drive_sent(slot, first);
    settle(100);
    check(seen_tmr.size() == 0, "held timer case: second hold of one ACK moved the ACK timer");

    writes_held = 1'b0;
    settle(300);
    expect_completions(2);
    while (seen_tmr.size() > 1 && !seen_tmr[0].cancel) void'(seen_tmr.pop_front());
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);
    check(!hold[slot[5:0]], "held timer case: hold set with nothing outstanding");
    expect_quiet("ack held timer");
  endtask

  // ---------------------------------------------------------------------------
  // Error records behind a stop of the QP
  // ---------------------------------------------------------------------------

  // The header nr_req writes for a WR whose gather failed at the given PSN
  task automatic drive_error_record(nr_slot_t slot, wr_t wr, nr_psn_t psn);
    nr_rec_hdr_t header;
    nr_sge_t     none   [$];
    header           = '0;
    header.slot      = slot;
    header.wr_id     = wr.wr_id;
    header.wqe_index = wr.wqe_index;
    header.opcode    = wr.opcode;
    header.signaled  = 1'b1;
    header.flush     = 1'b1;
    header.status    = WC_LOC_PROT_ERR;
    header.first_psn = psn;
    drive_alloc(header, none);
  endtask

  // The last packet of a Write fails in nr_req after an RNR NAK on the Send
  // ahead of it released both. The rewind reads both WQEs again, so the
  // error record completes nothing and stops the QP, and the flush records
  // from the saved index complete the Send and the Write once each, in
  // posting order.
  task automatic case_error_after_rewind(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h001900, 3, 7, 4);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    drive_sent(slot, posted[0].first);
    drive_sent(slot, posted[1].first);
    drive_sent(slot, posted[1].first + 1);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    rnr_rewind(slot, posted[0].first, 5'd7);

    drive_error_record(slot, released[1], released[1].first + 2);
    wait_for_rsp(slot, REC_OK, rec);
    settle();
    check(seen_cq.size() == 0, "error after rewind: CQE ahead of the rewound WRs");
    expect_uevent(slot, UEV_QP_ERROR);
    drive_expiry(slot, TMR_RNR);
    settle();
    check(seen_wake.size() == 0, "error after rewind: RNR expiry woke a stopped QP");

    move_to_error(slot);
    flush_released(slot, WC_WR_FLUSH_ERR);
    expect_pool_full("error after rewind");
    check(!hold[slot[5:0]], "error after rewind: hold set after the flush");
    expect_quiet("error after rewind");
  endtask

  // The last packet of a Write fails in nr_req after a fatal NAK on the Write
  // ahead of it stopped the QP. The failed Write is still listed, so its
  // error record completes nothing, and the flush completes it once with
  // WR_FLUSH_ERR behind the NAKed WR.
  task automatic case_error_after_halt(nr_slot_t slot);
    nr_rec_t rec;
    fill(slot, 24'h001a00, 3, 3, 4);
    post(slot, WQE_WRITE, 1, 1'b1, REC_OK, rec);
    post(slot, WQE_WRITE, 3, 1'b1, REC_OK, rec);
    post(slot, WQE_SEND, 1, 1'b1, REC_OK, rec);
    drive_sent(slot, posted[0].first);
    drive_sent(slot, posted[1].first);
    drive_sent(slot, posted[1].first + 1);
    drive_sent(slot, posted[2].first);
    settle();
    expect_timer(slot, TMR_ACK, 1'b0, 5'd14);
    nak(slot, posted[0].first, AETH_TYPE_NAK, NAK_REMOTE_ACCESS);
    settle();
    expect_completions(1, WC_REM_ACCESS_ERR);
    expect_uevent(slot, UEV_QP_ERROR);
    expect_timer(slot, TMR_ACK, 1'b1, 5'd0);

    drive_error_record(slot, posted[0], posted[0].first + 2);
    wait_for_rsp(slot, REC_OK, rec);
    settle();
    check(seen_cq.size() == 0 && seen_uevent.size() == 0,
          "error after halt: failed WR completed ahead of the flush");

    move_to_error(slot);
    expect_completions(2, WC_WR_FLUSH_ERR);
    expect_pool_full("error after halt");
    check(!hold[slot[5:0]], "error after halt: hold set after the flush");
    expect_quiet("error after halt");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    seed             = nr_unit_pkg::plusarg_seed();
    verbose          = $test$plusargs("verbose");
    rng              = seed;
    errors           = 0;
    checks           = 0;
    cycle            = 0;
    flush_done_seen  = 0;
    flush_done_owed  = 0;
    tmr_handshakes   = 0;
    stall_percent    = 0;
    xlat_refuse      = 1'b0;
    writes_slow      = 1'b0;
    writes_fail      = 1'b0;
    writes_held      = 1'b0;
    sges_held        = 1'b0;
    packet_bytes     = 1024;
    mtu_code         = MTU_1024;
    rst_n            = 1'b0;
    answers_stored   = '0;
    answers_early    = 0;
    slice_req_valid  = 1'b0;
    slice_req        = '0;
    rx_rsp_valid     = 1'b0;
    rx_rsp           = '0;
    rec_alloc_valid  = 1'b0;
    rec_alloc        = '0;
    sge_wr_valid     = 1'b0;
    sge_wr           = '0;
    rec_rd_valid     = 1'b0;
    rec_rd           = '0;
    sent_valid       = 1'b0;
    sent             = '0;
    tmr_expiry_valid = 1'b0;
    tmr_expiry       = '0;
    repeat (5) @(negedge clk);
    check(!slice_req_ready && !rx_rsp_ready && !rec_alloc_ready && !sent_ready,
          "input ready during reset");
    rst_n = 1'b1;

    // The pools fill their free lists after reset
    settle(Cfg.num_sges + 20);

    for (int unsigned pass = 0; pass < 2; pass++) begin
      stall_percent = (pass == 0) ? 0 : 30;
      case_coalesced(nr_slot_t'(3 + pass));
      case_read_gap(nr_slot_t'(9 + pass));
      case_retry_exhaust(nr_slot_t'(12 + pass), 3 + pass);
      case_rnr_forever(nr_slot_t'(20 + pass));
      case_credit(nr_slot_t'(30 + pass));
      case_fatal(nr_slot_t'(40 + pass));
      case_refusals(nr_slot_t'(50 + pass));
      case_refused_flush(nr_slot_t'(27 + pass));
      case_pool(nr_slot_t'(60 + pass));
      case_slice_read(nr_slot_t'(63));
    end

    $display(
        "nr_rtx_tb: %0d checks, counters: retries %0d, RNR NAKs %0d, NAKs %0d, implicit %0d, timeouts %0d, ignored %0d",
        checks, counters[0], counters[1], counters[2], counters[3], counters[4], counters[5]);
    // Counts the cases above make: per pass one implicit NAK, four NAKs
    // (read gap, two in retry exhaust, fatal), 13 RNR NAKs, and 2 * retry + 1
    // timeouts of which all but the two exhausting ones restart, plus the
    // sequence-error NAK that restarts.
    check(counters[3] == 2, "implicit NAK count");
    check(counters[2] == 8, "NAK count");
    check(counters[1] == 26, "RNR NAK count");
    check(counters[4] == 7 + 9, "timeout count");
    // Implicit NAKs that restart are retries as well
    check(counters[0] == 6 + 8 + 2, "retry count");
    for (int unsigned pass = 0; pass < 2; pass++) begin
      stall_percent = (pass == 0) ? 0 : 30;
      case_recovery(nr_slot_t'(14 + pass));
      case_implicit_counted(nr_slot_t'(16 + pass));
      case_second_ack(nr_slot_t'(18 + pass));
      case_rnr_quiet(nr_slot_t'(22 + pass));
      case_rnr_exhaust(nr_slot_t'(28 + pass));
      case_rnr_fatal(nr_slot_t'(38 + pass));
      case_pool_low(nr_slot_t'(42 + pass));
      case_pop_rate(nr_slot_t'(44 + pass));
      case_rnr_placing(nr_slot_t'(46 + pass));
      case_classify(nr_slot_t'(24 + pass));
      case_stale_expiry(nr_slot_t'(26 + pass));
      case_expiry_hold(nr_slot_t'(26 + pass));
      case_record_reuse(nr_slot_t'(32 + pass), nr_slot_t'(34 + pass));
      case_restart_retired(nr_slot_t'(32 + pass));
      case_two_reads(nr_slot_t'(36 + pass));
      case_error_record(nr_slot_t'(48 + pass));
      case_long_read(nr_slot_t'(52 + pass));
      case_rows_before_response(nr_slot_t'(52 + pass));
      case_timeout_mid_read(nr_slot_t'(54 + pass));
      case_sqd_drain(nr_slot_t'(56 + pass));
      case_read_prot(nr_slot_t'(58 + pass));
      case_gather_error(nr_slot_t'(5 + pass));
      case_rsp_held(nr_slot_t'(0 + pass));
      case_walk_answers(nr_slot_t'(2 + 6 * pass));
      case_restart_held(nr_slot_t'(11 + 51 * pass));
      case_restart_owed(nr_slot_t'(11 + 51 * pass));
      case_fatal_placing(nr_slot_t'(11 + 51 * pass));
      case_zero_sges(nr_slot_t'(2 + 6 * pass));
      case_fence(nr_slot_t'(30 + pass));
      case_nak_placing(nr_slot_t'(40 + pass));
      case_nak_past_response(nr_slot_t'(9 + pass), 1'b1);
      case_nak_past_response(nr_slot_t'(9 + pass), 1'b0);
      case_ack_placing(nr_slot_t'(50 + pass));
      case_ack_timer(nr_slot_t'(3 + pass));
      case_ack_behind_reads(nr_slot_t'(7 + pass));
      case_restart_answers_lost(nr_slot_t'(15 + pass));
      case_ack_past_pending_read(nr_slot_t'(17 + pass));
      case_nak_past_recovery(nr_slot_t'(19 + pass));
      case_atomic_ack_lost(nr_slot_t'(21 + pass), 3 + pass, 1'b0);
      case_atomic_ack_lost(nr_slot_t'(21 + pass), 7, 1'b1);
      case_fatal_behind_read(nr_slot_t'(13 + pass), 2, NAK_REMOTE_ACCESS, WC_REM_ACCESS_ERR);
      case_fatal_behind_read(nr_slot_t'(13 + pass), 0, NAK_INVALID_REQUEST, WC_REM_INV_REQ_ERR);
      case_fatal_behind_read(nr_slot_t'(13 + pass), 1, NAK_REMOTE_OP, WC_REM_OP_ERR);
      case_write_error(nr_slot_t'(12 + pass), 1'b0);
      case_write_error(nr_slot_t'(12 + pass), 1'b1);
      case_failed_pair(nr_slot_t'(12 + pass));
      case_window_error(nr_slot_t'(20 + pass));
      case_late_sges(nr_slot_t'(60 + pass));
    end

    // Placement rate without backpressure
    stall_percent = 0;
    case_place_rate(nr_slot_t'(11), 1, rate_cycles[0]);
    case_place_rate(nr_slot_t'(62), 16, rate_cycles[1]);

    // Counters clear with the reset case below
    case_reset(nr_slot_t'(7));
    for (int index = 0; index < CNT_RTX_NUM; index++) begin
      check(counters[index] == ((index == 6) ? 32'd1 : 32'd0), "counters after reset");
    end
    case_post_at_reset(nr_slot_t'(7));
    case_ack_held_timer(nr_slot_t'(8));

    // Error records behind a stop of the QP
    for (int unsigned pass = 0; pass < 2; pass++) begin
      stall_percent = (pass == 0) ? 0 : 30;
      case_error_after_rewind(nr_slot_t'(25 + 10 * pass));
      case_error_after_halt(nr_slot_t'(33 + 10 * pass));
    end

    if (checks == 0) fail("no check ran");
    nr_unit_pkg::finish("nr_rtx_tb", errors);
  end

endmodule
