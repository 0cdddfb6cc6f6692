// =============================================================================
// nr_dma_align.sv
// Two-stage byte funnel shifter for DMA beats
// =============================================================================

module nr_dma_align
  import nr_pkg::*;
#(
    parameter type side_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input logic  [ DATA_W-1:0] in_high,
    input logic  [ DATA_W-1:0] in_low,
    input logic  [BYTES_W-1:0] in_high_keep,
    input logic  [BYTES_W-1:0] in_low_keep,
    input logic  [        5:0] in_shift,
    input side_t               in_side,

    output logic                out_valid,
    output logic  [ DATA_W-1:0] out_data,
    output logic  [BYTES_W-1:0] out_keep,
    output side_t               out_side
);

  // Output byte i is byte (i + in_shift) of {in_high, in_low}. The first
  // stage moves whole 8-byte words, the second the remaining bytes.
  localparam int unsigned WordBytes = 8;
  localparam int unsigned MidBytes = BYTES_W + WordBytes - 1;

  logic  [8*MidBytes-1:0] word_shifted;
  logic  [  MidBytes-1:0] word_keep;
  logic  [8*MidBytes-1:0] mid_data_q;
  logic  [  MidBytes-1:0] mid_keep_q;
  logic  [           2:0] mid_shift_q;
  side_t                  mid_side_q;
  logic                   mid_valid_q;
  logic                   out_valid_q;
  logic  [    DATA_W-1:0] out_data_q;
  logic  [   BYTES_W-1:0] out_keep_q;
  side_t                  out_side_q;

  // ---------------------------------------------------------------------------
  // Word stage
  // ---------------------------------------------------------------------------

  always_comb begin
    // The top of the joined pair is never selected
    // verilator lint_off UNUSEDSIGNAL
    logic [ 2*DATA_W-1:0] joined;
    logic [2*BYTES_W-1:0] joined_keep;
    // verilator lint_on UNUSEDSIGNAL
    joined       = {in_high, in_low} >> (64 * in_shift[5:3]);
    joined_keep  = {in_high_keep, in_low_keep} >> (8 * in_shift[5:3]);
    word_shifted = joined[8*MidBytes-1:0];
    word_keep    = joined_keep[MidBytes-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid_q <= 1'b0;
    end else begin
      mid_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mid_data_q  <= word_shifted;
      mid_keep_q  <= word_keep;
      mid_shift_q <= in_shift[2:0];
      mid_side_q  <= in_side;
    end
  end

  // ---------------------------------------------------------------------------
  // Byte stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mid_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid_q) begin
      out_data_q <= DATA_W'(mid_data_q >> (8 * mid_shift_q));
      out_keep_q <= BYTES_W'(mid_keep_q >> mid_shift_q);
      out_side_q <= mid_side_q;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_keep  = out_keep_q;
  assign out_side  = out_side_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  shift_known :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_shift))
  else $error("nr_dma_align unknown shift");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
