// =============================================================================
// nr_tmr_clock.sv
// Timer duration tables, ticks and wheel cursors
// =============================================================================

module nr_tmr_clock
  import nr_pkg::*;
#(
    parameter int unsigned TimeW = 34,
    parameter int unsigned SpanW = 24
) (
    input logic clk,
    input logic rst_n,

    input logic [31:0] ack_tick,
    input logic [31:0] rnr_tick,

    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    input  nr_tmr_kind_e                  lookup_kind,
    input  logic         [TMR_CODE_W-1:0] lookup_code,
    output logic         [          31:0] duration,

    // A wheel step moves the cursor of one kind by one tick
    input logic step_go,
    input logic step_kind,

    output logic [1:0][TimeW-1:0] now_plus_one_q,
    output logic [1:0][TimeW-1:0] ref_q,
    output logic [1:0][TimeW-1:0] ref_plus_one_q,
    output logic [1:0][TimeW-1:0] ref_plus_span_q,
    output logic [1:0]            step_pending
);

  localparam int unsigned TableWords = 32;
  localparam logic [TimeW-1:0] SpanLast = TimeW'((64'd1 << SpanW) - 1);

  // ---------------------------------------------------------------------------
  // Duration tables
  // ---------------------------------------------------------------------------

  logic [1:0][TableWords-1:0][31:0] table_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= '0;
    end else if (tbl_wr_valid) begin
      if (tbl_wr.addr[REG_ADDR_W-1:7] == REG_ACK_TIMER_TABLE[REG_ADDR_W-1:7]) begin
        table_q[TMR_ACK][tbl_wr.addr[6:2]] <= tbl_wr.data;
      end
      if (tbl_wr.addr[REG_ADDR_W-1:7] == REG_RNR_TIMER_TABLE[REG_ADDR_W-1:7]) begin
        table_q[TMR_RNR][tbl_wr.addr[6:2]] <= tbl_wr.data;
      end
    end
  end

  assign duration = table_q[lookup_kind][5'(lookup_code)];

  // ---------------------------------------------------------------------------
  // Ticks and cursors
  // ---------------------------------------------------------------------------

  logic [1:0][     31:0] tick_div_q;
  logic [1:0]            tick_pulse;
  logic [1:0][TimeW-1:0] now_q;

  for (genvar kind = 0; kind < 2; kind++) begin : g_tick
    logic [31:0] tick_len;

    assign tick_len           = (kind == TMR_ACK) ? ack_tick : rnr_tick;
    assign tick_pulse[kind]   = (tick_div_q[kind] == '0);
    assign step_pending[kind] = (now_q[kind] != ref_q[kind]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_div_q[kind]      <= '0;
        now_q[kind]           <= '0;
        now_plus_one_q[kind]  <= TimeW'(1);
        ref_q[kind]           <= '0;
        ref_plus_one_q[kind]  <= TimeW'(1);
        ref_plus_span_q[kind] <= SpanLast;
      end else begin
        if (tick_pulse[kind]) begin
          tick_div_q[kind]     <= (tick_len == '0) ? '0 : tick_len - 1'b1;
          now_q[kind]          <= now_plus_one_q[kind];
          now_plus_one_q[kind] <= now_plus_one_q[kind] + 1'b1;
        end else begin
          tick_div_q[kind] <= tick_div_q[kind] - 1'b1;
        end
        if (step_go && step_kind == kind) begin
          ref_q[kind]           <= ref_plus_one_q[kind];
          ref_plus_one_q[kind]  <= ref_plus_one_q[kind] + 1'b1;
          ref_plus_span_q[kind] <= ref_plus_span_q[kind] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  for (genvar kind = 0; kind < 2; kind++) begin : g_cursor_check
    logic [TimeW-1:0] backlog;
    assign backlog = now_q[kind] - ref_q[kind];

    cursor_behind_now :
    assert property (@(posedge clk) disable iff (!rst_n) !backlog[TimeW-1])
    else $error("nr_tmr_clock cursor ahead of the tick count");

    step_only_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_go && step_kind == kind |-> step_pending[kind])
    else $error("nr_tmr_clock step with no tick pending");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
