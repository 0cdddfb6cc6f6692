// =============================================================================
// nr_tmr_tb.sv
// Timer wheel testbench at three wheel sizes
// =============================================================================

module nr_tmr_tb;
  import nr_pkg::*;

  localparam int unsigned Checks = 3;

  // Reduced slot count with a two-level wheel of eight buckets, so that
  // durations past the span are reached in a short run
  localparam nr_cfg_t SmallWheel = '{
      num_qps: NR_CFG_REDUCED.num_qps,
      num_slots: NR_CFG_REDUCED.num_slots,
      ctx_ways: NR_CFG_REDUCED.ctx_ways,
      ctx_misses: NR_CFG_REDUCED.ctx_misses,
      park_depth: NR_CFG_REDUCED.park_depth,
      num_cqs: NR_CFG_REDUCED.num_cqs,
      num_keys: NR_CFG_REDUCED.num_keys,
      xlat_entries: NR_CFG_REDUCED.xlat_entries,
      xlat_ways: NR_CFG_REDUCED.xlat_ways,
      mpt_misses: NR_CFG_REDUCED.mpt_misses,
      num_records: NR_CFG_REDUCED.num_records,
      num_sges: NR_CFG_REDUCED.num_sges,
      rdat_entries: NR_CFG_REDUCED.rdat_entries,
      rxbuf_bytes: NR_CFG_REDUCED.rxbuf_bytes,
      rx_answer_bytes: NR_CFG_REDUCED.rx_answer_bytes,
      rob_bytes: NR_CFG_REDUCED.rob_bytes,
      txbuf_bytes: NR_CFG_REDUCED.txbuf_bytes,
      rspbuf_bytes: NR_CFG_REDUCED.rspbuf_bytes,
      axi_ids: NR_CFG_REDUCED.axi_ids,
      num_gids: NR_CFG_REDUCED.num_gids,
      num_pkeys: NR_CFG_REDUCED.num_pkeys,
      num_sls: NR_CFG_REDUCED.num_sls,
      tmr_levels: 2,
      tmr_buckets: 8,
      pace_buckets: NR_CFG_REDUCED.pace_buckets,
      cmd_depth: NR_CFG_REDUCED.cmd_depth,
      event_depth: NR_CFG_REDUCED.event_depth
  };

  logic                     clk;
  logic        [Checks-1:0] done;
  int unsigned              errors[Checks];
  int unsigned              seed;
  int unsigned              total;

  nr_unit_clock #(
      .Bench  ("nr_tmr_tb"),
      .Timeout(2_000_000)
  ) u_clock (
      .clk(clk)
  );

  initial begin
    seed = nr_unit_pkg::plusarg_seed();
  end

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------

  nr_tmr_check #(
      .Cfg     (NR_CFG_DEFAULT),
      .Name    ("shipped"),
      .AckTick (64),
      .RnrTick (56),
      .MaxDur  (1000),
      .NumOps  (1500),
      .SlotSpan(2048)
  ) u_shipped (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  nr_tmr_check #(
      .Cfg     (NR_CFG_REDUCED),
      .Name    ("reduced"),
      .AckTick (40),
      .RnrTick (48),
      .MaxDur  (1500),
      .NumOps  (4000),
      .SlotSpan(64)
  ) u_reduced (
      .clk   (clk),
      .seed  (seed + 1),
      .done  (done[1]),
      .errors(errors[1])
  );

  nr_tmr_check #(
      .Cfg     (SmallWheel),
      .Name    ("small_wheel"),
      .AckTick (40),
      .RnrTick (32),
      .MaxDur  (1500),
      .NumOps  (3000),
      .SlotSpan(64)
  ) u_small (
      .clk   (clk),
      .seed  (seed + 2),
      .done  (done[2]),
      .errors(errors[2])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  initial begin
    wait (&done);
    total = 0;
    for (int unsigned check = 0; check < Checks; check++) total += errors[check];
    nr_unit_pkg::finish("nr_tmr_tb", total);
  end

endmodule
