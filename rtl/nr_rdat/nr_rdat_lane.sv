// =============================================================================
// nr_rdat_lane.sv
// Response lane: packets, payload beats and ring entries
// =============================================================================

module nr_rdat_lane
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type job_t = logic,
    parameter type record_t = logic,
    parameter type tx_desc_t = nr_tx_desc_t
) (
    input logic clk,
    input logic rst_n,

    // Oldest pool entry not yet sent, with its kind decoded
    input  logic                                   job_valid,
    // The kind and end PSN are used by the execution stage only
    // verilator lint_off UNUSEDSIGNAL
    input  job_t                                   job,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    [$clog2(Cfg.rdat_entries)-1:0] job_index,
    input  logic                                   job_read,
    input  logic                                   job_atomic,
    input  logic                                   job_replay,
    input  logic                                   job_drop,
    output logic                                   job_pop,
    output logic                                   job_pop_done,
    input  logic                                   cut_valid,
    input  logic                                   cut_rewind,
    input  logic                                   cut_epoch,
    input  logic    [$clog2(Cfg.rdat_entries)-1:0] cut_index,
    input  nr_psn_t                                cut_psn,

    // Offset from the current entry's PSN of its next record, and each read
    // response sent
    output nr_psn_t next_offset,
    output logic    sent_valid,
    output nr_psn_t sent_psn,

    input logic [Cfg.num_slots-1:0] ack_held,
    input logic [Cfg.num_slots-1:0] failed,
    input logic                     tail_load_valid,

    // Packet records of Reads and Atomics, in pool order
    input  logic    record_valid,
    output logic    record_ready,
    input  record_t record,

    // Results to send
    input  logic                      atomic_rsp_valid,
    output logic                      atomic_rsp_ready,
    // Atomics return in request order, so the tag is unused
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_atomic_rsp_t        atomic_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      replay_valid,
    input  logic                      replay_found,
    input  logic               [63:0] replay_value,

    // Payload buffer: packets written, row reads, rows released
    input  logic                                                done_valid,
    output logic                                                done_ready,
    input  logic                                                done_error,
    output logic                                                buf_re,
    output logic [$clog2(Cfg.rspbuf_bytes / (2 * BYTES_W))-1:0] buf_raddr,
    input  logic [                                2*DATA_W-1:0] buf_rdata,
    output logic                                                free_valid,
    output logic [  $clog2(Cfg.rspbuf_bytes / (2 * BYTES_W)):0] free_rows,

    // QP stopped by a failed Read or Atomic
    output logic     stop_valid,
    input  logic     stop_ready,
    output nr_slot_t stop_slot,
    output nr_qpn_t  stop_qpn,

    // Ring entry of a Read or Atomic whose last response is handed on
    output logic                                          ring_push_valid,
    input  logic                                          ring_push_ready,
    output nr_qpn_t                                       ring_push_qpn,
    output logic           [                         3:0] ring_push_index,
    output nr_ring_entry_t                                ring_push_entry,
    output logic           [$clog2(Cfg.rdat_entries)-1:0] ring_push_pool,

    output logic     tx_rsp_desc_valid,
    input  logic     tx_rsp_desc_ready,
    output tx_desc_t tx_rsp_desc,
    output logic     tx_rsp_data_valid,
    input  logic     tx_rsp_data_ready,
    output nr_beat_t tx_rsp_data,
    output logic     tx_rsp_data_whole,

    // Entry whose last response, payload included, has left
    output logic                                    retire_valid,
    output nr_slot_t                                retire_slot,
    output logic     [$clog2(Cfg.rdat_entries)-1:0] retire_index,
    output logic                                    retire_indexed,
    output logic     [                         4:0] retire_ring_index
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned PoolIndexW = $clog2(Cfg.rdat_entries);
  localparam int unsigned BufRows = Cfg.rspbuf_bytes / (2 * BYTES_W);
  localparam int unsigned RowW = $clog2(BufRows);
  localparam int unsigned RingDepth = 4;
  localparam logic [7:0] SyndromeAck = {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID};
  localparam logic [7:0] SyndromeAccess = {1'b0, AETH_TYPE_NAK, NAK_REMOTE_ACCESS};
  localparam logic [7:0] SyndromeOperation = {1'b0, AETH_TYPE_NAK, NAK_REMOTE_OP};
  localparam logic [7:0] SyndromeInvalid = {1'b0, AETH_TYPE_NAK, NAK_INVALID_REQUEST};

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------

  // One step per cycle: a plain packet, a replay, a drop, or one record of a
  // Read or Atomic. A record's packet is sent, turned into a NAK that stops
  // the QP, or discarded. Discarded packets of a stopped QP, a failed entry
  // or a cut Read still wait for their rows to be written before the rows
  // are released, because the host reads were already issued.
  logic                      tx_busy_q;
  logic                      tx_finish;
  nr_slot_t                  tx_slot_q;
  logic     [PoolIndexW-1:0] tx_index_q;
  logic                      tx_indexed_q;
  logic     [           4:0] tx_ring_index_q;
  logic                      desc_valid_q;
  tx_desc_t                  desc_q;
  logic                      started_q;
  logic                      failed_q;
  nr_psn_t                   next_psn_q;
  nr_psn_t                   packets_left_q;
  logic                      reader_idle;
  logic                      ring_empty;
  logic                      lane_free;
  logic                      step;
  logic                      fetched;
  logic                      discard;
  logic                      has_rows;
  logic                      nak;
  logic     [           7:0] nak_syndrome;
  logic                      send_read;
  logic                      send_plain;
  logic                      job_end;
  logic                      ring_write;
  logic     [           7:0] read_opcode;
  nr_psn_t                   packet_psn;
  nr_psn_t                   packets_left;
  nr_psn_t                   cut_delta;
  logic                      cut_hit;
  logic                      slot_failed;
  logic                      rewinding;
  logic                      stale;
  logic                      fresh;
  logic                      resumed_q;
  nr_psn_t                   next_offset_q;
  nr_psn_t                   packet_offset;

  // A Read restarted in its own entry is fetched again from the cut. Its
  // records from before the restart (stale) are sent up to the cut and
  // discarded from there, and so are the stale records of later entries,
  // which are fetched again behind it. The first record fetched again
  // (fresh) opens a new response at the cut's PSN.
  assign rewinding = job_read && cut_valid && cut_rewind && job_index == cut_index;
  assign stale = rewinding && record.epoch != cut_epoch;
  assign fresh = rewinding && !stale && !resumed_q;

  assign fetched = job_read || job_atomic;
  assign packet_psn = fresh ? cut_psn : started_q ? next_psn_q : job.psn;
  assign packets_left = fresh ? job.end_psn - cut_psn : started_q ? packets_left_q : job.num_rsp;
  assign packet_offset = fresh ? cut_psn - job.psn : started_q ? next_offset_q : '0;
  assign cut_delta = packet_psn - cut_psn;
  assign cut_hit = job_read && cut_valid && job_index == cut_index && !cut_delta[PSN_W-1] &&
      (!cut_rewind || stale);
  assign slot_failed = failed[job.slot[SlotIndexW-1:0]];
  assign discard = slot_failed || failed_q || cut_hit;
  assign has_rows = record.rows != '0;

  always_comb begin
    if (fresh) begin
      read_opcode = (packets_left == PSN_W'(1)) ? OP_READ_RSP_ONLY : OP_READ_RSP_FIRST;
    end else if (job.num_rsp == PSN_W'(1)) begin
      read_opcode = OP_READ_RSP_ONLY;
    end else if (!started_q) begin
      read_opcode = OP_READ_RSP_FIRST;
    end else if (packets_left_q == PSN_W'(1)) begin
      read_opcode = OP_READ_RSP_LAST;
    end else begin
      read_opcode = OP_READ_RSP_MIDDLE;
    end
  end

  // A failed translation, a host error on the packet's data or an atomic
  // error answers with a NAK at the packet's PSN
  always_comb begin
    nak          = 1'b0;
    nak_syndrome = SyndromeAccess;
    if (fetched && record_valid && record.has_packet && !discard) begin
      if (record.fail) begin
        nak = 1'b1;
      end else if (job_atomic) begin
        nak          = atomic_rsp.error;
        nak_syndrome = SyndromeOperation;
      end else if (has_rows) begin
        nak          = done_error;
        nak_syndrome = SyndromeOperation;
      end
    end
  end

  assign lane_free = job_valid && !desc_valid_q && !tx_busy_q && reader_idle &&
      !ack_held[job.slot[SlotIndexW-1:0]];

  // Each step's own inputs
  always_comb begin
    step = lane_free;
    if (fetched) begin
      step = step && record_valid;
      if (record.has_packet && !record.fail) begin
        if (job_atomic) begin
          step = step && atomic_rsp_valid;
        end else if (has_rows) begin
          step = step && done_valid;
        end
      end
    end
    if (job_replay) begin
      step = step && replay_valid;
    end
    if (nak) begin
      step = step && stop_ready;
    end
    if (job_end && ring_write) begin
      step = step && ring_push_ready;
    end
  end

  assign job_end = !fetched || (record.last && !stale);

  // A Read or Atomic leaves a ring entry unless it ends in a NAK or its QP
  // stopped. A cut Read keeps its entry, with its whole range.
  assign ring_write = job.counted && !(fetched && (slot_failed || failed_q || nak));

  assign send_read = step && job_read && record.has_packet && !record.fail && !discard && !nak;
  assign send_plain = step && !job_drop && !job_read && !discard &&
      !(job_atomic && !record.has_packet);

  assign record_ready = step && fetched;
  assign done_ready = step && fetched && record.has_packet && !record.fail && job_read && has_rows;
  assign atomic_rsp_ready = step && job_atomic && record.has_packet && !record.fail;
  assign job_pop = step && job_end;
  assign job_pop_done = !ring_write;

  assign stop_valid = step && nak;
  assign stop_slot = job.slot;
  assign stop_qpn = job.qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q   <= 1'b0;
      started_q      <= 1'b0;
      failed_q       <= 1'b0;
      resumed_q      <= 1'b0;
      next_psn_q     <= '0;
      next_offset_q  <= '0;
      packets_left_q <= '0;
    end else begin
      if (tx_rsp_desc_ready) begin
        desc_valid_q <= 1'b0;
      end
      if (send_read || send_plain || (step && nak)) begin
        desc_valid_q <= 1'b1;
      end
      if (step && fetched) begin
        if (job_end) begin
          started_q     <= 1'b0;
          failed_q      <= 1'b0;
          resumed_q     <= 1'b0;
          next_offset_q <= '0;
        end else begin
          started_q      <= 1'b1;
          failed_q       <= failed_q || nak;
          resumed_q      <= resumed_q || fresh;
          next_psn_q     <= packet_psn + 1'b1;
          next_offset_q  <= packet_offset + 1'b1;
          packets_left_q <= packets_left - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      desc_q          <= '0;
      desc_q.slot     <= job.slot;
      desc_q.psn      <= job.psn;
      desc_q.syndrome <= job.syndrome;
      desc_q.msn      <= job.msn;
      desc_q.opcode   <= OP_ACK;
      if (job_read) begin
        desc_q.opcode   <= read_opcode;
        desc_q.psn      <= packet_psn;
        desc_q.syndrome <= SyndromeAck;
        desc_q.pay_len  <= record.len;
      end
      // A duplicate Atomic with no entry in the ring window is refused
      if (job_replay) begin
        desc_q.opcode   <= replay_found ? OP_ATOMIC_ACK : OP_ACK;
        desc_q.syndrome <= replay_found ? SyndromeAck : SyndromeInvalid;
        desc_q.swap_add <= replay_found ? replay_value : '0;
      end
      if (job_atomic) begin
        desc_q.opcode   <= OP_ATOMIC_ACK;
        desc_q.syndrome <= SyndromeAck;
        desc_q.swap_add <= atomic_rsp.orig_value;
      end
      if (nak) begin
        desc_q.opcode   <= OP_ACK;
        desc_q.psn      <= packet_psn;
        desc_q.syndrome <= nak_syndrome;
        desc_q.pay_len  <= '0;
        desc_q.swap_add <= '0;
      end
    end
  end

  // The QP stays queued until its last response has left this block, so a
  // later ACK cannot pass it on the ACK lane. A tail load from the slice port
  // holds the finish back by a cycle, because both write the tail RAM.
  assign tx_finish = tx_busy_q && !desc_valid_q && reader_idle && ring_empty && !tail_load_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_busy_q       <= 1'b0;
      tx_slot_q       <= '0;
      tx_index_q      <= '0;
      tx_indexed_q    <= 1'b0;
      tx_ring_index_q <= '0;
    end else begin
      if (job_pop) begin
        tx_busy_q       <= 1'b1;
        tx_slot_q       <= job.slot;
        tx_index_q      <= job_index;
        tx_indexed_q    <= job.indexed;
        tx_ring_index_q <= job.ring_index;
      end else if (tx_finish) begin
        tx_busy_q <= 1'b0;
      end
    end
  end

  assign next_offset       = next_offset_q;
  assign sent_valid        = send_read;
  assign sent_psn          = packet_psn;

  assign tx_rsp_desc_valid = desc_valid_q;
  assign tx_rsp_desc       = desc_q;
  assign retire_valid      = tx_finish;
  assign retire_slot       = tx_slot_q;
  assign retire_index      = tx_index_q;
  assign retire_indexed    = tx_indexed_q;
  assign retire_ring_index = tx_ring_index_q;

  // ---------------------------------------------------------------------------
  // Ring entries
  // ---------------------------------------------------------------------------

  // Retired Reads and Atomics leave their PSN range, and an Atomic its
  // original value, in the QP's ring
  always_comb begin
    ring_push_entry            = '0;
    ring_push_entry.first_psn  = job.psn;
    ring_push_entry.last_psn   = job_read ? job.psn + job.num_rsp - 1'b1 : job.psn;
    ring_push_entry.valid      = 1'b1;
    ring_push_entry.atomic     = 7'(job_atomic);
    ring_push_entry.orig_value = atomic_rsp.orig_value;
  end

  assign ring_push_valid = step && job_end && ring_write;
  assign ring_push_qpn   = job.qpn;
  assign ring_push_index = job.ring_index[3:0];
  assign ring_push_pool  = job_index;

  // ---------------------------------------------------------------------------
  // Row reader
  // ---------------------------------------------------------------------------

  // A sent packet's rows are read in order into a four-beat ring, one row
  // while the ring has room for both its beats, so the lane delivers a beat
  // every cycle once a frame has started. A discarded packet's rows are
  // released without a read.
  logic     [     RowW-1:0] read_row_q;
  logic     [          5:0] rows_left_q;
  logic     [          6:0] beats_left_q;
  logic                     inflight_q;
  logic                     inflight_pair_q;
  logic                     inflight_last_q;
  logic                     release_rows;
  logic     [     RowW-1:0] release_next;
  logic     [     RowW-1:0] read_next;
  nr_beat_t [RingDepth-1:0] ring_q;
  logic     [          1:0] ring_write_q;
  logic     [          1:0] ring_read_q;
  logic     [          2:0] ring_count_q;
  logic                     ring_pop;
  logic     [          1:0] ring_push_beats;

  assign reader_idle = (rows_left_q == '0) && !inflight_q;
  assign ring_empty = (ring_count_q == '0);
  assign release_rows = step && fetched && record.has_packet && has_rows && !send_read;

  // Beats follow their descriptor, so rows are read only once it is taken
  assign buf_re    = (rows_left_q != '0) && !desc_valid_q &&
      (32'(ring_count_q) + (inflight_q ? 32'd2 : 32'd0) <= 2);
  assign buf_raddr = read_row_q;

  always_comb begin
    logic [RowW:0] sum;
    sum          = (RowW + 1)'(read_row_q) + (RowW + 1)'(record.rows);
    release_next = (32'(sum) >= BufRows) ? RowW'(32'(sum) - BufRows) : RowW'(sum);
    read_next    = (32'(read_row_q) == BufRows - 1) ? '0 : read_row_q + 1'b1;
  end

  assign free_valid = buf_re || release_rows;
  assign free_rows  = release_rows ? (RowW + 1)'(record.rows) : (RowW + 1)'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_row_q      <= '0;
      rows_left_q     <= '0;
      beats_left_q    <= '0;
      inflight_q      <= 1'b0;
      inflight_pair_q <= 1'b0;
      inflight_last_q <= 1'b0;
    end else begin
      inflight_q <= buf_re;
      if (send_read) begin
        rows_left_q  <= record.rows;
        beats_left_q <= 7'((32'(record.len) + 32'd63) >> 6);
      end else if (release_rows) begin
        read_row_q <= release_next;
      end
      if (buf_re) begin
        read_row_q      <= read_next;
        rows_left_q     <= rows_left_q - 1'b1;
        beats_left_q    <= beats_left_q - ((beats_left_q >= 7'd2) ? 7'd2 : 7'd1);
        inflight_pair_q <= beats_left_q >= 7'd2;
        inflight_last_q <= rows_left_q == 6'd1;
      end
    end
  end

  // Beat ring
  assign ring_pop = tx_rsp_data_valid && tx_rsp_data_ready;
  assign ring_push_beats = inflight_q ? (inflight_pair_q ? 2'd2 : 2'd1) : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_write_q <= '0;
      ring_read_q  <= '0;
      ring_count_q <= '0;
    end else begin
      ring_write_q <= ring_write_q + ring_push_beats;
      if (ring_pop) begin
        ring_read_q <= ring_read_q + 1'b1;
      end
      ring_count_q <= ring_count_q + 3'(ring_push_beats) - 3'(ring_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (inflight_q) begin
      ring_q[ring_write_q].data <= buf_rdata[DATA_W-1:0];
      ring_q[ring_write_q].last <= inflight_last_q && !inflight_pair_q;
      if (inflight_pair_q) begin
        ring_q[ring_write_q+1'b1].data <= buf_rdata[2*DATA_W-1:DATA_W];
        ring_q[ring_write_q+1'b1].last <= inflight_last_q;
      end
    end
  end

  assign tx_rsp_data_valid = !ring_empty;
  assign tx_rsp_data       = ring_q[ring_read_q];

  // A read response is sent only once all its rows are written, and row
  // reads take the port ahead of the packer, so the packet in delivery is
  // always whole
  assign tx_rsp_data_whole = (rows_left_q != '0) || inflight_q || !ring_empty;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_rsp_desc_valid && !tx_rsp_desc_ready |=> tx_rsp_desc_valid && $stable(
      tx_rsp_desc
  ))
  else $error("nr_rdat_lane response descriptor changed under stall");

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_rsp_data_valid && !tx_rsp_data_ready |=> tx_rsp_data_valid && $stable(
      tx_rsp_data
  ))
  else $error("nr_rdat_lane payload beat changed under stall");

  // Once its first beat is taken, every later beat of a packet is offered
  logic in_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q <= 1'b0;
    end else if (ring_pop) begin
      in_packet_q <= !tx_rsp_data.last;
    end
  end

  beats_without_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_packet_q |-> tx_rsp_data_valid)
  else $error("nr_rdat_lane gap inside a response packet");

  ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ring_count_q <= 3'(RingDepth))
  else $error("nr_rdat_lane payload ring overflow");

  rows_match_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_read |-> 32'(record.rows) == (32'(record.len) + 32'd127) >> 7)
  else $error("nr_rdat_lane packet rows disagree with its length");

  one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> $onehot0(
      {job_read, job_atomic, job_replay, job_drop}
  ))
  else $error("nr_rdat_lane job of two kinds");

  record_for_fetched_job :
  assert property (@(posedge clk) disable iff (!rst_n) record_ready |-> fetched)
  else $error("nr_rdat_lane record taken for a job without one");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
