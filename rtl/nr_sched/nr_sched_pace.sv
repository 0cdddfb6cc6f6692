// =============================================================================
// nr_sched_pace.sv
// Pacing calendar of linked buckets
// =============================================================================

module nr_sched_pace
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots   = 2048,
    parameter int unsigned NumBuckets = 64
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] pace_tick,

    // Insert a slot this many buckets after the next one due
    input logic                              insert_valid,
    input nr_slot_t                          insert_slot,
    input logic     [$clog2(NumBuckets)-1:0] insert_offset,

    // Slots whose bucket came due
    output logic     due_valid,
    input  logic     due_ready,
    output nr_slot_t due_slot
);

  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  nr_slot_t [NumBuckets-1:0] head_q;
  nr_slot_t [NumBuckets-1:0] tail_q;
  logic     [NumBuckets-1:0] used_q;
  logic     [   BucketW-1:0] current_q;
  logic     [          31:0] tick_count_q;
  logic     [           7:0] ticks_owed_q;
  logic                      tick;
  logic                      walking_q;
  logic                      walk_from_ram_q;
  nr_slot_t                  walk_slot_q;
  nr_slot_t                  walk_tail_q;
  nr_slot_t                  walk_slot;
  logic     [  SlotIdxW-1:0] link_rdata;
  logic     [   BucketW-1:0] target;
  logic                      start_walk;
  logic                      emit;
  logic                      link_we;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------

  assign tick = tick_count_q + 1'b1 >= pace_tick;

  // Ticks that pass during a walk are owed and served in order afterwards,
  // so a slow walk stretches the calendar instead of skipping buckets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
      ticks_owed_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
      if (tick && !start_walk && ticks_owed_q != '1) begin
        ticks_owed_q <= ticks_owed_q + 1'b1;
      end else if (!tick && start_walk) begin
        ticks_owed_q <= ticks_owed_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buckets
  // ---------------------------------------------------------------------------

  assign target     = current_q + insert_offset;
  assign start_walk = !walking_q && (tick || ticks_owed_q != '0);
  assign link_we    = insert_valid && used_q[target] && !(start_walk && target == current_q);

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(SlotIdxW)
  ) u_links (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (link_we),
      .waddr(SlotIdxW'(tail_q[target])),
      .wdata(SlotIdxW'(insert_slot)),
      .re   (emit && walk_slot != walk_tail_q),
      .raddr(SlotIdxW'(walk_slot)),
      .rdata(link_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      tail_q    <= '0;
      used_q    <= '0;
      current_q <= '0;
    end else begin
      if (start_walk) begin
        used_q[current_q] <= 1'b0;
        current_q         <= current_q + 1'b1;
      end
      if (insert_valid) begin
        if (!used_q[target] || (start_walk && target == current_q)) begin
          head_q[target] <= insert_slot;
          used_q[target] <= 1'b1;
        end
        tail_q[target] <= insert_slot;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  assign walk_slot = walk_from_ram_q ? nr_slot_t'(link_rdata) : walk_slot_q;
  assign due_valid = walking_q;
  assign due_slot  = walk_slot;
  assign emit      = walking_q && due_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q       <= 1'b0;
      walk_from_ram_q <= 1'b0;
      walk_slot_q     <= '0;
      walk_tail_q     <= '0;
    end else begin
      walk_from_ram_q <= 1'b0;
      if (start_walk) begin
        walking_q   <= used_q[current_q];
        walk_slot_q <= head_q[current_q];
        walk_tail_q <= tail_q[current_q];
      end else if (emit) begin
        walking_q       <= walk_slot != walk_tail_q;
        walk_from_ram_q <= walk_slot != walk_tail_q;
      end else begin
        walk_slot_q <= walk_slot;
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
  due_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_valid && !due_ready |=> due_valid && $stable(
      due_slot
  ))
  else $error("nr_sched_pace due slot changed under stall");

  insert_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) insert_valid |-> insert_offset != '0)
  else $error("nr_sched_pace insert into the bucket coming due");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
