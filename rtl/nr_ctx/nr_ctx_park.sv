// =============================================================================
// nr_ctx_park.sv
// RX park queue for descriptors waiting on a fill
// =============================================================================

module nr_ctx_park
  import nr_pkg::*;
#(
    parameter type         T      = logic,
    parameter int unsigned Depth  = 64,
    parameter int unsigned MissW  = 4,
    parameter int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Park from the decision stage
    input logic                 push_valid,
    input T                     push_data,
    input nr_lqpn_t             push_qpn,
    input logic     [MissW-1:0] push_miss,
    input logic                 push_response,

    // Oldest descriptor not yet replayed
    output logic                 head_valid,
    output nr_lqpn_t             head_qpn,
    output logic     [MissW-1:0] head_miss,
    output logic                 head_response,

    // Replay select reads the payload, which is valid from the next cycle
    // until the next select
    input  logic select,
    output T     select_data,

    // An entry is freed once its replay has left the read stage
    input  logic              release_entry,
    output logic [CountW-1:0] used
);

  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam logic [PointerWidth-1:0] LastEntry = PointerWidth'(Depth - 1);

  logic     [PointerWidth-1:0]            write_pointer_q;
  logic     [PointerWidth-1:0]            read_pointer_q;
  logic     [      CountW-1:0]            used_q;
  logic     [      CountW-1:0]            pending_q;
  nr_lqpn_t [       Depth-1:0]            qpn_q;
  logic     [       Depth-1:0][MissW-1:0] miss_q;
  logic     [       Depth-1:0]            response_q;

  assign head_valid    = (pending_q != '0);
  assign head_qpn      = qpn_q[read_pointer_q];
  assign head_miss     = miss_q[read_pointer_q];
  assign head_response = response_q[read_pointer_q];
  assign used          = used_q;

  // ---------------------------------------------------------------------------
  // Pointers and metadata
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      used_q          <= '0;
      pending_q       <= '0;
      qpn_q           <= '0;
      miss_q          <= '0;
      response_q      <= '0;
    end else begin
      if (push_valid) begin
        write_pointer_q             <= (write_pointer_q == LastEntry) ? '0 : write_pointer_q + 1'b1;
        qpn_q[write_pointer_q]      <= push_qpn;
        miss_q[write_pointer_q]     <= push_miss;
        response_q[write_pointer_q] <= push_response;
      end
      if (select) begin
        read_pointer_q <= (read_pointer_q == LastEntry) ? '0 : read_pointer_q + 1'b1;
      end
      if (push_valid && !select) begin
        pending_q <= pending_q + 1'b1;
      end else if (select && !push_valid) begin
        pending_q <= pending_q - 1'b1;
      end
      if (push_valid && !release_entry) begin
        used_q <= used_q + 1'b1;
      end else if (release_entry && !push_valid) begin
        used_q <= used_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload RAM
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(T))
  ) u_payload (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push_valid),
      .waddr(write_pointer_q),
      .wdata(push_data),
      .re   (select),
      .raddr(read_pointer_q),
      .rdata(select_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> used_q != CountW'(Depth))
  else $error("nr_ctx_park push while full");

  select_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) select |-> pending_q != '0)
  else $error("nr_ctx_park replay select with nothing parked");

  release_needs_used :
  assert property (@(posedge clk) disable iff (!rst_n) release_entry |-> used_q > pending_q)
  else $error("nr_ctx_park release of an entry that was not selected");

  pending_within_used :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= used_q)
  else $error("nr_ctx_park more pending than used entries");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
