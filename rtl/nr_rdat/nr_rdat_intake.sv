// =============================================================================
// nr_rdat_intake.sv
// Queued Reads and Atomics awaiting the fetch stage
// =============================================================================

module nr_rdat_intake
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 256,
    parameter type fetch_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Reads and Atomics in pool order, stored at their pool index
    input  logic   push_valid,
    output logic   push_ready,
    input  fetch_t push_entry,

    output logic   head_valid,
    output fetch_t head,
    input  logic   head_pop,

    // Position in arrival order of the next entry pushed, and a return of
    // the head to an earlier position for a restarted Read
    output logic [$clog2(Entries):0] push_position,
    input  logic                     rewind,
    input  logic [$clog2(Entries):0] rewind_position,

    // Read that a duplicate may restart, found by QP and end PSN
    input  logic                           find_valid,
    input  nr_slot_t                       find_slot,
    input  nr_psn_t                        find_end,
    output logic                           probe_valid,
    output logic     [$clog2(Entries)-1:0] probe_index,
    output logic                           probe_pending,
    output nr_slot_t                       probe_slot,
    output nr_psn_t                        probe_psn,
    output nr_psn_t                        probe_end,
    output logic                           probe_atomic,
    output logic     [                4:0] probe_ring_index,
    output logic                           probe_counted,
    output logic                           probe_indexed,
    output logic     [  $clog2(Entries):0] probe_position,

    // Rewrite of a Read still waiting, or of a taken Read that restarts, in
    // the probe cycle
    input logic   patch_valid,
    input logic   restart_valid,
    input fetch_t patch_entry
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned FetchW = $bits(fetch_t);
  localparam int unsigned HashKeyW = $bits(nr_slot_t) + PSN_W;

  typedef struct packed {
    nr_slot_t        slot;
    nr_psn_t         psn;
    nr_psn_t         end_psn;
    logic            atomic;
    logic [4:0]      ring_index;
    logic            counted;
    logic            indexed;
    logic [IndexW:0] position;
  } nr_rdat_key_t;

  localparam int unsigned KeyW = $bits(nr_rdat_key_t);

  function automatic logic [IndexW-1:0] hash_of(nr_slot_t slot, nr_psn_t end_psn);
    logic [HashKeyW-1:0] key;
    logic [  IndexW-1:0] folded;
    key    = {slot, end_psn};
    folded = '0;
    for (int i = 0; i < HashKeyW; i++) begin
      folded[i%IndexW] = folded[i%IndexW] ^ key[i];
    end
    return folded;
  endfunction

  // Only the fields that identify and renumber a Read are kept
  // verilator lint_off UNUSEDSIGNAL
  function automatic nr_rdat_key_t key_of(fetch_t entry);
    nr_rdat_key_t key;
    key.slot       = entry.slot;
    key.psn        = entry.psn;
    key.end_psn    = entry.end_psn;
    key.atomic     = entry.atomic;
    key.ring_index = entry.ring_index;
    key.counted    = entry.counted;
    key.indexed    = entry.indexed;
    key.position   = entry.position;
    return key;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Order of arrival
  // ---------------------------------------------------------------------------

  // Every queued entry holds a pool entry that is freed only after the fetch
  // stage has taken it, so a ring as deep as the pool never fills. A position
  // stays readable until its pool entry is freed, because no more than the
  // pool's entries are written after it, so the head can return to a Read
  // that is still in the pool.
  logic              push;
  logic              order_valid;
  logic              load;
  logic [IndexW-1:0] order_index;
  logic [IndexW-1:0] order_q      [Entries];
  logic [  IndexW:0] order_write_q;
  logic [  IndexW:0] order_read_q;

  assign push          = push_valid && push_ready;
  assign push_ready    = (order_write_q - order_read_q) != (IndexW + 1)'(Entries);
  assign push_position = order_write_q;
  assign order_valid   = order_write_q != order_read_q;
  assign order_index   = order_q[order_read_q[IndexW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_write_q <= '0;
      order_read_q  <= '0;
    end else begin
      if (push) begin
        order_write_q <= order_write_q + 1'b1;
      end
      if (rewind) begin
        order_read_q <= rewind_position;
      end else if (load) begin
        order_read_q <= order_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      order_q[order_write_q[IndexW-1:0]] <= push_entry.index;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry RAM and head
  // ---------------------------------------------------------------------------

  logic               head_valid_q;
  logic [ FetchW-1:0] head_data;
  logic               probe_valid_q;
  logic [Entries-1:0] pending_q;

  // No entry is taken in the probe cycle, so a rewrite there cannot race
  // the read of the same entry
  assign load = order_valid && (!head_valid_q || head_pop) && !probe_valid_q && !rewind;

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width(FetchW)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push || patch_valid || restart_valid),
      .waddr(push ? push_entry.index : patch_entry.index),
      .wdata(push ? FetchW'(push_entry) : FetchW'(patch_entry)),
      .re   (load),
      .raddr(order_index),
      .rdata(head_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      pending_q    <= '0;
    end else begin
      if (load) begin
        head_valid_q <= 1'b1;
      end else if (head_pop || rewind) begin
        head_valid_q <= 1'b0;
      end
      if (push) begin
        pending_q[push_entry.index] <= 1'b1;
      end
      if (load) begin
        pending_q[order_index] <= 1'b0;
      end
    end
  end

  assign head_valid = head_valid_q;
  assign head       = fetch_t'(head_data);

  // ---------------------------------------------------------------------------
  // Restart lookup
  // ---------------------------------------------------------------------------

  // A Read is filed under its QP and end PSN, which a duplicate inside it
  // shares. A later Read with the same hash replaces it, so a lookup only
  // names a candidate and the key RAM confirms it.
  logic                      find_q;
  logic         [IndexW-1:0] hash_rdata;
  logic         [  KeyW-1:0] key_rdata;
  logic         [IndexW-1:0] probe_index_q;
  nr_rdat_key_t              probe_key;

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width(IndexW)
  ) u_hash (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push && !push_entry.atomic),
      .waddr(hash_of(push_entry.slot, push_entry.end_psn)),
      .wdata(push_entry.index),
      .re   (find_valid),
      .raddr(hash_of(find_slot, find_end)),
      .rdata(hash_rdata)
  );

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width(KeyW)
  ) u_keys (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push || patch_valid || restart_valid),
      .waddr(push ? push_entry.index : patch_entry.index),
      .wdata(push ? KeyW'(key_of(push_entry)) : KeyW'(key_of(patch_entry))),
      .re   (find_q),
      .raddr(hash_rdata),
      .rdata(key_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_q        <= 1'b0;
      probe_valid_q <= 1'b0;
      probe_index_q <= '0;
    end else begin
      find_q        <= find_valid;
      probe_valid_q <= find_q;
      if (find_q) begin
        probe_index_q <= hash_rdata;
      end
    end
  end

  assign probe_key        = nr_rdat_key_t'(key_rdata);
  assign probe_valid      = probe_valid_q;
  assign probe_index      = probe_index_q;
  assign probe_pending    = pending_q[probe_index_q];
  assign probe_slot       = probe_key.slot;
  assign probe_psn        = probe_key.psn;
  assign probe_end        = probe_key.end_psn;
  assign probe_atomic     = probe_key.atomic;
  assign probe_ring_index = probe_key.ring_index;
  assign probe_counted    = probe_key.counted;
  assign probe_indexed    = probe_key.indexed;
  assign probe_position   = probe_key.position;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("nr_rdat_intake queue full");

  push_to_free_index :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !pending_q[push_entry.index])
  else $error("nr_rdat_intake entry pushed over one still queued");

  patch_in_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_valid |-> probe_valid_q && !push_valid && pending_q[patch_entry.index] &&
      patch_entry.index == probe_index_q)
  else $error("nr_rdat_intake rewrite of an entry not waiting");

  restart_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_valid |-> probe_valid_q && !push_valid && !patch_valid)
  else $error("nr_rdat_intake restart outside the probe cycle");

  rewind_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      rewind |-> (IndexW + 1)'(order_read_q - rewind_position) <= (IndexW + 1)'(Entries))
  else $error("nr_rdat_intake head returned past the entries taken");

  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid_q)
  else $error("nr_rdat_intake pop without a head");

  // The order position of a rewritten entry is where it was queued
  rewrite_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_valid || restart_valid |->
      (IndexW + 1)'(order_write_q - patch_entry.position - 1'b1) < (IndexW + 1)'(Entries) &&
      order_q[patch_entry.position[IndexW-1:0]] == patch_entry.index)
  else $error("nr_rdat_intake rewrite carries another entry's order position");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
