// =============================================================================
// nr_ctx_issue.sv
// Lookup input buffers and issue choice
// =============================================================================

module nr_ctx_issue
  import nr_pkg::*;
#(
    parameter type         rx_desc_t       = nr_rx_desc_t,
    parameter type         db_lookup_req_t = nr_db_lookup_req_t,
    parameter int unsigned NumSets         = 256,
    parameter int unsigned Misses          = 16,
    parameter int unsigned ParkDepth       = 64,
    parameter int unsigned DbWaitDepth     = 4
) (
    input logic clk,
    input logic rst_n,

    // New work
    input  logic           rx_valid,
    output logic           rx_ready,
    input  rx_desc_t       rx_desc,
    input  logic           db_lookup_valid,
    output logic           db_lookup_ready,
    input  db_lookup_req_t db_lookup,
    input  logic           rq_db_valid,
    output logic           rq_db_ready,
    input  nr_sq_db_t      rq_db,

    // Work that waits inside the unit
    input logic                                     park_head_valid,
    input logic     [           $clog2(Misses)-1:0] park_head_miss,
    input logic     [$clog2(ParkDepth+1)-1:0]       park_used,
    input logic                                     db_wait_valid,
    input logic     [           $clog2(Misses)-1:0] db_wait_miss,
    input logic     [$clog2(DbWaitDepth+1)-1:0]     db_wait_count,
    input logic     [                   Misses-1:0] miss_filled,
    input logic     [                   Misses-1:0] miss_abort_ready,
    input logic                                     cmd_valid,
    input logic                                     load_valid,

    // Pipeline: room in the read stage, and what the decision retires
    input logic stage_free,
    input logic decide_db,
    input logic decide_rq,
    input logic decide_abort,

    // Choice, with the data of the new work
    output logic                          clearing,
    output logic [   $clog2(NumSets)-1:0] clear_set,
    output logic                          fire,
    output logic                          pick_park,
    output logic                          pick_abort,
    output logic                          pick_cmd,
    output logic                          pick_db_replay,
    output logic                          pick_db,
    output logic                          pick_rq,
    output logic                          pick_load,
    output logic                          pick_rx,
    output logic [    $clog2(Misses)-1:0] abort_pick,
    output rx_desc_t                      rx_in,
    output db_lookup_req_t                db_in,
    output nr_sq_db_t                     rq_in,
    output logic [$clog2(ParkDepth+1)-1:0] rq_reserved
);

  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned ParkW = $clog2(ParkDepth + 1);
  localparam int unsigned DbWaitW = $clog2(DbWaitDepth + 1);

  logic               rx_in_valid;
  logic               db_in_valid;
  logic               rq_in_valid;
  logic               clearing_q;
  logic [ SetW-1:0]   clear_set_q;
  logic               abort_busy_q;
  logic [DbWaitW-1:0] db_reserved_q;
  logic [  ParkW-1:0] rq_reserved_q;

  // ---------------------------------------------------------------------------
  // Input buffers
  // ---------------------------------------------------------------------------

  nr_skid #(
      .T(rx_desc_t)
  ) u_rx_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_valid),
      .in_ready (rx_ready),
      .in_data  (rx_desc),
      .out_valid(rx_in_valid),
      .out_ready(fire && pick_rx),
      .out_data (rx_in)
  );

  nr_skid #(
      .T(db_lookup_req_t)
  ) u_db_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (db_lookup_valid),
      .in_ready (db_lookup_ready),
      .in_data  (db_lookup),
      .out_valid(db_in_valid),
      .out_ready(fire && pick_db),
      .out_data (db_in)
  );

  nr_skid #(
      .T(nr_sq_db_t)
  ) u_rq_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rq_db_valid),
      .in_ready (rq_db_ready),
      .in_data  (rq_db),
      .out_valid(rq_in_valid),
      .out_ready(fire && pick_rq),
      .out_data (rq_in)
  );

  // ---------------------------------------------------------------------------
  // Tag RAM clear
  // ---------------------------------------------------------------------------

  // The tag RAM holds no reset, so every set is written empty after reset
  // before the first lookup issues.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q  <= 1'b1;
      clear_set_q <= '0;
    end else if (clearing_q) begin
      clear_set_q <= clear_set_q + 1'b1;
      if (clear_set_q == SetW'(NumSets - 1)) begin
        clearing_q <= 1'b0;
      end
    end
  end

  assign clearing  = clearing_q;
  assign clear_set = clear_set_q;

  // ---------------------------------------------------------------------------
  // Choice
  // ---------------------------------------------------------------------------

  function automatic logic [MissW-1:0] lowest_miss(logic [Misses-1:0] entries);
    logic [MissW-1:0] result;
    result = '0;
    for (int index = Misses - 1; index >= 0; index--) begin
      if (entries[index]) begin
        result = MissW'(index);
      end
    end
    return result;
  endfunction

  // Failed entries retire through the pipeline, one at a time, because the
  // abort rewrites their tag row.
  assign abort_pick = lowest_miss(miss_abort_ready);

  // Replays go first so that parked work leaves ahead of new arrivals. New
  // doorbells take a waiting place, and RQ doorbells a park entry, before
  // they are issued, because neither may be dropped. An RQ doorbell leaves
  // one more entry free for a packet that parks in the same cycle.
  always_comb begin
    logic taken;
    pick_park      = 1'b0;
    pick_abort     = 1'b0;
    pick_cmd       = 1'b0;
    pick_db_replay = 1'b0;
    pick_db        = 1'b0;
    pick_rq        = 1'b0;
    pick_load      = 1'b0;
    pick_rx        = 1'b0;
    taken          = 1'b0;
    if (park_head_valid && miss_filled[park_head_miss]) begin
      pick_park = 1'b1;
      taken     = 1'b1;
    end
    if (!taken && (miss_abort_ready != '0) && !abort_busy_q) begin
      pick_abort = 1'b1;
      taken      = 1'b1;
    end
    if (!taken && cmd_valid) begin
      pick_cmd = 1'b1;
      taken    = 1'b1;
    end
    if (!taken && db_wait_valid && miss_filled[db_wait_miss]) begin
      pick_db_replay = 1'b1;
      taken          = 1'b1;
    end
    if (!taken && db_in_valid && (32'(db_wait_count) + 32'(db_reserved_q) < DbWaitDepth)) begin
      pick_db = 1'b1;
      taken   = 1'b1;
    end
    if (!taken && rq_in_valid && (32'(park_used) + 32'(rq_reserved_q) + 1 < ParkDepth)) begin
      pick_rq = 1'b1;
      taken   = 1'b1;
    end
    if (!taken && load_valid) begin
      pick_load = 1'b1;
      taken     = 1'b1;
    end
    if (!taken && rx_in_valid) begin
      pick_rx = 1'b1;
    end
  end

  assign fire = !clearing_q && stage_free && (pick_park || pick_abort || pick_cmd ||
      pick_db_replay || pick_db || pick_rq || pick_load || pick_rx);

  // ---------------------------------------------------------------------------
  // Places held between issue and decision
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_busy_q  <= 1'b0;
      db_reserved_q <= '0;
      rq_reserved_q <= '0;
    end else begin
      if (fire && pick_abort) begin
        abort_busy_q <= 1'b1;
      end else if (decide_abort) begin
        abort_busy_q <= 1'b0;
      end
      if ((fire && pick_db) && !decide_db) begin
        db_reserved_q <= db_reserved_q + 1'b1;
      end else if (!(fire && pick_db) && decide_db) begin
        db_reserved_q <= db_reserved_q - 1'b1;
      end
      if ((fire && pick_rq) && !decide_rq) begin
        rq_reserved_q <= rq_reserved_q + 1'b1;
      end else if (!(fire && pick_rq) && decide_rq) begin
        rq_reserved_q <= rq_reserved_q - 1'b1;
      end
    end
  end

  assign rq_reserved = rq_reserved_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  reserved_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(db_wait_count) + 32'(db_reserved_q) <= DbWaitDepth)
  else $error("nr_ctx_issue doorbell wait places overbooked");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
