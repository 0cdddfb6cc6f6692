// =============================================================================
// nr_pkt_rxbuf.sv
// RX buffer: payload placement, row allocation and reads
// =============================================================================

module nr_pkt_rxbuf
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Frame beats
    input logic              store_valid,
    input logic              store_sop,
    input logic              store_last,
    input logic [DATA_W-1:0] store_data,

    // Placement of the frame at the stream head
    input  logic       param_valid,
    output logic       param_pop,
    input  logic       param_enable,
    input  logic [6:0] param_hdr_len,
    input  logic [6:0] param_pay_beats,
    input  logic       param_answer,

    // Where each frame went, offered once its rows are written
    output logic                  place_valid,
    input  logic                  place_pop,
    output logic [RXB_ADDR_W-1:0] place_addr,
    output logic [           5:0] place_rows,
    output logic                  place_space_fail,

    // Rows of a dropped frame
    input  logic                  drop_valid,
    output logic                  drop_ready,
    input  logic [RXB_ADDR_W-1:0] drop_addr,
    input  logic [           5:0] drop_rows,

    input  logic         [NUM_RXB_FREE-1:0] rxb_free_valid,
    output logic         [NUM_RXB_FREE-1:0] rxb_free_ready,
    input  nr_rxb_span_t [NUM_RXB_FREE-1:0] rxb_free,

    input  logic         rxb_rd_req_valid,
    output logic         rxb_rd_req_ready,
    input  nr_rxb_span_t rxb_rd_req,
    output logic         rxb_rd_data_valid,
    input  logic         rxb_rd_data_ready,
    output nr_beat_t     rxb_rd_data
);

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned RowBytes = 2 * BeatBytes;
  localparam int unsigned Rows = Cfg.rxbuf_bytes / RowBytes;
  localparam int unsigned AreaRows = Cfg.rx_answer_bytes / RowBytes;
  localparam int unsigned MapRows = Rows + AreaRows;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned AreaRowWidth = $clog2(AreaRows);
  localparam int unsigned IndexWidth = (RowWidth > AreaRowWidth) ? RowWidth : AreaRowWidth;
  localparam int unsigned MapWidth = $clog2(MapRows);
  localparam int unsigned RunWidth = $clog2(AreaRows + 1);
  localparam int unsigned BlockWidth = IndexWidth + 1;
  localparam int unsigned WriteDepth = 3;
  localparam int unsigned PlaceDepth = 4;
  localparam int unsigned SeqWidth = 5;
  localparam logic [6:0] IndexLimit = 7'h7f;

  typedef logic [IndexWidth-1:0] row_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // ---------------------------------------------------------------------------
  // Payload realignment
  // ---------------------------------------------------------------------------

  // Payload beat m takes bytes s.. of frame beat h+m and the head of beat
  // h+m+1, where the headers are 64h+s bytes. It is formed when beat h+m+1
  // arrives, or in the cycle after the frame when that beat does not exist.
  // The end of every frame is handled in that following cycle, when a new
  // frame can only be at its first beat, which forms nothing. The frame's
  // placement leaves the queue there, so a one-beat frame never reads the
  // placement of the frame before it.
  logic [DATA_W-1:0] prev_q;
  logic [       6:0] index_q;
  logic              end_q;
  logic [       6:0] end_index_q;
  logic [       6:0] beat_index;
  logic [       6:0] pay_index;
  logic [       6:0] end_pay_index;
  logic              high_header;
  logic              emit_beat;
  logic              emit_tail;
  logic              x_valid;
  logic              x_end;
  logic              x_odd;
  logic [DATA_W-1:0] x_high;
  logic [DATA_W-1:0] x_low;
  logic              x_answer;
  logic [       6:0] x_rows;

  // The index stops at its limit, so an oversized frame cannot wrap round
  // and store a second copy of its payload.
  assign beat_index = store_sop ? 7'd0 : (index_q == IndexLimit ? IndexLimit : index_q + 7'd1);
  assign high_header = param_hdr_len[6];
  assign pay_index = beat_index - 7'd1 - 7'(high_header);
  assign end_pay_index = end_index_q - 7'(high_header);
  assign emit_beat     = store_valid && !store_sop && param_enable &&
      beat_index > 7'(high_header) && pay_index < param_pay_beats;
  assign emit_tail     = end_q && param_enable && end_index_q >= 7'(high_header) &&
      end_pay_index < param_pay_beats;
  assign param_pop = end_q;
  assign x_answer = param_valid && param_answer;
  assign x_rows = (param_pay_beats + 7'd1) >> 1;

  always_comb begin
    x_valid = emit_beat;
    x_end   = end_q;
    x_odd   = pay_index[0];
    x_low   = prev_q;
    x_high  = store_data;
    if (end_q) begin
      x_valid = emit_tail;
      x_odd   = end_pay_index[0];
      x_high  = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q     <= '0;
      end_q       <= 1'b0;
      end_index_q <= '0;
    end else begin
      end_q <= store_valid && store_last;
      if (store_valid) begin
        index_q     <= beat_index;
        end_index_q <= beat_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_valid) begin
      prev_q <= store_data;
    end
  end

  logic [DATA_W-1:0]      shifted;
  logic [       1:0]      y_valid_q;
  logic [       1:0]      y_end_q;
  logic [       1:0]      y_odd_q;
  logic [       1:0]      y_answer_q;
  logic [       1:0][6:0] y_rows_q;

  nr_pkt_shift u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (1'b1),
      .valid   (x_valid),
      .in_low  (x_low),
      .in_high (x_high),
      .in_bytes({1'b0, param_hdr_len[5:0]}),
      .out_data(shifted)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_valid_q  <= '0;
      y_end_q    <= '0;
      y_odd_q    <= '0;
      y_answer_q <= '0;
      y_rows_q   <= '0;
    end else begin
      y_valid_q  <= {y_valid_q[0], x_valid};
      y_end_q    <= {y_end_q[0], x_end};
      y_odd_q    <= {y_odd_q[0], x_odd};
      y_answer_q <= {y_answer_q[0], x_answer};
      y_rows_q   <= {y_rows_q[0], x_rows};
    end
  end

  // ---------------------------------------------------------------------------
  // Row allocation and row assembly
  // ---------------------------------------------------------------------------

  // A frame takes rows from the head of its region in order. Each row is
  // checked in the use map as it is taken, so a row still held by an earlier
  // packet fails the frame instead of being overwritten. Between frames each
  // head steps over rows in use. The use map holds the shared rows first and
  // the answer area above them.
  typedef struct packed {
    logic              area;
    row_t              row;
    logic [DATA_W-1:0] high;
    logic [DATA_W-1:0] low;
  } row_write_t;

  typedef struct packed {
    logic       area;
    row_t       row;
    logic [5:0] rows;
    logic       fail;
    seq_t       seq;
  } place_t;

  logic                          w_valid;
  logic                          w_end;
  logic                          w_odd;
  logic                          w_answer;
  logic       [             6:0] w_rows;
  logic       [     MapRows-1:0] in_use_q;
  logic       [     MapRows-1:0] set_vector;
  logic       [     MapRows-1:0] clear_vector;
  logic       [    RowWidth-1:0] head_q;
  logic       [AreaRowWidth-1:0] area_head_q;
  row_t                          start_row_q;
  row_t                          row_q;
  logic       [             5:0] rows_q;
  logic                          fail_q;
  logic                          area_q;
  logic                          active_q;
  logic                          half_pending_q;
  logic       [      DATA_W-1:0] low_half_q;
  logic                          claim;
  logic                          claim_fail;
  logic       [    MapWidth-1:0] claim_index;
  row_t                          claim_row;
  logic                          area_fits;
  logic                          frame_area;
  row_t                          frame_start;
  logic       [             5:0] frame_rows;
  logic                          frame_fail;
  logic                          write_push;
  row_write_t                    write_entry;
  logic                          write_push_ready;
  seq_t                          push_count_q;
  seq_t                          push_count_next;
  logic                          skip;
  logic                          area_skip;
  logic                          head_used;
  logic                          area_head_used;
  logic       [    AreaRows-1:0] area_map;
  logic       [    AreaRows-1:0] area_ahead;
  logic       [    RunWidth-1:0] area_run;
  logic       [    RunWidth-1:0] area_run_q;
  logic                          area_claimed_q;

  assign w_valid  = y_valid_q[1];
  assign w_end    = y_end_q[1];
  assign w_odd    = y_odd_q[1];
  assign w_answer = y_answer_q[1];
  assign w_rows   = y_rows_q[1];

  // Free rows in a run from the answer area head. The run is registered, so
  // a row the area took in the last cycle is taken off it here, and a row
  // released in the last cycle is simply not counted yet.
  assign area_map = in_use_q[MapRows-1:Rows];
  assign area_ahead = AreaRows'({area_map, area_map} >> area_head_q);

  always_comb begin
    area_run = RunWidth'(AreaRows);
    for (int index = AreaRows - 1; index >= 0; index--) begin
      if (area_ahead[index]) begin
        area_run = RunWidth'(index);
      end
    end
  end

  // An answer goes to the answer area when the run there holds the whole
  // frame, and to the shared rows otherwise. A request never does.
  assign area_fits = w_answer && w_rows != '0 &&
      (8'(w_rows) + 8'(area_claimed_q)) <= 8'(area_run_q);

  // A frame's first event (its first beat, or its end when it stores
  // nothing) finds active_q low.
  // Both heads are looked up in the use map from registers, so the region
  // choice only selects between them.
  assign head_used = in_use_q[MapWidth'(head_q)];
  assign area_head_used = in_use_q[MapWidth'(Rows)+MapWidth'(area_head_q)];
  assign claim = w_valid && !w_odd;
  assign frame_area = active_q ? area_q : (claim && area_fits);
  assign claim_row = frame_area ? row_t'(area_head_q) : row_t'(head_q);
  assign claim_index = frame_area ? MapWidth'(Rows) + MapWidth'(area_head_q) : MapWidth'(head_q);
  assign claim_fail = claim && ((frame_area ? area_head_used : head_used) || (active_q && fail_q));
  assign frame_start = active_q ? start_row_q : claim_row;
  assign skip = !w_valid && !active_q && head_used;
  assign area_skip = !(active_q && area_q) && !(claim && frame_area) && area_head_used;

  always_comb begin
    frame_rows = active_q ? rows_q : 6'd0;
    frame_fail = active_q && fail_q;
    if (claim && !claim_fail) begin
      frame_rows = frame_rows + 6'd1;
    end
    if (claim_fail) begin
      frame_fail = 1'b1;
    end
  end

  always_comb begin
    set_vector = '0;
    if (claim && !claim_fail) begin
      set_vector[claim_index] = 1'b1;
    end
  end

  // A row is written when its second half arrives, or at the frame end
  // with only the first half. The end can come after the last payload beat
  // when the ICRC spills into one more frame beat.
  always_comb begin
    write_push       = 1'b0;
    write_entry.area = claim ? frame_area : area_q;
    write_entry.row  = claim ? claim_row : row_q;
    write_entry.low  = claim ? shifted : low_half_q;
    write_entry.high = shifted;
    if (w_valid && w_odd && !frame_fail) begin
      write_push = 1'b1;
    end else if (w_end && w_valid && !w_odd && !frame_fail) begin
      write_push = 1'b1;
    end else if (w_end && !w_valid && half_pending_q && !fail_q) begin
      write_push = 1'b1;
    end
  end

  assign push_count_next = push_count_q + seq_t'(write_push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q       <= '0;
      head_q         <= '0;
      area_head_q    <= '0;
      area_run_q     <= '0;
      area_claimed_q <= 1'b0;
      start_row_q    <= '0;
      row_q          <= '0;
      rows_q         <= '0;
      fail_q         <= 1'b0;
      area_q         <= 1'b0;
      active_q       <= 1'b0;
      half_pending_q <= 1'b0;
      push_count_q   <= '0;
    end else begin
      if (w_end || (w_valid && w_odd)) begin
        half_pending_q <= 1'b0;
      end else if (claim && !claim_fail) begin
        half_pending_q <= 1'b1;
      end
      in_use_q       <= (in_use_q | set_vector) & ~clear_vector;
      push_count_q   <= push_count_next;
      area_run_q     <= area_run;
      area_claimed_q <= claim && frame_area;
      if ((claim && !frame_area) || skip) begin
        head_q <= head_q + 1'b1;
      end
      if ((claim && frame_area) || area_skip) begin
        area_head_q <= area_head_q + 1'b1;
      end
      if (claim) begin
        row_q <= claim_row;
      end
      if (w_valid || w_end) begin
        start_row_q <= frame_start;
        rows_q      <= frame_rows;
        fail_q      <= frame_fail;
        area_q      <= frame_area;
      end
      if (w_end) begin
        active_q <= 1'b0;
      end else if (w_valid) begin
        active_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (claim) begin
      low_half_q <= shifted;
    end
  end

  // ---------------------------------------------------------------------------
  // Placement results
  // ---------------------------------------------------------------------------

  place_t                            place_entry;
  place_t                            place_head;
  logic                              place_head_valid;
  logic   [$clog2(PlaceDepth+1)-1:0] place_count;
  seq_t                              write_count_q;
  seq_t                              seq_distance;

  assign place_entry = '{
          area: frame_area,
          row: frame_start,
          rows: frame_rows,
          fail: frame_fail,
          seq: push_count_next
      };

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (place_t),
      .Depth(PlaceDepth)
  ) u_place_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_end),
      .push_ready(),
      .push_data (place_entry),
      .pop_valid (place_head_valid),
      .pop_ready (place_pop),
      .pop_data  (place_head),
      .count     (place_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The head is offered only after the RAM has taken its last row
  assign seq_distance = write_count_q - place_head.seq;
  assign place_valid  = place_head_valid && !seq_distance[SeqWidth-1];
  always_comb begin
    place_addr = '0;
    if (place_head.area) begin
      place_addr[RXB_ANSWER_BIT]   = 1'b1;
      place_addr[AreaRowWidth+6:7] = place_head.row[AreaRowWidth-1:0];
    end else begin
      place_addr[RowWidth+6:7] = place_head.row[RowWidth-1:0];
    end
  end

  assign place_rows       = place_head.rows;
  assign place_space_fail = place_head.fail;

  // ---------------------------------------------------------------------------
  // Row reads
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [2*DATA_W-1:0] data;
    logic                skip_low;
    logic                skip_high;
    logic                last;
  } read_row_t;

  logic                          req_valid;
  logic                          req_pop;
  nr_rxb_span_t                  req;
  logic                          reading_q;
  logic                          read_area_q;
  logic         [BlockWidth-1:0] block_q;
  logic         [           7:0] left_q;
  logic                          pair;
  logic                          read_want;
  logic                          read_go;
  logic                          inflight_q;
  logic                          inflight_area_q;
  logic                          inflight_skip_low_q;
  logic                          inflight_skip_high_q;
  logic                          inflight_last_q;
  read_row_t                     row_entry;
  read_row_t                     row_head;
  logic                          row_valid;
  logic                          row_pop;
  logic         [           1:0] row_count;
  logic                          half_q;
  logic         [  2*DATA_W-1:0] ram_rdata;

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (nr_rxb_span_t),
      .Depth(2)
  ) u_req_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rxb_rd_req_valid),
      .push_ready(rxb_rd_req_ready),
      .push_data (rxb_rd_req),
      .pop_valid (req_valid),
      .pop_ready (req_pop),
      .pop_data  (req),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Two beats of a row go out when the read starts on an even block and
  // at least two remain.
  assign pair      = !block_q[0] && left_q >= 8'd2;
  assign read_want = reading_q && (32'(row_count) + 32'(inflight_q)) < 2;
  assign req_pop   = req_valid && !reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q   <= 1'b0;
      read_area_q <= 1'b0;
      block_q     <= '0;
      left_q      <= '0;
    end else if (req_pop) begin
      reading_q   <= 1'b1;
      read_area_q <= req.addr[RXB_ANSWER_BIT];
      block_q     <= req.addr[BlockWidth+5:6];
      left_q      <= 8'((14'(req.addr[5:0]) + 14'(req.len) + 14'd63) >> 6);
    end else if (read_go) begin
      block_q <= block_q + (pair ? BlockWidth'(2) : BlockWidth'(1));
      left_q  <= left_q - (pair ? 8'd2 : 8'd1);
      if (left_q <= (pair ? 8'd2 : 8'd1)) begin
        reading_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q           <= 1'b0;
      inflight_area_q      <= 1'b0;
      inflight_skip_low_q  <= 1'b0;
      inflight_skip_high_q <= 1'b0;
      inflight_last_q      <= 1'b0;
    end else begin
      inflight_q <= read_go;
      if (read_go) begin
        inflight_area_q      <= read_area_q;
        inflight_skip_low_q  <= block_q[0];
        inflight_skip_high_q <= !block_q[0] && !pair;
        inflight_last_q      <= left_q <= (pair ? 8'd2 : 8'd1);
      end
    end
  end

  assign row_entry = '{
          data: ram_rdata,
          skip_low: inflight_skip_low_q,
          skip_high: inflight_skip_high_q,
          last: inflight_last_q
      };

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (read_row_t),
      .Depth(2)
  ) u_row_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(inflight_q),
      .push_ready(),
      .push_data (row_entry),
      .pop_valid (row_valid),
      .pop_ready (row_pop),
      .pop_data  (row_head),
      .count     (row_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The half to send next: low unless it is skipped or already sent
  logic send_high;

  assign send_high = half_q || row_head.skip_low;
  assign row_pop = row_valid && rxb_rd_data_ready && (send_high || row_head.skip_high);
  assign rxb_rd_data_valid = row_valid;
  assign rxb_rd_data.data = send_high ? row_head.data[2*DATA_W-1:DATA_W] :
      row_head.data[DATA_W-1:0];
  assign rxb_rd_data.last = row_head.last && (send_high || row_head.skip_high);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q <= 1'b0;
    end else if (row_pop) begin
      half_q <= 1'b0;
    end else if (row_valid && rxb_rd_data_ready) begin
      half_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM port
  // ---------------------------------------------------------------------------

  // One access per cycle to either RAM. Reads and writes alternate when
  // both wait, and writes take every cycle once two rows are queued, so the
  // write queue cannot fill while frames arrive at one beat per cycle.
  logic                                  write_valid;
  logic                                  write_go;
  row_write_t                            write_head;
  logic       [$clog2(WriteDepth+1)-1:0] write_count;
  logic                                  last_read_q;
  logic                                  ram_en;
  logic                                  ram_we;
  logic                                  ram_area;
  row_t                                  ram_addr;
  logic       [            2*DATA_W-1:0] shared_rdata;
  logic       [            2*DATA_W-1:0] area_rdata;

  nr_fifo #(
      .T    (row_write_t),
      .Depth(WriteDepth)
  ) u_write_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_ready(write_push_ready),
      .push_data (write_entry),
      .pop_valid (write_valid),
      .pop_ready (write_go),
      .pop_data  (write_head),
      .count     (write_count)
  );

  assign write_go = write_valid && (32'(write_count) >= 2 || !read_want || last_read_q);
  assign read_go = read_want && !write_go;
  assign ram_en = write_go || read_go;
  assign ram_we = write_go;
  assign ram_area = write_go ? write_head.area : read_area_q;
  assign ram_addr = write_go ? write_head.row : block_q[BlockWidth-1:1];
  assign ram_rdata = inflight_area_q ? area_rdata : shared_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_read_q   <= 1'b0;
      write_count_q <= '0;
    end else begin
      if (ram_en) begin
        last_read_q <= read_go;
      end
      if (write_go) begin
        write_count_q <= write_count_q + seq_t'(1);
      end
    end
  end

  nr_ram_sp #(
      .Depth(Rows),
      .Width(2 * DATA_W)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en && !ram_area),
      .we   (ram_we),
      .addr (ram_addr[RowWidth-1:0]),
      .wdata({write_head.high, write_head.low}),
      .rdata(shared_rdata)
  );

  nr_ram_sp #(
      .Depth(AreaRows),
      .Width(2 * DATA_W)
  ) u_area_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en && ram_area),
      .we   (ram_we),
      .addr (ram_addr[AreaRowWidth-1:0]),
      .wdata({write_head.high, write_head.low}),
      .rdata(area_rdata)
  );

  // ---------------------------------------------------------------------------
  // Row release
  // ---------------------------------------------------------------------------

  nr_pkt_rxbuf_release #(
      .Rows    (Rows),
      .AreaRows(AreaRows)
  ) u_release (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop_valid    (drop_valid),
      .drop_ready    (drop_ready),
      .drop_addr     (drop_addr),
      .drop_rows     (drop_rows),
      .rxb_free_valid(rxb_free_valid),
      .rxb_free_ready(rxb_free_ready),
      .rxb_free      (rxb_free),
      .clear_vector  (clear_vector)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  if (Rows < 64 || (Rows & (Rows - 1)) != 0) begin : g_bad_size
    $error("nr_pkt_rxbuf needs a power-of-two buffer of at least 64 rows");
  end

  if (AreaRows < 64 || (AreaRows & (AreaRows - 1)) != 0) begin : g_bad_area
    $error("nr_pkt_rxbuf needs a power-of-two answer area of at least 64 rows");
  end

  if (RowWidth + 8 > RXB_ANSWER_BIT || AreaRowWidth + 8 > RXB_ANSWER_BIT) begin : g_bad_flag
    $error("nr_pkt_rxbuf answer flag too close to the row bits");
  end

  // A request never takes answer area rows
  area_only_answers :
  assert property (@(posedge clk) disable iff (!rst_n) claim && frame_area |-> w_answer)
  else $error("nr_pkt_rxbuf request placed in the answer area");

  // The run checked at the first row holds every row of the frame
  area_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim && frame_area |-> !claim_fail)
  else $error("nr_pkt_rxbuf answer met a row in use in the answer area");

  // Each frame lands in exactly one region, one row per claim
  region_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      claim && active_q |-> (32'(claim_index) >= Rows) == area_q)
  else $error("nr_pkt_rxbuf frame changed region");

  one_row_per_claim :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(set_vector))
  else $error("nr_pkt_rxbuf more than one row taken in a cycle");

  params_when_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (store_valid && !store_sop) || end_q |-> param_valid)
  else $error("nr_pkt_rxbuf frame beat before its placement");

  write_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_push_ready)
  else $error("nr_pkt_rxbuf row write queue overflow");

  place_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_end |-> 32'(place_count) < PlaceDepth || place_pop)
  else $error("nr_pkt_rxbuf placement queue overflow");

  release_only_used :
  assert property (@(posedge clk) disable iff (!rst_n) (clear_vector & ~in_use_q) == '0)
  else $error("nr_pkt_rxbuf release of a row not in use");

  claim_only_free :
  assert property (@(posedge clk) disable iff (!rst_n) (set_vector & in_use_q) == '0)
  else $error("nr_pkt_rxbuf row taken twice");

  set_clear_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (set_vector & clear_vector) == '0)
  else $error("nr_pkt_rxbuf row taken and released together");

  read_len_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxb_rd_req_valid |-> rxb_rd_req.len != '0 && rxb_rd_req.len <= 13'd4096)
  else $error("nr_pkt_rxbuf read of %0d bytes", rxb_rd_req.len);

  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxb_rd_data_valid && !rxb_rd_data_ready |=> rxb_rd_data_valid && $stable(
      rxb_rd_data
  ))
  else $error("nr_pkt_rxbuf read data changed under backpressure");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
