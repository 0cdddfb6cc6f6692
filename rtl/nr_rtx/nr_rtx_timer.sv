// =============================================================================
// nr_rtx_timer.sv
// Timer request queue, stale expiry filter and ACK expiry hold
// =============================================================================

module nr_rtx_timer
  import nr_pkg::*;
#(
    parameter type         tmr_req_t    = nr_tmr_req_t,
    parameter type         tmr_expiry_t = nr_tmr_expiry_t,
    parameter int unsigned Depth        = 8,
    parameter int unsigned HoldDepth    = 16
) (
    input logic clk,
    input logic rst_n,

    // Requests from the tracker pipeline, room checked by the caller
    input  logic                           push_valid,
    input  tmr_req_t                       push_data,
    output logic     [$clog2(Depth+1)-1:0] count,

    // Requests to nr_tmr
    output logic     tmr_req_valid,
    input  logic     tmr_req_ready,
    output tmr_req_t tmr_req,

    // Expiries from nr_tmr
    input  logic        tmr_expiry_valid,
    output logic        tmr_expiry_ready,
    input  tmr_expiry_t tmr_expiry,

    // Expiry at the head of the queue, marked when a later request overtook it
    output logic        expiry_valid,
    input  logic        expiry_pop,
    output tmr_expiry_t expiry,
    output logic        expiry_stale,

    // Answers stored by nr_pkt and answers that left the answer path
    input nr_answer_count_t answers_stored,
    input nr_answer_count_t answers_left
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PointerW = $clog2(Depth);
  localparam int unsigned ExpiryDepth = 2;
  localparam int unsigned HoldPointerW = $clog2(HoldDepth);
  localparam int unsigned HoldCountW = $clog2(HoldDepth + 1);

  // Only the slot and kind of a request name its timer.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic same_timer(tmr_req_t request, tmr_expiry_t fired);
    return request.slot == fired.slot && request.kind == fired.kind;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Staged request and merge
  // ---------------------------------------------------------------------------

  // A push is held one cycle and compared with the queued requests from
  // flops. An arm whose timer has only arms of the same code queued is
  // merged into them. The queued arm reaches nr_tmr no earlier than the
  // merged one would have, so the deadline it sets is never earlier than
  // the later event asks for, and never later than a separate request.
  logic                       stage_valid_q;
  tmr_req_t                   stage_q;
  tmr_expiry_t                stage_timer;
  logic        [   Depth-1:0] stage_same;
  logic        [   Depth-1:0] stage_other;
  logic                       stage_merge;
  logic                       enqueue;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  tmr_req_t    [   Depth-1:0] req_q;
  logic        [   Depth-1:0] req_live_q;
  logic        [PointerW-1:0] req_head_q;
  logic        [PointerW-1:0] req_tail_q;
  logic        [  CountW-1:0] req_count_q;
  logic                       req_fire;

  assign tmr_req_valid = req_count_q != '0;
  assign tmr_req       = req_q[req_head_q];
  assign req_fire      = tmr_req_valid && tmr_req_ready;
  assign count         = req_count_q + CountW'(stage_valid_q);

  always_comb begin
    stage_timer      = '0;
    stage_timer.slot = stage_q.slot;
    stage_timer.kind = stage_q.kind;
  end

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      stage_same[index] = req_live_q[index] && same_timer(req_q[index], stage_timer) &&
          !req_q[index].cancel && req_q[index].code == stage_q.code;
      stage_other[index] = req_live_q[index] && same_timer(req_q[index], stage_timer) &&
          !stage_same[index];
    end
  end

  assign stage_merge = !stage_q.cancel && (|stage_same) && !(|stage_other);
  assign enqueue     = stage_valid_q && !stage_merge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
      req_live_q    <= '0;
      req_head_q    <= '0;
      req_tail_q    <= '0;
      req_count_q   <= '0;
    end else begin
      stage_valid_q <= push_valid;
      if (push_valid) begin
        stage_q <= push_data;
      end
      if (enqueue) begin
        req_live_q[req_tail_q] <= 1'b1;
        req_tail_q <= (32'(req_tail_q) == Depth - 1) ? '0 : req_tail_q + 1'b1;
      end
      if (req_fire) begin
        req_live_q[req_head_q] <= 1'b0;
        req_head_q <= (32'(req_head_q) == Depth - 1) ? '0 : req_head_q + 1'b1;
      end
      req_count_q <= req_count_q + CountW'(enqueue) - CountW'(req_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue) begin
      req_q[req_tail_q] <= stage_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Staleness of an arriving expiry
  // ---------------------------------------------------------------------------

  // An expiry is stale when a request for its timer was pushed before it
  // arrived and reached nr_tmr no earlier than the cycle it was offered. The
  // staged request counts as queued.
  // nr_tmr withdraws expiries it fired before it accepted a request, except
  // the one it is already offering.
  logic [Depth-1:0] queued_match;
  logic             offered_stale_q;
  logic             arrival_stale;
  logic             expiry_fire;

  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      queued_match[index] = req_live_q[index] && same_timer(req_q[index], tmr_expiry);
    end
  end

  assign expiry_fire = tmr_expiry_valid && tmr_expiry_ready;
  assign arrival_stale = offered_stale_q || (|queued_match) || (push_valid && same_timer(
      push_data, tmr_expiry
  )) || (stage_valid_q && same_timer(
      stage_q, tmr_expiry
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_stale_q <= 1'b0;
    end else if (expiry_fire || !tmr_expiry_valid) begin
      offered_stale_q <= 1'b0;
    end else if (arrival_stale) begin
      offered_stale_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RNR expiry queue
  // ---------------------------------------------------------------------------

  // Entry 0 is the head. A request pushed while an expiry of the same timer
  // waits here marks it, because that request supersedes the arm it fired for.
  tmr_expiry_t [ExpiryDepth-1:0] exp_q;
  logic        [ExpiryDepth-1:0] exp_valid_q;
  logic        [ExpiryDepth-1:0] exp_stale_q;
  logic        [ExpiryDepth-1:0] exp_marked;
  logic                          ready_q;
  logic                          rnr_fire;
  logic                          head_pop;
  logic        [            1:0] occupancy_next;
  logic                          pick_hold;
  logic                          hold_due_q;
  logic                          hold_pop;
  logic        [ HoldCountW-1:0] hold_count_next;

  assign rnr_fire = expiry_fire && tmr_expiry.kind == TMR_RNR;
  assign head_pop = exp_valid_q[0] && expiry_pop && !pick_hold;
  assign tmr_expiry_ready = ready_q;

  assign occupancy_next = 2'(exp_valid_q[0]) + 2'(exp_valid_q[1]) - 2'(head_pop) + 2'(rnr_fire);

  always_comb begin
    for (int unsigned index = 0; index < ExpiryDepth; index++) begin
      exp_marked[index] = exp_stale_q[index] || (push_valid && same_timer(push_data, exp_q[index]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_q       <= '0;
      exp_valid_q <= '0;
      exp_stale_q <= '0;
      ready_q     <= 1'b0;
    end else begin
      if (head_pop) begin
        exp_q[0]       <= exp_q[1];
        exp_valid_q[0] <= exp_valid_q[1];
        exp_stale_q[0] <= exp_marked[1];
        exp_valid_q[1] <= 1'b0;
        exp_stale_q[1] <= 1'b0;
        if (rnr_fire) begin
          if (exp_valid_q[1]) begin
            exp_q[1]       <= tmr_expiry;
            exp_valid_q[1] <= 1'b1;
            exp_stale_q[1] <= arrival_stale;
          end else begin
            exp_q[0]       <= tmr_expiry;
            exp_valid_q[0] <= 1'b1;
            exp_stale_q[0] <= arrival_stale;
          end
        end
      end else begin
        exp_stale_q <= exp_marked;
        if (rnr_fire && !exp_valid_q[0]) begin
          exp_q[0]       <= tmr_expiry;
          exp_valid_q[0] <= 1'b1;
          exp_stale_q[0] <= arrival_stale;
        end else if (rnr_fire) begin
          exp_q[1]       <= tmr_expiry;
          exp_valid_q[1] <= 1'b1;
          exp_stale_q[1] <= arrival_stale;
        end
      end
      ready_q <= occupancy_next < 2'(ExpiryDepth) && 32'(hold_count_next) < HoldDepth;
    end
  end

  // ---------------------------------------------------------------------------
  // ACK expiry hold
  // ---------------------------------------------------------------------------

  // An ACK expiry takes the count of stored answers as its mark and waits
  // until as many answers have left the answer path. The answers waiting
  // when it arrived are then acted on ahead of it and count as progress.
  // Marks grow in arrival order, so only the head is compared. A stale
  // expiry needs no wait. A full hold stops taking expiries from nr_tmr,
  // which still takes arms and cancels meanwhile.
  tmr_expiry_t      [   HoldDepth-1:0] hold_q;
  nr_answer_count_t [   HoldDepth-1:0] hold_mark_q;
  logic             [   HoldDepth-1:0] hold_live_q;
  logic             [   HoldDepth-1:0] hold_stale_q;
  logic             [HoldPointerW-1:0] hold_head_q;
  logic             [HoldPointerW-1:0] hold_tail_q;
  logic             [  HoldCountW-1:0] hold_count_q;
  logic                                hold_push;
  nr_answer_count_t                    hold_ahead;

  assign hold_push       = expiry_fire && tmr_expiry.kind == TMR_ACK;
  assign hold_pop        = hold_due_q && expiry_pop && pick_hold;
  assign hold_count_next = hold_count_q + HoldCountW'(hold_push) - HoldCountW'(hold_pop);

  // Serial compare, the path holds far fewer answers than half the range
  assign hold_ahead      = answers_left - hold_mark_q[hold_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_live_q  <= '0;
      hold_stale_q <= '0;
      hold_head_q  <= '0;
      hold_tail_q  <= '0;
      hold_count_q <= '0;
      hold_due_q   <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < HoldDepth; index++) begin
        if (hold_live_q[index] && push_valid && same_timer(push_data, hold_q[index])) begin
          hold_stale_q[index] <= 1'b1;
        end
      end
      if (hold_push) begin
        hold_live_q[hold_tail_q] <= 1'b1;
        hold_stale_q[hold_tail_q] <= arrival_stale;
        hold_tail_q <= (32'(hold_tail_q) == HoldDepth - 1) ? '0 : hold_tail_q + 1'b1;
      end
      if (hold_pop) begin
        hold_live_q[hold_head_q] <= 1'b0;
        hold_head_q <= (32'(hold_head_q) == HoldDepth - 1) ? '0 : hold_head_q + 1'b1;
      end
      hold_count_q <= hold_count_next;

      // The next head is compared one cycle after a pop
      hold_due_q <= !hold_pop && hold_live_q[hold_head_q] &&
          (hold_stale_q[hold_head_q] || !hold_ahead[ANSWER_COUNT_W-1]);
    end
  end

  always_ff @(posedge clk) begin
    if (hold_push) begin
      hold_q[hold_tail_q]      <= tmr_expiry;
      hold_mark_q[hold_tail_q] <= answers_stored;
    end
  end

  // ---------------------------------------------------------------------------
  // Expiry head
  // ---------------------------------------------------------------------------

  // The tracker keeps an issued expiry at the head until it commits, so the
  // queue chosen for an offered head is kept until that head is popped.
  // RNR expiries go first.
  logic pick_lock_q;
  logic pick_hold_q;

  assign pick_hold    = pick_lock_q ? pick_hold_q : !exp_valid_q[0];
  assign expiry_valid = pick_hold ? hold_due_q : exp_valid_q[0];
  assign expiry       = pick_hold ? hold_q[hold_head_q] : exp_q[0];
  assign expiry_stale = pick_hold ? hold_stale_q[hold_head_q] : exp_stale_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_lock_q <= 1'b0;
      pick_hold_q <= 1'b0;
    end else if (expiry_valid && expiry_pop) begin
      pick_lock_q <= 1'b0;
    end else if (expiry_valid) begin
      pick_lock_q <= 1'b1;
      pick_hold_q <= pick_hold;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  req_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) enqueue |-> 32'(req_count_q) < Depth)
  else $error("nr_rtx_timer request queue overflow");

  req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_req_valid && !tmr_req_ready |=> tmr_req_valid && $stable(
      tmr_req
  ))
  else $error("nr_rtx_timer request changed under stall");

  expiry_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rnr_fire |-> !exp_valid_q[1] || head_pop)
  else $error("nr_rtx_timer expiry queue overflow");

  hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_push |-> 32'(hold_count_q) < HoldDepth || hold_pop)
  else $error("nr_rtx_timer ACK expiry hold overflow");

  hold_live_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      hold_live_q
  ) == int'(hold_count_q))
  else $error("nr_rtx_timer ACK expiry hold entries disagree with the count");

  hold_due_kept :
  assert property (@(posedge clk) disable iff (!rst_n) hold_due_q && !hold_pop |=> hold_due_q)
  else $error("nr_rtx_timer ACK expiry released and then held again");

  head_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      expiry_valid && !expiry_pop |=> expiry_valid && $stable(
      expiry
  ))
  else $error("nr_rtx_timer expiry head changed before its pop");

  ack_expiries_held :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid_q[0] |-> exp_q[0].kind == TMR_RNR)
  else $error("nr_rtx_timer ACK expiry in the RNR queue");

  expiry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid_q[1] |-> exp_valid_q[0])
  else $error("nr_rtx_timer expiry queue has a hole");

  live_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(req_live_q) == int'(req_count_q))
  else $error("nr_rtx_timer live entries disagree with the count");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
