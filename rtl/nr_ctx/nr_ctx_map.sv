// =============================================================================
// nr_ctx_map.sv
// Pending-doorbell map and deferred QP loader
// =============================================================================

module nr_ctx_map
  import nr_pkg::*;
#(
    parameter int unsigned NumSlots = 2048,
    parameter int unsigned Ways     = 8
) (
    input logic clk,
    input logic rst_n,

    // Set or clear one QPN, in decision order
    input  logic     op_valid,
    output logic     op_space,
    input  logic     op_mark,
    input  nr_lqpn_t op_qpn,

    // Row of a QPN may hold a pending doorbell
    input  nr_lqpn_t probe_qpn,
    output logic     probe_pending,

    // Pins seen by the loader, any unit and the requester-side units
    input logic [NumSlots-1:0] hold_any,
    input logic [NumSlots-1:0] hold_requester,

    // Lowest pending QPN of a set that has an unpinned way
    output logic     load_valid,
    input  logic     load_ready,
    output nr_lqpn_t load_qpn,
    output logic     load_stale
);

  localparam int unsigned NumSets = NumSlots / Ways;
  localparam int unsigned SetW = $clog2(NumSets);
  localparam int unsigned RowBits = 256;
  localparam int unsigned BitW = $clog2(RowBits);
  localparam int unsigned Rows = (1 << LQPN_W) / RowBits;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned Chunks = Rows / NumSets;
  localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned OpDepth = 4;

  typedef struct packed {
    logic     mark;
    nr_lqpn_t qpn;
  } map_op_t;

  typedef enum logic [1:0] {
    MAP_CLEAR,
    MAP_IDLE,
    MAP_MODIFY,
    MAP_FIND
  } map_state_e;

  map_state_e                         state_q;
  map_op_t                            head;
  map_op_t                            pushed;
  logic                               head_valid;
  logic                               head_pop;
  logic       [$clog2(OpDepth+1)-1:0] op_count;
  logic       [             Rows-1:0] summary_q;
  logic       [             RowW-1:0] row_q;
  logic       [             BitW-1:0] bit_q;
  logic                               mark_q;
  logic                               ram_en;
  logic                               ram_we;
  logic       [             RowW-1:0] ram_addr;
  logic       [          RowBits-1:0] ram_wdata;
  logic       [          RowBits-1:0] ram_rdata;
  logic       [             SetW-1:0] pointer_q;
  logic       [           Chunks-1:0] set_rows;
  logic       [           ChunkW-1:0] lowest_chunk;
  logic       [             RowW-1:0] find_row;
  logic                               candidate;
  logic       [             Ways-1:0] way_unheld;
  logic       [             Ways-1:0] way_free_of_requester;
  logic                               two_free_of_requester;
  logic                               find_start;
  logic                               find_hit;
  logic       [             BitW-1:0] find_bit;
  logic                               load_valid_q;
  nr_lqpn_t                           load_qpn_q;
  logic                               stale_q;
  logic                               clear_seen;
  logic       [           LQPN_W-1:0] head_rotated;
  logic       [           LQPN_W-1:0] op_rotated;
  logic       [           LQPN_W-1:0] probe_rotated;
  logic       [             BitW-1:0] unused_bits;
  logic                               unused_ready;

  // A row holds 256 QPNs of one set, so the set index leads the row number
  function automatic logic [LQPN_W-1:0] rotate_in(nr_lqpn_t value);
    return {value[SetW-1:0], value[LQPN_W-1:SetW]};
  endfunction

  function automatic nr_lqpn_t rotate_out(logic [LQPN_W-1:0] rotated);
    return {rotated[LQPN_W-SetW-1:0], rotated[LQPN_W-1:LQPN_W-SetW]};
  endfunction

  assign head_rotated  = rotate_in(head.qpn);
  assign op_rotated    = rotate_in(op_qpn);
  assign probe_rotated = rotate_in(probe_qpn);
  assign unused_bits   = op_rotated[BitW-1:0] ^ probe_rotated[BitW-1:0];

  // ---------------------------------------------------------------------------
  // Operation queue
  // ---------------------------------------------------------------------------

  assign pushed.mark = op_mark;
  assign pushed.qpn  = op_qpn;

  nr_fifo #(
      .T    (map_op_t),
      .Depth(OpDepth)
  ) u_ops (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(op_valid),
      .push_ready(unused_ready),
      .push_data (pushed),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (op_count)
  );

  assign op_space      = (op_count < ($clog2(OpDepth + 1))'(OpDepth - 1));
  assign probe_pending = summary_q[probe_rotated[LQPN_W-1:BitW]];
  assign head_pop      = head_valid && (state_q == MAP_IDLE);

  // ---------------------------------------------------------------------------
  // Loader candidate
  // ---------------------------------------------------------------------------

  // The loader walks the sets one per idle cycle and tries a set only when it
  // has a way no unit holds and two ways free of requester work.
  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      way_unheld[way]            = !hold_any[32'(pointer_q)*Ways+way];
      way_free_of_requester[way] = !hold_requester[32'(pointer_q)*Ways+way];
    end
    two_free_of_requester = (way_free_of_requester & (way_free_of_requester - 1'b1)) != '0;
  end

  always_comb begin
    set_rows     = summary_q[32'(pointer_q)*Chunks+:Chunks];
    lowest_chunk = '0;
    for (int chunk = Chunks - 1; chunk >= 0; chunk--) begin
      if (set_rows[chunk]) begin
        lowest_chunk = ChunkW'(chunk);
      end
    end
    find_row = RowW'(32'(pointer_q) * Chunks + 32'(lowest_chunk));
  end

  assign candidate  = (set_rows != '0) && (way_unheld != '0) && two_free_of_requester;
  assign find_start = (state_q == MAP_IDLE) && !head_valid && !load_valid_q && candidate;

  // ---------------------------------------------------------------------------
  // Map RAM
  // ---------------------------------------------------------------------------

  // The RAM holds no reset, so every row is written to zero after reset
  // before the first mark.

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = '0;
    ram_wdata = ram_rdata;
    if (head_pop) begin
      ram_en   = 1'b1;
      ram_addr = head_rotated[LQPN_W-1:BitW];
    end else if (find_start) begin
      ram_en   = 1'b1;
      ram_addr = find_row;
    end else if (state_q == MAP_MODIFY) begin
      ram_en           = 1'b1;
      ram_we           = 1'b1;
      ram_addr         = row_q;
      ram_wdata[bit_q] = mark_q;
    end else if (state_q == MAP_CLEAR) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = row_q;
      ram_wdata = '0;
    end
  end

  nr_ram_sp #(
      .Depth(Rows),
      .Width(RowBits)
  ) u_map (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_comb begin
    find_hit = (ram_rdata != '0);
    find_bit = '0;
    for (int position = RowBits - 1; position >= 0; position--) begin
      if (ram_rdata[position]) begin
        find_bit = BitW'(position);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= MAP_CLEAR;
      summary_q    <= '0;
      row_q        <= '0;
      bit_q        <= '0;
      mark_q       <= 1'b0;
      pointer_q    <= '0;
      load_valid_q <= 1'b0;
      load_qpn_q   <= '0;
    end else begin
      // A mark shows in the summary as soon as it is queued, so a later clear
      // of the same row is never skipped.
      if (op_valid && op_mark) begin
        summary_q[op_rotated[LQPN_W-1:BitW]] <= 1'b1;
      end

      unique case (state_q)
        MAP_IDLE: begin
          if (head_pop) begin
            row_q   <= head_rotated[LQPN_W-1:BitW];
            bit_q   <= head_rotated[BitW-1:0];
            mark_q  <= head.mark;
            state_q <= MAP_MODIFY;
          end else if (find_start) begin
            row_q   <= find_row;
            state_q <= MAP_FIND;
          end
          if (!head_valid && !load_valid_q) begin
            pointer_q <= pointer_q + 1'b1;
          end
        end
        MAP_MODIFY: begin
          if (ram_wdata != '0) begin
            summary_q[row_q] <= 1'b1;
          end else if (!(op_valid && op_mark && op_rotated[LQPN_W-1:BitW] == row_q)) begin
            summary_q[row_q] <= 1'b0;
          end
          state_q <= MAP_IDLE;
        end
        MAP_FIND: begin
          if (find_hit) begin
            load_valid_q <= 1'b1;
            load_qpn_q   <= rotate_out({row_q, find_bit});
          end else if (!(op_valid && op_mark && op_rotated[LQPN_W-1:BitW] == row_q)) begin
            summary_q[row_q] <= 1'b0;
          end
          state_q <= MAP_IDLE;
        end
        MAP_CLEAR: begin
          row_q <= row_q + 1'b1;
          if (row_q == RowW'(Rows - 1)) begin
            state_q <= MAP_IDLE;
          end
        end
        default: state_q <= MAP_IDLE;
      endcase

      if (load_valid_q && load_ready) begin
        load_valid_q <= 1'b0;
      end
    end
  end

  // A clear queued while a find is under way may be for the QPN it finds,
  // so that load is marked stale and skipped. The bit, if still set, is found
  // again on a later pass.
  assign clear_seen = op_valid && !op_mark &&
      (find_start || state_q == MAP_FIND || (load_valid_q && op_qpn == load_qpn_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (find_start && !clear_seen) begin
      stale_q <= 1'b0;
    end else if (clear_seen) begin
      stale_q <= 1'b1;
    end
  end

  assign load_valid = load_valid_q;
  assign load_qpn   = load_qpn_q;
  assign load_stale = stale_q || clear_seen;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> 32'(op_count) != OpDepth)
  else $error("nr_ctx_map operation queue overflow");

  load_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load_ready |=> load_valid && $stable(
      load_qpn
  ))
  else $error("nr_ctx_map load request changed under stall");

  geometry :
  assert property (@(posedge clk) Chunks * NumSets == Rows)
  else $error("nr_ctx_map needs at most 256 sets");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
