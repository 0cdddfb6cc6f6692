// =============================================================================
// nr_tmr_expiry.sv
// Expiry queue with withdrawal of replaced timers
// =============================================================================

module nr_tmr_expiry
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots     = 2048,
    parameter int unsigned Depth        = 8,
    parameter type         entry_t      = logic,
    parameter type         tmr_expiry_t = nr_tmr_expiry_t
) (
    input logic clk,
    input logic rst_n,

    input logic   push,
    input entry_t push_entry,
    input logic   push_stale,

    // A request accepted for an entry withdraws its queued expiries
    input logic   req_fire,
    input entry_t req_entry,

    output logic [$clog2(Depth+1)-1:0] count,

    output logic        tmr_expiry_valid,
    input  logic        tmr_expiry_ready,
    output tmr_expiry_t tmr_expiry
);

  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned PointerW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  entry_t [   Depth-1:0] entry_q;
  logic   [   Depth-1:0] stale_q;
  logic   [PointerW-1:0] head_q;
  logic   [PointerW-1:0] tail_q;
  logic   [  CountW-1:0] count_q;
  logic   [   Depth-1:0] live;
  logic                  head_stale;
  logic                  pop;

  // An expiry fired before nr_tmr accepted a later request for the same
  // entry is withdrawn, because that request replaces the arm it fired for.
  // The expiry already offered on the port stays, to keep the handshake.
  assign head_stale       = stale_q[head_q];
  assign tmr_expiry_valid = (count_q != '0) && !head_stale;
  assign pop              = (count_q != '0) && (head_stale || tmr_expiry_ready);
  assign count            = count_q;

  always_comb begin
    tmr_expiry      = '0;
    tmr_expiry.slot = nr_slot_t'(entry_q[head_q][SlotIdxW-1:0]);
    tmr_expiry.kind = nr_tmr_kind_e'(entry_q[head_q][EntryW-1]);
  end

  // Entries between head and tail, the head included
  always_comb begin
    for (int unsigned index = 0; index < Depth; index++) begin
      logic [PointerW-1:0] offset;
      offset      = PointerW'(index) - head_q;
      live[index] = 32'(offset) < 32'(count_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      stale_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (req_fire) begin
        for (int unsigned index = 0; index < Depth; index++) begin
          if (live[index] && entry_q[index] == req_entry &&
              !(tmr_expiry_valid && PointerW'(index) == head_q)) begin
            stale_q[index] <= 1'b1;
          end
        end
      end
      if (push) begin
        entry_q[tail_q] <= push_entry;
        stale_q[tail_q] <= push_stale;
        tail_q          <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  never_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(count_q) < Depth)
  else $error("nr_tmr_expiry queue overflow");

  expiry_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmr_expiry_valid && !tmr_expiry_ready |=> tmr_expiry_valid && $stable(
      tmr_expiry
  ))
  else $error("nr_tmr_expiry expiry changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
