// =============================================================================
// nr_ram_1r1w.sv
// RAM wrapper with one read and one write port
// =============================================================================

module nr_ram_1r1w #(
    parameter int unsigned Depth,
    parameter int unsigned Width
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);

  localparam bit UseMacro = nr_pkg::ram_uses_macro(Depth, Width);

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("nr_ram_1r1w needs a depth of at least two and a width of at least one");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (UseMacro) begin : g_macro
    nr_ram_macro #(
        .TwoPort(1'b1),
        .Depth  (Depth),
        .Width  (Width)
    ) u_tiles (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_array
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (we) begin
        memory_q[waddr] <= wdata;
      end
      if (re) begin
        rdata_q <= memory_q[raddr];
      end
    end

    assign rdata = rdata_q;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  write_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> 32'(waddr) < Depth)
  else $error("nr_ram_1r1w write address %0d beyond depth %0d", waddr, Depth);

  read_addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> 32'(raddr) < Depth)
  else $error("nr_ram_1r1w read address %0d beyond depth %0d", raddr, Depth);

  enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({we, re}))
  else $error("nr_ram_1r1w unknown enable");

  write_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) we |-> !$isunknown(waddr))
  else $error("nr_ram_1r1w unknown write address");

  read_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> !$isunknown(raddr))
  else $error("nr_ram_1r1w unknown read address");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
