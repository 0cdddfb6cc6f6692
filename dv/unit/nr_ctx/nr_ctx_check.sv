// =============================================================================
// nr_ctx_check.sv
// Context cache stimulus, unit stubs, host memory and model
// =============================================================================

module nr_ctx_check
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg    = NR_CFG_REDUCED,
    parameter int unsigned Cycles = 20000,
    parameter string       Name   = "ctx"
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned Ways = Cfg.ctx_ways;
  localparam int unsigned NumSets = NumSlots / Ways;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned PoolSets = (NumSets < 4) ? NumSets : 4;
  localparam int unsigned PoolTags = 12;
  localparam int unsigned Units = NUM_SLICE_UNITS;
  localparam int unsigned Sticky = 1 << 30;
  localparam logic [63:0] CtxBase = 64'h0000_0031_fff0_0000;

  // Results of one RX descriptor
  localparam int unsigned RxDelivered = 1;
  localparam int unsigned RxDropped = 2;

  typedef logic [CTX_IMAGE_BYTES*8-1:0] image_t;

  typedef struct packed {
    int unsigned qpn;
    int unsigned pi;
  } doorbell_t;

  typedef struct packed {
    int unsigned due;
    int unsigned slot;
    nr_qpc_t     qpc;
  } slice_answer_t;

  typedef struct packed {
    int unsigned due;
    int unsigned qpn;
    int unsigned tag;
    int unsigned beat;
    bit          error;
  } read_job_t;

  typedef struct packed {
    int unsigned qpn;
    int unsigned offset;
    int unsigned len;
    int unsigned tag;
    int unsigned beat;
    bit          error;
  } write_job_t;

  typedef struct packed {
    int unsigned due;
    int unsigned qpn;
    int unsigned tag;
    bit          error;
  } write_done_t;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                                              rst_n;
  nr_csr_t                                           csr;
  logic                                              rx_valid;
  logic                                              rx_ready;
  nr_rx_desc_t                                       rx_desc;
  logic                                              rx_answer_port;
  logic                                              rx_request_ready;
  logic                                              rx_answer_ready;
  logic                                              rx_req_valid;
  logic                                              rx_req_ready;
  nr_rx_slot_desc_t                                  rx_req;
  logic                                              rx_rsp_valid;
  logic                                              rx_rsp_ready;
  nr_rx_slot_desc_t                                  rx_rsp;
  logic                                              rxb_free_valid;
  nr_answer_count_t                                  answers_dropped;
  logic                                              rxb_free_ready;
  nr_rxb_span_t                                      rxb_free;
  logic                                              db_lookup_valid;
  logic                                              db_lookup_ready;
  nr_db_lookup_req_t                                 db_lookup;
  logic                                              db_lookup_rsp_valid;
  logic                                              db_lookup_rsp_ready;
  nr_db_lookup_rsp_t                                 db_lookup_rsp;
  logic                                              rq_db_valid;
  logic                                              rq_db_ready;
  nr_sq_db_t                                         rq_db;
  logic                                              ctx_cmd_valid;
  logic                                              ctx_cmd_ready;
  nr_ctx_cmd_req_t                                   ctx_cmd;
  logic                                              ctx_cmd_rsp_valid;
  nr_ctx_cmd_rsp_t                                   ctx_cmd_rsp;
  logic                                              slice_req_valid;
  logic              [      Units-1:0]               slice_req_ready;
  nr_slice_req_t                                     slice_req;
  logic              [      Units-1:0]               slice_rsp_valid;
  nr_slice_rsp_t     [      Units-1:0]               slice_rsp;
  logic              [NUM_HOLDERS-1:0][NumSlots-1:0] hold;
  logic                                              dma_rd_req_valid;
  logic                                              dma_rd_req_ready;
  nr_dma_rd_req_t                                    dma_rd_req;
  logic                                              dma_rd_data_valid;
  logic                                              dma_rd_data_ready;
  nr_dma_rd_data_t                                   dma_rd_data;
  logic                                              dma_wr_req_valid;
  logic                                              dma_wr_req_ready;
  nr_dma_wr_req_t                                    dma_wr_req;
  logic                                              dma_wr_data_valid;
  logic                                              dma_wr_data_ready;
  nr_dma_wr_data_t                                   dma_wr_data;
  logic                                              dma_wr_done_valid;
  nr_dma_wr_done_t                                   dma_wr_done;
  logic                                              uevent_valid;
  nr_uevent_t                                        uevent;
  logic              [CNT_CTX_NUM-1:0][  STAT_W-1:0] counters;

  // The stimulus offers one descriptor at a time, on the port of its kind
  assign rx_answer_port = opcode_is_answer(rx_desc.opcode);
  assign rx_ready       = rx_answer_port ? rx_answer_ready : rx_request_ready;

  nr_ctx #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr                (csr),
      .rx_request_valid   (rx_valid && !rx_answer_port),
      .rx_request_ready   (rx_request_ready),
      .rx_request         (rx_desc),
      .rx_answer_valid    (rx_valid && rx_answer_port),
      .rx_answer_ready    (rx_answer_ready),
      .rx_answer          (rx_desc),
      .rx_req_valid       (rx_req_valid),
      .rx_req_ready       (rx_req_ready),
      .rx_req             (rx_req),
      .rx_rsp_valid       (rx_rsp_valid),
      .rx_rsp_ready       (rx_rsp_ready),
      .rx_rsp             (rx_rsp),
      .answers_dropped    (answers_dropped),
      .rxb_free_valid     (rxb_free_valid),
      .rxb_free_ready     (rxb_free_ready),
      .rxb_free           (rxb_free),
      .db_lookup_valid    (db_lookup_valid),
      .db_lookup_ready    (db_lookup_ready),
      .db_lookup          (db_lookup),
      .db_lookup_rsp_valid(db_lookup_rsp_valid),
      .db_lookup_rsp_ready(db_lookup_rsp_ready),
      .db_lookup_rsp      (db_lookup_rsp),
      .rq_db_valid        (rq_db_valid),
      .rq_db_ready        (rq_db_ready),
      .rq_db              (rq_db),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .ctx_cmd_ready      (ctx_cmd_ready),
      .ctx_cmd            (ctx_cmd),
      .ctx_cmd_rsp_valid  (ctx_cmd_rsp_valid),
      .ctx_cmd_rsp        (ctx_cmd_rsp),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req),
      .slice_rsp_valid    (slice_rsp_valid),
      .slice_rsp          (slice_rsp),
      .hold               (hold),
      .dma_rd_req_valid   (dma_rd_req_valid),
      .dma_rd_req_ready   (dma_rd_req_ready),
      .dma_rd_req         (dma_rd_req),
      .dma_rd_data_valid  (dma_rd_data_valid),
      .dma_rd_data_ready  (dma_rd_data_ready),
      .dma_rd_data        (dma_rd_data),
      .dma_wr_req_valid   (dma_wr_req_valid),
      .dma_wr_req_ready   (dma_wr_req_ready),
      .dma_wr_req         (dma_wr_req),
      .dma_wr_data_valid  (dma_wr_data_valid),
      .dma_wr_data_ready  (dma_wr_data_ready),
      .dma_wr_data        (dma_wr_data),
      .dma_wr_done_valid  (dma_wr_done_valid),
      .dma_wr_done        (dma_wr_done),
      .uevent_valid       (uevent_valid),
      .uevent_ready       (1'b1),
      .uevent             (uevent),
      .counters           (counters)
  );

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------

  int unsigned             rng;
  int                      trace_slot = -1;
  int                      trace_qpn = -1;
  bit                      checking_reset = 1'b0;
  bit                      db_in_reset = 1'b0;
  int unsigned             cycle = 0;
  bit                      random_on;
  bit                      draining;

  image_t                  host                  [int];
  nr_qpc_t                 golden                [int];
  bit                      exists                [int];
  bit                      busy_qp               [int];
  int                      where                 [int];
  int                      resident              [   NumSlots];
  nr_qpc_t                 slot_image            [   NumSlots];
  bit                      maybe_evicted         [   NumSlots];
  int unsigned             hold_count            [NUM_HOLDERS] [NumSlots];
  int unsigned             active_unit           [          $];
  int unsigned             active_slot           [          $];
  bit                      sticky                [NUM_HOLDERS];
  int unsigned             pool                  [          $];
  nr_qpc_t                 owned                 [      Units];
  nr_qpc_t                 owned_all;
  nr_qpc_t                 alt_mask;
  nr_qpc_t                 compare_mask;

  // RX descriptors by buffer address
  int unsigned             rx_qpn                [int];
  int unsigned             rx_seq                [int];
  int unsigned             rx_len                [int];
  bit                      rx_invalid            [int];
  int unsigned             rx_outstanding        [int];
  int                      last_seq              [int];
  int unsigned             next_rx_id;
  int unsigned             last_rx_qpn = 0;
  int unsigned             next_seq;
  int unsigned             rx_result_last;
  int unsigned             rx_resolved;
  int unsigned             rx_invalid_sent;
  int unsigned             rx_dropped;
  bit                      rx_answer             [int];
  int unsigned             answers_dropped_seen;

  // Doorbells in issue order
  doorbell_t               sq_pending            [          $];
  doorbell_t               rq_pending            [          $];
  bit                      sq_pi_issued          [longint];
  int unsigned             next_pi               [int];
  int unsigned             db_resolved;
  nr_lookup_status_e       db_status_last;
  int unsigned             db_deferred;
  bit                      deferred_qp           [int];
  int unsigned             deferred_pi           [int];
  bit                      fill_kept_back        [int];
  int unsigned             wakes                 [int];
  int unsigned             sq_pi_writes;
  int unsigned             rq_resolved;

  // Command in flight
  bit                      cmd_busy;
  nr_ctx_cmd_req_t         cmd_sent;
  nr_qpc_t                 query_snapshot;
  bit                      query_taken;
  int unsigned             cmd_resolved;
  nr_lookup_status_e       cmd_status_last;
  bit                      cmd_error_last;
  int                      read_fault_qpn = -1;
  int                      write_fault_qpn = -1;
  int unsigned             events_expected;
  int unsigned             events_seen;
  int unsigned             fatal_expected;
  int unsigned             fatal_seen;
  int unsigned             cmd_busy_count;

  // Host memory traffic
  read_job_t               read_jobs             [          $];
  write_job_t              write_jobs            [          $];
  write_done_t             write_dones           [          $];
  int unsigned             writes_open           [int];
  int unsigned             host_reads;
  int unsigned             writebacks;
  slice_answer_t           answers               [      Units] [       $];

  // Directed requests, taken by the cycle process
  bit                      want_rx;
  bit                      stall_req;
  bit                      stall_rsp;
  int unsigned             want_rx_qpn;
  logic              [7:0] want_rx_opcode;
  bit                      want_db;
  int unsigned             want_db_qpn;
  int unsigned             want_db_pi;
  bit                      want_cmd;
  nr_ctx_cmd_op_e          want_cmd_op;
  int unsigned             want_cmd_qpn;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned random_next();
    return nr_unit_pkg::xorshift32(rng);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random_next() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return random_below(100) < percent;
  endfunction

  function automatic image_t random_image(int unsigned qpn);
    image_t  image;
    nr_qpc_t context_part;
    for (int word = 0; word < CTX_IMAGE_BYTES / 4; word++) begin
      image[word*32+:32] = random_next();
    end
    context_part           = image[CTX_BYTES*8-1:0];
    context_part.attr.qpn  = QPN_W'(qpn);
    image[CTX_BYTES*8-1:0] = context_part;
    return image;
  endfunction

  function automatic int unsigned qpn_of(int unsigned set, int unsigned tag);
    return (tag << SetW) | set;
  endfunction

  task automatic fail(string message);
    nr_unit_pkg::count_error(errors, 20, Name, cycle, message);
  endtask

  task automatic ensure_qp(int unsigned qpn);
    if (!host.exists(qpn)) begin
      host[qpn]    = random_image(qpn);
      golden[qpn]  = host[qpn][CTX_BYTES*8-1:0];
      exists[qpn]  = 1'b1;
      busy_qp[qpn] = 1'b0;
      next_pi[qpn] = 0;
    end
  endtask

  task automatic start_hold(int unsigned unit, int unsigned slot, int unsigned length);
    int unsigned length_now;
    length_now = sticky[unit] ? Sticky : length;
    if (hold_count[unit][slot] == 0) begin
      active_unit.push_back(unit);
      active_slot.push_back(slot);
    end
    if (hold_count[unit][slot] < length_now) begin
      hold_count[unit][slot] = length_now;
    end
  endtask

  task automatic release_sticky(int unsigned unit);
    sticky[unit] = 1'b0;
    for (int index = 0; index < active_unit.size(); index++) begin
      if (active_unit[index] == unit && hold_count[unit][active_slot[index]] > 3) begin
        hold_count[unit][active_slot[index]] = 3;
      end
    end
  endtask

  function automatic int unsigned hold_length();
    if (chance(8)) begin
      return 200 + random_below(1500);
    end
    return 1 + random_below(40);
  endfunction

  // A slot may be read out, filled or freed only while nothing holds it
  task automatic check_unpinned(int unsigned slot, string what);
    for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
      if (hold[unit][slot]) begin
        fail($sformatf("%s of slot %0d while unit %0d holds it", what, slot, unit));
      end
    end
    if ((rx_req_valid && rx_req.slot == SLOT_W'(slot)) ||
        (rx_rsp_valid && rx_rsp.slot == SLOT_W'(slot)) ||
        (db_lookup_rsp_valid && db_lookup_rsp.status == LOOKUP_HIT &&
         db_lookup_rsp.slot == SLOT_W'(slot))) begin
      fail($sformatf("%s of slot %0d with work on its way to a unit", what, slot));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------

  initial begin
    owned[SLICE_PKT]                         = '0;
    owned[SLICE_PKT].path                    = '1;
    owned[SLICE_PKT].attr.dest_qpn           = '1;
    owned[SLICE_SCHED]                       = '0;
    owned[SLICE_SCHED].dyn.sq_pi             = '1;
    owned[SLICE_REQ]                         = '0;
    owned[SLICE_REQ].attr.qpn                = '1;
    owned[SLICE_REQ].attr.state              = '1;
    owned[SLICE_REQ].attr.pmtu               = '1;
    owned[SLICE_REQ].attr.pd                 = '1;
    owned[SLICE_REQ].attr.scq                = '1;
    owned[SLICE_REQ].attr.sq_base            = '1;
    owned[SLICE_REQ].attr.sq_log_depth       = '1;
    owned[SLICE_REQ].attr.sq_log_stride      = '1;
    owned[SLICE_REQ].attr.flags              = '1;
    owned[SLICE_REQ].attr.sq_psn             = '1;
    owned[SLICE_REQ].dyn.sq_ci               = '1;
    owned[SLICE_REQ].dyn.next_psn            = '1;
    owned[SLICE_RTX]                         = '0;
    owned[SLICE_RTX].attr.retry_cnt          = '1;
    owned[SLICE_RTX].attr.rnr_retry          = '1;
    owned[SLICE_RTX].attr.max_rd_atomic      = '1;
    owned[SLICE_RTX].attr.path_mig_state     = '1;
    owned[SLICE_RTX].dyn.una_psn             = '1;
    owned[SLICE_RSP]                         = '0;
    owned[SLICE_RSP].attr.rq_psn             = '1;
    owned[SLICE_RSP].attr.rcq                = '1;
    owned[SLICE_RSP].attr.rq_base            = '1;
    owned[SLICE_RSP].attr.rq_log_depth       = '1;
    owned[SLICE_RSP].attr.rq_log_stride      = '1;
    owned[SLICE_RSP].attr.access             = '1;
    owned[SLICE_RSP].attr.min_rnr_timer      = '1;
    owned[SLICE_RSP].attr.max_dest_rd_atomic = '1;
    owned[SLICE_RSP].dyn.rq_pi               = '1;
    owned[SLICE_RSP].dyn.rq_ci               = '1;
    owned[SLICE_RSP].dyn.epsn                = '1;
    owned[SLICE_RSP].dyn.resp_flags          = '1;
    owned[SLICE_RSP].dyn.msn                 = '1;
    owned[SLICE_RSP].dyn.recv_offset         = '1;
    owned[SLICE_RSP].dyn.write_va            = '1;
    owned[SLICE_RSP].dyn.write_rkey          = '1;
    owned[SLICE_RSP].dyn.write_remaining     = '1;
    owned[SLICE_RDAT]                        = '0;
    owned[SLICE_RDAT].dyn.ring_head          = '1;
    owned[SLICE_RDAT].dyn.ring_tail          = '1;
    owned[SLICE_RDAT].dyn.ring_count         = '1;
    owned_all                                = '0;
    for (int unit = 0; unit < Units; unit++) begin
      owned_all = owned_all | owned[unit];
    end
    alt_mask          = '0;
    alt_mask.alt_path = '1;
    compare_mask      = owned_all | alt_mask;
  end

  // ---------------------------------------------------------------------------
  // Cycle process: stubs, host memory and random stimulus
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && checking_reset) begin
      if (rx_ready || db_lookup_ready || rq_db_ready || ctx_cmd_ready || dma_rd_data_ready ||
          dma_rd_req_valid || dma_wr_req_valid || dma_wr_data_valid || slice_req_valid ||
          rx_req_valid || rx_rsp_valid || rxb_free_valid || db_lookup_rsp_valid ||
          ctx_cmd_rsp_valid) begin
        fail("a port can transfer while in reset");
      end
    end
    // The host stub answers with an error only where a directed phase asks
    // for one, so every error outcome must be expected
    if (rst_n && uevent_valid) begin
      if (uevent.kind == UEV_CTX_RD_ERR && events_seen < events_expected) begin
        events_seen++;
      end else if (uevent.kind == UEV_CTX_WR_ERR && fatal_seen < fatal_expected) begin
        // The victim is back in its slot with the state its slices kept
        fatal_seen++;
        if (resident[int'(uevent.slot)] != -1 || where.exists(int'(uevent.qpn))) begin
          fail($sformatf("QP %0d put back into slot %0d that holds QP %0d", uevent.qpn,
                         uevent.slot, resident[int'(uevent.slot)]));
        end
        resident[int'(uevent.slot)] = int'(uevent.qpn);
        where[int'(uevent.qpn)]     = int'(uevent.slot);
      end else begin
        fail($sformatf("host error event %0d for QP %0d without an error response", uevent.kind,
                       uevent.qpn));
      end
    end
    if (!rst_n) begin
      rx_valid <= 1'b0;
      rx_desc  <= '0;
      if (!db_in_reset) begin
        db_lookup_valid <= 1'b0;
        db_lookup       <= '0;
      end
      rq_db_valid       <= 1'b0;
      rq_db             <= '0;
      ctx_cmd_valid     <= 1'b0;
      ctx_cmd           <= '0;
      slice_req_ready   <= '0;
      slice_rsp_valid   <= '0;
      slice_rsp         <= '0;
      hold              <= '0;
      dma_rd_req_ready  <= 1'b0;
      dma_rd_data_valid <= 1'b0;
      dma_rd_data       <= '0;
      dma_wr_req_ready  <= 1'b0;
      dma_wr_data_ready <= 1'b0;
      dma_wr_done_valid <= 1'b0;
      dma_wr_done       <= '0;
      // A doorbell presented during reset must wait for the first cycle after
      if (want_db) begin
        want_db     = 1'b0;
        db_in_reset = 1'b1;
        send_db(want_db_qpn, want_db_pi);
      end
    end else begin
      step();
    end
  end

  task automatic step();
    bit      fire;
    int      slot;
    int      qpn;
    nr_qpc_t answer;
    nr_qpc_t difference;

    // Slice bus
    if (slice_req_valid) begin
      slot = int'(slice_req.slot);
      if (trace_slot == slot) begin
        $display("[%s] %0d slice %s slot %0d qpn %0d resident %0d", Name, cycle,
                 slice_req.op.name(), slot, slice_req.qpc.attr.qpn, resident[slot]);
      end
      unique case (slice_req.op)
        SLICE_FILL: begin
          qpn = int'(slice_req.qpc.attr.qpn[LQPN_W-1:0]);
          check_unpinned(slot, "FILL");
          settle_eviction(slot);
          if (where.exists(qpn)) begin
            settle_eviction(where[qpn]);
          end
          if (slot >= NumSlots) begin
            fail($sformatf("FILL of slot %0d beyond the cache", slot));
          end else begin
            if (resident[slot] != -1) begin
              fail($sformatf(
                   "FILL of slot %0d with QP %0d over QP %0d that was never read out",
                   slot,
                   qpn,
                   resident[slot]
                   ));
            end
            if (where.exists(qpn)) begin
              fail($sformatf("QP %0d filled into slot %0d while in slot %0d", qpn, slot, where[qpn]
                   ));
            end
            if (cmd_busy && cmd_sent.op == CTXCMD_CREATE && int'(cmd_sent.qpn) == qpn) begin
              if (slice_req.qpc != cmd_sent.qpc) begin
                fail($sformatf("CREATE fill of QP %0d differs from the command image", qpn));
              end
              golden[qpn] = cmd_sent.qpc;
              exists[qpn] = 1'b1;
            end else if (!golden.exists(qpn)) begin
              fail($sformatf("FILL of unknown QP %0d", qpn));
            end else begin
              difference = (slice_req.qpc ^ golden[qpn]) & compare_mask;
              if (difference != '0) begin
                fail($sformatf(
                     "FILL of QP %0d does not match the model (%0d bits differ)",
                     qpn,
                     $countones(
                         difference
                     )
                     ));
              end
            end
            resident[slot]   = qpn;
            where[qpn]       = slot;
            slot_image[slot] = slice_req.qpc;
            // nr_sched queues a QP whose FILL brings a deferred doorbell,
            // unless the FILL keeps it back
            fill_kept_back[qpn] = slice_req.sq_deferred;
            if (deferred_qp.exists(qpn) && deferred_qp[qpn] && !slice_req.sq_deferred) begin
              deferred_qp[qpn] = 1'b0;
              start_hold(HOLD_SCHED, slot, hold_length());
            end
          end
        end
        SLICE_READ: begin
          // A READ of the queried QP's slot is either the query or the
          // writeback of an eviction. It is settled by the next FILL of the
          // slot or by the answer to the query.
          if (cmd_busy && cmd_sent.op == CTXCMD_QUERY && where.exists(
                  int'(cmd_sent.qpn)
              ) && where[int'(cmd_sent.qpn)] == slot) begin
            query_snapshot      = slot_image[slot];
            query_taken         = 1'b1;
            maybe_evicted[slot] = 1'b1;
          end else begin
            check_unpinned(slot, "writeback READ");
            if (resident[slot] == -1) begin
              fail($sformatf("writeback READ of empty slot %0d", slot));
            end else begin
              where.delete(resident[slot]);
              resident[slot] = -1;
            end
          end
          for (int unit = 0; unit < Units; unit++) begin
            answers[unit].push_back('{due: cycle + 1 + random_below(6), slot: slot,
                                    qpc: slot_image[slot] & owned[unit]});
          end
        end
        SLICE_MODIFY: begin
          if (slice_req.mask[ATTR_STATE] && resident[slot] != -1) begin
            slot_image[slot].attr.state       = slice_req.qpc.attr.state;
            golden[resident[slot]].attr.state = slice_req.qpc.attr.state;
          end
        end
        SLICE_FREE: begin
          check_unpinned(slot, "FREE");
          if (resident[slot] == -1) begin
            fail($sformatf("FREE of empty slot %0d", slot));
          end else begin
            if (!(cmd_busy && cmd_sent.op == CTXCMD_DESTROY &&
                  int'(cmd_sent.qpn) == resident[slot])) begin
              fail($sformatf("FREE of slot %0d without a DESTROY of its QP", slot));
            end
            where.delete(resident[slot]);
            resident[slot] = -1;
          end
        end
        default: ;
      endcase
    end

    for (int unit = 0; unit < Units; unit++) begin
      slice_rsp_valid[unit] <= 1'b0;
      if (answers[unit].size() != 0 && answers[unit][0].due <= cycle) begin
        slice_rsp_valid[unit] <= 1'b1;
        slice_rsp[unit].slot  <= SLOT_W'(answers[unit][0].slot);
        slice_rsp[unit].qpc   <= answers[unit][0].qpc;
        void'(answers[unit].pop_front());
      end
      slice_req_ready[unit] <= chance(85);
    end

    // Requests delivered to nr_rsp
    if (rx_req_valid && rx_req_ready) begin
      slot = int'(rx_req.slot);
      qpn  = resident[slot];
      if (rx_req.kind == RX_RQ_DB) begin
        if (qpn == -1) begin
          fail($sformatf("RQ doorbell delivered to empty slot %0d", slot));
        end else begin
          resolve_rq(qpn, int'(rx_req.rq_pi));
          slot_image[slot].dyn.rq_pi = rx_req.rq_pi;
          golden[qpn].dyn.rq_pi      = rx_req.rq_pi;
          start_hold(HOLD_RSP, slot, 1 + random_below(10));
        end
      end else begin
        deliver_rx(rx_req.desc, slot, 1'b0);
      end
    end

    // Responses delivered to nr_rtx
    if (rx_rsp_valid && rx_rsp_ready) begin
      if (rx_rsp.kind != RX_PKT) begin
        fail("RQ doorbell on the response channel");
      end
      deliver_rx(rx_rsp.desc, int'(rx_rsp.slot), 1'b1);
    end

    // Dropped descriptors
    if (rxb_free_valid && rxb_free_ready) begin
      resolve_rx(int'(rxb_free.addr), RxDropped);
      if (rx_len.exists(int'(rxb_free.addr)) && rx_len[int'(rxb_free.addr)] != rxb_free.len) begin
        fail("drop released the wrong length");
      end
      rx_dropped++;
      if (rx_answer.exists(int'(rxb_free.addr)) && rx_answer[int'(rxb_free.addr)]) begin
        answers_dropped_seen++;
      end
    end

    // Doorbell lookup answers
    if (db_lookup_rsp_valid && db_lookup_rsp_ready) begin
      answer_db();
    end

    // Command answers
    if (ctx_cmd_rsp_valid) begin
      answer_cmd();
    end

    host_memory();
    holds();
    stimulus();
  endtask

  // ---------------------------------------------------------------------------
  // Unit stubs
  // ---------------------------------------------------------------------------

  task automatic settle_eviction(int slot);
    if (maybe_evicted[slot] && resident[slot] != -1) begin
      where.delete(resident[slot]);
      resident[slot] = -1;
    end
    maybe_evicted[slot] = 1'b0;
  endtask

  task automatic resolve_rx(int id, int unsigned result);
    if (!rx_outstanding.exists(id) || rx_outstanding[id] == 0) begin
      fail($sformatf("descriptor %0d resolved twice or never sent", id));
      return;
    end
    if (result == RxDelivered && rx_invalid[id]) begin
      fail($sformatf("invalid descriptor %0d was delivered", id));
    end
    rx_outstanding[id] = 0;
    rx_result_last     = result;
    rx_resolved++;
  endtask

  // Order is kept per QP and channel. Requests and responses go to
  // different units and may pass each other.
  task automatic deliver_rx(nr_rx_desc_t desc, int slot, bit response);
    int id;
    int qpn;
    int channel;
    id  = int'(desc.rxb_addr);
    qpn = int'(desc.dest_qp);
    if (resident[slot] != qpn) begin
      fail($sformatf(
           "descriptor %0d for QP %0d delivered with slot %0d of QP %0d",
           id,
           qpn,
           slot,
           resident[slot]
           ));
      resolve_rx(id, RxDelivered);
      return;
    end
    if (response != ((desc.opcode >= 8'h0d) && (desc.opcode <= 8'h12))) begin
      fail($sformatf("descriptor %0d with opcode %0h on the wrong channel", id, desc.opcode));
    end
    channel = qpn * 2 + int'(response);
    if (!last_seq.exists(channel)) begin
      last_seq[channel] = -1;
    end
    if (rx_seq.exists(id) && int'(rx_seq[id]) <= last_seq[channel]) begin
      fail($sformatf("descriptor %0d of QP %0d delivered out of order", id, qpn));
    end
    if (rx_seq.exists(id)) begin
      last_seq[channel] = int'(rx_seq[id]);
    end
    resolve_rx(id, RxDelivered);
    if (response) begin
      slot_image[slot].dyn.una_psn = slot_image[slot].dyn.una_psn + 1'b1;
      golden[qpn].dyn.una_psn      = golden[qpn].dyn.una_psn + 1'b1;
      start_hold(HOLD_RTX, slot, hold_length());
      if (chance(30)) begin
        start_hold(HOLD_TMR, slot, hold_length());
      end
    end else begin
      slot_image[slot].dyn.msn = slot_image[slot].dyn.msn + 1'b1;
      golden[qpn].dyn.msn      = golden[qpn].dyn.msn + 1'b1;
      start_hold(HOLD_RSP, slot, hold_length());
      if (chance(30)) begin
        start_hold(HOLD_RDAT, slot, hold_length());
      end
    end
  endtask

  task automatic resolve_rq(int qpn, int unsigned pi);
    for (int index = 0; index < rq_pending.size(); index++) begin
      if (int'(rq_pending[index].qpn) == qpn) begin
        if (rq_pending[index].pi != pi) begin
          fail($sformatf(
               "RQ doorbell of QP %0d out of order (%0d, expected %0d)",
               qpn,
               pi,
               rq_pending[index].pi
               ));
        end
        rq_pending.delete(index);
        rq_resolved++;
        return;
      end
    end
    fail($sformatf("RQ doorbell %0d of QP %0d never sent", pi, qpn));
  endtask

  task automatic answer_db();
    int qpn;
    int slot;
    bit unasked;
    qpn = int'(db_lookup_rsp.qpn);
    slot = int'(db_lookup_rsp.slot);
    if (trace_qpn == qpn) begin
      $display("[%s] %0d doorbell answer qpn %0d %s wake %0d slot %0d pi %0d", Name, cycle, qpn,
               db_lookup_rsp.status.name(), db_lookup_rsp.wake, slot, db_lookup_rsp.pi);
    end
    // A wake answers no lookup and carries no index
    if (db_lookup_rsp.wake) begin
      if (db_lookup_rsp.status != LOOKUP_HIT || qpn < 2 || resident[slot] != qpn) begin
        fail($sformatf("wake for QP %0d names slot %0d of QP %0d", qpn, slot, resident[slot]));
      end else begin
        wakes[qpn] = wakes.exists(qpn) ? wakes[qpn] + 1 : 1;
        if (deferred_qp.exists(qpn) && deferred_qp[qpn]) begin
          deferred_qp[qpn] = 1'b0;
          start_hold(HOLD_SCHED, slot, hold_length());
        end
      end
      return;
    end
    // The map load of a resident QP answers unasked with the index of its
    // last deferred doorbell, and may pass a later doorbell of the QP
    unasked = db_lookup_rsp.status == LOOKUP_HIT && deferred_pi.exists(qpn) &&
        deferred_pi[qpn] == int'(db_lookup_rsp.pi);
    for (int index = 0; index < sq_pending.size(); index++) begin
      if (int'(sq_pending[index].qpn) == qpn) begin
        if (sq_pending[index].pi == db_lookup_rsp.pi) begin
          unasked = 1'b0;
        end else if (!unasked) begin
          fail($sformatf("doorbell answer of QP %0d out of order", qpn));
        end
        if (!unasked) begin
          sq_pending.delete(index);
        end
        break;
      end
    end
    if (!unasked) begin
      db_status_last = db_lookup_rsp.status;
      db_resolved++;
    end
    unique case (db_lookup_rsp.status)
      LOOKUP_HIT: begin
        if (qpn < 2 || resident[slot] != qpn) begin
          fail($sformatf(
               "doorbell hit for QP %0d names slot %0d of QP %0d", qpn, slot, resident[slot]));
        end else begin
          slot_image[slot].dyn.sq_pi = db_lookup_rsp.pi;
          golden[qpn].dyn.sq_pi      = db_lookup_rsp.pi;
          deferred_qp[qpn]           = 1'b0;
          start_hold(HOLD_SCHED, slot, hold_length());
          if (chance(50)) begin
            start_hold(HOLD_REQ, slot, hold_length());
          end
        end
      end
      LOOKUP_DEFERRED: begin
        db_deferred++;
        if (qpn < 2) begin
          fail("invalid QPN deferred");
        end else begin
          golden[qpn].dyn.sq_pi = db_lookup_rsp.pi;
          deferred_qp[qpn]      = 1'b1;
          deferred_pi[qpn]      = int'(db_lookup_rsp.pi);
        end
      end
      LOOKUP_INVALID: begin
        if (qpn >= 2) begin
          fail($sformatf("valid QP %0d answered invalid", qpn));
        end
      end
      default: fail($sformatf("doorbell of QP %0d answered busy", qpn));
    endcase
  endtask

  task automatic answer_cmd();
    nr_qpc_t difference;
    int      qpn;
    if (!cmd_busy) begin
      fail("command answer without a command");
      return;
    end
    qpn             = int'(cmd_sent.qpn);
    cmd_status_last = ctx_cmd_rsp.status;
    cmd_error_last  = ctx_cmd_rsp.host_error;
    cmd_busy        = 1'b0;
    cmd_resolved++;
    if (ctx_cmd_rsp.status == LOOKUP_BUSY && !ctx_cmd_rsp.host_error) begin
      cmd_busy_count++;
    end
    if (ctx_cmd_rsp.host_error) begin
      if (events_expected == 0) begin
        fail($sformatf("command for QP %0d answered with a host error", qpn));
      end
      if (where.exists(qpn)) begin
        fail($sformatf("QP %0d resident after its image read failed", qpn));
      end
    end else if (qpn < 2) begin
      if (ctx_cmd_rsp.status != LOOKUP_INVALID) begin
        fail("command for QP 0 or 1 not answered invalid");
      end
    end else if (ctx_cmd_rsp.status == LOOKUP_HIT) begin
      unique case (cmd_sent.op)
        CTXCMD_QUERY: begin
          if (where.exists(qpn)) begin
            maybe_evicted[where[qpn]] = 1'b0;
          end
          if (!query_taken) begin
            fail($sformatf("QUERY of QP %0d answered without a READ", qpn));
          end else begin
            difference = (ctx_cmd_rsp.qpc ^ query_snapshot) & owned_all;
            if (difference != '0 || (ctx_cmd_rsp.qpc & ~owned_all) != '0) begin
              fail($sformatf("QUERY of QP %0d returned a wrong merged image", qpn));
            end
          end
        end
        CTXCMD_DESTROY: begin
          // A QP already chosen as a victim misses, and its writeback READ
          // may still follow the answer
          exists[qpn] = 1'b0;
          golden.delete(qpn);
        end
        CTXCMD_CREATE: begin
          if (!where.exists(qpn)) begin
            fail($sformatf("CREATE of QP %0d did not fill a slot", qpn));
          end
        end
        CTXCMD_MODIFY: begin
          if (!where.exists(qpn)) begin
            fail($sformatf("MODIFY of QP %0d answered while not resident", qpn));
          end
        end
        default: ;
      endcase
      if (cmd_sent.op != CTXCMD_DESTROY && int'(ctx_cmd_rsp.slot) != where[qpn]) begin
        fail($sformatf("command answer for QP %0d names the wrong slot", qpn));
      end
    end else if (ctx_cmd_rsp.status != LOOKUP_BUSY) begin
      fail($sformatf("command for QP %0d answered %0d", qpn, ctx_cmd_rsp.status));
    end
    if (busy_qp.exists(qpn)) begin
      busy_qp[qpn] = 1'b0;
    end
  endtask

  task automatic holds();
    int index;
    index = 0;
    while (index < active_unit.size()) begin
      if (hold_count[active_unit[index]][active_slot[index]] != 0) begin
        hold_count[active_unit[index]][active_slot[index]]--;
      end
      hold[active_unit[index]][active_slot[index]] <=
          (hold_count[active_unit[index]][active_slot[index]] != 0);
      if (hold_count[active_unit[index]][active_slot[index]] == 0) begin
        active_unit.delete(index);
        active_slot.delete(index);
      end else begin
        index++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------

  task automatic host_memory();
    int unsigned offset;
    int unsigned qpn;
    int unsigned byte_offset;
    logic [15:0] value;

    // Context reads: rule 5 says no write of the QPN may be open
    if (dma_rd_req_valid && dma_rd_req_ready) begin
      offset = int'(dma_rd_req.addr - CtxBase);
      qpn    = offset / CTX_IMAGE_BYTES;
      if (dma_rd_req.addr < CtxBase || offset % CTX_IMAGE_BYTES != 0 ||
          dma_rd_req.len != PLEN_W'(CTX_BYTES)) begin
        fail($sformatf("context read at %0h length %0d", dma_rd_req.addr, dma_rd_req.len));
      end else if (!host.exists(int'(qpn))) begin
        fail($sformatf("context read of unknown QP %0d", qpn));
      end else begin
        if (writes_open.exists(int'(qpn)) && writes_open[int'(qpn)] != 0) begin
          fail($sformatf("fetch of QP %0d issued ahead of the response to its host write", qpn));
        end
        read_jobs.push_back('{due: cycle + 20 + random_below(60), qpn: qpn, tag: dma_rd_req.tag,
                            beat: 0, error: (int'(qpn) == read_fault_qpn)});
        if (int'(qpn) == read_fault_qpn) begin
          read_fault_qpn = -1;
        end
        host_reads++;
      end
    end

    if (dma_rd_data_valid && dma_rd_data_ready) begin
      read_jobs[0].beat++;
      if (read_jobs[0].beat == CTX_BYTES / BYTES_W) begin
        void'(read_jobs.pop_front());
      end
    end
    dma_rd_data_valid <= 1'b0;
    if (read_jobs.size() != 0 && read_jobs[0].due <= cycle) begin
      dma_rd_data_valid <= 1'b1;
      dma_rd_data.data  <= host[int'(read_jobs[0].qpn)][read_jobs[0].beat*DATA_W+:DATA_W];
      dma_rd_data.last  <= (read_jobs[0].beat == CTX_BYTES / BYTES_W - 1);
      dma_rd_data.tag   <= TAG_W'(read_jobs[0].tag);
      dma_rd_data.error <= read_jobs[0].error && read_jobs[0].beat == 1;
    end
    dma_rd_req_ready <= chance(70);

    // Writes: the request opens the write until its response
    if (dma_wr_req_valid && dma_wr_req_ready) begin
      offset = int'(dma_wr_req.addr - CtxBase);
      qpn    = offset / CTX_IMAGE_BYTES;
      if (!host.exists(int'(qpn))) begin
        fail($sformatf("host write to unknown QP %0d", qpn));
      end
      write_jobs.push_back('{qpn: qpn, offset: offset % CTX_IMAGE_BYTES, len: dma_wr_req.len,
                           tag: dma_wr_req.tag, beat: 0,
                           error: (int'(qpn) == write_fault_qpn && dma_wr_req.len == CTX_BYTES)});
      if (int'(qpn) == write_fault_qpn && dma_wr_req.len == CTX_BYTES) begin
        write_fault_qpn = -1;
      end
      if (!writes_open.exists(int'(qpn))) begin
        writes_open[int'(qpn)] = 0;
      end
      writes_open[int'(qpn)]++;
    end

    if (dma_wr_data_valid && dma_wr_data_ready) begin
      if (write_jobs.size() == 0) begin
        fail("write data ahead of its request");
      end else begin
        qpn = write_jobs[0].qpn;
        for (int lane = 0; lane < BYTES_W; lane++) begin
          byte_offset = write_jobs[0].offset + write_jobs[0].beat * BYTES_W + lane;
          if (dma_wr_data.keep[lane] && !write_jobs[0].error) begin
            if (byte_offset >= write_jobs[0].offset + write_jobs[0].len) begin
              fail("write byte past the request length");
            end
            if (byte_offset >= CTX_LINE_ALT_PATH * BYTES_W &&
                byte_offset < (CTX_LINE_ALT_PATH + 1) * BYTES_W) begin
              fail($sformatf(
                   "write of QP %0d touches the alternate path at byte %0d", qpn, byte_offset));
            end
            host[int'(qpn)][byte_offset*8+:8] = dma_wr_data.data[lane*8+:8];
          end
        end
        write_jobs[0].beat++;
        if (dma_wr_data.last) begin
          if (write_jobs[0].len == CTX_BYTES && write_jobs[0].offset == 0) begin
            writebacks++;
          end else if (write_jobs[0].len == 2) begin
            value = dma_wr_data.data[15:0];
            if (write_jobs[0].offset == CTX_LINE_DYN * BYTES_W) begin
              sq_pi_writes++;
              if (!sq_pi_issued.exists(longint'(qpn) * 65536 + longint'(value))) begin
                fail($sformatf("SQ producer index %0d written for QP %0d was never rung", value, qpn
                     ));
              end
            end else if (write_jobs[0].offset == CTX_LINE_DYN * BYTES_W + 12) begin
              resolve_rq(int'(qpn), value);
              golden[int'(qpn)].dyn.rq_pi = value;
            end else begin
              fail($sformatf("two-byte write at image offset %0d", write_jobs[0].offset));
            end
          end else begin
            fail($sformatf("unexpected host write of %0d bytes", write_jobs[0].len));
          end
          write_dones.push_back('{due: cycle + 5 + random_below(80), qpn: qpn,
                                tag: write_jobs[0].tag, error: write_jobs[0].error});
          void'(write_jobs.pop_front());
        end
      end
    end

    // Write responses return in any order
    dma_wr_done_valid <= 1'b0;
    for (int index = 0; index < write_dones.size(); index++) begin
      if (write_dones[index].due <= cycle) begin
        dma_wr_done_valid <= 1'b1;
        dma_wr_done.tag   <= TAG_W'(write_dones[index].tag);
        dma_wr_done.error <= write_dones[index].error;
        writes_open[int'(write_dones[index].qpn)]--;
        write_dones.delete(index);
        break;
      end
    end
    dma_wr_req_ready  <= chance(70);
    dma_wr_data_ready <= chance(70) && (write_jobs.size() != 0);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  function automatic int unsigned pick_qpn();
    int unsigned qpn;
    for (int attempt = 0; attempt < 8; attempt++) begin
      qpn = pool[random_below(pool.size())];
      if (exists[qpn] && !busy_qp[qpn]) begin
        return qpn;
      end
    end
    return 0;
  endfunction

  task automatic send_rx(int unsigned qpn, logic [7:0] opcode, bit bad);
    int          id;
    int unsigned length;
    bit          high_bits;
    id         = int'(next_rx_id);
    length     = random_below(4096);
    high_bits  = bad && qpn >= 2 && opcode != 8'h15;
    next_rx_id = (next_rx_id + 1) % 65536;
    if (rx_outstanding.exists(id) && rx_outstanding[id] != 0) begin
      fail("RX buffer address reused while outstanding");
    end
    rx_desc          <= '0;
    rx_desc.opcode   <= opcode;
    rx_desc.dest_qp  <= high_bits ? QPN_W'(32'h0001_0000 | qpn) : QPN_W'(qpn);
    rx_desc.psn      <= PSN_W'(next_seq);
    rx_desc.rxb_addr <= RXB_ADDR_W'(id);
    rx_desc.pay_len  <= PLEN_W'(length);
    rx_len[id]         = length;
    rx_qpn[id]         = qpn;
    rx_seq[id]         = next_seq;
    rx_invalid[id]     = bad;
    rx_answer[id]      = opcode_is_answer(opcode);
    rx_outstanding[id] = 1;
    next_seq++;
    rx_valid <= 1'b1;
    if (bad) begin
      rx_invalid_sent++;
    end
  endtask

  task automatic stimulus();
    int unsigned       qpn;
    logic        [7:0] opcode;
    nr_qpc_t           image;

    // RX descriptors
    if (rx_valid && rx_ready) begin
      rx_valid <= 1'b0;
    end
    if (!rx_valid || rx_ready) begin
      if (want_rx) begin
        want_rx = 1'b0;
        send_rx(want_rx_qpn, want_rx_opcode, 1'b0);
      end else if (random_on && !draining && chance(55)) begin
        // Half of the packets follow the previous one's QP, as the packets
        // of a message do
        qpn = (chance(50) && last_rx_qpn != 0 && exists[last_rx_qpn] && !busy_qp[last_rx_qpn]) ?
            last_rx_qpn : pick_qpn();
        last_rx_qpn = qpn;
        opcode = chance(60) ? 8'h0a : 8'h11;
        if (chance(3)) begin
          send_rx(chance(50) ? 1 : qpn, 8'h15, 1'b1);
        end else if (chance(2)) begin
          send_rx(qpn, opcode, 1'b1);
        end else if (qpn != 0) begin
          send_rx(qpn, chance(50) ? opcode : 8'h04, 1'b0);
        end
      end
    end

    // SQ doorbells
    if (db_lookup_valid && db_lookup_ready) begin
      db_lookup_valid <= 1'b0;
      db_in_reset = 1'b0;
    end
    if (!db_lookup_valid || db_lookup_ready) begin
      if (want_db) begin
        want_db = 1'b0;
        send_db(want_db_qpn, want_db_pi);
      end else if (random_on && !draining && chance(12)) begin
        qpn = chance(2) ? 1 : pick_qpn();
        if (qpn != 0) begin
          send_db(qpn, next_pi[qpn] + 1);
        end
      end
    end

    // RQ doorbells
    if (rq_db_valid && rq_db_ready) begin
      rq_db_valid <= 1'b0;
    end
    if ((!rq_db_valid || rq_db_ready) && random_on && !draining && chance(4)) begin
      qpn = pick_qpn();
      if (qpn != 0) begin
        next_pi[qpn] = (next_pi[qpn] + 1) % 65536;
        rq_pending.push_back('{qpn: qpn, pi: next_pi[qpn]});
        rq_db_valid <= 1'b1;
        rq_db.qpn   <= LQPN_W'(qpn);
        rq_db.pi    <= IDX_W'(next_pi[qpn]);
      end
    end

    // Commands, one at a time
    if (ctx_cmd_valid && ctx_cmd_ready) begin
      ctx_cmd_valid <= 1'b0;
    end
    if (!cmd_busy && !ctx_cmd_valid) begin
      if (want_cmd) begin
        want_cmd = 1'b0;
        send_cmd(want_cmd_op, want_cmd_qpn);
      end else if (random_on && !draining && chance(2)) begin
        random_command();
      end
    end
  endtask

  task automatic send_db(int unsigned qpn, int unsigned pi);
    if (qpn >= 2) begin
      next_pi[qpn] = pi % 65536;
      sq_pi_issued[longint'(qpn)*65536+longint'(pi%65536)] = 1'b1;
    end
    sq_pending.push_back('{qpn: qpn, pi: pi % 65536});
    if (trace_qpn == int'(qpn)) begin
      $display("[%s] %0d doorbell sent qpn %0d pi %0d", Name, cycle, qpn, pi % 65536);
    end
    db_lookup_valid <= 1'b1;
    db_lookup.qpn   <= LQPN_W'(qpn);
    db_lookup.pi    <= IDX_W'(pi);
  endtask

  task automatic send_cmd(nr_ctx_cmd_op_e op, int unsigned qpn);
    nr_ctx_cmd_req_t command;
    image_t          fresh;
    command      = '0;
    command.op   = op;
    command.qpn  = LQPN_W'(qpn);
    command.mask = '0;
    command.qpc  = '0;
    if (op == CTXCMD_MODIFY) begin
      command.mask[ATTR_STATE] = 1'b1;
      command.qpc.attr.state   = 8'(random_below(7));
    end
    if (op == CTXCMD_CREATE) begin
      fresh                = random_image(qpn);
      command.qpc          = fresh[CTX_BYTES*8-1:0];
      command.qpc.alt_path = host[qpn][CTX_LINE_ALT_PATH*DATA_W+:DATA_W];
    end
    cmd_sent    = command;
    cmd_busy    = 1'b1;
    query_taken = 1'b0;
    ctx_cmd_valid <= 1'b1;
    ctx_cmd       <= command;
  endtask

  // Create and destroy use QPs with no traffic in flight
  task automatic random_command();
    int unsigned qpn;
    int unsigned choice;
    choice = random_below(10);
    qpn    = pool[random_below(pool.size())];
    if (choice < 4 && exists[qpn] && !busy_qp[qpn]) begin
      send_cmd(CTXCMD_QUERY, qpn);
    end else if (choice < 7 && exists[qpn] && !busy_qp[qpn]) begin
      send_cmd(CTXCMD_MODIFY, qpn);
    end else if (choice < 8 && exists[qpn] && !busy_qp[qpn] && quiet(qpn)) begin
      busy_qp[qpn] = 1'b1;
      send_cmd(CTXCMD_DESTROY, qpn);
    end else if (choice < 9 && !exists[qpn] && quiet(qpn)) begin
      busy_qp[qpn] = 1'b1;
      send_cmd(CTXCMD_CREATE, qpn);
    end else if (choice == 9) begin
      send_cmd(CTXCMD_QUERY, 1);
    end
  endtask

  function automatic bit quiet(int unsigned qpn);
    foreach (rx_outstanding[id]) begin
      if (rx_outstanding[id] != 0 && rx_qpn[id] == qpn) begin
        return 1'b0;
      end
    end
    foreach (sq_pending[index]) begin
      if (sq_pending[index].qpn == qpn) begin
        return 1'b0;
      end
    end
    foreach (rq_pending[index]) begin
      if (rq_pending[index].qpn == qpn) begin
        return 1'b0;
      end
    end
    if (rx_valid && int'(rx_desc.dest_qp) == int'(qpn)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Directed steps
  // ---------------------------------------------------------------------------

  task automatic directed_db(int unsigned qpn, int unsigned pi, output nr_lookup_status_e status);
    int unsigned start_count;
    ensure_qp(qpn);
    @(negedge clk);
    start_count = db_resolved;
    want_db_qpn = qpn;
    want_db_pi  = pi;
    want_db     = 1'b1;
    wait (db_resolved == start_count + 1);
    status = db_status_last;
  endtask

  task automatic directed_rx(int unsigned qpn, output int unsigned result);
    int unsigned start_count;
    ensure_qp(qpn);
    @(negedge clk);
    start_count    = rx_resolved;
    want_rx_qpn    = qpn;
    want_rx_opcode = 8'h04;
    want_rx        = 1'b1;
    wait (rx_resolved == start_count + 1);
    result = rx_result_last;
  endtask

  task automatic directed_cmd(nr_ctx_cmd_op_e op, int unsigned qpn,
                              output nr_lookup_status_e status);
    int unsigned start_count;
    ensure_qp(qpn);
    @(negedge clk);
    start_count  = cmd_resolved;
    want_cmd_op  = op;
    want_cmd_qpn = qpn;
    want_cmd     = 1'b1;
    wait (cmd_resolved == start_count + 1);
    status = cmd_status_last;
  endtask

  task automatic wait_resident(int unsigned qpn, string what);
    int unsigned limit;
    limit = cycle + 5000;
    while (!where.exists(
        int'(qpn)
    ) && cycle < limit) begin
      @(posedge clk);
    end
    if (!where.exists(int'(qpn))) begin
      fail($sformatf("%s: QP %0d never loaded", what, qpn));
    end
  endtask

  // Two sets: one fully held by requester work, one fully held by responder
  // work. Requester work must leave a way for inbound requests.
  task automatic directed_tests();
    nr_lookup_status_e status;
    int unsigned       result;
    int unsigned       set_a;
    int unsigned       set_b;

    set_a = 0;
    set_b = 1 % NumSets;

    sticky[HOLD_SCHED] = 1'b1;
    for (int way = 0; way < Ways - 1; way++) begin
      directed_db(qpn_of(set_a, 40 + way), 1 + way, status);
      if (status != LOOKUP_HIT) begin
        fail($sformatf("reservation: doorbell %0d answered %0d", way, status));
      end
    end
    directed_db(qpn_of(set_a, 40 + Ways), 100, status);
    if (status != LOOKUP_DEFERRED) begin
      fail($sformatf("reservation: doorbell for the last way answered %0d", status));
    end
    directed_rx(qpn_of(set_a, 41 + Ways), result);
    if (result != RxDelivered) begin
      fail("reservation: inbound request dropped in a set full of requester work");
    end
    release_sticky(HOLD_SCHED);
    wait_resident(qpn_of(set_a, 40 + Ways), "reservation");
    directed_db(qpn_of(set_a, 40 + Ways), 101, status);
    if (status != LOOKUP_HIT) begin
      fail($sformatf("reservation: doorbell after the load answered %0d", status));
    end

    sticky[HOLD_RSP] = 1'b1;
    for (int way = 0; way < Ways; way++) begin
      directed_rx(qpn_of(set_b, 60 + way), result);
      if (result != RxDelivered) begin
        fail($sformatf("pinned set: request %0d dropped", way));
      end
    end
    directed_rx(qpn_of(set_b, 60 + Ways), result);
    if (result != RxDropped) begin
      fail("pinned set: request for a ninth QP was not dropped");
    end
    directed_db(qpn_of(set_b, 61 + Ways), 7, status);
    if (status != LOOKUP_DEFERRED) begin
      fail($sformatf("pinned set: doorbell answered %0d", status));
    end
    directed_cmd(CTXCMD_QUERY, qpn_of(set_b, 62 + Ways), status);
    if (status != LOOKUP_BUSY) begin
      fail($sformatf("pinned set: command answered %0d", status));
    end
    release_sticky(HOLD_RSP);
    wait_resident(qpn_of(set_b, 61 + Ways), "pinned set");
  endtask

  // Waits until the resident QP's slice holds the producer index
  task automatic wait_sq_pi(int unsigned qpn, int unsigned pi, string what);
    int unsigned limit;
    limit = cycle + 5000;
    while (!(where.exists(int'(qpn)) && slot_image[where[int'(qpn)]].dyn.sq_pi == nr_idx_t'(pi))
           && cycle < limit) begin
      @(posedge clk);
    end
    if (cycle >= limit) begin
      fail($sformatf("%s: producer index %0d of QP %0d never reached its slice", what, pi, qpn));
    end
  endtask

  // Eight resident QPs of a set, seven of them given requester work. The
  // doorbell of the eighth is deferred, and its index reaches the slice once
  // the holds end, either at once or after an eviction by a ninth QP.
  task automatic directed_resident(int unsigned set, bit evict);
    nr_lookup_status_e status;
    int unsigned       result;
    int unsigned       qpns    [$];
    for (int way = 0; way < Ways; way++) begin
      qpns.push_back(qpn_of(set, 80 + way));
      directed_rx(qpns[way], result);
      if (result != RxDelivered) begin
        fail($sformatf("resident set: request %0d dropped", way));
      end
    end
    wait_unheld(qpns);
    foreach (qpns[way]) begin
      wait_resident(qpns[way], "resident set");
    end

    sticky[HOLD_SCHED] = 1'b1;
    for (int way = 0; way < Ways - 1; way++) begin
      directed_db(qpns[way], 10 + way, status);
      if (status != LOOKUP_HIT) begin
        fail($sformatf("resident set: doorbell %0d answered %0d", way, status));
      end
    end
    directed_db(qpns[Ways-1], 30, status);
    if (status != LOOKUP_DEFERRED) begin
      fail($sformatf("resident set: doorbell for the last free way answered %0d", status));
    end
    directed_db(qpns[Ways-1], 31, status);
    if (status != LOOKUP_DEFERRED) begin
      fail($sformatf("resident set: second doorbell for the last free way answered %0d", status));
    end
    if (evict) begin
      directed_rx(qpn_of(set, 80 + Ways), result);
      if (result != RxDelivered) begin
        fail("resident set: inbound request dropped in a set full of requester work");
      end
    end
    release_sticky(HOLD_SCHED);
    wait_sq_pi(qpns[Ways-1], 31, evict ? "resident set after eviction" : "resident set");
  endtask

  // A QP whose doorbell was deferred is loaded by an inbound request while
  // requester work holds the other seven ways. Its FILL must keep the index
  // back, so the way still serves inbound requests. The index reaches
  // nr_sched once the holds end, by a wake of the resident QP or by a load
  // after a request for a tenth QP has evicted it.
  task automatic directed_inbound_deferred(int unsigned set, bit evict);
    nr_lookup_status_e status;
    int unsigned       result;
    int unsigned       deferred;
    int unsigned       limit;
    bit                held;
    deferred = qpn_of(set, 120 + Ways);

    sticky[HOLD_SCHED] = 1'b1;
    for (int way = 0; way < Ways - 1; way++) begin
      directed_db(qpn_of(set, 120 + way), 1 + way, status);
      if (status != LOOKUP_HIT) begin
        fail($sformatf("inbound deferred: doorbell %0d answered %0d", way, status));
      end
    end
    directed_db(deferred, 200, status);
    if (status != LOOKUP_DEFERRED) begin
      fail($sformatf("inbound deferred: doorbell for the last way answered %0d", status));
    end
    directed_rx(deferred, result);
    if (result != RxDelivered) begin
      fail("inbound deferred: request for the deferred QP dropped");
    end
    if (!fill_kept_back.exists(int'(deferred)) || !fill_kept_back[int'(deferred)]) begin
      fail("inbound deferred: FILL gave the deferred index to nr_sched");
    end

    // The way must come free once the request's own hold ends
    limit = cycle + 5000;
    do begin
      @(posedge clk);
      held = 1'b0;
      for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
        if (where.exists(int'(deferred)) && hold_count[unit][where[int'(deferred)]] != 0) begin
          held = 1'b1;
        end
      end
    end while (held && cycle < limit);
    if (held) begin
      fail("inbound deferred: the way kept for inbound requests stays held");
    end
    repeat (4) @(posedge clk);
    if (evict) begin
      directed_rx(qpn_of(set, 121 + Ways), result);
      if (result != RxDelivered) begin
        fail("inbound deferred: request for a tenth QP dropped");
      end
    end

    release_sticky(HOLD_SCHED);
    limit = cycle + 5000;
    while (deferred_qp[int'(deferred)] && cycle < limit) begin
      @(posedge clk);
    end
    if (deferred_qp[int'(deferred)]) begin
      fail($sformatf("inbound deferred: index of QP %0d never reached nr_sched", deferred));
    end
    if (!evict && !wakes.exists(int'(deferred))) begin
      fail($sformatf("inbound deferred: resident QP %0d was loaded again, not woken", deferred));
    end
  endtask

  // Waits until no unit holds the slot of any listed QP
  task automatic wait_unheld(int unsigned qpns[$]);
    bit held;
    do begin
      @(posedge clk);
      held = 1'b0;
      foreach (qpns[i]) begin
        for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
          if (where.exists(int'(qpns[i])) && hold_count[unit][where[int'(qpns[i])]] != 0)
            held = 1'b1;
        end
      end
    end while (held);
    repeat (4) @(posedge clk);
  endtask

  // Victim order in a set that nothing holds, against a list kept least
  // recently used first. Every access moves its QP to the end of the list,
  // and a miss must write back the QP at the head.
  task automatic directed_lru();
    int unsigned set_c;
    int unsigned order  [$];
    int unsigned qpn;
    int unsigned result;
    int unsigned victim;
    set_c = 3 % NumSets;

    // Fill the set
    for (int way = 0; way < Ways; way++) begin
      qpn = qpn_of(set_c, 80 + way);
      directed_rx(qpn, result);
      if (result != RxDelivered) fail($sformatf("LRU: fill of QP %0d dropped", qpn));
      order.push_back(qpn);
    end

    for (int round = 0; round < 6; round++) begin
      // Hits in a random order
      for (int n = 0; n < Ways; n++) begin
        int unsigned pick;
        pick = random_below(order.size());
        qpn  = order[pick];
        directed_rx(qpn, result);
        if (result != RxDelivered) fail($sformatf("LRU: hit on QP %0d dropped", qpn));
        order.delete(pick);
        order.push_back(qpn);
      end

      // One miss
      wait_unheld(order);
      victim = order.pop_front();
      qpn    = qpn_of(set_c, 80 + Ways + round);
      directed_rx(qpn, result);
      if (result != RxDelivered) fail($sformatf("LRU: load of QP %0d dropped", qpn));
      if (where.exists(int'(victim))) begin
        fail($sformatf("LRU: QP %0d was kept, but it was the least recently used", victim));
      end
      foreach (order[i]) begin
        if (!where.exists(int'(order[i])))
          fail($sformatf("LRU: QP %0d evicted instead of QP %0d", order[i], victim));
      end
      order.push_back(qpn);
    end
    wait_unheld(order);
  endtask

  // Next descriptor of the held-lane case, once the last one was taken
  task automatic offer_held_lane(int unsigned held_qpn, int unsigned other_qpn, bit hold_responses,
                                 inout int unsigned sent);
    if (!want_rx) begin
      want_rx_qpn    = (sent < 6) ? held_qpn : other_qpn;
      want_rx_opcode = ((sent < 6) == hold_responses) ? 8'h11 : 8'h04;
      want_rx        = 1'b1;
      sent++;
    end
  endtask

  // One unit stops taking descriptors of one kind. A descriptor of the
  // other kind that arrives behind more of the held kind than the output
  // queue holds must still be delivered while the unit waits.
  task automatic directed_held_lane(bit hold_responses);
    int unsigned held_qpn;
    int unsigned other_qpn;
    int unsigned result;
    int unsigned start_count;
    int unsigned limit;
    int unsigned sent;
    string       what;
    held_qpn  = qpn_of(7 % NumSets, 120);
    other_qpn = qpn_of(7 % NumSets, 121);
    what      = hold_responses ? "held nr_rtx" : "held nr_rsp";

    // Load both QPs
    directed_rx(held_qpn, result);
    directed_rx(other_qpn, result);

    // Six of the held kind, then one of the other
    stall_rsp = hold_responses;
    stall_req = !hold_responses;
    @(negedge clk);
    start_count = rx_resolved;
    limit       = cycle + 400;
    sent        = 0;
    while (sent < 7 && cycle < limit) begin
      offer_held_lane(held_qpn, other_qpn, hold_responses, sent);
      @(negedge clk);
    end
    while ((want_rx || rx_resolved == start_count) && cycle < limit) @(negedge clk);
    if (want_rx || rx_resolved != start_count + 1 || rx_result_last != RxDelivered) begin
      fail($sformatf("%s: descriptor of the other kind not delivered in 400 cycles", what));
    end

    // The held unit resumes
    stall_rsp = 1'b0;
    stall_req = 1'b0;
    while (sent < 7) begin
      offer_held_lane(held_qpn, other_qpn, hold_responses, sent);
      @(negedge clk);
    end
    limit = cycle + 2000;
    while ((want_rx || rx_resolved < start_count + 7) && cycle < limit) @(negedge clk);
    if (want_rx || rx_resolved != start_count + 7) begin
      fail($sformatf("%s: held descriptors not delivered after the unit resumed", what));
    end
    wait_unheld('{held_qpn, other_qpn});
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    done                = 1'b0;
    errors              = 0;
    random_on           = 1'b0;
    draining            = 1'b0;
    rst_n               = 1'b0;
    csr                 = '0;
    csr.ctx_base        = CtxBase;
    rx_req_ready        = 1'b0;
    rx_rsp_ready        = 1'b0;
    rxb_free_ready      = 1'b0;
    db_lookup_rsp_ready = 1'b0;
    want_rx             = 1'b0;
    stall_req           = 1'b0;
    stall_rsp           = 1'b0;
    want_db             = 1'b0;
    want_cmd            = 1'b0;
    cmd_busy            = 1'b0;
    next_rx_id          = 0;
    next_seq            = 0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      resident[slot] = -1;
      maybe_evicted[slot] = 1'b0;
      for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
        hold_count[unit][slot] = 0;
      end
    end
    for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
      sticky[unit] = 1'b0;
    end

    if (!$value$plusargs("trace_slot=%d", trace_slot)) trace_slot = -1;
    if (!$value$plusargs("trace_qpn=%d", trace_qpn)) trace_qpn = -1;
    repeat (2) @(posedge clk);
    rng = seed * 32'h9e37_79b9 + 32'h1234_5677;
    if (rng == 0) rng = 1;
    for (int set = 0; set < PoolSets; set++) begin
      for (int tag = 1; tag <= PoolTags; tag++) begin
        pool.push_back(qpn_of(set * (NumSets / PoolSets), tag));
        ensure_qp(qpn_of(set * (NumSets / PoolSets), tag));
      end
    end
    ensure_qp(1);
    exists[1] = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Ready signals toggle from the first cycle out of reset
    fork
      forever begin
        @(posedge clk);
        rx_req_ready        <= chance(80) && !stall_req;
        rx_rsp_ready        <= chance(80) && !stall_rsp;
        rxb_free_ready      <= chance(80);
        db_lookup_rsp_ready <= chance(80);
      end
    join_none

    directed_tests();
    directed_resident(2 % NumSets, 1'b0);
    directed_resident(3 % NumSets, 1'b1);
    directed_inbound_deferred(5 % NumSets, 1'b0);
    directed_inbound_deferred(6 % NumSets, 1'b1);
    directed_lru();
    directed_fetch_error();
    directed_writeback_error();
    directed_held_lane(1'b1);
    directed_held_lane(1'b0);

    random_on = 1'b1;
    repeat (Cycles / 2) @(posedge clk);
    reset_in_traffic();
    repeat (Cycles / 2) @(posedge clk);
    draining = 1'b1;
    wait_quiet();
    final_checks();
    done = 1'b1;
  end

  // A QUERY whose image reads back with an error fails with a host error and
  // raises one QP error event, the QP is not loaded, and the next QUERY loads
  // it from the same image.
  task automatic directed_fetch_error();
    nr_lookup_status_e status;
    int unsigned       qpn;
    int unsigned       limit;
    qpn = qpn_of(2 % NumSets, 90);
    ensure_qp(qpn);
    read_fault_qpn = int'(qpn);
    events_expected++;
    directed_cmd(CTXCMD_QUERY, qpn, status);
    if (!cmd_error_last) begin
      fail($sformatf("fetch error: QUERY answered %0d without a host error", status));
    end
    limit = cycle + 2000;
    while (events_seen != events_expected && cycle < limit) begin
      @(posedge clk);
    end
    if (events_seen != events_expected) begin
      fail("fetch error: no QP error event");
    end
    directed_cmd(CTXCMD_QUERY, qpn, status);
    if (status != LOOKUP_HIT || cmd_error_last) begin
      fail($sformatf("fetch error: QUERY after the failure answered %0d", status));
    end
  endtask

  // The writeback of an evicted QP gets an error response. The QP goes back
  // into its slot, one device fatal event is raised, every QUERY that needed
  // a way still succeeds, and the QP cannot be destroyed.
  task automatic directed_writeback_error();
    nr_lookup_status_e status;
    int unsigned       victim;
    int unsigned       set;
    int unsigned       limit;
    set    = 3 % NumSets;
    victim = qpn_of(set, 110);
    ensure_qp(victim);
    directed_cmd(CTXCMD_QUERY, victim, status);
    if (status != LOOKUP_HIT) begin
      fail($sformatf("writeback error: first QUERY answered %0d", status));
    end
    write_fault_qpn = int'(victim);
    fatal_expected++;
    for (int way = 0; way < Ways; way++) begin
      directed_cmd(CTXCMD_QUERY, qpn_of(set, 111 + way), status);
      if (status != LOOKUP_HIT || cmd_error_last) begin
        fail($sformatf("writeback error: QUERY %0d answered %0d", way, status));
      end
    end
    limit = cycle + 2000;
    while (fatal_seen != fatal_expected && cycle < limit) begin
      @(posedge clk);
    end
    if (fatal_seen != fatal_expected || write_fault_qpn != -1) begin
      fail("writeback error: no device fatal event");
    end
    directed_cmd(CTXCMD_QUERY, victim, status);
    if (status != LOOKUP_HIT) begin
      fail($sformatf("writeback error: QUERY of the kept QP answered %0d", status));
    end
    directed_cmd(CTXCMD_DESTROY, victim, status);
    if (status != LOOKUP_BUSY) begin
      fail($sformatf("writeback error: DESTROY of the kept QP answered %0d", status));
    end
  endtask

  // Reset with traffic in flight. Every port must refuse transfers while the
  // reset is held, the model forgets what the cache held and takes the host
  // images as the truth, and a doorbell waiting through the reset must be
  // taken in the first cycle after it.
  task automatic reset_in_traffic();
    int unsigned start_count;
    int unsigned limit;
    int unsigned qpn;
    @(negedge clk);
    rst_n          = 1'b0;
    checking_reset = 1'b1;
    foreach (rx_outstanding[id]) begin
      rx_outstanding[id] = 0;
    end
    sq_pending.delete();
    rq_pending.delete();
    deferred_qp.delete();
    deferred_pi.delete();
    read_jobs.delete();
    write_jobs.delete();
    write_dones.delete();
    writes_open.delete();
    where.delete();
    for (int unit = 0; unit < Units; unit++) begin
      answers[unit].delete();
    end
    for (int index = 0; index < active_unit.size(); index++) begin
      hold_count[active_unit[index]][active_slot[index]] = 0;
    end
    active_unit.delete();
    active_slot.delete();
    for (int slot = 0; slot < NumSlots; slot++) begin
      resident[slot]      = -1;
      maybe_evicted[slot] = 1'b0;
    end
    foreach (busy_qp[id]) begin
      busy_qp[id] = 1'b0;
    end
    foreach (golden[id]) begin
      golden[id] = host[id][CTX_BYTES*8-1:0];
    end
    cmd_busy        = 1'b0;
    want_rx         = 1'b0;
    want_cmd        = 1'b0;
    rx_invalid_sent = 0;
    rx_dropped      = 0;
    answers_dropped_seen = 0;
    host_reads      = 0;
    writebacks      = 0;
    db_deferred     = 0;
    sq_pi_writes    = 0;
    cmd_busy_count  = 0;
    qpn             = 0;
    while (qpn == 0) begin
      qpn = pick_qpn();
    end
    start_count = db_resolved;
    want_db_qpn = qpn;
    want_db_pi  = next_pi[qpn] + 1;
    want_db     = 1'b1;
    repeat (4) @(negedge clk);
    rst_n          = 1'b1;
    checking_reset = 1'b0;
    @(posedge clk);
    #1;
    if (!(db_lookup_valid && db_lookup_ready)) begin
      fail("doorbell not taken in the first cycle after reset");
    end
    limit = cycle + 3000;
    while (db_resolved == start_count && cycle < limit) begin
      @(posedge clk);
    end
    if (db_resolved == start_count) begin
      fail("doorbell after reset never answered");
    end
  endtask

  task automatic wait_quiet();
    int unsigned limit;
    int unsigned still;
    limit = cycle + 40000;
    for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
      release_sticky(unit);
    end
    still = 0;
    while (cycle < limit && still < 3000) begin
      @(posedge clk);
      if (outstanding_work() || slice_req_valid || dma_rd_req_valid || dma_wr_req_valid ||
          read_jobs.size() != 0 || write_dones.size() != 0 || cmd_busy) begin
        still = 0;
      end else begin
        still++;
      end
    end
    if (still < 3000) begin
      fail($sformatf(
           "did not drain: %0d doorbells, %0d RQ doorbells open, command %0d",
           sq_pending.size(),
           rq_pending.size(),
           cmd_busy
           ));
    end
  endtask

  function automatic bit outstanding_work();
    foreach (rx_outstanding[id]) begin
      if (rx_outstanding[id] != 0) begin
        return 1'b1;
      end
    end
    return (sq_pending.size() != 0) || (rq_pending.size() != 0) || active_unit.size() != 0;
  endfunction

  task automatic final_checks();
    nr_qpc_t     difference;
    int unsigned drops;
    foreach (golden[qpn]) begin
      if (!exists[qpn]) begin
        continue;
      end
      if (where.exists(qpn)) begin
        difference = (slot_image[where[qpn]] ^ golden[qpn]) & owned_all;
      end else begin
        difference = (nr_qpc_t'(host[qpn][CTX_BYTES*8-1:0]) ^ golden[qpn]) & compare_mask;
      end
      if (difference != '0) begin
        fail($sformatf("QP %0d state lost (%0d bits differ)", qpn, $countones(difference)));
      end
    end
    drops = counters[0] + counters[1] + counters[2] + counters[3];
    if (counters[0] != rx_invalid_sent) begin
      fail($sformatf("invalid drop counter %0d, sent %0d", counters[0], rx_invalid_sent));
    end
    if (drops != rx_dropped) begin
      fail($sformatf("drop counters add to %0d, %0d drops seen", drops, rx_dropped));
    end
    if (answers_dropped != ANSWER_COUNT_W'(answers_dropped_seen)) begin
      fail($sformatf("dropped answer count %0d, %0d answer drops seen", answers_dropped,
                     answers_dropped_seen));
    end
    if (counters[4] != host_reads) begin
      fail($sformatf("miss counter %0d, %0d context reads seen", counters[4], host_reads));
    end
    if (counters[5] != writebacks) begin
      fail($sformatf("writeback counter %0d, %0d writebacks seen", counters[5], writebacks));
    end
    // A deferred doorbell of a resident QP writes no index of its own
    if (counters[6] != db_deferred || sq_pi_writes > db_deferred) begin
      fail($sformatf(
           "deferred counter %0d, %0d deferred answers, %0d index writes",
           counters[6],
           db_deferred,
           sq_pi_writes
           ));
    end
    if (counters[7] != cmd_busy_count) begin
      fail($sformatf("busy counter %0d, %0d busy answers", counters[7], cmd_busy_count));
    end
    $display(
        "[%s] %0d descriptors (%0d dropped), %0d doorbells deferred, %0d misses, %0d writebacks, %0d commands (%0d busy), %0d host error events, %0d errors",
        Name, next_seq, rx_dropped, db_deferred, host_reads, writebacks, cmd_resolved,
        cmd_busy_count, events_seen + fatal_seen, errors);
  endtask

endmodule
