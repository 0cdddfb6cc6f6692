// =============================================================================
// nr_tb_tests_checks.svh
// Path fields, migration requests, cut Reads and held ports
// =============================================================================

  // ---------------------------------------------------------------------------
  // GID tables
  // ---------------------------------------------------------------------------

  // Copy of what each engine's GID table holds. Entries 0 and 1 are the ones
  // the driver loads at setup.
  byte unsigned gid_copy  [2][16][16];
  bit           gid_valid [2][16];
  bit           gid_loaded;

  function automatic void gid_copy_setup();
    logic [15:0][7:0] value;
    if (gid_loaded) return;
    gid_loaded = 1'b1;
    for (int e = 0; e < 2; e++) begin
      for (int entry = 0; entry < 16; entry++) begin
        gid_valid[e][entry] = 1'b0;
        for (int i = 0; i < 16; i++) gid_copy[e][entry][i] = 8'h00;
      end
      for (int entry = 0; entry < 2; entry++) begin
        value = env.drivers[e].gid(e, entry == 1);
        for (int i = 0; i < 16; i++) gid_copy[e][entry][i] = value[15-i];
        gid_valid[e][entry] = 1'b1;
      end
    end
  endfunction

  function automatic bit same_gid(byte unsigned a[16], byte unsigned b[16]);
    for (int i = 0; i < 16; i++) if (a[i] != b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit gid_is_ipv4(byte unsigned gid[16]);
    for (int i = 0; i < 10; i++) if (gid[i] != 8'h00) return 1'b0;
    return gid[10] == 8'hff && gid[11] == 8'hff;
  endfunction

  // A fresh address of the family, unequal to every entry of both engines
  function automatic void random_gid(bit ipv6, output byte unsigned gid[16]);
    bit unique_value;
    do begin
      for (int i = 0; i < 16; i++) gid[i] = 8'h00;
      if (ipv6) begin
        gid[0] = 8'hfd;
        for (int i = 1; i < 16; i++) gid[i] = 8'(env.rng.next());
      end else begin
        gid[10] = 8'hff;
        gid[11] = 8'hff;
        gid[12] = 8'(env.rng.range(11, 223));
        for (int i = 13; i < 16; i++) gid[i] = 8'(env.rng.next());
      end
      unique_value = 1'b1;
      for (int e = 0; e < 2; e++) begin
        for (int entry = 0; entry < 16; entry++) begin
          if (same_gid(gid_copy[e][entry], gid)) unique_value = 1'b0;
        end
      end
    end while (!unique_value);
  endfunction

  task automatic load_gid(int engine, int entry, byte unsigned gid[16], bit valid);
    for (int w = 0; w < 4; w++) begin
      env.drivers[engine].write_reg(RegGidTable + 20'(32 * entry + 4 * w), {
                                    gid[4*w+3], gid[4*w+2], gid[4*w+1], gid[4*w]});
    end
    env.drivers[engine].write_reg(RegGidTable + 20'(32 * entry + 16), 32'(valid));
    gid_copy[engine][entry]  = gid;
    gid_valid[engine][entry] = valid;
  endtask

  // An entry of the family on the engine, drawn over the whole table. Entry
  // 0 or 1 is taken as the driver loaded it when the draw lands on the one of
  // the family, and every other entry is loaded with a fresh address.
  int gid_used[2][$];

  task automatic draw_gid_entry(int engine, bit ipv6, output int entry);
    bit taken;
    do begin
      entry = int'(env.rng.range(0, 15));
      taken = entry == (ipv6 ? 0 : 1);
      foreach (gid_used[engine][i]) if (gid_used[engine][i] == entry) taken = 1'b1;
      if (entry == (ipv6 ? 1 : 0)) taken = 1'b0;
    end while (taken);
    if (entry >= 2) begin
      byte unsigned gid[16];
      random_gid(ipv6, gid);
      load_gid(engine, entry, gid, 1'b1);
      gid_used[engine].push_back(entry);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Path lines
  // ---------------------------------------------------------------------------

  // The fields of a path line in the layout of the interface specification,
  // section 6.4
  class path_line;
    int           engine;
    logic  [47:0] dest_mac;
    bit           vlan;
    int unsigned  vlan_id;
    int unsigned  vlan_priority;
    byte unsigned dgid          [16];
    int unsigned  flow_label;
    int unsigned  traffic_class;
    int unsigned  hop_limit;
    int unsigned  sgid_index;
    int unsigned  sl;
    int unsigned  static_rate;
    int unsigned  timeout;
    int unsigned  pkey_index;

    function nr_tb_bytes_t bytes();
      nr_tb_bytes_t line;
      line = {};
      for (int i = 0; i < 36; i++) line.push_back(8'h00);
      for (int i = 0; i < 6; i++) line[i] = dest_mac[8*(5-i)+:8];
      if (vlan) begin
        line = put_bytes(line, 6, 64'h8000 | 64'(vlan_priority & 7) << 12 | 64'(vlan_id & 12'hfff),
                         2);
      end
      for (int i = 0; i < 16; i++) line[8+i] = dgid[i];
      line = put_bytes(line, 24, 64'(flow_label & 20'hfffff), 4);
      line[28] = 8'(traffic_class);
      line[29] = 8'(hop_limit);
      line[30] = 8'(sgid_index);
      line[31] = 8'(sl);
      line[32] = 8'(static_rate);
      line[33] = 8'(timeout);
      line = put_bytes(line, 34, 64'(pkey_index), 2);
      return line;
    endfunction

    function path_line copy();
      path_line other;
      other = new;
      other.engine = engine;
      other.dest_mac = dest_mac;
      other.vlan = vlan;
      other.vlan_id = vlan_id;
      other.vlan_priority = vlan_priority;
      other.dgid = dgid;
      other.flow_label = flow_label;
      other.traffic_class = traffic_class;
      other.hop_limit = hop_limit;
      other.sgid_index = sgid_index;
      other.sl = sl;
      other.static_rate = static_rate;
      other.timeout = timeout;
      other.pkey_index = pkey_index;
      return other;
    endfunction
  endclass

  // A path of engine toward the peer entry, every header field drawn from
  // the seed over its range
  function automatic path_line drawn_path(int engine, int own_entry, int peer_entry,
                                          int timeout = 14);
    path_line path;
    path = new;
    path.engine = engine;
    path.dest_mac = env.drivers[engine].mac(1 - engine);
    path.vlan = env.rng.chance(500);
    path.vlan_id = env.rng.range(1, 4094);
    path.vlan_priority = env.rng.range(0, 7);
    path.dgid = gid_copy[1-engine][peer_entry];
    path.flow_label = env.rng.range(0, 20'hfffff);
    path.traffic_class = env.rng.range(0, 255);
    path.hop_limit = env.rng.range(1, 255);
    path.sgid_index = own_entry;
    path.sl = env.rng.range(0, 15);
    path.static_rate = 0;
    path.timeout = timeout;
    path.pkey_index = 0;
    return path;
  endfunction

  // MODIFY_QP with the path lines given here in place of the driver's
  task automatic modify_paths(nr_tb_qp qp, int mask, int state, path_line primary,
                              path_line alternate, output int status);
    logic [31:0] words[$];
    logic [31:0] scalars;
    logic [31:0] limits;
    nr_tb_bytes_t line;
    scalars = {
      3'h0, 5'(qp.min_rnr_timer), 4'(qp.rnr_retry), 4'(qp.retry), 8'(qp.pmtu), 8'(state)
    };
    limits = {6'h0, 2'(qp.mig_state), 8'(qp.access), 8'(qp.max_dest_rd), 8'(qp.max_rd)};
    words = {
      32'(qp.qpn), 32'(mask), scalars, 32'(qp.dest_qpn), 32'(qp.sq_psn), 32'(qp.rq_psn), limits
    };
    line = primary.bytes();
    for (int w = 0; w < 9; w++) words.push_back(32'(get_bytes(line, 4 * w, 4)));
    if (alternate != null) line = alternate.bytes();
    for (int w = 0; w < 9; w++) words.push_back(alternate != null ? 32'(get_bytes(line, 4 * w, 4)) : 32'h0);
    env.drivers[qp.engine].cmd(CmdModifyQp, words, status);
    if (status == StatusOk) begin
      nr_ref_modify_qp(qp.engine, qp.qpn, mask, state, qp.dest_qpn, qp.retry, qp.rnr_retry,
                       qp.access, qp.max_rd, qp.max_dest_rd);
    end
  endtask

  task automatic modify_paths_ok(nr_tb_qp qp, int mask, int state, path_line primary,
                                 path_line alternate, string what);
    int status;
    modify_paths(qp, mask, state, primary, alternate, status);
    if (status != StatusOk) begin
      fail($sformatf("engine %s: MODIFY_QP %h (%s) returned status %0d",
                     engines[qp.engine].name, qp.qpn, what, status));
    end
  endtask

  // As env.connect, with the primary path of each side given
  task automatic connect_paths(nr_tb_qp qa, nr_tb_qp qb, path_line pa, path_line pb);
    qa.dest_qpn = qb.qpn;
    qb.dest_qpn = qa.qpn;
    qb.rq_psn = qa.sq_psn;
    qa.rq_psn = qb.sq_psn;
    qb.pmtu = qa.pmtu;
    qa.pkey_index = int'(pa.pkey_index);
    qb.pkey_index = int'(pb.pkey_index);
    qa.timeout = int'(pa.timeout);
    qb.timeout = int'(pb.timeout);
    qa.ipv6 = !gid_is_ipv4(gid_copy[0][pa.sgid_index]);
    qb.ipv6 = qa.ipv6;
    for (int side = 0; side < 2; side++) begin
      nr_tb_qp qp;
      qp = side == 0 ? qa : qb;
      env.drivers[side].create_qp(qp);
      env.drivers[side].to_init(qp);
      modify_paths_ok(qp,
                      AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                      AttrMaxDestRdAtomic | AttrMinRnrTimer, QpsRtr, side == 0 ? pa : pb, null,
                      "RTR");
      env.drivers[side].to_rts(qp);
    end
    $display("[test] pair %h-%h PMTU %0d %s SQ PSN %06x, SGID entries %0d and %0d", qa.qpn, qb.qpn,
             qa.mtu_bytes(), qa.ipv6 ? "IPv6" : "IPv4", qa.sq_psn, pa.sgid_index, pb.sgid_index);
  endtask

  // A QP of each engine with drawn attributes and the given paths
  task automatic path_pair(output nr_tb_qp qa, output nr_tb_qp qb, input path_line pa,
                           input path_line pb, input int max_sge, input int retry = 7,
                           input int max_rd = 0);
    int depth;
    qa = env.new_qp(0, int'(next_qpn), max_sge);
    qb = env.new_qp(1, int'(next_qpn + 16'h1000), max_sge);
    next_qpn++;
    depth = max_rd != 0 ? max_rd : int'(env.rng.range(1, 16));
    qa.retry = retry;
    qb.retry = retry;
    qa.max_rd = depth;
    qb.max_rd = depth;
    qa.max_dest_rd = int'(env.rng.range(depth, 16));
    qb.max_dest_rd = qa.max_dest_rd;
    qa.pmtu = int'(env.rng.range(1, 5));
    qa.sig_all = env.rng.chance(500);
    qb.sig_all = qa.sig_all;
    qa.sq_psn = pick_psn();
    qb.sq_psn = pick_psn();
    connect_paths(qa, qb, pa, pb);
  endtask

  // ---------------------------------------------------------------------------
  // Header log
  // ---------------------------------------------------------------------------

  // One frame with every header field that a path line sets
  class header_record;
    nr_tb_direction_e direction;
    longint unsigned  cycle;
    int unsigned      number;
    logic [47:0]      dest_mac;
    bit               vlan;
    int unsigned      vlan_id;
    int unsigned      vlan_priority;
    bit               ipv6;
    int unsigned      traffic_class;
    int unsigned      flow_label;
    int unsigned      hop_limit;
    byte unsigned     source_ip     [16];
    byte unsigned     dest_ip       [16];
    int unsigned      opcode;
    bit               mig_req;
    int unsigned      dest_qpn;
    int unsigned      psn;
    longint unsigned  va;
    int unsigned      dma_length;
  endclass

  class header_log extends nr_tb_frame_observer;
    header_record frames[$];

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      header_record record;
      int offset;
      int ether_type;
      int bth;
      if (frame.size() < 34) return;
      record = new;
      record.direction = direction;
      record.cycle = cycle;
      record.number = number;
      for (int i = 0; i < 6; i++) record.dest_mac[8*(5-i)+:8] = frame[i];
      offset = 12;
      ether_type = {frame[offset], frame[offset+1]};
      if (ether_type == 16'h8100) begin
        record.vlan = 1'b1;
        record.vlan_priority = int'(frame[offset+2][7:5]);
        record.vlan_id = {frame[offset+2][3:0], frame[offset+3]};
        offset += 4;
        ether_type = {frame[offset], frame[offset+1]};
      end
      offset += 2;
      for (int i = 0; i < 16; i++) begin
        record.source_ip[i] = 8'h00;
        record.dest_ip[i]   = 8'h00;
      end
      if (ether_type == 16'h0800) begin
        record.ipv6 = 1'b0;
        record.traffic_class = frame[offset+1];
        record.hop_limit = frame[offset+8];
        record.source_ip[10] = 8'hff;
        record.source_ip[11] = 8'hff;
        record.dest_ip[10] = 8'hff;
        record.dest_ip[11] = 8'hff;
        for (int i = 0; i < 4; i++) record.source_ip[12+i] = frame[offset+12+i];
        for (int i = 0; i < 4; i++) record.dest_ip[12+i] = frame[offset+16+i];
        bth = offset + 4 * int'(frame[offset][3:0]) + 8;
      end else begin
        record.ipv6 = 1'b1;
        record.traffic_class = {frame[offset][3:0], frame[offset+1][7:4]};
        record.flow_label = {frame[offset+1][3:0], frame[offset+2], frame[offset+3]};
        record.hop_limit = frame[offset+7];
        for (int i = 0; i < 16; i++) record.source_ip[i] = frame[offset+8+i];
        for (int i = 0; i < 16; i++) record.dest_ip[i] = frame[offset+24+i];
        bth = offset + 40 + 8;
      end
      if (bth + 12 > frame.size()) return;
      record.opcode = frame[bth];
      record.mig_req = frame[bth+1][6];
      record.dest_qpn = {frame[bth+5], frame[bth+6], frame[bth+7]};
      record.psn = {frame[bth+9], frame[bth+10], frame[bth+11]};
      if (record.opcode inside {8'h06, 8'h0a, 8'h0b, 8'h0c} && frame.size() >= bth + 28) begin
        for (int i = 0; i < 8; i++) record.va[8*(7-i)+:8] = frame[bth+12+i];
        record.dma_length = {frame[bth+24], frame[bth+25], frame[bth+26], frame[bth+27]};
      end
      frames.push_back(record);
    endfunction
  endclass

  header_log headers;

  task automatic start_headers();
    start_env();
    gid_loaded = 1'b0;
    gid_used[0].delete();
    gid_used[1].delete();
    gid_copy_setup();
    headers = new;
    link.add_observer(headers);
  endtask

  // Empty when the frame carries the path's fields, otherwise what differs.
  // The source address is the sending engine's GID at the path's SGID index.
  function automatic string path_mismatch(header_record frame, path_line path);
    string text;
    bit ipv6;
    text = "";
    ipv6 = !gid_is_ipv4(gid_copy[path.engine][path.sgid_index]);
    if (frame.dest_mac != path.dest_mac) text = {text, $sformatf(" MAC %h", frame.dest_mac)};
    if (frame.vlan != path.vlan) text = {text, $sformatf(" tag %0d", frame.vlan)};
    if (path.vlan && (frame.vlan_id != path.vlan_id || frame.vlan_priority != path.vlan_priority))
      text = {text, $sformatf(" VLAN %0d priority %0d", frame.vlan_id, frame.vlan_priority)};
    if (frame.ipv6 != ipv6) text = {text, $sformatf(" IPv%0d", frame.ipv6 ? 6 : 4)};
    if (frame.traffic_class != path.traffic_class)
      text = {text, $sformatf(" class %02x", frame.traffic_class)};
    if (ipv6 && frame.flow_label != path.flow_label)
      text = {text, $sformatf(" flow %05x", frame.flow_label)};
    if (frame.hop_limit != path.hop_limit) text = {text, $sformatf(" hop %0d", frame.hop_limit)};
    if (!same_gid(frame.source_ip, gid_copy[path.engine][path.sgid_index]))
      text = {text, $sformatf(" source %p", frame.source_ip)};
    if (!same_gid(frame.dest_ip, path.dgid)) text = {text, $sformatf(" destination %p", frame.dest_ip)};
    if (text != "") begin
      text = {
        $sformatf("frame %0d %s to QP %h PSN %06x:", frame.number, direction_name(frame.direction),
                  frame.dest_qpn, frame.psn),
        text,
        $sformatf(
            "; path has MAC %h tag %0d VLAN %0d priority %0d class %02x flow %05x hop %0d SGID %0d",
            path.dest_mac, path.vlan, path.vlan_id, path.vlan_priority, path.traffic_class,
            path.flow_label, path.hop_limit, path.sgid_index)
      };
    end
    return text;
  endfunction

  // Checks every frame of one direction toward a QP from frame index first
  // on, and returns how many were checked
  function automatic int check_path_frames(nr_tb_direction_e direction, int dest_qpn,
                                           path_line path, int first = 0);
    int checked;
    string text;
    checked = 0;
    for (int i = first; i < headers.frames.size(); i++) begin
      if (headers.frames[i].direction != direction || int'(headers.frames[i].dest_qpn) != dest_qpn)
        continue;
      text = path_mismatch(headers.frames[i], path);
      if (text != "") fail(text);
      checked++;
    end
    return checked;
  endfunction

  // Messages of every opcode both ways, with drawn sizes and SGE counts,
  // closed by a signaled Write each way so that unsignaled WRs complete
  task automatic mixed_messages(nr_tb_qp qa, nr_tb_qp qb, int count, int sges, bit both_ways);
    int ops[$];
    ops = {WqeSend, WqeSendImm, WqeWrite, WqeWriteImm, WqeRead, WqeCmpSwap, WqeFetchAdd};
    for (int m = 0; m < count; m++) begin
      message(qa, qb, ops[env.rng.below(ops.size())], pick_size(qa.mtu_bytes()),
              int'(env.rng.range(1, sges)), env.rng.chance(500));
      if (both_ways && env.rng.chance(500)) begin
        message(qb, qa, ops[env.rng.below(ops.size())], pick_size(qa.mtu_bytes()),
                int'(env.rng.range(1, sges)), env.rng.chance(500));
      end
    end
    message(qa, qb, WqeWrite, 64, 1, 1'b1);
    if (both_ways) message(qb, qa, WqeWrite, 64, 1, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // packet_filters
  // ---------------------------------------------------------------------------

  localparam int CounterDestIpDrop = 10;
  localparam int CounterPkeyDrop = 26;

  // Writes the same P_Key entry into both copies of an engine's table
  task automatic load_pkey(int engine, int index, int unsigned pkey);
    env.drivers[engine].write_reg(RegPkeyTable + 20'(4 * index), 32'(pkey & 16'hffff));
  endtask

  // Frames of one direction toward a QP
  function automatic int frames_to(nr_tb_direction_e direction, int dest_qpn);
    int total;
    total = 0;
    foreach (headers.frames[i]) begin
      if (headers.frames[i].direction == direction && int'(headers.frames[i].dest_qpn) == dest_qpn)
        total++;
    end
    return total;
  endfunction

  // Two pairs, one IPv6 and one IPv4, run traffic of every opcode with SGID
  // entries, header fields and matching P_Keys drawn from the seed, and every
  // frame of either direction must carry its sender's path. A P_Key that
  // does not match, and a destination address that no valid entry of the
  // responder holds, are then dropped, each frame counted once by its reason,
  // and the requester ends in RETRY_EXC_ERR.
  task automatic test_packet_filters();
    nr_tb_qp qa[2];
    nr_tb_qp qb[2];
    path_line pa[2];
    path_line pb[2];
    int entry_a;
    int entry_b;
    int sges;
    int key_a;
    int key_b;
    int unsigned low;
    int variant;
    int forward;
    int backward;
    int frames;
    logic [31:0] count_before;
    logic [31:0] count_after;
    nr_tb_qp bad_a;
    nr_tb_qp bad_b;
    path_line bad_pa;
    path_line bad_pb;
    int pkey_used[$];

    start_headers();
    env.create_cqs(3, 4);

    // Matching P_Keys at drawn entries, at least one side a full member
    for (int ip = 0; ip < 2; ip++) begin
      draw_gid_entry(0, ip == 1, entry_a);
      draw_gid_entry(1, ip == 1, entry_b);
      pa[ip] = drawn_path(0, entry_a, entry_b);
      pb[ip] = drawn_path(1, entry_b, entry_a);
      // An entry in use by a QP is never written again, because a QP's
      // packets take their P_Key from the table as they are built
      do key_a = int'(env.rng.range(1, 15)); while (key_a inside {pkey_used});
      do key_b = int'(env.rng.range(1, 15)); while (key_b inside {pkey_used});
      pkey_used = {pkey_used, key_a, key_b};
      low = env.rng.range(1, 16'h7fff);
      case (env.rng.below(3))
        0: begin
          load_pkey(0, key_a, 16'h8000 | low);
          load_pkey(1, key_b, low);
        end
        1: begin
          load_pkey(0, key_a, low);
          load_pkey(1, key_b, 16'h8000 | low);
        end
        default: begin
          load_pkey(0, key_a, 16'h8000 | low);
          load_pkey(1, key_b, 16'h8000 | low);
        end
      endcase
      pa[ip].pkey_index = key_a;
      pb[ip].pkey_index = key_b;
      sges = int'(env.rng.range(1, 16));
      path_pair(qa[ip], qb[ip], pa[ip], pb[ip], sges);
      mixed_messages(qa[ip], qb[ip], 6, sges, 1'b1);
    end
    env.finish("path fields");
    for (int ip = 0; ip < 2; ip++) begin
      forward = check_path_frames(A_TO_B, qb[ip].qpn, pa[ip]);
      backward = check_path_frames(B_TO_A, qa[ip].qpn, pb[ip]);
      if (forward == 0 || backward == 0)
        fail($sformatf("pair %h-%h: %0d and %0d frames seen", qa[ip].qpn, qb[ip].qpn, forward,
                       backward));
      $display("[test] IPv%0d pair: %0d and %0d frames carry their path fields", ip == 0 ? 4 : 6,
               forward, backward);
    end

    // P_Key mismatch: other low bits, or equal low bits with neither side a
    // full member
    variant = int'(env.rng.below(2));
    do key_a = int'(env.rng.range(1, 15)); while (key_a inside {pkey_used});
    do key_b = int'(env.rng.range(1, 15)); while (key_b inside {pkey_used});
    low = env.rng.range(1, 16'h7fff);
    if (variant == 0) begin
      load_pkey(0, key_a, 16'h8000 | low);
      load_pkey(1, key_b, 16'h8000 | ((low - 1 + env.rng.range(1, 16'h7ffe)) % 16'h7fff + 1));
    end else begin
      load_pkey(0, key_a, low);
      load_pkey(1, key_b, low);
    end
    draw_gid_entry(0, env.rng.chance(500), entry_a);
    draw_gid_entry(1, !gid_is_ipv4(gid_copy[0][entry_a]), entry_b);
    bad_pa = drawn_path(0, entry_a, entry_b, 10);
    bad_pb = drawn_path(1, entry_b, entry_a, 10);
    bad_pa.pkey_index = key_a;
    bad_pb.pkey_index = key_b;
    env.drivers[1].read_counter(CounterPkeyDrop, count_before);
    path_pair(bad_a, bad_b, bad_pa, bad_pb, 2, int'(env.rng.range(1, 3)));
    message(bad_a, bad_b, WqeWrite, int'(env.rng.range(1, 3 * bad_a.mtu_bytes())), 2, 1'b1);
    message(bad_a, bad_b, WqeSend, int'(env.rng.range(1, 200)), 1, 1'b1);
    nr_ref_fail_wr(0, bad_a.qpn, 0, WcRetryExcErr, 0);
    env.finish("P_Key mismatch");
    env.drivers[1].read_counter(CounterPkeyDrop, count_after);
    frames = frames_to(A_TO_B, bad_b.qpn);
    $display("[test] P_Key %s: %0d frames sent, %0d counted", variant == 0 ? "low bits differ" :
             "both limited", frames, count_after - count_before);
    if (frames < bad_a.retry + 1) fail($sformatf("only %0d frames sent toward the P_Key mismatch",
                                                frames));
    if (count_after - count_before != 32'(frames)) begin
      fail($sformatf("P_Key drops counted %0d for %0d frames", count_after - count_before, frames));
    end
    void'(check_path_frames(A_TO_B, bad_b.qpn, bad_pa));

    // Destination address that no valid entry holds: a foreign address, or
    // one loaded into an entry with its valid flag clear
    variant = int'(env.rng.below(2));
    draw_gid_entry(0, env.rng.chance(500), entry_a);
    draw_gid_entry(1, !gid_is_ipv4(gid_copy[0][entry_a]), entry_b);
    bad_pa = drawn_path(0, entry_a, entry_b, 10);
    bad_pb = drawn_path(1, entry_b, entry_a, 10);
    random_gid(!gid_is_ipv4(gid_copy[0][entry_a]), bad_pa.dgid);
    if (variant == 1) begin
      int spare;
      do spare = int'(env.rng.range(2, 15)); while (spare inside {gid_used[1]});
      load_gid(1, spare, bad_pa.dgid, 1'b0);
      gid_used[1].push_back(spare);
    end
    env.drivers[1].read_counter(CounterDestIpDrop, count_before);
    path_pair(bad_a, bad_b, bad_pa, bad_pb, 2, int'(env.rng.range(1, 3)));
    message(bad_a, bad_b, WqeWrite, int'(env.rng.range(1, 3 * bad_a.mtu_bytes())), 2, 1'b1);
    nr_ref_fail_wr(0, bad_a.qpn, 0, WcRetryExcErr, 0);
    env.finish("unknown DGID");
    env.drivers[1].read_counter(CounterDestIpDrop, count_after);
    frames = frames_to(A_TO_B, bad_b.qpn);
    $display("[test] destination %s: %0d frames sent, %0d counted", variant == 0 ? "foreign" :
             "in an invalid entry", frames, count_after - count_before);
    if (frames < bad_a.retry + 1) fail($sformatf("only %0d frames sent toward the unknown DGID",
                                                frames));
    if (count_after - count_before != 32'(frames)) begin
      fail($sformatf("destination IP drops counted %0d for %0d frames",
                     count_after - count_before, frames));
    end
    void'(check_path_frames(A_TO_B, bad_b.qpn, bad_pa));
  endtask

  // ---------------------------------------------------------------------------
  // mig_request
  // ---------------------------------------------------------------------------

  localparam int MigMigrated = 0;
  localparam int MigRearm = 1;
  localparam int MigArmed = 2;

  // The QP's context image through QUERY_QP: migration state and path line
  task automatic query_path(nr_tb_qp qp, output int mig_state, output nr_tb_bytes_t line);
    nr_tb_bytes_t image;
    int status;
    env.drivers[qp.engine].query_qp(qp, image, status);
    if (status != StatusOk) begin
      fail($sformatf("QUERY_QP %h returned status %0d", qp.qpn, status));
      return;
    end
    mig_state = image[46];
    line = {};
    for (int i = 0; i < 36; i++) line.push_back(image[64+i]);
  endtask

  function automatic string line_mismatch(nr_tb_bytes_t seen, nr_tb_bytes_t expected);
    string text;
    text = "";
    foreach (expected[i]) begin
      if (seen[i] != expected[i]) text = {text, $sformatf(" byte %0d %02x not %02x", i, seen[i],
                                                                 expected[i])};
    end
    return text;
  endfunction

  // Requests from A toward B, checked frame by frame on B's answers from
  // frame index first on. Before the switch every answer carries the old
  // path and from it on the new one. Returns the switch index or -1.
  function automatic int path_switch(int dest_qpn, path_line old_path, path_line new_path,
                                     int first);
    int switch_index;
    string old_text;
    string new_text;
    switch_index = -1;
    for (int i = first; i < headers.frames.size(); i++) begin
      if (headers.frames[i].direction != B_TO_A || int'(headers.frames[i].dest_qpn) != dest_qpn)
        continue;
      new_text = path_mismatch(headers.frames[i], new_path);
      old_text = path_mismatch(headers.frames[i], old_path);
      if (switch_index < 0 && new_text == "") switch_index = i;
      if (switch_index < 0 && old_text != "") fail({"before the migration, ", old_text});
      if (switch_index >= 0 && new_text != "") fail({"after the migration, ", new_text});
    end
    return switch_index;
  endfunction

  // B's QP is Armed with a drawn alternate path (other SGID entry, IP
  // version, header fields, VLAN, SL, P_Key entry and timeout). Requests
  // from A without MigReq change nothing. A then moves, through SQD, onto
  // the path that mirrors B's alternate and to Migrated, as a requester that
  // has migrated does, so its requests carry MigReq from the new path. B
  // moves to Migrated, raises path migrated and answers on the alternate
  // path from then on. A second pair whose responder is in Rearm sees
  // requests with MigReq from the old path and changes nothing.
  task automatic test_mig_request();
    nr_tb_qp qa[2];
    nr_tb_qp qb[2];
    path_line pa[2];
    path_line pb[2];
    path_line alt_b[2];
    path_line moved_a;
    int entry_a;
    int entry_b;
    int alt_entry_a;
    int alt_entry_b;
    int sges[2];
    int pkey;
    int first;
    int second;
    int switch_index;
    int mig_state;
    int count;
    nr_tb_bytes_t line;
    string text;
    bit ipv6;

    start_headers();
    env.create_cqs(3, 4);
    for (int k = 0; k < 2; k++) begin
      ipv6 = env.rng.chance(500);
      draw_gid_entry(0, ipv6, entry_a);
      draw_gid_entry(1, ipv6, entry_b);
      pa[k] = drawn_path(0, entry_a, entry_b);
      pb[k] = drawn_path(1, entry_b, entry_a);
      ipv6 = env.rng.chance(500);
      draw_gid_entry(0, ipv6, alt_entry_a);
      draw_gid_entry(1, ipv6, alt_entry_b);
      alt_b[k] = drawn_path(1, alt_entry_b, alt_entry_a, int'(env.rng.range(12, 16)));
      if (k == 0) moved_a = drawn_path(0, alt_entry_a, alt_entry_b);
      alt_b[k].static_rate = env.rng.chance(500) ? 0 : env.rng.range(1, 4);
      pkey = int'(env.rng.range(0, 15));
      load_pkey(1, pkey, 16'hffff);
      alt_b[k].pkey_index = pkey;
      sges[k] = int'(env.rng.range(1, 16));
      path_pair(qa[k], qb[k], pa[k], pb[k], sges[k]);

      // A's alternate is its own primary, so that it can be Armed
      qa[k].mig_state = MigArmed;
      modify_paths_ok(qa[k], AttrAltPath | AttrPathMigState, QpsRts, pa[k], pa[k], "Armed");
      qb[k].mig_state = k == 0 ? MigArmed : MigRearm;
      modify_paths_ok(qb[k], AttrAltPath | AttrPathMigState, QpsRts, pb[k], alt_b[k],
                      k == 0 ? "Armed" : "Rearm");
    end

    // Requests without MigReq
    for (int k = 0; k < 2; k++) mixed_messages(qa[k], qb[k], 4, sges[k], 1'b1);
    env.finish("before the request");
    for (int k = 0; k < 2; k++) begin
      foreach (headers.frames[i]) begin
        if (headers.frames[i].direction == A_TO_B && int'(headers.frames[i].dest_qpn) == qb[k].qpn
            && headers.frames[i].mig_req)
          fail($sformatf("frame %0d of Armed QP %h carries MigReq", headers.frames[i].number,
                         qa[k].qpn));
      end
      void'(check_path_frames(B_TO_A, qa[k].qpn, pb[k]));
      if (event_seen(1, EventPathMigrated, qb[k].qpn))
        fail($sformatf("QP %h migrated without a request", qb[k].qpn));
    end

    // A to Migrated, so that every request carries MigReq. The first A moves
    // onto the mirror of B's alternate path, because after the migration B
    // answers only requests from that path.
    first = headers.frames.size();
    qa[0].mig_state = MigMigrated;
    env.drivers[0].modify_ok(qa[0], AttrState, QpsSqd, "SQD");
    modify_paths_ok(qa[0], AttrState | AttrAv | AttrPathMigState, QpsSqd, moved_a, null,
                    "new path and Migrated");
    env.drivers[0].modify_ok(qa[0], AttrState, QpsRts, "RTS from SQD");
    qa[1].mig_state = MigMigrated;
    modify_paths_ok(qa[1], AttrPathMigState, QpsRts, pa[1], null, "Migrated");
    for (int k = 0; k < 2; k++) mixed_messages(qa[k], qb[k], 4, sges[k], 1'b0);
    env.finish("migration request");
    second = headers.frames.size();
    for (int k = 0; k < 2; k++) begin
      count = 0;
      for (int i = first; i < headers.frames.size(); i++) begin
        if (headers.frames[i].direction != A_TO_B || int'(headers.frames[i].dest_qpn) != qb[k].qpn)
          continue;
        if (!headers.frames[i].mig_req)
          fail($sformatf("frame %0d of Migrated QP %h has no MigReq", headers.frames[i].number,
                         qa[k].qpn));
        count++;
      end
      if (count == 0) fail($sformatf("no request toward QP %h", qb[k].qpn));
    end

    // Armed responder
    if (check_path_frames(A_TO_B, qb[0].qpn, moved_a, first) == 0)
      fail($sformatf("no request toward QP %h on the new path", qb[0].qpn));
    switch_index = path_switch(qa[0].qpn, pb[0], alt_b[0], first);
    if (switch_index < 0) fail("no answer left on the alternate path");
    if (!event_seen(1, EventPathMigrated, qb[0].qpn)) fail("no path migrated event");
    query_path(qb[0], mig_state, line);
    if (mig_state != MigMigrated) fail($sformatf("Armed QP in migration state %0d after the request",
                                                 mig_state));
    text = line_mismatch(line, alt_b[0].bytes());
    if (text != "") fail({"path line after the migration:", text});

    // Rearm responder
    if (check_path_frames(B_TO_A, qa[1].qpn, pb[1], first) == 0)
      fail($sformatf("no answer toward QP %h", qa[1].qpn));
    if (event_seen(1, EventPathMigrated, qb[1].qpn)) fail("a QP in Rearm migrated");
    query_path(qb[1], mig_state, line);
    if (mig_state != MigRearm) fail($sformatf("QP in Rearm went to migration state %0d", mig_state));
    text = line_mismatch(line, pb[1].bytes());
    if (text != "") fail({"path line of the QP in Rearm:", text});

    // Everything after the migration leaves on the alternate path
    for (int k = 0; k < 2; k++) mixed_messages(qa[k], qb[k], 4, sges[k], 1'b0);
    env.finish("after the migration");
    if (check_path_frames(B_TO_A, qa[0].qpn, alt_b[0], second) == 0)
      fail("no answer after the migration");
    void'(check_path_frames(B_TO_A, qa[1].qpn, pb[1], second));
    $display("[test] answers moved to the alternate path at frame %0d",
             headers.frames[switch_index].number);
  endtask

  // ---------------------------------------------------------------------------
  // read_cut_timeout
  // ---------------------------------------------------------------------------

  // Drops the responses of one Read from the cut PSN on, the original ones
  // and those to every restart up to the allowed count. Restarts are counted
  // as Read requests at the cut PSN leave the requester.
  class read_cut extends nr_tb_link_filter;
    int unsigned requester_qpn;
    int unsigned responder_qpn;
    int unsigned cut_psn;
    int unsigned remaining;
    int          restarts;
    int          dropped_restarts;

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction == A_TO_B && info.dest_qpn == responder_qpn && info.opcode == OpReadRequest &&
          info.psn == cut_psn)
        restarts++;
      if (direction != B_TO_A || info.dest_qpn != requester_qpn) return 1'b0;
      if (!(info.opcode inside {OpReadFirst, OpReadMiddle, OpReadLast, OpReadOnly})) return 1'b0;
      if (((info.psn - cut_psn) & 32'h00ff_ffff) >= remaining) return 1'b0;
      return restarts <= dropped_restarts;
    endfunction
  endclass

  // An early first restart is reported after both rounds, so that the
  // retry counts are checked first
  string early_restart;

  // ACK timeout of a code in cycles, as the driver loads the table
  function automatic longint unsigned ack_timeout_cycles(int code, int unsigned ack_tick);
    longint unsigned ticks;
    ticks = (64'd1 << code) >> 7;
    if (ticks == 0) ticks = 1;
    return ticks * 64'(ack_tick);
  endfunction

  // One Read of a drawn number of responses, cut at a drawn response, with a
  // fenced Write behind it that may not start before the Read completes.
  // With recover clear every later response is lost, so the requester
  // restarts at the cut exactly retry times, each after a full ACK timeout,
  // and then fails the Read with RETRY_EXC_ERR and flushes the Write. With
  // recover set the link passes the answers to a drawn restart and both WRs
  // complete.
  task automatic read_cut_round(bit recover, int unsigned ack_tick);
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    read_cut cut;
    int sges;
    int retry;
    int responses;
    int cut_index;
    int unsigned mtu;
    int unsigned length;
    int unsigned first_psn;
    int read_index;
    int requests;
    int at_cut;
    longint unsigned original_va;
    int unsigned original_length;
    longint unsigned previous;
    longint unsigned timeout;
    int start;
    int planned;
    int code;
    longint unsigned last_response;

    // The smallest code whose timeout covers a whole Read with room to spare
    code = 1;
    while (ack_timeout_cycles(code, ack_tick) < 8000) code++;
    retry = int'(env.rng.range(1, 7));
    drawn_pair(qa, qb, sges, retry, 7, code);
    mtu = qa.mtu_bytes();
    responses = int'(env.rng.range(2, mtu >= 2048 ? 12 : 24));
    length = (responses - 1) * mtu + env.rng.range(1, mtu);
    cut_index = int'(env.rng.range(1, responses - 1));
    first_psn = qa.sq_psn;
    timeout = ack_timeout_cycles(code, ack_tick);

    cut = new;
    cut.requester_qpn = qa.qpn;
    cut.responder_qpn = qb.qpn;
    cut.cut_psn = (first_psn + cut_index) & 32'h00ff_ffff;
    cut.remaining = responses - cut_index;
    planned = recover ? int'(env.rng.range(0, retry - 1)) : retry + 1;
    cut.dropped_restarts = planned;
    link.add_filter(cut);
    $display("[test] Read of %0d bytes, %0d responses from PSN %06x, cut at %06x, retry %0d, timeout %0d cycles, %s",
             length, responses, first_psn, cut.cut_psn, retry, timeout,
             recover ? $sformatf("answered at restart %0d", planned + 1) :
             "never answered");

    start = headers.frames.size();
    read_index = int'(qa.sq_pi);
    message(qa, qb, WqeRead, length, int'(env.rng.range(1, sges)), 1'b1, 0, 1'b1, 1'b0);
    buffer(0, 600, AccLocalWrite, source, qa.pd);
    flagged_message(qa, qb, WqeWrite, source, int'(env.rng.range(1, 600)), 1, 1'b1, 1'b1);
    if (!recover) nr_ref_fail_wr(0, qa.qpn, read_index, WcRetryExcErr, 0);
    env.drivers[0].ring_sq(qa);
    env.finish(recover ? "Read answered after restarts" : "Read never answered");
    cut.dropped_restarts = -1;

    requests = 0;
    at_cut = 0;
    previous = 0;
    last_response = 0;
    for (int i = start; i < headers.frames.size(); i++) begin
      header_record frame;
      frame = headers.frames[i];
      if (frame.direction == B_TO_A && int'(frame.dest_qpn) == qa.qpn && at_cut == 0 &&
          frame.psn == ((cut.cut_psn - 1) & 32'h00ff_ffff) &&
          frame.opcode inside {OpReadFirst, OpReadMiddle, OpReadLast, OpReadOnly})
        last_response = frame.cycle;
      if (frame.direction != A_TO_B || int'(frame.dest_qpn) != qb.qpn) continue;
      if (frame.opcode != OpReadRequest) begin
        if (!recover) fail($sformatf("frame %0d (opcode %02x) left behind a fenced WR", frame.number,
                                     frame.opcode));
        continue;
      end
      requests++;
      if (requests == 1) begin
        original_va = frame.va;
        original_length = frame.dma_length;
        if (frame.psn != first_psn) fail($sformatf("Read request at PSN %06x, posted at %06x",
                                                   frame.psn, first_psn));
        continue;
      end
      if (frame.psn != cut.cut_psn) begin
        fail($sformatf("restart %0d of the Read at PSN %06x, first missing PSN %06x", requests - 1,
                       frame.psn, cut.cut_psn));
        continue;
      end
      at_cut++;
      if (frame.va != original_va + 64'(cut_index) * 64'(mtu) ||
          frame.dma_length != original_length - 32'(cut_index) * mtu) begin
        fail($sformatf("restart %0d asks for %0d bytes at %h, expected %0d at %h", at_cut,
                       frame.dma_length, frame.va, original_length - 32'(cut_index) * mtu,
                       original_va + 64'(cut_index) * 64'(mtu)));
      end
      if (previous == 0) begin
        $display("[test] first restart %0d cycles after the last response before the cut was sent",
                 frame.cycle - last_response);
        if ((last_response == 0 || frame.cycle - last_response < timeout) && early_restart == "") begin
          early_restart = $sformatf(
              "first restart at cycle %0d, last response before the cut sent at %0d, ACK timeout %0d cycles",
              frame.cycle, last_response, timeout);
        end
      end
      if (previous != 0 && frame.cycle - previous < timeout) begin
        fail($sformatf("restart %0d left %0d cycles after the one before, ACK timeout %0d cycles",
                       at_cut, frame.cycle - previous, timeout));
      end
      previous = frame.cycle;
    end
    $display("[test] %0d Read requests, %0d restarts at the cut", requests, at_cut);
    if (!recover && at_cut != retry) begin
      fail($sformatf("Read restarted %0d times at its first missing PSN with retry count %0d",
                     at_cut, retry));
    end
    if (recover && at_cut != planned + 1) begin
      fail($sformatf("Read restarted %0d times at its first missing PSN, answered at restart %0d",
                     at_cut, planned + 1));
    end
  endtask

  // The ACK tick of the requester is drawn, so that the timeout sits at
  // different levels of the timer wheel
  task automatic test_read_cut_timeout();
    int unsigned ack_tick;
    start_headers();
    env.create_cqs(3, 4);
    ack_tick = 4 << env.rng.below(5);
    env.drivers[0].write_reg(RegAckTick, 32'(ack_tick));
    early_restart = "";
    read_cut_round(1'b0, ack_tick);
    read_cut_round(1'b1, ack_tick);
    if (early_restart != "") fail(early_restart);
  endtask

  // ---------------------------------------------------------------------------
  // Held consumers
  // ---------------------------------------------------------------------------

  localparam int HoldMacTx = 0;
  localparam int HoldAxiWrite = 1;
  localparam int HoldAxiReadAddress = 2;
  localparam int HoldAxiResponses = 3;
  localparam int HoldHostLatency = 4;
  localparam int HoldMsix = 5;
  localparam int HoldKinds = 6;

  bit          holds_running;
  bit          holds_stopped;
  int          hold_steps;
  int unsigned hold_cycles    [2][HoldKinds];

  // Stall settings of the models at the start, restored after each stretch
  int unsigned base_mac_stall [2];
  int unsigned base_mem_stall [2][5];
  int unsigned base_latency   [2][2];
  int unsigned base_msix_stall[2];

  function automatic void save_stalls();
    base_mac_stall[0] = nr_tb_top.u_node_a.u_mac.tx_stall_per_mille;
    base_mac_stall[1] = nr_tb_top.u_node_b.u_mac.tx_stall_per_mille;
    base_msix_stall[0] = nr_tb_top.u_node_a.u_msix.stall_per_mille;
    base_msix_stall[1] = nr_tb_top.u_node_b.u_msix.stall_per_mille;
    base_mem_stall[0] = '{
        nr_tb_top.u_node_a.u_mem.aw_stall_per_mille,
        nr_tb_top.u_node_a.u_mem.w_stall_per_mille,
        nr_tb_top.u_node_a.u_mem.ar_stall_per_mille,
        nr_tb_top.u_node_a.u_mem.b_gap_per_mille,
        nr_tb_top.u_node_a.u_mem.r_gap_per_mille
    };
    base_mem_stall[1] = '{
        nr_tb_top.u_node_b.u_mem.aw_stall_per_mille,
        nr_tb_top.u_node_b.u_mem.w_stall_per_mille,
        nr_tb_top.u_node_b.u_mem.ar_stall_per_mille,
        nr_tb_top.u_node_b.u_mem.b_gap_per_mille,
        nr_tb_top.u_node_b.u_mem.r_gap_per_mille
    };
    base_latency[0] = '{nr_tb_top.u_node_a.u_mem.read_latency,
                        nr_tb_top.u_node_a.u_mem.write_latency};
    base_latency[1] = '{nr_tb_top.u_node_b.u_mem.read_latency,
                        nr_tb_top.u_node_b.u_mem.write_latency};
  endfunction

  // The memory stall settings of one engine: AW, W, AR, B gap, R gap
  function automatic void set_mem_stalls(int engine, int unsigned values[5]);
    if (engine == 0) begin
      nr_tb_top.u_node_a.u_mem.aw_stall_per_mille = values[0];
      nr_tb_top.u_node_a.u_mem.w_stall_per_mille  = values[1];
      nr_tb_top.u_node_a.u_mem.ar_stall_per_mille = values[2];
      nr_tb_top.u_node_a.u_mem.b_gap_per_mille    = values[3];
      nr_tb_top.u_node_a.u_mem.r_gap_per_mille    = values[4];
    end else begin
      nr_tb_top.u_node_b.u_mem.aw_stall_per_mille = values[0];
      nr_tb_top.u_node_b.u_mem.w_stall_per_mille  = values[1];
      nr_tb_top.u_node_b.u_mem.ar_stall_per_mille = values[2];
      nr_tb_top.u_node_b.u_mem.b_gap_per_mille    = values[3];
      nr_tb_top.u_node_b.u_mem.r_gap_per_mille    = values[4];
    end
  endfunction

  function automatic void set_msix_stall(int engine, int unsigned per_mille);
    if (engine == 0) nr_tb_top.u_node_a.u_msix.set_stall_per_mille(per_mille);
    else nr_tb_top.u_node_b.u_msix.set_stall_per_mille(per_mille);
  endfunction

  // Starts (hold set) or ends one kind of hold on one engine. The latency
  // kind gives host reads and writes issued during the stretch ten times
  // their latency, so their responses arrive long after it.
  function automatic void apply_hold(int kind, int engine, bit hold);
    int unsigned values[5];
    values = base_mem_stall[engine];
    case (kind)
      HoldMacTx: begin
        engines[engine].mac_set_tx_stall_per_mille(hold ? 1000 : base_mac_stall[engine]);
      end
      HoldAxiWrite: begin
        if (hold) values[0:1] = '{1000, 1000};
        set_mem_stalls(engine, values);
      end
      HoldAxiReadAddress: begin
        if (hold) values[2] = 1000;
        set_mem_stalls(engine, values);
      end
      HoldAxiResponses: begin
        if (hold) values[3:4] = '{1000, 1000};
        set_mem_stalls(engine, values);
      end
      HoldHostLatency: begin
        engines[engine].mem_set_latency(base_latency[engine][0] * (hold ? 10 : 1),
                                        base_latency[engine][1] * (hold ? 10 : 1));
      end
      default: set_msix_stall(engine, hold ? 1000 : base_msix_stall[engine]);
    endcase
  endfunction

  // Holds each consumer of each engine in turn for a drawn stretch of up to
  // longest cycles, with a drawn stretch of normal running after each, until
  // holds_running is cleared. Stretches stay below the ACK timeout of the
  // pairs (14, 8,192 cycles), so one stretch costs a QP at most one retry.
  task automatic hold_consumers(int unsigned longest);
    int step;
    int kind;
    int engine;
    int unsigned stretch;
    holds_stopped = 1'b0;
    save_stalls();
    step = 0;
    while (holds_running) begin
      kind = (step / 2) % HoldKinds;
      engine = step % 2;
      stretch = env.rng.range(longest / 2, longest);
      apply_hold(kind, engine, 1'b1);
      for (int unsigned waited = 0; waited < stretch && holds_running; waited += 64) begin
        engines[0].wait_cycles(64);
      end
      apply_hold(kind, engine, 1'b0);
      hold_cycles[engine][kind] += stretch;
      engines[0].wait_cycles(env.rng.range(1000, 4000));
      step++;
      hold_steps = step;
    end
    holds_stopped = 1'b1;
  endtask

  // Commands of each engine while traffic runs: QUERY_QP of a drawn QP, and
  // REG_MR and DEREG_MR of a buffer that no WR uses
  task automatic command_mix(int rounds);
    nr_tb_buffer spare;
    nr_tb_bytes_t image;
    int status;
    int pick;
    for (int r = 0; r < rounds; r++) begin
      for (int e = 0; e < 2; e++) begin
        pick = int'(env.rng.below(env.drivers[e].qps.size()));
        foreach (env.drivers[e].qps[qpn]) begin
          if (pick-- != 0) continue;
          env.drivers[e].query_qp(env.drivers[e].qps[qpn], image, status);
          if (status != StatusOk && status != StatusBusy)
            fail($sformatf("QUERY_QP %h returned status %0d", qpn, status));
          break;
        end
        buffer(e, env.rng.range(1, 20000), AccAll, spare);
        env.drivers[e].dereg_buffer(spare);
      end
      engines[0].wait_cycles(env.rng.range(200, 2000));
    end
  endtask

  // Backpressure on every port at the plusargs' rates. With hold_stretch_max
  // set, each consumer is also held in turn, and traffic and commands are
  // posted until every hold has run on both engines. Reads and atomics run
  // when with_reads is set.
  task automatic backpressure_traffic();
    int unsigned longest;
    int rounds;
    longest = int'(plusarg_int("hold_stretch_max", 0));
    hold_steps = 0;
    if (longest != 0) begin
      holds_running = 1'b1;
      fork
        hold_consumers(longest);
      join_none
    end
    rounds = 0;
    do begin
      traffic_sweep(rounds == 0 ? 2 : 1, plusarg_int("with_reads", 0) != 0, 1'b0);
      if (longest != 0) command_mix(4);
      rounds++;
    end while (longest != 0 && hold_steps < 2 * HoldKinds && rounds < 8);
    env.finish("backpressure");
    if (longest != 0) begin
      holds_running = 1'b0;
      while (!holds_stopped) engines[0].wait_cycles(64);
      for (int e = 0; e < 2; e++) begin
        $display("[test] engine %s held: MAC %0d, AW and W %0d, AR %0d, R and B %0d, latency %0d, MSI-X %0d cycles",
                 engines[e].name, hold_cycles[e][HoldMacTx], hold_cycles[e][HoldAxiWrite],
                 hold_cycles[e][HoldAxiReadAddress], hold_cycles[e][HoldAxiResponses],
                 hold_cycles[e][HoldHostLatency], hold_cycles[e][HoldMsix]);
        for (int k = 0; k < HoldKinds; k++) begin
          if (hold_cycles[e][k] == 0) fail($sformatf("engine %s: hold %0d never ran",
                                                     engines[e].name, k));
        end
      end
    end
  endtask
