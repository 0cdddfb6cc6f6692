// =============================================================================
// nr_sched_db.sv
// Coalescing SQ doorbell queue
// =============================================================================

module nr_sched_db
  import nr_pkg::*;
#(
    parameter int unsigned Depth = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic      sq_db_valid,
    output logic      sq_db_ready,
    input  nr_sq_db_t sq_db,

    output logic              db_lookup_valid,
    input  logic              db_lookup_ready,
    output nr_db_lookup_req_t db_lookup
);

  localparam int unsigned IndexW = $clog2(Depth);

  nr_lqpn_t [ Depth-1:0] qpn_q;
  nr_idx_t  [ Depth-1:0] pi_q;
  logic     [IndexW-1:0] head_q;
  logic     [  IndexW:0] count_q;
  logic                  ready_q;
  logic     [ Depth-1:0] match;
  logic                  merge;
  logic     [IndexW-1:0] merge_index;
  logic     [IndexW-1:0] tail_index;
  logic                  push;
  logic                  pop;
  logic     [  IndexW:0] count_next;

  // ---------------------------------------------------------------------------
  // Merge search
  // ---------------------------------------------------------------------------

  // A doorbell for a QP already queued behind the head only moves that
  // entry's producer index. The head is left alone because it is on offer
  // to the lookup.
  always_comb begin
    match       = '0;
    merge       = 1'b0;
    merge_index = '0;
    for (int i = 1; i < Depth; i++) begin
      logic [IndexW-1:0] index;
      index    = head_q + IndexW'(i);
      match[i] = (i < 32'(count_q)) && (qpn_q[index] == sq_db.qpn);
      if (match[i] && !merge) begin
        merge       = 1'b1;
        merge_index = index;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------

  assign sq_db_ready     = ready_q;
  assign push            = sq_db_valid && ready_q;
  assign db_lookup_valid = count_q != '0;
  assign db_lookup.qpn   = qpn_q[head_q];
  assign db_lookup.pi    = pi_q[head_q];
  assign pop             = db_lookup_valid && db_lookup_ready;
  assign tail_index      = head_q + IndexW'(count_q);
  assign count_next      = count_q + (IndexW + 1)'(push && !merge) - (IndexW + 1)'(pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_next;
      ready_q <= 32'(count_next) < Depth;
    end
  end

  always_ff @(posedge clk) begin
    if (push && merge) begin
      pi_q[merge_index] <= sq_db.pi;
    end else if (push) begin
      qpn_q[tail_index] <= sq_db.qpn;
      pi_q[tail_index]  <= sq_db.pi;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      db_lookup_valid && !db_lookup_ready |=> db_lookup_valid && $stable(
      db_lookup
  ))
  else $error("nr_sched_db doorbell lookup changed under stall");

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth)
  else $error("nr_sched_db count past the queue depth");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
