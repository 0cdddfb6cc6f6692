// =============================================================================
// nr_tmr_hold.sv
// Timer slot holds
// =============================================================================

module nr_tmr_hold #(
    parameter int unsigned NumSlots = 2048,
    parameter type         entry_t  = logic
) (
    input logic clk,
    input logic rst_n,

    // Accepted request: an arm sets the entry's hold and a cancel clears it
    input logic   request,
    input logic   request_cancel,
    input entry_t request_entry,

    // Expiry of an entry that no later request has replaced
    input logic   fire,
    input entry_t fire_entry,

    output logic [NumSlots-1:0] hold
);

  localparam int unsigned NumEntries = 2 * NumSlots;

  logic [NumEntries-1:0] held_q;

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------

  // A request is later than any expiry committing in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (fire) begin
        held_q[fire_entry] <= 1'b0;
      end
      if (request) begin
        held_q[request_entry] <= !request_cancel;
      end
    end
  end

  assign hold = held_q[NumSlots-1:0] | held_q[NumEntries-1:NumSlots];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  fire_held :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> held_q[fire_entry])
  else $error("nr_tmr_hold expiry of an entry that holds no slot");

  fire_not_replaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && request |-> fire_entry != request_entry)
  else $error("nr_tmr_hold expiry of an entry replaced in the same cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
