// =============================================================================
// nr_ctx_outq.sv
// Lookup output queue that exposes its slot pins
// =============================================================================

module nr_ctx_outq
  import nr_pkg::*;
#(
    parameter type         T     = logic,
    parameter int unsigned Depth = 2,
    parameter int unsigned Delay = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic                           push_valid,
    output logic                           push_space,
    output logic     [$clog2(Depth+1)-1:0] used,
    input  T                               push_data,
    input  nr_slot_t                       push_slot,
    input  logic                           push_pin,

    output logic pop_valid,
    input  logic pop_ready,
    output T     pop_data,

    output logic     [Depth+Delay-1:0] pin_valid,
    output nr_slot_t [Depth+Delay-1:0] pin_slot
);

  localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(Depth);

  T                            data_q          [Depth];
  nr_slot_t [       Depth-1:0] slot_q;
  logic     [       Depth-1:0] pin_q;
  logic     [       Depth-1:0] used_q;
  logic     [PointerWidth-1:0] write_pointer_q;
  logic     [PointerWidth-1:0] read_pointer_q;
  logic     [  CountWidth-1:0] count_q;
  nr_slot_t [       Delay-1:0] delay_slot_q;
  logic     [       Delay-1:0] delay_pin_q;
  logic                        push_fire;
  logic                        pop_fire;

  assign push_space = (count_q != Full);
  assign used       = count_q;
  assign push_fire  = push_valid && push_space;
  assign pop_fire   = pop_valid && pop_ready;
  assign pop_valid  = (count_q != '0);
  assign pop_data   = data_q[read_pointer_q];

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
      used_q          <= '0;
      pin_q           <= '0;
      slot_q          <= '0;
    end else begin
      if (push_fire) begin
        write_pointer_q         <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
        used_q[write_pointer_q] <= 1'b1;
        pin_q[write_pointer_q]  <= push_pin;
        slot_q[write_pointer_q] <= push_slot;
      end
      if (pop_fire) begin
        read_pointer_q         <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
        used_q[read_pointer_q] <= 1'b0;
      end
      if (push_fire && !pop_fire) begin
        count_q <= count_q + 1'b1;
      end else if (pop_fire && !push_fire) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_fire) begin
      data_q[write_pointer_q] <= push_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Pin delay after hand-over
  // ---------------------------------------------------------------------------

  // A popped slot stays pinned for Delay cycles, until the receiving unit's
  // own hold bit has been sampled by the lookup pipeline.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_slot_q <= '0;
      delay_pin_q  <= '0;
    end else begin
      delay_slot_q[0] <= slot_q[read_pointer_q];
      delay_pin_q[0]  <= pop_fire && pin_q[read_pointer_q];
      for (int stage = 1; stage < Delay; stage++) begin
        delay_slot_q[stage] <= delay_slot_q[stage-1];
        delay_pin_q[stage]  <= delay_pin_q[stage-1];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      pin_valid[entry] = used_q[entry] && pin_q[entry];
      pin_slot[entry]  = slot_q[entry];
    end
    for (int stage = 0; stage < Delay; stage++) begin
      pin_valid[Depth+stage] = delay_pin_q[stage];
      pin_slot[Depth+stage]  = delay_slot_q[stage];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("nr_ctx_outq output changed under stall");

  count_matches_used :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) == 32'($countones(used_q)))
  else $error("nr_ctx_outq count disagrees with used entries");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_space)
  else $error("nr_ctx_outq push while full");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
