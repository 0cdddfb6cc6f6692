// =============================================================================
// nr_req_gather.sv
// SGE gather, payload packing and one transmit lane
// =============================================================================

module nr_req_gather
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter type         msg_t     = logic,
    parameter int unsigned BufBytes  = 32768,
    parameter int unsigned PktDepth  = 256,
    parameter int unsigned SgeDepth  = 128,
    parameter int unsigned ReadDepth = 192,
    parameter int unsigned XlatDepth = 64,
    parameter int unsigned EpochW    = 4,
    parameter bit          DropAcked = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] ackreq_period,

    // Committed messages, and SGEs staged ahead of their commit decision
    input  logic          msg_valid,
    output logic          msg_ready,
    input  msg_t          msg,
    input  logic          sge_valid,
    output logic          sge_ready,
    input  nr_sge_t       sge,
    input  logic          commit_valid,
    output logic          commit_ready,
    input  logic          commit_drop,
    input  logic    [4:0] commit_count,

    // Translation and payload reads
    output logic            xlat_req_valid,
    input  logic            xlat_req_ready,
    output nr_xlat_req_t    xlat_req,
    input  logic            xlat_rsp_valid,
    output logic            xlat_rsp_ready,
    // Responses return in order per client and slot, so slot and tag are
    // not needed
    // verilator lint_off UNUSEDSIGNAL
    input  nr_xlat_rsp_t    xlat_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output nr_xlat_release_t xlat_release,
    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output nr_dma_rd_req_t  rd_req,
    input  logic            rd_data_valid,
    output logic            rd_data_ready,
    // Reads return in order, so the tag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t rd_data,
    // verilator lint_on UNUSEDSIGNAL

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
  localparam int unsigned RowBytes = 2 * BeatBytes;
  localparam int unsigned BufRows = BufBytes / RowBytes;
  localparam int unsigned RowCountW = $clog2(BufRows + 1);
  localparam int unsigned RowShift = $clog2(RowBytes);
  localparam int unsigned SeqW = 8;

  // The WR fields name a failed message in its error report
  typedef struct packed {
    nr_tx_desc_t       desc;
    logic [EpochW-1:0] epoch;
    logic [6:0]        rows;
    logic              msg_last;
    logic [63:0]       wr_id;
    nr_idx_t           wqe_index;
    logic [7:0]        op;
  } pkt_t;

  // A single packet of a resumed message takes the bytes from skip to stop
  // of its whole SGE list
  typedef struct packed {
    nr_slot_t          slot;
    logic [PD_W-1:0]   pd;
    logic [2:0]        pmtu;
    logic [MLEN_W-1:0] bytes;
    logic              single;
    logic [MLEN_W-1:0] skip;
    logic [MLEN_W-1:0] stop;
  } walk_msg_t;

  typedef struct packed {
    logic [SeqW-1:0]   seq;
    logic [2:0]        pmtu;
    logic [MLEN_W-1:0] bytes;
  } xlat_info_t;

  typedef struct packed {
    logic [PLEN_W-1:0] len;
    logic              pkt_end;
    logic              skip;
  } read_info_t;

  // ---------------------------------------------------------------------------
  // Message intake
  // ---------------------------------------------------------------------------

  logic      seg_msg_valid;
  logic      seg_msg_ready;
  msg_t      seg_msg;
  logic      seg_push_ready;
  logic      walk_push_ready;
  logic      walk_msg_valid;
  logic      walk_msg_ready;
  walk_msg_t walk_msg;
  walk_msg_t walk_msg_in;
  logic      msg_fire;

  assign msg_ready = seg_push_ready && walk_push_ready;
  assign msg_fire  = msg_valid && msg_ready;

  always_comb begin
    logic [MLEN_W-1:0] left;
    logic [MLEN_W-1:0] mtu;
    left               = MLEN_W'(msg.length - msg.offset);
    mtu                = MLEN_W'(mtu_bytes(msg.pmtu));
    walk_msg_in.slot   = msg.slot;
    walk_msg_in.pd     = msg.pd;
    walk_msg_in.pmtu   = msg.pmtu;
    walk_msg_in.single = msg.single;
    walk_msg_in.skip   = MLEN_W'(msg.offset);
    walk_msg_in.bytes  = left;
    walk_msg_in.stop   = MLEN_W'(msg.length);
    if (msg.single && left > mtu) begin
      walk_msg_in.bytes = mtu;
      walk_msg_in.stop  = MLEN_W'(msg.offset) + mtu;
    end
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(4+1)-1:0] seg_msgs_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (msg_t),
      .Depth(4)
  ) u_seg_msgs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(msg_fire),
      .push_ready(seg_push_ready),
      .push_data (msg),
      .pop_valid (seg_msg_valid),
      .pop_ready (seg_msg_ready),
      .pop_data  (seg_msg),
      .count     (seg_msgs_count_unused)
  );

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(8+1)-1:0] walk_msgs_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (walk_msg_t),
      .Depth(8)
  ) u_walk_msgs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(msg_fire),
      .push_ready(walk_push_ready),
      .push_data (walk_msg_in),
      .pop_valid (walk_msg_valid),
      .pop_ready (walk_msg_ready),
      .pop_data  (walk_msg),
      .count     (walk_msgs_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Segmentation
  // ---------------------------------------------------------------------------

  logic seg_pkt_valid;
  logic seg_pkt_ready;
  pkt_t seg_pkt;
  logic head_valid;
  logic head_pop;
  pkt_t head;

  nr_req_seg #(
      .msg_t(msg_t),
      .pkt_t(pkt_t)
  ) u_seg (
      .clk          (clk),
      .rst_n        (rst_n),
      .ackreq_period(ackreq_period),
      .msg_valid    (seg_msg_valid),
      .msg_ready    (seg_msg_ready),
      .msg          (seg_msg),
      .pkt_valid    (seg_pkt_valid),
      .pkt_ready    (seg_pkt_ready),
      .pkt          (seg_pkt)
  );

  nr_req_ram_fifo #(
      .T    (pkt_t),
      .Depth(PktDepth)
  ) u_pkts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(seg_pkt_valid),
      .push_ready(seg_pkt_ready),
      .push_data (seg_pkt),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head)
  );

  // ---------------------------------------------------------------------------
  // SGE walk
  // ---------------------------------------------------------------------------

  logic                 staged_valid;
  logic                 staged_ready;
  nr_sge_t              staged;
  logic                 decision_valid;
  logic                 decision_ready;
  logic      [     5:0] decision;
  logic                 walk_busy_q;
  logic                 walk_drop_q;
  logic      [     4:0] walk_left_q;
  walk_msg_t            walk_cur_q;
  logic      [SeqW-1:0] walk_seq_q;
  logic                 info_push_ready;
  logic                 walk_take;
  logic                 walk_issue;

  nr_req_ram_fifo #(
      .T    (nr_sge_t),
      .Depth(SgeDepth)
  ) u_staged (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sge_valid),
      .push_ready(sge_ready),
      .push_data (sge),
      .pop_valid (staged_valid),
      .pop_ready (staged_ready),
      .pop_data  (staged)
  );

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(8+1)-1:0] decisions_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (logic [5:0]),
      .Depth(8)
  ) u_decisions (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(commit_valid),
      .push_ready(commit_ready),
      .push_data ({commit_drop, commit_count}),
      .pop_valid (decision_valid),
      .pop_ready (decision_ready),
      .pop_data  (decision),
      .count     (decisions_count_unused)
  );

  // A committed decision needs its message; a dropped one only its SGEs
  assign decision_ready = !walk_busy_q && decision_valid && (decision[5] || walk_msg_valid);
  assign walk_msg_ready = decision_ready && !decision[5];

  // Trim of a single packet's SGEs
  typedef enum logic [1:0] {
    TRIM_IDLE,
    TRIM_BOUNDS,
    TRIM_READY
  } trim_state_e;

  trim_state_e              trim_state_q;
  logic        [MLEN_W-1:0] trim_pos_q;
  logic        [MLEN_W-1:0] trim_start_q;
  logic        [MLEN_W-1:0] trim_end_q;
  logic        [MLEN_W-1:0] trim_len_q;
  logic        [      32:0] trim_low_q;
  logic                     sge_ok;
  logic        [MLEN_W-1:0] sge_len;

  assign sge_ok  = !walk_cur_q.single || trim_state_q == TRIM_READY;
  assign sge_len = walk_cur_q.single ? trim_len_q : staged.length;

  // Zero-length SGEs are consumed without a translation
  assign walk_issue = walk_busy_q && !walk_drop_q && staged_valid && sge_ok && (sge_len != '0);
  assign walk_take = walk_busy_q && staged_valid && (walk_drop_q ||
      (sge_ok && (sge_len == '0 || (xlat_req_ready && info_push_ready))));
  assign staged_ready = walk_take;
  assign xlat_req_valid = walk_issue && info_push_ready;

  always_comb begin
    xlat_req        = '0;
    xlat_req.slot   = walk_cur_q.slot;
    xlat_req.key    = staged.lkey;
    xlat_req.pd     = walk_cur_q.pd;
    xlat_req.access = '0;
    xlat_req.va     = staged.addr;
    xlat_req.len    = staged.length;
    xlat_req.tag    = '0;
    if (walk_cur_q.single) begin
      xlat_req.va  = {staged.addr[63:32] + 32'(trim_low_q[32]), trim_low_q[31:0]};
      xlat_req.len = trim_len_q;
    end
  end

  // The packet's bytes are found over three cycles per SGE: the bounds
  // relative to the SGE, then the length and the low address, then the
  // request. Only a resumed packet pays for this.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_state_q <= TRIM_IDLE;
      trim_pos_q   <= '0;
      trim_start_q <= '0;
      trim_end_q   <= '0;
      trim_len_q   <= '0;
      trim_low_q   <= '0;
    end else begin
      if (decision_ready) begin
        trim_pos_q <= '0;
      end else if (walk_take) begin
        trim_pos_q <= trim_pos_q + staged.length;
      end
      unique case (trim_state_q)
        TRIM_IDLE: begin
          if (walk_busy_q && !walk_drop_q && walk_cur_q.single && staged_valid) begin
            trim_start_q <= (walk_cur_q.skip > trim_pos_q) ? walk_cur_q.skip - trim_pos_q : '0;
            trim_end_q   <= (walk_cur_q.stop > trim_pos_q) ? walk_cur_q.stop - trim_pos_q : '0;
            trim_state_q <= TRIM_BOUNDS;
          end
        end
        TRIM_BOUNDS: begin
          logic [MLEN_W-1:0] top;
          top = (trim_end_q < staged.length) ? trim_end_q : staged.length;
          trim_len_q   <= (top > trim_start_q) ? top - trim_start_q : '0;
          trim_low_q   <= {1'b0, staged.addr[31:0]} + 33'(trim_start_q);
          trim_state_q <= TRIM_READY;
        end
        default: begin
          if (walk_take) begin
            trim_state_q <= TRIM_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_drop_q <= 1'b0;
      walk_left_q <= '0;
      walk_seq_q  <= '0;
    end else begin
      if (decision_ready) begin
        walk_busy_q <= decision[4:0] != '0;
        walk_drop_q <= decision[5];
        walk_left_q <= decision[4:0];
        if (!decision[5]) begin
          walk_seq_q <= walk_seq_q + 1'b1;
        end
      end else if (walk_take) begin
        walk_left_q <= walk_left_q - 1'b1;
        walk_busy_q <= walk_left_q != 5'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_msg_ready && walk_msg_valid) begin
      walk_cur_q <= walk_msg;
    end
  end

  // ---------------------------------------------------------------------------
  // Piece cutting
  // ---------------------------------------------------------------------------

  logic                       info_valid;
  logic                       info_ready;
  xlat_info_t                 info;
  xlat_info_t                 info_in;
  logic       [   MLEN_W-1:0] msg_left_q;
  logic       [   PLEN_W-1:0] room_q;
  logic                       pkt_open_q;
  logic                       error_mode_q;
  logic       [     SeqW-1:0] error_seq_q;
  logic                       error_seq_valid_q;
  logic       [         11:0] piece_offset_q;
  logic                       piece_open_q;
  logic       [   PLEN_W-1:0] piece_left_q;
  nr_addr_t                   piece_pa_q;
  logic       [RowCountW-1:0] rows_free_q;
  logic       [RowCountW-1:0] rows_release;
  logic                       rinfo_push_ready;
  logic                       rinfo_push;
  read_info_t                 rinfo_in;
  logic                       msg_start;
  logic       [   MLEN_W-1:0] msg_left_now;
  logic       [   PLEN_W-1:0] room_now;
  logic       [   PLEN_W-1:0] cut_len;
  logic       [          6:0] need_rows;
  logic                       space_ok;
  logic                       rsp_stale;
  logic                       rsp_error;
  logic                       cut_fire;
  logic                       skip_fire;
  logic       [   PLEN_W-1:0] mtu_now;
  logic       [   PLEN_W-1:0] cut_mtu_q;
  logic                       cut_valid;
  logic                       reserve;

  always_comb begin
    info_in.seq   = walk_seq_q;
    info_in.pmtu  = walk_cur_q.pmtu;
    info_in.bytes = walk_cur_q.bytes;
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(XlatDepth+1)-1:0] xlat_info_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (xlat_info_t),
      .Depth(XlatDepth)
  ) u_xlat_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(xlat_req_valid && xlat_req_ready),
      .push_ready(info_push_ready),
      .push_data (info_in),
      .pop_valid (info_valid),
      .pop_ready (info_ready),
      .pop_data  (info),
      .count     (xlat_info_count_unused)
  );

  // A new message starts when the last one has no bytes left. Its first
  // translation response then loads the byte count and the first room.
  assign msg_start = msg_left_q == '0;
  assign mtu_now = msg_start ? mtu_bytes(info.pmtu) : cut_mtu_q;
  assign msg_left_now = msg_start ? info.bytes : msg_left_q;
  assign room_now     = !pkt_open_q ?
      ((msg_left_now < MLEN_W'(mtu_now)) ? PLEN_W'(msg_left_now) : mtu_now) : room_q;
  assign need_rows = 7'((32'(room_now) + RowBytes - 1) >> RowShift);
  assign space_ok = pkt_open_q || (RowCountW'(need_rows) <= rows_free_q);

  // Pieces of a message that already failed are dropped
  assign rsp_stale = error_seq_valid_q && (info.seq == error_seq_q) && msg_start;
  assign rsp_error = xlat_rsp.status != XLAT_OK;

  // Cut at the smaller of the piece and the room left in the packet
  always_comb begin
    logic [PLEN_W-1:0] piece_len;
    piece_len = piece_open_q ? piece_left_q : xlat_rsp.len;
    cut_len   = (piece_len < room_now) ? piece_len : room_now;
  end

  assign skip_fire = error_mode_q && rinfo_push_ready && space_ok;
  assign cut_valid = !error_mode_q && xlat_rsp_valid && info_valid && !rsp_stale && !rsp_error &&
      rinfo_push_ready && space_ok;
  assign cut_fire = cut_valid && rd_req_ready;

  always_comb begin
    rinfo_push = 1'b0;
    rinfo_in   = '0;
    if (skip_fire) begin
      rinfo_push       = 1'b1;
      rinfo_in.len     = room_now;
      rinfo_in.pkt_end = 1'b1;
      rinfo_in.skip    = 1'b1;
    end else if (cut_fire) begin
      rinfo_push       = 1'b1;
      rinfo_in.len     = cut_len;
      rinfo_in.pkt_end = cut_len == room_now;
      rinfo_in.skip    = 1'b0;
    end
  end

  // The piece never crosses 4 KB, so only the low twelve bits move
  assign rd_req_valid = cut_valid;
  always_comb begin
    rd_req       = '0;
    rd_req.addr  = piece_open_q ? {piece_pa_q[ADDR_W-1:12], piece_offset_q} : xlat_rsp.pa;
    rd_req.len   = cut_len;
    rd_req.epoch = xlat_rsp.epoch;
    rd_req.tag   = '0;
  end

  // Bytes of a stale response go back to the epoch count
  always_comb begin
    xlat_release = '0;
    if (!error_mode_q && xlat_rsp_valid && info_valid && rsp_stale && !rsp_error) begin
      xlat_release.len[xlat_rsp.epoch] = piece_open_q ? piece_left_q : xlat_rsp.len;
    end
  end

  // A response is consumed when its last byte is cut, when it is stale, or
  // when it reports an error
  always_comb begin
    xlat_rsp_ready = 1'b0;
    info_ready     = 1'b0;
    if (!error_mode_q && xlat_rsp_valid && info_valid) begin
      if (rsp_stale || rsp_error) begin
        xlat_rsp_ready = 1'b1;
      end else if (cut_fire) begin
        xlat_rsp_ready = cut_len == (piece_open_q ? piece_left_q : xlat_rsp.len);
      end
      info_ready = xlat_rsp_ready && xlat_rsp.last;
    end
  end

  assign reserve = (cut_fire || skip_fire) && !pkt_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msg_left_q        <= '0;
      room_q            <= '0;
      pkt_open_q        <= 1'b0;
      error_mode_q      <= 1'b0;
      error_seq_q       <= '0;
      error_seq_valid_q <= 1'b0;
      piece_open_q      <= 1'b0;
      piece_left_q      <= '0;
      piece_offset_q    <= '0;
      piece_pa_q        <= '0;
      cut_mtu_q         <= '0;
      rows_free_q       <= RowCountW'(BufRows);
    end else begin
      rows_free_q <= rows_free_q - (reserve ? RowCountW'(need_rows) : '0) + rows_release;

      if (cut_fire || skip_fire) begin
        msg_left_q <= msg_left_now - MLEN_W'(rinfo_in.len);
        room_q     <= room_now - rinfo_in.len;
        pkt_open_q <= !rinfo_in.pkt_end;
        if (msg_start && !skip_fire) begin
          cut_mtu_q <= mtu_now;
          if (info.seq != error_seq_q) begin
            error_seq_valid_q <= 1'b0;
          end
        end
        if (skip_fire && msg_left_now == MLEN_W'(rinfo_in.len)) begin
          error_mode_q <= 1'b0;
        end
      end

      if (cut_fire) begin
        piece_open_q   <= !xlat_rsp_ready;
        piece_left_q   <= (piece_open_q ? piece_left_q : xlat_rsp.len) - cut_len;
        piece_pa_q     <= piece_open_q ? piece_pa_q : xlat_rsp.pa;
        piece_offset_q <= rd_req.addr[11:0] + cut_len[11:0];
      end

      // A failing response turns the rest of its message into skipped bytes
      if (!error_mode_q && xlat_rsp_valid && info_valid && !rsp_stale && rsp_error) begin
        error_mode_q      <= 1'b1;
        error_seq_q       <= info.seq;
        error_seq_valid_q <= 1'b1;
        piece_open_q      <= 1'b0;
        msg_left_q        <= msg_left_now;
        if (msg_start) begin
          cut_mtu_q <= mtu_now;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------

  logic                      rinfo_valid;
  logic                      rinfo_ready;
  read_info_t                rinfo;
  logic       [  PLEN_W-1:0] entry_left_q;
  logic                      entry_open_q;
  logic       [  PLEN_W-1:0] entry_left;
  logic       [         6:0] beat_bytes;
  logic                      beat_take;
  logic                      beat_last_of_entry;
  logic                      s1_valid_q;
  logic       [2*DATA_W-1:0] s1_wide_q;
  logic       [         6:0] s1_bytes_q;
  logic       [         5:0] s1_fill_q;
  logic                      s1_pkt_end_q;
  logic                      s1_error_q;
  logic       [         5:0] fill_q;
  logic                      pkt_error_q;
  logic                      s1_advance;
  logic       [  DATA_W-1:0] acc_q;
  logic                      tail_q;
  logic                      tail_error_q;
  logic                      beat_valid;
  logic       [  DATA_W-1:0] beat_data;
  logic                      beat_pkt_end;
  logic                      beat_error;
  logic                      beat_ready;

  nr_req_ram_fifo #(
      .T    (read_info_t),
      .Depth(ReadDepth)
  ) u_read_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rinfo_push),
      .push_ready(rinfo_push_ready),
      .push_data (rinfo_in),
      .pop_valid (rinfo_valid),
      .pop_ready (rinfo_ready),
      .pop_data  (rinfo)
  );

  // Entry walk: one beat per cycle, from DMA data or zeros for skipped bytes
  assign entry_left         = entry_open_q ? entry_left_q : rinfo.len;
  assign beat_bytes         = (entry_left > PLEN_W'(BeatBytes)) ? 7'(BeatBytes) : 7'(entry_left);
  assign beat_last_of_entry = entry_left <= PLEN_W'(BeatBytes);
  assign s1_advance         = !s1_valid_q || (!tail_q && beat_ready);
  assign beat_take          = rinfo_valid && s1_advance && (rinfo.skip || rd_data_valid);
  assign rd_data_ready      = rinfo_valid && !rinfo.skip && s1_advance;
  assign rinfo_ready        = beat_take && beat_last_of_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q <= 1'b0;
      entry_left_q <= '0;
      s1_valid_q   <= 1'b0;
      fill_q       <= '0;
      pkt_error_q  <= 1'b0;
    end else begin
      if (beat_take) begin
        entry_open_q <= !beat_last_of_entry;
        entry_left_q <= entry_left - PLEN_W'(beat_bytes);
        if (beat_last_of_entry && rinfo.pkt_end) begin
          fill_q      <= '0;
          pkt_error_q <= 1'b0;
        end else begin
          fill_q      <= fill_q + beat_bytes[5:0];
          pkt_error_q <= pkt_error_q || rinfo.skip || rd_data.error;
        end
      end
      if (s1_advance) begin
        s1_valid_q <= beat_take;
      end
    end
  end

  // Stage one shifts the beat up by the bytes already in the accumulator
  always_ff @(posedge clk) begin
    if (s1_advance && beat_take) begin
      s1_wide_q <= {{DATA_W{1'b0}}, (rinfo.skip ? {DATA_W{1'b0}} : rd_data.data)} <<
          {fill_q, 3'b000};
      s1_bytes_q <= beat_bytes;
      s1_fill_q <= fill_q;
      s1_pkt_end_q <= beat_last_of_entry && rinfo.pkt_end;
      s1_error_q <= pkt_error_q || rinfo.skip || (!rinfo.skip && rd_data.error);
    end
  end

  // Stage two merges into the accumulator and emits whole beats. A packet
  // end that spills past one beat takes a second cycle for its tail.
  always_comb begin
    logic [7:0] total;
    total        = 8'(s1_fill_q) + 8'(s1_bytes_q);
    beat_valid   = 1'b0;
    beat_data    = acc_q | s1_wide_q[DATA_W-1:0];
    beat_pkt_end = 1'b0;
    beat_error   = s1_error_q;
    if (tail_q) begin
      beat_valid   = 1'b1;
      beat_data    = acc_q;
      beat_pkt_end = 1'b1;
      beat_error   = tail_error_q;
    end else if (s1_valid_q) begin
      beat_valid   = (total >= 8'(BeatBytes)) || s1_pkt_end_q;
      beat_pkt_end = s1_pkt_end_q && (total <= 8'(BeatBytes));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q       <= 1'b0;
      tail_error_q <= 1'b0;
    end else if (tail_q) begin
      tail_q <= !beat_ready;
    end else if (s1_valid_q && beat_ready) begin
      tail_q       <= s1_pkt_end_q && (8'(s1_fill_q) + 8'(s1_bytes_q) > 8'(BeatBytes));
      tail_error_q <= s1_error_q;
    end
  end

  // Reset the accumulator, because it is ORed into the next beat and would
  // otherwise corrupt the first packet after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (tail_q && beat_ready) begin
      acc_q <= '0;
    end else if (s1_valid_q && !tail_q && beat_ready) begin
      if (8'(s1_fill_q) + 8'(s1_bytes_q) >= 8'(BeatBytes)) begin
        acc_q <= s1_pkt_end_q && (8'(s1_fill_q) + 8'(s1_bytes_q) == 8'(BeatBytes)) ?
            '0 : s1_wide_q[2*DATA_W-1:DATA_W];
      end else begin
        acc_q <= s1_pkt_end_q ? '0 : (acc_q | s1_wide_q[DATA_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Payload buffer and transmit lane
  // ---------------------------------------------------------------------------

  nr_req_txbuf #(
      .pkt_t    (pkt_t),
      .BufRows  (BufRows),
      .PktDepth (PktDepth),
      .EpochW   (EpochW),
      .DropAcked(DropAcked)
  ) u_txbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_pkt_end (beat_pkt_end),
      .beat_error   (beat_error),
      .head_valid   (head_valid),
      .head_ready   (head_pop),
      .head         (head),
      .rows_release (rows_release),
      .tx_desc_valid(tx_desc_valid),
      .tx_desc_ready(tx_desc_ready),
      .tx_desc      (tx_desc),
      .tx_data_valid(tx_data_valid),
      .tx_data_ready(tx_data_ready),
      .tx_data      (tx_data),
      .tx_data_whole(tx_data_whole),
      .sent_valid   (sent_valid),
      .sent_ready   (sent_ready),
      .sent         (sent),
      .stale_offer  (stale_offer),
      .offer_hold   (offer_hold),
      .epoch_slot   (epoch_slot),
      .epoch_value  (epoch_value),
      .una_psn      (una_psn),
      .done_valid   (done_valid),
      .done_slot    (done_slot),
      .error_valid  (error_valid),
      .error        (error)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  xlat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlat_req_valid && !xlat_req_ready |=> xlat_req_valid && $stable(
      xlat_req
  ))
  else $error("nr_req_gather translation request changed under stall");

  trim_holds_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      trim_state_q != TRIM_IDLE |-> walk_busy_q && staged_valid && walk_cur_q.single)
  else $error("nr_req_gather SGE trim lost its SGE");

  rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rows_free_q) <= BufRows)
  else $error("nr_req_gather released more buffer rows than it reserved");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
