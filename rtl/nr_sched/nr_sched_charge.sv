// =============================================================================
// nr_sched_charge.sv
// Quantum and rate tables, grant charges
// =============================================================================

module nr_sched_charge
  import nr_pkg::*;
#(
    parameter int unsigned NumSls   = 16,
    parameter int unsigned NumRates = 64
) (
    input logic clk,
    input logic rst_n,

    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    output logic [  NumSls-1:0][31:0] quantum,
    output logic [NumRates-1:0]       paced_code,

    // Grant return or fill from the update pipeline
    input logic            return_valid,
    input logic            return_clear,
    input logic            return_run,
    input nr_slot_t        return_slot,
    input logic     [ 3:0] return_sl,
    input logic     [ 5:0] return_rate,
    input logic     [31:0] return_left,

    // Appends from the update pipeline, delayed to leave with the charge
    input logic           append_valid,
    input logic     [4:0] append_list,
    input nr_slot_t       append_slot,

    output logic            charge_we,
    output nr_slot_t        charge_slot,
    output logic     [31:0] charge_cycles,

    output logic        debt_valid,
    output logic [ 3:0] debt_sl,
    output logic [31:0] debt_bytes,

    output logic           append_out_valid,
    output logic     [4:0] append_out_list,
    output nr_slot_t       append_out_slot
);

  localparam int unsigned RateW = 16;
  localparam int unsigned BeatsW = 24;
  localparam int unsigned BeatShift = 6;
  localparam int unsigned Stages = 4;

  // Charges stay below 2^30 cycles, so the grant side can tell them from
  // a deadline that wrapped
  localparam logic [31:0] MaxCharge = 32'h3fff_ffff;

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------

  logic [  NumSls-1:0][     31:0] quantum_q;
  logic [NumRates-1:0][RateW-1:0] rate_q;

  // Rate entries past 16 bits saturate, which is slower than 3 kB/s
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_q <= '0;
      rate_q    <= '0;
    end else if (tbl_wr_valid) begin
      if (tbl_wr.addr >= REG_SL_QUANTUM && tbl_wr.addr < REG_SL_QUANTUM + REG_ADDR_W'(4 * NumSls))
      begin
        quantum_q[4'((tbl_wr.addr-REG_SL_QUANTUM)>>2)] <= tbl_wr.data;
      end
      if (tbl_wr.addr >= REG_RATE_TABLE &&
          tbl_wr.addr < REG_RATE_TABLE + REG_ADDR_W'(4 * NumRates)) begin
        rate_q[6'((tbl_wr.addr-REG_RATE_TABLE)>>2)] <=
            (tbl_wr.data[31:RateW] != '0) ? '1 : tbl_wr.data[RateW-1:0];
      end
    end
  end

  assign quantum = quantum_q;

  always_comb begin
    for (int r = 0; r < NumRates; r++) begin
      paced_code[r] = rate_q[r] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Charge pipeline
  // ---------------------------------------------------------------------------

  // Stage one: registered return. Stage two: bytes used and overrun.
  // Stage three also takes the overrun. A paced grant carried a quantum of
  // one byte, and its overrun is still counted against the SL quantum.
  // Stage three: two partial products. Stage four: sum and saturate.
  logic                  c1_valid_q;
  logic                  c1_clear_q;
  logic                  c1_run_q;
  nr_slot_t              c1_slot_q;
  logic     [       3:0] c1_sl_q;
  logic     [       5:0] c1_rate_q;
  logic     [      31:0] c1_left_q;
  logic                  c2_valid_q;
  logic                  c2_run_q;
  nr_slot_t              c2_slot_q;
  logic     [       3:0] c2_sl_q;
  logic     [ RateW-1:0] c2_rate_q;
  logic     [BeatsW-1:0] c2_beats_q;
  logic     [      33:0] c2_used_q;
  logic     [      31:0] c2_quantum_q;
  logic                  c3_valid_q;
  logic                  c3_run_q;
  nr_slot_t              c3_slot_q;
  logic     [       3:0] c3_sl_q;
  logic     [      31:0] c3_over_q;
  logic     [      31:0] c3_low_q;
  logic     [      23:0] c3_high_q;
  logic                  c4_valid_q;
  logic                  c4_run_q;
  nr_slot_t              c4_slot_q;
  logic     [       3:0] c4_sl_q;
  logic     [      31:0] c4_over_q;
  logic     [      31:0] c4_cycles_q;
  logic     [      33:0] used;
  logic     [      33:0] base;
  logic     [      33:0] over;
  logic     [      33:0] beats;
  logic     [      40:0] total;

  // Fills, empty grants and grants outside RTS charge nothing. A paced grant
  // carries one packet, which is charged one more 64-byte block for its
  // headers, because the rate counts bytes on the wire.
  always_comb begin
    logic paced;
    paced = rate_q[c1_rate_q] != '0;
    base  = paced ? 34'd1 : {2'b00, quantum_q[c1_sl_q]};
    used  = base - {{2{c1_left_q[31]}}, c1_left_q};
    beats = (used[33] || c1_clear_q) ? '0 : (used + 34'((1 << BeatShift) - 1)) >> BeatShift;
    if (paced && !used[33] && !c1_clear_q && used != '0) begin
      beats = beats + 34'd1;
    end
  end

  assign total = {c3_high_q, 16'd0} + 41'(c3_low_q);
  assign over  = c2_used_q - {2'b00, c2_quantum_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid_q <= 1'b0;
      c2_valid_q <= 1'b0;
      c3_valid_q <= 1'b0;
      c4_valid_q <= 1'b0;
    end else begin
      c1_valid_q <= return_valid;
      c2_valid_q <= c1_valid_q;
      c3_valid_q <= c2_valid_q;
      c4_valid_q <= c3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    c1_clear_q   <= return_clear;
    c1_run_q     <= return_run;
    c1_slot_q    <= return_slot;
    c1_sl_q      <= return_sl;
    c1_rate_q    <= return_rate;
    c1_left_q    <= return_left;

    c2_run_q     <= c1_run_q && !c1_clear_q;
    c2_slot_q    <= c1_slot_q;
    c2_sl_q      <= c1_sl_q;
    c2_rate_q    <= (c1_clear_q || !c1_run_q) ? '0 : rate_q[c1_rate_q];
    c2_beats_q   <= (beats[33:BeatsW] != '0) ? '1 : BeatsW'(beats);
    c2_used_q    <= used[33] ? '0 : used;
    c2_quantum_q <= quantum_q[c1_sl_q];

    c3_run_q     <= c2_run_q;
    c3_slot_q    <= c2_slot_q;
    c3_sl_q      <= c2_sl_q;
    c3_over_q    <= over[33] ? '0 : (over[32] ? '1 : 32'(over));
    c3_low_q     <= c2_rate_q * c2_beats_q[15:0];
    c3_high_q    <= c2_rate_q * c2_beats_q[BeatsW-1:16];

    c4_run_q     <= c3_run_q;
    c4_slot_q    <= c3_slot_q;
    c4_sl_q      <= c3_sl_q;
    c4_over_q    <= c3_over_q;
    c4_cycles_q  <= (total > 41'(MaxCharge)) ? MaxCharge : 32'(total);
  end

  assign charge_we     = c4_valid_q;
  assign charge_slot   = c4_slot_q;
  assign charge_cycles = c4_cycles_q;
  assign debt_valid    = c4_valid_q && c4_run_q && (c4_over_q != '0);
  assign debt_sl       = c4_sl_q;
  assign debt_bytes    = c4_over_q;

  // ---------------------------------------------------------------------------
  // Append delay
  // ---------------------------------------------------------------------------

  // An append leaves in the cycle its slot's charge is written, so the pop
  // that follows reads the new charge
  logic     [Stages-1:0]      delay_valid_q;
  logic     [Stages-1:0][4:0] delay_list_q;
  nr_slot_t [Stages-1:0]      delay_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[Stages-2:0], append_valid};
    end
  end

  always_ff @(posedge clk) begin
    delay_list_q <= {delay_list_q[Stages-2:0], append_list};
    delay_slot_q <= {delay_slot_q[Stages-2:0], append_slot};
  end

  assign append_out_valid = delay_valid_q[Stages-1];
  assign append_out_list  = delay_list_q[Stages-1];
  assign append_out_slot  = delay_slot_q[Stages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  charge_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) charge_we |-> charge_cycles <= MaxCharge)
  else $error("nr_sched_charge charge of %0d cycles past the limit", charge_cycles);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
