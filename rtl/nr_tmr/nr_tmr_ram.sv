// =============================================================================
// nr_tmr_ram.sv
// Banked timer RAM with registered addresses
// =============================================================================

module nr_tmr_ram #(
    parameter int unsigned Depth     = 4096,
    parameter int unsigned Width     = 1,
    parameter int unsigned BankDepth = 512
) (
    input logic clk,
    input logic rst_n,

    // A read presented in one cycle returns its word two cycles later
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata,

    // A write presented in one cycle is made at the end of the next
    input logic                     we,
    input logic [$clog2(Depth)-1:0] waddr,
    input logic [        Width-1:0] wdata
);

  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Bank = (Depth < BankDepth) ? Depth : BankDepth;
  localparam int unsigned Banks = Depth / Bank;
  localparam int unsigned BankAddrW = $clog2(Bank);
  localparam int unsigned BankW = (Banks > 1) ? $clog2(Banks) : 1;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [BankW-1:0] bank_t;

  if (Depth != (1 << AddrW) || BankDepth != (1 << $clog2(BankDepth))) begin : g_bad_size
    $error("nr_tmr_ram needs power-of-two depths");
  end

  function automatic bank_t bank_of(addr_t addr);
    bank_t bank;
    bank = '0;
    if (Banks > 1) begin
      bank = BankW'(addr >> BankAddrW);
    end
    return bank;
  endfunction

  // ---------------------------------------------------------------------------
  // Address registers per bank
  // ---------------------------------------------------------------------------

  // Each bank loads its own copy of the address only when it is accessed.
  // The copies therefore differ and are not merged, and no net from the
  // issue logic reaches more than one bank's tiles.
  logic       [Banks-1:0] read_q;
  bank_addr_t             read_addr_q [Banks];
  logic       [Banks-1:0] write_q;
  bank_addr_t             write_addr_q[Banks];
  logic       [Width-1:0] write_data_q[Banks];
  logic       [Width-1:0] bank_rdata  [Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam bank_t BankNumber = bank_t'(bank);

    logic read_hit;
    logic write_hit;

    assign read_hit  = re && bank_of(raddr) == BankNumber;
    assign write_hit = we && bank_of(waddr) == BankNumber;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q[bank]  <= 1'b0;
        write_q[bank] <= 1'b0;
      end else begin
        read_q[bank]  <= read_hit;
        write_q[bank] <= write_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (read_hit) begin
        read_addr_q[bank] <= raddr[BankAddrW-1:0];
      end
      if (write_hit) begin
        write_addr_q[bank] <= waddr[BankAddrW-1:0];
        write_data_q[bank] <= wdata;
      end
    end

    nr_ram_1r1w #(
        .Depth(Bank),
        .Width(Width)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (write_q[bank]),
        .waddr(write_addr_q[bank]),
        .wdata(write_data_q[bank]),
        .re   (read_q[bank]),
        .raddr(read_addr_q[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Read return and bypass
  // ---------------------------------------------------------------------------

  // A read and a write of one word at the same edge return the written
  // word, because the macro leaves that read undefined.
  logic              any_read_q;
  addr_t             any_read_addr_q;
  logic              any_write_q;
  addr_t             any_write_addr_q;
  logic  [Width-1:0] any_write_data_q;
  logic              bypass_q;
  logic  [Width-1:0] bypass_data_q;
  bank_t             read_bank;
  bank_t             read_bank_q;

  assign read_bank = bank_of(any_read_addr_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_read_q  <= 1'b0;
      any_write_q <= 1'b0;
      bypass_q    <= 1'b0;
      read_bank_q <= '0;
    end else begin
      any_read_q  <= re;
      any_write_q <= we;
      if (any_read_q) begin
        bypass_q    <= any_write_q && any_write_addr_q == any_read_addr_q;
        read_bank_q <= read_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      any_read_addr_q <= raddr;
    end
    if (we) begin
      any_write_addr_q <= waddr;
      any_write_data_q <= wdata;
    end
    if (any_read_q) begin
      bypass_data_q <= any_write_data_q;
    end
  end

  assign rdata = bypass_q ? bypass_data_q : bank_rdata[read_bank_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_q))
  else $error("nr_tmr_ram read of two banks at once");

  one_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_q))
  else $error("nr_tmr_ram write of two banks at once");

  read_copy_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_read_q |-> read_q[read_bank] && read_addr_q[read_bank] == any_read_addr_q[BankAddrW-1:0])
  else $error("nr_tmr_ram bank read address differs from the read");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
