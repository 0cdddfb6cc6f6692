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

`ifdef NR_ASAP7
  localparam int unsigned AddrWidth = unsigned'($clog2(Depth));
  localparam int unsigned FlopLimit = 4096;
  localparam bit UseMacro = (Depth * Width > FlopLimit);
  localparam bit TwoPort = 1'b1;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (Depth < 2 || Width < 1) begin : g_bad_size
    $error("nr_ram_1r1w needs a depth of at least two and a width of at least one");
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

    logic [MacroAddrWidth-1:0] write_macro_addr;
    logic [MacroAddrWidth-1:0] read_macro_addr;
    logic [      RowWidth-1:0] write_row;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] read_row_q;
    logic [   PaddedWidth-1:0] padded_wdata;
    logic [   PaddedWidth-1:0] row_rdata        [2**RowWidth];

    // Address split
    if (Rows > 1) begin : g_split
      assign write_macro_addr = waddr[MacroAddrWidth-1:0];
      assign read_macro_addr  = raddr[MacroAddrWidth-1:0];
      assign write_row        = waddr[AddrWidth-1:MacroAddrWidth];
      assign read_row         = raddr[AddrWidth-1:MacroAddrWidth];
    end else begin : g_single_row
      always_comb begin
        write_macro_addr = '0;
        read_macro_addr = '0;
        write_macro_addr[AddrWidth-1:0] = waddr;
        read_macro_addr[AddrWidth-1:0] = raddr;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[Width-1:0] = wdata;
    end

    // Row select follows the last read
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_row_q <= '0;
      end else if (re) begin
        read_row_q <= read_row;
      end
    end

    assign rdata = row_rdata[read_row_q][Width-1:0];

    // Macro tiles
    for (genvar row_index = 0; row_index < 2 ** RowWidth; row_index++) begin : g_row
      if (row_index >= Rows) begin : g_absent
        assign row_rdata[row_index] = '0;
      end else begin : g_present
        localparam logic [RowWidth-1:0] RowNumber = row_index[RowWidth-1:0];

        logic write_row_en;
        logic read_row_en;
        assign write_row_en = we && (write_row == RowNumber);
        assign read_row_en  = re && (read_row == RowNumber);

        for (genvar column = 0; column < Columns; column++) begin : g_column
          logic [MacroWidth-1:0] macro_wdata;
          logic [MacroWidth-1:0] macro_rdata;

          assign macro_wdata = padded_wdata[column*MacroWidth+:MacroWidth];
          assign row_rdata[row_index][column*MacroWidth+:MacroWidth] = macro_rdata;

          case (Macro)
            0: begin : g_128x64
              fakeregfile_128x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_row_en),
                  .raddr_in (read_macro_addr),
                  .rdata_out(macro_rdata),
                  .wclk     (clk),
                  .wen_in   (write_row_en),
                  .waddr_in (write_macro_addr),
                  .wdata_in (macro_wdata),
                  .wmask_in ('1)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_row_en),
                  .raddr_in (read_macro_addr),
                  .rdata_out(macro_rdata),
                  .wclk     (clk),
                  .wen_in   (write_row_en),
                  .waddr_in (write_macro_addr),
                  .wdata_in (macro_wdata),
                  .wmask_in ('1)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_macro (
                  .rclk     (clk),
                  .ren_in   (read_row_en),
                  .raddr_in (read_macro_addr),
                  .rdata_out(macro_rdata),
                  .wclk     (clk),
                  .wen_in   (write_row_en),
                  .waddr_in (write_macro_addr),
                  .wdata_in (macro_wdata),
                  .wmask_in ('1)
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
