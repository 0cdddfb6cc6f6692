// =============================================================================
// nr_ctx_miss.sv
// Miss entries and their waiter counts
// =============================================================================

module nr_ctx_miss
  import nr_pkg::*;
#(
    parameter int unsigned Misses  = 16,
    parameter int unsigned Ways    = 8,
    parameter int unsigned NumSets = 256,
    parameter int unsigned WaitW   = 7
) (
    input logic clk,
    input logic rst_n,

    // New entry from the decision stage
    input logic                          alloc_valid,
    input logic     [$clog2(Misses)-1:0] alloc_index,
    input nr_lqpn_t                      alloc_qpn,
    input nr_slot_t                      alloc_slot,
    input logic                          alloc_claim,
    input logic                          alloc_defer,
    input logic                          alloc_victim,
    input nr_lqpn_t                      alloc_victim_qpn,
    input logic                          alloc_fetch,
    input logic                          alloc_parks,

    // Waiters parked on and released from an entry
    input logic                      park_valid,
    input logic [$clog2(Misses)-1:0] park_index,
    input logic                      release_valid,
    input logic [$clog2(Misses)-1:0] release_index,

    // Victim read out and written back, image taken, slot filled
    input logic                      victim_read_valid,
    input logic [$clog2(Misses)-1:0] victim_read_index,
    input logic                      victim_done_valid,
    input logic [$clog2(Misses)-1:0] victim_done_index,
    input logic                      victim_done_error,
    input logic                      image_valid,
    input logic [$clog2(Misses)-1:0] image_index,
    input logic                      image_error,
    input logic                      image_quiet,
    input logic                      fill_valid,
    input logic [$clog2(Misses)-1:0] fill_index,

    // Failed entry retired by its abort in the decision stage
    input logic                      abort_valid,
    input logic [$clog2(Misses)-1:0] abort_index,

    // View for the read stage
    input  nr_lqpn_t                       lookup_qpn,
    input  logic     [$clog2(NumSets)-1:0] lookup_set,
    output logic     [         Misses-1:0] lookup_match,
    output logic     [           Ways-1:0] lookup_pin,
    output logic     [           Ways-1:0] lookup_claim,

    output logic     [Misses-1:0] valid,
    output logic     [Misses-1:0] filled,
    output logic     [Misses-1:0] victim_pending,
    output logic     [Misses-1:0] write_pending,
    output logic     [Misses-1:0] waiting,
    output logic     [Misses-1:0] failed,
    output logic     [Misses-1:0] restore,
    output logic     [Misses-1:0] deferred,
    output logic     [Misses-1:0] quiet,
    output logic     [Misses-1:0] abort_ready,
    output nr_lqpn_t [Misses-1:0] qpn,
    output nr_lqpn_t [Misses-1:0] victim_qpn,
    output nr_slot_t [Misses-1:0] slot
);

  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned GuardW = 2;

  // A filled entry stays for a few cycles, so that a unit that raises its
  // hold on the FILL itself is seen before the slot can be chosen again.
  localparam logic [GuardW-1:0] GuardCycles = '1;

  logic     [Misses-1:0]             valid_q;
  nr_lqpn_t [Misses-1:0]             qpn_q;
  nr_slot_t [Misses-1:0]             slot_q;
  logic     [Misses-1:0]             filled_q;
  logic     [Misses-1:0]             claim_q;
  logic     [Misses-1:0]             defer_q;
  logic     [Misses-1:0]             victim_q;
  logic     [Misses-1:0]             write_q;
  logic     [Misses-1:0]             fetch_q;
  logic     [Misses-1:0]             failed_q;
  logic     [Misses-1:0]             restore_q;
  logic     [Misses-1:0]             quiet_q;
  nr_lqpn_t [Misses-1:0]             victim_qpn_q;
  logic     [Misses-1:0][ WaitW-1:0] waiting_q;
  logic     [Misses-1:0][GuardW-1:0] guard_q;
  logic     [Misses-1:0]             retire;
  logic     [Misses-1:0][  SetW-1:0] entry_set;
  logic     [Misses-1:0][  WayW-1:0] entry_way;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // A failed entry waits for its victim to be read out and written back and
  // for its image, so that none of them can land on a later use of the index.
  always_comb begin
    for (int miss = 0; miss < Misses; miss++) begin
      retire[miss] = valid_q[miss] && filled_q[miss] && !failed_q[miss] &&
          (waiting_q[miss] == '0) && (guard_q[miss] == '0);
      abort_ready[miss] = valid_q[miss] && failed_q[miss] && !victim_q[miss] && !write_q[miss] &&
          !fetch_q[miss] && (waiting_q[miss] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q      <= '0;
      qpn_q        <= '0;
      slot_q       <= '0;
      filled_q     <= '0;
      claim_q      <= '0;
      defer_q      <= '0;
      victim_q     <= '0;
      write_q      <= '0;
      fetch_q      <= '0;
      failed_q     <= '0;
      restore_q    <= '0;
      quiet_q      <= '0;
      victim_qpn_q <= '0;
      waiting_q    <= '0;
      guard_q      <= '0;
    end else begin
      for (int miss = 0; miss < Misses; miss++) begin
        if (retire[miss]) begin
          valid_q[miss] <= 1'b0;
        end
        if (filled_q[miss] && guard_q[miss] != '0) begin
          guard_q[miss] <= guard_q[miss] - 1'b1;
        end
      end

      if (abort_valid) begin
        valid_q[abort_index] <= 1'b0;
      end

      if (victim_read_valid) begin
        victim_q[victim_read_index] <= 1'b0;
      end

      // A failed writeback gives the slot back to the victim
      if (victim_done_valid) begin
        write_q[victim_done_index] <= 1'b0;
        if (victim_done_error) begin
          filled_q[victim_done_index]  <= 1'b1;
          failed_q[victim_done_index]  <= 1'b1;
          restore_q[victim_done_index] <= 1'b1;
        end
      end

      if (image_valid) begin
        fetch_q[image_index] <= 1'b0;
        if (image_error) begin
          filled_q[image_index] <= 1'b1;
          failed_q[image_index] <= 1'b1;
          quiet_q[image_index]  <= image_quiet;
        end
      end

      if (fill_valid) begin
        filled_q[fill_index] <= 1'b1;
        guard_q[fill_index]  <= GuardCycles;
      end

      if (alloc_valid) begin
        valid_q[alloc_index]      <= 1'b1;
        qpn_q[alloc_index]        <= alloc_qpn;
        slot_q[alloc_index]       <= alloc_slot;
        filled_q[alloc_index]     <= 1'b0;
        claim_q[alloc_index]      <= alloc_claim;
        defer_q[alloc_index]      <= alloc_defer;
        victim_q[alloc_index]     <= alloc_victim;
        write_q[alloc_index]      <= alloc_victim;
        fetch_q[alloc_index]      <= alloc_fetch;
        failed_q[alloc_index]     <= 1'b0;
        restore_q[alloc_index]    <= 1'b0;
        quiet_q[alloc_index]      <= 1'b0;
        victim_qpn_q[alloc_index] <= alloc_victim_qpn;
        waiting_q[alloc_index]    <= WaitW'(alloc_parks);
        guard_q[alloc_index]      <= '0;
      end else if (park_valid) begin
        waiting_q[park_index] <= waiting_q[park_index] + 1'b1;
      end else if (release_valid) begin
        waiting_q[release_index] <= waiting_q[release_index] - 1'b1;
      end
    end
  end

  always_comb begin
    for (int miss = 0; miss < Misses; miss++) begin
      waiting[miss] = (waiting_q[miss] != '0);
    end
  end

  assign valid          = valid_q;
  assign filled         = filled_q;
  assign victim_pending = victim_q;
  assign write_pending  = write_q;
  assign failed         = failed_q;
  assign restore        = restore_q;
  assign deferred       = defer_q;
  assign quiet          = quiet_q;
  assign qpn            = qpn_q;
  assign victim_qpn     = victim_qpn_q;
  assign slot           = slot_q;

  // ---------------------------------------------------------------------------
  // Read-stage view
  // ---------------------------------------------------------------------------

  // Every entry pins its slot until it retires. Entries loading requester
  // work also claim the way for the requester side.
  always_comb begin
    lookup_pin   = '0;
    lookup_claim = '0;
    for (int miss = 0; miss < Misses; miss++) begin
      entry_set[miss]    = slot_q[miss][SetW+WayW-1:WayW];
      entry_way[miss]    = slot_q[miss][WayW-1:0];
      lookup_match[miss] = valid_q[miss] && (qpn_q[miss] == lookup_qpn);
      if (valid_q[miss] && entry_set[miss] == lookup_set) begin
        lookup_pin[entry_way[miss]] = 1'b1;
        if (claim_q[miss]) begin
          lookup_claim[entry_way[miss]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !valid_q[alloc_index])
  else $error("nr_ctx_miss entry allocated twice");

  park_live_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && !alloc_valid |-> valid_q[park_index] && waiting_q[park_index] != '1)
  else $error("nr_ctx_miss waiter parked on an idle or full entry");

  release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !alloc_valid |-> valid_q[release_index] && waiting_q[release_index] != '0)
  else $error("nr_ctx_miss released a waiter that was not counted");

  fill_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> valid_q[fill_index] && !filled_q[fill_index] && !victim_q[fill_index] &&
      !write_q[fill_index])
  else $error("nr_ctx_miss fill of an idle, filled or unsaved entry");

  abort_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) abort_valid |-> abort_ready[abort_index])
  else $error("nr_ctx_miss abort of an entry that is not ready to retire");

  image_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      image_valid |-> valid_q[image_index] && fetch_q[image_index])
  else $error("nr_ctx_miss image for an entry that fetches nothing");

  qpn_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lookup_match))
  else $error("nr_ctx_miss two entries for one QPN");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
