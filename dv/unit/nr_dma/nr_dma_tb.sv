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

  initial begin
    clk = 1'b0;
    forever #5ns clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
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
      .Cfg (NR_CFG_REDUCED),
      .Name("reduced")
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
    if (total == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL %0d errors", total);
      $fatal(1, "nr_dma_tb failed");
    end
  end

  initial begin
    #5ms;
    $display("RESULT: FAIL time-out");
    $fatal(1, "nr_dma_tb timed out");
  end

endmodule
