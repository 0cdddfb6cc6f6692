// =============================================================================
// nr_ram_macro.sv
// ASAP7 macro tiling behind the RAM wrappers
// =============================================================================

module nr_ram_macro #(
    parameter bit          TwoPort = 1'b1,
    parameter int unsigned Depth   = 2,
    parameter int unsigned Width   = 1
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

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------
  // Macro tiles
  // ---------------------------------------------------------------------------

  // A one-port macro takes the write address when it writes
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

        if (TwoPort) begin : g_two_port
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
        end else begin : g_one_port
          case (Macro)
            0: begin : g_2048x39
              fakeram7_2048x39 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            1: begin : g_256x256
              fakeram7_256x256 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            2: begin : g_64x256
              fakeram7_64x256 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            3: begin : g_128x64
              fakeram7_128x64 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            4: begin : g_256x34
              fakeram7_256x34 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            5: begin : g_256x32
              fakeram7_256x32 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            6: begin : g_64x28
              fakeram7_64x28 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            7: begin : g_64x25
              fakeram7_64x25 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
            default:
            begin : g_64x21
              fakeram7_64x21 u_macro (
                  .clk   (clk),
                  .ce_in (read_row_en || write_row_en),
                  .we_in (write_row_en),
                  .addr_in(write_row_en ? write_macro_addr : read_macro_addr),
                  .wd_in (macro_wdata),
                  .rd_out(macro_rdata)
              );
            end
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  if (!TwoPort) begin : g_one_port_check
    // Lint reports the reset sampled by this assertion as a synchronous use
    // of an asynchronous reset. The waiver covers the assertion only.
    // verilator lint_off SYNCASYNCNET
    one_port_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(we && re))
    else $error("nr_ram_macro read and write in one cycle on a one-port macro");
    // verilator lint_on SYNCASYNCNET
  end
`endif
`else
  if (1) begin : g_no_macros
    $error("nr_ram_macro is built only with NR_ASAP7");
  end
`endif

endmodule
