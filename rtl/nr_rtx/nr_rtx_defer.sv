// =============================================================================
// nr_rtx_defer.sv
// Record release held back behind retransmission reads
// =============================================================================

module nr_rtx_defer
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg       = NR_CFG_DEFAULT,
    parameter int unsigned WalkDepth = 16
) (
    input logic clk,
    input logic rst_n,

    // Restarts sent to nr_req, and record walks it has finished
    input  logic                               walk_start,
    input  nr_slot_t                           walk_slot,
    input  logic                               walk_end,
    output logic     [$clog2(WalkDepth+1)-1:0] walk_count,

    // Whether a slot may still be read by a walk
    input  nr_slot_t query_slot,
    output logic     query_walking,

    // Retired records whose release waits
    input logic                               defer_valid,
    input logic [$clog2(Cfg.num_records)-1:0] defer_rec,
    input logic [                        4:0] defer_sges,

    // Releases, taken in cycles the caller leaves free
    output logic                               release_valid,
    input  logic                               release_ready,
    output logic [$clog2(Cfg.num_records)-1:0] release_rec,
    output logic [                        4:0] release_sges
);

  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned RecW = $clog2(NumRecords);
  localparam int unsigned WalkCountW = $clog2(WalkDepth + 1);
  localparam int unsigned WalkPointerW = $clog2(WalkDepth);
  localparam int unsigned StoredW = $clog2(NumRecords + 1);

  // A tag counts walks modulo twice the table depth, so the difference of two
  // tags in flight is exact as a signed number.
  localparam int unsigned TagW = WalkPointerW + 2;

  typedef logic [TagW-1:0] tag_t;

  typedef struct packed {
    logic [RecW-1:0] rec;
    logic [4:0]      sges;
    tag_t            tag;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Walk table
  // ---------------------------------------------------------------------------

  // nr_req runs one walk at a time in the order of its restarts, so walks end
  // in the order they were started.
  nr_slot_t [   WalkDepth-1:0] walk_slot_q;
  logic     [   WalkDepth-1:0] walk_live_q;
  logic     [WalkPointerW-1:0] walk_head_q;
  logic     [WalkPointerW-1:0] walk_tail_q;
  logic     [  WalkCountW-1:0] walk_count_q;
  tag_t                        started_q;
  tag_t                        ended_q;
  logic     [   WalkDepth-1:0] slot_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_slot_q  <= '0;
      walk_live_q  <= '0;
      walk_head_q  <= '0;
      walk_tail_q  <= '0;
      walk_count_q <= '0;
      started_q    <= '0;
      ended_q      <= '0;
    end else begin
      if (walk_start) begin
        walk_slot_q[walk_tail_q] <= walk_slot;
        walk_live_q[walk_tail_q] <= 1'b1;
        walk_tail_q              <= walk_tail_q + 1'b1;
        started_q                <= started_q + 1'b1;
      end
      if (walk_end) begin
        walk_live_q[walk_head_q] <= 1'b0;
        walk_head_q              <= walk_head_q + 1'b1;
        ended_q                  <= ended_q + 1'b1;
      end
      walk_count_q <= walk_count_q + WalkCountW'(walk_start) - WalkCountW'(walk_end);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < WalkDepth; index++) begin
      slot_match[index] = walk_live_q[index] && walk_slot_q[index] == query_slot;
    end
  end

  assign query_walking = |slot_match;
  assign walk_count    = walk_count_q;

  // ---------------------------------------------------------------------------
  // Deferred queue
  // ---------------------------------------------------------------------------

  logic   [   RecW-1:0] write_pointer_q;
  logic   [   RecW-1:0] read_pointer_q;
  logic   [StoredW-1:0] stored_q;
  logic                 read_go;
  logic                 read_pending_q;
  logic                 out_valid_q;
  entry_t               out_q;
  entry_t               ram_wdata;
  entry_t               ram_rdata;
  tag_t                 wait_left;

  // The entry made now waits for every walk started so far, including one
  // started in this cycle.
  always_comb begin
    ram_wdata      = '0;
    ram_wdata.rec  = defer_rec;
    ram_wdata.sges = defer_sges;
    ram_wdata.tag  = started_q + tag_t'(walk_start);
  end

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width($bits(entry_t))
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (defer_valid),
      .waddr(write_pointer_q),
      .wdata(ram_wdata),
      .re   (read_go),
      .raddr(read_pointer_q),
      .rdata(ram_rdata)
  );

  assign read_go = (stored_q != '0) && !out_valid_q && !read_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      read_pending_q  <= 1'b0;
      out_valid_q     <= 1'b0;
      out_q           <= '0;
    end else begin
      if (defer_valid) begin
        write_pointer_q <= (32'(write_pointer_q) == NumRecords - 1) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_go) begin
        read_pointer_q <= (32'(read_pointer_q) == NumRecords - 1) ? '0 : read_pointer_q + 1'b1;
      end
      stored_q       <= stored_q + StoredW'(defer_valid) - StoredW'(read_go);
      read_pending_q <= read_go;
      if (read_pending_q) begin
        out_valid_q <= 1'b1;
        out_q       <= ram_rdata;
      end else if (release_valid && release_ready) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // Released once every walk it waited for has ended
  assign wait_left     = out_q.tag - ended_q;
  assign release_valid = out_valid_q && (wait_left[TagW-1] || wait_left == '0);
  assign release_rec   = out_q.rec;
  assign release_sges  = out_q.sges;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  walk_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_start |-> 32'(walk_count_q) < WalkDepth || walk_end)
  else $error("nr_rtx_defer walk table overflow");

  walk_end_known :
  assert property (@(posedge clk) disable iff (!rst_n) walk_end |-> walk_count_q != '0)
  else $error("nr_rtx_defer walk ended that was never started");

  deferred_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) defer_valid |-> 32'(stored_q) < NumRecords)
  else $error("nr_rtx_defer more deferred records than the pool holds");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
