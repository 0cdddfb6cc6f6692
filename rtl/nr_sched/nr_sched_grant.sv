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
    input logic [63:0]       paced_code,

    // Appends: lists 0 to 15 are the SLs, list 16 holds QPs waiting for
    // tracker records and list 17 QPs with a restart pending
    input logic           append_valid,
    input logic     [4:0] append_list,
    input nr_slot_t       append_slot,

    // A listed QP moved to SQ Error or Error, and the SL of its list
    input logic           exempt_valid,
    input nr_slot_t       exempt_slot,
    input logic     [3:0] exempt_sl,

    // Copy of the producer index, grant mode, rate code and SL for the grant
    // read
    input logic                 row_wr_valid,
    input nr_slot_t             row_wr_slot,
    input nr_idx_t              row_wr_pi,
    input nr_sched_mode_e       row_wr_mode,
    input logic           [5:0] row_wr_rate,
    input logic           [3:0] row_wr_sl,
    input logic                 mode_wr_valid,
    input nr_sched_mode_e       mode_wr,

    // Pacing charge of the last grant, and SL overruns
    input logic            charge_we,
    input nr_slot_t        charge_slot,
    input logic     [31:0] charge_cycles,
    input logic            debt_valid,
    input logic     [ 3:0] debt_sl,
    input logic     [31:0] debt_bytes,

    // Returns, to count the grants each SL has out
    input logic     return_valid,
    input nr_slot_t return_slot,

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
  localparam int unsigned NumLists = 18;
  localparam logic [4:0] RecordList = 5'd16;
  localparam logic [4:0] RestartList = 5'd17;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = $clog2(NumSlots + 1);
  localparam int unsigned BucketW = $clog2(NumBuckets);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    nr_idx_t        pi;
    nr_sched_mode_e mode;
    logic [5:0]     rate;
    logic [3:0]     sl;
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

  logic     [NumLists-1:0]  nonempty;
  logic     [   CountW-1:0] waiting_count;
  logic                     pop_valid;
  logic     [          4:0] pop_list;
  nr_slot_t                 pop_slot;
  logic                     grant_pop;
  logic                     restart_pop;
  logic                     drain_pop;
  logic                     drain_turn_q;
  logic     [   CountW-1:0] budget_q;
  logic                     room;
  logic                     recwake_room;
  logic                     g1_valid_q;
  logic                     g2_valid_q;
  logic     [OutCountW-1:0] out_count;

  nr_sched_list #(
      .NumSlots (NumSlots),
      .NumLists (NumLists),
      .CountList(32'(RecordList))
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
      .list_count  (waiting_count)
  );

  // ---------------------------------------------------------------------------
  // SL deficit round robin
  // ---------------------------------------------------------------------------

  // A grant carries the whole quantum and nr_req may overrun it to finish
  // a message. The overrun is the SL's debt, and an SL in debt is not
  // popped. Debts are paid a quantum per round, and a round ends only when
  // every SL with a QP listed or granted is in debt or has been popped in
  // it. An SL whose only QP is granted therefore keeps its turn, and its
  // share does not leak to the others while its list is empty.
  logic     [NumSls-1:0]             sl_grant;
  logic     [       3:0]             sl_index;
  logic     [NumSls-1:0]             eligible;
  logic     [NumSls-1:0]             active;
  logic     [NumSls-1:0]             served_q;
  logic     [NumSls-1:0]             popped_sl;
  logic                              round_end;
  logic     [NumSls-1:0][      33:0] debt_q;
  logic     [NumSls-1:0]             indebted_q;
  logic     [NumSls-1:0][CountW-1:0] out_q;
  logic                              out_inc;
  logic     [       3:0]             out_inc_sl;
  logic                              out_dec_q;
  logic                              out_dec;
  logic     [       3:0]             out_dec_sl;
  nr_slot_t                          g2_slot_q;
  logic                              g2_priority_q;
  logic     [       3:0]             g2_sl_q;
  logic                              g2_grant;

  assign room = 32'(out_count) + 32'(g1_valid_q) + 32'(g2_valid_q) < OutDepth;

  logic [NumSls-1:0][CountW-1:0] exempt_count_q;

  always_comb begin
    for (int s = 0; s < NumSls; s++) begin
      eligible[s] = nonempty[s] && (!indebted_q[s] || exempt_count_q[s] != '0);
      active[s]   = nonempty[s] || (out_q[s] != '0);
    end
  end

  assign round_end = &(~active | indebted_q | served_q);

  nr_rr_arb #(
      .Width(NumSls)
  ) u_sl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (grant_pop),
      .grant      (sl_grant),
      .grant_index(sl_index)
  );

  // Record drains and grants share the list read port and take turns. A QP
  // with a restart pending is granted ahead of the SL lists and outside the
  // round robin.
  assign drain_pop = (budget_q != '0) && nonempty[RecordList] && recwake_room &&
      (drain_turn_q || !room || (eligible == '0 && !nonempty[RestartList]));
  assign restart_pop = !drain_pop && room && nonempty[RestartList];
  assign grant_pop = !drain_pop && !restart_pop && room && (eligible != '0);
  assign pop_valid = drain_pop || restart_pop || grant_pop;
  assign pop_list = drain_pop ? RecordList : (restart_pop ? RestartList : 5'(sl_index));
  assign popped_sl = grant_pop ? sl_grant : '0;

  // Debts are two's complement. The payment that clears a debt leaves the
  // rest of the quantum as a credit for the next overrun, so the share stays
  // exact on average. An SL with nothing listed or granted keeps no credit.
  localparam logic [33:0] MaxDebt = {2'b01, 32'hffff_ffff};

  logic [NumSls-1:0][33:0] debt_next;

  always_comb begin
    for (int s = 0; s < NumSls; s++) begin
      logic [33:0] sum;
      debt_next[s] = debt_q[s];
      if (round_end && indebted_q[s] && !served_q[s]) begin
        debt_next[s] = (quantum[s] == '0) ? '0 : debt_q[s] - {2'b00, quantum[s]};
      end else if (round_end && !active[s]) begin
        debt_next[s] = '0;
      end
      sum = debt_next[s] + {2'b00, debt_bytes};
      if (debt_valid && debt_sl == 4'(s)) begin
        debt_next[s] = (!debt_next[s][33] && sum[33]) ? MaxDebt : sum;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      debt_q     <= '0;
      indebted_q <= '0;
      served_q   <= '0;
    end else begin
      debt_q   <= debt_next;
      served_q <= round_end ? popped_sl : (served_q | popped_sl);
      for (int s = 0; s < NumSls; s++) begin
        indebted_q[s] <= !debt_next[s][33] && (debt_next[s] != '0);
      end
    end
  end

  // Grants out per SL. The SL of each grant is kept by slot, because a
  // MODIFY may move the QP to another SL before its grant returns. The
  // return is counted only once its debt and its append have landed,
  // because an SL that looked idle in between would let a round end.
  localparam int unsigned ReturnDelay = 4;

  logic     [            4:0] out_sl_rdata;
  logic     [ReturnDelay-1:0] ret_delay_valid_q;
  nr_slot_t [ReturnDelay-1:0] ret_delay_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_delay_valid_q <= '0;
    end else begin
      ret_delay_valid_q <= {ret_delay_valid_q[ReturnDelay-2:0], return_valid};
    end
  end

  always_ff @(posedge clk) begin
    ret_delay_slot_q <= {ret_delay_slot_q[ReturnDelay-2:0], return_slot};
  end

  // A grant off the restart list is not counted, and its row says so
  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(5)
  ) u_out_sl (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (out_inc),
      .waddr(SlotIdxW'(g2_slot_q)),
      .wdata({!g2_priority_q, out_inc_sl}),
      .re   (ret_delay_valid_q[ReturnDelay-1]),
      .raddr(SlotIdxW'(ret_delay_slot_q[ReturnDelay-1])),
      .rdata(out_sl_rdata)
  );

  assign out_dec_sl = out_sl_rdata[3:0];
  assign out_dec    = out_dec_q && out_sl_rdata[4];

  // A pop counts at once, so the SL never looks idle on its way through the
  // grant pipeline. A pop that ends in the calendar or as a stopped QP is
  // taken back in stage 2, because no return will follow.
  logic settle_dec;

  assign settle_dec = g2_valid_q && !g2_grant && !g2_priority_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_dec_q <= 1'b0;
      out_q     <= '0;
    end else begin
      out_dec_q <= ret_delay_valid_q[ReturnDelay-1];
      for (int s = 0; s < NumSls; s++) begin
        logic inc;
        logic [1:0] dec;
        inc = grant_pop && sl_index == 4'(s);
        dec = 2'(out_dec && out_dec_sl == 4'(s)) + 2'(settle_dec && g2_sl_q == 4'(s));
        out_q[s] <= out_q[s] + CountW'(inc) - CountW'(dec);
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
        drain_turn_q <= grant_pop || restart_pop;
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

  assign popped_valid = grant_pop || restart_pop;
  assign popped_slot  = pop_slot;

  // ---------------------------------------------------------------------------
  // Slot copies
  // ---------------------------------------------------------------------------

  copy_t                  copy_rdata;
  logic  [          31:0] start_rdata;
  logic  [          31:0] charge_rdata;
  logic                   start_we;
  logic                   time_read;
  logic  [SlotIdxW-1:0]   time_raddr;
  logic  [SlotIdxW-1:0]   sweep_index_q;
  logic                   sweep_check_q;
  logic  [SlotIdxW-1:0]   sweep_slot_q;
  logic                   sweep_stale_q;
  logic                   sweep_passed;
  logic  [          31:0] sweep_ahead;
  logic  [  NumSlots-1:0] passed_q;

  // Cycles without a pop read the start and charge of the slot under the
  // sweep pointer, so every slot is visited within a few thousand cycles
  assign time_read  = grant_pop || restart_pop;
  assign time_raddr = time_read ? SlotIdxW'(pop_slot) : sweep_index_q;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(copy_t))
  ) u_copy (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (row_wr_valid),
      .waddr(SlotIdxW'(row_wr_slot)),
      .wdata({row_wr_pi, row_wr_mode, row_wr_rate, row_wr_sl}),
      .re   (grant_pop || restart_pop),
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
      .re   (1'b1),
      .raddr(time_raddr),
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
      .re   (1'b1),
      .raddr(time_raddr),
      .rdata(charge_rdata)
  );

  // A slot's passed bit is set once its next eligible cycle has gone by, and
  // the time is compared at a pop only while the bit is clear. A QP that
  // idles past half the counter period is therefore not held back by a
  // compare that wrapped. A new charge clears the bit, and a zero charge
  // (a FILL, or a QP that is not paced) sets it. The sweep drops its result
  // when a charge of the slot was written while its read was under way.
  assign sweep_ahead  = start_rdata + charge_rdata - now_q;
  assign sweep_passed = (sweep_ahead == '0) || (sweep_ahead > charge_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_index_q <= '0;
      sweep_check_q <= 1'b0;
      sweep_slot_q  <= '0;
      sweep_stale_q <= 1'b0;
      passed_q      <= '1;
    end else begin
      sweep_check_q <= !time_read;
      sweep_slot_q  <= sweep_index_q;
      sweep_stale_q <= charge_we && SlotIdxW'(charge_slot) == sweep_index_q;
      if (!time_read) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
      if (sweep_check_q && !sweep_stale_q && sweep_passed) begin
        passed_q[sweep_slot_q] <= 1'b1;
      end
      if (charge_we) begin
        passed_q[SlotIdxW'(charge_slot)] <= charge_cycles == '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Grant pipeline
  // ---------------------------------------------------------------------------

  // Stage one: copies read, time to the next eligible cycle. Stage two:
  // grant, put in the calendar, or drop a stopped QP. A copy written while
  // its slot is in flight is patched in, because the read missed it.
  logic                         g1_patch_q;
  nr_idx_t                      g1_patch_pi_q;
  nr_sched_mode_e               g1_patch_mode_q;
  logic           [        5:0] g1_patch_rate_q;
  logic           [        3:0] g1_patch_sl_q;
  nr_slot_t                     g1_slot_q;
  logic           [        3:0] g1_sl_q;
  nr_idx_t                      g1_pi;
  nr_sched_mode_e               g1_mode;
  logic           [        5:0] g1_rate;
  logic           [        3:0] g1_copy_sl;
  logic                         g2_moved_q;
  logic                         g1_priority_q;
  logic           [        3:0] g1_grant_sl;
  logic                         g2_move;
  logic                         g2_paced_q;
  nr_idx_t                      g2_pi_q;
  nr_sched_mode_e               g2_mode_q;
  nr_sched_mode_e               g2_mode;
  logic           [       31:0] g2_quantum_q;
  logic           [       31:0] g2_ahead_q;
  logic           [       31:0] g2_charge_q;
  logic                         g2_passed_q;
  logic                         g2_wait;
  logic                         calendar_insert;
  logic           [BucketW-1:0] offset;
  grant_t                       g2_out;

  always_comb begin
    g1_pi   = g1_patch_q ? g1_patch_pi_q : copy_rdata.pi;
    g1_mode = g1_patch_q ? g1_patch_mode_q : copy_rdata.mode;
    g1_rate = g1_patch_q ? g1_patch_rate_q : copy_rdata.rate;
    g1_copy_sl = g1_patch_q ? g1_patch_sl_q : copy_rdata.sl;
    if (row_wr_valid && row_wr_slot == g1_slot_q) begin
      g1_pi      = row_wr_pi;
      g1_mode    = row_wr_mode;
      g1_rate    = row_wr_rate;
      g1_copy_sl = row_wr_sl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g2_valid_q <= 1'b0;
    end else begin
      g1_valid_q <= grant_pop || restart_pop;
      g2_valid_q <= g1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    g1_slot_q       <= pop_slot;
    g1_sl_q         <= sl_index;
    g1_priority_q   <= restart_pop;
    g1_patch_q      <= row_wr_valid && row_wr_slot == pop_slot;
    g1_patch_pi_q   <= row_wr_pi;
    g1_patch_mode_q <= row_wr_mode;
    g1_patch_rate_q <= row_wr_rate;
    g1_patch_sl_q   <= row_wr_sl;

    g2_slot_q       <= g1_slot_q;
    g2_pi_q         <= g1_pi;
    g2_mode_q       <= g1_mode;
    g2_sl_q         <= g1_grant_sl;
    g2_priority_q   <= g1_priority_q;
    g2_quantum_q    <= quantum[g1_grant_sl];
    g2_paced_q      <= paced_code[g1_rate];
    g2_ahead_q      <= start_rdata + charge_rdata - now_q;
    g2_charge_q     <= charge_rdata;
    g2_passed_q     <= passed_q[SlotIdxW'(g1_slot_q)];
    g2_moved_q      <= !g1_priority_q && g1_copy_sl != g1_sl_q;
  end

  // A restart grant takes the quantum of the QP's own SL
  assign g1_grant_sl = g1_priority_q ? g1_copy_sl : g1_sl_q;

  assign g2_mode = (mode_wr_valid && row_wr_slot == g2_slot_q) ? mode_wr : g2_mode_q;

  // A QP in RTS waits while its next eligible cycle is ahead. A distance
  // larger than the charge means the start cycle wrapped around. A flush
  // is never paced.
  assign g2_wait = (g2_mode == SCHED_RUN) && !g2_passed_q && (g2_ahead_q != '0) &&
      (g2_ahead_q <= g2_charge_q);

  // A QP listed before a MODIFY moved it to another SL is not granted from
  // the old list. It goes through the calendar, whose due event appends it
  // to the list of its new SL.
  assign g2_move = (g2_mode != SCHED_STOP) && g2_moved_q;
  assign g2_grant = g2_valid_q && (g2_mode != SCHED_STOP) && !g2_wait && !g2_move;
  assign start_we = g2_grant;
  assign out_inc = g2_grant;
  assign out_inc_sl = g2_sl_q;

  // A paced grant takes one packet, or one message of one packet. A flush
  // is never paced.
  always_comb begin
    g2_out         = '0;
    g2_out.slot    = g2_slot_q;
    g2_out.pi      = g2_pi_q;
    g2_out.quantum = g2_paced_q ? 32'd1 : g2_quantum_q;
    g2_out.paced   = g2_paced_q && g2_mode == SCHED_RUN;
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
  // Flush exemptions
  // ---------------------------------------------------------------------------

  // A QP moved to SQ Error or Error while listed stays linked in its SL
  // list, so that SL is popped past its debt until the QP leaves the list.
  // Other QPs popped meanwhile are granted and charged as usual. The mark
  // is skipped when the QP is popped in the same cycle. The mark is read in
  // stage 1 and the SL of the mark in stage 2, where the count drops, so an
  // SL may be popped twice more past its debt after its marked QP.
  logic [NumSlots-1:0] exempt_q;
  logic                exempt_take;
  logic                g1_exempt;
  logic                g2_exempt_q;
  logic [         3:0] exempt_sl_rdata;

  assign exempt_take = exempt_valid && !exempt_q[SlotIdxW'(exempt_slot)] &&
      !(popped_valid && popped_slot == exempt_slot);

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(4)
  ) u_exempt_sl (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (exempt_take),
      .waddr(SlotIdxW'(exempt_slot)),
      .wdata(exempt_sl),
      .re   (g1_exempt),
      .raddr(SlotIdxW'(g1_slot_q)),
      .rdata(exempt_sl_rdata)
  );

  assign g1_exempt = g1_valid_q && exempt_q[SlotIdxW'(g1_slot_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exempt_q       <= '0;
      exempt_count_q <= '0;
      g2_exempt_q    <= 1'b0;
    end else begin
      g2_exempt_q <= g1_exempt;
      if (g1_exempt) begin
        exempt_q[SlotIdxW'(g1_slot_q)] <= 1'b0;
      end
      if (exempt_take) begin
        exempt_q[SlotIdxW'(exempt_slot)] <= 1'b1;
      end
      for (int s = 0; s < NumSls; s++) begin
        exempt_count_q[s] <= exempt_count_q[s] + CountW'(exempt_take && exempt_sl == 4'(s)) -
            CountW'(g2_exempt_q && exempt_sl_rdata == 4'(s));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Calendar
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [31:0] buckets;
    buckets = g2_wait ? (g2_ahead_q >> tick_shift_q) + 1 : 32'd1;
    offset  = (buckets >= 32'(NumBuckets - 1)) ? BucketW'(NumBuckets - 1) : BucketW'(buckets);
  end

  assign calendar_insert = g2_valid_q && (g2_wait || g2_move);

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

  pop_without_debt :
  assert property (@(posedge clk) disable iff (!rst_n) grant_pop |->
      (debt_q[sl_index][33] || debt_q[sl_index] == '0 || exempt_count_q[sl_index] != '0))
  else $error("nr_sched_grant SL %0d popped in debt", sl_index);

  exempt_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      g2_exempt_q |-> exempt_count_q[exempt_sl_rdata] != '0)
  else $error("nr_sched_grant exemption of SL %0d released twice", exempt_sl_rdata);

  out_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_dec |-> out_q[out_dec_sl] != '0)
  else $error("nr_sched_grant return of SL %0d with no grant out", out_dec_sl);

  settle_count :
  assert property (@(posedge clk) disable iff (!rst_n) settle_dec |-> out_q[g2_sl_q] != '0)
  else $error("nr_sched_grant settled pop of SL %0d not counted", g2_sl_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
