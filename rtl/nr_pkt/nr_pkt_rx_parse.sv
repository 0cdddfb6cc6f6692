// =============================================================================
// nr_pkt_rx_parse.sv
// Receive header parse and filters
// =============================================================================

module nr_pkt_rx_parse
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rx_hdr_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Only the local MAC is used here
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t                               csr,
    // verilator lint_on UNUSEDSIGNAL
    input logic    [Cfg.num_gids-1:0][15:0][7:0] gid,
    input logic    [Cfg.num_gids-1:0]            gid_valid,

    input  logic [ DATA_W-1:0] s_axis_rx_tdata,
    input  logic [BYTES_W-1:0] s_axis_rx_tkeep,
    input  logic               s_axis_rx_tlast,
    input  logic               s_axis_rx_tuser,
    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,

    // Frame beats for the RX buffer, a fixed delay behind the parse
    output logic              store_valid,
    output logic              store_sop,
    output logic              store_last,
    output logic [DATA_W-1:0] store_data,

    // Payload placement of each frame
    output logic       param_valid,
    input  logic       param_pop,
    output logic       param_enable,
    output logic [6:0] param_hdr_len,
    output logic [6:0] param_pay_beats,
    output logic       param_answer,

    // Parsed headers and the end-of-frame checks, one of each per frame
    output logic    hdr_valid,
    input  logic    hdr_pop,
    output rx_hdr_t hdr,
    output logic    end_valid,
    input  logic    end_pop,
    output logic    end_bad,
    output logic    end_truncated,
    output logic    end_icrc_ok,

    output logic frame_seen
);

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned StoreDelay = 4;
  localparam int unsigned HdrDepth = 8;
  localparam int unsigned ParamDepth = 4;
  localparam logic [6:0] IndexLimit = 7'h7f;
  localparam int unsigned GidIndexWidth = $clog2(Cfg.num_gids);

  typedef logic [2*BeatBytes-1:0][7:0] pair_bytes_t;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  // tready is a flop that rises after reset and stays high
  logic               ready_q;
  logic               in_valid_q;
  logic [ DATA_W-1:0] in_data_q;
  logic [BYTES_W-1:0] in_keep_q;
  logic               in_last_q;
  logic               in_user_q;
  logic               expect_sop_q;
  logic               in_sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q      <= 1'b0;
      in_valid_q   <= 1'b0;
      in_last_q    <= 1'b0;
      in_user_q    <= 1'b0;
      expect_sop_q <= 1'b1;
    end else begin
      ready_q    <= 1'b1;
      in_valid_q <= s_axis_rx_tvalid && ready_q;
      if (in_valid_q) begin
        expect_sop_q <= in_last_q;
      end
      if (s_axis_rx_tvalid && ready_q) begin
        in_last_q <= s_axis_rx_tlast;
        in_user_q <= s_axis_rx_tuser;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_rx_tvalid && ready_q) begin
      in_data_q <= s_axis_rx_tdata;
      in_keep_q <= s_axis_rx_tkeep;
    end
  end

  assign s_axis_rx_tready = ready_q;
  assign in_sop           = in_valid_q && expect_sop_q;

  // ---------------------------------------------------------------------------
  // Stage F: frame layout from the first beat
  // ---------------------------------------------------------------------------

  // Only the EtherTypes and the IP length fields are read at the first beat
  // verilator lint_off UNUSEDSIGNAL
  pair_bytes_t        in_bytes;
  // verilator lint_on UNUSEDSIGNAL
  logic               sop_vlan;
  logic        [15:0] sop_ethertype;
  logic               sop_ipv4;
  logic               sop_ipv6;
  logic        [15:0] sop_ip_length;
  logic        [16:0] sop_last_byte;

  assign in_bytes = pair_bytes_t'({DATA_W'(0), in_data_q});

  // The frame's last IP byte sits at ip_start + length - 1 (IPv4 total
  // length) or ip_start + 40 + length - 1 (IPv6 payload length).
  always_comb begin
    sop_vlan      = {in_bytes[12], in_bytes[13]} == ETHERTYPE_VLAN;
    sop_ethertype = sop_vlan ? {in_bytes[16], in_bytes[17]} : {in_bytes[12], in_bytes[13]};
    sop_ipv4      = sop_ethertype == ETHERTYPE_IPV4;
    sop_ipv6      = sop_ethertype == ETHERTYPE_IPV6;
    if (sop_vlan) begin
      sop_ip_length = sop_ipv4 ? {in_bytes[20], in_bytes[21]} : {in_bytes[22], in_bytes[23]};
    end else begin
      sop_ip_length = sop_ipv4 ? {in_bytes[16], in_bytes[17]} : {in_bytes[18], in_bytes[19]};
    end
    sop_last_byte = 17'(sop_ip_length) + 17'(sop_vlan ? ETH_HDR_LEN + VLAN_TAG_LEN - 1 :
        ETH_HDR_LEN - 1) + (sop_ipv4 ? 17'd0 : 17'(IPV6_HDR_LEN));
  end

  logic               f_valid_q;
  logic               f_sop_q;
  logic               f_last_q;
  logic               f_user_q;
  logic [ DATA_W-1:0] f_data_q;
  logic [BYTES_W-1:0] f_keep_q;
  logic [        6:0] f_index_q;
  logic               frame_vlan_q;
  logic               frame_ipv4_q;
  logic               frame_ipv6_q;
  logic [       16:0] frame_last_byte_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_q         <= 1'b0;
      f_sop_q           <= 1'b0;
      f_last_q          <= 1'b0;
      f_user_q          <= 1'b0;
      f_index_q         <= '0;
      frame_vlan_q      <= 1'b0;
      frame_ipv4_q      <= 1'b0;
      frame_ipv6_q      <= 1'b0;
      frame_last_byte_q <= '0;
    end else begin
      f_valid_q <= in_valid_q;
      if (in_valid_q) begin
        f_sop_q  <= in_sop;
        f_last_q <= in_last_q;
        f_user_q <= in_user_q;
        if (in_sop) begin
          f_index_q <= '0;
        end else if (f_index_q != IndexLimit) begin
          f_index_q <= f_index_q + 7'd1;
        end
      end
      if (in_sop) begin
        frame_vlan_q      <= sop_vlan;
        frame_ipv4_q      <= sop_ipv4;
        frame_ipv6_q      <= sop_ipv6;
        frame_last_byte_q <= sop_last_byte;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      f_data_q <= in_data_q;
      f_keep_q <= in_keep_q;
    end
  end

  assign frame_seen = f_valid_q && f_sop_q;

  // ---------------------------------------------------------------------------
  // ICRC check and end of frame
  // ---------------------------------------------------------------------------

  nr_pkt_rx_icrc u_icrc (
      .clk            (clk),
      .rst_n          (rst_n),
      .f_valid        (f_valid_q),
      .f_sop          (f_sop_q),
      .f_last         (f_last_q),
      .f_user         (f_user_q),
      .f_data         (f_data_q),
      .f_keep         (f_keep_q),
      .f_index        (f_index_q),
      .frame_vlan     (frame_vlan_q),
      .frame_ipv4     (frame_ipv4_q),
      .frame_last_byte(frame_last_byte_q),
      .end_valid      (end_valid),
      .end_pop        (end_pop),
      .end_bad        (end_bad),
      .end_truncated  (end_truncated),
      .end_icrc_ok    (end_icrc_ok)
  );

  // ---------------------------------------------------------------------------
  // Header capture
  // ---------------------------------------------------------------------------

  logic        [DATA_W-1:0] first_beat_q;
  logic                     capture;
  logic                     p0_valid_q;
  pair_bytes_t              p0_bytes_q;
  logic                     p0_vlan_q;
  logic                     p0_ipv4_q;
  logic                     p0_ipv6_q;
  logic        [      16:0] p0_last_byte_q;

  assign capture = f_valid_q && (f_index_q == 7'd1 || (f_sop_q && f_last_q));

  always_ff @(posedge clk) begin
    if (f_valid_q && f_sop_q) begin
      first_beat_q <= f_data_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      p0_bytes_q     <= f_sop_q ? pair_bytes_t'({DATA_W'(0), f_data_q}) :
          pair_bytes_t'({f_data_q, first_beat_q});
      p0_vlan_q <= frame_vlan_q;
      p0_ipv4_q <= frame_ipv4_q;
      p0_ipv6_q <= frame_ipv6_q;
      p0_last_byte_q <= frame_last_byte_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Parse stage 1: field extraction
  // ---------------------------------------------------------------------------

  logic    [IPV6_HDR_LEN-1:0][7:0] ip_bytes;
  // The UDP source port and checksum are not checked
  // verilator lint_off UNUSEDSIGNAL
  logic    [            47:0][7:0] transport_bytes;
  // verilator lint_on UNUSEDSIGNAL
  logic    [            15:0][7:0] src_ip;
  logic    [            15:0][7:0] dst_ip;
  logic                            mac_ok;
  logic                            ip_ok;
  nr_bth_t                         bth;

  always_comb begin
    ip_bytes = p0_vlan_q ? p0_bytes_q[ETH_HDR_LEN+VLAN_TAG_LEN+:IPV6_HDR_LEN] :
        p0_bytes_q[ETH_HDR_LEN+:IPV6_HDR_LEN];
    case ({
      p0_vlan_q, p0_ipv4_q
    })
      2'b00:   transport_bytes = p0_bytes_q[ETH_HDR_LEN+IPV6_HDR_LEN+:48];
      2'b01:   transport_bytes = p0_bytes_q[ETH_HDR_LEN+IPV4_HDR_LEN+:48];
      2'b10:   transport_bytes = p0_bytes_q[ETH_HDR_LEN+VLAN_TAG_LEN+IPV6_HDR_LEN+:48];
      default: transport_bytes = p0_bytes_q[ETH_HDR_LEN+VLAN_TAG_LEN+IPV4_HDR_LEN+:48];
    endcase

    mac_ok = 1'b1;
    for (int index = 0; index < 6; index++) begin
      if (p0_bytes_q[index] != csr.local_mac[8*(5-index)+:8]) begin
        mac_ok = 1'b0;
      end
    end

    if (p0_ipv4_q) begin
      ip_ok = ip_bytes[0] == 8'h45 && ip_bytes[9] == IP_PROTO_UDP && ip_bytes[6][5:0] == '0 &&
          ip_bytes[7] == '0;
    end else begin
      ip_ok = p0_ipv6_q && ip_bytes[0][7:4] == 4'd6 && ip_bytes[6] == IP_PROTO_UDP;
    end

    // IPv4 addresses take the mapped form ::ffff:a.b.c.d
    if (p0_ipv4_q) begin
      src_ip        = '0;
      dst_ip        = '0;
      src_ip[11:10] = '1;
      dst_ip[11:10] = '1;
      src_ip[15:12] = ip_bytes[15:12];
      dst_ip[15:12] = ip_bytes[19:16];
    end else begin
      src_ip = ip_bytes[23:8];
      dst_ip = ip_bytes[39:24];
    end

    bth = {<<8{transport_bytes[19:8]}};
  end

  logic                 p1_valid_q;
  logic                 p1_mac_ok_q;
  logic                 p1_ip_ok_q;
  logic                 p1_vlan_q;
  logic                 p1_ipv4_q;
  logic    [16:0]       p1_last_byte_q;
  logic    [15:0]       p1_udp_port_q;
  logic    [15:0]       p1_udp_len_q;
  nr_bth_t              p1_bth_q;
  logic    [27:0][ 7:0] p1_ext_q;
  logic    [15:0][ 7:0] p1_src_ip_q;
  logic    [15:0][ 7:0] p1_dst_ip_q;
  logic    [ 4:0][16:0] p1_csum_pairs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid_q) begin
      p1_mac_ok_q    <= mac_ok;
      p1_ip_ok_q     <= ip_ok;
      p1_vlan_q      <= p0_vlan_q;
      p1_ipv4_q      <= p0_ipv4_q;
      p1_last_byte_q <= p0_last_byte_q;
      p1_udp_port_q  <= {transport_bytes[2], transport_bytes[3]};
      p1_udp_len_q   <= {transport_bytes[4], transport_bytes[5]};
      p1_bth_q       <= bth;
      p1_ext_q       <= transport_bytes[47:20];
      p1_src_ip_q    <= src_ip;
      p1_dst_ip_q    <= dst_ip;
      for (int pair = 0; pair < 5; pair++) begin
        p1_csum_pairs_q[pair] <= 17'({ip_bytes[4*pair], ip_bytes[4*pair+1]}) +
            17'({ip_bytes[4*pair+2], ip_bytes[4*pair+3]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parse stage 2: opcode, GID match, checksum sum
  // ---------------------------------------------------------------------------

  logic                    ext_known;
  logic [             4:0] ext_len;
  logic [             6:0] base_len;
  logic [Cfg.num_gids-1:0] gid_match;

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_pkt_ext u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .opcode        (p1_bth_q.opcode),
      .known         (ext_known),
      .has_reth      (),
      .has_imm       (),
      .has_aeth      (),
      .has_atomic    (),
      .has_atomic_ack(),
      .ext_len       (ext_len)
  );
  // verilator lint_on PINCONNECTEMPTY

  always_comb begin
    base_len = 7'(ETH_HDR_LEN + UDP_HDR_LEN + BTH_LEN);
    base_len = base_len + (p1_vlan_q ? 7'(VLAN_TAG_LEN) : 7'd0);
    base_len = base_len + (p1_ipv4_q ? 7'(IPV4_HDR_LEN) : 7'(IPV6_HDR_LEN));
    for (int entry = 0; entry < Cfg.num_gids; entry++) begin
      gid_match[entry] = gid_valid[entry] && gid[entry] == p1_dst_ip_q;
    end
  end

  logic                            p2_valid_q;
  logic                            p2_mac_ok_q;
  logic                            p2_ip_ok_q;
  logic                            p2_udp_ok_q;
  logic                            p2_bth_ok_q;
  logic                            p2_ipv4_q;
  logic    [            16:0]      p2_last_byte_q;
  logic    [            16:0]      p2_udp_expect_q;
  logic    [            15:0]      p2_udp_len_q;
  logic    [             6:0]      p2_hdr_len_q;
  logic    [             7:0]      p2_need_q;
  nr_bth_t                         p2_bth_q;
  logic    [            27:0][7:0] p2_ext_q;
  logic    [            15:0][7:0] p2_src_ip_q;
  logic    [Cfg.num_gids-1:0]      p2_gid_match_q;
  logic    [            19:0]      p2_csum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  // need is every byte that is not payload: headers, pad and ICRC
  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_mac_ok_q <= p1_mac_ok_q;
      p2_ip_ok_q <= p1_ip_ok_q;
      p2_udp_ok_q <= p1_udp_port_q == UDP_PORT_ROCEV2;
      p2_bth_ok_q <= p1_bth_q.tver == BTH_TVER && ext_known;
      p2_ipv4_q <= p1_ipv4_q;
      p2_last_byte_q <= p1_last_byte_q;
      p2_udp_expect_q <= p1_last_byte_q + 17'd1 - 17'(base_len) + 17'(UDP_HDR_LEN + BTH_LEN);
      p2_udp_len_q <= p1_udp_len_q;
      p2_hdr_len_q <= base_len + 7'(ext_len);
      p2_need_q <= 8'(base_len) + 8'(ext_len) + 8'(ICRC_LEN) + 8'(p1_bth_q.pad_count);
      p2_bth_q <= p1_bth_q;
      p2_ext_q <= p1_ext_q;
      p2_src_ip_q <= p1_src_ip_q;
      p2_gid_match_q <= gid_match;
      p2_csum_q       <= 20'(p1_csum_pairs_q[0]) + 20'(p1_csum_pairs_q[1]) +
          20'(p1_csum_pairs_q[2]) + 20'(p1_csum_pairs_q[3]) + 20'(p1_csum_pairs_q[4]);
    end
  end

  // ---------------------------------------------------------------------------
  // Parse stage 3: lengths and verdicts
  // ---------------------------------------------------------------------------

  logic    [             16:0] pay_len;
  logic    [              6:0] pay_beats;
  logic                        len_ok;
  logic    [GidIndexWidth-1:0] gid_index;
  logic    [             16:0] csum_fold;
  rx_hdr_t                     entry;

  always_comb begin
    pay_len = p2_last_byte_q + 17'd1 - 17'(p2_need_q);
    pay_beats = 7'((p2_last_byte_q + 17'd64 - 17'(p2_need_q)) >> 6);
    len_ok    = p2_last_byte_q + 17'd1 >= 17'(p2_need_q) && pay_len <= 17'd4096 &&
        17'(p2_udp_len_q) == p2_udp_expect_q;
    gid_index = '0;
    for (int entry_index = 0; entry_index < Cfg.num_gids; entry_index++) begin
      if (p2_gid_match_q[entry_index]) begin
        gid_index = gid_index | GidIndexWidth'(entry_index);
      end
    end
    csum_fold = 17'(p2_csum_q[15:0]) + 17'(p2_csum_q[19:16]);
  end

  always_comb begin
    entry           = '0;
    entry.mac_ok    = p2_mac_ok_q;
    entry.ip_ok     = p2_ip_ok_q;
    entry.len_ok    = len_ok;
    entry.csum_ok   = !p2_ipv4_q || csum_fold == 17'h0_ffff;
    entry.gid_ok    = p2_gid_match_q != '0;
    entry.udp_ok    = p2_udp_ok_q;
    entry.bth_ok    = p2_bth_ok_q;
    entry.bth       = p2_bth_q;
    entry.ext       = p2_ext_q;
    entry.ipv6      = !p2_ipv4_q;
    entry.src_ip    = p2_src_ip_q;
    entry.gid_index = 4'(gid_index);
    entry.pay_len   = PLEN_W'(pay_len);
  end

  // A frame is stored only when nothing but the checksum, the GID match and
  // the ICRC is left to decide.
  typedef struct packed {
    logic       enable;
    logic [6:0] hdr_len;
    logic [6:0] pay_beats;
    logic       answer;
  } param_t;

  param_t                            param_entry;
  param_t                            param_head;
  logic   [  $clog2(HdrDepth+1)-1:0] hdr_count;
  logic   [$clog2(ParamDepth+1)-1:0] param_count;

  assign param_entry = '{
          enable: p2_mac_ok_q && p2_ip_ok_q && len_ok && p2_udp_ok_q && p2_bth_ok_q,
          hdr_len: p2_hdr_len_q,
          pay_beats: pay_beats,
          answer: opcode_is_answer(p2_bth_q.opcode)
      };

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (rx_hdr_t),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(p2_valid_q),
      .push_ready(),
      .push_data (entry),
      .pop_valid (hdr_valid),
      .pop_ready (hdr_pop),
      .pop_data  (hdr),
      .count     (hdr_count)
  );

  nr_fifo #(
      .T    (param_t),
      .Depth(ParamDepth)
  ) u_param_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(p2_valid_q),
      .push_ready(),
      .push_data (param_entry),
      .pop_valid (param_valid),
      .pop_ready (param_pop),
      .pop_data  (param_head),
      .count     (param_count)
  );
  // verilator lint_on PINCONNECTEMPTY

  assign param_enable    = param_head.enable;
  assign param_hdr_len   = param_head.hdr_len;
  assign param_pay_beats = param_head.pay_beats;
  assign param_answer    = param_head.answer;

  // ---------------------------------------------------------------------------
  // Store delay
  // ---------------------------------------------------------------------------

  // The buffer sees each beat StoreDelay cycles after stage F, by which time
  // the placement of its frame is known.
  logic [StoreDelay-1:0]             delay_valid_q;
  logic [StoreDelay-1:0]             delay_sop_q;
  logic [StoreDelay-1:0]             delay_last_q;
  logic [StoreDelay-1:0][DATA_W-1:0] delay_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid_q <= '0;
      delay_sop_q   <= '0;
      delay_last_q  <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[StoreDelay-2:0], f_valid_q};
      delay_sop_q   <= {delay_sop_q[StoreDelay-2:0], f_sop_q};
      delay_last_q  <= {delay_last_q[StoreDelay-2:0], f_last_q};
    end
  end

  always_ff @(posedge clk) begin
    delay_data_q <= {delay_data_q[StoreDelay-2:0], f_data_q};
  end

  assign store_valid = delay_valid_q[StoreDelay-1];
  assign store_sop   = delay_sop_q[StoreDelay-1];
  assign store_last  = delay_last_q[StoreDelay-1];
  assign store_data  = delay_data_q[StoreDelay-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  tready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(ready_q) |-> s_axis_rx_tready)
  else $error("nr_pkt_rx_parse tready dropped after reset");

  hdr_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q |-> 32'(hdr_count) < HdrDepth || hdr_pop)
  else $error("nr_pkt_rx_parse header queue overflow");

  param_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      p2_valid_q |-> 32'(param_count) < ParamDepth || param_pop)
  else $error("nr_pkt_rx_parse placement queue overflow");

  keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rx_tvalid |-> ((s_axis_rx_tkeep + 64'd1) & s_axis_rx_tkeep) == '0)
  else $error("nr_pkt_rx_parse tkeep not contiguous from byte 0");

  full_beats_before_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_rx_tvalid && !s_axis_rx_tlast |-> s_axis_rx_tkeep == '1)
  else $error("nr_pkt_rx_parse short beat before tlast");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
