// =============================================================================
// nr_pkt_rxbuf_release.sv
// RX buffer row release from drops and owners
// =============================================================================

module nr_pkt_rxbuf_release
  import nr_pkg::*;
#(
    parameter int unsigned Rows     = 512,
    parameter int unsigned AreaRows = 64
) (
    input logic clk,
    input logic rst_n,

    input  logic                  drop_valid,
    output logic                  drop_ready,
    input  logic [RXB_ADDR_W-1:0] drop_addr,
    input  logic [           5:0] drop_rows,

    input  logic         [NUM_RXB_FREE-1:0] rxb_free_valid,
    output logic         [NUM_RXB_FREE-1:0] rxb_free_ready,
    input  nr_rxb_span_t [NUM_RXB_FREE-1:0] rxb_free,

    output logic [Rows+AreaRows-1:0] clear_vector
);

  // The use map holds the shared rows in words 0 to SharedWords-1 and the
  // answer area in the words above. A run wraps within its own region.
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned AreaRowWidth = $clog2(AreaRows);
  localparam int unsigned IndexWidth = (RowWidth > AreaRowWidth) ? RowWidth : AreaRowWidth;
  localparam int unsigned SharedWords = Rows / 64;
  localparam int unsigned AreaWords = AreaRows / 64;
  localparam int unsigned Words = SharedWords + AreaWords;
  localparam int unsigned WordWidth = $clog2(Words);

  typedef logic [IndexWidth-1:0] row_t;

  function automatic logic [IndexWidth:0] span_row(logic [RXB_ADDR_W-1:0] addr);
    if (addr[RXB_ANSWER_BIT]) begin
      return {1'b1, row_t'(addr[AreaRowWidth+6:7])};
    end
    return {1'b0, row_t'(addr[RowWidth+6:7])};
  endfunction

  // ---------------------------------------------------------------------------
  // Release queues
  // ---------------------------------------------------------------------------

  // Drops from the commit stage go first. The three owners share the rest
  // in turn, each behind its own two-entry queue.
  logic         [        NUM_RXB_FREE-1:0] free_valid;
  logic         [        NUM_RXB_FREE-1:0] free_pop;
  nr_rxb_span_t [        NUM_RXB_FREE-1:0] free_head;
  logic         [        NUM_RXB_FREE-1:0] free_grant;
  logic         [$clog2(NUM_RXB_FREE)-1:0] free_index;
  logic                                    drop_head_valid;
  logic                                    drop_pop;
  logic         [          IndexWidth+6:0] drop_head;
  logic         [            IndexWidth:0] drop_row;
  logic                                    release_valid;
  logic                                    release_area;
  row_t                                    release_row;
  logic         [                     5:0] release_rows;

  assign drop_row = span_row(drop_addr);

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (logic [IndexWidth+6:0]),
      .Depth(2)
  ) u_drop_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(drop_valid),
      .push_ready(drop_ready),
      .push_data ({drop_row, drop_rows}),
      .pop_valid (drop_head_valid),
      .pop_ready (drop_pop),
      .pop_data  (drop_head),
      .count     ()
  );

  for (genvar port = 0; port < NUM_RXB_FREE; port++) begin : g_free
    nr_fifo #(
        .T    (nr_rxb_span_t),
        .Depth(2)
    ) u_free_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(rxb_free_valid[port]),
        .push_ready(rxb_free_ready[port]),
        .push_data (rxb_free[port]),
        .pop_valid (free_valid[port]),
        .pop_ready (free_pop[port]),
        .pop_data  (free_head[port]),
        .count     ()
    );
  end

  // verilator lint_on PINCONNECTEMPTY

  nr_rr_arb #(
      .Width(NUM_RXB_FREE)
  ) u_free_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (drop_head_valid ? '0 : free_valid),
      .advance    (!drop_head_valid && free_valid != '0),
      .grant      (free_grant),
      .grant_index(free_index)
  );

  assign drop_pop = drop_head_valid;
  assign free_pop = drop_head_valid ? '0 : free_grant;

  always_comb begin
    release_valid = drop_head_valid || free_valid != '0;
    if (drop_head_valid) begin
      {release_area, release_row} = drop_head[IndexWidth+6:6];
      release_rows = drop_head[5:0];
    end else begin
      {release_area, release_row} = span_row(free_head[free_index].addr);
      release_rows = 6'((free_head[free_index].len + 13'd127) >> 7);
    end
  end

  // ---------------------------------------------------------------------------
  // Use map clear
  // ---------------------------------------------------------------------------

  // Stage 1 builds a 96-bit run starting at the row's place in its 64-bit
  // word. Stage 2 clears it from that word and the next.
  logic                 r1_valid_q;
  logic [WordWidth-1:0] r1_word_q;
  logic [WordWidth-1:0] r1_next_q;
  logic [         95:0] r1_run_q;
  logic [         95:0] run;
  logic [         31:0] run_ones;
  logic [WordWidth-1:0] first_word;
  logic [WordWidth-1:0] next_word;

  always_comb begin
    run_ones = '0;
    for (int index = 0; index < 32; index++) begin
      run_ones[index] = 6'(index) < release_rows;
    end
    run = 96'(run_ones) << release_row[5:0];
  end

  always_comb begin
    logic [31:0] offset;
    if (release_area) begin
      offset     = 32'(release_row[AreaRowWidth-1:0]) >> 6;
      first_word = WordWidth'(SharedWords + offset);
      next_word  = WordWidth'(SharedWords + ((offset + 1) & (AreaWords - 1)));
    end else begin
      offset     = 32'(release_row[RowWidth-1:0]) >> 6;
      first_word = WordWidth'(offset);
      next_word  = WordWidth'((offset + 1) & (SharedWords - 1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
      r1_word_q  <= '0;
      r1_next_q  <= '0;
      r1_run_q   <= '0;
    end else begin
      r1_valid_q <= release_valid;
      if (release_valid) begin
        r1_word_q <= first_word;
        r1_next_q <= next_word;
        r1_run_q  <= run;
      end
    end
  end

  always_comb begin
    clear_vector = '0;
    if (r1_valid_q) begin
      for (int word = 0; word < Words; word++) begin
        if (WordWidth'(word) == r1_word_q) begin
          clear_vector[64*word+:64] = clear_vector[64*word+:64] | r1_run_q[63:0];
        end
        if (WordWidth'(word) == r1_next_q) begin
          clear_vector[64*word+:64] = clear_vector[64*word+:64] | 64'(r1_run_q[95:64]);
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
  if (Rows < 64 || (Rows & (Rows - 1)) != 0 || AreaRows < 64 || (AreaRows & (AreaRows - 1)) != 0)
  begin : g_bad_size
    $error("nr_pkt_rxbuf_release needs power-of-two regions of at least 64 rows");
  end

  for (genvar port = 0; port < NUM_RXB_FREE; port++) begin : g_free_checks
    free_row_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        rxb_free_valid[port] |-> rxb_free[port].addr[6:0] == '0 &&
        rxb_free[port].len <= 13'd4096)
    else
      $error(
          "nr_pkt_rxbuf free port %0d span %h/%0d not a stored packet",
          port,
          rxb_free[port].addr,
          rxb_free[port].len
      );
  end

  drop_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      drop_valid |-> drop_addr[6:0] == '0 && drop_rows <= 6'd32)
  else $error("nr_pkt_rxbuf_release drop of %0d rows at %h", drop_rows, drop_addr);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
