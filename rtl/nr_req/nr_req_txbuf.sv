// =============================================================================
// nr_req_txbuf.sv
// TX payload buffer, packet issue and payload out
// =============================================================================

module nr_req_txbuf
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter type         pkt_t     = logic,
    parameter int unsigned BufRows   = 256,
    parameter int unsigned PktDepth  = 256,
    parameter int unsigned EpochW    = 4,
    parameter bit          DropAcked = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Packed payload beats, each packet ending on its own beat
    input  logic              beat_valid,
    output logic              beat_ready,
    input  logic [DATA_W-1:0] beat_data,
    input  logic              beat_pkt_end,
    input  logic              beat_error,

    // Segmented packets, in the order of their payload
    input  logic head_valid,
    output logic head_ready,
    input  pkt_t head,

    // Rows freed by reads and by dropped packets
    output logic [$clog2(BufRows+1)-1:0] rows_release,

    // Lane to nr_pkt
    output logic        tx_desc_valid,
    input  logic        tx_desc_ready,
    output nr_tx_desc_t tx_desc,
    output logic        tx_data_valid,
    input  logic        tx_data_ready,
    output nr_beat_t    tx_data,
    output logic        tx_data_whole,

    output logic     sent_valid,
    input  logic     sent_ready,
    output nr_sent_t sent,

    // Offer of an older epoch waiting for the port, and a hold on new offers
    output logic stale_offer,
    input  logic offer_hold,

    // Current epoch and oldest unacknowledged PSN of the head packet's
    // slot, read one cycle later
    output nr_slot_t              epoch_slot,
    input  logic     [EpochW-1:0] epoch_value,
    input  nr_psn_t               una_psn,

    // Message retired (last packet sent or dropped), and translation errors
    output logic         done_valid,
    output nr_slot_t     done_slot,
    output logic         error_valid,
    output nr_req_fail_t error
);

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam int unsigned RowW = $clog2(BufRows);
  localparam int unsigned RowCountW = $clog2(BufRows + 1);
  localparam int unsigned RowSeqW = RowW + 2;

  typedef struct packed {
    logic [2*DATA_W-1:0] data;
    logic [RowW-1:0]     row;
  } row_wr_t;

  logic head_pop;

  assign head_ready = head_pop;

  // ---------------------------------------------------------------------------
  // Payload buffer
  // ---------------------------------------------------------------------------

  logic                   even_valid_q;
  logic    [  DATA_W-1:0] even_q;
  logic    [    RowW-1:0] write_row_q;
  logic                   row_push;
  row_wr_t                row_in;
  logic                   row_push_ready;
  logic                   row_valid;
  logic                   row_pop;
  row_wr_t                row_out;
  logic                   ram_en;
  logic                   ram_we;
  logic    [    RowW-1:0] ram_addr;
  logic    [2*DATA_W-1:0] ram_rdata;
  logic                   read_want;
  logic                   read_issue;
  logic    [    RowW-1:0] read_row_q;
  logic                   done_push_ready;
  logic                   done_pop;
  logic                   done_error;
  logic                   done_avail;
  logic                   prefer_write_q;

  // Each packet starts on a row, so a row is written whole and the RAM
  // needs no write mask
  assign row_push   = beat_valid && beat_ready && (even_valid_q || beat_pkt_end);
  assign beat_ready = row_push_ready && done_push_ready;
  always_comb begin
    row_in.row  = write_row_q;
    row_in.data = even_valid_q ? {beat_data, even_q} : {{DATA_W{1'b0}}, beat_data};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_valid_q <= 1'b0;
      write_row_q  <= '0;
    end else if (beat_valid && beat_ready) begin
      even_valid_q <= !row_push;
      if (row_push) begin
        write_row_q <= (32'(write_row_q) == BufRows - 1) ? '0 : write_row_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready && !row_push) begin
      even_q <= beat_data;
    end
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(2+1)-1:0] rows_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (row_wr_t),
      .Depth(2)
  ) u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(row_push),
      .push_ready(row_push_ready),
      .push_data (row_in),
      .pop_valid (row_valid),
      .pop_ready (row_pop),
      .pop_data  (row_out),
      .count     (rows_count_unused)
  );

  // Error flag of each finished payload packet, in order
  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(PktDepth+1)-1:0] done_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (logic),
      .Depth(PktDepth)
  ) u_done (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid && beat_ready && beat_pkt_end),
      .push_ready(done_push_ready),
      .push_data (beat_error),
      .pop_valid (done_avail),
      .pop_ready (done_pop),
      .pop_data  (done_error),
      .count     (done_count_unused)
  );

  // One port. A read is needed at most every other cycle and goes first so
  // the lane streams without gaps. Writes take the cycles between, and a
  // write that has waited a cycle is not passed again.
  assign read_issue = read_want && (!row_valid || !prefer_write_q);
  assign row_pop    = row_valid && !read_issue;
  assign ram_en     = read_issue || row_pop;
  assign ram_we     = row_pop;
  assign ram_addr   = row_pop ? row_out.row : read_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_write_q <= 1'b0;
    end else begin
      prefer_write_q <= read_issue && row_valid;
    end
  end

  nr_ram_sp #(
      .Depth(BufRows),
      .Width(2 * DATA_W)
  ) u_buffer (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(row_out.data),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Packet issue
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [6:0] rows;
    logic       skip;
  } row_job_t;

  typedef struct packed {
    logic [PLEN_W-1:0]  beats;
    logic [RowSeqW-1:0] row_end;
  } beat_job_t;

  pkt_t     cand_q;
  logic     cand_valid_q;
  logic     cand_ready;
  logic     cand_stale;
  logic     cand_acked;
  nr_psn_t  cand_una_distance;
  logic     cand_failed;
  logic     fail_open_q;
  logic     cand_drop;
  logic     cand_send;
  logic     cand_leaving;
  logic     offer_q;
  logic     [RowSeqW-1:0] rows_issued_q;
  logic     sent_push_ready;
  logic     row_job_push_ready;
  logic     beat_job_push_ready;
  nr_sent_t  sent_in;
  row_job_t  row_job_in;
  beat_job_t beat_job_in;

  // The packet waits in a candidate register while the epoch of its slot
  // is read. The read address follows the packet that will sit there next
  // cycle, so the value is always for the current candidate.
  assign epoch_slot = (cand_valid_q && !cand_leaving) ? cand_q.desc.slot : head.desc.slot;
  assign cand_ready = cand_valid_q && ((cand_q.desc.pay_len == '0) || done_avail);
  assign cand_stale = epoch_value != cand_q.epoch;

  // A resend at a PSN that the slot has had acknowledged since the walk
  // queued it is dropped, and the next packet sent continues the message at
  // its own PSN. nr_rtx holds the oldest unacknowledged PSN at a Read until
  // its last response is taken, so a Read still owed responses is kept.
  assign cand_una_distance = cand_q.desc.psn - una_psn;
  assign cand_acked = DropAcked && cand_una_distance[PSN_W-1];

  // A host error marks only the packet it hit, so the packets after it in
  // the same message are dropped here too. Sending them would leave a gap
  // that the peer NAKs and the retransmission meets again.
  assign cand_failed = fail_open_q || ((cand_q.desc.pay_len != '0) && done_error);

  // Once offered, a descriptor stays offered even if its epoch moves on
  assign cand_drop    = cand_ready && !offer_q && row_job_push_ready &&
      (cand_stale || cand_acked || cand_failed);
  assign cand_send    = cand_ready && (offer_q ||
      (!cand_drop && !offer_hold && sent_push_ready && row_job_push_ready &&
       beat_job_push_ready));
  assign cand_leaving = cand_drop || (cand_send && tx_desc_ready);

  assign tx_desc_valid = cand_send;
  assign tx_desc = cand_q.desc;
  assign head_pop = head_valid && (!cand_valid_q || cand_leaving);
  assign done_pop = cand_leaving && (cand_q.desc.pay_len != '0);

  // A restart resends every record of its slot, including a packet that
  // was offered before the restart and still waits for the port. Such an
  // offer is flagged so that the retransmission lane starts no new offer
  // until the port has taken it, because the resend's copy would otherwise
  // leave first and the old packet would follow it as a duplicate.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_offer <= 1'b0;
    end else begin
      stale_offer <= cand_send && !tx_desc_ready && cand_stale;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      offer_q      <= 1'b0;
      fail_open_q  <= 1'b0;
    end else begin
      if (cand_leaving) begin
        fail_open_q <= cand_drop && cand_failed && !cand_q.msg_last;
      end
      if (head_pop) begin
        cand_valid_q <= 1'b1;
      end else if (cand_leaving) begin
        cand_valid_q <= 1'b0;
      end
      offer_q <= cand_send && !tx_desc_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      cand_q <= head;
    end
  end

  always_comb begin
    sent_in.slot    = cand_q.desc.slot;
    sent_in.psn     = cand_q.desc.psn;
    sent_in.ack_req = cand_q.desc.ack_req;
    row_job_in.rows = cand_q.rows;
    row_job_in.skip = cand_drop;
    beat_job_in.beats = (cand_q.desc.pay_len + PLEN_W'(BeatBytes - 1)) >> BeatShift;
    beat_job_in.row_end = rows_issued_q + RowSeqW'(cand_q.rows);
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(4+1)-1:0] sent_count_unused;
  logic [$clog2(4+1)-1:0] row_jobs_count_unused;
  logic [$clog2(4+1)-1:0] beat_jobs_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (nr_sent_t),
      .Depth(4)
  ) u_sent (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cand_send && tx_desc_ready),
      .push_ready(sent_push_ready),
      .push_data (sent_in),
      .pop_valid (sent_valid),
      .pop_ready (sent_ready),
      .pop_data  (sent),
      .count     (sent_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Payload out
  // ---------------------------------------------------------------------------

  logic                  row_job_valid;
  logic                  row_job_pop;
  row_job_t              row_job;
  logic                  beat_job_valid;
  logic                  beat_job_pop;
  beat_job_t             beat_job;
  logic     [       6:0] rd_rows_left_q;
  logic                  read_pending_q;
  logic                  row_held_q;
  logic                  out_row_valid;
  logic                  out_half_q;
  logic     [PLEN_W-1:0] beats_left_q;
  logic                  beat_out;
  logic                  row_drained;
  logic                  packet_end;
  logic     [       7:0] rows_moved;

  // Rows of every packet with payload are read in order, and the rows of a
  // dropped packet are skipped
  nr_fifo #(
      .T    (row_job_t),
      .Depth(4)
  ) u_row_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cand_leaving && (cand_q.desc.pay_len != '0)),
      .push_ready(row_job_push_ready),
      .push_data (row_job_in),
      .pop_valid (row_job_valid),
      .pop_ready (row_job_pop),
      .pop_data  (row_job),
      .count     (row_jobs_count_unused)
  );

  nr_fifo #(
      .T    (beat_job_t),
      .Depth(4)
  ) u_beat_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cand_send && tx_desc_ready && (cand_q.desc.pay_len != '0)),
      .push_ready(beat_job_push_ready),
      .push_data (beat_job_in),
      .pop_valid (beat_job_valid),
      .pop_ready (beat_job_pop),
      .pop_data  (beat_job),
      .count     (beat_jobs_count_unused)
  );

  // The RAM output holds the last row read, since writes leave it alone, so
  // beats are sent straight from it and the next read goes out as the last
  // beat of a row leaves
  assign out_row_valid = read_pending_q || row_held_q;
  assign beat_out = tx_data_valid && tx_data_ready;
  assign packet_end = beat_out && beats_left_q == 1;
  assign row_drained = !out_row_valid || (beat_out && (out_half_q || beats_left_q == 1));
  assign read_want = (rd_rows_left_q != '0) && !read_pending_q && row_drained;
  assign row_job_pop   = row_job_valid &&
      (rd_rows_left_q == '0 || (read_issue && rd_rows_left_q == 7'd1));
  assign beat_job_pop = beat_job_valid && (beats_left_q == '0 || packet_end);

  assign tx_data_valid = (beats_left_q != '0) && out_row_valid;

  // Rows passed by a read and by a skipped packet in the same cycle
  assign rows_moved = 8'(read_issue) + ((row_job_pop && row_job.skip) ? 8'(row_job.rows) : 8'd0);
  assign tx_data.data = out_half_q ? ram_rdata[2*DATA_W-1:DATA_W] : ram_rdata[DATA_W-1:0];
  assign tx_data.last = beats_left_q == 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rows_left_q <= '0;
      read_pending_q <= 1'b0;
      row_held_q     <= 1'b0;
      out_half_q     <= 1'b0;
      beats_left_q   <= '0;
      read_row_q     <= '0;
      rows_release   <= '0;
    end else begin
      rows_release <= '0;
      read_pending_q <= read_issue;

      // The next job loads as the last row of the current one is read
      rows_release <= RowCountW'(rows_moved);
      read_row_q   <= (32'(read_row_q) + 32'(rows_moved) >= BufRows) ?
          RowW'(32'(read_row_q) + 32'(rows_moved) - BufRows) :
          RowW'(32'(read_row_q) + 32'(rows_moved));
      if (row_job_pop && !row_job.skip) begin
        rd_rows_left_q <= row_job.rows;
      end else if (read_issue) begin
        rd_rows_left_q <= rd_rows_left_q - 1'b1;
      end

      if (beat_job_pop) begin
        beats_left_q <= beat_job.beats;
      end else if (beat_out) begin
        beats_left_q <= beats_left_q - 1'b1;
      end

      if (read_pending_q && !beat_out) begin
        row_held_q <= 1'b1;
      end else if (beat_out && row_drained) begin
        row_held_q <= 1'b0;
        out_half_q <= 1'b0;
      end else if (beat_out) begin
        out_half_q <= !out_half_q;
        row_held_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Whole-packet promise
  // ---------------------------------------------------------------------------

  // Rows are counted in one running sequence as they are written into the
  // RAM, as they leave the candidate register and as the read pointer passes
  // them. The packet in delivery is promised whole once the written count
  // has reached its last row, because reads then take the port every other
  // cycle and never wait on a write.
  logic [RowSeqW-1:0] rows_written_q;
  logic [RowSeqW-1:0] rows_passed_q;
  logic [RowSeqW-1:0] packet_row_end_q;
  logic [RowSeqW-1:0] rows_unwritten;
  logic               packet_written;

  assign rows_unwritten = packet_row_end_q - rows_written_q;
  assign packet_written = rows_unwritten == '0 || rows_unwritten[RowSeqW-1];
  assign tx_data_whole  = (beats_left_q != '0) && packet_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_written_q   <= '0;
      rows_issued_q    <= '0;
      rows_passed_q    <= '0;
      packet_row_end_q <= '0;
    end else begin
      rows_written_q <= rows_written_q + RowSeqW'(row_pop);
      rows_passed_q  <= rows_passed_q + RowSeqW'(rows_moved);
      if (cand_leaving && cand_q.desc.pay_len != '0) begin
        rows_issued_q <= rows_issued_q + RowSeqW'(cand_q.rows);
      end
      if (beat_job_pop) begin
        packet_row_end_q <= beat_job.row_end;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement
  // ---------------------------------------------------------------------------

  assign done_valid  = cand_leaving && cand_q.msg_last;
  assign done_slot   = cand_q.desc.slot;
  assign error_valid = cand_drop && !cand_stale && !cand_acked && cand_q.msg_last;

  always_comb begin
    error.slot      = cand_q.desc.slot;
    error.epoch     = ReqEpochW'(cand_q.epoch);
    error.psn       = cand_q.desc.psn;
    error.wr_id     = cand_q.wr_id;
    error.wqe_index = cand_q.wqe_index;
    error.opcode    = cand_q.op;
  end

`ifndef SYNTHESIS
  // A frame is in progress from its first payload beat to its last
  logic in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (beat_out) begin
      in_frame_q <= !packet_end;
    end
  end

  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_desc_valid && !tx_desc_ready |=> tx_desc_valid && $stable(
      tx_desc
  ))
  else $error("nr_req_txbuf descriptor dropped or changed under stall");

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_data_valid && !tx_data_ready |=> tx_data_valid && $stable(
      tx_data
  ))
  else $error("nr_req_txbuf payload beat changed under stall");

  one_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> !read_pending_q)
  else $error("nr_req_txbuf row read while one is landing");

  offer_held :
  assert property (@(posedge clk) disable iff (!rst_n) offer_hold |-> !(tx_desc_valid && !offer_q))
  else $error("nr_req_txbuf new offer during a hold");

  row_job_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_leaving && cand_q.desc.pay_len != '0 |-> row_job_push_ready)
  else $error("nr_req_txbuf row job lost");

  // Once a frame has started, its next beat is ready in every cycle
  frame_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> tx_data_valid)
  else $error("nr_req_txbuf gap inside a frame");

  // A row is read only after it has been written
  logic [RowSeqW-1:0] rows_stored;

  assign rows_stored = rows_written_q - rows_passed_q;

  row_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> rows_stored != '0 && !rows_stored[RowSeqW-1])
  else $error("nr_req_txbuf row read before it was written");

  // Once given, the promise holds to the packet's last beat
  whole_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_data_whole && !packet_end |=> tx_data_whole)
  else $error("nr_req_txbuf whole-packet promise withdrawn");

  rows_within_packet :
  assert property (@(posedge clk) disable iff (!rst_n) beat_out |-> beats_left_q != '0)
  else $error("nr_req_txbuf beat sent past the end of its packet");

  // A resend is offered only at a PSN its slot has not had acknowledged
  if (DropAcked) begin : g_resend_check
    nr_psn_t offer_una_distance;

    assign offer_una_distance = tx_desc.psn - una_psn;

    resend_unacknowledged :
    assert property (@(posedge clk) disable iff (!rst_n)
        tx_desc_valid && !offer_q |-> !offer_una_distance[PSN_W-1])
    else $error("nr_req_txbuf resend at an acknowledged PSN");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
