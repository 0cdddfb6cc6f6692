// =============================================================================
// nr_pkt_tx_asm.sv
// Transmit frame assembly, ICRC insertion and MAC stream
// =============================================================================

module nr_pkt_tx_asm
  import nr_pkg::*;
#(
    parameter type tx_hdr_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Payload fetch order
    input logic       fetch_valid,
    input logic [1:0] fetch_lane,
    input logic [6:0] fetch_beats,

    // Lane payload: 1 retransmission, 2 response, 3 request
    input  logic     [3:0] data_valid,
    output logic     [3:0] data_ready,
    input  nr_beat_t [3:0] data,
    input  logic     [3:0] data_whole,

    // Built headers
    input  logic          hdr_valid,
    output logic          hdr_pop,
    input  tx_hdr_t       hdr,
    output logic    [6:0] assembly_remaining,

    output logic [ DATA_W-1:0] m_axis_tx_tdata,
    output logic [BYTES_W-1:0] m_axis_tx_tkeep,
    output logic               m_axis_tx_tlast,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,

    // One pulse per frame handed to the output, with its lane
    output logic       frame_sent,
    output logic [1:0] frame_lane
);

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned StageDepth = 4;
  localparam int unsigned FetchDepth = 4;
  localparam int unsigned StartBeats = StageDepth - 1;

  typedef struct packed {
    logic [1:0] lane;
    logic [6:0] beats;
  } fetch_t;

  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [BYTES_W-1:0] keep;
    logic               last;
  } out_beat_t;

  // Per-beat controls that travel beside the data
  typedef struct packed {
    logic        first;
    logic        second;
    logic        last;
    logic        crc_valid;
    logic        crc_last;
    logic [5:0]  crc_tail;
    logic [5:0]  last_keep;
    logic        icrc_spill;
    logic [5:0]  icrc_offset;
    logic        vlan;
    logic        ipv4;
    logic [1:0]  lane;
    logic [18:0] csum;
  } side_t;

  // ---------------------------------------------------------------------------
  // Payload fetch
  // ---------------------------------------------------------------------------

  logic                                fetch_pending_valid;
  logic                                fetch_pending_pop;
  fetch_t                              fetch_pending;
  logic                                fetching_q;
  logic     [                     1:0] fetch_lane_q;
  logic     [                     6:0] fetch_left_q;
  logic                                lane_fire;
  nr_beat_t                            lane_beat;
  logic                                stage_push_ready;
  logic                                stage_valid;
  logic                                stage_pop;
  nr_beat_t                            stage_beat;
  logic     [$clog2(StageDepth+1)-1:0] stage_count;
  logic     [$clog2(FetchDepth+1)-1:0] fetch_count;
  fetch_t                              fetch_request;

  assign fetch_request = '{lane: fetch_lane, beats: fetch_beats};

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (fetch_t),
      .Depth(FetchDepth)
  ) u_fetch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fetch_valid),
      .push_ready(),
      .push_data (fetch_request),
      .pop_valid (fetch_pending_valid),
      .pop_ready (fetch_pending_pop),
      .pop_data  (fetch_pending),
      .count     (fetch_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    data_ready = '0;
    if (fetching_q && fetch_lane_q != 2'd0) begin
      data_ready[fetch_lane_q] = stage_push_ready;
    end
  end

  assign lane_beat = data[fetch_lane_q];
  assign lane_fire = fetching_q && fetch_lane_q != 2'd0 && data_valid[fetch_lane_q] &&
      stage_push_ready;
  assign fetch_pending_pop = fetch_pending_valid &&
      (!fetching_q || (lane_fire && fetch_left_q == 7'd1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetching_q   <= 1'b0;
      fetch_lane_q <= '0;
      fetch_left_q <= '0;
    end else if (fetch_pending_pop) begin
      fetching_q   <= 1'b1;
      fetch_lane_q <= fetch_pending.lane;
      fetch_left_q <= fetch_pending.beats;
    end else if (lane_fire) begin
      fetch_left_q <= fetch_left_q - 7'd1;
      if (fetch_left_q == 7'd1) begin
        fetching_q <= 1'b0;
      end
    end
  end

  nr_fifo #(
      .T    (nr_beat_t),
      .Depth(StageDepth)
  ) u_stage_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(lane_fire),
      .push_ready(stage_push_ready),
      .push_data (lane_beat),
      .pop_valid (stage_valid),
      .pop_ready (stage_pop),
      .pop_data  (stage_beat),
      .count     (stage_count)
  );

  // ---------------------------------------------------------------------------
  // Beat sequencing
  // ---------------------------------------------------------------------------

  // The whole pipeline below moves on advance, the registered ready of the
  // output skid buffer, so that the MAC's tready reaches no wide enable.
  logic                  advance;
  logic                  active_q;
  // The beat estimate in a header is for the arbiter only
  // verilator lint_off UNUSEDSIGNAL
  tx_hdr_t               entry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic    [        6:0] beat_q;
  logic    [ DATA_W-1:0] prev_pay_q;
  logic    [BYTES_W-1:0] last_pay_keep_q;
  logic    [BYTES_W-1:0] hdr_tail_keep_q;
  logic                  high_header;
  logic    [        6:0] pay_index;
  logic                  need_pay;
  logic                  produce;
  logic                  at_last;
  logic    [ DATA_W-1:0] cur_pay;
  logic    [        2:0] stage_after;
  logic    [        6:0] next_need;
  logic                  load;

  assign high_header = entry_q.hdr_len[6];
  assign pay_index = beat_q - 7'(high_header);
  assign need_pay = active_q && beat_q >= 7'(high_header) && pay_index < entry_q.pay_beats;
  assign produce = advance && active_q && (!need_pay || stage_valid);
  assign at_last = beat_q == entry_q.last_beat;
  assign stage_pop = produce && need_pay;

  // Start rule. A frame starts once its first beats are staged and the rest
  // are either staged too or promised by the lane at one per cycle, because
  // the MAC cannot take a gap inside a frame. The staged threshold is one
  // short of the queue depth: a beat usually arrives in the same cycle, and
  // waiting for it would cost a cycle per frame.
  logic all_staged;

  assign stage_after = 3'(stage_count) - 3'(stage_pop);
  assign next_need = (hdr.pay_beats < 7'(StartBeats)) ? hdr.pay_beats : 7'(StartBeats);
  assign all_staged = hdr.pay_beats <= 7'(stage_after);
  assign load        = advance && hdr_valid && (!active_q || (produce && at_last)) &&
      7'(stage_after) >= next_need && (all_staged || data_whole[hdr.lane]);
  assign hdr_pop = load;

  always_comb begin
    cur_pay = '0;
    if (need_pay) begin
      cur_pay = stage_beat.data;
      if (pay_index == entry_q.pay_beats - 7'd1) begin
        for (int lane = 0; lane < BeatBytes; lane++) begin
          if (!last_pay_keep_q[lane]) begin
            cur_pay[8*lane+:8] = 8'd0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (load) begin
      active_q <= 1'b1;
      beat_q   <= '0;
    end else if (produce) begin
      beat_q <= beat_q + 7'd1;
      if (at_last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      entry_q <= hdr;
      for (int lane = 0; lane < BeatBytes; lane++) begin
        last_pay_keep_q[lane] <= hdr.pay_len[5:0] == 6'd0 || 6'(lane) < hdr.pay_len[5:0];
        hdr_tail_keep_q[lane] <= 6'(lane) < hdr.hdr_len[5:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_pay_q <= '0;
    end else if (load) begin
      prev_pay_q <= '0;
    end else if (produce) begin
      prev_pay_q <= cur_pay;
    end
  end

  assign assembly_remaining = active_q ? entry_q.last_beat - beat_q + 7'd1 : 7'd0;

  // ---------------------------------------------------------------------------
  // Stage A: beat record
  // ---------------------------------------------------------------------------

  logic                a_valid_q;
  side_t               a_side_q;
  logic  [ DATA_W-1:0] a_header_q;
  logic  [BYTES_W-1:0] a_header_keep_q;
  logic  [ DATA_W-1:0] a_cur_q;
  logic  [ DATA_W-1:0] a_prev_q;
  logic  [        6:0] a_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else if (advance) begin
      a_valid_q <= produce;
    end
  end

  always_ff @(posedge clk) begin
    if (produce) begin
      a_side_q.first <= beat_q == 7'd0;
      a_side_q.second <= beat_q == 7'd1;
      a_side_q.last <= at_last;
      a_side_q.crc_valid <= beat_q <= entry_q.crc_beat;
      a_side_q.crc_last <= beat_q == entry_q.crc_beat;
      a_side_q.crc_tail <= beat_q == entry_q.crc_beat ? entry_q.crc_tail : 6'd0;
      a_side_q.last_keep <= entry_q.last_keep;
      a_side_q.icrc_spill <= beat_q == entry_q.crc_beat + 7'd1;
      a_side_q.icrc_offset <= entry_q.icrc_offset;
      a_side_q.vlan <= entry_q.vlan;
      a_side_q.ipv4 <= entry_q.ipv4;
      a_side_q.lane <= entry_q.lane;
      a_side_q.csum <= entry_q.csum_sum;
      a_header_q <= beat_q == 7'd0 ? entry_q.bytes[63:0] : entry_q.bytes[127:64];
      a_header_keep_q      <= beat_q < 7'(high_header) ? '1 :
          (beat_q == 7'(high_header) ? hdr_tail_keep_q : '0);
      a_cur_q <= cur_pay;
      a_prev_q <= prev_pay_q;
      a_shift_q <= 7'(BeatBytes) - 7'(entry_q.hdr_len[5:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Stages B and C: payload shift
  // ---------------------------------------------------------------------------

  logic  [ DATA_W-1:0] shifted;
  logic                b_valid_q;
  side_t               b_side_q;
  logic  [ DATA_W-1:0] b_header_q;
  logic  [BYTES_W-1:0] b_header_keep_q;
  logic  [       16:0] b_fold_q;
  logic                c_valid_q;
  side_t               c_side_q;
  logic  [ DATA_W-1:0] c_header_q;
  logic  [BYTES_W-1:0] c_header_keep_q;
  logic  [       15:0] c_csum_q;

  nr_pkt_shift u_shift (
      .clk     (clk),
      .rst_n   (rst_n),
      .advance (advance),
      .valid   (a_valid_q),
      .in_low  (a_prev_q),
      .in_high (a_cur_q),
      .in_bytes(a_shift_q),
      .out_data(shifted)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else if (advance) begin
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
    end
  end

  // The IPv4 checksum folds its carries on the way
  always_ff @(posedge clk) begin
    if (advance) begin
      b_side_q        <= a_side_q;
      b_header_q      <= a_header_q;
      b_header_keep_q <= a_header_keep_q;
      b_fold_q        <= 17'(a_side_q.csum[15:0]) + 17'(a_side_q.csum[18:16]);
      c_side_q        <= b_side_q;
      c_header_q      <= b_header_q;
      c_header_keep_q <= b_header_keep_q;
      c_csum_q        <= ~(b_fold_q[15:0] + 16'(b_fold_q[16]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage D: header merge and ICRC view
  // ---------------------------------------------------------------------------

  logic        [DATA_W-1:0] merged;
  logic        [DATA_W-1:0] crc_view;
  int unsigned              csum_at;
  logic                     d_valid_q;
  side_t                    d_side_q;
  logic        [DATA_W-1:0] d_data_q;
  logic        [DATA_W-1:0] d_crc_q;

  always_comb begin
    for (int lane = 0; lane < BeatBytes; lane++) begin
      merged[8*lane+:8] = c_header_keep_q[lane] ? c_header_q[8*lane+:8] : shifted[8*lane+:8];
    end
    csum_at = (c_side_q.vlan ? ETH_HDR_LEN + VLAN_TAG_LEN : ETH_HDR_LEN) + 10;
    if (c_side_q.first && c_side_q.ipv4) begin
      merged[8*csum_at+:16] = {c_csum_q[7:0], c_csum_q[15:8]};
    end
  end

  nr_pkt_icrc_view u_view (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_data   (merged),
      .valid     (c_valid_q),
      .first     (c_side_q.first),
      .second    (c_side_q.second),
      .vlan      (c_side_q.vlan),
      .ipv4      (c_side_q.ipv4),
      .tail_bytes(c_side_q.crc_tail),
      .view      (crc_view)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else if (advance) begin
      d_valid_q <= c_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      d_side_q <= c_side_q;
      d_data_q <= merged;
      d_crc_q  <= crc_view;
    end
  end

  // ---------------------------------------------------------------------------
  // ICRC
  // ---------------------------------------------------------------------------

  logic        crc_out_valid;
  logic [31:0] crc_out;

  nr_pkt_crc u_crc (
      .clk          (clk),
      .rst_n        (rst_n),
      .advance      (advance),
      .in_valid     (d_valid_q && d_side_q.crc_valid),
      .in_first     (d_side_q.first),
      .in_last      (d_side_q.crc_last),
      .in_tail_bytes(d_side_q.crc_tail),
      .in_data      (d_crc_q),
      .out_valid    (crc_out_valid),
      .out_crc      (crc_out)
  );

  // Frame data waits beside the CRC pipeline
  localparam int unsigned CrcStages = 4;

  logic  [CrcStages-1:0]             delay_valid_q;
  side_t [CrcStages-1:0]             delay_side_q;
  logic  [CrcStages-1:0][DATA_W-1:0] delay_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
    end else if (advance) begin
      delay_valid_q <= {delay_valid_q[CrcStages-2:0], d_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      delay_side_q <= {delay_side_q[CrcStages-2:0], d_side_q};
      delay_data_q <= {delay_data_q[CrcStages-2:0], d_data_q};
    end
  end

  // ---------------------------------------------------------------------------
  // ICRC insertion and output
  // ---------------------------------------------------------------------------

  // The controls for the earlier stages ride along to the end unused
  // verilator lint_off UNUSEDSIGNAL
  side_t            tail_side;
  // verilator lint_on UNUSEDSIGNAL
  logic      [31:0] icrc_q;
  logic      [31:0] icrc;
  out_beat_t        out_beat;
  out_beat_t        mac_beat;
  logic             skid_ready;
  logic      [ 6:0] keep_bytes;

  assign tail_side = delay_side_q[CrcStages-1];
  assign icrc      = tail_side.crc_last ? crc_out : icrc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      icrc_q <= '0;
    end else if (advance && delay_valid_q[CrcStages-1] && tail_side.crc_last) begin
      icrc_q <= crc_out;
    end
  end

  // The ICRC goes out least significant byte first. It starts in the last
  // CRC beat and spills two bytes into one more beat when it starts at 62.
  always_comb begin
    out_beat.data = delay_data_q[CrcStages-1];
    out_beat.last = tail_side.last;
    for (int index = 0; index < ICRC_LEN; index++) begin
      if (tail_side.crc_last && int'(tail_side.icrc_offset) + index < BeatBytes) begin
        out_beat.data[8*(int'(tail_side.icrc_offset)+index)+:8] = icrc[8*index+:8];
      end
      if (tail_side.icrc_spill && int'(tail_side.icrc_offset) + index >= BeatBytes) begin
        out_beat.data[8*(int'(tail_side.icrc_offset)+index-BeatBytes)+:8] = icrc[8*index+:8];
      end
    end
    keep_bytes = (tail_side.last_keep == 6'd0) ? 7'(BeatBytes) : 7'(tail_side.last_keep);
    for (int lane = 0; lane < BeatBytes; lane++) begin
      out_beat.keep[lane] = !tail_side.last || 7'(lane) < keep_bytes;
    end
  end

  nr_skid #(
      .T(out_beat_t)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (advance && delay_valid_q[CrcStages-1]),
      .in_ready (skid_ready),
      .in_data  (out_beat),
      .out_valid(m_axis_tx_tvalid),
      .out_ready(m_axis_tx_tready),
      .out_data (mac_beat)
  );

  assign m_axis_tx_tdata = mac_beat.data;
  assign m_axis_tx_tkeep = mac_beat.keep;
  assign m_axis_tx_tlast = mac_beat.last;

  assign advance    = skid_ready;
  assign frame_sent = advance && delay_valid_q[CrcStages-1] && tail_side.last;
  assign frame_lane = tail_side.lane;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  logic in_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
    end else if (m_axis_tx_tvalid && m_axis_tx_tready) begin
      in_frame_q <= !m_axis_tx_tlast;
    end
  end

  tvalid_held_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame_q |-> m_axis_tx_tvalid)
  else $error("nr_pkt_tx_asm tvalid dropped inside a frame");

  // The lane that broke its promise of one beat per cycle is named here,
  // a few stages before the gap reaches the MAC
  lane_kept_pace :
  assert property (@(posedge clk) disable iff (!rst_n) !(advance && need_pay && !stage_valid))
  else $error("nr_pkt_tx_asm lane %0d payload late inside a frame", entry_q.lane);

  tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(
      {m_axis_tx_tdata, m_axis_tx_tkeep, m_axis_tx_tlast}
  ))
  else $error("nr_pkt_tx_asm frame beat changed under backpressure");

  crc_with_its_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      advance |-> crc_out_valid == (delay_valid_q[CrcStages-1] && tail_side.crc_last))
  else $error("nr_pkt_tx_asm ICRC out of step with its beat");

  staged_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_pop |-> stage_beat.last == (pay_index == entry_q.pay_beats - 7'd1))
  else $error("nr_pkt_tx_asm staged payload last flag out of step");

  lane_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_fire |-> lane_beat.last == (fetch_left_q == 7'd1))
  else $error("nr_pkt_tx_asm lane %0d payload last flag disagrees with pay_len", fetch_lane_q);

  fetch_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_valid |-> 32'(fetch_count) < FetchDepth)
  else $error("nr_pkt_tx_asm fetch order queue overflow");

  fetch_not_ack_lane :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_valid |-> fetch_lane != 2'd0)
  else $error("nr_pkt_tx_asm payload requested from the ACK lane");

  for (genvar lane = 1; lane < 4; lane++) begin : g_data_stable
    data_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_valid[lane] && !data_ready[lane] |=> data_valid[lane] && $stable(
        data[lane]
    ))
    else $error("nr_pkt_tx_asm lane %0d payload changed before acceptance", lane);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
