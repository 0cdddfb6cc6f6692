// =============================================================================
// nr_req_ram_fifo.sv
// Deep FIFO on a RAM with a prefetch buffer
// =============================================================================

module nr_req_ram_fifo #(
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
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PointerWidth-1:0] LastSlot = PointerWidth'(Depth - 1);

  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [  CountWidth-1:0] stored_q;
  logic                    push_ready_q;
  logic                    push_fire;
  logic                    read_issue;
  logic                    read_pending_q;
  T                        read_data;
  logic [             2:0] prefetch_count;
  logic                    prefetch_ready;
  logic [  CountWidth-1:0] stored_next;

  assign push_fire  = push_valid && push_ready_q;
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
  // Pointers
  // ---------------------------------------------------------------------------

  // A read is issued only while the prefetch FIFO keeps room for it and for
  // the read still in flight, so RAM data never waits outside it.
  assign read_issue  = (stored_q != '0) && (prefetch_count + 3'(read_pending_q) < 3'd3);

  assign stored_next = stored_q + CountWidth'(push_fire) - CountWidth'(read_issue);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      stored_q        <= '0;
      push_ready_q    <= 1'b0;
      read_pending_q  <= 1'b0;
    end else begin
      if (push_fire) begin
        write_pointer_q <= (write_pointer_q == LastSlot) ? '0 : write_pointer_q + 1'b1;
      end
      if (read_issue) begin
        read_pointer_q <= (read_pointer_q == LastSlot) ? '0 : read_pointer_q + 1'b1;
      end
      stored_q       <= stored_next;
      push_ready_q   <= (stored_next < CountWidth'(Depth - 1));
      read_pending_q <= read_issue;
    end
  end

  // ---------------------------------------------------------------------------
  // Prefetch
  // ---------------------------------------------------------------------------

  nr_fifo #(
      .T    (T),
      .Depth(4)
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
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_fire |-> 32'(stored_q) < Depth)
  else $error("nr_req_ram_fifo push while full");

  read_lands :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> prefetch_ready)
  else $error("nr_req_ram_fifo read data had no room");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
