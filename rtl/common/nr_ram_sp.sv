// =============================================================================
// nr_ram_sp.sv
// Single-port RAM wrapper
// =============================================================================

module nr_ram_sp #(
    parameter int unsigned Depth,
    parameter int unsigned Width
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam bit UseMacro = nr_pkg::ram_uses_macro(Depth, Width);

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("nr_ram_sp needs a depth of at least two and a width of at least one");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (UseMacro) begin : g_macro
    nr_ram_macro #(
        .TwoPort(1'b0),
        .Depth  (Depth),
        .Width  (Width)
    ) u_tiles (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (en && we),
        .waddr(addr),
        .wdata(wdata),
        .re   (en && !we),
        .raddr(addr),
        .rdata(rdata)
    );
  end else begin : g_array
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        memory_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= memory_q[addr];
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
  addr_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> 32'(addr) < Depth)
  else $error("nr_ram_sp address %0d beyond depth %0d", addr, Depth);

  enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(en))
  else $error("nr_ram_sp unknown enable");

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown({we, addr}))
  else $error("nr_ram_sp unknown control while enabled");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
