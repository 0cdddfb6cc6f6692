// =============================================================================
// nr_pkt.sv
// RoCE v2 frame build and parse, ICRC, RX buffer
// =============================================================================

module nr_pkt
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type tx_desc_t = nr_tx_desc_t,
    parameter type rx_desc_t = nr_rx_desc_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input nr_csr_t    csr,
    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // ACK and NAK lane (no payload)
    input  logic     tx_ack_desc_valid,
    output logic     tx_ack_desc_ready,
    input  tx_desc_t tx_ack_desc,

    // Retransmission lane
    input  logic     tx_rtx_desc_valid,
    output logic     tx_rtx_desc_ready,
    input  tx_desc_t tx_rtx_desc,
    input  logic     tx_rtx_data_valid,
    output logic     tx_rtx_data_ready,
    input  nr_beat_t tx_rtx_data,
    input  logic     tx_rtx_data_whole,

    // Response lane
    input  logic     tx_rsp_desc_valid,
    output logic     tx_rsp_desc_ready,
    input  tx_desc_t tx_rsp_desc,
    input  logic     tx_rsp_data_valid,
    output logic     tx_rsp_data_ready,
    input  nr_beat_t tx_rsp_data,
    input  logic     tx_rsp_data_whole,

    // Request lane
    input  logic     tx_req_desc_valid,
    output logic     tx_req_desc_ready,
    input  tx_desc_t tx_req_desc,
    input  logic     tx_req_data_valid,
    output logic     tx_req_data_ready,
    input  nr_beat_t tx_req_data,
    input  logic     tx_req_data_whole,

    // Frames to the MAC
    output logic [ DATA_W-1:0] m_axis_tx_tdata,
    output logic [BYTES_W-1:0] m_axis_tx_tkeep,
    output logic               m_axis_tx_tlast,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,

    // Frames from the MAC
    input  logic [ DATA_W-1:0] s_axis_rx_tdata,
    input  logic [BYTES_W-1:0] s_axis_rx_tkeep,
    input  logic               s_axis_rx_tlast,
    input  logic               s_axis_rx_tuser,
    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,

    // Descriptors of good packets to nr_ctx, requests and answers apart
    output logic     rx_request_valid,
    input  logic     rx_request_ready,
    output rx_desc_t rx_request,
    output logic     rx_answer_valid,
    input  logic     rx_answer_ready,
    output rx_desc_t rx_answer,

    // Answers stored, free running, for the ACK timeout hold in nr_rtx
    output nr_answer_count_t answers_stored,

    // RX buffer release and placement reads
    input  logic         [NUM_RXB_FREE-1:0] rxb_free_valid,
    output logic         [NUM_RXB_FREE-1:0] rxb_free_ready,
    input  nr_rxb_span_t [NUM_RXB_FREE-1:0] rxb_free,
    input  logic                            rxb_rd_req_valid,
    output logic                            rxb_rd_req_ready,
    input  nr_rxb_span_t                    rxb_rd_req,
    output logic                            rxb_rd_data_valid,
    input  logic                            rxb_rd_data_ready,
    output nr_beat_t                        rxb_rd_data,

    output logic [CNT_PKT_NUM-1:0][STAT_W-1:0] counters
);

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  localparam int unsigned CntTxFrames = 0;
  localparam int unsigned CntTxAckFrames = 1;
  localparam int unsigned CntTxRtxFrames = 2;
  localparam int unsigned CntRxFrames = 3;
  localparam int unsigned CntRxGood = 4;
  localparam int unsigned CntRxDropBase = 5;
  localparam int unsigned DropReasons = 11;

  // ---------------------------------------------------------------------------
  // Internal records
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [1:0]        lane;
    logic              vlan;
    logic              ipv4;
    logic [6:0]        hdr_len;
    logic [PLEN_W-1:0] pay_len;
    logic [6:0]        pay_beats;
    logic [6:0]        last_beat;
    logic [6:0]        crc_beat;
    logic [5:0]        crc_tail;
    logic [5:0]        icrc_offset;
    logic [5:0]        last_keep;
    logic [18:0]       csum_sum;
    logic [7:0]        est_beats;
    logic [127:0][7:0] bytes;
  } tx_hdr_t;

  typedef struct packed {
    logic              mac_ok;
    logic              ip_ok;
    logic              len_ok;
    logic              csum_ok;
    logic              gid_ok;
    logic              udp_ok;
    logic              bth_ok;
    nr_bth_t           bth;
    logic [27:0][7:0]  ext;
    logic              ipv6;
    logic [15:0][7:0]  src_ip;
    logic [3:0]        gid_index;
    logic [PLEN_W-1:0] pay_len;
  } rx_hdr_t;

  // ---------------------------------------------------------------------------
  // Tables and path slice
  // ---------------------------------------------------------------------------

  logic     [ Cfg.num_gids-1:0][15:0][7:0] gid;
  logic     [ Cfg.num_gids-1:0]            gid_valid;
  logic     [Cfg.num_pkeys-1:0][15:0]      pkey;
  logic                                    lookup_valid;
  logic                                    lookup_ready;
  nr_slot_t                                lookup_slot;
  nr_path_t                                lookup_path;
  nr_qpn_t                                 lookup_dest_qpn;
  nr_lqpn_t                                lookup_local_qpn;
  logic                                    lookup_migrated;

  nr_pkt_tables #(
      .Cfg(Cfg)
  ) u_tables (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr      (tbl_wr),
      .gid         (gid),
      .gid_valid   (gid_valid),
      .pkey        (pkey)
  );

  nr_pkt_slice #(
      .Cfg        (Cfg),
      .slice_req_t(slice_req_t),
      .slice_rsp_t(slice_rsp_t)
  ) u_slice (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_req_valid (slice_req_valid),
      .slice_req_ready (slice_req_ready),
      .slice_req       (slice_req),
      .slice_rsp_valid (slice_rsp_valid),
      .slice_rsp       (slice_rsp),
      .lookup_valid    (lookup_valid),
      .lookup_ready    (lookup_ready),
      .lookup_slot     (lookup_slot),
      .lookup_path     (lookup_path),
      .lookup_dest_qpn (lookup_dest_qpn),
      .lookup_local_qpn(lookup_local_qpn),
      .lookup_migrated (lookup_migrated)
  );

  // ---------------------------------------------------------------------------
  // Transmit
  // ---------------------------------------------------------------------------

  logic     [3:0] desc_valid;
  logic     [3:0] desc_ready;
  tx_desc_t [3:0] desc;
  logic     [3:0] data_valid;
  // Lane 0 carries ACK and NAK descriptors only, so it is never asked for data
  // verilator lint_off UNUSEDSIGNAL
  logic     [3:0] data_ready;
  // verilator lint_on UNUSEDSIGNAL
  nr_beat_t [3:0] data;
  logic     [3:0] data_whole;
  logic           fetch_valid;
  logic     [1:0] fetch_lane;
  logic     [6:0] fetch_beats;
  logic           hdr_valid;
  logic           hdr_pop;
  tx_hdr_t        hdr;
  logic     [6:0] assembly_remaining;
  logic           frame_sent;
  logic     [1:0] frame_lane;

  // The MAC stream handshakes are gated by the reset level, so they are
  // quiet in reset even before the first clock edge
  logic           tx_tvalid;
  logic           rx_tready;

  assign m_axis_tx_tvalid = rst_n && tx_tvalid;
  assign s_axis_rx_tready = rst_n && rx_tready;

  assign desc_valid = {tx_req_desc_valid, tx_rsp_desc_valid, tx_rtx_desc_valid, tx_ack_desc_valid};
  assign desc = {tx_req_desc, tx_rsp_desc, tx_rtx_desc, tx_ack_desc};
  assign tx_ack_desc_ready = desc_ready[0];
  assign tx_rtx_desc_ready = desc_ready[1];
  assign tx_rsp_desc_ready = desc_ready[2];
  assign tx_req_desc_ready = desc_ready[3];

  assign data_valid = {tx_req_data_valid, tx_rsp_data_valid, tx_rtx_data_valid, 1'b0};
  assign data = {tx_req_data, tx_rsp_data, tx_rtx_data, nr_beat_t'(0)};
  assign data_whole = {tx_req_data_whole, tx_rsp_data_whole, tx_rtx_data_whole, 1'b0};
  assign tx_rtx_data_ready = data_ready[1];
  assign tx_rsp_data_ready = data_ready[2];
  assign tx_req_data_ready = data_ready[3];

  nr_pkt_tx_hdr #(
      .Cfg      (Cfg),
      .tx_desc_t(tx_desc_t),
      .tx_hdr_t (tx_hdr_t)
  ) u_tx_hdr (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr               (csr),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc              (desc),
      .lookup_valid      (lookup_valid),
      .lookup_ready      (lookup_ready),
      .lookup_slot       (lookup_slot),
      .lookup_path       (lookup_path),
      .lookup_dest_qpn   (lookup_dest_qpn),
      .lookup_local_qpn  (lookup_local_qpn),
      .lookup_migrated   (lookup_migrated),
      .gid               (gid),
      .pkey              (pkey),
      .fetch_valid       (fetch_valid),
      .fetch_lane        (fetch_lane),
      .fetch_beats       (fetch_beats),
      .hdr_valid         (hdr_valid),
      .hdr_pop           (hdr_pop),
      .hdr               (hdr),
      .assembly_remaining(assembly_remaining)
  );

  nr_pkt_tx_asm #(
      .tx_hdr_t(tx_hdr_t)
  ) u_tx_asm (
      .clk               (clk),
      .rst_n             (rst_n),
      .fetch_valid       (fetch_valid),
      .fetch_lane        (fetch_lane),
      .fetch_beats       (fetch_beats),
      .data_valid        (data_valid),
      .data_ready        (data_ready),
      .data              (data),
      .data_whole        (data_whole),
      .hdr_valid         (hdr_valid),
      .hdr_pop           (hdr_pop),
      .hdr               (hdr),
      .assembly_remaining(assembly_remaining),
      .m_axis_tx_tdata   (m_axis_tx_tdata),
      .m_axis_tx_tkeep   (m_axis_tx_tkeep),
      .m_axis_tx_tlast   (m_axis_tx_tlast),
      .m_axis_tx_tvalid  (tx_tvalid),
      .m_axis_tx_tready  (m_axis_tx_tready),
      .frame_sent        (frame_sent),
      .frame_lane        (frame_lane)
  );

  // ---------------------------------------------------------------------------
  // Receive
  // ---------------------------------------------------------------------------

  logic                     store_valid;
  logic                     store_sop;
  logic                     store_last;
  logic    [    DATA_W-1:0] store_data;
  logic                     param_valid;
  logic                     param_pop;
  logic                     param_enable;
  logic    [           6:0] param_hdr_len;
  logic    [           6:0] param_pay_beats;
  logic                     param_answer;
  logic                     rx_hdr_valid;
  logic                     rx_hdr_pop;
  rx_hdr_t                  rx_hdr;
  logic                     end_valid;
  logic                     end_pop;
  logic                     end_bad;
  logic                     end_truncated;
  logic                     end_icrc_ok;
  logic                     frame_seen;
  logic                     place_valid;
  logic                     place_pop;
  logic    [RXB_ADDR_W-1:0] place_addr;
  logic    [           5:0] place_rows;
  logic                     place_space_fail;
  logic                     drop_valid;
  logic                     drop_ready;
  logic    [RXB_ADDR_W-1:0] drop_addr;
  logic    [           5:0] drop_rows;
  logic                     count_good;
  logic                     count_drop;
  logic    [           3:0] drop_reason;

  nr_pkt_rx_parse #(
      .Cfg     (Cfg),
      .rx_hdr_t(rx_hdr_t)
  ) u_rx_parse (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .gid             (gid),
      .gid_valid       (gid_valid),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(rx_tready),
      .store_valid     (store_valid),
      .store_sop       (store_sop),
      .store_last      (store_last),
      .store_data      (store_data),
      .param_valid     (param_valid),
      .param_pop       (param_pop),
      .param_enable    (param_enable),
      .param_hdr_len   (param_hdr_len),
      .param_pay_beats (param_pay_beats),
      .param_answer    (param_answer),
      .hdr_valid       (rx_hdr_valid),
      .hdr_pop         (rx_hdr_pop),
      .hdr             (rx_hdr),
      .end_valid       (end_valid),
      .end_pop         (end_pop),
      .end_bad         (end_bad),
      .end_truncated   (end_truncated),
      .end_icrc_ok     (end_icrc_ok),
      .frame_seen      (frame_seen)
  );

  nr_pkt_rxbuf #(
      .Cfg(Cfg)
  ) u_rxbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .store_valid      (store_valid),
      .store_sop        (store_sop),
      .store_last       (store_last),
      .store_data       (store_data),
      .param_valid      (param_valid),
      .param_pop        (param_pop),
      .param_enable     (param_enable),
      .param_hdr_len    (param_hdr_len),
      .param_pay_beats  (param_pay_beats),
      .param_answer     (param_answer),
      .place_valid      (place_valid),
      .place_pop        (place_pop),
      .place_addr       (place_addr),
      .place_rows       (place_rows),
      .place_space_fail (place_space_fail),
      .drop_valid       (drop_valid),
      .drop_ready       (drop_ready),
      .drop_addr        (drop_addr),
      .drop_rows        (drop_rows),
      .rxb_free_valid   (rxb_free_valid),
      .rxb_free_ready   (rxb_free_ready),
      .rxb_free         (rxb_free),
      .rxb_rd_req_valid (rxb_rd_req_valid),
      .rxb_rd_req_ready (rxb_rd_req_ready),
      .rxb_rd_req       (rxb_rd_req),
      .rxb_rd_data_valid(rxb_rd_data_valid),
      .rxb_rd_data_ready(rxb_rd_data_ready),
      .rxb_rd_data      (rxb_rd_data)
  );

  nr_pkt_rx_commit #(
      .Cfg      (Cfg),
      .rx_hdr_t (rx_hdr_t),
      .rx_desc_t(rx_desc_t)
  ) u_rx_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .hdr_valid       (rx_hdr_valid),
      .hdr_pop         (rx_hdr_pop),
      .hdr             (rx_hdr),
      .end_valid       (end_valid),
      .end_pop         (end_pop),
      .end_bad         (end_bad),
      .end_truncated   (end_truncated),
      .end_icrc_ok     (end_icrc_ok),
      .place_valid     (place_valid),
      .place_pop       (place_pop),
      .place_addr      (place_addr),
      .place_rows      (place_rows),
      .place_space_fail(place_space_fail),
      .drop_valid      (drop_valid),
      .drop_ready      (drop_ready),
      .drop_addr       (drop_addr),
      .drop_rows       (drop_rows),
      .rx_request_valid(rx_request_valid),
      .rx_request_ready(rx_request_ready),
      .rx_request      (rx_request),
      .rx_answer_valid (rx_answer_valid),
      .rx_answer_ready (rx_answer_ready),
      .rx_answer       (rx_answer),
      .answers_stored  (answers_stored),
      .count_good      (count_good),
      .count_drop      (count_drop),
      .drop_reason     (drop_reason)
  );

  // ---------------------------------------------------------------------------
  // Counter registers
  // ---------------------------------------------------------------------------

  logic [CNT_PKT_NUM-1:0] count_event;

  always_comb begin
    count_event                 = '0;
    count_event[CntTxFrames]    = frame_sent;
    count_event[CntTxAckFrames] = frame_sent && frame_lane == 2'd0;
    count_event[CntTxRtxFrames] = frame_sent && frame_lane == 2'd1;
    count_event[CntRxFrames]    = frame_seen;
    count_event[CntRxGood]      = count_good;
    for (int reason = 0; reason < DropReasons; reason++) begin
      count_event[CntRxDropBase+reason] = count_drop && drop_reason == 4'(reason);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      for (int index = 0; index < CNT_PKT_NUM; index++) begin
        if (count_event[index]) begin
          counters[index] <= counters[index] + 1'b1;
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
  if (CntRxDropBase + DropReasons > CNT_PKT_NUM) begin : g_bad_counters
    $error("nr_pkt counter block too small");
  end

  // A reset already low when simulation starts gives the flops no edge, so
  // the internal descriptor valid is checked from the second edge of reset
  // This flag watches the reset itself, so it starts from a declared value
  /* verilator lint_off PROCASSINIT */
  bit reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= !rst_n;
  /* verilator lint_on PROCASSINIT */

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_rx_tready && !m_axis_tx_tvalid)
  else $error("nr_pkt MAC port active in reset");

  no_descriptor_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !rx_request_valid && !rx_answer_valid)
  else $error("nr_pkt descriptor offered in reset");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
