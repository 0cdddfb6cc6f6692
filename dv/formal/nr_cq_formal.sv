// =============================================================================
// nr_cq_formal.sv
// Ring order, overrun and MSI-X proof harness for nr_cq
// =============================================================================

// A harness takes only the stimulus bits it needs and leaves open the unit
// outputs that no property is about.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n is also sampled on the clock, to pick a value while reset is held.
/* verilator lint_off SYNCASYNCNET */

module nr_cq_formal
  import nr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] stimulus
);

  localparam nr_cfg_t Cfg = '{
      num_qps: 65536,
      num_slots: 64,
      ctx_ways: 8,
      ctx_misses: 4,
      park_depth: 8,
      num_cqs: 4,
      num_keys: 64,
      xlat_entries: 64,
      xlat_ways: 4,
      mpt_misses: 4,
      num_records: 64,
      num_sges: 256,
      rdat_entries: 16,
      rxbuf_bytes: 8192,
      rx_answer_bytes: 8192,
      rob_bytes: 16384,
      txbuf_bytes: 8192,
      rspbuf_bytes: 8192,
      axi_ids: 16,
      num_gids: 4,
      num_pkeys: 4,
      num_sls: 16,
      tmr_levels: 4,
      tmr_buckets: 64,
      pace_buckets: 16,
      cmd_depth: 4,
      event_depth: 4
  };

  localparam int unsigned CqnWidth = 3;
  localparam int unsigned RingShift = 24;
  localparam int unsigned TagDepth = 8;
  localparam int unsigned SeqWidth = 6;
  localparam logic [VEC_W-1:0] AsyncVector = '1;

  typedef logic [CqnWidth-1:0] cqn_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic                                         cq_cmd_valid;
  logic                                         cq_cmd_ready;
  nr_cq_cmd_t                                   cq_cmd;
  logic                                         cq_cmd_rsp_valid;
  nr_cq_cmd_rsp_t                               cq_cmd_rsp;
  logic            [NUM_CQ_SRC-1:0]             cq_req_valid;
  logic            [NUM_CQ_SRC-1:0]             cq_req_ready;
  nr_cq_req_t      [NUM_CQ_SRC-1:0]             cq_req;
  logic                                         cqe_wr_req_valid;
  logic                                         cqe_wr_req_ready;
  nr_dma_wr_req_t                               cqe_wr_req;
  logic                                         cqe_wr_data_valid;
  logic                                         cqe_wr_data_ready;
  nr_dma_wr_data_t                              cqe_wr_data;
  logic                                         cqe_wr_done_valid;
  nr_dma_wr_done_t                              cqe_wr_done;
  logic                                         uevent_valid;
  logic                                         uevent_ready;
  nr_uevent_t                                   uevent;
  logic                                         ev_msix_valid;
  logic                                         ev_msix_ready;
  nr_msix_t                                     ev_msix;
  logic                                         msix_valid;
  logic                                         msix_ready;
  logic            [     VEC_W-1:0]             msix_vector;
  logic            [CNT_CQ_NUM-1:0][STAT_W-1:0] counters;

  nr_cq #(
      .Cfg(Cfg)
  ) u_cq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cq_cmd_valid     (cq_cmd_valid),
      .cq_cmd_ready     (cq_cmd_ready),
      .cq_cmd           (cq_cmd),
      .cq_cmd_rsp_valid (cq_cmd_rsp_valid),
      .cq_cmd_rsp       (cq_cmd_rsp),
      .cq_req_valid     (cq_req_valid),
      .cq_req_ready     (cq_req_ready),
      .cq_req           (cq_req),
      .cqe_wr_req_valid (cqe_wr_req_valid),
      .cqe_wr_req_ready (cqe_wr_req_ready),
      .cqe_wr_req       (cqe_wr_req),
      .cqe_wr_data_valid(cqe_wr_data_valid),
      .cqe_wr_data_ready(cqe_wr_data_ready),
      .cqe_wr_data      (cqe_wr_data),
      .cqe_wr_done_valid(cqe_wr_done_valid),
      .cqe_wr_done      (cqe_wr_done),
      .uevent_valid     (uevent_valid),
      .uevent_ready     (uevent_ready),
      .uevent           (uevent),
      .ev_msix_valid    (ev_msix_valid),
      .ev_msix_ready    (ev_msix_ready),
      .ev_msix          (ev_msix),
      .msix_valid       (msix_valid),
      .msix_ready       (msix_ready),
      .msix_vector      (msix_vector),
      .counters         (counters)
  );

  // ---------------------------------------------------------------------------
  // Free inputs
  // ---------------------------------------------------------------------------

  // CQNs run past the four CQs of the table to reach the range checks. Each
  // CQ gets a ring region and a vector of its own, so writes and interrupts
  // can be told apart at the ports.
  function automatic logic [63:0] ring_base(cqn_t cqn);
    return 64'(cqn) << RingShift;
  endfunction

  function automatic logic [VEC_W-1:0] cq_vector(cqn_t cqn);
    return VEC_W'(cqn) + 1'b1;
  endfunction

  cqn_t cmd_cqn;
  cqn_t req_cqn [NUM_CQ_SRC];

  assign cmd_cqn         = stimulus[2:0];
  assign cq_cmd_valid    = stimulus[3];
  assign cq_cmd.op       = nr_cq_cmd_op_e'(stimulus[5:4]);
  assign cq_cmd.cqn      = 16'(cmd_cqn);
  assign cq_cmd.base     = ring_base(cmd_cqn) | (stimulus[6] ? 64'h40 : 64'h0);
  assign cq_cmd.log_size = 5'(stimulus[9:7]);
  assign cq_cmd.vector   = cq_vector(cmd_cqn);
  assign cq_cmd.ci       = 16'(stimulus[13:10]);
  assign cq_cmd.arm      = stimulus[14];

  for (genvar s = 0; s < NUM_CQ_SRC; s++) begin : g_source
    assign req_cqn[s]      = stimulus[15+s*16+:CqnWidth];
    assign cq_req_valid[s] = stimulus[18+s*16];
    assign cq_req[s].cqn   = 16'(req_cqn[s]);
    always_comb begin
      cq_req[s].cqe       = '0;
      cq_req[s].cqe.flags = stimulus[19+s*16+:8];
      cq_req[s].cqe.wr_id = 64'(stimulus[27+s*16+:4]);
      cq_req[s].cqe.qpn   = 32'(req_cqn[s]);
    end
  end

  assign uevent_ready      = stimulus[48];
  assign ev_msix_valid     = stimulus[49];
  assign ev_msix.vector    = AsyncVector;
  assign msix_ready        = stimulus[50];
  assign cqe_wr_data_ready = stimulus[51];

  // ---------------------------------------------------------------------------
  // Host write responses
  // ---------------------------------------------------------------------------

  // Responses return in request order. Each entry remembers whether the
  // write went to the tracked CQ for a CQE that found it armed.
  logic [TAG_W-1:0] tag_q         [TagDepth];
  logic             tag_armed_q   [TagDepth];
  logic             tag_tracked_q [TagDepth];
  logic [      2:0] tag_head_q;
  logic [      2:0] tag_tail_q;
  logic [      3:0] tag_count_q;
  logic             req_fire;
  logic             data_fire;
  logic             in_region;
  logic             request_armed;

  assign cqe_wr_req_ready  = stimulus[52] && tag_count_q != 4'(TagDepth);
  assign cqe_wr_done_valid = stimulus[53] && tag_count_q != '0;
  assign cqe_wr_done.tag   = tag_q[tag_head_q];
  assign cqe_wr_done.error = stimulus[54];

  assign req_fire          = cqe_wr_req_valid && cqe_wr_req_ready;
  assign data_fire         = cqe_wr_data_valid && cqe_wr_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_head_q  <= '0;
      tag_tail_q  <= '0;
      tag_count_q <= '0;
    end else begin
      if (req_fire) begin
        tag_q[tag_tail_q]         <= cqe_wr_req.tag;
        tag_armed_q[tag_tail_q]   <= in_region && request_armed;
        tag_tracked_q[tag_tail_q] <= in_region;
        tag_tail_q                <= tag_tail_q + 1'b1;
      end
      if (cqe_wr_done_valid) begin
        tag_head_q <= tag_head_q + 1'b1;
      end
      tag_count_q <= tag_count_q + 4'(req_fire) - 4'(cqe_wr_done_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked CQ model
  // ---------------------------------------------------------------------------

  // One CQN, sampled while in reset, is modelled from the unit description.
  cqn_t              tracked_q;
  logic              model_valid_q;
  logic              model_error_q;
  logic              model_armed_q;
  logic       [ 4:0] model_log_size_q;
  logic       [63:0] model_base_q;
  nr_idx_t           model_pi_q;
  nr_idx_t           model_ci_q;
  logic              cmd_fire;
  logic              cqe_fire;
  nr_cq_req_t        accepted;
  logic              tracked_cmd;
  logic              tracked_cqe;
  logic              create_ok;
  nr_idx_t           model_size;
  logic              model_full;
  nr_idx_t           model_index;
  logic              model_writes;
  logic              model_overruns;
  logic       [63:0] model_addr;
  nr_cqe_t           model_cqe;

  assign cmd_fire = cq_cmd_valid && cq_cmd_ready;
  assign cqe_fire = |(cq_req_valid & cq_req_ready);
  assign accepted = cq_req_ready[1] ? cq_req[1] : cq_req[0];

  assign tracked_cmd = cmd_fire && cmd_cqn == tracked_q;
  assign tracked_cqe = cqe_fire && accepted.cqn == 16'(tracked_q);
  assign create_ok = tracked_q < CqnWidth'(Cfg.num_cqs)
      && (cq_cmd.base & ((64'd64 << cq_cmd.log_size) - 1'b1)) == '0;

  assign model_size = nr_idx_t'(1) << model_log_size_q;
  assign model_full = (model_pi_q - model_ci_q) == model_size;
  assign model_writes = tracked_cqe && model_valid_q && !model_error_q && !model_full;
  assign model_overruns = tracked_cqe && model_valid_q && !model_error_q && model_full;
  assign model_index = model_pi_q & (model_size - 1'b1);
  assign model_addr = model_base_q | (64'(model_index) << 6);

  always_comb begin
    model_cqe = accepted.cqe;
    model_cqe.flags[CQE_FLAG_OWNER] = ((model_pi_q >> model_log_size_q) & 1) == 0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q <= stimulus[127:125];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid_q    <= 1'b0;
      model_error_q    <= 1'b0;
      model_armed_q    <= 1'b0;
      model_log_size_q <= '0;
      model_base_q     <= '0;
      model_pi_q       <= '0;
      model_ci_q       <= '0;
    end else if (tracked_cmd) begin
      unique case (cq_cmd.op)
        CQCMD_CREATE: begin
          if (create_ok && !model_valid_q) begin
            model_valid_q    <= 1'b1;
            model_error_q    <= 1'b0;
            model_armed_q    <= 1'b0;
            model_log_size_q <= cq_cmd.log_size;
            model_base_q     <= cq_cmd.base;
            model_pi_q       <= '0;
            model_ci_q       <= '0;
          end
        end
        CQCMD_DESTROY: begin
          model_valid_q <= 1'b0;
        end
        CQCMD_DOORBELL: begin
          if (model_valid_q) begin
            model_ci_q    <= cq_cmd.ci;
            model_armed_q <= model_armed_q || cq_cmd.arm;
          end
        end
        default: ;
      endcase
    end else if (model_writes) begin
      model_pi_q    <= model_pi_q + 1'b1;
      model_armed_q <= 1'b0;
    end else if (model_overruns) begin
      model_error_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Command responses
  // ---------------------------------------------------------------------------

  logic           rsp_owed_q;
  nr_cmd_status_e rsp_status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_owed_q   <= 1'b0;
      rsp_status_q <= CMD_OK;
    end else begin
      rsp_owed_q <= tracked_cmd && cq_cmd.op != CQCMD_DOORBELL;
      if (tracked_cmd) begin
        unique case (cq_cmd.op)
          CQCMD_CREATE: begin
            rsp_status_q <= !create_ok ? CMD_BAD_PARAM : model_valid_q ? CMD_BAD_RESOURCE : CMD_OK;
          end
          CQCMD_DESTROY, CQCMD_QUERY: begin
            rsp_status_q <= tracked_q >= CqnWidth'(Cfg.num_cqs) ? CMD_BAD_PARAM
                : !model_valid_q ? CMD_BAD_RESOURCE : CMD_OK;
          end
          default: rsp_status_q <= CMD_BAD_OPCODE;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tracked CQ writes
  // ---------------------------------------------------------------------------

  // written_q counts CQEs the model sends to the tracked ring. Requests are
  // recognised by their ring region and data beats by the CQN that the
  // harness places in the qpn field.
  seq_t                   written_q;
  seq_t                   requested_q;
  seq_t                   beats_q;
  logic    [TagDepth-1:0] armed_bits_q;
  nr_cqe_t                beat_cqe;
  logic                   data_tracked;
  logic                   take;
  logic                   token_q;
  logic                   token_requested_q;
  logic                   token_beat_q;
  logic                   token_request;
  logic                   token_beat;
  seq_t                   token_seq_q;
  logic    [        63:0] token_addr_q;
  nr_cqe_t                token_cqe_q;

  assign in_region = (cqe_wr_req.addr >> RingShift) == 64'(tracked_q);
  assign request_armed = armed_bits_q[requested_q[2:0]];
  assign beat_cqe = nr_cqe_t'(cqe_wr_data.data);
  assign data_tracked = beat_cqe.qpn == 32'(tracked_q);
  assign take = model_writes && stimulus[55] && !token_q;
  assign token_request = req_fire && in_region && token_q && !token_requested_q
      && requested_q == token_seq_q;
  assign token_beat = data_fire && data_tracked && token_q && !token_beat_q
      && beats_q == token_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q         <= '0;
      requested_q       <= '0;
      beats_q           <= '0;
      armed_bits_q      <= '0;
      token_q           <= 1'b0;
      token_requested_q <= 1'b0;
      token_beat_q      <= 1'b0;
      token_seq_q       <= '0;
      token_addr_q      <= '0;
      token_cqe_q       <= '0;
    end else begin
      if (model_writes) begin
        written_q                    <= written_q + 1'b1;
        armed_bits_q[written_q[2:0]] <= model_armed_q;
      end
      if (req_fire && in_region) begin
        requested_q <= requested_q + 1'b1;
      end
      if (data_fire && data_tracked) begin
        beats_q <= beats_q + 1'b1;
      end
      // The token is released once its request and its beat have both
      // been checked, so that the sequence counters may wrap.
      if (token_request) begin
        token_requested_q <= 1'b1;
      end
      if (token_beat) begin
        token_beat_q <= 1'b1;
      end
      if ((token_requested_q || token_request) && (token_beat_q || token_beat)) begin
        token_q           <= 1'b0;
        token_requested_q <= 1'b0;
        token_beat_q      <= 1'b0;
      end
      if (take) begin
        token_q      <= 1'b1;
        token_seq_q  <= written_q;
        token_addr_q <= model_addr;
        token_cqe_q  <= model_cqe;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts and overrun events owed
  // ---------------------------------------------------------------------------

  logic [3:0] msix_owed_q;
  logic [1:0] overrun_owed_q;
  logic       overrun_aged_q;
  logic [3:0] error_owed_q;
  logic       vector_done;
  logic       vector_taken;
  logic       uevent_tracked;
  logic       overrun_tracked;
  logic       error_tracked;
  logic       error_done;

  assign vector_done = cqe_wr_done_valid && tag_armed_q[tag_head_q];
  assign vector_taken = msix_valid && msix_ready && msix_vector == cq_vector(tracked_q);
  assign uevent_tracked = uevent_valid && uevent.cqn == 16'(tracked_q);
  assign overrun_tracked = uevent_tracked && uevent.kind == UEV_CQ_OVERRUN;
  assign error_tracked = uevent_tracked && uevent.kind == UEV_CQE_WR_ERR;
  assign error_done = cqe_wr_done_valid && cqe_wr_done.error && tag_tracked_q[tag_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_owed_q    <= '0;
      overrun_owed_q <= '0;
      overrun_aged_q <= 1'b0;
      error_owed_q   <= '0;
    end else begin
      msix_owed_q <= msix_owed_q + 4'(vector_done) - 4'(vector_taken);
      overrun_owed_q <= overrun_owed_q + 2'(model_overruns) - 2'(overrun_tracked && uevent_ready);
      overrun_aged_q <= overrun_owed_q != '0 && !(overrun_tracked && uevent_ready);
      error_owed_q <= error_owed_q + 4'(error_done) - 4'(error_tracked && uevent_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      one_accept : assert (!(cmd_fire && cqe_fire) && (cq_req_ready & (cq_req_ready - 1'b1)) == '0);
      request_expected : assert (!(req_fire && in_region) || requested_q != written_q);
      data_expected : assert (!(data_fire && data_tracked) || beats_q != written_q);
      waiting_bound : assert (SeqWidth'(written_q - requested_q) <= SeqWidth'(4));
      token_address :
      assert (!token_request || (cqe_wr_req.addr == token_addr_q && cqe_wr_req.len == PLEN_W'(64)));
      token_data :
      assert (!token_beat
          || (beat_cqe == token_cqe_q && cqe_wr_data.keep == '1
              && cqe_wr_data.last));
      msix_after_response :
      assert (!(msix_valid && msix_vector == cq_vector(tracked_q)) || msix_owed_q != '0);
      event_kind :
      assert (!uevent_valid || uevent.kind == UEV_CQ_OVERRUN || uevent.kind == UEV_CQE_WR_ERR);
      overrun_event_once : assert (!overrun_tracked || overrun_owed_q == 2'd1);
      overrun_event_offered : assert (!overrun_aged_q || overrun_tracked);
      error_event_owed : assert (!error_tracked || error_owed_q != '0);
      command_status :
      assert (!(cq_cmd_rsp_valid && cq_cmd_rsp.cqn == 16'(tracked_q))
          || (rsp_owed_q && cq_cmd_rsp.status == rsp_status_q));
    end
  end

  // The bounded proof is only as deep as these events are reachable
  always_ff @(posedge clk) begin
    if (rst_n) begin
      reach_token_request : cover (token_request);
      reach_token_beat : cover (token_beat);
      reach_owner_clear : cover (token_beat && !token_cqe_q.flags[CQE_FLAG_OWNER]);
      reach_msix : cover (vector_taken);
      reach_overrun : cover (overrun_tracked && uevent_ready);
      reach_write_error : cover (error_tracked && uevent_ready);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  one_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_fire && cqe_fire) && (cq_req_ready & (cq_req_ready - 1'b1)) == '0);
  request_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_fire && in_region |-> requested_q != written_q);
  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_fire && data_tracked |-> beats_q != written_q);
  waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      SeqWidth'(written_q - requested_q) <= SeqWidth'(4));
  token_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_request |-> cqe_wr_req.addr == token_addr_q && cqe_wr_req.len == PLEN_W'(64));
  token_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_beat |-> beat_cqe == token_cqe_q && cqe_wr_data.keep == '1
          && cqe_wr_data.last);
  msix_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) msix_valid && msix_vector == cq_vector(
      tracked_q
  ) |-> msix_owed_q != '0);
  event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      uevent_valid |-> uevent.kind == UEV_CQ_OVERRUN || uevent.kind == UEV_CQE_WR_ERR);
  overrun_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_tracked |-> overrun_owed_q == 2'd1);
  overrun_event_offered :
  assert property (@(posedge clk) disable iff (!rst_n) overrun_aged_q |-> overrun_tracked);
  error_event_owed :
  assert property (@(posedge clk) disable iff (!rst_n) error_tracked |-> error_owed_q != '0);
  command_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_cmd_rsp_valid && cq_cmd_rsp.cqn == 16'(tracked_q)
      |-> rsp_owed_q && cq_cmd_rsp.status == rsp_status_q);

  reach_token_request :
  cover property (@(posedge clk) disable iff (!rst_n) token_request);
  reach_token_beat :
  cover property (@(posedge clk) disable iff (!rst_n) token_beat);
  reach_owner_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      token_beat && !token_cqe_q.flags[CQE_FLAG_OWNER]);
  reach_msix :
  cover property (@(posedge clk) disable iff (!rst_n) vector_taken);
  reach_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun_tracked && uevent_ready);
  reach_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) error_tracked && uevent_ready);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
