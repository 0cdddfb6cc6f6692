// =============================================================================
// nr_tmr_flags.sv
// Timer armed and linked bits, slot holds
// =============================================================================

module nr_tmr_flags #(
    parameter int unsigned NumSlots = 2048,
    parameter type         entry_t  = logic
) (
    input logic clk,
    input logic rst_n,

    // Commit stage of the timer pipeline
    input  logic   commit_valid,
    input  entry_t commit_entry,
    input  logic   commit_arm,
    input  logic   commit_cancel,
    input  logic   commit_fire,
    input  logic   commit_insert,
    input  logic   commit_remove,
    output logic   armed,
    output logic   linked,

    // Arms accepted but not yet committed
    input logic   [4:0] pending,
    input entry_t [4:0] pending_entry,

    output logic [2*NumSlots-1:0] armed_bits,
    output logic [2*NumSlots-1:0] linked_bits,
    output logic [  NumSlots-1:0] hold
);

  localparam int unsigned NumEntries = 2 * NumSlots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  logic [NumEntries-1:0] armed_q;
  logic [NumEntries-1:0] linked_q;
  logic [NumEntries-1:0] select;
  logic [  NumSlots-1:0] pending_hold;

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------

  // One decoder of the committing entry serves the reads, an AND-OR tree
  // each, and the write enables
  always_comb begin
    select = '0;
    select[commit_entry] = 1'b1;
  end

  assign armed  = |(armed_q & select);
  assign linked = |(linked_q & select);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q  <= '0;
      linked_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NumEntries; index++) begin
        if (commit_valid && select[index]) begin
          if (commit_arm) begin
            armed_q[index] <= 1'b1;
          end
          if (commit_cancel || commit_fire) begin
            armed_q[index] <= 1'b0;
          end
          if (commit_remove) begin
            linked_q[index] <= 1'b0;
          end
          if (commit_insert) begin
            linked_q[index] <= 1'b1;
          end
        end
      end
    end
  end

  assign armed_bits  = armed_q;
  assign linked_bits = linked_q;

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------

  always_comb begin
    pending_hold = '0;
    for (int unsigned index = 0; index < 5; index++) begin
      if (pending[index]) begin
        pending_hold[pending_entry[index][SlotIdxW-1:0]] = 1'b1;
      end
    end
  end

  assign hold = armed_q[NumSlots-1:0] | armed_q[NumEntries-1:NumSlots] | pending_hold;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_flag_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> !(commit_insert && commit_remove) && !(commit_arm && commit_cancel))
  else $error("nr_tmr_flags set and clear of one flag in one commit");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
