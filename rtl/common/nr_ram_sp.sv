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

`ifdef NR_ASAP7
  localparam int unsigned AddrWidth = unsigned'($clog2(Depth));
  localparam int unsigned FlopLimit = 4096;
  localparam bit UseMacro = (Depth * Width > FlopLimit);
  localparam bit TwoPort = 1'b0;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("nr_ram_sp needs a depth of at least two and a width of at least one");
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  if (UseMacro) begin : g_macro
`ifdef NR_ASAP7
    localparam int unsigned Macro = nr_pkg::ram_macro_pick(TwoPort, Depth, Width);
    localparam int unsigned MacroDepth = nr_pkg::ram_macro_depth(TwoPort, Macro);
    localparam int unsigned MacroWidth = nr_pkg::ram_macro_width(TwoPort, Macro);
    localparam int unsigned MacroAddrWidth = unsigned'($clog2(MacroDepth));
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? unsigned'($clog2(Rows)) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [      RowWidth-1:0] row_q;
    logic [   PaddedWidth-1:0] padded_wdata;
    logic [   PaddedWidth-1:0] row_rdata    [2**RowWidth];

    // Address split
    if (Rows > 1) begin : g_split
      assign macro_addr = addr[MacroAddrWidth-1:0];
      assign row        = addr[AddrWidth-1:MacroAddrWidth];
    end else begin : g_single_row
      always_comb begin
        macro_addr = '0;
        macro_addr[AddrWidth-1:0] = addr;
      end
      assign row = '0;
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[Width-1:0] = wdata;
    end

    // Row select follows the last read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        row_q <= '0;
      end else if (en && !we) begin
        row_q <= row;
      end
    end

    assign rdata = row_rdata[row_q][Width-1:0];

    // Macro tiles
    for (genvar row_index = 0; row_index < 2 ** RowWidth; row_index++) begin : g_row
      if (row_index >= Rows) begin : g_absent
        assign row_rdata[row_index] = '0;
      end else begin : g_present
        localparam logic [RowWidth-1:0] RowNumber = row_index[RowWidth-1:0];

        logic row_en;
        assign row_en = en && (row == RowNumber);

        for (genvar column = 0; column < Columns; column++) begin : g_column
          logic [MacroWidth-1:0] macro_wdata;
          logic [MacroWidth-1:0] macro_rdata;

          assign macro_wdata = padded_wdata[column*MacroWidth+:MacroWidth];
          assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = macro_rdata;

          case (Macro)
            0: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            2: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            4: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            6: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            default:
            begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk   (clk),
                  .ce_in (row_en),
                  .we_in (we),
                  .addr_in(macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
          endcase
        end
      end
    end
`endif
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
