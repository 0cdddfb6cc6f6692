// =============================================================================
// nr_rdat_replay.sv
// Duplicate Atomic ring reads and replay values
// =============================================================================

module nr_rdat_replay
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    // Every pool allocation, and the slots holding a new Read or Atomic
    input logic                                    alloc_valid,
    input nr_slot_t                                alloc_slot,
    input logic     [$clog2(Cfg.rdat_entries)-1:0] alloc_index,
    input logic                                    alloc_ring,
    input logic     [           Cfg.num_slots-1:0] ring_held,

    // Slot of a duplicate Atomic entering execution
    input logic     find_valid,
    input nr_slot_t find_slot,

    // Duplicate Atomic taking its pool entry at alloc_index
    input  logic           push_valid,
    output logic           push_ready,
    input  nr_slot_t       push_slot,
    input  nr_qpn_t        push_qpn,
    input  nr_psn_t        push_psn,
    input  logic     [3:0] push_head,
    input  logic     [4:0] push_count,

    // Pool entries freed, in allocation order
    input logic                                free_valid,
    input logic [$clog2(Cfg.rdat_entries)-1:0] free_index,

    // Ring search
    output logic           lookup_valid,
    output nr_qpn_t        lookup_qpn,
    output nr_psn_t        lookup_psn,
    output logic    [ 3:0] lookup_head,
    output logic    [ 4:0] lookup_count,
    input  logic           lookup_done,
    input  logic           lookup_found,
    input  logic    [63:0] lookup_value,

    // Replay at the head of the pool
    input  logic                                head_valid,
    input  logic [$clog2(Cfg.rdat_entries)-1:0] head_index,
    output logic                                value_valid,
    output logic                                value_found,
    output logic [                        63:0] value
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned PoolEntries = Cfg.rdat_entries;
  localparam int unsigned PoolIndexW = $clog2(PoolEntries);
  localparam int unsigned EntryW = (Depth > 1) ? $clog2(Depth) : 1;

  typedef struct packed {
    logic [PoolIndexW-1:0] pool;
    logic [PoolIndexW-1:0] barrier;
    nr_slot_t              slot;
    nr_qpn_t               qpn;
    nr_psn_t               psn;
    logic [3:0]            head;
    logic [4:0]            count;
  } nr_rdat_replay_t;

  // ---------------------------------------------------------------------------
  // Last new Read or Atomic per slot
  // ---------------------------------------------------------------------------

  // Read when the duplicate enters execution. It is pushed one cycle later
  // at the earliest, from the RAM output, or later from the register.
  logic [PoolIndexW-1:0] last_ring;
  logic [PoolIndexW-1:0] last_ring_q;
  logic                  find_q;
  logic [PoolIndexW-1:0] barrier;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(PoolIndexW)
  ) u_last_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (alloc_valid && alloc_ring),
      .waddr(alloc_slot[SlotIndexW-1:0]),
      .wdata(alloc_index),
      .re   (find_valid),
      .raddr(find_slot[SlotIndexW-1:0]),
      .rdata(last_ring)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      find_q      <= 1'b0;
      last_ring_q <= '0;
    end else begin
      find_q <= find_valid;
      if (find_q) begin
        last_ring_q <= last_ring;
      end
    end
  end

  assign barrier = find_q ? last_ring : last_ring_q;

  // The slot's ring flag clears two cycles after the free of its last new
  // Read or Atomic, so frees in this cycle and the one before are checked
  // here. Outside that window a clear flag means nothing to wait for.
  logic                  free_valid_q;
  logic [PoolIndexW-1:0] free_index_q;
  logic                  push_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_valid_q <= 1'b0;
      free_index_q <= '0;
    end else begin
      free_valid_q <= free_valid;
      free_index_q <= free_index;
    end
  end

  assign push_wait = ring_held[push_slot[SlotIndexW-1:0]] &&
      !(free_valid && free_index == barrier) && !(free_valid_q && free_index_q == barrier);

  // ---------------------------------------------------------------------------
  // Pending replays
  // ---------------------------------------------------------------------------

  logic            [ Depth-1:0] valid_q;
  logic            [ Depth-1:0] wait_q;
  nr_rdat_replay_t [ Depth-1:0] table_q;
  logic            [EntryW-1:0] push_entry;
  logic                         push;
  nr_rdat_replay_t              push_item;
  logic                         active_q;
  logic            [EntryW-1:0] active_entry_q;
  logic            [ Depth-1:0] ready;
  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic            [ Depth-1:0] grant;
  // verilator lint_on UNUSEDSIGNAL
  logic            [EntryW-1:0] grant_index;
  logic                         start;

  always_comb begin
    push_ready = 1'b0;
    push_entry = '0;
    for (int i = Depth - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        push_ready = 1'b1;
        push_entry = EntryW'(i);
      end
    end
  end

  assign push = push_valid && push_ready;

  always_comb begin
    push_item         = '0;
    push_item.pool    = alloc_index;
    push_item.barrier = barrier;
    push_item.slot    = push_slot;
    push_item.qpn     = push_qpn;
    push_item.psn     = push_psn;
    push_item.head    = push_head;
    push_item.count   = push_count;
  end

  // A replay looks up the ring once the pool has freed its barrier entry,
  // which frees every earlier entry of the QP with it
  assign ready = valid_q & ~wait_q;
  assign start = !active_q && (ready != '0);

  nr_rr_arb #(
      .Width(Depth)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ready),
      .advance    (start),
      .grant      (grant),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= '0;
      wait_q         <= '0;
      active_q       <= 1'b0;
      active_entry_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (free_valid && free_index == table_q[i].barrier) begin
          wait_q[i] <= 1'b0;
        end
      end
      if (lookup_done) begin
        active_q                <= 1'b0;
        valid_q[active_entry_q] <= 1'b0;
      end
      if (start) begin
        active_q       <= 1'b1;
        active_entry_q <= grant_index;
      end
      if (push) begin
        valid_q[push_entry] <= 1'b1;
        wait_q[push_entry]  <= push_wait;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      table_q[push_entry] <= push_item;
    end
  end

  // The search fields stay still while the ring compares the beats
  always_ff @(posedge clk) begin
    if (start) begin
      lookup_qpn   <= table_q[grant_index].qpn;
      lookup_psn   <= table_q[grant_index].psn;
      lookup_head  <= table_q[grant_index].head;
      lookup_count <= table_q[grant_index].count;
    end
  end

  assign lookup_valid = active_q;

  // ---------------------------------------------------------------------------
  // Values by pool entry
  // ---------------------------------------------------------------------------

  // Found flags are kept in flops, so the value RAM fits the 64-bit macro
  // width
  logic [PoolEntries-1:0] arrived_q;
  logic [PoolEntries-1:0] found_q;
  logic [ PoolIndexW-1:0] write_index;
  logic                   read_ok_q;
  logic                   read_found_q;
  logic [ PoolIndexW-1:0] read_index_q;

  assign write_index = table_q[active_entry_q].pool;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
      found_q   <= '0;
    end else begin
      if (alloc_valid) begin
        arrived_q[alloc_index] <= 1'b0;
      end
      if (lookup_done) begin
        arrived_q[write_index] <= 1'b1;
        found_q[write_index]   <= lookup_found;
      end
    end
  end

  nr_ram_1r1w #(
      .Depth(PoolEntries),
      .Width(64)
  ) u_values (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (lookup_done),
      .waddr(write_index),
      .wdata(lookup_value),
      .re   (head_valid),
      .raddr(head_index),
      .rdata(value)
  );

  // A value is offered one cycle after a read of its entry that found it
  // written, so a write and a read of the same entry in one cycle are safe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ok_q    <= 1'b0;
      read_found_q <= 1'b0;
      read_index_q <= '0;
    end else begin
      read_ok_q    <= head_valid && arrived_q[head_index];
      read_found_q <= found_q[head_index];
      read_index_q <= head_index;
    end
  end

  assign value_valid = head_valid && read_ok_q && read_index_q == head_index;
  assign value_found = read_found_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Pool entries that a valid table entry names
  logic alloc_pending;
  logic write_pending;

  always_comb begin
    alloc_pending = 1'b0;
    write_pending = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && table_q[i].pool == alloc_index) begin
        alloc_pending = 1'b1;
      end
      if (valid_q[i] && i != int'(active_entry_q) && table_q[i].pool == write_index) begin
        write_pending = 1'b1;
      end
    end
  end

  // Ring reads checked against the slot's ring flag one cycle after they
  // start, unless the slot has taken a new Read or Atomic since the push
  logic     [Depth-1:0] later_q;
  logic                 check_q;
  nr_slot_t             check_slot_q;
  logic                 check_later_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      later_q       <= '0;
      check_q       <= 1'b0;
      check_slot_q  <= '0;
      check_later_q <= 1'b0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (alloc_valid && alloc_ring && alloc_slot == table_q[i].slot) begin
          later_q[i] <= 1'b1;
        end
      end
      if (push) begin
        later_q[push_entry] <= 1'b0;
      end
      check_q <= start;
      check_slot_q <= table_q[grant_index].slot;
      check_later_q <= later_q[grant_index] ||
          (alloc_valid && alloc_ring && alloc_slot == table_q[grant_index].slot);
    end
  end

  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("nr_rdat_replay duplicate pushed without room");

  push_not_ring :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> alloc_valid && !alloc_ring)
  else $error("nr_rdat_replay replay pushed without its own pool entry");

  alloc_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !alloc_pending)
  else $error("nr_rdat_replay pool entry reused while its replay waits");

  value_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_done |-> active_q && !arrived_q[write_index] && !write_pending &&
      !(alloc_valid && alloc_index == write_index))
  else $error("nr_rdat_replay value written twice or for a reused entry");

  lookup_after_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_q |-> !ring_held[check_slot_q[SlotIndexW-1:0]] || check_later_q)
  else $error("nr_rdat_replay ring read before the QP's ring writes were answered");

  lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid && !lookup_done |=> $stable(
      {lookup_qpn, lookup_psn, lookup_head, lookup_count}
  ))
  else $error("nr_rdat_replay ring search changed during the read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
