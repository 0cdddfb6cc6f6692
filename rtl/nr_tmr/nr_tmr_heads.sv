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

    // One read per cycle of both lane heads of a bucket, returned in the next
    // cycle with the write of the read cycle already applied
    input  logic                         read,
    input  logic  [$clog2(NumHeads)-1:0] read_head,
    output link_t [                 1:0] read_link,

    // Commit stage: valid bits of the bucket it links into or unlinks from,
    // and the lane that an insert should take
    input  logic   [$clog2(NumHeads)-1:0] commit_head,
    output logic   [                 1:0] commit_valid,
    output logic                          commit_lane,
    input  logic                          write,
    input  logic                          write_lane,
    input  link_t                         write_link,
    input  entry_t                        write_other,
    input  logic                          insert,

    // A bucket is emptied as it is detached for a walk
    input logic                        detach,
    input logic [$clog2(NumHeads)-1:0] detach_head
);

  localparam int unsigned EntryW = $bits(entry_t);

  typedef logic [1:0][EntryW-1:0] word_t;

  logic  [NumHeads-1:0][1:0] valid_q;
  logic  [NumHeads-1:0]      turn_q;
  logic  [         1:0]      read_valid_q;
  logic                      forward_q;
  word_t                     forward_word_q;
  word_t                     ram_word;
  word_t                     write_word;
  logic  [         1:0]      write_valid;

  // ---------------------------------------------------------------------------
  // Head entries
  // ---------------------------------------------------------------------------

  // The lane not written keeps the entry read for this commit
  always_comb begin
    write_word              = '0;
    write_word[write_lane]  = write_link.entry;
    write_word[!write_lane] = write_other;
    write_valid             = valid_q[commit_head];
    write_valid[write_lane] = write_link.valid;
  end

  nr_ram_1r1w #(
      .Depth(NumHeads),
      .Width(2 * EntryW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (write),
      .waddr(commit_head),
      .wdata(write_word),
      .re   (read),
      .raddr(read_head),
      .rdata(ram_word)
  );

  // A write in the read cycle is forwarded, because the RAM returns the old word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q   <= '0;
      forward_q      <= 1'b0;
      forward_word_q <= '0;
    end else if (read) begin
      read_valid_q   <= valid_q[read_head];
      forward_q      <= write && commit_head == read_head;
      forward_word_q <= write_word;
      if (write && commit_head == read_head) begin
        read_valid_q <= write_valid;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign read_link[lane].valid = read_valid_q[lane];
    assign read_link[lane].entry = forward_q ? forward_word_q[lane] : ram_word[lane];
  end

  // ---------------------------------------------------------------------------
  // Valid bits and lane turns
  // ---------------------------------------------------------------------------

  // An insert takes an empty lane, or else the lanes in turn, so the two
  // lists of a bucket stay within one entry of each other until an unlink
  assign commit_valid = valid_q[commit_head];
  assign commit_lane  = !commit_valid[0] ? 1'b0 : !commit_valid[1] ? 1'b1 : turn_q[commit_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      turn_q  <= '0;
    end else begin
      if (write) begin
        valid_q[commit_head] <= write_valid;
      end
      if (insert) begin
        turn_q[commit_head] <= !write_lane;
      end
      if (detach) begin
        valid_q[detach_head] <= 2'b00;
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

  insert_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> write && write_link.valid)
  else $error("nr_tmr_heads insert without a head write");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
