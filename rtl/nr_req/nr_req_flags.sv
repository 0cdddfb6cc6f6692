// =============================================================================
// nr_req_flags.sv
// Requester per-slot grant, request and message flags
// =============================================================================

module nr_req_flags
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter int unsigned NumSlots  = 2048,
    parameter int unsigned CountW    = 4,
    parameter int unsigned ReqCountW = 4
) (
    input logic clk,
    input logic rst_n,

    // Grant taken from nr_sched
    input logic     grant_accept,
    input nr_slot_t grant_slot,

    // Changes from the second stage of the slice pipeline
    input logic     p1_valid,
    input nr_slot_t p1_slot,
    input logic     return_p1,
    input logic     clear_granted_p1,
    input logic     set_active_p1,
    input logic     issue_p1,
    input logic     issue_ordered_p1,
    input logic     refuse_done_p1,
    input logic     set_restarting_p1,
    input logic     clear_restarting_p1,
    input logic     set_rnr_wait_p1,
    input logic     clear_rnr_wait_p1,

    // Changes from the record responses and the request lane
    input logic     clear_granted_h,
    input logic     taken_h,
    input logic     refuse_first_h,
    input nr_slot_t slot_h,
    input logic     msg_inc,
    input nr_slot_t msg_inc_slot,
    input logic     msg_dec,
    input nr_slot_t msg_dec_slot,

    // Flags read by the slice pipeline and the record responses
    output logic [NumSlots-1:0]                req_idle,
    output logic [NumSlots-1:0][ReqCountW-1:0] req_count,
    output logic [NumSlots-1:0]                req_ordered,
    output logic [NumSlots-1:0]                req_refused,
    output logic [NumSlots-1:0]                req_run,
    output logic [NumSlots-1:0][   CountW-1:0] msg_count,
    output logic                               live_at_p1,
    output logic                               restarting_at_p1,
    output logic [NumSlots-1:0]                restarting,
    output logic                               rnr_wait_at_p1,
    output logic [  CountW-1:0]                msg_count_at_p1,

    output logic [NumSlots-1:0] hold
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  function automatic logic [SlotIdxW-1:0] slot_index(nr_slot_t slot);
    return SlotIdxW'(slot);
  endfunction

  logic [NumSlots-1:0]                granted_q;
  logic [NumSlots-1:0]                active_q;
  logic [NumSlots-1:0][ReqCountW-1:0] req_count_q;
  logic [NumSlots-1:0]                ordered_q;
  logic [NumSlots-1:0]                refused_q;
  logic [NumSlots-1:0]                run_q;
  logic [NumSlots-1:0]                restarting_q;
  logic [NumSlots-1:0]                rnr_wait_q;
  logic [NumSlots-1:0][   CountW-1:0] msg_count_q;

  assign req_count        = req_count_q;
  assign req_ordered      = ordered_q;
  assign req_refused      = refused_q;
  assign req_run          = run_q;
  assign msg_count        = msg_count_q;
  assign live_at_p1       = active_q[slot_index(p1_slot)];
  assign restarting_at_p1 = restarting_q[slot_index(p1_slot)];
  assign restarting       = restarting_q;
  assign rnr_wait_at_p1   = rnr_wait_q[slot_index(p1_slot)];
  assign msg_count_at_p1  = msg_count_q[slot_index(p1_slot)];

  // ---------------------------------------------------------------------------
  // Change sources
  // ---------------------------------------------------------------------------

  logic                 issue;
  logic                 issue_taken_same;
  logic [ReqCountW-1:0] issue_count_next;
  logic [ReqCountW-1:0] taken_count_next;
  logic                 msg_same;

  assign issue = issue_p1 && p1_valid;
  assign issue_taken_same = issue && taken_h && slot_index(p1_slot) == slot_index(slot_h);

  // Counts after this cycle at the two slots that can change
  assign issue_count_next = req_count_q[slot_index(p1_slot)] + 1'b1 - ReqCountW'(issue_taken_same);
  assign taken_count_next = req_count_q[slot_index(slot_h)] - 1'b1 + ReqCountW'(issue_taken_same);

  assign msg_same = msg_inc && msg_dec && slot_index(msg_inc_slot) == slot_index(msg_dec_slot);

  // ---------------------------------------------------------------------------
  // Flag updates
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q    <= '0;
      active_q     <= '0;
      req_count_q  <= '0;
      ordered_q    <= '0;
      refused_q    <= '0;
      run_q        <= '0;
      restarting_q <= '0;
      rnr_wait_q   <= '0;
      for (int s = 0; s < NumSlots; s++) begin
        msg_count_q[s] <= '0;
      end
    end else begin
      // Grant, set over clear
      if (clear_granted_p1) begin
        granted_q[slot_index(p1_slot)] <= 1'b0;
      end
      if (clear_granted_h) begin
        granted_q[slot_index(slot_h)] <= 1'b0;
      end
      if (grant_accept) begin
        granted_q[slot_index(grant_slot)] <= 1'b1;
      end

      // Live grant, set over clear
      if (clear_granted_p1) begin
        active_q[slot_index(p1_slot)] <= 1'b0;
      end
      if (clear_granted_h) begin
        active_q[slot_index(slot_h)] <= 1'b0;
      end
      // A grant returned by the event that accepted it is not live
      if (set_active_p1 && !clear_granted_p1) begin
        active_q[slot_index(p1_slot)] <= 1'b1;
      end

      // Record requests in flight, ordered set over drain clear. A Read or
      // Atomic in flight keeps the slot's next request back until the count
      // drains. Only the two slots whose count can change are checked for a
      // drain, because an ordered slot always has a request in flight.
      if (taken_h) begin
        req_count_q[slot_index(slot_h)] <= taken_count_next;
        if (taken_count_next == '0) begin
          ordered_q[slot_index(slot_h)] <= 1'b0;
        end
      end
      if (issue) begin
        req_count_q[slot_index(p1_slot)] <= issue_count_next;
        if (issue_ordered_p1) begin
          ordered_q[slot_index(p1_slot)] <= 1'b1;
        end else if (issue_count_next == '0) begin
          ordered_q[slot_index(p1_slot)] <= 1'b0;
        end
      end

      // First refusal of a run over rollback clear
      if (refuse_done_p1 && p1_valid) begin
        refused_q[slot_index(p1_slot)] <= 1'b0;
      end
      if (refuse_first_h) begin
        refused_q[slot_index(slot_h)] <= 1'b1;
        run_q[slot_index(slot_h)]     <= !run_q[slot_index(slot_h)];
      end

      // Restart and RNR wait, set over clear
      if (set_restarting_p1) begin
        restarting_q[slot_index(p1_slot)] <= 1'b1;
      end else if (clear_restarting_p1) begin
        restarting_q[slot_index(p1_slot)] <= 1'b0;
      end
      if (set_rnr_wait_p1) begin
        rnr_wait_q[slot_index(p1_slot)] <= 1'b1;
      end else if (clear_rnr_wait_p1) begin
        rnr_wait_q[slot_index(p1_slot)] <= 1'b0;
      end

      // Messages, increment and decrement of one slot cancel
      if (msg_inc && !msg_same) begin
        msg_count_q[slot_index(msg_inc_slot)] <= msg_count_q[slot_index(msg_inc_slot)] + 1'b1;
      end
      if (msg_dec && !msg_same) begin
        msg_count_q[slot_index(msg_dec_slot)] <= msg_count_q[slot_index(msg_dec_slot)] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Idle and hold
  // ---------------------------------------------------------------------------

  logic [NumSlots-1:0] req_busy;
  logic [NumSlots-1:0] msg_busy;

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    assign req_busy[s] = req_count_q[s] != '0;
    assign msg_busy[s] = msg_count_q[s] != '0;
  end

  assign req_idle = ~req_busy & ~refused_q;
  assign hold     = granted_q | ~req_idle | restarting_q | rnr_wait_q | msg_busy;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_grant_per_qp :
  assert property (@(posedge clk) disable iff (!rst_n) grant_accept |-> !granted_q[slot_index(
      grant_slot
  )])
  else $error("nr_req_flags second grant for slot %0d", grant_slot);

  requests_within_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_p1 && p1_valid |-> 32'(req_count_q[slot_index(
      p1_slot
  )]) < ReqPerSlot)
  else $error("nr_req_flags too many record requests for slot %0d", p1_slot);

  request_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) taken_h |-> req_count_q[slot_index(
      slot_h
  )] != '0)
  else $error("nr_req_flags record response for slot %0d with none in flight", slot_h);

  one_refusal_per_run :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_first_h |-> !refused_q[slot_index(
      slot_h
  )])
  else $error("nr_req_flags second refusal of slot %0d before its rollback", slot_h);

  message_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) msg_inc |-> msg_count_q[slot_index(
      msg_inc_slot
  )] != '1)
  else $error("nr_req_flags message count overflow");

  message_count_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) msg_dec |-> msg_count_q[slot_index(
      msg_dec_slot
  )] != '0 || msg_inc)
  else $error("nr_req_flags message count underflow");

  return_of_accepted_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (return_p1 |-> granted_q[slot_index(
      p1_slot
  )]) and(clear_granted_h |-> granted_q[slot_index(
      slot_h
  )]))
  else $error("nr_req_flags grant return for a slot with no grant");

  one_return_per_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      return_p1 && clear_granted_h |-> slot_h != p1_slot)
  else $error("nr_req_flags two returns for the grant of slot %0d", slot_h);


  live_grant_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) p1_valid && active_q[slot_index(
      p1_slot
  )] |-> granted_q[slot_index(
      p1_slot
  )])
  else $error("nr_req_flags live grant on slot %0d with no grant accepted", p1_slot);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
