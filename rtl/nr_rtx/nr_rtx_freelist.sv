// =============================================================================
// nr_rtx_freelist.sv
// Free index list in RAM with a prefetch queue
// =============================================================================

module nr_rtx_freelist #(
    parameter int unsigned Depth = 1024
) (
    input logic clk,
    input logic rst_n,

    // Returned indices
    input logic                     free_valid,
    input logic [$clog2(Depth)-1:0] free_index,

    // Next free index
    output logic                     alloc_valid,
    input  logic                     alloc_ready,
    output logic [$clog2(Depth)-1:0] alloc_index,

    // Free indices, counting the prefetched ones
    output logic [$clog2(Depth+1)-1:0] available
);

  localparam int unsigned IndexW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned AheadDepth = 3;

  typedef logic [IndexW-1:0] index_t;

  // ---------------------------------------------------------------------------
  // Fill after reset
  // ---------------------------------------------------------------------------

  // The RAM is loaded with every index once after reset, one per cycle.
  logic                init_q;
  index_t              init_index_q;
  index_t              write_pointer_q;
  index_t              read_pointer_q;
  logic   [CountW-1:0] stored_q;
  logic   [CountW-1:0] available_q;
  logic   [       1:0] reads_in_flight_q;
  logic                read_returned_q;
  logic                ram_we;
  index_t              ram_waddr;
  index_t              ram_wdata;
  logic                ram_re;
  index_t              ram_rdata;
  logic                ahead_push;
  logic                ahead_ready;
  logic   [       1:0] ahead_count;
  logic                alloc_fire;

  assign alloc_fire = alloc_valid && alloc_ready;
  assign ram_we = init_q || free_valid;
  assign ram_waddr = write_pointer_q;
  assign ram_wdata = init_q ? init_index_q : free_index;

  // Reads go ahead while the prefetch queue has room for them
  assign ram_re = !init_q && (32'(stored_q) > 32'(reads_in_flight_q)) &&
      (32'(ahead_count) + 32'(reads_in_flight_q) < AheadDepth);

  assign ahead_push = read_returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q            <= 1'b1;
      init_index_q      <= '0;
      write_pointer_q   <= '0;
      read_pointer_q    <= '0;
      stored_q          <= '0;
      available_q       <= '0;
      reads_in_flight_q <= '0;
      read_returned_q   <= 1'b0;
    end else begin
      if (init_q) begin
        init_index_q <= init_index_q + 1'b1;
        if (32'(init_index_q) == Depth - 1) begin
          init_q <= 1'b0;
        end
      end
      if (ram_we) begin
        write_pointer_q <= (32'(write_pointer_q) == Depth - 1) ? '0 : write_pointer_q + 1'b1;
      end
      if (ram_re) begin
        read_pointer_q <= (32'(read_pointer_q) == Depth - 1) ? '0 : read_pointer_q + 1'b1;
      end
      stored_q          <= stored_q + CountW'(ram_we) - CountW'(ram_re);
      available_q       <= available_q + CountW'(ram_we) - CountW'(alloc_fire);
      reads_in_flight_q <= reads_in_flight_q + 2'(ram_re) - 2'(ahead_push);
      read_returned_q   <= ram_re;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(Depth),
      .Width(IndexW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(read_pointer_q),
      .rdata(ram_rdata)
  );

  nr_fifo #(
      .T    (index_t),
      .Depth(AheadDepth)
  ) u_ahead (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ahead_push),
      .push_ready(ahead_ready),
      .push_data (ram_rdata),
      .pop_valid (alloc_valid),
      .pop_ready (alloc_ready),
      .pop_data  (alloc_index),
      .count     (ahead_count)
  );

  assign available = available_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> 32'(stored_q) < Depth)
  else $error("nr_rtx_freelist more indices than entries");

  no_free_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_q |-> !free_valid)
  else $error("nr_rtx_freelist index returned during fill");

  ahead_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push |-> ahead_ready)
  else $error("nr_rtx_freelist prefetch overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
