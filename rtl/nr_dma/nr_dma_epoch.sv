// =============================================================================
// nr_dma_epoch.sv
// Translated bytes and host accesses per epoch
// =============================================================================

module nr_dma_epoch
  import nr_pkg::*;
#(
    parameter int unsigned Streams    = 6,
    parameter int unsigned Clients    = NUM_XLAT,
    parameter int unsigned CountWidth = 10,
    parameter int unsigned HoldWidth  = 24
) (
    input logic clk,
    input logic rst_n,

    input logic epoch,

    // Bytes answered to each client under the current epoch
    input logic [Clients-1:0][PLEN_W-1:0] answer_len,

    // Bytes each client took into a host access or released, per epoch
    input logic [Clients-1:0][1:0][HoldWidth-1:0] used_len,

    // Host accesses taken and finished, in order within each stream
    input logic [Streams-1:0] start,
    input logic [Streams-1:0] start_epoch,
    input logic [Streams-1:0] finish,

    output logic [1:0] busy
);

  // ---------------------------------------------------------------------------
  // Translated bytes not yet in a host access
  // ---------------------------------------------------------------------------

  // Both counts only grow and wrap together, so a value is held while they
  // differ. Answers count at once, because the command samples busy in the
  // cycle after its flip. Used bytes count one cycle late, which only holds
  // the value longer.
  logic [Clients-1:0][1:0][HoldWidth-1:0] given_q;
  logic [Clients-1:0][1:0][HoldWidth-1:0] used_q;
  logic [Clients-1:0][1:0][HoldWidth-1:0] used_len_q;
  logic [          1:0]                   held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      given_q    <= '0;
      used_q     <= '0;
      used_len_q <= '0;
    end else begin
      used_len_q <= used_len;
      for (int unsigned client = 0; client < Clients; client++) begin
        given_q[client][epoch] <= given_q[client][epoch] + HoldWidth'(answer_len[client]);
        for (int unsigned value = 0; value < 2; value++) begin
          used_q[client][value] <= used_q[client][value] + used_len_q[client][value];
        end
      end
    end
  end

  always_comb begin
    held = '0;
    for (int unsigned client = 0; client < Clients; client++) begin
      for (int unsigned value = 0; value < 2; value++) begin
        held[value] = held[value] || (given_q[client][value] != used_q[client][value]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host accesses in flight
  // ---------------------------------------------------------------------------

  // A stream starts its accesses in the order of its answers, so it holds at
  // most one run of the previous epoch ahead of the current one. A finish
  // therefore belongs to the previous epoch while that count is not zero.
  logic [Streams-1:0][1:0][CountWidth-1:0] count_q;
  logic [Streams-1:0][1:0]                 nonzero;
  logic [          1:0]                    active;

  always_comb begin
    active = '0;
    for (int unsigned stream = 0; stream < Streams; stream++) begin
      for (int unsigned value = 0; value < 2; value++) begin
        nonzero[stream][value] = (count_q[stream][value] != '0);
      end
      active = active | nonzero[stream];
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
        count_q[stream][epoch] <= count_q[stream][epoch] +
            CountWidth'(start[stream] && start_epoch[stream] == epoch) - CountWidth'(current_done);
        count_q[stream][!epoch] <= count_q[stream][!epoch] +
            CountWidth'(start[stream] && start_epoch[stream] != epoch) - CountWidth'(previous_done);
      end
    end
  end

  assign busy = held | active;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  // The new value must have no bytes or accesses left from its last use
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
        start[stream] |-> count_q[stream][start_epoch[stream]] != '1)
    else $error("nr_dma_epoch stream %0d count overflow", stream);

    // An access of the previous epoch after one of the current epoch would
    // break the finish rule above
    previous_before_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        start[stream] && start_epoch[stream] != epoch |-> !nonzero[stream][epoch])
    else $error("nr_dma_epoch stream %0d started an old access after a new one", stream);
  end

  for (genvar client = 0; client < Clients; client++) begin : g_held
    // A client never uses more bytes of an epoch than it was given
    for (genvar value = 0; value < 2; value++) begin : g_value
      used_within_given :
      assert property (@(posedge clk) disable iff (!rst_n)
          (given_q[client][value] - used_q[client][value]) < (HoldWidth'(1) << (HoldWidth - 1)))
      else $error("nr_dma_epoch client %0d used more bytes of epoch %0d than translated", client,
                  value);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
