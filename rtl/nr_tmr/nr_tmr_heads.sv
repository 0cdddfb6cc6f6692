// =============================================================================
// nr_tmr_heads.sv
// Timer wheel bucket heads
// =============================================================================

module nr_tmr_heads #(
    parameter int unsigned NumHeads = 512,
    parameter type         entry_t  = logic,
    parameter type         link_t   = logic
) (
    input logic clk,
    input logic rst_n,

    // One read per cycle, returned in the next cycle with the write of the
    // read cycle already applied
    input  logic                         read,
    input  logic  [$clog2(NumHeads)-1:0] read_head,
    output link_t                        read_link,

    // Commit stage: valid bit of the bucket it links into or unlinks from
    input  logic  [$clog2(NumHeads)-1:0] commit_head,
    output logic                         commit_valid,
    input  logic                         write,
    input  link_t                        write_link,

    // A bucket is emptied as it is detached for a walk
    input logic                        detach,
    input logic [$clog2(NumHeads)-1:0] detach_head
);

  localparam int unsigned EntryW = $bits(entry_t);

  logic   [NumHeads-1:0] valid_q;
  logic                  read_valid_q;
  logic                  forward_q;
  entry_t                forward_entry_q;
  entry_t                ram_entry;

  // ---------------------------------------------------------------------------
  // Head entries
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(NumHeads),
      .Width(EntryW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write && write_link.valid),
      .waddr(commit_head),
      .wdata(write_link.entry),
      .re   (read),
      .raddr(read_head),
      .rdata(ram_entry)
  );

  // A write in the read cycle is forwarded, because the RAM returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q    <= 1'b0;
      forward_q       <= 1'b0;
      forward_entry_q <= '0;
    end else if (read) begin
      read_valid_q    <= valid_q[read_head];
      forward_q       <= write && commit_head == read_head;
      forward_entry_q <= write_link.entry;
      if (write && commit_head == read_head) begin
        read_valid_q <= write_link.valid;
      end
    end
  end

  assign read_link.valid = read_valid_q;
  assign read_link.entry = forward_q ? forward_entry_q : ram_entry;

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------

  assign commit_valid = valid_q[commit_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      if (write) begin
        valid_q[commit_head] <= write_link.valid;
      end
      if (detach) begin
        valid_q[detach_head] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  detach_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      detach && write |-> commit_head != detach_head)
  else $error("nr_tmr_heads link into the bucket being detached");

  head_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read, write, detach}))
  else $error("nr_tmr_heads unknown control");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
