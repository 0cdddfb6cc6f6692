// =============================================================================
// nr_tb_tests_common.svh
// Wire log, host faults and QP helpers for the directed tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Wire log
  // ---------------------------------------------------------------------------

  localparam int OpSendFirst = 8'h00;
  localparam int OpSendOnly = 8'h04;
  localparam int OpWriteFirst = 8'h06;
  localparam int OpWriteOnly = 8'h0a;
  localparam int OpReadRequest = 8'h0c;
  localparam int OpReadFirst = 8'h0d;
  localparam int OpReadMiddle = 8'h0e;
  localparam int OpReadLast = 8'h0f;
  localparam int OpReadOnly = 8'h10;
  localparam int OpAck = 8'h11;

  localparam int SyndromeRnr = 2'b01;
  localparam int SyndromeNak = 2'b11;
  localparam int NakSequence = 0;
  localparam int NakInvalidRequest = 1;
  localparam int NakRemoteAccess = 2;
  localparam int NakRemoteOperational = 3;

  // One frame as it left an engine, with the fields the checks need
  class wire_frame;
    nr_tb_direction_e direction;
    longint unsigned  cycle;
    int unsigned      number;
    int unsigned      length;
    bit               ipv6;
    int unsigned      traffic_class;
    int unsigned      flow_label;
    int unsigned      hop_limit;
    byte unsigned     source_ip     [$];
    byte unsigned     dest_ip       [$];
    int unsigned      opcode;
    int unsigned      dest_qpn;
    int unsigned      psn;
    int unsigned      syndrome;
    int unsigned      dma_length;
    int unsigned      vlan_priority;
    bit               vlan;
    int               bth;
    nr_tb_bytes_t     raw;
  endclass

  class wire_log extends nr_tb_frame_observer;
    wire_frame   frames   [$];
    bit          keep = 1'b1;
    int unsigned rnr_naks;

    virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                  int unsigned number, nr_tb_bytes_t frame);
      wire_frame record;
      int offset;
      int ether_type;
      int bth;
      record = new;
      record.direction = direction;
      record.cycle = cycle;
      record.number = number;
      record.length = frame.size();
      offset = 12;
      ether_type = {frame[offset], frame[offset+1]};
      if (ether_type == 16'h8100) begin
        record.vlan = 1'b1;
        record.vlan_priority = int'(frame[offset+2][7:5]);
        offset += 4;
        ether_type = {frame[offset], frame[offset+1]};
      end
      offset += 2;
      if (ether_type == 16'h0800) begin
        record.ipv6 = 1'b0;
        record.traffic_class = frame[offset+1];
        record.hop_limit = frame[offset+8];
        for (int i = 0; i < 4; i++) record.source_ip.push_back(frame[offset+12+i]);
        for (int i = 0; i < 4; i++) record.dest_ip.push_back(frame[offset+16+i]);
        bth = offset + 4 * int'(frame[offset][3:0]) + 8;
      end else begin
        record.ipv6 = 1'b1;
        record.traffic_class = {frame[offset][3:0], frame[offset+1][7:4]};
        record.flow_label = {frame[offset+1][3:0], frame[offset+2], frame[offset+3]};
        record.hop_limit = frame[offset+7];
        for (int i = 0; i < 16; i++) record.source_ip.push_back(frame[offset+8+i]);
        for (int i = 0; i < 16; i++) record.dest_ip.push_back(frame[offset+24+i]);
        bth = offset + 40 + 8;
      end
      record.opcode = frame[bth];
      record.dest_qpn = {frame[bth+5], frame[bth+6], frame[bth+7]};
      record.psn = {frame[bth+9], frame[bth+10], frame[bth+11]};
      record.syndrome = frame.size() > bth + 12 ? frame[bth+12] : 0;
      record.bth = bth;
      if (record.opcode == OpReadRequest && frame.size() >= bth + 28) begin
        record.dma_length = {frame[bth+24], frame[bth+25], frame[bth+26], frame[bth+27]};
      end
      if (record.opcode == OpAck) record.raw = frame;
      if (direction == B_TO_A && record.opcode == OpAck && record.syndrome[6:5] == 2'b01)
        rnr_naks++;
      if (keep) frames.push_back(record);
    endfunction

    // Frames of one direction toward one QP
    function int count(nr_tb_direction_e direction, int dest_qpn, int opcode = -1, int psn = -1);
      int total;
      total = 0;
      foreach (frames[i]) begin
        if (frames[i].direction != direction || int'(frames[i].dest_qpn) != dest_qpn) continue;
        if (opcode >= 0 && int'(frames[i].opcode) != opcode) continue;
        if (psn >= 0 && int'(frames[i].psn) != psn) continue;
        total++;
      end
      return total;
    endfunction

    // Responses with an AETH of the given kind (ACK 0, RNR 1, NAK 3)
    function int count_aeth(nr_tb_direction_e direction, int dest_qpn, int kind, int code = -1);
      int total;
      total = 0;
      foreach (frames[i]) begin
        if (frames[i].direction != direction || int'(frames[i].dest_qpn) != dest_qpn) continue;
        if (frames[i].opcode != OpAck || int'(frames[i].syndrome[6:5]) != kind) continue;
        if (code >= 0 && int'(frames[i].syndrome[4:0]) != code) continue;
        total++;
      end
      return total;
    endfunction
  endclass

  wire_log wires;

  task automatic start_wires();
    start_env();
    wires = new;
    link.add_observer(wires);
  endtask

  // Waits until the wire shows count AETH responses of a kind toward a QP
  task automatic wait_aeth(nr_tb_direction_e direction, int dest_qpn, int kind, int count,
                           int unsigned limit, string what);
    longint unsigned start;
    start = engines[0].cycle();
    while (wires.count_aeth(direction, dest_qpn, kind) < count) begin
      if (engines[0].cycle() - start > 64'(limit)) begin
        fail($sformatf("%s: %0d of %0d responses of kind %0d to QP %h seen in %0d cycles", what,
                       wires.count_aeth(direction, dest_qpn, kind), count, kind, dest_qpn, limit));
      end
      engines[0].wait_cycles(16);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Forged responses
  // ---------------------------------------------------------------------------

  // ICRC as the interface specification defines it: CRC-32 over eight bytes
  // of ones, the IP header with its variant fields set to ones, the UDP
  // header with its checksum set to ones, and the BTH with byte 4 set to
  // ones, followed by the rest of the packet before the ICRC.
  function automatic logic [31:0] icrc_of(nr_tb_bytes_t frame, int ip, bit ipv6, int bth,
                                          int finish);
    logic [31:0] crc;
    byte unsigned value;
    int udp;
    crc = 32'hffff_ffff;
    udp = bth - 8;
    for (int i = -8; i < finish - 4; i++) begin
      if (i < 0) value = 8'hff;
      else if (i < ip) continue;
      else begin
        value = frame[i];
        if (!ipv6 && (i == ip + 1 || i == ip + 8 || i == ip + 10 || i == ip + 11)) value = 8'hff;
        if (ipv6 && i == ip) value = value | 8'h0f;
        if (ipv6 && (i == ip + 1 || i == ip + 2 || i == ip + 3 || i == ip + 7)) value = 8'hff;
        if (i == udp + 6 || i == udp + 7) value = 8'hff;
        if (i == bth + 4) value = 8'hff;
      end
      crc ^= 32'(value);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hedb8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Copies a response frame with a new AETH syndrome and a fresh ICRC. The
  // ICRC of the original must come out of the same computation, or the
  // forged frame would prove nothing.
  function automatic nr_tb_bytes_t forge_syndrome(wire_frame original, byte unsigned syndrome);
    nr_tb_bytes_t frame;
    logic [31:0] crc;
    int ip;
    int size;
    frame = original.raw;
    ip = original.vlan ? 18 : 14;
    size = original.ipv6 ? ip + 40 + int'({frame[ip+4], frame[ip+5]}) :
        ip + int'({frame[ip+2], frame[ip+3]});
    crc = icrc_of(frame, ip, original.ipv6, original.bth, size);
    if ({frame[size-1], frame[size-2], frame[size-3], frame[size-4]} != crc) begin
      fail($sformatf("ICRC of a captured frame is %02x%02x%02x%02x, computed %08x",
                     frame[size-4], frame[size-3], frame[size-2], frame[size-1], crc));
    end
    frame[original.bth+12] = syndrome;
    crc = icrc_of(frame, ip, original.ipv6, original.bth, size);
    for (int i = 0; i < 4; i++) frame[size-4+i] = crc[8*i+:8];
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // Host error responses
  // ---------------------------------------------------------------------------

  // The memory model answers accesses to the range with an error response,
  // and the reference model applies the specified outcome to work requests
  // whose WQE, gather, placement or page table lies there.
  function automatic int host_fault(int engine, longint unsigned addr, longint unsigned length,
                                    bit reads, bit writes, bit decerr = 1'b0);
    nr_ref_host_fault(engine, longint'(addr), longint'(length), int'(reads), int'(writes));
    $display("[test] engine %s: %s error responses on %h..%h", engines[engine].name,
             reads && writes ? "read and write" : reads ? "read" : "write", addr,
             addr + length - 1);
    if (engine == 0) return nr_tb_top.u_node_a.u_mem.add_fault(addr, length, reads, writes, decerr);
    return nr_tb_top.u_node_b.u_mem.add_fault(addr, length, reads, writes, decerr);
  endfunction

  function automatic int unsigned fault_hits(int engine, int index);
    if (engine == 0) return nr_tb_top.u_node_a.u_mem.fault_hits(index);
    return nr_tb_top.u_node_b.u_mem.fault_hits(index);
  endfunction

  function automatic void clear_faults(int engine);
    nr_ref_clear_faults(engine);
    if (engine == 0) nr_tb_top.u_node_a.u_mem.clear_faults();
    else nr_tb_top.u_node_b.u_mem.clear_faults();
  endfunction

  // A fault that no access met means the test never exercised its case
  function automatic void expect_fault_hit(int engine, int index, string what);
    if (fault_hits(engine, index) == 0) begin
      fail($sformatf("%s: no access of engine %s met the injected fault", what,
                     engines[engine].name));
    end
    $display("[test] %s: %0d error responses given", what, fault_hits(engine, index));
  endfunction

  function automatic bit event_seen(int engine, int kind, int number);
    foreach (env.drivers[engine].events[i]) begin
      if (int'(env.drivers[engine].events[i][27:24]) == kind &&
          int'(env.drivers[engine].events[i][23:0]) == number)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // QPs
  // ---------------------------------------------------------------------------

  // A connected pair with every attribute chosen by the caller
  task automatic make_pair(output nr_tb_qp qa, output nr_tb_qp qb, input int pmtu,
                           input bit ipv6, input int max_sge, input bit sig_all,
                           input int unsigned psn, input int retry = 7, input int rnr_retry = 7,
                           input int timeout = 14, input int max_rd = 8,
                           input int max_dest_rd = 16, input int min_rnr_timer = 1,
                           input int scq = 3, input int qpn_a = -1, input int qpn_b = -1);
    qa = env.new_qp(0, qpn_a >= 0 ? qpn_a : int'(next_qpn), max_sge);
    qb = env.new_qp(1, qpn_b >= 0 ? qpn_b : int'(next_qpn + 16'h1000), max_sge);
    next_qpn++;
    qa.scq = scq;
    qa.retry = retry;
    qb.retry = retry;
    qa.rnr_retry = rnr_retry;
    qb.rnr_retry = rnr_retry;
    qa.timeout = timeout;
    qb.timeout = timeout;
    qa.max_rd = max_rd;
    qb.max_rd = max_rd;
    qa.max_dest_rd = max_dest_rd;
    qb.max_dest_rd = max_dest_rd;
    qa.min_rnr_timer = min_rnr_timer;
    qb.min_rnr_timer = min_rnr_timer;
    qa.pmtu = pmtu;
    qa.ipv6 = ipv6;
    qa.sig_all = sig_all;
    qb.sig_all = sig_all;
    qa.sq_psn = psn & 32'hffffff;
    qb.sq_psn = 32'(env.rng.next()) & 32'hffffff;
    env.connect(qa, qb);
    $display("[test] pair %h-%h PMTU %0d %s SQ PSN %06x", qa.qpn, qb.qpn, qa.mtu_bytes(),
             ipv6 ? "IPv6" : "IPv4", qa.sq_psn);
  endtask

  // A start PSN anywhere, or a few packets short of wrap
  function automatic int unsigned pick_psn();
    if (env.rng.chance(500)) return 32'h00ff_ffff - env.rng.below(8);
    return 32'(env.rng.next()) & 32'hffffff;
  endfunction

  // Number of packets of a message (a Read counts its responses)
  function automatic int packets_of(int unsigned length, int unsigned mtu);
    return length == 0 ? 1 : int'((length + mtu - 1) / mtu);
  endfunction

  // Creates QPs that share the cache set of qpn on an engine and moves them
  // to Init, so that the least recently used way of the set is evicted.
  int evict_round = 1;

  task automatic fill_set(int engine, int qpn);
    nr_tb_qp filler;
    for (int k = 0; k < 8; k++) begin
      filler = env.new_qp(engine, (qpn & 16'h00ff) | ((8 * evict_round + k + 32) << 8) & 16'hff00,
                          1);
      env.drivers[engine].create_qp(filler);
      env.drivers[engine].to_init(filler);
    end
    evict_round++;
  endtask
