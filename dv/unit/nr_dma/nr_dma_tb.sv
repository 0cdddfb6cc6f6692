// =============================================================================
// nr_dma_tb.sv
// DMA read path testbench at two buffer sizes
// =============================================================================

module nr_dma_tb;
  import nr_pkg::*;

  localparam int unsigned Checks = 2;

  logic                     clk;
  logic        [Checks-1:0] done;
  int unsigned              errors[Checks];
  int unsigned              seed;
  int unsigned              total;

  nr_unit_clock #(
      .Bench  ("nr_dma_tb"),
      .Timeout(500_000)
  ) u_clock (
      .clk(clk)
  );

  initial begin
    seed = nr_unit_pkg::plusarg_seed();
  end

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------

  nr_dma_read_check #(
      .Cfg (NR_CFG_DEFAULT),
      .Name("shipped")
  ) u_shipped (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  nr_dma_read_check #(
      .Cfg       (NR_CFG_REDUCED),
      .Name      ("reduced"),
      .BurstReads(12)
  ) u_reduced (
      .clk   (clk),
      .seed  (seed + 1),
      .done  (done[1]),
      .errors(errors[1])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  initial begin
    wait (&done);
    total = 0;
    for (int unsigned check = 0; check < Checks; check++) total += errors[check];
    nr_unit_pkg::finish("nr_dma_tb", total);
  end

endmodule
