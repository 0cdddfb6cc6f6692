// =============================================================================
// nr_ctx_tb.sv
// Context cache testbench at the reduced and shipped sizes
// =============================================================================

module nr_ctx_tb;
  import nr_pkg::*;

  localparam int unsigned Checks = 2;

  logic                     clk;
  logic        [Checks-1:0] done;
  int unsigned              errors[Checks];
  int unsigned              seed;
  int unsigned              total;

  nr_unit_clock #(
      .Bench  ("nr_ctx_tb"),
      .Timeout(400_000)
  ) u_clock (
      .clk(clk)
  );

  initial begin
    seed = nr_unit_pkg::plusarg_seed();
  end

  // ---------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------

  nr_ctx_check #(
      .Cfg   (NR_CFG_REDUCED),
      .Cycles(30000),
      .Name  ("reduced")
  ) u_reduced (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  nr_ctx_check #(
      .Cfg   (NR_CFG_DEFAULT),
      .Cycles(30000),
      .Name  ("shipped")
  ) u_shipped (
      .clk   (clk),
      .seed  (seed ^ 32'h5a5a_0001),
      .done  (done[1]),
      .errors(errors[1])
  );

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  initial begin
    wait (done == '1);
    total = 0;
    for (int check = 0; check < Checks; check++) begin
      total += errors[check];
    end
    nr_unit_pkg::finish("nr_ctx_tb", total);
  end

endmodule
