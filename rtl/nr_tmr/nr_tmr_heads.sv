// =============================================================================
// nr_tmr_heads.sv
// Timer wheel bucket heads
// =============================================================================

module nr_tmr_heads #(
    parameter int unsigned NumHeads = 512,
    parameter type         link_t   = logic
) (
    input logic clk,
    input logic rst_n,

    // Commit stage: insert at the placed bucket, unlink from the old one
    input  logic  [$clog2(NumHeads)-1:0] place_head,
    output link_t                        place_old,
    input  logic                         insert,
    input  link_t                        insert_link,
    input  logic  [$clog2(NumHeads)-1:0] unlink_head,
    output link_t                        unlink_old,
    input  logic                         unlink,
    input  link_t                        unlink_link,

    // Walk: a bucket is read and emptied as it is detached
    input  logic  [$clog2(NumHeads)-1:0] start_head,
    output link_t                        start_old,
    input  logic                         start,
    input  logic  [$clog2(NumHeads)-1:0] detach_head,
    output link_t                        detach_old,
    input  logic                         detach
);

  localparam int unsigned HeadW = $clog2(NumHeads);

  link_t [NumHeads-1:0] head_q;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // Each read port is a decoder and an AND-OR tree over the heads
  always_comb begin
    place_old  = '0;
    unlink_old = '0;
    start_old  = '0;
    detach_old = '0;
    for (int h = 0; h < NumHeads; h++) begin
      place_old  = place_old | ((place_head == HeadW'(h)) ? head_q[h] : '0);
      unlink_old = unlink_old | ((unlink_head == HeadW'(h)) ? head_q[h] : '0);
      start_old  = start_old | ((start_head == HeadW'(h)) ? head_q[h] : '0);
      detach_old = detach_old | ((detach_head == HeadW'(h)) ? head_q[h] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------

  // A detached bucket never takes an insert, because every insert lands
  // after the current step, and an insert and an unlink never share a
  // bucket. The checks below hold both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else begin
      for (int h = 0; h < NumHeads; h++) begin
        if (unlink && unlink_head == HeadW'(h)) begin
          head_q[h] <= unlink_link;
        end
        if (insert && place_head == HeadW'(h)) begin
          head_q[h] <= insert_link;
        end
        if ((start && start_head == HeadW'(h)) || (detach && detach_head == HeadW'(h))) begin
          head_q[h] <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  detach_not_inserted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start || detach) && insert |-> place_head != (start ? start_head : detach_head))
  else $error("nr_tmr_heads insert into the bucket being drained");

  unlink_not_detached :
  assert property (@(posedge clk) disable iff (!rst_n)
      (start || detach) && unlink |-> unlink_head != (start ? start_head : detach_head))
  else $error("nr_tmr_heads unlink from the bucket being drained");

  one_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      insert && unlink |-> place_head != unlink_head)
  else $error("nr_tmr_heads insert and unlink on one bucket");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
