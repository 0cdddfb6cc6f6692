// =============================================================================
// nr_mpt_formal.sv
// Deregistration proof harness for nr_mpt
// =============================================================================

// A harness takes only the stimulus bits it needs and leaves open the unit
// outputs that no property is about.
/* verilator lint_off UNUSEDSIGNAL */

module nr_mpt_formal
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
      num_cqs: 16,
      num_keys: 4,
      xlat_entries: 8,
      xlat_ways: 2,
      mpt_misses: 2,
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

  localparam int unsigned Keys = Cfg.num_keys;
  localparam int unsigned IndexWidth = $clog2(Keys);
  localparam int unsigned Clients = 2;
  localparam int unsigned WalkDepth = 4;
  localparam int unsigned Marker = TAG_W - 1;

  typedef logic [IndexWidth-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  logic                                          mr_cmd_valid;
  logic                                          mr_cmd_ready;
  nr_mr_cmd_t                                    mr_cmd;
  logic                                          mr_done_valid;
  nr_mr_done_t                                   mr_done;
  logic            [   NUM_XLAT-1:0]             xlat_req_valid;
  logic            [   NUM_XLAT-1:0]             xlat_req_ready;
  nr_xlat_req_t    [   NUM_XLAT-1:0]             xlat_req;
  logic            [   NUM_XLAT-1:0]             xlat_rsp_valid;
  logic            [   NUM_XLAT-1:0]             xlat_rsp_ready;
  nr_xlat_rsp_t    [   NUM_XLAT-1:0]             xlat_rsp;
  logic                                          pt_rd_req_valid;
  logic                                          pt_rd_req_ready;
  nr_dma_rd_req_t                                pt_rd_req;
  logic                                          pt_rd_data_valid;
  logic                                          pt_rd_data_ready;
  nr_dma_rd_data_t                               pt_rd_data;
  logic            [CNT_MPT_NUM-1:0][STAT_W-1:0] counters;
  logic                                          dma_epoch;
  logic            [            1:0]             epoch_busy;

  nr_mpt #(
      .Cfg(Cfg)
  ) u_mpt (
      .clk             (clk),
      .rst_n           (rst_n),
      .mr_cmd_valid    (mr_cmd_valid),
      .mr_cmd_ready    (mr_cmd_ready),
      .mr_cmd          (mr_cmd),
      .mr_done_valid   (mr_done_valid),
      .mr_done         (mr_done),
      .xlat_req_valid  (xlat_req_valid),
      .xlat_req_ready  (xlat_req_ready),
      .xlat_req        (xlat_req),
      .xlat_rsp_valid  (xlat_rsp_valid),
      .xlat_rsp_ready  (xlat_rsp_ready),
      .xlat_rsp        (xlat_rsp),
      .pt_rd_req_valid (pt_rd_req_valid),
      .pt_rd_req_ready (pt_rd_req_ready),
      .pt_rd_req       (pt_rd_req),
      .pt_rd_data_valid(pt_rd_data_valid),
      .pt_rd_data_ready(pt_rd_data_ready),
      .pt_rd_data      (pt_rd_data),
      .dma_epoch       (dma_epoch),
      .dma_epoch_busy  (epoch_busy),
      .counters        (counters)
  );

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  // Each key index has its own page table at index << 32, so a page-table
  // read names the key index it walks for. Regions are 64 KB of 4 KB pages.
  // A command, like a request below, is held unchanged until it is taken.
  index_t           cmd_index;
  nr_mr_cmd_t       fresh_cmd;
  logic             fresh_cmd_valid;
  logic             cmd_wait_q;
  nr_mr_cmd_t       cmd_keep_q;
  logic             deregistered_q  [Keys];
  logic             dereg_variant_q [Keys];
  logic       [1:0] dereg_age_q     [Keys];
  logic             block_reg;

  assign fresh_cmd.op = nr_mr_op_e'(stimulus[3]);
  assign fresh_cmd.key = {22'd0, stimulus[1:0], 7'd0, stimulus[4]};
  assign fresh_cmd.entry.valid = 1'b1;
  assign fresh_cmd.entry.variant = '0;
  assign fresh_cmd.entry.pd = PD_W'(stimulus[5]);
  assign fresh_cmd.entry.access = stimulus[9:6];
  assign fresh_cmd.entry.page_size = PAGE_4K;
  assign fresh_cmd.entry.base_va = '0;
  assign fresh_cmd.entry.length = 64'h1_0000;
  assign fresh_cmd.entry.pt_base = 64'(stimulus[1:0]) << 32;
  assign fresh_cmd_valid = !cmd_wait_q && stimulus[2] && !(fresh_cmd.op == MR_REG && block_reg);

  assign mr_cmd_valid = cmd_wait_q || fresh_cmd_valid;
  assign mr_cmd = cmd_wait_q ? cmd_keep_q : fresh_cmd;
  assign cmd_index = mr_cmd.key[8+:IndexWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wait_q <= 1'b0;
      cmd_keep_q <= '0;
    end else begin
      cmd_wait_q <= mr_cmd_valid && !mr_cmd_ready;
      cmd_keep_q <= mr_cmd;
    end
  end

  // ---------------------------------------------------------------------------
  // Translation clients
  // ---------------------------------------------------------------------------

  // Two clients send requests. A request for the key of a DEREG_MR that was
  // accepted at least two cycles before carries the marker tag bit, and the
  // tag also holds the key index. A REG_MR of a key index is held back while
  // a marked request of that index waits or is answered, and no request is
  // marked while a REG_MR of its index waits, so no marked request meets a
  // new registration.
  index_t             req_index    [Clients];
  nr_xlat_req_t       fresh_req    [Clients];
  logic               req_wait_q   [Clients];
  nr_xlat_req_t       req_keep_q   [Clients];
  logic         [3:0] marked_out;
  logic         [3:0] marked_open_q[   Keys];
  logic               reg_waiting  [   Keys];

  for (genvar k = 0; k < Keys; k++) begin : g_reg_wait
    assign reg_waiting[k] = cmd_wait_q && cmd_keep_q.op == MR_REG
        && cmd_keep_q.key[8+:IndexWidth] == index_t'(k);
  end

  for (genvar c = 0; c < NUM_XLAT; c++) begin : g_client
    if (c < Clients) begin : g_active
      assign req_index[c] = stimulus[10+c*24+:2];

      always_comb begin
        fresh_req[c] = '0;
        fresh_req[c].slot = SLOT_W'(stimulus[14+c*24]);
        fresh_req[c].key = {22'd0, req_index[c], 7'd0, stimulus[15+c*24]};
        fresh_req[c].pd = PD_W'(stimulus[16+c*24]);
        fresh_req[c].access = stimulus[17+c*24+:4];
        fresh_req[c].va = {47'd0, stimulus[21+c*24+:5], 12'd0} | 64'(stimulus[28+c*24+:3]);
        fresh_req[c].len = MLEN_W'(stimulus[31+c*24+:3]);
        fresh_req[c].tag = {
          deregistered_q[req_index[c]] && dereg_variant_q[req_index[c]] == stimulus[15+c*24]
              && !reg_waiting[req_index[c]],
          (TAG_W - 1 - IndexWidth)'(c),
          req_index[c]
        };
      end

      assign xlat_req_valid[c] = req_wait_q[c] || stimulus[12+c*24];
      assign xlat_req[c]       = req_wait_q[c] ? req_keep_q[c] : fresh_req[c];
      assign xlat_rsp_ready[c] = stimulus[13+c*24];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          req_wait_q[c] <= 1'b0;
          req_keep_q[c] <= '0;
        end else begin
          req_wait_q[c] <= xlat_req_valid[c] && !xlat_req_ready[c];
          req_keep_q[c] <= xlat_req[c];
        end
      end
    end else begin : g_idle
      assign xlat_req_valid[c] = 1'b0;
      assign xlat_rsp_ready[c] = 1'b1;
      assign xlat_req[c]       = '0;
    end
  end

  always_comb begin
    block_reg  = marked_open_q[fresh_cmd.key[8+:IndexWidth]] != '0;
    marked_out = '0;
    for (int c = 0; c < Clients; c++) begin
      block_reg |= xlat_req_valid[c] && xlat_req[c].tag[Marker]
          && xlat_req[c].tag[IndexWidth-1:0] == fresh_cmd.key[8+:IndexWidth];
      marked_out += 4'(xlat_rsp_valid[c] && xlat_rsp_ready[c] && xlat_rsp[c].tag[Marker]
          && xlat_rsp[c].last);
    end
  end

  for (genvar k = 0; k < Keys; k++) begin : g_marked
    logic [3:0] opened;
    logic [3:0] closed;

    always_comb begin
      opened = '0;
      closed = '0;
      for (int c = 0; c < Clients; c++) begin
        opened += 4'(xlat_req_valid[c] && xlat_req_ready[c] && xlat_req[c].tag[Marker]
            && xlat_req[c].tag[IndexWidth-1:0] == index_t'(k));
        closed += 4'(xlat_rsp_valid[c] && xlat_rsp_ready[c] && xlat_rsp[c].tag[Marker]
            && xlat_rsp[c].last && xlat_rsp[c].tag[IndexWidth-1:0] == index_t'(k));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        marked_open_q[k] <= '0;
      end else begin
        marked_open_q[k] <= marked_open_q[k] + opened - closed;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Page-table reads
  // ---------------------------------------------------------------------------

  // Reads return in request order, one 64-byte beat each.
  index_t        walk_index_q [WalkDepth];
  nr_tag_t       walk_tag_q   [WalkDepth];
  logic    [1:0] walk_head_q;
  logic    [1:0] walk_tail_q;
  logic    [2:0] walk_count_q;
  logic          walk_issue;
  logic          walk_return;
  logic    [2:0] walks_q      [     Keys];

  assign pt_rd_req_ready  = stimulus[60] && walk_count_q != 3'(WalkDepth);
  assign pt_rd_data_valid = stimulus[61] && walk_count_q != '0;
  assign pt_rd_data.data  = {8{stimulus[127:64]}};
  assign pt_rd_data.last  = 1'b1;
  assign pt_rd_data.tag   = walk_tag_q[walk_head_q];
  assign pt_rd_data.error = stimulus[62];

  assign walk_issue       = pt_rd_req_valid && pt_rd_req_ready;
  assign walk_return      = pt_rd_data_valid && pt_rd_data_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_head_q  <= '0;
      walk_tail_q  <= '0;
      walk_count_q <= '0;
    end else begin
      if (walk_issue) begin
        walk_index_q[walk_tail_q] <= pt_rd_req.addr[32+:IndexWidth];
        walk_tag_q[walk_tail_q]   <= pt_rd_req.tag;
        walk_tail_q               <= walk_tail_q + 1'b1;
      end
      if (walk_return) begin
        walk_head_q <= walk_head_q + 1'b1;
      end
      walk_count_q <= walk_count_q + 3'(walk_issue) - 3'(walk_return);
    end
  end

  for (genvar k = 0; k < Keys; k++) begin : g_walks
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        walks_q[k] <= '0;
      end else begin
        walks_q[k] <= walks_q[k]
            + 3'(walk_issue && pt_rd_req.addr[32+:IndexWidth] == index_t'(k))
            - 3'(walk_return && walk_index_q[walk_head_q] == index_t'(k));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command tracking
  // ---------------------------------------------------------------------------

  logic             cmd_fire;
  logic             pending_q;
  nr_mr_op_e        pending_op_q;
  logic      [31:0] pending_key_q;
  index_t           pending_index;
  logic             dereg_done;

  assign cmd_fire = mr_cmd_valid && mr_cmd_ready;
  assign pending_index = pending_key_q[8+:IndexWidth];
  assign dereg_done = mr_done_valid && pending_q && pending_op_q == MR_DEREG && !mr_done.error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      pending_op_q  <= MR_REG;
      pending_key_q <= '0;
    end else begin
      if (mr_done_valid) begin
        pending_q <= 1'b0;
      end
      if (cmd_fire) begin
        pending_q     <= 1'b1;
        pending_op_q  <= mr_cmd.op;
        pending_key_q <= mr_cmd.key;
      end
    end
  end

  // The key is invalid from the second cycle after the DEREG_MR is taken,
  // whether or not the command then succeeds. A failed DEREG_MR leaves the
  // key invalid or registered under another variant, so a request with the
  // command's variant still cannot succeed.
  for (genvar k = 0; k < Keys; k++) begin : g_window
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deregistered_q[k]  <= 1'b0;
        dereg_variant_q[k] <= 1'b0;
        dereg_age_q[k]     <= '0;
      end else if (cmd_fire && cmd_index == index_t'(k)) begin
        deregistered_q[k]  <= 1'b0;
        dereg_variant_q[k] <= mr_cmd.key[0];
        dereg_age_q[k]     <= (mr_cmd.op == MR_DEREG) ? 2'd1 : 2'd0;
      end else if (dereg_age_q[k] == 2'd1) begin
        dereg_age_q[k]    <= 2'd2;
        deregistered_q[k] <= 1'b1;
      end
    end
  end

  // A DEREG_MR must flip the epoch and then see the old value drained. The
  // busy inputs are free, so a drained cycle is recorded only after the flip
  // and only for the value that was left.
  logic epoch_seen_q;
  logic flipped_q;
  logic drained_q;
  logic flip;
  logic flipped_now;

  assign epoch_busy  = {stimulus[63], stimulus[59]};
  assign flip        = dma_epoch != epoch_seen_q;
  assign flipped_now = flipped_q || flip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_seen_q <= 1'b0;
      flipped_q    <= 1'b0;
      drained_q    <= 1'b0;
    end else begin
      epoch_seen_q <= dma_epoch;
      flipped_q    <= !cmd_fire && flipped_now;
      drained_q    <= !cmd_fire && (drained_q || (flipped_now && !epoch_busy[!dma_epoch]));
    end
  end

  logic marked_ok;

  always_comb begin
    marked_ok = 1'b0;
    for (int c = 0; c < Clients; c++) begin
      marked_ok |= xlat_rsp_valid[c] && xlat_rsp[c].tag[Marker] && xlat_rsp[c].status == XLAT_OK;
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
      done_after_accept : assert (!mr_done_valid || (pending_q && mr_done.key == pending_key_q));
      dereg_after_walks : assert (!dereg_done || walks_q[pending_index] == '0);
      no_translation_after_dereg : assert (!marked_ok);
      dereg_after_drain : assert (!dereg_done || drained_q);
    end
  end

  // The bounded proof is only as deep as these events are reachable
  always_ff @(posedge clk) begin
    if (rst_n) begin
      reach_dereg_done : cover (dereg_done);
      reach_marked_answer : cover (marked_out != '0);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  done_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      mr_done_valid |-> pending_q && mr_done.key == pending_key_q);
  dereg_after_walks :
  assert property (@(posedge clk) disable iff (!rst_n) dereg_done |-> walks_q[pending_index] == '0);
  no_translation_after_dereg :
  assert property (@(posedge clk) disable iff (!rst_n) !marked_ok);
  dereg_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) dereg_done |-> drained_q);

  reach_dereg_done :
  cover property (@(posedge clk) disable iff (!rst_n) dereg_done);
  reach_marked_answer :
  cover property (@(posedge clk) disable iff (!rst_n) marked_out != '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
