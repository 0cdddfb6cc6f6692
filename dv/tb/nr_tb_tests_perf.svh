// =============================================================================
// nr_tb_tests_perf.svh
// NAK budget with the request lane reading ahead
// =============================================================================

  localparam int unsigned WindowPackets = 40;
  localparam int unsigned WindowPacketBytes = 4096;
  localparam int unsigned WindowLinkCycles = 20;
  localparam int unsigned WindowCasePacket = 17;
  localparam int unsigned WindowLastLost = WindowPackets - 1;
  localparam int unsigned WindowHoldMax = 63;
  localparam int unsigned WindowPageBeats = WindowPacketBytes / 64;
  localparam int unsigned WindowGateCycles = 4000;

  // ---------------------------------------------------------------------------
  // Host reads and link faults
  // ---------------------------------------------------------------------------

  class window_read;
    int unsigned     id;
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned issued;
    longint unsigned first;
    longint unsigned last;
  endclass

  // Every read burst of one engine, with the cycles of its AR and of its
  // first and last R beat. Each ID returns in order.
  class window_read_log extends nr_tb_read_observer;
    int         engine;
    window_read reads[$];
    window_read open [64][$];

    // Gate of a held NAK
    nr_tb_link       link;
    int              page_of          [longint unsigned];
    int              gate_page;
    int unsigned     gate_reads;
    longint unsigned gate_span;
    longint unsigned gate_sent;
    longint unsigned gate_due;
    longint unsigned gate_end;
    bit              gate_waiting;
    bit              gate_met;
    longint unsigned gate_cycle;
    int unsigned     gate_seen;

    function new(int engine);
      this.engine = engine;
    endfunction

    // Full-page reads of source pages from gate_page on, issued within the
    // last gate_span cycles
    function int unsigned recent_reads(longint unsigned cycle);
      int unsigned count;
      count = 0;
      for (int i = reads.size() - 1; i >= 0; i--) begin
        if (reads[i].issued + gate_span <= cycle) break;
        if (reads[i].beats == WindowPageBeats && page_of.exists(reads[i].addr >> 12) &&
            page_of[reads[i].addr>>12] >= gate_page) begin
          count++;
        end
      end
      return count;
    endfunction

    // Called when the NAK is sent. Returns the cycles to hold it, which the
    // N-th read cuts short. Reads are counted back from the cycle the NAK
    // leaves the link, which is never before its link latency has passed.
    function int unsigned gate_hold(longint unsigned cycle);
      gate_sent = cycle;
      gate_due = cycle + 64'(link.latency);
      gate_seen = recent_reads(gate_due);
      gate_cycle = gate_due;
      if (gate_seen >= gate_reads) begin
        gate_met = 1'b1;
        return 0;
      end
      gate_waiting = 1'b1;
      gate_end = gate_due + 64'(WindowGateCycles);
      return WindowGateCycles;
    endfunction

    local function void gate_check(longint unsigned cycle);
      if (cycle >= gate_end) begin
        gate_waiting = 1'b0;
        return;
      end
      gate_seen = recent_reads(cycle > gate_due ? cycle : gate_due);
      if (gate_seen < gate_reads) return;
      gate_waiting = 1'b0;
      gate_met = 1'b1;
      gate_cycle = cycle > gate_due ? cycle : gate_due;
      link.release_held(B_TO_A, cycle);
    endfunction

    virtual function void read_issued(int engine, int unsigned id, longint unsigned addr,
                                      int unsigned beats, longint unsigned cycle);
      window_read read;
      if (engine != this.engine) return;
      read = new;
      read.id = id;
      read.addr = addr;
      read.beats = beats;
      read.issued = cycle;
      reads.push_back(read);
      open[id].push_back(read);
      if (gate_waiting) gate_check(cycle);
    endfunction

    virtual function void read_returned(int engine, int unsigned id, longint unsigned first_cycle,
                                        longint unsigned last_cycle);
      window_read read;
      if (engine != this.engine || open[id].size() == 0) return;
      read = open[id].pop_front();
      read.first = first_cycle;
      read.last = last_cycle;
    endfunction
  endclass

  // The NAK filter of perf_nak_restart, which also holds the first NAK of
  // the lost PSN back by hold cycles, or until the gate of the read log
  // opens when a read log is given
  class window_filter extends nr_tb_nak_filter;
    int unsigned    hold;
    bit             nak_held;
    window_read_log gate;

    function new(int unsigned lost, int unsigned acked_by_nak, int unsigned hold,
                 window_read_log gate);
      super.new(lost, acked_by_nak);
      this.hold = hold;
      this.gate = gate;
    endfunction

    virtual function int unsigned delay(nr_tb_direction_e direction, nr_tb_frame_info info);
      if (direction != B_TO_A || nak_held || info.opcode != 8'h11 || info.syndrome != 8'h60 ||
          info.psn != lost) begin
        return 0;
      end
      nak_held = 1'b1;
      if (gate != null) return gate.gate_hold(info.last_cycle);
      return hold;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // perf_nak_window
  // ---------------------------------------------------------------------------

  // One signaled 160 KB Write at PMTU 4096 from page-aligned pages, with one
  // packet lost on the link and every ACK before the NAK dropped. The lost
  // packet is the 17th or, for half of the seeds, a later one up to the
  // 39th, and the NAK is held on the link for 0 to 63 cycles, so that over
  // the seeds the NAK meets the request lane with its gather reads in
  // flight and with none (+window_lost_packet and +window_nak_hold fix
  // them). With +window_nak_after_reads=N the NAK is held instead until
  // the request lane has issued N full-page reads of packets after the
  // lost one within one host read time, and is let go at the N-th. The
  // test fails if they do not come within WindowGateCycles, and the flow
  // tables cover the NAK to the resend (+flow_period sets their step). The
  // figure is taken as in perf_nak_restart. Payload reads are the reads of the
  // source pages, and the restart read is the first read of the lost
  // packet's page after the NAK.
  task automatic test_perf_nak_window();
    nr_tb_qp qa;
    nr_tb_qp qb;
    nr_tb_buffer source;
    nr_tb_buffer target;
    nr_tb_port_log log;
    window_filter filter;
    window_read_log reads;
    window_read read;
    window_read restart;
    int page_of[longint unsigned];
    longint unsigned latency;
    longint unsigned limit;
    longint unsigned nak_cycle;
    longint unsigned resent_cycle;
    longint unsigned earliest;
    longint unsigned latest;
    int unsigned position;
    int unsigned hold;
    int unsigned after_reads;
    int unsigned lost;
    int unsigned before_count;
    int unsigned before_beats;
    int unsigned pending_count;
    int unsigned pending_beats;
    int page;

    start_env();
    link.latency = int'(plusarg_int("link_latency", WindowLinkCycles));
    latency = plusarg_int("mem_read_latency", 480);
    env.create_cqs(3, 4);
    pair(qa, qb, 5, 1'b0, 1, 1'b0);
    buffer(0, WindowPackets * WindowPacketBytes, AccLocalWrite, source, 7, 1'b1);
    buffer(1, WindowPackets * WindowPacketBytes, AccRemoteWrite, target, 7, 1'b1);
    position = env.rng.chance(500) ? WindowCasePacket :
        env.rng.range(WindowCasePacket + 1, WindowLastLost);
    position = int'(plusarg_int("window_lost_packet", position));
    hold = int'(plusarg_int("window_nak_hold", env.rng.range(0, WindowHoldMax)));
    after_reads = int'(plusarg_int("window_nak_after_reads", 0));
    if (position < 1 || position > WindowLastLost) begin
      fail($sformatf("perf_nak_window: lost packet %0d outside 1 to %0d", position,
                     WindowLastLost));
    end
    lost = (qa.sq_psn + position - 1) & 32'h00ff_ffff;
    if (after_reads != 0) begin
      $display("[test] perf_nak_window: start PSN %h, packet %0d of %0d lost (PSN %h), NAK held until %0d reads of later packets",
               qa.sq_psn, position, WindowPackets, lost, after_reads);
    end else begin
      $display("[test] perf_nak_window: start PSN %h, packet %0d of %0d lost (PSN %h), NAK held %0d cycles",
               qa.sq_psn, position, WindowPackets, lost, hold);
    end

    foreach (source.pages[k]) page_of[source.pages[k] >> 12] = k;
    reads = new(0);
    reads.link = link;
    reads.page_of = page_of;
    reads.gate_page = int'(position);
    reads.gate_reads = after_reads;
    reads.gate_span = latency;
    add_read_observer(reads);
    filter = new(lost, position - 1, hold, after_reads != 0 ? reads : null);
    link.add_filter(filter);
    log = new(0);
    add_port_observer(log);
    message(qa, qb, WqeWrite, WindowPackets * WindowPacketBytes, 1, 1'b1, 0, 1'b1, 1'b0, source,
            target);
    flow_start();
    env.drivers[0].ring_sq(qa);
    env.finish("perf_nak_window");

    // NAK of the lost PSN, with nothing acknowledged before it
    nak_cycle = 0;
    foreach (log.received[i]) begin
      if (log.received[i].opcode != 8'h11) continue;
      if (log.received[i].syndrome == 8'h60 && log.received[i].psn == lost) begin
        nak_cycle = log.received[i].last_cycle;
        break;
      end
      fail($sformatf("perf_nak_window: acknowledge of PSN %h, syndrome %h, before the NAK",
                     log.received[i].psn, log.received[i].syndrome));
    end
    resent_cycle = 0;
    foreach (log.sent[i]) begin
      if (nak_cycle != 0 && log.sent[i].first_cycle > nak_cycle && is_request(log.sent[i].opcode) &&
          log.sent[i].psn == lost) begin
        resent_cycle = log.sent[i].first_cycle;
        break;
      end
    end
    if (!filter.lost_dropped || nak_cycle == 0 || resent_cycle == 0) begin
      fail($sformatf("perf_nak_window: no NAK for PSN %h and resend seen", lost));
    end

    if (after_reads != 0) flow_report("perf_nak_window", nak_cycle, resent_cycle);

    // Frames on m_axis_tx between the NAK and the resend
    foreach (log.sent[i]) begin
      if (log.sent[i].last_cycle <= nak_cycle) continue;
      if (log.sent[i].first_cycle >= resent_cycle) break;
      $display("[perf] perf_nak_window: PSN %h (packet %0d) sent from %0d to %0d, before the resend",
               log.sent[i].psn, ((log.sent[i].psn - lost) & 32'h00ff_ffff) + position,
               longint'(log.sent[i].first_cycle) - longint'(nak_cycle),
               longint'(log.sent[i].last_cycle) - longint'(nak_cycle));
    end

    // Payload reads around the NAK, cycles from the NAK's last beat
    before_count = 0;
    before_beats = 0;
    pending_count = 0;
    pending_beats = 0;
    earliest = 0;
    latest = 0;
    restart = null;
    foreach (reads.reads[i]) begin
      read = reads.reads[i];
      if (!page_of.exists(read.addr >> 12)) continue;
      page = page_of[read.addr>>12];
      if (read.issued <= nak_cycle) begin
        if (read.issued + latency > nak_cycle) begin
          if (before_count == 0) earliest = read.issued;
          latest = read.issued;
          before_count++;
          before_beats += read.beats;
        end
        if (read.last == 0 || read.last > nak_cycle) begin
          pending_count++;
          pending_beats += read.beats;
        end
      end else if (restart == null && page == int'(position) - 1) begin
        restart = read;
      end
      if (read.issued + latency > nak_cycle && read.issued < resent_cycle) begin
        $display("[perf] perf_nak_window: read of packet %0d (%0d beats, ID %0d) issued at %0d, data %0d to %0d",
                 page + 1, read.beats, read.id, longint'(read.issued) - longint'(nak_cycle),
                 longint'(read.first) - longint'(nak_cycle),
                 longint'(read.last) - longint'(nak_cycle));
      end
    end
    $display("[perf] perf_nak_window: %0d payload reads (%0d beats) issued in the %0d cycles before the NAK, from %0d to %0d, %0d (%0d beats) without their data at the NAK",
             before_count, before_beats, latency, longint'(earliest) - longint'(nak_cycle),
             longint'(latest) - longint'(nak_cycle), pending_count, pending_beats);
    if (restart != null) begin
      $display("[perf] perf_nak_window: restart read issued at %0d, data %0d to %0d",
               restart.issued - nak_cycle, longint'(restart.first) - longint'(nak_cycle),
               longint'(restart.last) - longint'(nak_cycle));
    end else begin
      $display("[perf] perf_nak_window: no read of packet %0d after the NAK", position);
    end

    if (after_reads != 0) begin
      if (!reads.gate_met) begin
        foreach (reads.reads[i]) begin
          read = reads.reads[i];
          if (!page_of.exists(read.addr >> 12) || page_of[read.addr>>12] < int'(position) ||
              read.issued > reads.gate_end) begin
            continue;
          end
          $display("[perf] perf_nak_window: read of later packet %0d (%0d beats) issued %0d cycles from the NAK leaving B",
                   page_of[read.addr>>12] + 1, read.beats,
                   longint'(read.issued) - longint'(reads.gate_sent));
        end
        fail($sformatf("perf_nak_window: the NAK was let go after %0d cycles with %0d of %0d reads of later packets in the last %0d cycles",
                       WindowGateCycles, reads.gate_seen, after_reads, latency));
      end
      $display("[perf] perf_nak_window: NAK sent at %0d, let go at %0d after %0d reads of later packets",
               longint'(reads.gate_sent) - longint'(nak_cycle),
               longint'(reads.gate_cycle) - longint'(nak_cycle), reads.gate_seen);
      hold = int'(reads.gate_cycle - reads.gate_due);
    end

    flow_report("perf_nak_window", nak_cycle > latency ? nak_cycle - latency : 0, resent_cycle);

    limit = 200 + latency;
    report_figure("perf_nak_window", real'(resent_cycle - nak_cycle), "cycles", $sformatf(
                  "%0d", limit), resent_cycle - nak_cycle, resent_cycle - nak_cycle <= limit,
                  $sformatf(" lost packet %0d NAK held %0d reads before the NAK %0d", position, hold,
                            before_count));
  endtask
