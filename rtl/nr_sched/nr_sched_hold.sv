// =============================================================================
// nr_sched_hold.sv
// Slot phases and scheduler hold bits
// =============================================================================

module nr_sched_hold
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots  = 2048,
    parameter int unsigned FifoDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Update pipeline: phase read and write of its second stage
    input  logic            update_valid,
    input  nr_slot_t        update_slot,
    output nr_sched_phase_e update_phase,
    input  logic            update_we,
    input  nr_sched_phase_e update_new,
    input  logic            update_tracked,

    // Grant side: popped slots become granted, settled ones go back
    input logic     popped_valid,
    input nr_slot_t popped_slot,
    input logic     settled_valid,
    input nr_slot_t settled_slot,
    input logic     settled_queued,

    // Events held from their handshake until they leave the input queues
    input logic     lookup_in_valid,
    input nr_slot_t lookup_in_slot,
    input logic     lookup_in_hit,
    input logic     lookup_out,
    input logic     op_in_valid,
    input nr_slot_t op_in_slot,
    input logic     op_in_fill,
    input logic     op_out,

    output logic [NumSlots-1:0] hold
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned TrackW = $clog2(FifoDepth);

  typedef struct packed {
    logic     valid;
    nr_slot_t slot;
  } track_t;

  function automatic logic [SlotIdxW-1:0] slot_index(nr_slot_t slot);
    return SlotIdxW'(slot);
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  nr_sched_phase_e [NumSlots-1:0] phase_q;
  logic            [NumSlots-1:0] busy_q;
  nr_sched_phase_e                settled_phase;

  assign update_phase  = phase_q[slot_index(update_slot)];
  assign settled_phase = settled_queued ? PHASE_QUEUED : PHASE_IDLE;

  // The update pipeline never writes a queued slot and the grant side only
  // writes slots it popped, so the writers never meet on one slot. The
  // update pipeline still takes priority. Each writer touches one slot, and
  // a flop per slot keeps whether its phase is other than idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '{default: PHASE_IDLE};
      busy_q  <= '0;
    end else begin
      if (settled_valid) begin
        phase_q[slot_index(settled_slot)] <= settled_phase;
        busy_q[slot_index(settled_slot)]  <= settled_queued;
      end
      if (popped_valid) begin
        phase_q[slot_index(popped_slot)] <= PHASE_GRANTED;
        busy_q[slot_index(popped_slot)]  <= 1'b1;
      end
      if (update_we) begin
        phase_q[slot_index(update_slot)] <= update_new;
        busy_q[slot_index(update_slot)]  <= update_new != PHASE_IDLE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events in the input queues
  // ---------------------------------------------------------------------------

  // A doorbell hit or a fill holds its slot from the handshake that brought
  // it in until its event has passed the update pipeline, because the phase
  // only changes there. The queued slots are tracked beside the two FIFOs.
  track_t [FifoDepth-1:0] lookup_track_q;
  track_t [FifoDepth-1:0] op_track_q;
  logic   [   TrackW-1:0] lookup_in_q;
  logic   [   TrackW-1:0] lookup_out_q;
  logic   [   TrackW-1:0] op_in_q;
  logic   [   TrackW-1:0] op_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_track_q <= '0;
      op_track_q     <= '0;
      lookup_in_q    <= '0;
      lookup_out_q   <= '0;
      op_in_q        <= '0;
      op_out_q       <= '0;
    end else begin
      if (lookup_in_valid) begin
        lookup_track_q[lookup_in_q].valid <= lookup_in_hit;
        lookup_track_q[lookup_in_q].slot  <= lookup_in_slot;
        lookup_in_q                       <= lookup_in_q + 1'b1;
      end
      if (lookup_out) begin
        lookup_track_q[lookup_out_q].valid <= 1'b0;
        lookup_out_q                       <= lookup_out_q + 1'b1;
      end
      if (op_in_valid) begin
        op_track_q[op_in_q].valid <= op_in_fill;
        op_track_q[op_in_q].slot  <= op_in_slot;
        op_in_q                   <= op_in_q + 1'b1;
      end
      if (op_out) begin
        op_track_q[op_out_q].valid <= 1'b0;
        op_out_q                   <= op_out_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------

  // Tracked slots are kept in one flop per slot rather than decoded from
  // every tracker entry each cycle, which cost nine 2,048-way decoders. A
  // bit is set by the handshake and cleared when its event leaves the update
  // pipeline, unless another tracked event of the slot is still queued. A
  // set wins over a clear of the same slot.
  logic [NumSlots-1:0] tracked_q;
  logic                update_again;

  always_comb begin
    update_again = 1'b0;
    for (int i = 0; i < FifoDepth; i++) begin
      if (lookup_track_q[i].valid && lookup_track_q[i].slot == update_slot) begin
        update_again = 1'b1;
      end
      if (op_track_q[i].valid && op_track_q[i].slot == update_slot) begin
        update_again = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= '0;
    end else begin
      if (update_valid && update_tracked && !update_again) begin
        tracked_q[slot_index(update_slot)] <= 1'b0;
      end
      if (lookup_in_valid && lookup_in_hit) begin
        tracked_q[slot_index(lookup_in_slot)] <= 1'b1;
      end
      if (op_in_valid && op_in_fill) begin
        tracked_q[slot_index(op_in_slot)] <= 1'b1;
      end
    end
  end

  assign hold = busy_q | tracked_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  update_apart_from_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_we && popped_valid |-> update_slot != popped_slot)
  else $error("nr_sched_hold update and pop write the phase of one slot");

  update_apart_from_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_we && settled_valid |-> update_slot != settled_slot)
  else $error("nr_sched_hold update and settle write the phase of one slot");

  pop_of_queued :
  assert property (@(posedge clk) disable iff (!rst_n) popped_valid |-> phase_q[slot_index(
      popped_slot
  )] == PHASE_QUEUED)
  else $error("nr_sched_hold popped slot %0d that was not queued", popped_slot);

  settle_of_granted :
  assert property (@(posedge clk) disable iff (!rst_n) settled_valid |-> phase_q[slot_index(
      settled_slot
  )] == PHASE_GRANTED)
  else $error("nr_sched_hold settled slot %0d that was not popped", settled_slot);

  busy_matches_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_q[slot_index(update_slot)] == (phase_q[slot_index(update_slot)] != PHASE_IDLE))
  else $error("nr_sched_hold busy flag of slot %0d out of step with its phase", update_slot);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
