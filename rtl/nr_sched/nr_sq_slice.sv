// =============================================================================
// nr_sq_slice.sv
// Send queue slice RAM with write forwarding
// =============================================================================

module nr_sq_slice
  import nr_pkg::*;
#(
    parameter type         row_t    = logic,
    parameter int unsigned NumSlots = 2048
) (
    input logic clk,
    input logic rst_n,

    // First stage: read the slot of the event picked this cycle
    input logic     read_valid,
    input nr_slot_t read_slot,

    // Second stage: current row of the event's slot, and its write back
    input  nr_slot_t slot,
    output row_t     row,
    input  logic     write_valid,
    input  row_t     write_row
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  row_t     ram_row;
  logic     last_valid_q;
  nr_slot_t last_slot_q;
  row_t     last_row_q;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(row_t))
  ) u_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write_valid),
      .waddr(SlotIdxW'(slot)),
      .wdata(write_row),
      .re   (read_valid),
      .raddr(SlotIdxW'(read_slot)),
      .rdata(ram_row)
  );

  // The write of the previous cycle is not yet in the RAM's read data
  assign row = (last_valid_q && last_slot_q == slot) ? last_row_q : ram_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
    end else begin
      last_valid_q <= write_valid;
      last_slot_q  <= slot;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      last_row_q <= write_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  read_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> 32'(read_slot) < NumSlots)
  else $error("nr_sq_slice read slot outside the slice RAM");

  write_slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> 32'(slot) < NumSlots)
  else $error("nr_sq_slice write slot outside the slice RAM");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
