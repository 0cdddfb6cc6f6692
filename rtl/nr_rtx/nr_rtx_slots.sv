// =============================================================================
// nr_rtx_slots.sv
// Record flags, slot holds and record waiters
// =============================================================================

module nr_rtx_slots
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type wake_t = nr_wake_t,
    parameter int unsigned WaitDepth = 64
) (
    input logic clk,
    input logic rst_n,

    // Record flags, read for the head record in stage 2
    input  logic                               set_resp_done,
    input  logic [$clog2(Cfg.num_records)-1:0] resp_done_rec,
    input  logic                               set_error,
    input  logic [$clog2(Cfg.num_records)-1:0] error_rec,
    input  logic                               set_write_error,
    input  logic                               rec_pool_take,
    input  logic [$clog2(Cfg.num_records)-1:0] rec_pool_index,
    input  logic [$clog2(Cfg.num_records)-1:0] head_rec,
    output logic                               head_resp_done,
    output logic                               head_error,
    output logic                               head_write_error,

    // Holds
    input  logic                         s2_valid,
    input  nr_slot_t                     s2_slot,
    input  logic                         hold_next,
    input  logic                         alloc_head_valid,
    input  nr_slot_t                     alloc_slot,
    input  logic                         alloc_accept,
    input  nr_slot_t                     accept_slot,
    output logic     [Cfg.num_slots-1:0] hold,

    // Record waiters, woken through the wake queue
    input  logic  waiter_push,
    output logic  alloc_waiting,
    input  logic  rec_pool_valid,
    input  logic  wake_push,
    input  wake_t wake_data,
    input  logic  wake_room,
    output logic  wake_in_valid,
    output wake_t wake_in
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  function automatic logic [SlotIdxW-1:0] slot_idx(nr_slot_t slot);
    return slot[SlotIdxW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------

  logic     [NumRecords-1:0] resp_done_q;
  logic     [NumRecords-1:0] error_q;
  logic     [NumRecords-1:0] write_error_q;
  logic     [  NumSlots-1:0] hold_q;
  logic     [  NumSlots-1:0] waiting_q;
  logic                      waiter_push_ready;
  logic                      waiter_valid;
  nr_slot_t                  waiter_slot;
  logic                      waiter_pop;

  assign head_resp_done   = resp_done_q[head_rec];
  assign head_error       = error_q[head_rec];
  assign head_write_error = write_error_q[head_rec];
  assign alloc_waiting    = waiting_q[slot_idx(alloc_slot)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_done_q   <= '0;
      error_q       <= '0;
      write_error_q <= '0;
      hold_q        <= '0;
      waiting_q     <= '0;
    end else begin
      if (set_resp_done) begin
        resp_done_q[resp_done_rec] <= 1'b1;
      end
      if (rec_pool_take) begin
        resp_done_q[rec_pool_index]   <= 1'b0;
        error_q[rec_pool_index]       <= 1'b0;
        write_error_q[rec_pool_index] <= 1'b0;
      end
      if (set_error) begin
        error_q[error_rec] <= 1'b1;
      end
      if (set_write_error) begin
        write_error_q[error_rec] <= 1'b1;
      end
      if (s2_valid) begin
        hold_q[slot_idx(s2_slot)] <= hold_next;
      end
      if (waiter_push && waiter_push_ready) begin
        waiting_q[slot_idx(alloc_slot)] <= 1'b1;
      end
      if (waiter_pop) begin
        waiting_q[slot_idx(waiter_slot)] <= 1'b0;
      end
    end
  end

  // Hold from the cycle a record is accepted until the slot is idle
  always_comb begin
    hold = hold_q;
    if (alloc_head_valid) begin
      hold[slot_idx(alloc_slot)] = 1'b1;
    end
    if (alloc_accept) begin
      hold[slot_idx(accept_slot)] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Record waiters
  // ---------------------------------------------------------------------------

  nr_fifo #(
      .T    (nr_slot_t),
      .Depth(WaitDepth)
  ) u_waiter_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(waiter_push && waiter_push_ready),
      .push_ready(waiter_push_ready),
      .push_data (alloc_slot),
      .pop_valid (waiter_valid),
      .pop_ready (waiter_pop),
      .pop_data  (waiter_slot),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A waiter is woken when a record is free, in a cycle stage 2 leaves the
  // wake queue alone.
  assign waiter_pop    = waiter_valid && rec_pool_valid && !wake_push && wake_room;
  assign wake_in_valid = wake_push || waiter_pop;

  always_comb begin
    wake_in = wake_data;
    if (!wake_push) begin
      wake_in        = '0;
      wake_in.slot   = waiter_slot;
      wake_in.reason = WAKE_RECORD;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  waiter_room :
  assert property (@(posedge clk) disable iff (!rst_n) waiter_push |-> waiter_push_ready)
  else $error("nr_rtx_slots record waiter queue overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
