// =============================================================================
// nr_rdat_fetch.sv
// Per-packet translation, buffer reservation and host reads
// =============================================================================

module nr_rdat_fetch
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type fetch_t = logic,
    parameter type record_t = logic,
    parameter type piece_t = logic,
    parameter int unsigned Tags = 8,
    parameter int unsigned RecordDepth = 64
) (
    input logic clk,
    input logic rst_n,

    // Reads and Atomics in pool order, each held until its last request
    input  logic   entry_valid,
    output logic   entry_ready,
    input  fetch_t entry,

    input logic    [           Cfg.num_slots-1:0] failed,
    input logic                                   cut_valid,
    input logic                                   cut_rewind,
    input nr_psn_t                                cut_psn,
    input logic    [$clog2(Cfg.rdat_entries)-1:0] cut_index,

    // Return to an earlier entry for a restarted Read. Records carry the
    // epoch, which changes at the return.
    input  logic                              rewind_valid,
    input  logic [$clog2(Cfg.rdat_entries):0] rewind_position,
    output logic                              rewind_busy,
    output logic                              rewind_done,
    output logic                              current_epoch,
    output logic [$clog2(Cfg.rdat_entries):0] taken,
    output logic [$clog2(Cfg.rdat_entries):0] since_atomic,

    output logic           read_xlat_req_valid,
    input  logic           read_xlat_req_ready,
    output nr_xlat_req_t   read_xlat_req,
    input  logic           read_xlat_rsp_valid,
    output logic           read_xlat_rsp_ready,
    // Pieces are matched by tag, so the slot is unused
    // verilator lint_off UNUSEDSIGNAL
    input  nr_xlat_rsp_t   read_xlat_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output nr_xlat_release_t read_xlat_release,
    output logic           read_rd_req_valid,
    input  logic           read_rd_req_ready,
    output nr_dma_rd_req_t read_rd_req,

    output logic   piece_push,
    input  logic   piece_push_ready,
    output piece_t piece_in,

    output logic               atomic_req_valid,
    input  logic               atomic_req_ready,
    output nr_dma_atomic_req_t atomic_req,

    // One record per response packet, and one closing each entry
    output logic    record_valid,
    input  logic    record_ready,
    output record_t record,

    // Buffer rows released by the response lane
    input logic                                              free_valid,
    input logic [$clog2(Cfg.rspbuf_bytes / (2 * BYTES_W)):0] free_rows
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned BufRows = Cfg.rspbuf_bytes / (2 * BYTES_W);
  localparam int unsigned RowCountW = $clog2(BufRows) + 1;
  localparam int unsigned TagW = $clog2(Tags);
  localparam int unsigned SeqW = 4;
  localparam int unsigned PositionW = $clog2(Cfg.rdat_entries) + 1;

  typedef enum logic [1:0] {
    TAG_READ,
    TAG_ATOMIC,
    TAG_CLOSE,
    TAG_EMPTY
  } nr_rdat_tag_kind_e;

  typedef struct packed {
    logic [63:0]       pa;
    logic [PLEN_W-1:0] len;
    logic              epoch;
  } nr_rdat_span_t;

  typedef struct packed {
    logic        cmp_swap;
    logic [63:0] swap_add;
    logic [63:0] compare;
  } nr_rdat_operand_t;

  // ---------------------------------------------------------------------------
  // Entry in work
  // ---------------------------------------------------------------------------

  // The entry stays valid and unchanged until its last request has left, and
  // the handshake completes then.
  logic   head_valid;
  logic   head_pop;
  // The ring fields and end PSN are kept for restarts only
  // verilator lint_off UNUSEDSIGNAL
  fetch_t head;
  // verilator lint_on UNUSEDSIGNAL

  assign head_valid  = entry_valid;
  assign head        = entry;
  assign entry_ready = head_pop;

  // ---------------------------------------------------------------------------
  // Packet requests
  // ---------------------------------------------------------------------------

  // One translation per response packet, so no piece crosses a packet and a
  // packet has at most two pieces. The VA add is split over two cycles: the
  // low word in F_DECIDE, the carry into the high word in F_REQUEST.
  typedef enum logic [1:0] {
    F_IDLE,
    F_DECIDE,
    F_REQUEST
  } nr_rdat_fetch_state_e;

  nr_rdat_fetch_state_e              state_q;
  logic                 [  SeqW-1:0] seq_q;
  nr_psn_t                           psn_q;
  logic                 [      31:0] left_q;
  logic                 [      31:0] offset_q;
  logic                 [PLEN_W-1:0] packet_len;
  logic                 [PLEN_W-1:0] len_q;
  logic                 [      32:0] low_q;
  logic                              end_q;
  logic                              xlat_valid_q;
  nr_xlat_req_t                      xlat_q;
  logic                              abort_q;
  logic                 [  SeqW-1:0] abort_seq_q;
  logic                              aborted;
  logic                              cut_hit;
  logic                              closing;
  logic                              empty_read;
  logic                              window_free;
  logic                              operand_push_ready;
  logic                              alloc;
  logic                              alloc_close;
  logic                              request_fire;
  nr_psn_t                           cut_delta;
  logic                 [  TagW-1:0] alloc_tag_q;

  assign packet_len = head.atomic ? PLEN_W'(8) : (left_q > 32'(mtu_bytes(
      head.pmtu
  ))) ? mtu_bytes(
      head.pmtu
  ) : PLEN_W'(left_q);

  assign cut_delta = psn_q - cut_psn;
  assign cut_hit = !head.atomic && cut_valid && !cut_rewind && (head.index == cut_index) &&
      !cut_delta[PSN_W-1];
  assign aborted = abort_q && (abort_seq_q == seq_q);
  assign empty_read = !head.atomic && (head.dma_len == '0);
  assign closing = failed[head.slot[SlotIndexW-1:0]] || cut_hit;

  // A return to an earlier entry waits for a translation request on offer.
  // No entry is taken while it is pending.
  logic                 rewind_pending_q;
  logic [PositionW-1:0] rewind_position_q;
  logic                 epoch_q;
  logic [PositionW-1:0] taken_q;
  logic [PositionW-1:0] since_atomic_q;
  logic                 take;
  logic [PositionW-1:0] rewind_back;

  assign rewind_done = rewind_pending_q && (state_q != F_REQUEST || read_xlat_req_ready);
  assign take        = (state_q == F_IDLE) && head_valid && !rewind_pending_q;
  assign rewind_back = taken_q - rewind_position_q;

  assign alloc_close = (state_q == F_DECIDE) && !aborted && window_free && (closing || empty_read) &&
      !rewind_done;
  assign request_fire = (state_q == F_REQUEST) && read_xlat_req_ready;
  assign alloc = alloc_close || request_fire;
  assign head_pop = !rewind_done && (((state_q == F_DECIDE) && (aborted || alloc_close)) ||
      (request_fire && end_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rewind_pending_q  <= 1'b0;
      rewind_position_q <= '0;
      epoch_q           <= 1'b0;
      taken_q           <= '0;
      since_atomic_q    <= '0;
    end else begin
      if (rewind_valid) begin
        rewind_pending_q  <= 1'b1;
        rewind_position_q <= rewind_position;
      end else if (rewind_done) begin
        rewind_pending_q <= 1'b0;
      end
      if (rewind_done) begin
        epoch_q <= !epoch_q;
        taken_q <= rewind_position_q;
      end else if (take) begin
        taken_q <= taken_q + 1'b1;
      end
      // The entries taken again after a return are counted again
      if (rewind_done) begin
        since_atomic_q <= (since_atomic_q >= rewind_back) ? since_atomic_q - rewind_back : '0;
      end else if (take) begin
        if (head.atomic) begin
          since_atomic_q <= '0;
        end else if (since_atomic_q != PositionW'(Cfg.rdat_entries)) begin
          since_atomic_q <= since_atomic_q + 1'b1;
        end
      end
    end
  end

  assign rewind_busy   = rewind_pending_q;
  assign current_epoch = epoch_q;
  assign taken         = taken_q;
  assign since_atomic  = since_atomic_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= F_IDLE;
      seq_q        <= '0;
      psn_q        <= '0;
      left_q       <= '0;
      offset_q     <= '0;
      xlat_valid_q <= 1'b0;
    end else begin
      unique case (state_q)
        F_IDLE: begin
          if (take) begin
            seq_q    <= seq_q + 1'b1;
            psn_q    <= head.psn;
            left_q   <= head.dma_len;
            offset_q <= '0;
            state_q  <= F_DECIDE;
          end
        end
        F_DECIDE: begin
          if (aborted || alloc_close || rewind_done) begin
            state_q <= F_IDLE;
          end else if (window_free && (!head.atomic || operand_push_ready)) begin
            xlat_valid_q <= 1'b1;
            state_q      <= F_REQUEST;
          end
        end
        F_REQUEST: begin
          if (read_xlat_req_ready) begin
            xlat_valid_q <= 1'b0;
            psn_q        <= psn_q + 1'b1;
            left_q       <= left_q - 32'(len_q);
            offset_q     <= offset_q + 32'(len_q);
            state_q      <= (end_q || rewind_done) ? F_IDLE : F_DECIDE;
          end
        end
        default: state_q <= F_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == F_DECIDE) begin
      len_q <= packet_len;
      low_q <= {1'b0, head.va[31:0]} + {1'b0, offset_q};
      end_q <= head.atomic || (left_q <= 32'(mtu_bytes(head.pmtu)));
    end
  end

  always_comb begin
    xlat_q        = '0;
    xlat_q.slot   = head.slot;
    xlat_q.key    = head.rkey;
    xlat_q.pd     = head.pd;
    xlat_q.access = 4'(1 << (head.atomic ? ACC_REMOTE_ATOMIC : ACC_REMOTE_READ));
    xlat_q.va     = {head.va[63:32] + 32'(low_q[32]), low_q[31:0]};
    xlat_q.len    = MLEN_W'(len_q);
    xlat_q.tag    = TAG_W'(alloc_tag_q);
  end

  assign read_xlat_req_valid = xlat_valid_q;
  assign read_xlat_req       = xlat_q;

  // ---------------------------------------------------------------------------
  // Atomic operands
  // ---------------------------------------------------------------------------

  logic                                  operand_valid;
  logic                                  operand_pop;
  nr_rdat_operand_t                      operand_in;
  nr_rdat_operand_t                      operand;
  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic             [$clog2(Tags+1)-1:0] operand_count;
  // verilator lint_on UNUSEDSIGNAL

  assign operand_in = '{cmp_swap: head.cmp_swap, swap_add: head.swap_add, compare: head.compare};

  nr_fifo #(
      .T    (nr_rdat_operand_t),
      .Depth(Tags)
  ) u_operands (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_fire && head.atomic),
      .push_ready(operand_push_ready),
      .push_data (operand_in),
      .pop_valid (operand_valid),
      .pop_ready (operand_pop),
      .pop_data  (operand),
      .count     (operand_count)
  );

  // ---------------------------------------------------------------------------
  // Translation window
  // ---------------------------------------------------------------------------

  // Tags are taken in request order and issued in that order. Pieces of
  // different slots may return out of order, so each tag keeps its own.
  logic              [TagW-1:0]             issue_tag_q;
  logic              [  TagW:0]             tags_used_q;
  logic              [Tags-1:0]             tag_complete_q;
  logic              [Tags-1:0]             tag_fail_q;
  logic              [Tags-1:0]             tag_last_q;
  logic              [Tags-1:0]             tag_pieces_q;
  nr_rdat_tag_kind_e [Tags-1:0]             tag_kind_q;
  logic              [Tags-1:0][  SeqW-1:0] tag_seq_q;
  logic              [Tags-1:0]             tag_epoch_q;
  logic              [Tags-1:0][PLEN_W-1:0] tag_len_q;
  nr_rdat_span_t     [Tags-1:0][       1:0] tag_span_q;
  logic              [TagW-1:0]             rsp_tag;
  logic                                     tag_free;
  nr_rdat_tag_kind_e                        alloc_kind;

  assign window_free = (tags_used_q != (TagW + 1)'(Tags));
  assign rsp_tag = read_xlat_rsp.tag[TagW-1:0];
  assign read_xlat_rsp_ready = 1'b1;
  assign alloc_kind = alloc_close ? (closing ? TAG_CLOSE : TAG_EMPTY) :
      head.atomic ? TAG_ATOMIC : TAG_READ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_tag_q    <= '0;
      issue_tag_q    <= '0;
      tags_used_q    <= '0;
      tag_complete_q <= '0;
      tag_pieces_q   <= '0;
      tag_fail_q     <= '0;
    end else begin
      if (alloc) begin
        alloc_tag_q                 <= alloc_tag_q + 1'b1;
        tag_complete_q[alloc_tag_q] <= alloc_close;
        tag_pieces_q[alloc_tag_q]   <= 1'b0;
        tag_fail_q[alloc_tag_q]     <= 1'b0;
      end
      if (read_xlat_rsp_valid) begin
        tag_pieces_q[rsp_tag] <= 1'b1;
        if (read_xlat_rsp.status != XLAT_OK) begin
          tag_fail_q[rsp_tag] <= 1'b1;
        end
        if (read_xlat_rsp.last) begin
          tag_complete_q[rsp_tag] <= 1'b1;
        end
      end
      if (tag_free) begin
        issue_tag_q <= issue_tag_q + 1'b1;
      end
      tags_used_q <= tags_used_q + (TagW + 1)'(alloc) - (TagW + 1)'(tag_free);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      tag_kind_q[alloc_tag_q] <= alloc_kind;
      tag_seq_q[alloc_tag_q]   <= seq_q;
      tag_epoch_q[alloc_tag_q] <= epoch_q;
      tag_len_q[alloc_tag_q]   <= alloc_close ? '0 : len_q;
      tag_last_q[alloc_tag_q]  <= alloc_close || end_q;
    end
    if (read_xlat_rsp_valid) begin
      tag_span_q[rsp_tag][tag_pieces_q[rsp_tag]] <= '{
          pa: read_xlat_rsp.pa,
          len: read_xlat_rsp.len,
          epoch: read_xlat_rsp.epoch
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // The oldest tag is issued once its translation is complete. A read packet
  // reserves all its buffer rows at once, then issues one host read per
  // piece. A failed translation closes the entry, and the later tags of that
  // entry, already requested, are dropped.
  logic                               record_push;
  logic                               record_push_ready;
  record_t                            record_in;
  logic                               issue_ready;
  logic                               issue_drop;
  logic               [RowCountW-1:0] rows_needed;
  logic               [RowCountW-1:0] used_q;
  logic                               room;
  logic                               second_q;
  logic                               rd_valid_q;
  nr_dma_rd_req_t                     rd_q;
  logic                               atomic_valid_q;
  nr_dma_atomic_req_t                 atomic_q;
  logic                               reserve;
  logic                               issue_read;
  logic                               issue_atomic;
  logic                               issue_plain;
  logic                               issue_second;
  nr_rdat_tag_kind_e                  issue_kind;
  logic               [   PLEN_W-1:0] issue_len;
  nr_rdat_span_t                      issue_span;
  logic                               atomic_tag;
  logic                               tag_two_pieces;

  assign issue_kind     = tag_kind_q[issue_tag_q];
  assign issue_len      = tag_len_q[issue_tag_q];
  assign issue_ready    = (tags_used_q != '0) && tag_complete_q[issue_tag_q];
  assign issue_drop     = issue_ready && abort_q && (tag_seq_q[issue_tag_q] == abort_seq_q);
  assign rows_needed    = RowCountW'((32'(issue_len) + 32'd127) >> 7);
  assign room           = (32'(used_q) + 32'(rows_needed) <= BufRows);
  assign issue_span     = tag_span_q[issue_tag_q][second_q];
  assign atomic_tag     = (issue_kind == TAG_ATOMIC);
  assign tag_two_pieces = tag_span_q[issue_tag_q][0].len != issue_len;

  // First step of a tag: a record, and for a good read its reservation and
  // first piece. A second piece takes one more cycle.
  always_comb begin
    issue_plain  = 1'b0;
    issue_read   = 1'b0;
    issue_atomic = 1'b0;
    issue_second = 1'b0;
    if (issue_ready && !issue_drop) begin
      if (second_q) begin
        issue_second = !rd_valid_q && piece_push_ready;
      end else if (tag_fail_q[issue_tag_q] || issue_kind == TAG_CLOSE ||
                   issue_kind == TAG_EMPTY) begin
        issue_plain = record_push_ready && (!tag_fail_q[issue_tag_q] || !atomic_tag ||
                                             operand_valid);
      end else if (issue_kind == TAG_ATOMIC) begin
        issue_atomic = record_push_ready && !atomic_valid_q && operand_valid;
      end else begin
        issue_read = record_push_ready && !rd_valid_q && piece_push_ready && room;
      end
    end
  end

  assign reserve = issue_read;
  assign record_push = issue_plain || issue_atomic || issue_read;
  assign operand_pop = (issue_plain && atomic_tag) || issue_atomic;
  assign tag_free = issue_drop || issue_plain || issue_atomic || issue_second ||
      (issue_read && !tag_two_pieces);

  always_comb begin
    record_in = '0;
    record_in.has_packet = (issue_kind != TAG_CLOSE);
    record_in.fail = tag_fail_q[issue_tag_q];
    record_in.rows = (issue_kind == TAG_READ && !tag_fail_q[issue_tag_q]) ? 6'(rows_needed) : '0;
    record_in.len = (issue_kind == TAG_READ) ? issue_len : '0;
    record_in.last = tag_last_q[issue_tag_q] || tag_fail_q[issue_tag_q];
    record_in.epoch = tag_epoch_q[issue_tag_q];
  end

  assign piece_push    = issue_read || issue_second;
  assign piece_in.len  = issue_span.len;
  assign piece_in.last = issue_second || !tag_two_pieces;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q       <= 1'b0;
      rd_valid_q     <= 1'b0;
      atomic_valid_q <= 1'b0;
      abort_q        <= 1'b0;
      abort_seq_q    <= '0;
      used_q         <= '0;
    end else begin
      if (issue_read && tag_two_pieces) begin
        second_q <= 1'b1;
      end else if (issue_second) begin
        second_q <= 1'b0;
      end
      if (issue_read || issue_second) begin
        rd_valid_q <= 1'b1;
      end else if (read_rd_req_ready) begin
        rd_valid_q <= 1'b0;
      end
      if (issue_atomic) begin
        atomic_valid_q <= 1'b1;
      end else if (atomic_req_ready) begin
        atomic_valid_q <= 1'b0;
      end

      // A failed packet that does not end its entry drops the entry's later
      // tags. The first tag of another entry ends the drop.
      if (issue_plain && tag_fail_q[issue_tag_q] && !tag_last_q[issue_tag_q]) begin
        abort_q     <= 1'b1;
        abort_seq_q <= tag_seq_q[issue_tag_q];
      end else if (issue_ready && abort_q && !issue_drop) begin
        abort_q <= 1'b0;
      end else if (abort_q && (tags_used_q == '0) && (state_q == F_IDLE || seq_q != abort_seq_q)) begin
        // No tag of the failed entry is left and none can follow, so the
        // drop ends before the entry number comes round again
        abort_q <= 1'b0;
      end

      used_q <= used_q + (reserve ? rows_needed : '0) - (free_valid ? free_rows : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read || issue_second) begin
      rd_q.addr <= issue_span.pa;
      rd_q.len   <= issue_span.len;
      rd_q.epoch <= issue_span.epoch;
      rd_q.tag   <= '0;
    end
    if (issue_atomic) begin
      atomic_q.op       <= operand.cmp_swap ? ATOMIC_CMP_SWAP : ATOMIC_FETCH_ADD;
      atomic_q.addr     <= tag_span_q[issue_tag_q][0].pa;
      atomic_q.swap_add <= operand.swap_add;
      atomic_q.compare  <= operand.compare;
      atomic_q.epoch    <= tag_span_q[issue_tag_q][0].epoch;
      atomic_q.tag      <= '0;
    end
  end

  // A dropped or failed tag issues no access for its translated pieces, so
  // their bytes go back to the epoch count. A failed piece has no bytes.
  always_comb begin
    logic [1:0][PLEN_W-1:0] len;
    logic [1:0]             epoch;
    for (int unsigned piece = 0; piece < 2; piece++) begin
      len[piece]   = tag_span_q[issue_tag_q][piece].len;
      epoch[piece] = tag_span_q[issue_tag_q][piece].epoch;
    end
    read_xlat_release = '0;
    if ((issue_drop || (issue_plain && tag_fail_q[issue_tag_q])) &&
        (issue_kind == TAG_READ || issue_kind == TAG_ATOMIC)) begin
      read_xlat_release.len[epoch[0]] = len[0];
      if (len[0] != '0 && len[0] != issue_len) begin
        read_xlat_release.len[epoch[1]] = read_xlat_release.len[epoch[1]] + len[1];
      end
    end
  end

  assign read_rd_req_valid = rd_valid_q;
  assign read_rd_req       = rd_q;
  assign atomic_req_valid  = atomic_valid_q;
  assign atomic_req        = atomic_q;

  // ---------------------------------------------------------------------------
  // Records to the response lane
  // ---------------------------------------------------------------------------

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(RecordDepth+1)-1:0] record_count;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (record_t),
      .Depth(RecordDepth)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_push),
      .push_ready(record_push_ready),
      .push_data (record_in),
      .pop_valid (record_valid),
      .pop_ready (record_ready),
      .pop_data  (record),
      .count     (record_count)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  rewind_one :
  assert property (@(posedge clk) disable iff (!rst_n) rewind_valid |-> !rewind_pending_q)
  else $error("nr_rdat_fetch second return while one is pending");

  xlat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_xlat_req_valid && !read_xlat_req_ready |=> read_xlat_req_valid &&
      $stable(
      read_xlat_req
  ))
  else $error("nr_rdat_fetch translation request changed under stall");

  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_rd_req_valid && !read_rd_req_ready |=> read_rd_req_valid && $stable(
      read_rd_req
  ))
  else $error("nr_rdat_fetch read request changed under stall");

  atomic_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_req_valid && !atomic_req_ready |=> atomic_req_valid && $stable(
      atomic_req
  ))
  else $error("nr_rdat_fetch atomic request changed under stall");

  piece_for_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_xlat_rsp_valid |-> !tag_complete_q[rsp_tag] &&
      (32'(TagW'(rsp_tag - issue_tag_q)) < 32'(tags_used_q)))
  else $error("nr_rdat_fetch translation piece for a tag not waiting on one");

  two_pieces_at_most :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_xlat_rsp_valid && tag_pieces_q[rsp_tag] |-> read_xlat_rsp.last)
  else $error("nr_rdat_fetch third translation piece for one packet");

  rows_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(used_q) <= BufRows)
  else $error("nr_rdat_fetch buffer rows over-reserved");

  free_within_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> free_rows <= used_q + (reserve ? rows_needed : '0))
  else $error("nr_rdat_fetch more rows freed than reserved");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
