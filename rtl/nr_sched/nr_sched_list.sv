// =============================================================================
// nr_sched_list.sv
// FIFO lists linked over slots
// =============================================================================

module nr_sched_list
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots  = 2048,
    parameter int unsigned NumLists  = 17,
    parameter int unsigned CountList = NumLists - 1
) (
    input logic clk,
    input logic rst_n,

    input logic                            append_valid,
    input logic     [$clog2(NumLists)-1:0] append_list,
    input nr_slot_t                        append_slot,

    input  logic                            pop_valid,
    input  logic     [$clog2(NumLists)-1:0] pop_list,
    output nr_slot_t                        pop_slot,

    output logic [          NumLists-1:0] nonempty,
    output logic [$clog2(NumSlots+1)-1:0] list_count
);

  localparam int unsigned ListW = $clog2(NumLists);
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned CountW = $clog2(NumSlots + 1);

  // Each list keeps its head and second entry in flops, so a list can be
  // popped every cycle while the RAM read for the entry after the second is
  // still in flight.
  nr_slot_t [NumLists-1:0]             head_q;
  nr_slot_t [NumLists-1:0]             second_q;
  nr_slot_t [NumLists-1:0]             tail_q;
  logic     [NumLists-1:0][CountW-1:0] count_q;
  logic                                fill_pending_q;
  logic     [   ListW-1:0]             fill_list_q;
  logic     [SlotIdxW-1:0]             next_rdata;
  nr_slot_t                            fill_slot;
  nr_slot_t                            pop_second;
  logic                                link_we;
  logic                                link_re;
  logic     [SlotIdxW-1:0]             link_raddr;
  logic     [NumLists-1:0]             pop_at;
  logic     [NumLists-1:0]             append_at;

  assign fill_slot = nr_slot_t'(next_rdata);

  // Second entry of the popped list, straight from the RAM if its read
  // landed this cycle
  assign pop_second = (fill_pending_q && fill_list_q == pop_list) ? fill_slot : second_q[pop_list];
  assign pop_slot   = head_q[pop_list];

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------

  // The entry after the new head is read when the list keeps three or more
  assign link_re    = pop_valid && (count_q[pop_list] >= CountW'(3));
  assign link_raddr = SlotIdxW'(pop_second);
  assign link_we    = append_valid && (count_q[append_list] != '0);

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(SlotIdxW)
  ) u_links (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (link_we),
      .waddr(SlotIdxW'(tail_q[append_list])),
      .wdata(SlotIdxW'(append_slot)),
      .re   (link_re),
      .raddr(link_raddr),
      .rdata(next_rdata)
  );

  // ---------------------------------------------------------------------------
  // Heads, tails and counts
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      pop_at[l]    = pop_valid && pop_list == ListW'(l);
      append_at[l] = append_valid && append_list == ListW'(l);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q         <= '0;
      second_q       <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      fill_pending_q <= 1'b0;
      fill_list_q    <= '0;
    end else begin
      fill_pending_q <= link_re;
      fill_list_q    <= pop_list;

      // A read that lands for a list not popped again is kept
      if (fill_pending_q && !(pop_valid && pop_list == fill_list_q)) begin
        second_q[fill_list_q] <= fill_slot;
      end

      for (int l = 0; l < NumLists; l++) begin
        if (pop_at[l] && append_at[l]) begin
          unique case (count_q[l])
            CountW'(1): head_q[l] <= append_slot;
            CountW'(2): begin
              head_q[l]   <= pop_second;
              second_q[l] <= append_slot;
            end
            default: head_q[l] <= pop_second;
          endcase
          tail_q[l] <= append_slot;
        end else if (pop_at[l]) begin
          head_q[l]  <= pop_second;
          count_q[l] <= count_q[l] - 1'b1;
        end else if (append_at[l]) begin
          if (count_q[l] == '0) begin
            head_q[l] <= append_slot;
          end else if (count_q[l] == CountW'(1)) begin
            second_q[l] <= append_slot;
          end
          tail_q[l]  <= append_slot;
          count_q[l] <= count_q[l] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NumLists; l++) begin
      nonempty[l] = count_q[l] != '0;
    end
  end

  assign list_count = count_q[CountList];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> count_q[pop_list] != '0)
  else $error("nr_sched_list pop of empty list %0d", pop_list);

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      append_valid |-> 32'(count_q[append_list]) < NumSlots)
  else $error("nr_sched_list list %0d holds more entries than slots", append_list);

  pop_list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> 32'(pop_list) < NumLists)
  else $error("nr_sched_list pop list index out of range");

  append_list_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) append_valid |-> 32'(append_list) < NumLists)
  else $error("nr_sched_list append list index out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
