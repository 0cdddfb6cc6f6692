// =============================================================================
// nr_ctx_view.sv
// Lookup view of one set, read to decision
// =============================================================================

module nr_ctx_view
  import nr_pkg::*;
  import nr_ctx_pkg::*;
#(
    parameter type         row_t    = logic,
    parameter int unsigned Ways     = 8,
    parameter int unsigned NumSets  = 256,
    parameter int unsigned Misses   = 16,
    parameter int unsigned Tracks   = 20,
    parameter int unsigned Pins     = 4,
    parameter int unsigned NumSlots = 2048
) (
    input logic clk,
    input logic rst_n,

    // Operation in the read stage and its row from the tag RAM
    input logic                  s1_advance,
    input nr_lqpn_t              s1_qpn,
    input row_t                  s1_ram_row,
    input logic     [Misses-1:0] s1_miss_match,
    input logic     [  Ways-1:0] s1_miss_pin,
    input logic     [  Ways-1:0] s1_miss_claim,

    // Pins: unit holds, hand-over windows toward the units, the command
    input logic     [NUM_HOLDERS-1:0][NumSlots-1:0] hold,
    input logic     [       Pins-1:0]               req_pin_valid,
    input nr_slot_t [       Pins-1:0]               req_pin_slot,
    input logic     [       Pins-1:0]               rsp_pin_valid,
    input nr_slot_t [       Pins-1:0]               rsp_pin_slot,
    input logic     [       Pins-1:0]               db_pin_valid,
    input nr_slot_t [       Pins-1:0]               db_pin_slot,
    input logic                                     cmd_pin_valid,
    input nr_slot_t                                 cmd_pin_slot,

    // Host writes in flight, for the poisoned QPNs
    input logic     [Tracks-1:0] track_valid,
    input logic     [Tracks-1:0] track_poison,
    input nr_lqpn_t [Tracks-1:0] track_qpn,

    // Operation in the decision stage, and the decision before it
    input logic                           s2_valid,
    input logic                           s2_fire,
    input nr_lqpn_t                       s2_qpn,
    input logic                           last_valid,
    input logic     [$clog2(NumSets)-1:0] last_set,
    input row_t                           last_row,
    input logic                           last_touched,
    input logic     [   $clog2(Ways)-1:0] last_way,
    input logic                           last_retag,
    input logic                           last_claim,
    input logic                           last_allocated,
    input logic     [ $clog2(Misses)-1:0] last_miss,
    input logic     [         Misses-1:0] miss_valid,

    // View for the decision
    output row_t                      row,
    output logic [          Ways-1:0] hit,
    output logic [          Ways-1:0] pins,
    output logic [          Ways-1:0] free_of_requester,
    output logic                      has_hit,
    output logic [  $clog2(Ways)-1:0] hit_way,
    output logic                      has_entry,
    output logic [$clog2(Misses)-1:0] entry,
    output logic                      has_victim,
    output logic [  $clog2(Ways)-1:0] victim,
    output logic                      requester_room,
    output logic                      poisoned,
    output logic                      after_same_qpn
);

  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned AgeW = Ways * (Ways - 1) / 2;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // True when way a was used less recently than way b
  function automatic logic older(logic [AgeW-1:0] age, int unsigned a, int unsigned b);
    if (a < b) begin
      return age[ctx_age_index(Ways, a, b)];
    end
    return !age[ctx_age_index(Ways, b, a)];
  endfunction

  function automatic logic [WayW-1:0] lowest_way(logic [Ways-1:0] ways);
    return WayW'(ctx_lowest(CTX_LOWEST_W'(ways)));
  endfunction

  function automatic logic [SetW-1:0] set_of_slot(nr_slot_t slot);
    return SetW'(slot >> WayW);
  endfunction

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------

  logic [       SetW-1:0] s1_set;
  logic [LQPN_W-SetW-1:0] s1_tag;
  row_t                   s1_row;
  logic [       Ways-1:0] s1_hit;
  logic [       Ways-1:0] s1_hold_any;
  logic [       Ways-1:0] s1_hold_requester;
  logic [       Ways-1:0] s1_window;
  logic [       Ways-1:0] s1_window_claim;
  logic [       Ways-1:0] s1_cmd_pin;
  logic                   s1_poisoned;

  assign s1_set = s1_qpn[SetW-1:0];
  assign s1_tag = s1_qpn[LQPN_W-1:SetW];
  assign s1_row = (last_valid && last_set == s1_set) ? last_row : s1_ram_row;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      s1_hit[way]            = s1_row.valid[way] && (s1_row.tag[way] == s1_tag);
      s1_hold_any[way]       = 1'b0;
      s1_hold_requester[way] = 1'b0;
      for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
        s1_hold_any[way] = s1_hold_any[way] || hold[unit][32'(s1_set)*Ways+way];
      end
      s1_hold_requester[way] = hold[HOLD_SCHED][32'(s1_set)*Ways+way] ||
          hold[HOLD_REQ][32'(s1_set)*Ways+way] || hold[HOLD_RTX][32'(s1_set)*Ways+way] ||
          hold[HOLD_TMR][32'(s1_set)*Ways+way];
    end
  end

  always_comb begin
    s1_window       = '0;
    s1_window_claim = '0;
    s1_cmd_pin      = '0;
    for (int pin = 0; pin < Pins; pin++) begin
      if (req_pin_valid[pin] && set_of_slot(req_pin_slot[pin]) == s1_set) begin
        s1_window[req_pin_slot[pin][WayW-1:0]] = 1'b1;
      end
      if (rsp_pin_valid[pin] && set_of_slot(rsp_pin_slot[pin]) == s1_set) begin
        s1_window[rsp_pin_slot[pin][WayW-1:0]]       = 1'b1;
        s1_window_claim[rsp_pin_slot[pin][WayW-1:0]] = 1'b1;
      end
      if (db_pin_valid[pin] && set_of_slot(db_pin_slot[pin]) == s1_set) begin
        s1_window[db_pin_slot[pin][WayW-1:0]]       = 1'b1;
        s1_window_claim[db_pin_slot[pin][WayW-1:0]] = 1'b1;
      end
    end
    if (cmd_pin_valid && set_of_slot(cmd_pin_slot) == s1_set) begin
      s1_cmd_pin[cmd_pin_slot[WayW-1:0]] = 1'b1;
    end
  end

  // A QPN whose writeback failed gets no new way until the victim is back
  always_comb begin
    s1_poisoned = 1'b0;
    for (int track = 0; track < Tracks; track++) begin
      if (track_valid[track] && track_poison[track] && track_qpn[track] == s1_qpn) begin
        s1_poisoned = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decision stage registers
  // ---------------------------------------------------------------------------

  row_t              s2_row_q;
  logic [  Ways-1:0] s2_hit_q;
  logic [  Ways-1:0] s2_pins_q;
  logic [  Ways-1:0] s2_free_of_requester_q;
  logic [Misses-1:0] s2_miss_match_q;
  logic              s2_after_write_q;
  logic              s2_same_set_q;
  logic              s2_same_qpn_q;
  logic              s2_poisoned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_row_q               <= '0;
      s2_hit_q               <= '0;
      s2_pins_q              <= '0;
      s2_free_of_requester_q <= '0;
      s2_miss_match_q        <= '0;
      s2_after_write_q       <= 1'b0;
      s2_same_set_q          <= 1'b0;
      s2_same_qpn_q          <= 1'b0;
      s2_poisoned_q          <= 1'b0;
    end else if (s1_advance) begin
      s2_row_q               <= s1_row;
      s2_hit_q               <= s1_hit;
      s2_pins_q              <= s1_hold_any | s1_miss_pin | s1_window | s1_cmd_pin;
      s2_free_of_requester_q <= ~(s1_hold_requester | s1_miss_claim | s1_window_claim);
      s2_miss_match_q        <= s1_miss_match;
      s2_after_write_q       <= s2_fire;
      s2_same_set_q          <= s2_valid && (s2_qpn[SetW-1:0] == s1_set);
      s2_same_qpn_q          <= s2_valid && (s2_qpn == s1_qpn);
      s2_poisoned_q          <= s1_poisoned;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision view
  // ---------------------------------------------------------------------------

  // The decision just before this one wrote its set after this lookup read
  // it. Its row, its way and its miss entry are folded in here.
  logic              predecessor;
  logic [Misses-1:0] match;
  logic [  Ways-1:0] eligible;
  logic [  Ways-1:0] lru_pick;

  assign predecessor    = s2_after_write_q && s2_same_set_q && last_touched;
  assign row            = (s2_after_write_q && s2_same_set_q) ? last_row : s2_row_q;
  assign after_same_qpn = s2_after_write_q && s2_same_qpn_q;
  assign poisoned       = s2_poisoned_q;

  always_comb begin
    hit               = s2_hit_q;
    pins              = s2_pins_q | row.stuck;
    free_of_requester = s2_free_of_requester_q;
    match             = s2_miss_match_q & miss_valid;
    if (predecessor) begin
      pins[last_way] = 1'b1;
      if (last_retag) begin
        hit[last_way] = s2_same_qpn_q && row.valid[last_way];
      end
      if (last_claim) begin
        free_of_requester[last_way] = 1'b0;
      end
    end
    if (after_same_qpn && last_allocated) begin
      match[last_miss] = 1'b1;
    end
  end

  assign has_hit   = (hit != '0);
  assign hit_way   = lowest_way(hit);
  assign has_entry = (match != '0);
  assign entry     = MissW'(ctx_lowest(CTX_LOWEST_W'(match)));

  // Victim: a free way first, otherwise the least recently used unpinned way
  assign eligible  = ~pins;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      lru_pick[way] = eligible[way];
      for (int other = 0; other < Ways; other++) begin
        if (other != way && eligible[other] && !older(row.age, way, other)) begin
          lru_pick[way] = 1'b0;
        end
      end
    end
  end

  assign has_victim = (eligible != '0);
  assign victim = ((eligible & ~row.valid) != '0) ? lowest_way(
      eligible & ~row.valid
  ) : lowest_way(
      lru_pick
  );

  // Requester work may not take the last way that no requester-side unit
  // holds. The victim is one of those ways, so two must be free.
  assign requester_room = (free_of_requester & (free_of_requester - 1'b1)) != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  hit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid |-> $onehot0(hit))
  else $error("nr_ctx QPN present in two ways");

  victim_from_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid && has_victim |-> eligible[victim])
  else $error("nr_ctx_view victim is pinned");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
