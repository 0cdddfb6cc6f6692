// =============================================================================
// nr_sched_grant.sv
// Ready lists, SL deficit round robin and grant issue
// =============================================================================

module nr_sched_grant
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots   = 2048,
    parameter int unsigned NumBuckets = 64,
    parameter type         grant_t    = nr_grant_t
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] pace_tick,

    input logic [15:0][31:0] quantum,

    // Appends: lists 0 to 15 are the SLs, list 16 holds QPs waiting for
    // tracker records
    input logic           append_valid,
    input logic     [4:0] append_list,
    input nr_slot_t       append_slot,

    // Copy of the producer index and grant mode for the grant read
    input logic           row_wr_valid,
    input nr_slot_t       row_wr_slot,
    input nr_idx_t        row_wr_pi,
    input nr_sched_mode_e row_wr_mode,
    input logic           mode_wr_valid,
    input nr_sched_mode_e mode_wr,

    // Pacing charge of the last grant, and SL overruns
    input logic            charge_we,
    input nr_slot_t        charge_slot,
    input logic     [31:0] charge_cycles,
    input logic            debt_valid,
    input logic     [ 3:0] debt_sl,
    input logic     [31:0] debt_bytes,

    // Record wake: drain the QPs waiting at that moment
    input  logic     record_wake,
    output logic     recwake_valid,
    input  logic     recwake_ready,
    output nr_slot_t recwake_slot,

    // Paced QPs coming due
    output logic     due_valid,
    input  logic     due_ready,
    output nr_slot_t due_slot,

    output logic   grant_valid,
    input  logic   grant_ready,
    output grant_t grant,

    // Phase changes made here: popped (now granted), or put back
    output logic     popped_valid,
    output nr_slot_t popped_slot,
    output logic     settled_valid,
    output nr_slot_t settled_slot,
    output logic     settled_queued
);

  localparam int unsigned NumSls = 16;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = $clog2(NumSlots + 1);
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    nr_idx_t        pi;
    nr_sched_mode_e mode;
  } copy_t;

  // ---------------------------------------------------------------------------
  // Time
  // ---------------------------------------------------------------------------

  logic [31:0] now_q;
  logic [ 5:0] tick_shift_q;

  // Bucket length rounded up to a power of two, for the bucket offset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q        <= '0;
      tick_shift_q <= '0;
    end else begin
      now_q        <= now_q + 1'b1;
      tick_shift_q <= '0;
      for (int b = 0; b < 32; b++) begin
        if (((pace_tick - 1'b1) >> b) != '0) begin
          tick_shift_q <= 6'(b + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lists
  // ---------------------------------------------------------------------------

  logic     [         16:0] nonempty;
  logic     [   CountW-1:0] waiting_count;
  logic                     pop_valid;
  logic     [          4:0] pop_list;
  nr_slot_t                 pop_slot;
  logic                     grant_pop;
  logic                     drain_pop;
  logic                     drain_turn_q;
  logic     [   CountW-1:0] budget_q;
  logic                     room;
  logic                     recwake_room;
  logic                     g1_valid_q;
  logic                     g2_valid_q;
  logic     [OutCountW-1:0] out_count;

  nr_sched_list #(
      .NumSlots(NumSlots),
      .NumLists(17)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .append_valid(append_valid),
      .append_list (append_list),
      .append_slot (append_slot),
      .pop_valid   (pop_valid),
      .pop_list    (pop_list),
      .pop_slot    (pop_slot),
      .nonempty    (nonempty),
      .last_count  (waiting_count)
  );

  // ---------------------------------------------------------------------------
  // SL deficit round robin
  // ---------------------------------------------------------------------------

  // A grant carries the whole quantum and nr_req may overrun it to finish
  // a message. The overrun is the SL's debt, paid off by a quantum at each
  // visit that is skipped. The pipeline never stalls, so a pop or a visit
  // happens only when the grant output has room for everything in flight.
  logic [NumSls-1:0]       sl_grant;
  logic [       3:0]       sl_index;
  logic                    visit;
  logic                    skip;
  logic [NumSls-1:0][31:0] debt_q;
  logic [NumSls-1:0]       indebted_q;

  assign room = 32'(out_count) + 32'(g1_valid_q) + 32'(g2_valid_q) < OutDepth;

  nr_rr_arb #(
      .Width(NumSls)
  ) u_sl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (nonempty[NumSls-1:0]),
      .advance    (visit),
      .grant      (sl_grant),
      .grant_index(sl_index)
  );

  // Record drains and grants share the list read port and take turns
  assign drain_pop = (budget_q != '0) && nonempty[16] && recwake_room &&
      (drain_turn_q || !room || nonempty[NumSls-1:0] == '0);
  assign visit = !drain_pop && room && (nonempty[NumSls-1:0] != '0);
  assign skip = visit && indebted_q[sl_index];
  assign grant_pop = visit && !indebted_q[sl_index];
  assign pop_valid = drain_pop || grant_pop;
  assign pop_list = drain_pop ? 5'd16 : 5'(sl_index);

  logic [NumSls-1:0][31:0] debt_next;

  always_comb begin
    for (int s = 0; s < NumSls; s++) begin
      logic [32:0] sum;
      debt_next[s] = debt_q[s];
      if (skip && sl_index == 4'(s)) begin
        debt_next[s] = (quantum[s] == '0 || debt_q[s] <= quantum[s]) ? '0 : debt_q[s] - quantum[s];
      end
      sum = 33'(debt_next[s]) + 33'(debt_bytes);
      if (debt_valid && debt_sl == 4'(s)) begin
        debt_next[s] = sum[32] ? '1 : sum[31:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q     <= '0;
      indebted_q <= '0;
    end else begin
      debt_q <= debt_next;
      for (int s = 0; s < NumSls; s++) begin
        indebted_q[s] <= debt_next[s] != '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record drain
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget_q     <= '0;
      drain_turn_q <= 1'b0;
    end else begin
      if (record_wake) begin
        budget_q <= waiting_count;
      end else if (drain_pop) begin
        budget_q <= budget_q - 1'b1;
      end
      if (pop_valid) begin
        drain_turn_q <= grant_pop;
      end
    end
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] recwake_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (nr_slot_t),
      .Depth(4)
  ) u_recwake (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drain_pop),
      .push_ready(recwake_room),
      .push_data (pop_slot),
      .pop_valid (recwake_valid),
      .pop_ready (recwake_ready),
      .pop_data  (recwake_slot),
      .count     (recwake_count_unused)
  );

  assign popped_valid = grant_pop;
  assign popped_slot  = pop_slot;

  // ---------------------------------------------------------------------------
  // Slot copies
  // ---------------------------------------------------------------------------

  copy_t           copy_rdata;
  logic     [31:0] start_rdata;
  logic     [31:0] charge_rdata;
  logic            start_we;
  nr_slot_t        g2_slot_q;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(copy_t))
  ) u_copy (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (row_wr_valid),
      .waddr(SlotIdxW'(row_wr_slot)),
      .wdata({row_wr_pi, row_wr_mode}),
      .re   (grant_pop),
      .raddr(SlotIdxW'(pop_slot)),
      .rdata(copy_rdata)
  );

  // Start cycle of the last grant
  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(32)
  ) u_start (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (start_we),
      .waddr(SlotIdxW'(g2_slot_q)),
      .wdata(now_q),
      .re   (grant_pop),
      .raddr(SlotIdxW'(pop_slot)),
      .rdata(start_rdata)
  );

  // Pacing charge of the last grant, in cycles
  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(32)
  ) u_charge (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (charge_we),
      .waddr(SlotIdxW'(charge_slot)),
      .wdata(charge_cycles),
      .re   (grant_pop),
      .raddr(SlotIdxW'(pop_slot)),
      .rdata(charge_rdata)
  );

  // ---------------------------------------------------------------------------
  // Grant pipeline
  // ---------------------------------------------------------------------------

  // Stage one: copies read, time to the next eligible cycle. Stage two:
  // grant, put in the calendar, or drop a stopped QP. A copy written while
  // its slot is in flight is patched in, because the read missed it.
  logic                         g1_patch_q;
  nr_idx_t                      g1_patch_pi_q;
  nr_sched_mode_e               g1_patch_mode_q;
  nr_slot_t                     g1_slot_q;
  logic           [        3:0] g1_sl_q;
  nr_idx_t                      g1_pi;
  nr_sched_mode_e               g1_mode;
  nr_idx_t                      g2_pi_q;
  nr_sched_mode_e               g2_mode_q;
  nr_sched_mode_e               g2_mode;
  logic           [       31:0] g2_quantum_q;
  logic           [       31:0] g2_ahead_q;
  logic           [       31:0] g2_charge_q;
  logic                         g2_wait;
  logic                         g2_grant;
  logic                         calendar_insert;
  logic           [BucketW-1:0] offset;
  grant_t                       g2_out;

  always_comb begin
    g1_pi   = g1_patch_q ? g1_patch_pi_q : copy_rdata.pi;
    g1_mode = g1_patch_q ? g1_patch_mode_q : copy_rdata.mode;
    if (row_wr_valid && row_wr_slot == g1_slot_q) begin
      g1_pi   = row_wr_pi;
      g1_mode = row_wr_mode;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= grant_pop;
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    g1_slot_q       <= pop_slot;
    g1_sl_q         <= sl_index;
    g1_patch_q      <= row_wr_valid && row_wr_slot == pop_slot;
    g1_patch_pi_q   <= row_wr_pi;
    g1_patch_mode_q <= row_wr_mode;

    g2_slot_q       <= g1_slot_q;
    g2_pi_q         <= g1_pi;
    g2_mode_q       <= g1_mode;
    g2_quantum_q    <= quantum[g1_sl_q];
    g2_ahead_q      <= start_rdata + charge_rdata - now_q;
    g2_charge_q     <= charge_rdata;
  end

  assign g2_mode  = (mode_wr_valid && row_wr_slot == g2_slot_q) ? mode_wr : g2_mode_q;

  // A QP in RTS waits while its next eligible cycle is ahead. A distance
  // larger than the charge means the start cycle wrapped around. A flush
  // is never paced.
  assign g2_wait  = (g2_mode == SCHED_RUN) && (g2_ahead_q != '0) && (g2_ahead_q <= g2_charge_q);
  assign g2_grant = g2_valid_q && (g2_mode != SCHED_STOP) && !g2_wait;
  assign start_we = g2_grant;

  always_comb begin
    g2_out         = '0;
    g2_out.slot    = g2_slot_q;
    g2_out.pi      = g2_pi_q;
    g2_out.quantum = g2_quantum_q;
  end

  // Room is reserved before the pop
  // verilator lint_off UNUSEDSIGNAL
  logic out_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (grant_t),
      .Depth(OutDepth)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(g2_grant),
      .push_ready(out_ready_unused),
      .push_data (g2_out),
      .pop_valid (grant_valid),
      .pop_ready (grant_ready),
      .pop_data  (grant),
      .count     (out_count)
  );

  // ---------------------------------------------------------------------------
  // Calendar
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [31:0] buckets;
    buckets = (g2_ahead_q >> tick_shift_q) + 1;
    offset  = (buckets >= 32'(NumBuckets - 1)) ? BucketW'(NumBuckets - 1) : BucketW'(buckets);
  end

  assign calendar_insert = g2_valid_q && g2_wait;

  nr_sched_pace #(
      .NumSlots  (NumSlots),
      .NumBuckets(NumBuckets)
  ) u_pace_calendar (
      .clk          (clk),
      .rst_n        (rst_n),
      .pace_tick    (pace_tick),
      .insert_valid (calendar_insert),
      .insert_slot  (g2_slot_q),
      .insert_offset(offset),
      .due_valid    (due_valid),
      .due_ready    (due_ready),
      .due_slot     (due_slot)
  );

  // Calendar entries stay queued, stopped QPs go idle
  assign settled_valid  = g2_valid_q && !g2_grant;
  assign settled_slot   = g2_slot_q;
  assign settled_queued = calendar_insert;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_pop && grant_pop))
  else $error("nr_sched_grant two pops in one cycle");

  output_room :
  assert property (@(posedge clk) disable iff (!rst_n) g2_grant |-> out_ready_unused)
  else $error("nr_sched_grant grant output overflow");

  sl_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sl_grant))
  else $error("nr_sched_grant SL arbiter grant not one-hot");

  skip_only_indebted :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> debt_q[sl_index] != '0)
  else $error("nr_sched_grant SL %0d skipped without debt", sl_index);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
