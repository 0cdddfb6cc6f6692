// =============================================================================
// nr_sched_grant.sv
// Ready lists, SL round robin, pacing and grant issue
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

    input logic       [31:0] pace_tick,
    input logic              tbl_wr_valid,
    input nr_tbl_wr_t        tbl_wr,

    // Appends from the update pipeline: lists 0 to 15 are the SLs, list 16
    // holds QPs waiting for tracker records
    input logic           append_valid,
    input logic     [4:0] append_list,
    input nr_slot_t       append_slot,

    // Copies kept for the grant read
    input logic     pi_wr_valid,
    input nr_slot_t pi_wr_slot,
    input nr_idx_t  pi_wr_value,

    input  logic           cfg_valid,
    output logic           cfg_ready,
    input  nr_slot_t       cfg_slot,
    input  logic     [5:0] cfg_rate,
    input  logic     [1:0] cfg_mode,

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
  localparam int unsigned NumRates = 64;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = $clog2(NumSlots + 1);
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned BeatShift = 6;
  localparam int unsigned BeatsW = 11;

  // A pending time further ahead than this is left over from an earlier
  // QP in the slot, because no single charge reaches it
  localparam logic [31:0] StaleAhead = 32'h4000_0000;

  localparam logic [1:0] ModeStop = 2'd0;
  localparam logic [1:0] ModeRun = 2'd1;

  typedef struct packed {
    logic [31:0] next_time;
    logic [5:0]  rate;
    logic [1:0]  mode;
  } pace_t;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic [  NumSls-1:0][31:0] quantum_q;
  logic [NumRates-1:0][31:0] rate_q;
  logic [        31:0]       now_q;
  logic [         5:0]       tick_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q    <= '0;
      rate_q       <= '0;
      now_q        <= '0;
      tick_shift_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (tbl_wr_valid && tbl_wr.addr >= REG_SL_QUANTUM &&
          tbl_wr.addr < REG_SL_QUANTUM + REG_ADDR_W'(4 * NumSls)) begin
        quantum_q[4'((tbl_wr.addr-REG_SL_QUANTUM)>>2)] <= tbl_wr.data;
      end
      if (tbl_wr_valid && tbl_wr.addr >= REG_RATE_TABLE &&
          tbl_wr.addr < REG_RATE_TABLE + REG_ADDR_W'(4 * NumRates)) begin
        rate_q[6'((tbl_wr.addr-REG_RATE_TABLE)>>2)] <= tbl_wr.data;
      end

      // Bucket length rounded up to a power of two, for the bucket offset
      tick_shift_q <= '0;
      for (int b = 0; b < 32; b++) begin
        if (((pace_tick - 1'b1) >> b) != '0) begin
          tick_shift_q <= 6'(b + 1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lists and SL round robin
  // ---------------------------------------------------------------------------

  logic     [      16:0] nonempty;
  logic     [CountW-1:0] waiting_count;
  logic                  pop_valid;
  logic     [       4:0] pop_list;
  nr_slot_t              pop_slot;
  logic     [NumSls-1:0] sl_grant;
  logic     [       3:0] sl_index;
  logic                  grant_pop;
  logic                  drain_pop;
  logic                  drain_turn_q;
  logic     [CountW-1:0] budget_q;
  logic                  g1_free;
  logic                  recwake_room;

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

  nr_rr_arb #(
      .Width(NumSls)
  ) u_sl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (nonempty[NumSls-1:0]),
      .advance    (grant_pop),
      .grant      (sl_grant),
      .grant_index(sl_index)
  );

  // Record drains and grants share the list read port and take turns
  assign drain_pop = (budget_q != '0) && nonempty[16] && recwake_room &&
      (drain_turn_q || !g1_free || nonempty[NumSls-1:0] == '0);
  assign grant_pop = !drain_pop && g1_free && (nonempty[NumSls-1:0] != '0);
  assign pop_valid = drain_pop || grant_pop;
  assign pop_list = drain_pop ? 5'd16 : 5'(sl_index);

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

  logic                    g1_valid_q;
  nr_slot_t                g1_slot_q;
  logic     [         3:0] g1_sl_q;
  logic                    g1_patch_q;
  logic     [         5:0] g1_patch_rate_q;
  logic     [         1:0] g1_patch_mode_q;
  logic     [         5:0] g1_rate;
  logic     [         1:0] g1_mode;
  logic                    g2_valid_q;
  nr_slot_t                g2_slot_q;
  nr_idx_t                 g2_pi_q;
  logic     [         1:0] g2_mode_q;
  logic     [         5:0] g2_rate_q;
  logic     [        31:0] g2_cycles_q;
  logic     [  BeatsW-1:0] g2_beats_q;
  logic     [        31:0] g2_quantum_q;
  logic     [        31:0] g2_ahead_q;
  logic     [ 31+BeatsW:0] g2_product;
  logic                    g3_valid_q;
  nr_slot_t                g3_slot_q;
  nr_idx_t                 g3_pi_q;
  logic     [         1:0] g3_mode_q;
  logic     [         5:0] g3_rate_q;
  logic     [        31:0] g3_quantum_q;
  logic     [        31:0] g3_charge_q;
  logic                    g3_paced_q;
  logic                    g3_wait_q;
  logic     [        31:0] g3_ahead_q;
  logic                    gout_valid_q;
  grant_t                  gout_q;
  logic                    g3_grants;
  logic                    can_commit;
  logic                    g3_free;
  logic                    g2_free;
  logic                    cfg_hits_g1;
  logic                    cfg_hits_pop;

  logic                    cfg_fifo_valid;
  logic                    cfg_fifo_pop;
  logic     [SLOT_W+8-1:0] cfg_head;
  nr_slot_t                cfg_head_slot;
  logic     [         5:0] cfg_head_rate;
  logic     [         1:0] cfg_head_mode;
  nr_idx_t                 pi_rdata;
  pace_t                   pace_rdata;
  logic                    pace_we;
  nr_slot_t                pace_waddr;
  pace_t                   pace_wdata;
  logic                    g3_write;
  pace_t                   g3_row;

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic     [         2:0] cfg_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (logic [SLOT_W+8-1:0]),
      .Depth(4)
  ) u_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cfg_valid),
      .push_ready(cfg_ready),
      .push_data ({cfg_slot, cfg_rate, cfg_mode}),
      .pop_valid (cfg_fifo_valid),
      .pop_ready (cfg_fifo_pop),
      .pop_data  (cfg_head),
      .count     (cfg_count_unused)
  );

  assign {cfg_head_slot, cfg_head_rate, cfg_head_mode} = cfg_head;

  // Configuration writes take the pace port first and hold the grant
  // commit for that cycle
  assign cfg_fifo_pop                                  = cfg_fifo_valid;
  assign pace_we                                       = cfg_fifo_valid || g3_write;
  assign pace_waddr                                    = cfg_fifo_valid ? cfg_head_slot : g3_slot_q;
  always_comb begin
    pace_wdata = g3_row;
    if (cfg_fifo_valid) begin
      pace_wdata.next_time = now_q;
      pace_wdata.rate      = cfg_head_rate;
      pace_wdata.mode      = cfg_head_mode;
    end
  end

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(16)
  ) u_pi (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (pi_wr_valid),
      .waddr(SlotIdxW'(pi_wr_slot)),
      .wdata(pi_wr_value),
      .re   (grant_pop),
      .raddr(SlotIdxW'(pop_slot)),
      .rdata(pi_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(pace_t))
  ) u_pace (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (pace_we),
      .waddr(SlotIdxW'(pace_waddr)),
      .wdata(pace_wdata),
      .re   (grant_pop),
      .raddr(SlotIdxW'(pop_slot)),
      .rdata(pace_rdata)
  );

  // ---------------------------------------------------------------------------
  // Grant pipeline
  // ---------------------------------------------------------------------------


  assign cfg_hits_g1 = cfg_fifo_valid && g1_valid_q && cfg_head_slot == g1_slot_q;
  assign cfg_hits_pop = cfg_fifo_valid && grant_pop && cfg_head_slot == pop_slot;
  assign g1_rate = cfg_hits_g1 ? cfg_head_rate : (g1_patch_q ? g1_patch_rate_q : pace_rdata.rate);
  assign g1_mode = cfg_hits_g1 ? cfg_head_mode : (g1_patch_q ? g1_patch_mode_q : pace_rdata.mode);

  assign g3_grants = g3_valid_q && (g3_mode_q != ModeStop) && !g3_wait_q;
  assign can_commit = !cfg_fifo_valid && (!g3_grants || !gout_valid_q || grant_ready);
  assign g3_free = !g3_valid_q || can_commit;
  assign g2_free = !g2_valid_q || g3_free;
  assign g1_free = !g1_valid_q || g2_free;

  assign g2_product = g2_cycles_q * g2_beats_q;

  // Stage one: table reads and the time compare
  // Stage two: charge for the quantum
  // Stage three: grant, put in the calendar, or drop a stopped QP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q      <= 1'b0;
      g1_slot_q       <= '0;
      g1_sl_q         <= '0;
      g1_patch_q      <= 1'b0;
      g1_patch_rate_q <= '0;
      g1_patch_mode_q <= '0;
      g2_valid_q      <= 1'b0;
      g3_valid_q      <= 1'b0;
      gout_valid_q    <= 1'b0;
    end else begin
      if (g1_free) begin
        g1_valid_q      <= grant_pop;
        g1_slot_q       <= pop_slot;
        g1_sl_q         <= sl_index;
        g1_patch_q      <= cfg_hits_pop;
        g1_patch_rate_q <= cfg_head_rate;
        g1_patch_mode_q <= cfg_head_mode;
      end else if (cfg_hits_g1) begin
        g1_patch_q      <= 1'b1;
        g1_patch_rate_q <= cfg_head_rate;
        g1_patch_mode_q <= cfg_head_mode;
      end
      if (g2_free) begin
        g2_valid_q <= g1_valid_q;
      end
      if (g3_free) begin
        g3_valid_q <= g2_valid_q;
      end
      if (gout_valid_q && grant_ready) begin
        gout_valid_q <= 1'b0;
      end
      if (g3_valid_q && can_commit && g3_grants) begin
        gout_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (g2_free && g1_valid_q) begin
      g2_slot_q <= g1_slot_q;
      g2_pi_q <= pi_rdata;
      g2_mode_q <= g1_mode;
      g2_rate_q <= g1_rate;
      g2_cycles_q <= rate_q[g1_rate];
      g2_quantum_q <= quantum_q[g1_sl_q];
      g2_beats_q   <= ((quantum_q[g1_sl_q] >> BeatShift) > 32'((1 << BeatsW) - 1)) ?
          '1 : BeatsW'(quantum_q[g1_sl_q] >> BeatShift);
      g2_ahead_q <= pace_rdata.next_time - now_q;
    end else if (cfg_fifo_valid && g2_valid_q && cfg_head_slot == g2_slot_q) begin
      g2_mode_q <= cfg_head_mode;
    end
    if (g3_free && g2_valid_q) begin
      g3_slot_q <= g2_slot_q;
      g3_pi_q <= g2_pi_q;
      g3_mode_q <= g2_mode_q;
      g3_rate_q <= g2_rate_q;
      g3_quantum_q <= g2_quantum_q;
      g3_charge_q <= (g2_product >= (32 + BeatsW)'(StaleAhead)) ? StaleAhead - 1 : 32'(g2_product);
      g3_paced_q <= (g2_mode_q == ModeRun) && (g2_cycles_q != '0);
      g3_wait_q    <= (g2_mode_q == ModeRun) && (g2_cycles_q != '0) &&
          (g2_ahead_q != '0) && (g2_ahead_q < StaleAhead) && !g2_ahead_q[31];
      g3_ahead_q <= g2_ahead_q;
    end else if (cfg_fifo_valid && g3_valid_q && cfg_head_slot == g3_slot_q) begin
      g3_mode_q <= cfg_head_mode;
    end
    if (g3_valid_q && can_commit && g3_grants) begin
      gout_q.slot    <= g3_slot_q;
      gout_q.pi      <= g3_pi_q;
      gout_q.quantum <= g3_quantum_q;
    end
  end

  assign g3_write         = g3_grants && can_commit && g3_paced_q;
  assign g3_row.next_time = now_q + g3_charge_q;
  assign g3_row.rate      = g3_rate_q;
  assign g3_row.mode      = g3_mode_q;

  assign grant_valid      = gout_valid_q;
  assign grant            = gout_q;

  // ---------------------------------------------------------------------------
  // Calendar
  // ---------------------------------------------------------------------------

  logic               calendar_insert;
  logic [BucketW-1:0] offset;

  always_comb begin
    logic [31:0] buckets;
    buckets = (g3_ahead_q >> tick_shift_q) + 1;
    offset  = (buckets >= 32'(NumBuckets - 1)) ? BucketW'(NumBuckets - 1) : BucketW'(buckets);
  end

  assign calendar_insert = g3_valid_q && can_commit && (g3_mode_q != ModeStop) && g3_wait_q;

  nr_sched_pace #(
      .NumSlots  (NumSlots),
      .NumBuckets(NumBuckets)
  ) u_pace_calendar (
      .clk          (clk),
      .rst_n        (rst_n),
      .pace_tick    (pace_tick),
      .insert_valid (calendar_insert),
      .insert_slot  (g3_slot_q),
      .insert_offset(offset),
      .due_valid    (due_valid),
      .due_ready    (due_ready),
      .due_slot     (due_slot)
  );

  // Calendar entries stay queued, stopped QPs go idle
  assign settled_valid  = g3_valid_q && can_commit && !g3_grants;
  assign settled_slot   = g3_slot_q;
  assign settled_queued = g3_wait_q && (g3_mode_q != ModeStop);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ))
  else $error("nr_sched_grant grant changed under stall");

  one_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !(drain_pop && grant_pop))
  else $error("nr_sched_grant two pops in one cycle");

  pop_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_pop |-> g1_free)
  else $error("nr_sched_grant popped into a full pipeline");

  sl_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sl_grant))
  else $error("nr_sched_grant SL arbiter grant not one-hot");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
