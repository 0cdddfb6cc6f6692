// =============================================================================
// nr_rtx_timer.sv
// Timer request queue and stale expiry filter
// =============================================================================

module nr_rtx_timer
  import nr_pkg::*;
#(
    parameter type         tmr_req_t    = nr_tmr_req_t,
    parameter type         tmr_expiry_t = nr_tmr_expiry_t,
    parameter int unsigned Depth        = 8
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
    output logic        expiry_stale
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PointerW = $clog2(Depth);
  localparam int unsigned ExpiryDepth = 2;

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
  // Expiry queue
  // ---------------------------------------------------------------------------

  // Entry 0 is the head. A request pushed while an expiry of the same timer
  // waits here marks it, because that request supersedes the arm it fired for.
  tmr_expiry_t [ExpiryDepth-1:0] exp_q;
  logic        [ExpiryDepth-1:0] exp_valid_q;
  logic        [ExpiryDepth-1:0] exp_stale_q;
  logic        [ExpiryDepth-1:0] exp_marked;
  logic                          ready_q;
  logic                          head_pop;
  logic        [            1:0] occupancy_next;

  assign head_pop = exp_valid_q[0] && expiry_pop;
  assign tmr_expiry_ready = ready_q;
  assign expiry_valid = exp_valid_q[0];
  assign expiry = exp_q[0];
  assign expiry_stale = exp_stale_q[0];

  assign occupancy_next = 2'(exp_valid_q[0]) + 2'(exp_valid_q[1]) - 2'(head_pop) + 2'(expiry_fire);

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
        if (expiry_fire) begin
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
        if (expiry_fire && !exp_valid_q[0]) begin
          exp_q[0]       <= tmr_expiry;
          exp_valid_q[0] <= 1'b1;
          exp_stale_q[0] <= arrival_stale;
        end else if (expiry_fire) begin
          exp_q[1]       <= tmr_expiry;
          exp_valid_q[1] <= 1'b1;
          exp_stale_q[1] <= arrival_stale;
        end
      end
      ready_q <= occupancy_next < 2'(ExpiryDepth);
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
  assert property (@(posedge clk) disable iff (!rst_n) expiry_fire |-> !exp_valid_q[1] || head_pop)
  else $error("nr_rtx_timer expiry queue overflow");

  expiry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) exp_valid_q[1] |-> exp_valid_q[0])
  else $error("nr_rtx_timer expiry queue has a hole");

  live_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(req_live_q) == int'(req_count_q))
  else $error("nr_rtx_timer live entries disagree with the count");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
