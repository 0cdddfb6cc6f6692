// =============================================================================
// nr_dma_ram_fifo.sv
// Deep FIFO on a two-port RAM with prefetch
// =============================================================================

module nr_dma_ram_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 64
) (
    input  logic clk,
    input  logic rst_n,
    input  logic push_valid,
    output logic push_ready,
    input  T     push_data,
    output logic pop_valid,
    input  logic pop_ready,
    output T     pop_data
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 4);
  localparam int unsigned PrefetchDepth = 3;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Capacity = CountWidth'(Depth);

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] stored_q;
  logic [  CountWidth-1:0] total_q;
  logic                    push_ready_q;
  logic                    push_fire;
  logic                    pop_fire;
  logic                    read_issue;
  logic                    read_pending_q;
  T                        read_data;
  logic [             1:0] prefetch_count;
  logic                    prefetch_ready;

  assign push_fire  = push_valid && push_ready_q;
  assign pop_fire   = pop_valid && pop_ready;
  assign push_ready = push_ready_q;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(T))
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push_fire),
      .waddr(write_pointer_q),
      .wdata(push_data),
      .re   (read_issue),
      .raddr(read_pointer_q),
      .rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------

  // The prefetch count is sampled before this cycle's pop, which costs
  // nothing in rate because three entries cover the read latency.
  assign read_issue = (stored_q != '0) && (32'(prefetch_count) + 32'(read_pending_q) < PrefetchDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      total_q         <= '0;
      read_pending_q  <= 1'b0;
      push_ready_q    <= 1'b0;
    end else begin
      logic [CountWidth-1:0] total_next;
      if (push_fire) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(push_fire) - CountWidth'(read_issue);
      read_pending_q <= read_issue;
      total_next = total_q + CountWidth'(push_fire) - CountWidth'(pop_fire);
      total_q <= total_next;
      push_ready_q <= (total_next < Capacity);
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------

  nr_fifo #(
      .T    (T),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_pending_q),
      .push_ready(prefetch_ready),
      .push_data (read_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (prefetch_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  prefetch_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> prefetch_ready)
  else $error("nr_dma_ram_fifo prefetch overflow");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> total_q < Capacity)
  else $error("nr_dma_ram_fifo push while full");

  stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q <= total_q)
  else $error("nr_dma_ram_fifo stored count above total");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
