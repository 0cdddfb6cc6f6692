// =============================================================================
// nr_unit_clock.sv
// Unit testbench clock and cycle watchdog
// =============================================================================

module nr_unit_clock #(
    parameter string           Bench   = "unit testbench",
    parameter longint unsigned Timeout = 1_000_000
) (
    output logic clk
);

  longint unsigned cycle;
  longint unsigned limit;

  initial begin
    clk = 1'b0;
    forever #5ns clk = !clk;
  end

  // Cycle watchdog, replaced by +watchdog=N and off at 0
  initial begin
    cycle = 0;
    if (!$value$plusargs("watchdog=%d", limit)) limit = Timeout;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (limit != 0 && cycle >= limit) begin
      $display("ERROR at cycle %0d: run still going after %0d cycles", cycle, limit);
      $display("RESULT: FAIL time-out");
      $fatal(1, "%s timed out", Bench);
    end
  end

endmodule
