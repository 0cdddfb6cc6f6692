// =============================================================================
// nr_ctx_out.sv
// Lookup output queues and their reserved places
// =============================================================================

module nr_ctx_out
  import nr_pkg::*;
  import nr_ctx_pkg::*;
#(
    parameter type         rx_slot_desc_t  = nr_rx_slot_desc_t,
    parameter type         db_lookup_rsp_t = nr_db_lookup_rsp_t,
    parameter int unsigned Depth           = 4,
    parameter int unsigned Delay           = 2
) (
    input logic clk,
    input logic rst_n,

    // Places taken at issue and given back at the decision
    input  logic  issue_valid,
    input  lane_e issue_lane,
    input  logic  decide_valid,
    input  lane_e decide_lane,
    output logic  req_room,
    output logic  rsp_room,
    output logic  db_room,

    // Pushes from the decision
    input  logic           req_push,
    input  logic           rsp_push,
    input  rx_slot_desc_t  dispatch,
    input  nr_slot_t       slot,
    input  logic           db_push,
    input  db_lookup_rsp_t db_answer,
    input  logic           drop_push,
    input  nr_rxb_span_t   drop_span,
    output logic           drop_space,

    // To the units
    output logic           rx_req_valid,
    input  logic           rx_req_ready,
    output rx_slot_desc_t  rx_req,
    output logic           rx_rsp_valid,
    input  logic           rx_rsp_ready,
    output rx_slot_desc_t  rx_rsp,
    output logic           db_lookup_rsp_valid,
    input  logic           db_lookup_rsp_ready,
    output db_lookup_rsp_t db_lookup_rsp,
    output logic           rxb_free_valid,
    input  logic           rxb_free_ready,
    output nr_rxb_span_t   rxb_free,

    // Slots handed over or about to be
    output logic     [Depth+Delay-1:0] req_pin_valid,
    output nr_slot_t [Depth+Delay-1:0] req_pin_slot,
    output logic     [Depth+Delay-1:0] rsp_pin_valid,
    output nr_slot_t [Depth+Delay-1:0] rsp_pin_slot,
    output logic     [Depth+Delay-1:0] db_pin_valid,
    output nr_slot_t [Depth+Delay-1:0] db_pin_slot
);

  localparam int unsigned UsedW = $clog2(Depth + 1);

  logic [UsedW-1:0] req_used;
  logic [UsedW-1:0] rsp_used;
  logic [UsedW-1:0] db_used;
  logic [      1:0] req_reserved_q;
  logic [      1:0] rsp_reserved_q;
  logic [      1:0] db_reserved_q;
  logic             req_space;
  logic             rsp_space;
  logic             db_space;
  logic [      1:0] unused_drop_count;

  // ---------------------------------------------------------------------------
  // Reserved places
  // ---------------------------------------------------------------------------

  // At most two lookups sit between issue and decision, so the queues hold
  // Depth entries to take one lookup per cycle while a unit drains them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_reserved_q <= '0;
      rsp_reserved_q <= '0;
      db_reserved_q  <= '0;
    end else begin
      req_reserved_q <= req_reserved_q + 2'(issue_valid && issue_lane == LANE_REQ) -
          2'(decide_valid && decide_lane == LANE_REQ);
      rsp_reserved_q <= rsp_reserved_q + 2'(issue_valid && issue_lane == LANE_RSP) -
          2'(decide_valid && decide_lane == LANE_RSP);
      db_reserved_q <= db_reserved_q + 2'(issue_valid && issue_lane == LANE_DB) -
          2'(decide_valid && decide_lane == LANE_DB);
    end
  end

  assign req_room = (32'(req_used) + 32'(req_reserved_q) < Depth);
  assign rsp_room = (32'(rsp_used) + 32'(rsp_reserved_q) < Depth);
  assign db_room  = (32'(db_used) + 32'(db_reserved_q) < Depth);

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  nr_ctx_outq #(
      .T    (rx_slot_desc_t),
      .Depth(Depth),
      .Delay(Delay)
  ) u_req_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(req_push),
      .push_space(req_space),
      .used      (req_used),
      .push_data (dispatch),
      .push_slot (slot),
      .push_pin  (1'b1),
      .pop_valid (rx_req_valid),
      .pop_ready (rx_req_ready),
      .pop_data  (rx_req),
      .pin_valid (req_pin_valid),
      .pin_slot  (req_pin_slot)
  );

  nr_ctx_outq #(
      .T    (rx_slot_desc_t),
      .Depth(Depth),
      .Delay(Delay)
  ) u_rsp_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push),
      .push_space(rsp_space),
      .used      (rsp_used),
      .push_data (dispatch),
      .push_slot (slot),
      .push_pin  (1'b1),
      .pop_valid (rx_rsp_valid),
      .pop_ready (rx_rsp_ready),
      .pop_data  (rx_rsp),
      .pin_valid (rsp_pin_valid),
      .pin_slot  (rsp_pin_slot)
  );

  nr_ctx_outq #(
      .T    (db_lookup_rsp_t),
      .Depth(Depth),
      .Delay(Delay)
  ) u_db_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(db_push),
      .push_space(db_space),
      .used      (db_used),
      .push_data (db_answer),
      .push_slot (slot),
      .push_pin  (db_answer.status == LOOKUP_HIT),
      .pop_valid (db_lookup_rsp_valid),
      .pop_ready (db_lookup_rsp_ready),
      .pop_data  (db_lookup_rsp),
      .pin_valid (db_pin_valid),
      .pin_slot  (db_pin_slot)
  );

  nr_fifo #(
      .T    (nr_rxb_span_t),
      .Depth(2)
  ) u_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drop_push),
      .push_ready(drop_space),
      .push_data (drop_span),
      .pop_valid (rxb_free_valid),
      .pop_ready (rxb_free_ready),
      .pop_data  (rxb_free),
      .count     (unused_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  req_place_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_push |-> decide_valid && decide_lane == LANE_REQ && req_space)
  else $error("nr_ctx_out request pushed without a reserved place");

  rsp_place_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_push |-> decide_valid && decide_lane == LANE_RSP && rsp_space)
  else $error("nr_ctx_out response pushed without a reserved place");

  db_place_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_push |-> decide_valid && decide_lane == LANE_DB && db_space)
  else $error("nr_ctx_out doorbell answer pushed without a reserved place");

  places_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(req_used) + 32'(req_reserved_q) <= Depth &&
      32'(rsp_used) + 32'(rsp_reserved_q) <= Depth && 32'(db_used) + 32'(db_reserved_q) <= Depth)
  else $error("nr_ctx_out output queue places overbooked");

  reserved_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(req_reserved_q) + 32'(rsp_reserved_q) + 32'(db_reserved_q) <= 2)
  else $error("nr_ctx_out more places reserved than lookups in flight");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
