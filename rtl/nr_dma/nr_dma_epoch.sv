// =============================================================================
// nr_dma_epoch.sv
// Host accesses outstanding per translation epoch
// =============================================================================

module nr_dma_epoch #(
    parameter int unsigned Streams    = 6,
    parameter int unsigned CountWidth = 10
) (
    input logic clk,
    input logic rst_n,

    input logic epoch,

    // Accesses taken and finished, in order within each stream
    input logic [Streams-1:0] start,
    input logic [Streams-1:0] finish,

    output logic [1:0] busy
);

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------

  // The epoch flips only once the other epoch has drained, so a stream holds
  // at most one run of the previous epoch ahead of the current one. A finish
  // therefore belongs to the previous epoch while that count is not zero.
  logic [Streams-1:0][1:0][CountWidth-1:0] count_q;
  logic [Streams-1:0][1:0]                 nonzero;

  always_comb begin
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned value = 0; value < 2; value++) begin
        nonzero[stream][value] = (count_q[stream][value] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned stream = 0; stream < Streams; stream++) begin
        logic previous_done;
        logic current_done;
        previous_done = finish[stream] && nonzero[stream][!epoch];
        current_done  = finish[stream] && !nonzero[stream][!epoch];
        count_q[stream][epoch] <= count_q[stream][epoch] + CountWidth'(start[stream]) -
            CountWidth'(current_done);
        count_q[stream][!epoch] <= count_q[stream][!epoch] - CountWidth'(previous_done);
      end
    end
  end

  always_comb begin
    busy = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      busy = busy | nonzero[stream];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  // The new value must have no accesses left from its last use
  flip_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) epoch != $past(
      epoch
  ) |-> ($past(
      busy
  ) & {epoch, !epoch}) == 2'b00)
  else $error("nr_dma_epoch epoch reused before its accesses finished");

  for (genvar stream = 0; stream < Streams; stream++) begin : g_check
    finish_owed :
    assert property (@(posedge clk) disable iff (!rst_n) finish[stream] |-> nonzero[stream] != '0)
    else $error("nr_dma_epoch stream %0d finished an access it never started", stream);

    no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[stream] |-> count_q[stream][epoch] != '1)
    else $error("nr_dma_epoch stream %0d count overflow", stream);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
