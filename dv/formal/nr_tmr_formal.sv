// =============================================================================
// nr_tmr_formal.sv
// Expiry count proof harness for nr_tmr
// =============================================================================

// A harness takes only the stimulus bits it needs and leaves open the unit
// outputs that no property is about.
/* verilator lint_off UNUSEDSIGNAL */
// rst_n is also sampled on the clock, to pick a value while reset is held.
/* verilator lint_off SYNCASYNCNET */

module nr_tmr_formal
  import nr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic [127:0] stimulus
);

  localparam nr_cfg_t Cfg = '{
      num_qps: 65536,
      num_slots: 4,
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
      tmr_levels: 2,
      tmr_buckets: 4,
      pace_buckets: 16,
      cmd_depth: 4,
      event_depth: 4
  };

  localparam int unsigned Slots = Cfg.num_slots;
  localparam int unsigned Entries = 2 * Slots;
  localparam int unsigned CountWidth = 5;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------

  nr_csr_t                    csr;
  logic                       tbl_wr_valid;
  nr_tbl_wr_t                 tbl_wr;
  logic                       tmr_req_valid;
  logic                       tmr_req_ready;
  nr_tmr_req_t                tmr_req;
  logic                       tmr_expiry_valid;
  logic                       tmr_expiry_ready;
  nr_tmr_expiry_t             tmr_expiry;
  logic           [Slots-1:0] hold;

  nr_tmr #(
      .Cfg(Cfg)
  ) u_tmr (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr          (tbl_wr),
      .tmr_req_valid   (tmr_req_valid),
      .tmr_req_ready   (tmr_req_ready),
      .tmr_req         (tmr_req),
      .tmr_expiry_valid(tmr_expiry_valid),
      .tmr_expiry_ready(tmr_expiry_ready),
      .tmr_expiry      (tmr_expiry),
      .hold            (hold)
  );

  // ---------------------------------------------------------------------------
  // Free inputs
  // ---------------------------------------------------------------------------

  // Ticks of 4 to 7 cycles, chosen in reset, and durations of 0 to 7 ticks
  // for codes 0 to 3, so timers fire within a short trace. A request is held
  // until taken.
  nr_tmr_req_t       fresh_req;
  logic              req_wait_q;
  nr_tmr_req_t       req_keep_q;

  logic        [1:0] ack_tick_q;
  logic        [1:0] rnr_tick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_tick_q <= stimulus[127:126];
      rnr_tick_q <= stimulus[125:124];
    end
  end

  always_comb begin
    csr          = '0;
    csr.ack_tick = 32'(ack_tick_q) + 32'd4;
    csr.rnr_tick = 32'(rnr_tick_q) + 32'd4;
  end

  assign tbl_wr_valid = stimulus[0];
  assign tbl_wr.addr      = (stimulus[1] ? REG_RNR_TIMER_TABLE : REG_ACK_TIMER_TABLE)
      | REG_ADDR_W'({stimulus[3:2], 2'b00});
  assign tbl_wr.data = 32'(stimulus[6:4]);

  assign fresh_req.slot = SLOT_W'(stimulus[8:7]);
  assign fresh_req.kind = nr_tmr_kind_e'(stimulus[9]);
  assign fresh_req.cancel = stimulus[10];
  assign fresh_req.code = TMR_CODE_W'(stimulus[12:11]);

  assign tmr_req_valid = req_wait_q || stimulus[13];
  assign tmr_req = req_wait_q ? req_keep_q : fresh_req;
  assign tmr_expiry_ready = stimulus[14];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= 1'b0;
      req_keep_q <= '0;
    end else begin
      req_wait_q <= tmr_req_valid && !tmr_req_ready;
      req_keep_q <= tmr_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Arms and expiries per entry
  // ---------------------------------------------------------------------------

  // An entry is the kind followed by the slot. Counts saturate, and a
  // saturated pair is no longer compared.
  logic [CountWidth-1:0] arms_q       [Entries];
  logic [CountWidth-1:0] expiries_q   [Entries];
  logic                  arm_fire;
  logic                  expiry_fire;
  logic [           2:0] arm_entry;
  logic [           2:0] expiry_entry;

  assign arm_fire     = tmr_req_valid && tmr_req_ready && !tmr_req.cancel;
  assign expiry_fire  = tmr_expiry_valid && tmr_expiry_ready;
  assign arm_entry    = {tmr_req.kind, tmr_req.slot[1:0]};
  assign expiry_entry = {tmr_expiry.kind, tmr_expiry.slot[1:0]};

  for (genvar e = 0; e < Entries; e++) begin : g_count
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arms_q[e]     <= '0;
        expiries_q[e] <= '0;
      end else begin
        if (arm_fire && arm_entry == 3'(e) && arms_q[e] != '1) begin
          arms_q[e] <= arms_q[e] + 1'b1;
        end
        if (expiry_fire && expiry_entry == 3'(e) && expiries_q[e] != '1) begin
          expiries_q[e] <= expiries_q[e] + 1'b1;
        end
      end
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
      expiry_in_range : assert (!tmr_expiry_valid || tmr_expiry.slot < SLOT_W'(Slots));
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : g_check
    always_ff @(posedge clk) begin
      if (rst_n) begin
        expiry_per_arm : assert (arms_q[e] == '1 || expiries_q[e] <= arms_q[e]);
      end
    end
  end

  // The bounded proof is only as deep as these events are reachable
  always_ff @(posedge clk) begin
    if (rst_n) begin
      reach_expiry : cover (expiry_fire);
      reach_rearm_expiry : cover (expiry_fire && arms_q[expiry_entry] == 5'd2);
    end
  end
`else
  // verilator lint_off SYNCASYNCNET
  expiry_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_expiry_valid |-> tmr_expiry.slot < SLOT_W'(Slots));

  for (genvar e = 0; e < Entries; e++) begin : g_check
    expiry_per_arm :
    assert property (@(posedge clk) disable iff (!rst_n)
        arms_q[e] == '1 || expiries_q[e] <= arms_q[e]);
  end

  reach_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) expiry_fire);
  reach_rearm_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) expiry_fire && arms_q[expiry_entry] == 5'd2);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
