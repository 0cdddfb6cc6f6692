// =============================================================================
// nr_rdat_respq.sv
// Response queue of obligations awaiting execution
// =============================================================================

module nr_rdat_respq
  import nr_pkg::*;
#(
    parameter int unsigned Depth = 8,
    parameter type rsp_op_t = nr_rsp_op_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    push_valid,
    output logic    push_ready,
    input  rsp_op_t push_op,

    output logic    head_valid,
    input  logic    pop,
    output rsp_op_t head,
    output logic    head_cancelled,

    // Obligations of a QP whose work is cancelled are marked to be dropped
    input logic     cancel_valid,
    input nr_slot_t cancel_slot,

    // Every queued obligation, oldest first
    output logic     [Depth-1:0] live_valid,
    output nr_slot_t [Depth-1:0] live_slot
);

  localparam int unsigned PtrW = $clog2(Depth);

  rsp_op_t             queue_q    [Depth];
  logic    [Depth-1:0] cancelled_q;
  logic    [ PtrW-1:0] write_q;
  logic    [ PtrW-1:0] read_q;
  logic    [   PtrW:0] count_q;
  logic                push;

  assign push           = push_valid && push_ready;
  assign push_ready     = (count_q != (PtrW + 1)'(Depth));
  assign head_valid     = (count_q != '0);
  assign head           = queue_q[read_q];
  assign head_cancelled = cancelled_q[read_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q     <= '0;
      read_q      <= '0;
      count_q     <= '0;
      cancelled_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (cancel_valid && queue_q[i].slot == cancel_slot) begin
          cancelled_q[i] <= 1'b1;
        end
      end
      if (push) begin
        cancelled_q[write_q] <= cancel_valid && push_op.slot == cancel_slot;
      end
      if (push) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[write_q] <= push_op;
    end
  end

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      logic [PtrW-1:0] position;
      position      = read_q + PtrW'(i);
      live_valid[i] = (PtrW + 1)'(i) < count_q;
      live_slot[i]  = queue_q[position].slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  pop_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("nr_rdat_respq pop of an empty queue");

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth)
  else $error("nr_rdat_respq count past its depth");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
