// =============================================================================
// nr_pkt_rx_desc_fifo.sv
// Receive descriptor queue on a two-port RAM
// =============================================================================

module nr_pkt_rx_desc_fifo #(
    parameter type         T     = logic,
    parameter int unsigned Depth = 64
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_valid,
    output logic                       push_ready,
    input  T                           push_data,
    output logic                       pop_valid,
    input  logic                       pop_ready,
    output T                           pop_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PrefetchDepth = 3;
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] Capacity = CountWidth'(Depth);

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] stored_q;
  logic [  CountWidth-1:0] total_q;
  logic [  CountWidth-1:0] total_next;
  logic                    push_ready_q;
  logic                    push_fire;
  logic                    pop_fire;
  logic                    bypass;
  logic                    ram_write;
  logic                    read_issue;
  logic                    read_pending_q;
  T                        read_data;
  logic                    prefetch_push;
  T                        prefetch_data;
  logic                    prefetch_ready;
  logic [             1:0] prefetch_count;

  assign push_fire     = push_valid && push_ready_q;
  assign pop_fire      = pop_valid && pop_ready;
  assign push_ready    = push_ready_q;
  assign count         = total_q;

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------

  // A descriptor that finds the RAM empty and no read in flight goes straight
  // to the prefetch queue, so an idle queue adds no latency to the receive path.
  assign bypass        = push_fire && stored_q == '0 && !read_pending_q && prefetch_ready;
  assign ram_write     = push_fire && !bypass;
  assign prefetch_push = read_pending_q || bypass;
  assign prefetch_data = read_pending_q ? read_data : push_data;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(T))
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (ram_write),
      .waddr(write_pointer_q),
      .wdata(push_data),
      .re   (read_issue),
      .raddr(read_pointer_q),
      .rdata(read_data)
  );

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------

  // A read is issued only while the prefetch queue keeps room for it and for
  // the read still in flight. Three entries cover the read latency, so the
  // queue moves one descriptor per cycle.
  assign read_issue = (stored_q != '0) && (32'(prefetch_count) + 32'(read_pending_q) < PrefetchDepth);

  assign total_next = total_q + CountWidth'(push_fire) - CountWidth'(pop_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      total_q         <= '0;
      read_pending_q  <= 1'b0;
      push_ready_q    <= 1'b0;
    end else begin
      if (ram_write) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      stored_q       <= stored_q + CountWidth'(ram_write) - CountWidth'(read_issue);
      read_pending_q <= read_issue;
      total_q        <= total_next;
      push_ready_q   <= (total_next < Capacity);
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
      .push_valid(prefetch_push),
      .push_ready(prefetch_ready),
      .push_data (prefetch_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (prefetch_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  if (Depth < 4) begin : g_bad_depth
    $error("nr_pkt_rx_desc_fifo needs a depth of at least four");
  end

  read_lands :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> prefetch_ready)
  else $error("nr_pkt_rx_desc_fifo read data had no room");

  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> total_q < Capacity)
  else $error("nr_pkt_rx_desc_fifo push while full");

  stored_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stored_q) + 32'(read_pending_q) + 32'(prefetch_count) == 32'(total_q))
  else $error("nr_pkt_rx_desc_fifo counts disagree");

  pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && !pop_ready |=> pop_valid && $stable(
      pop_data
  ))
  else $error("nr_pkt_rx_desc_fifo descriptor changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
