// =============================================================================
// nr_tb_top.sv
// Two engines back to back through the link model
// =============================================================================

module nr_tb_top;

  import nr_tb_pkg::*;

  logic            clk;
  longint unsigned watchdog;

  // ---------------------------------------------------------------------------
  // Clock, watchdog and simulator errors
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriodPs / 2) clk = ~clk;
  end

  // Simulator errors (a failed assertion in the design, for example) do not
  // stop the run. They are counted and turned into the result line below.
  initial begin
    nr_tb_error_limit(1000);
    watchdog = plusarg_int("watchdog", 1_000_000);
  end

  // Checked at the falling edge, after the rising edge's assertions
  always @(negedge clk) begin
    if (now_cycle() >= watchdog) fail($sformatf("watchdog expired after %0d cycles", watchdog));
    if (nr_tb_error_count() != 0) begin
      fail($sformatf(
           "%0d assertion or $error report(s), see the first %%Error above", nr_tb_error_count()));
    end
  end

  final begin
    if (!result_given) $display("RESULT: FAIL simulation ended without a result");
  end

  // ---------------------------------------------------------------------------
  // Engines and link
  // ---------------------------------------------------------------------------

  nr_tb_node #(
      .Index(0),
      .Name ("a")
  ) u_node_a (
      .clk(clk)
  );

  nr_tb_node #(
      .Index(1),
      .Name ("b")
  ) u_node_b (
      .clk(clk)
  );

  initial link = new;

  always @(posedge clk) begin
    nr_tb_frame frame;

    while (u_node_a.u_mac.tx_pop(frame)) link.send(A_TO_B, frame);
    while (u_node_b.u_mac.tx_pop(frame)) link.send(B_TO_A, frame);
    while (link.receive(A_TO_B, now_cycle(), frame)) u_node_b.u_mac.rx_push(frame);
    while (link.receive(B_TO_A, now_cycle(), frame)) u_node_a.u_mac.rx_push(frame);
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  nr_tb_test u_test ();

endmodule
