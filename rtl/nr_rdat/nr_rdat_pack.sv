// =============================================================================
// nr_rdat_pack.sv
// Read data packing and the response payload buffer
// =============================================================================

module nr_rdat_pack
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter int unsigned PieceDepth = 64,
    parameter int unsigned DoneDepth = 16,
    parameter type piece_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Host read issued for one piece of a response packet
    input  logic   piece_push,
    output logic   piece_push_ready,
    input  piece_t piece_in,

    input  logic            read_rd_data_valid,
    output logic            read_rd_data_ready,
    // Reads return in request order, so the tag is unused
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t read_rd_data,
    // verilator lint_on UNUSEDSIGNAL

    // Packets whose rows are all written, with the host error seen on them
    output logic done_valid,
    input  logic done_ready,
    output logic done_error,

    // Row reads of the response lane, which take the port first
    input  logic                                                buf_re,
    input  logic [$clog2(Cfg.rspbuf_bytes / (2 * BYTES_W))-1:0] buf_raddr,
    output logic [                                2*DATA_W-1:0] buf_rdata
);

  localparam int unsigned BufRows = Cfg.rspbuf_bytes / (2 * BYTES_W);
  localparam int unsigned RowW = $clog2(BufRows);
  localparam int unsigned RowDepth = 8;
  localparam int unsigned RowSpace = 3;

  typedef struct packed {
    logic [RowW-1:0]     row;
    logic [2*DATA_W-1:0] data;
    logic                last;
    logic                error;
  } nr_rdat_row_t;

  // ---------------------------------------------------------------------------
  // Read data packing
  // ---------------------------------------------------------------------------

  // The pieces of one response packet are packed into one byte stream that
  // starts on a buffer row. Stage A takes a beat, M and B shift it by the
  // bytes already held, C merges. One idle cycle follows the last beat of a
  // packet so that C can emit the spill beat. Intake stops while the row
  // queue could not take every beat already in the stages.
  piece_t                            piece_head;
  logic                              piece_head_valid;
  logic                              piece_pop;
  logic   [$clog2(PieceDepth+1)-1:0] piece_count;
  logic   [              PLEN_W-1:0] piece_left_q;
  logic                              piece_active_q;
  logic   [                     5:0] held_q;
  logic                              gap_q;
  logic                              take;
  logic   [              PLEN_W-1:0] left;
  logic   [                     6:0] take_bytes;
  logic                              take_piece_end;
  logic                              take_last;
  logic   [                     6:0] held_sum;
  logic   [  $clog2(RowDepth+1)-1:0] row_count;

  nr_fifo #(
      .T    (piece_t),
      .Depth(PieceDepth)
  ) u_pieces (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(piece_push),
      .push_ready(piece_push_ready),
      .push_data (piece_in),
      .pop_valid (piece_head_valid),
      .pop_ready (piece_pop),
      .pop_data  (piece_head),
      .count     (piece_count)
  );

  assign read_rd_data_ready = piece_head_valid && !gap_q && (32'(row_count) < RowSpace);
  assign take               = read_rd_data_valid && read_rd_data_ready;
  assign left               = piece_active_q ? piece_left_q : piece_head.len;
  assign take_bytes         = (left >= PLEN_W'(64)) ? 7'd64 : 7'(left);
  assign take_piece_end     = (left <= PLEN_W'(64));
  assign take_last          = take_piece_end && piece_head.last;
  assign held_sum           = 7'(held_q) + take_bytes;
  assign piece_pop          = take && take_piece_end;

  logic              a_valid_q;
  nr_data_t          a_data_q;
  logic     [   5:0] a_shift_q;
  logic              a_emit_q;
  logic              a_last_q;
  logic              a_spill_q;
  logic              a_error_q;
  logic              m_valid_q;
  logic     [1023:0] m_wide_q;
  logic     [   2:0] m_shift_q;
  logic              m_emit_q;
  logic              m_last_q;
  logic              m_spill_q;
  logic              m_error_q;
  logic              b_valid_q;
  logic     [1023:0] b_wide_q;
  logic              b_emit_q;
  logic              b_last_q;
  logic              b_spill_q;
  logic              b_error_q;
  nr_data_t          residue_q;
  logic              spill_q;
  nr_data_t          spill_data_q;
  logic              error_q;
  logic              beat_we;
  logic              beat_last;
  logic              beat_error;
  nr_data_t          beat_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piece_left_q   <= '0;
      piece_active_q <= 1'b0;
      held_q         <= '0;
      gap_q          <= 1'b0;
      a_valid_q      <= 1'b0;
      m_valid_q      <= 1'b0;
      b_valid_q      <= 1'b0;
    end else begin
      gap_q     <= take && take_last;
      a_valid_q <= take;
      m_valid_q <= a_valid_q;
      b_valid_q <= m_valid_q;
      if (take) begin
        piece_left_q   <= left - PLEN_W'(take_bytes);
        piece_active_q <= !take_piece_end;
        held_q         <= take_last ? 6'd0 : held_sum[5:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      a_data_q  <= read_rd_data.data;
      a_shift_q <= held_q;
      a_emit_q  <= held_sum[6];
      a_last_q  <= take_last;
      a_spill_q <= take_last && held_sum[6] && (held_sum[5:0] != '0);
      a_error_q <= read_rd_data.error;
    end
    // The byte shift takes two stages: whole 8-byte words, then bytes
    if (a_valid_q) begin
      m_wide_q  <= {512'b0, a_data_q} << (64 * a_shift_q[5:3]);
      m_shift_q <= a_shift_q[2:0];
      m_emit_q  <= a_emit_q;
      m_last_q  <= a_last_q;
      m_spill_q <= a_spill_q;
      m_error_q <= a_error_q;
    end
    if (m_valid_q) begin
      b_wide_q  <= m_wide_q << (8 * m_shift_q);
      b_emit_q  <= m_emit_q;
      b_last_q  <= m_last_q;
      b_spill_q <= m_spill_q;
      b_error_q <= m_error_q;
    end
  end

  // Stage C: a full beat, the last beat of a packet, or its spill beat
  always_comb begin
    beat_we    = 1'b0;
    beat_last  = 1'b0;
    beat_data  = residue_q | b_wide_q[511:0];
    beat_error = error_q;
    if (spill_q) begin
      beat_we   = 1'b1;
      beat_last = 1'b1;
      beat_data = spill_data_q;
    end else if (b_valid_q && (b_emit_q || b_last_q)) begin
      beat_we    = 1'b1;
      beat_last  = b_last_q && !b_spill_q;
      beat_error = error_q || b_error_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residue_q <= '0;
      spill_q   <= 1'b0;
      error_q   <= 1'b0;
    end else begin
      spill_q <= b_valid_q && b_spill_q;
      if (b_valid_q) begin
        if (b_last_q) begin
          residue_q <= '0;
        end else if (b_emit_q) begin
          residue_q <= b_wide_q[1023:512];
        end else begin
          residue_q <= residue_q | b_wide_q[511:0];
        end
      end
      // Host errors collect over the packet
      if (beat_we && beat_last) begin
        error_q <= 1'b0;
      end else if (b_valid_q) begin
        error_q <= error_q || b_error_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_spill_q) begin
      spill_data_q <= b_wide_q[1023:512];
    end
  end

  // ---------------------------------------------------------------------------
  // Rows
  // ---------------------------------------------------------------------------

  // Two beats make a row. Every packet starts on a row, so rows are written
  // whole and the RAM needs no write mask.
  logic                    even_valid_q;
  nr_data_t                even_q;
  logic         [RowW-1:0] write_row_q;
  logic                    row_push;
  logic                    row_push_ready;
  nr_rdat_row_t            row_in;
  logic                    row_valid;
  logic                    row_pop;
  nr_rdat_row_t            row_out;

  assign row_push = beat_we && (even_valid_q || beat_last);

  always_comb begin
    row_in.row   = write_row_q;
    row_in.data  = even_valid_q ? {beat_data, even_q} : {{DATA_W{1'b0}}, beat_data};
    row_in.last  = beat_last;
    row_in.error = beat_error;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid_q <= 1'b0;
      write_row_q  <= '0;
    end else if (beat_we) begin
      even_valid_q <= !row_push;
      if (row_push) begin
        write_row_q <= (32'(write_row_q) == BufRows - 1) ? '0 : write_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_we && !row_push) begin
      even_q <= beat_data;
    end
  end

  nr_fifo #(
      .T    (nr_rdat_row_t),
      .Depth(RowDepth)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_push),
      .push_ready(row_push_ready),
      .push_data (row_in),
      .pop_valid (row_valid),
      .pop_ready (row_pop),
      .pop_data  (row_out),
      .count     (row_count)
  );

  // ---------------------------------------------------------------------------
  // Response payload buffer
  // ---------------------------------------------------------------------------

  // One port. The lane's row reads go first, and take at most every other
  // cycle while a frame streams, so rows are written in the cycles between.
  // A packet is reported done when its last row is in the RAM.
  logic                           done_push_ready;
  logic                           ram_en;
  logic [               RowW-1:0] ram_addr;
  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(DoneDepth+1)-1:0] done_count;
  // verilator lint_on UNUSEDSIGNAL

  assign row_pop  = row_valid && !buf_re && (!row_out.last || done_push_ready);
  assign ram_en   = buf_re || row_pop;
  assign ram_addr = buf_re ? buf_raddr : row_out.row;

  nr_ram_sp #(
      .Depth(BufRows),
      .Width(2 * DATA_W)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (row_pop),
      .addr (ram_addr),
      .wdata(row_out.data),
      .rdata(buf_rdata)
  );

  nr_fifo #(
      .T    (logic),
      .Depth(DoneDepth)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_pop && row_out.last),
      .push_ready(done_push_ready),
      .push_data (row_out.error),
      .pop_valid (done_valid),
      .pop_ready (done_ready),
      .pop_data  (done_error),
      .count     (done_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  row_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) row_push |-> row_push_ready)
  else $error("nr_rdat_pack row queue overflow");

  data_has_piece :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_rd_data_valid |-> piece_head_valid || piece_count != '0)
  else $error("nr_rdat_pack read data without a piece");

  last_matches :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> read_rd_data.last == take_piece_end)
  else $error("nr_rdat_pack read beats disagree with the piece length");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
