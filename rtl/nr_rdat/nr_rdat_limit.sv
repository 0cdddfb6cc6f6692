// =============================================================================
// nr_rdat_limit.sv
// Per-slot tail of the Read/Atomic limit
// =============================================================================

module nr_rdat_limit
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Tail loaded by FILL and Reset, and advanced by each retire
    input logic           load_valid,
    input nr_slot_t       load_slot,
    input logic     [4:0] load_value,
    input logic           retire_valid,
    input nr_slot_t       retire_slot,
    input logic     [4:0] retire_ring_index,

    // Read for the obligation taken from the queue, compared a cycle later
    input  logic           read_valid,
    input  nr_slot_t       read_slot,
    input  nr_slot_t       compare_slot,
    input  logic     [4:0] compare_ring_index,
    output logic     [4:0] outstanding
);

  localparam int unsigned SlotIndexW = $clog2(Cfg.num_slots);

  logic           tail_we;
  nr_slot_t       tail_waddr;
  logic     [4:0] tail_wdata;
  logic     [4:0] tail_rdata;
  logic           fwd_valid_q;
  logic     [4:0] fwd_q;
  logic     [4:0] tail;

  assign tail_we    = load_valid || retire_valid;
  assign tail_waddr = load_valid ? load_slot : retire_slot;
  assign tail_wdata = load_valid ? load_value : retire_ring_index + 1'b1;

  nr_ram_1r1w #(
      .Depth(Cfg.num_slots),
      .Width(5)
  ) u_tail (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (tail_we),
      .waddr(tail_waddr[SlotIndexW-1:0]),
      .wdata(tail_wdata),
      .re   (read_valid),
      .raddr(read_slot[SlotIndexW-1:0]),
      .rdata(tail_rdata)
  );

  // The RAM returns the old word on a write in the read cycle, and a write in
  // the compare cycle is newer still, so both are forwarded.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_valid_q <= 1'b0;
      fwd_q       <= '0;
    end else if (read_valid) begin
      fwd_valid_q <= tail_we && tail_waddr == read_slot;
      fwd_q       <= tail_wdata;
    end
  end

  always_comb begin
    tail = fwd_valid_q ? fwd_q : tail_rdata;
    if (tail_we && tail_waddr == compare_slot) begin
      tail = tail_wdata;
    end
  end

  assign outstanding = compare_ring_index - tail;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && retire_valid))
  else $error("nr_rdat_limit tail load and retire in one cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
