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

  logic                      tile_we;
  logic [     AddrWidth-1:0] tile_waddr;
  logic [         Width-1:0] tile_wdata;
  logic [MacroAddrWidth-1:0] write_macro_addr;
  logic [MacroAddrWidth-1:0] read_macro_addr;
  logic [      RowWidth-1:0] write_row;
  logic [      RowWidth-1:0] read_row;
  logic [      RowWidth-1:0] read_row_q;
  logic [   PaddedWidth-1:0] padded_wdata;
  logic [   PaddedWidth-1:0] row_rdata        [2**RowWidth];
  logic [         Width-1:0] tile_rdata;

  // ---------------------------------------------------------------------------
  // Write and read data paths
  // ---------------------------------------------------------------------------

  if (TwoPort) begin : g_write_delay
    logic                 write_q;
    logic [AddrWidth-1:0] write_addr_q;
    logic [    Width-1:0] write_data_q;
    logic                 forward;
    logic                 forward_q;
    logic [    Width-1:0] forward_data_q;

    // The regfile tiles return unknown data for a read of the word written
    // in the same cycle, where the array returns the old word. Writes are
    // therefore applied one cycle late, and a read of the word still
    // waiting to be written takes it from the write register.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= 1'b0;
      end else begin
        write_q <= we;
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        write_addr_q <= waddr;
        write_data_q <= wdata;
      end
    end

    assign forward = write_q && (write_addr_q == raddr);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        forward_q <= 1'b0;
      end else if (re) begin
        forward_q <= forward;
      end
    end

    always_ff @(posedge clk) begin
      if (re && forward) begin
        forward_data_q <= write_data_q;
      end
    end

    assign tile_we    = write_q;
    assign tile_waddr = write_addr_q;
    assign tile_wdata = write_data_q;
    assign rdata      = forward_q ? forward_data_q : tile_rdata;
  end else begin : g_read_hold
    logic             fresh_q;
    logic [Width-1:0] held_q;

    // A write to a one-port tile makes its output unknown, where the array
    // keeps the last read word until the next read. The word is therefore
    // passed through in the cycle after the read and held in a register
    // from then on.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q <= 1'b0;
      end else begin
        fresh_q <= re;
      end
    end

    always_ff @(posedge clk) begin
      if (fresh_q) begin
        held_q <= tile_rdata;
      end
    end

    assign tile_we    = we;
    assign tile_waddr = waddr;
    assign tile_wdata = wdata;
    assign rdata      = fresh_q ? tile_rdata : held_q;
  end

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  if (Rows > 1) begin : g_split
    assign write_macro_addr = tile_waddr[MacroAddrWidth-1:0];
    assign read_macro_addr  = raddr[MacroAddrWidth-1:0];
    assign write_row        = tile_waddr[AddrWidth-1:MacroAddrWidth];
    assign read_row         = raddr[AddrWidth-1:MacroAddrWidth];
  end else begin : g_single_row
    always_comb begin
      write_macro_addr = '0;
      read_macro_addr = '0;
      write_macro_addr[AddrWidth-1:0] = tile_waddr;
      read_macro_addr[AddrWidth-1:0] = raddr;
    end
    assign write_row = '0;
    assign read_row  = '0;
  end

  always_comb begin
    padded_wdata = '0;
    padded_wdata[Width-1:0] = tile_wdata;
  end

  // Row select follows the last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q <= '0;
    end else if (re) begin
      read_row_q <= read_row;
    end
  end

  assign tile_rdata = row_rdata[read_row_q][Width-1:0];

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
      assign write_row_en = tile_we && (write_row == RowNumber);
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
