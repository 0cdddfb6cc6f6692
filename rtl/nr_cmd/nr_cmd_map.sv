// =============================================================================
// nr_cmd_map.sv
// Map of existing QPs, alternate paths and error moves
// =============================================================================

module nr_cmd_map
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Executor steps
    input  logic     sweep,
    output logic     swept,
    input  logic     lookup,
    input  logic     update,
    input  nr_lqpn_t qpn,

    // Bits of the looked-up QP, valid the cycle after lookup
    output logic found_exists,
    output logic found_alt,
    output logic found_error,

    // New bits of the QP, written by update
    input logic new_exists,
    input logic new_alt,
    input logic new_error
);

  // Three bits per QP (exists, alternate path loaded, moved to Error)
  localparam int unsigned QpBits = 3;
  localparam int unsigned QpsPerRow = 32;
  localparam int unsigned MapRows = Cfg.num_qps / QpsPerRow;
  localparam int unsigned MapRowW = $clog2(MapRows);
  localparam int unsigned MapWidth = QpBits * QpsPerRow;

  logic [ MapRowW-1:0] row;
  logic [         4:0] column;
  logic [ MapRowW-1:0] sweep_q;
  logic                lookup_q;
  logic [MapWidth-1:0] row_q;
  logic                en;
  logic                we;
  logic [ MapRowW-1:0] addr;
  logic [MapWidth-1:0] wdata;
  logic [MapWidth-1:0] rdata;

  assign row    = MapRowW'(qpn >> $clog2(QpsPerRow));
  assign column = qpn[4:0];

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------

  // The RAM holds no reset state, so it is swept to zero after every reset
  // before the first command runs. An update writes back the row read by
  // the lookup of the same job with the QP's bits replaced.
  always_comb begin
    en                     = sweep || lookup || update;
    we                     = sweep || update;
    addr                   = sweep ? sweep_q : row;
    wdata                  = row_q;
    wdata[QpBits*column]   = new_exists;
    wdata[QpBits*column+1] = new_alt;
    wdata[QpBits*column+2] = new_error;
    if (sweep) wdata = '0;
  end

  nr_ram_sp #(
      .Depth(MapRows),
      .Width(MapWidth)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  assign found_exists = rdata[QpBits*column];
  assign found_alt    = rdata[QpBits*column+1];
  assign found_error  = rdata[QpBits*column+2];
  assign swept        = sweep && (sweep_q == MapRowW'(MapRows - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q  <= '0;
      lookup_q <= 1'b0;
      row_q    <= '0;
    end else begin
      if (sweep) sweep_q <= sweep_q + 1'b1;
      lookup_q <= lookup;
      if (lookup_q) row_q <= rdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_step :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({sweep, lookup, update}))
  else $error("nr_cmd_map two steps at once");

  // The row written back is the one read for the same QP
  update_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) update |-> !sweep && $stable(row))
  else $error("nr_cmd_map row changed between lookup and update");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
