// =============================================================================
// nr_pkt_tx_hdr.sv
// Transmit lane arbitration and header build
// =============================================================================

module nr_pkt_tx_hdr
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type tx_desc_t = nr_tx_desc_t,
    parameter type tx_hdr_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the local MAC is used here
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t csr,
    // verilator lint_on UNUSEDSIGNAL

    // Lanes: 0 ACK/NAK, 1 retransmission, 2 response, 3 request
    input  logic     [3:0] desc_valid,
    output logic     [3:0] desc_ready,
    input  tx_desc_t [3:0] desc,

    // Path slice lookup
    output logic     lookup_valid,
    input  logic     lookup_ready,
    output nr_slot_t lookup_slot,
    input  nr_path_t lookup_path,
    input  nr_qpn_t  lookup_dest_qpn,
    input  nr_lqpn_t lookup_local_qpn,
    input  logic     lookup_migrated,

    input logic [ Cfg.num_gids-1:0][15:0][7:0] gid,
    input logic [Cfg.num_pkeys-1:0][15:0]      pkey,

    // Payload fetch order, one entry per packet with payload
    output logic       fetch_valid,
    output logic [1:0] fetch_lane,
    output logic [6:0] fetch_beats,

    // Built headers, and the beats the assembler still owes
    output logic          hdr_valid,
    input  logic          hdr_pop,
    output tx_hdr_t       hdr,
    input  logic    [6:0] assembly_remaining
);

  localparam int unsigned Waiting = 2;
  localparam int unsigned LookaheadBeats = 8;
  localparam int unsigned GidIndexWidth = $clog2(Cfg.num_gids);
  localparam int unsigned PkeyIndexWidth = $clog2(Cfg.num_pkeys);
  localparam logic [15:0] SportBase = 16'hc000;
  localparam logic [15:0] Ipv4FlagsDf = 16'h4000;
  localparam logic [18:0] Ipv4FixedSum = 19'h4500 + 19'(Ipv4FlagsDf) + 19'(IP_PROTO_UDP);
  localparam int unsigned EstimateSlack = 106 + ICRC_LEN + 3 + 63;

  localparam int unsigned LaneAck = 0;
  localparam int unsigned LaneRtx = 1;
  localparam int unsigned LaneRsp = 2;
  localparam int unsigned LaneReq = 3;

  // ---------------------------------------------------------------------------
  // Lane arbitration
  // ---------------------------------------------------------------------------

  // At most two packets wait between the arbiter and the assembler, and a
  // new one is taken only when fewer than LookaheadBeats beats are owed.
  // That hides the header pipeline without queueing large frames ahead of
  // a retransmission.
  logic     [1:0] waiting_q;
  logic     [7:0] waiting_beats_q;
  logic     [8:0] owed_beats;
  logic           can_issue;
  logic           issue;
  logic     [1:0] shared_grant;
  logic           shared_index;
  logic     [3:0] grant;
  logic     [1:0] grant_lane;
  tx_desc_t       chosen;
  logic     [7:0] chosen_estimate;
  logic     [7:0] popped_estimate;

  assign owed_beats = 9'(waiting_beats_q) + 9'(assembly_remaining);
  assign can_issue  = waiting_q < 2'(Waiting) && owed_beats <= 9'(LookaheadBeats);

  nr_rr_arb #(
      .Width(2)
  ) u_shared_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (desc_valid[LaneReq:LaneRsp]),
      .advance    (issue && !desc_valid[LaneAck] && !desc_valid[LaneRtx]),
      .grant      (shared_grant),
      .grant_index(shared_index)
  );

  always_comb begin
    grant = '0;
    if (desc_valid[LaneAck]) begin
      grant[LaneAck] = 1'b1;
    end else if (desc_valid[LaneRtx]) begin
      grant[LaneRtx] = 1'b1;
    end else begin
      grant[LaneReq:LaneRsp] = shared_grant;
    end
  end

  always_comb begin
    grant_lane = 2'(LaneAck);
    if (!desc_valid[LaneAck]) begin
      grant_lane = desc_valid[LaneRtx] ? 2'(LaneRtx) : (shared_index ? 2'(LaneReq) : 2'(LaneRsp));
    end
  end

  assign issue           = can_issue && lookup_ready && desc_valid != '0;
  assign desc_ready      = issue ? grant : '0;
  assign chosen          = desc[grant_lane];
  assign chosen_estimate = 8'((32'(chosen.pay_len) + EstimateSlack) >> 6);

  assign lookup_valid    = issue;
  assign lookup_slot     = chosen.slot;

  assign fetch_valid     = issue && chosen.pay_len != '0;
  assign fetch_lane      = grant_lane;
  assign fetch_beats     = 7'((chosen.pay_len + 13'd63) >> 6);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q       <= '0;
      waiting_beats_q <= '0;
    end else begin
      waiting_q <= waiting_q + 2'(issue) - 2'(hdr_pop);
      waiting_beats_q <= waiting_beats_q + (issue ? chosen_estimate : 8'd0) -
          (hdr_pop ? popped_estimate : 8'd0);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: slice read
  // ---------------------------------------------------------------------------

  logic           s1_valid_q;
  tx_desc_t       s1_desc_q;
  logic     [1:0] s1_lane_q;
  logic     [7:0] s1_estimate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_desc_q     <= chosen;
      s1_lane_q     <= grant_lane;
      s1_estimate_q <= chosen_estimate;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: slice data
  // ---------------------------------------------------------------------------

  logic           s2_valid_q;
  tx_desc_t       s2_desc_q;
  logic     [1:0] s2_lane_q;
  logic     [7:0] s2_estimate_q;
  nr_path_t       s2_path_q;
  nr_qpn_t        s2_dest_qpn_q;
  nr_lqpn_t       s2_local_qpn_q;
  logic           s2_migrated_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_desc_q      <= s1_desc_q;
      s2_lane_q      <= s1_lane_q;
      s2_estimate_q  <= s1_estimate_q;
      s2_path_q      <= lookup_path;
      s2_dest_qpn_q  <= lookup_dest_qpn;
      s2_local_qpn_q <= lookup_local_qpn;
      s2_migrated_q  <= lookup_migrated;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: tables, opcode and UDP length
  // ---------------------------------------------------------------------------

  logic        ext_known;
  logic        ext_reth;
  logic        ext_imm;
  logic        ext_aeth;
  logic        ext_atomic;
  logic        ext_atomic_ack;
  logic [ 4:0] ext_len;
  logic [23:0] qpn_mix;

  nr_pkt_ext u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .opcode        (s2_desc_q.opcode),
      .known         (ext_known),
      .has_reth      (ext_reth),
      .has_imm       (ext_imm),
      .has_aeth      (ext_aeth),
      .has_atomic    (ext_atomic),
      .has_atomic_ack(ext_atomic_ack),
      .ext_len       (ext_len)
  );

  assign qpn_mix = {8'd0, s2_local_qpn_q} ^ s2_dest_qpn_q;

  logic                 s3_valid_q;
  tx_desc_t             s3_desc_q;
  logic     [ 1:0]      s3_lane_q;
  logic     [ 7:0]      s3_estimate_q;
  nr_path_t             s3_path_q;
  nr_qpn_t              s3_dest_qpn_q;
  logic                 s3_migrated_q;
  logic     [15:0][7:0] s3_sgid_q;
  logic     [15:0]      s3_pkey_q;
  logic                 s3_reth_q;
  logic                 s3_imm_q;
  logic                 s3_aeth_q;
  logic                 s3_atomic_q;
  logic                 s3_atomic_ack_q;
  logic     [ 4:0]      s3_ext_len_q;
  logic     [15:0]      s3_udp_len_q;
  logic     [ 1:0]      s3_pad_q;
  logic     [15:0]      s3_sport_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  // The UDP length is the padded payload plus 24 header bytes and the
  // extension headers. Both constants are multiples of four, so one add and
  // a mask give it.
  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_desc_q       <= s2_desc_q;
      s3_lane_q       <= s2_lane_q;
      s3_estimate_q   <= s2_estimate_q;
      s3_path_q       <= s2_path_q;
      s3_dest_qpn_q   <= s2_dest_qpn_q;
      s3_migrated_q   <= s2_migrated_q;
      s3_sgid_q       <= gid[s2_path_q.sgid_index[GidIndexWidth-1:0]];
      s3_pkey_q       <= pkey[s2_path_q.pkey_index[PkeyIndexWidth-1:0]];
      s3_reth_q       <= ext_reth;
      s3_imm_q        <= ext_imm;
      s3_aeth_q       <= ext_aeth;
      s3_atomic_q     <= ext_atomic;
      s3_atomic_ack_q <= ext_atomic_ack;
      s3_ext_len_q    <= ext_len;
      s3_udp_len_q    <= (16'(s2_desc_q.pay_len) + 16'(ext_len) + 16'd27) & ~16'd3;
      s3_pad_q        <= 2'(-s2_desc_q.pay_len);
      s3_sport_q      <= SportBase | 16'(qpn_mix[13:0] ^ 14'(qpn_mix[23:14]));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: layout and lengths
  // ---------------------------------------------------------------------------

  logic       is_ipv4;
  logic [6:0] base_len;

  assign is_ipv4 = s3_sgid_q[9:0] == '0 && s3_sgid_q[10] == 8'hff && s3_sgid_q[11] == 8'hff;

  always_comb begin
    base_len = 7'(ETH_HDR_LEN + UDP_HDR_LEN + BTH_LEN);
    base_len = base_len + (s3_path_q.vlan_valid ? 7'(VLAN_TAG_LEN) : 7'd0);
    base_len = base_len + (is_ipv4 ? 7'(IPV4_HDR_LEN) : 7'(IPV6_HDR_LEN));
  end

  logic                 s4_valid_q;
  // The slot and the path fields kept for other units are not sent
  // verilator lint_off UNUSEDSIGNAL
  tx_desc_t             s4_desc_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [ 1:0]      s4_lane_q;
  logic     [ 7:0]      s4_estimate_q;
  // The last stage reads the path fields that go into the header bytes only
  // verilator lint_off UNUSEDSIGNAL
  nr_path_t             s4_path_q;
  // verilator lint_on UNUSEDSIGNAL
  nr_qpn_t              s4_dest_qpn_q;
  logic                 s4_migrated_q;
  logic     [15:0][7:0] s4_sgid_q;
  logic     [15:0]      s4_pkey_q;
  logic                 s4_reth_q;
  logic                 s4_imm_q;
  logic                 s4_aeth_q;
  logic                 s4_atomic_q;
  logic                 s4_atomic_ack_q;
  logic     [15:0]      s4_udp_len_q;
  logic     [ 1:0]      s4_pad_q;
  logic     [15:0]      s4_sport_q;
  logic                 s4_ipv4_q;
  logic     [ 6:0]      s4_hdr_len_q;
  logic     [12:0]      s4_data_len_q;
  logic     [15:0]      s4_ip_len_q;
  logic     [17:0]      s4_addr_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  // The data length (everything before the ICRC) is the UDP length plus the
  // Ethernet and IP headers, less the four ICRC bytes.
  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_desc_q <= s3_desc_q;
      s4_lane_q <= s3_lane_q;
      s4_estimate_q <= s3_estimate_q;
      s4_path_q <= s3_path_q;
      s4_dest_qpn_q <= s3_dest_qpn_q;
      s4_migrated_q <= s3_migrated_q;
      s4_sgid_q <= s3_sgid_q;
      s4_pkey_q <= s3_pkey_q;
      s4_reth_q <= s3_reth_q;
      s4_imm_q <= s3_imm_q;
      s4_aeth_q <= s3_aeth_q;
      s4_atomic_q <= s3_atomic_q;
      s4_atomic_ack_q <= s3_atomic_ack_q;
      s4_udp_len_q <= s3_udp_len_q;
      s4_pad_q <= s3_pad_q;
      s4_sport_q <= s3_sport_q;
      s4_ipv4_q <= is_ipv4;
      s4_hdr_len_q <= base_len + 7'(s3_ext_len_q);
      s4_data_len_q <= 13'(s3_udp_len_q) + 13'(base_len) - 13'(UDP_HDR_LEN + BTH_LEN + ICRC_LEN);
      s4_ip_len_q <= s3_udp_len_q + (is_ipv4 ? 16'(IPV4_HDR_LEN) : 16'd0);
      s4_addr_sum_q   <= 18'({s3_sgid_q[12], s3_sgid_q[13]}) + 18'({s3_sgid_q[14], s3_sgid_q[15]}) +
          18'({s3_path_q.dgid[12], s3_path_q.dgid[13]}) +
          18'({s3_path_q.dgid[14], s3_path_q.dgid[15]});
    end
  end

  // ---------------------------------------------------------------------------
  // Header bytes
  // ---------------------------------------------------------------------------

  typedef logic [ETH_HDR_LEN+VLAN_TAG_LEN-1:0][7:0] eth_bytes_t;
  typedef logic [IPV4_HDR_LEN-1:0][7:0] ipv4_bytes_t;
  typedef logic [IPV6_HDR_LEN-1:0][7:0] ipv6_bytes_t;
  typedef logic [127-ETH_HDR_LEN:0][7:0] l3_bytes_t;
  typedef logic [UDP_HDR_LEN+BTH_LEN+ATOMIC_ETH_LEN-1:0][7:0] transport_bytes_t;
  typedef logic [127:0][7:0] header_bytes_t;

  nr_bth_t                      bth;
  nr_reth_t                     reth;
  nr_aeth_t                     aeth;
  nr_atomic_eth_t               atomic_eth;
  eth_bytes_t                   eth;
  ipv4_bytes_t                  ipv4_bytes;
  ipv6_bytes_t                  ipv6_bytes;
  transport_bytes_t             transport;
  logic             [27:0][7:0] ext;
  l3_bytes_t                    l3_bytes;
  header_bytes_t                header_bytes;
  logic             [15:0]      ethertype;

  always_comb begin
    bth = '0;
    bth.opcode = s4_desc_q.opcode;
    bth.se = s4_desc_q.se;
    bth.mig = s4_migrated_q;
    bth.pad_count = s4_pad_q;
    bth.tver = BTH_TVER;
    bth.pkey = s4_pkey_q;
    bth.dest_qp = s4_dest_qpn_q;
    bth.ack_req = s4_desc_q.ack_req;
    bth.psn = s4_desc_q.psn;

    reth = '{va: s4_desc_q.va, rkey: s4_desc_q.rkey, dma_len: s4_desc_q.dma_len};
    aeth = '{syndrome: s4_desc_q.syndrome, msn: s4_desc_q.msn};
    atomic_eth = '{
        va: s4_desc_q.va,
        rkey: s4_desc_q.rkey,
        swap_add: s4_desc_q.swap_add,
        compare: s4_desc_q.compare
    };
  end

  // Extension headers
  always_comb begin
    ext = '0;
    if (s4_atomic_q) begin
      ext = {<<8{atomic_eth}};
    end else if (s4_aeth_q) begin
      ext[3:0] = {<<8{aeth}};
      if (s4_atomic_ack_q) begin
        ext[11:4] = {<<8{s4_desc_q.swap_add}};
      end
    end else if (s4_reth_q) begin
      ext[15:0] = {<<8{reth}};
      if (s4_imm_q) begin
        ext[19:16] = s4_desc_q.imm;
      end
    end else if (s4_imm_q) begin
      ext[3:0] = s4_desc_q.imm;
    end
  end

  // UDP, BTH and extensions
  always_comb begin
    transport        = '0;
    transport[1:0]   = {<<8{s4_sport_q}};
    transport[3:2]   = {<<8{UDP_PORT_ROCEV2}};
    transport[5:4]   = {<<8{s4_udp_len_q}};
    transport[19:8]  = {<<8{bth}};
    transport[47:20] = ext;
  end

  // Ethernet with the optional tag
  always_comb begin
    ethertype = s4_ipv4_q ? ETHERTYPE_IPV4 : ETHERTYPE_IPV6;
    eth       = '0;
    for (int index = 0; index < 6; index++) begin
      eth[index]   = s4_path_q.dmac[index];
      eth[6+index] = csr.local_mac[8*(5-index)+:8];
    end
    if (s4_path_q.vlan_valid) begin
      eth[13:12] = {<<8{ETHERTYPE_VLAN}};
      eth[15:14] = {<<8{{s4_path_q.vlan_pcp, 1'b0, s4_path_q.vlan_id}}};
      eth[17:16] = {<<8{ethertype}};
    end else begin
      eth[13:12] = {<<8{ethertype}};
    end
  end

  // IPv4 leaves its checksum zero here, and the assembler inserts it.
  always_comb begin
    ipv4_bytes        = '0;
    ipv4_bytes[0]     = 8'h45;
    ipv4_bytes[1]     = s4_path_q.tclass;
    ipv4_bytes[3:2]   = {<<8{s4_ip_len_q}};
    ipv4_bytes[7:6]   = {<<8{Ipv4FlagsDf}};
    ipv4_bytes[8]     = s4_path_q.hop_limit;
    ipv4_bytes[9]     = IP_PROTO_UDP;
    ipv4_bytes[15:12] = s4_sgid_q[15:12];
    ipv4_bytes[19:16] = s4_path_q.dgid[15:12];

    ipv6_bytes        = '0;
    ipv6_bytes[3:0]   = {<<8{{4'd6, s4_path_q.tclass, s4_path_q.flow_label}}};
    ipv6_bytes[5:4]   = {<<8{s4_ip_len_q}};
    ipv6_bytes[6]     = IP_PROTO_UDP;
    ipv6_bytes[7]     = s4_path_q.hop_limit;
    ipv6_bytes[23:8]  = s4_sgid_q;
    ipv6_bytes[39:24] = s4_path_q.dgid;
  end

  // Layout by IP version, then by tag
  always_comb begin
    l3_bytes = '0;
    if (s4_ipv4_q) begin
      l3_bytes[IPV4_HDR_LEN-1:0] = ipv4_bytes;
      l3_bytes[IPV4_HDR_LEN+:48] = transport;
    end else begin
      l3_bytes[IPV6_HDR_LEN-1:0] = ipv6_bytes;
      l3_bytes[IPV6_HDR_LEN+:48] = transport;
    end

    header_bytes = '0;
    if (s4_path_q.vlan_valid) begin
      header_bytes[ETH_HDR_LEN+VLAN_TAG_LEN-1:0] = eth;
      header_bytes[127:ETH_HDR_LEN+VLAN_TAG_LEN] = l3_bytes[127-ETH_HDR_LEN-VLAN_TAG_LEN:0];
    end else begin
      header_bytes[ETH_HDR_LEN-1:0] = eth[ETH_HDR_LEN-1:0];
      header_bytes[127:ETH_HDR_LEN] = l3_bytes[127-ETH_HDR_LEN:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Header queue
  // ---------------------------------------------------------------------------

  tx_hdr_t entry;

  always_comb begin
    entry = '0;
    entry.lane = s4_lane_q;
    entry.vlan = s4_path_q.vlan_valid;
    entry.ipv4 = s4_ipv4_q;
    entry.hdr_len = s4_hdr_len_q;
    entry.pay_len = s4_desc_q.pay_len;
    entry.pay_beats = 7'((s4_desc_q.pay_len + 13'd63) >> 6);
    entry.last_beat = 7'((s4_data_len_q + 13'd3) >> 6);
    entry.crc_beat = 7'((s4_data_len_q - 13'd1) >> 6);
    entry.crc_tail = 6'(-s4_data_len_q);
    entry.icrc_offset = s4_data_len_q[5:0];
    entry.last_keep = 6'(s4_data_len_q + 13'(ICRC_LEN));
    entry.csum_sum    = 19'(s4_addr_sum_q) + 19'(s4_ip_len_q) +
        19'({s4_path_q.hop_limit, s4_path_q.tclass}) + Ipv4FixedSum;
    entry.est_beats = s4_estimate_q;
    entry.bytes = header_bytes;
  end

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (tx_hdr_t),
      .Depth(Waiting)
  ) u_hdr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s4_valid_q),
      .push_ready(),
      .push_data (entry),
      .pop_valid (hdr_valid),
      .pop_ready (hdr_pop),
      .pop_data  (hdr),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign popped_estimate = hdr.est_beats;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  waiting_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waiting_q <= 2'(Waiting))
  else $error("nr_pkt_tx_hdr more than %0d packets waiting", Waiting);

  pop_with_entry :
  assert property (@(posedge clk) disable iff (!rst_n) hdr_pop |-> hdr_valid)
  else $error("nr_pkt_tx_hdr pop without a header");

  known_opcode :
  assert property (@(posedge clk) disable iff (!rst_n) s2_valid_q |-> ext_known)
  else $error("nr_pkt_tx_hdr unknown opcode %h", s2_desc_q.opcode);

  payload_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> chosen.pay_len <= 13'd4096)
  else $error("nr_pkt_tx_hdr payload over 4096 bytes");

  ack_lane_no_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid[LaneAck] |-> desc[LaneAck].pay_len == '0)
  else $error("nr_pkt_tx_hdr ACK lane descriptor with payload");

  for (genvar lane = 0; lane < 4; lane++) begin : g_lane_stable
    desc_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[lane] && !desc_ready[lane] |=> desc_valid[lane] && $stable(
        desc[lane]
    ))
    else $error("nr_pkt_tx_hdr lane %0d descriptor changed before acceptance", lane);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
