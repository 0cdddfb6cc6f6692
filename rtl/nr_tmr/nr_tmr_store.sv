// =============================================================================
// nr_tmr_store.sv
// Timer pointer and entry word RAMs
// =============================================================================

module nr_tmr_store #(
    parameter int unsigned NumEntries = 4096,
    parameter int unsigned BankDepth  = 512,
    parameter type         entry_t    = logic,
    parameter type         link_t     = logic,
    parameter type         meta_t     = logic
) (
    input logic clk,
    input logic rst_n,

    // Next pointers. A read returns its word two cycles after the request,
    // and a write is made at the end of the cycle after it.
    input  logic   next_re,
    input  entry_t next_raddr,
    output link_t  next_rdata,
    input  logic   next_we,
    input  entry_t next_waddr,
    input  link_t  next_wdata,

    // Previous pointers
    input  logic   prev_re,
    input  entry_t prev_raddr,
    output entry_t prev_rdata,
    input  logic   prev_we,
    input  entry_t prev_waddr,
    input  entry_t prev_wdata,

    // Entry words
    input  logic   meta_re,
    input  entry_t meta_raddr,
    output meta_t  meta_rdata,
    input  logic   meta_we,
    input  entry_t meta_waddr,
    input  meta_t  meta_wdata,

    output logic sweep_active
);

  localparam int unsigned LastEntry = NumEntries - 1;

  // ---------------------------------------------------------------------------
  // Clearing after reset
  // ---------------------------------------------------------------------------

  // The RAMs hold no reset value, and the armed and linked bits live in the
  // entry words, so every word is written to zero before the first request
  logic   sweep_active_q;
  entry_t sweep_entry_q;
  logic   entry_we;
  entry_t entry_waddr;
  meta_t  entry_wdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_entry_q  <= '0;
    end else if (sweep_active_q) begin
      sweep_entry_q <= sweep_entry_q + 1'b1;
      if (sweep_entry_q == entry_t'(LastEntry)) begin
        sweep_active_q <= 1'b0;
      end
    end
  end

  assign sweep_active = sweep_active_q;
  assign entry_we     = sweep_active_q || meta_we;
  assign entry_waddr  = sweep_active_q ? sweep_entry_q : meta_waddr;
  assign entry_wdata  = sweep_active_q ? '0 : meta_wdata;

  // ---------------------------------------------------------------------------
  // RAMs
  // ---------------------------------------------------------------------------

  nr_tmr_ram #(
      .Depth    (NumEntries),
      .Width    ($bits(link_t)),
      .BankDepth(BankDepth)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (next_re),
      .raddr(next_raddr),
      .rdata(next_rdata),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(next_wdata)
  );

  nr_tmr_ram #(
      .Depth    (NumEntries),
      .Width    ($bits(entry_t)),
      .BankDepth(BankDepth)
  ) u_prev_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (prev_re),
      .raddr(prev_raddr),
      .rdata(prev_rdata),
      .we   (prev_we),
      .waddr(prev_waddr),
      .wdata(prev_wdata)
  );

  nr_tmr_ram #(
      .Depth    (NumEntries),
      .Width    ($bits(meta_t)),
      .BankDepth(BankDepth)
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (meta_re),
      .raddr(meta_raddr),
      .rdata(meta_rdata),
      .we   (entry_we),
      .waddr(entry_waddr),
      .wdata(entry_wdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  no_access_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_active_q |-> !meta_we && !next_we && !prev_we)
  else $error("nr_tmr_store write while the entry words are cleared");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
