// =============================================================================
// nr_tb_pkg.sv
// Testbench run control, random streams, pcap and link
// =============================================================================

// Classes of the testbench share this package file.
/* verilator lint_off DECLFILENAME */

package nr_tb_pkg;

  localparam int unsigned ClockPeriodPs = 2500;

  // NR_TB_REDUCED builds both engines at the layout configuration
`ifdef NR_TB_REDUCED
  localparam nr_pkg::nr_cfg_t EngineCfg = nr_pkg::NR_CFG_REDUCED;
`else
  localparam nr_pkg::nr_cfg_t EngineCfg = nr_pkg::NR_CFG_DEFAULT;
`endif

  typedef byte unsigned nr_tb_bytes_t[$];

  typedef enum bit {
    A_TO_B = 1'b0,
    B_TO_A = 1'b1
  } nr_tb_direction_e;

  import "DPI-C" function int nr_tb_error_count();
  import "DPI-C" function void nr_tb_error_limit(int limit);

  // The clock starts low at time 0, so the first rising edge is cycle 1.
  function automatic longint unsigned now_cycle();
    return ($time + 64'(ClockPeriodPs / 2)) / 64'(ClockPeriodPs);
  endfunction

  // ---------------------------------------------------------------------------
  // Plusargs
  // ---------------------------------------------------------------------------

  function automatic longint unsigned plusarg_int(string name, longint unsigned default_value);
    longint unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction

  function automatic string plusarg_string(string name, string default_value);
    string value;
    if ($value$plusargs({name, "=%s"}, value)) return value;
    return default_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Result reporting
  // ---------------------------------------------------------------------------

  virtual class nr_tb_final_check;
    // Returns an empty string when the check passes, else the reason.
    pure virtual function string run();
  endclass

  // Reports that a failing run prints before it stops, because final blocks
  // do not run after $fatal
  virtual class nr_tb_fail_report;
    pure virtual function void report();
  endclass

  bit result_given;
  nr_tb_final_check final_checks[$];
  nr_tb_fail_report fail_reports[$];

  function automatic void add_final_check(nr_tb_final_check check);
    final_checks.push_back(check);
  endfunction

  function automatic void fail(string reason);
    if (result_given) return;
    result_given = 1'b1;
    foreach (fail_reports[i]) fail_reports[i].report();
    $display("RESULT: FAIL %s", reason);
    $fflush();
    $fatal(1, "%s", reason);
  endfunction

  function automatic void pass();
    string reason;
    if (result_given) return;
    if (nr_tb_error_count() != 0) begin
      fail($sformatf(
           "%0d assertion or $error report(s), see the first %%Error above", nr_tb_error_count()));
      return;
    end
    foreach (final_checks[i]) begin
      reason = final_checks[i].run();
      if (reason != "") begin
        fail(reason);
        return;
      end
    end
    result_given = 1'b1;
    $display("RESULT: PASS");
    $fflush();
    $finish;
  endfunction

  // ---------------------------------------------------------------------------
  // Seeded random streams
  // ---------------------------------------------------------------------------

  longint unsigned run_seed;
  bit run_seed_loaded;

  function automatic longint unsigned seed();
    if (!run_seed_loaded) begin
      run_seed        = plusarg_int("seed", 1);
      run_seed_loaded = 1'b1;
    end
    return run_seed;
  endfunction

  function automatic longint unsigned splitmix(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // Each model draws from its own stream, named after the model, so adding
  // calls in one model never shifts the numbers another model sees.
  class nr_tb_random;
    local longint unsigned state;

    function new(string stream);
      longint unsigned hash;
      hash = 64'hcbf2_9ce4_8422_2325;
      for (int i = 0; i < stream.len(); i++) begin
        hash = (hash ^ longint'(stream[i])) * 64'h0000_0100_0000_01b3;
      end
      state = splitmix(seed() ^ hash);
      if (state == 0) state = 64'h2545_f491_4f6c_dd1d;
    endfunction

    function longint unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % longint'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned per_mille);
      return below(1000) < per_mille;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Pcap writer
  // ---------------------------------------------------------------------------

  // The file is written by C code a beat at a time, so no byte of a frame
  // passes through a simulator call of its own.
  import "DPI-C" function int nr_tb_pcap_open(string path);
  import "DPI-C" function void nr_tb_pcap_record(
    int handle,
    longint cycle,
    int length
  );
  import "DPI-C" function void nr_tb_pcap_beat(
    int handle,
    bit [511:0] data,
    int bytes
  );
  import "DPI-C" function void nr_tb_pcap_close(int handle);

  localparam int unsigned BeatBytes = 64;

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  // Lint does not follow class members used through handles, nor the
  // arguments of pure virtual prototypes, so those declarations are waived.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // A frame is kept as the 64-byte beats of the stream ports. Byte 0 of the
  // frame is bits 7:0 of beat 0.
  class nr_tb_frame;
    bit              [511:0] beats      [$];
    int unsigned             length;
    bit                      bad;
    bit                      corrupted;
    int unsigned             number;
    longint unsigned         due;
    longint unsigned         own_due;
    bit                      held;
    longint unsigned         first_cycle;
    longint unsigned         last_cycle;

    function byte unsigned get(int unsigned index);
      return beats[index/BeatBytes][(index%BeatBytes)*8+:8];
    endfunction

    function void put(int unsigned index, byte unsigned value);
      beats[index/BeatBytes][(index%BeatBytes)*8+:8] = value;
    endfunction

    function nr_tb_bytes_t bytes();
      nr_tb_bytes_t data;
      for (int unsigned i = 0; i < length; i++) data.push_back(get(i));
      return data;
    endfunction

    function void set_bytes(nr_tb_bytes_t data);
      bit [511:0] beat;
      beats.delete();
      length = data.size();
      beat = '0;
      foreach (data[i]) begin
        beat[(i%BeatBytes)*8+:8] = data[i];
        if (i % BeatBytes == BeatBytes - 1 || i == data.size() - 1) begin
          beats.push_back(beat);
          beat = '0;
        end
      end
    endfunction

    function nr_tb_frame copy();
      nr_tb_frame twin;
      twin = new;
      twin.beats = beats;
      twin.length = length;
      twin.bad = bad;
      twin.corrupted = corrupted;
      twin.number = number;
      twin.first_cycle = first_cycle;
      twin.last_cycle = last_cycle;
      return twin;
    endfunction
  endclass

  // RoCE v2 header fields of one frame. Opcode 255 marks a frame that is
  // not RoCE v2.
  class nr_tb_frame_info;
    int unsigned     opcode;
    int unsigned     dest_qpn;
    int unsigned     psn;
    bit              ack_req;
    bit              mig_req;
    bit              solicited;
    bit              has_immediate;
    int unsigned     immediate;
    int unsigned     syndrome;
    int unsigned     payload;
    int unsigned     dma_length;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    int unsigned     length;
  endclass

  function automatic int unsigned extension_bytes(int unsigned opcode);
    case (opcode)
      8'h06, 8'h0a, 8'h0c: return 16;
      8'h0b: return 20;
      8'h03, 8'h05, 8'h09: return 4;
      8'h0d, 8'h0f, 8'h10, 8'h11: return 4;
      8'h12: return 12;
      8'h13, 8'h14: return 28;
      default: return 0;
    endcase
  endfunction

  function automatic nr_tb_frame_info parse_frame(nr_tb_frame frame);
    nr_tb_frame_info info;
    int unsigned     offset;
    int unsigned     ether_type;
    int unsigned     ip_end;
    int unsigned     bth;
    int unsigned     header;
    int unsigned     immediate_at;
    info             = new;
    info.opcode      = 255;
    info.first_cycle = frame.first_cycle;
    info.last_cycle  = frame.last_cycle;
    info.length      = frame.length;
    if (frame.length < 34) return info;
    offset = 12;
    ether_type = {frame.get(offset), frame.get(offset + 1)};
    if (ether_type == 16'h8100) begin
      offset += 4;
      ether_type = {frame.get(offset), frame.get(offset + 1)};
    end
    offset += 2;
    if (ether_type == 16'h0800) begin
      ip_end = offset + int'({frame.get(offset + 2), frame.get(offset + 3)});
      bth = offset + 4 * int'(frame.get(offset) & 8'h0f) + 8;
    end else if (ether_type == 16'h86dd) begin
      ip_end = offset + 40 + int'({frame.get(offset + 4), frame.get(offset + 5)});
      bth = offset + 40 + 8;
    end else begin
      return info;
    end
    if (bth + 16 > frame.length || ip_end > frame.length) return info;
    info.opcode   = frame.get(bth);
    info.dest_qpn = {frame.get(bth + 5), frame.get(bth + 6), frame.get(bth + 7)};
    info.mig_req  = (frame.get(bth + 1) >> 6) & 1;
    info.ack_req  = frame.get(bth + 8) >> 7;
    info.psn      = {frame.get(bth + 9), frame.get(bth + 10), frame.get(bth + 11)};
    info.syndrome = frame.get(bth + 12);
    info.solicited = frame.get(bth + 1) >> 7;

    // ImmDt in wire order, first byte in bits 31:24
    if (info.opcode inside {8'h03, 8'h05, 8'h09, 8'h0b}) begin
      immediate_at = bth + 12 + (info.opcode == 8'h0b ? 16 : 0);
      if (immediate_at + 4 <= frame.length) begin
        info.has_immediate = 1'b1;
        info.immediate = {
          frame.get(immediate_at), frame.get(immediate_at + 1), frame.get(immediate_at + 2),
          frame.get(immediate_at + 3)
        };
      end
    end
    if (info.opcode inside {8'h06, 8'h0a, 8'h0b, 8'h0c} && bth + 28 <= frame.length) begin
      info.dma_length = {
        frame.get(bth + 24), frame.get(bth + 25), frame.get(bth + 26), frame.get(bth + 27)
      };
    end
    header = bth + 12 + extension_bytes(info.opcode) + ((frame.get(bth + 1) >> 4) & 3) + 4;
    info.payload = ip_end > header ? ip_end - header : 0;
    return info;
  endfunction

  // 24-bit PSN order: a is before b when b - a lies in the forward half
  function automatic bit psn_before(int unsigned a, int unsigned b);
    int unsigned distance;
    distance = (b - a) & 32'h00ff_ffff;
    return distance != 0 && distance < 32'h0080_0000;
  endfunction

  // ---------------------------------------------------------------------------
  // Port observers
  // ---------------------------------------------------------------------------

  // The MAC models report every frame at the engine's stream ports: a
  // transmitted frame when its tlast is taken, a received frame when its
  // last beat is accepted.
  virtual class nr_tb_port_observer;
    pure virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                          nr_tb_frame_info info);
  endclass

  nr_tb_port_observer port_observers[$];

  function automatic void add_port_observer(nr_tb_port_observer observer);
    port_observers.push_back(observer);
  endfunction

  function automatic void report_port_frame(int engine, bit transmit, nr_tb_frame frame);
    nr_tb_frame_info info;
    if (port_observers.size() == 0) return;
    info = parse_frame(frame);
    foreach (port_observers[i]) port_observers[i].port_frame(engine, transmit, frame, info);
  endfunction

  // Read responses as each engine's response lane first offers them to the
  // packet builder, and duplicate Reads as they enter the response unit.
  // Kept only while lane_probe_on is set.
  class nr_tb_lane_event;
    int unsigned     opcode;
    int unsigned     psn;
    longint unsigned cycle;
  endclass

  bit              lane_probe_on;
  nr_tb_lane_event lane_offers[2][$];
  nr_tb_lane_event dup_intakes[2][$];

  // The answers that an engine passes from its context lookup to its
  // requester, after every drop inside the engine
  virtual class nr_tb_answer_observer;
    pure virtual function void answer(int engine, int unsigned opcode, int unsigned qpn,
                                      int unsigned psn, int unsigned syndrome,
                                      longint unsigned cycle);
  endclass

  nr_tb_answer_observer answer_observers[$];

  // Cycles in which each engine's transmit port held tready low, sampled
  // every HeldStep cycles, so that a check can allow for the time a frame
  // waited at a stalled port
  localparam int unsigned HeldStep = 64;
  localparam int unsigned HeldDepth = 4096;

  longint unsigned tx_held_total  [2];
  longint unsigned tx_held_samples[2][HeldDepth];

  function automatic void note_tx_held(int engine, bit held, longint unsigned cycle);
    if (held) tx_held_total[engine]++;
    if (cycle % HeldStep == 0) begin
      tx_held_samples[engine][(cycle / HeldStep) % HeldDepth] = tx_held_total[engine];
    end
  endfunction

  // Held cycles from about from_cycle to now, or since the oldest sample
  function automatic longint unsigned tx_held_since(int engine, longint unsigned from_cycle);
    longint unsigned now_step;
    longint unsigned step;
    now_step = now_cycle() / HeldStep;
    step = from_cycle / HeldStep;
    if (step + HeldDepth <= now_step) step = now_step - HeldDepth + 1;
    if (step > now_step) return 0;
    return tx_held_total[engine] - tx_held_samples[engine][step % HeldDepth];
  endfunction

  function automatic void report_answer(int engine, int unsigned opcode, int unsigned qpn,
                                        int unsigned psn, int unsigned syndrome);
    foreach (answer_observers[i]) begin
      answer_observers[i].answer(engine, opcode, qpn, psn, syndrome, now_cycle());
    end
  endfunction

  virtual class nr_tb_frame_observer;
    pure virtual function void observe(nr_tb_direction_e direction, longint unsigned cycle,
                                       int unsigned number, nr_tb_bytes_t frame);
  endclass

  // A filter picks frames for the link to drop by their header fields, and
  // may hold a frame back by some cycles (later frames wait behind it)
  virtual class nr_tb_link_filter;
    pure virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);

    virtual function int unsigned delay(nr_tb_direction_e direction, nr_tb_frame_info info);
      return 0;
    endfunction
  endclass

  // Read bursts at an engine's AXI4 master: the cycle each AR is accepted,
  // and the cycles of the first and last R beat of each burst
  virtual class nr_tb_read_observer;
    pure virtual function void read_issued(int engine, int unsigned id, longint unsigned addr,
                                           int unsigned beats, longint unsigned cycle);
    pure virtual function void read_returned(int engine, int unsigned id,
                                             longint unsigned first_cycle,
                                             longint unsigned last_cycle);
  endclass

  nr_tb_read_observer read_observers[$];

  function automatic void add_read_observer(nr_tb_read_observer observer);
    read_observers.push_back(observer);
  endfunction
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Link between the engines
  // ---------------------------------------------------------------------------

  function automatic string direction_name(nr_tb_direction_e direction);
    return direction == A_TO_B ? "a2b" : "b2a";
  endfunction

  class nr_tb_link extends nr_tb_final_check;
    int unsigned               latency;
    int unsigned               delay_max;
    int unsigned               drop_per_mille   [2];
    int unsigned               dup_per_mille    [2];
    int unsigned               delay_per_mille  [2];
    int unsigned               corrupt_per_mille[2];
    bit                        quiet;

    int unsigned               sent             [2];
    int unsigned               dropped          [2];
    int unsigned               duplicated       [2];
    int unsigned               delayed          [2];
    int unsigned               corrupted        [2];
    int unsigned               injected         [2];
    int unsigned               delivered        [2];

    local bit                  drop_at          [2][int unsigned];
    local bit                  dup_at           [2][int unsigned];
    local bit                  corrupt_at       [2][int unsigned];
    local bit                  delay_at         [2][int unsigned];
    local nr_tb_frame          in_flight        [2]               [$];
    local longint unsigned     last_due         [2];
    local nr_tb_random         rng;
    local int                  pcap;
    local nr_tb_frame_observer observers        [$];
    local nr_tb_link_filter    filters          [$];

    function new();
      string path;
      rng       = new("link");
      latency   = int'(plusarg_int("link_latency", 64));
      delay_max = int'(plusarg_int("link_delay_max", 2000));
      quiet     = plusarg_int("link_quiet", 0) != 0;
      for (int d = 0; d < 2; d++) begin
        drop_per_mille[d]    = int'(plusarg_int("link_drop_per_mille", 0));
        dup_per_mille[d]     = int'(plusarg_int("link_dup_per_mille", 0));
        delay_per_mille[d]   = int'(plusarg_int("link_delay_per_mille", 0));
        corrupt_per_mille[d] = int'(plusarg_int("link_corrupt_per_mille", 0));
      end
      parse_list(plusarg_string("link_drop_list", ""), "link_drop_list", drop_at);
      parse_list(plusarg_string("link_dup_list", ""), "link_dup_list", dup_at);
      parse_list(plusarg_string("link_corrupt_list", ""), "link_corrupt_list", corrupt_at);
      parse_list(plusarg_string("link_delay_list", ""), "link_delay_list", delay_at);
      path = plusarg_string("pcap", "nr_tb.pcap");
      pcap = nr_tb_pcap_open(path);
      if (pcap < 0) fail($sformatf("cannot open pcap file %s", path));
      add_final_check(this);
    endfunction

    // List format: a2b:3,b2a:10 (frames are numbered from 1 per direction)
    local function void parse_list(string text, string name, ref bit marks[2][int unsigned]);
      int start;
      string item;
      start = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          item  = text.substr(start, i - 1);
          start = i + 1;
          if (item.len() < 5 || item[3] != ":") begin
            if (item.len() != 0) fail($sformatf("+%s: cannot parse '%s'", name, item));
          end else if (item.substr(0, 2) == "a2b") begin
            marks[A_TO_B][item.substr(4, item.len()-1).atoi()] = 1'b1;
          end else if (item.substr(0, 2) == "b2a") begin
            marks[B_TO_A][item.substr(4, item.len()-1).atoi()] = 1'b1;
          end else begin
            fail($sformatf("+%s: unknown direction in '%s'", name, item));
          end
        end
      end
    endfunction

    function void drop_frame(nr_tb_direction_e direction, int unsigned number);
      drop_at[direction][number] = 1'b1;
    endfunction

    function void duplicate_frame(nr_tb_direction_e direction, int unsigned number);
      dup_at[direction][number] = 1'b1;
    endfunction

    function void corrupt_frame(nr_tb_direction_e direction, int unsigned number);
      corrupt_at[direction][number] = 1'b1;
    endfunction

    // The frame is held back by delay_max cycles, and later frames wait behind it.
    function void delay_frame(nr_tb_direction_e direction, int unsigned number);
      delay_at[direction][number] = 1'b1;
    endfunction

    function void add_observer(nr_tb_frame_observer observer);
      observers.push_back(observer);
    endfunction

    function void add_filter(nr_tb_link_filter filter);
      filters.push_back(filter);
    endfunction

    function int unsigned frames_in_flight(nr_tb_direction_e direction);
      return in_flight[direction].size();
    endfunction

    local function void enqueue(nr_tb_direction_e direction, nr_tb_frame frame,
                                longint unsigned cycle, int unsigned hold, bit may_delay);
      longint unsigned due;
      due = cycle + 64'(latency);
      if (may_delay && delay_at[direction].exists(frame.number)) begin
        due += 64'(delay_max);
        delayed[direction]++;
      end else if (may_delay && rng.chance(delay_per_mille[direction])) begin
        due += 64'(rng.range(1, delay_max));
        delayed[direction]++;
      end
      frame.own_due = due;
      frame.held = hold != 0;
      due += 64'(hold);
      if (due < last_due[direction]) due = last_due[direction];
      last_due[direction] = due;
      frame.due = due;
      in_flight[direction].push_back(frame);
    endfunction

    local function void write_pcap(nr_tb_frame frame);
      int unsigned left;
      nr_tb_pcap_record(pcap, longint'(frame.last_cycle), int'(frame.length));
      left = frame.length;
      foreach (frame.beats[i]) begin
        nr_tb_pcap_beat(pcap, frame.beats[i], int'(left < BeatBytes ? left : BeatBytes));
        left -= left < BeatBytes ? left : BeatBytes;
      end
    endfunction

    local function void note(nr_tb_direction_e direction, longint unsigned cycle,
                             int unsigned number, string what);
      if (!quiet) $display("[link] cycle %0d %s frame %0d %s", cycle, direction_name(direction),
                           number, what);
    endfunction

    // Called once per frame that an engine sends, with the frame object the
    // MAC built. The pcap holds every frame as the engine sent it, before the
    // link drops, copies or damages it.
    function void send(nr_tb_direction_e direction, nr_tb_frame frame);
      nr_tb_frame copy;
      nr_tb_frame_info info;
      nr_tb_bytes_t data;
      longint unsigned cycle;
      int unsigned number;
      int unsigned hold;
      bit drop;
      bit dup;
      bit corrupt;

      cycle = frame.last_cycle;
      sent[direction]++;
      number = sent[direction];
      frame.number = number;
      write_pcap(frame);
      if (observers.size() != 0) begin
        data = frame.bytes();
        foreach (observers[i]) observers[i].observe(direction, cycle, number, data);
      end

      drop    = drop_at[direction].exists(number) || rng.chance(drop_per_mille[direction]);
      hold    = 0;
      if (filters.size() != 0) begin
        info = parse_frame(frame);
        foreach (filters[i]) begin
          if (filters[i].drop(direction, info)) drop = 1'b1;
          hold += filters[i].delay(direction, info);
        end
      end
      dup     = dup_at[direction].exists(number) || rng.chance(dup_per_mille[direction]);
      corrupt = corrupt_at[direction].exists(number) || rng.chance(corrupt_per_mille[direction]);
      if (drop) begin
        dropped[direction]++;
        note(direction, cycle, number, "dropped");
        return;
      end

      // Flip the last byte before the ICRC. It is covered by the ICRC alone,
      // so the frame still parses and fails only the ICRC check.
      if (corrupt && frame.length > 4) begin
        frame.put(frame.length - 5, ~frame.get(frame.length - 5));
        frame.corrupted = 1'b1;
        corrupted[direction]++;
        note(direction, cycle, number, "corrupted");
      end
      enqueue(direction, frame, cycle, hold, 1'b1);

      if (dup) begin
        copy = frame.copy();
        enqueue(direction, copy, cycle, 0, 1'b0);
        duplicated[direction]++;
        note(direction, cycle, number, "duplicated");
      end
    endfunction

    // Places a frame on the wire toward the far end with no faults and no
    // pcap record, for tests that forge traffic.
    function void inject(nr_tb_direction_e direction, nr_tb_bytes_t data, bit bad,
                         longint unsigned cycle);
      nr_tb_frame frame;
      frame = new;
      frame.set_bytes(data);
      frame.bad = bad;
      injected[direction]++;
      enqueue(direction, frame, cycle, 0, 1'b0);
    endfunction

    // Ends the filter holds of one direction at cycle. A held frame becomes
    // due then, or at its own due if that is later, and the frames that
    // waited behind it keep their order.
    function void release_held(nr_tb_direction_e direction, longint unsigned cycle);
      longint unsigned due;
      due = 0;
      foreach (in_flight[direction][i]) begin
        if (in_flight[direction][i].own_due > due) due = in_flight[direction][i].own_due;
        if (in_flight[direction][i].held && cycle > due) due = cycle;
        in_flight[direction][i].held = 1'b0;
        if (due < in_flight[direction][i].due) in_flight[direction][i].due = due;
        due = in_flight[direction][i].due;
      end
      if (in_flight[direction].size() != 0) last_due[direction] = due;
    endfunction

    function bit receive(nr_tb_direction_e direction, longint unsigned cycle,
                         output nr_tb_frame frame);
      frame = null;
      if (in_flight[direction].size() == 0) return 1'b0;
      if (in_flight[direction][0].due > cycle) return 1'b0;
      frame = in_flight[direction].pop_front();
      delivered[direction]++;
      return 1'b1;
    endfunction

    function string summary();
      string text;
      text = "";
      for (int d = 0; d < 2; d++) begin
        text = {text, direction_name(nr_tb_direction_e'(d))};
        text = {
          text,
          $sformatf(" sent %0d dropped %0d duplicated %0d", sent[d], dropped[d], duplicated[d])
        };
        text = {
          text,
          $sformatf(
              " delayed %0d corrupted %0d injected %0d delivered %0d. ",
              delayed[d],
              corrupted[d],
              injected[d],
              delivered[d]
          )
        };
      end
      return text;
    endfunction

    function void close();
      if (pcap >= 0) nr_tb_pcap_close(pcap);
      pcap = -1;
    endfunction

    virtual function string run();
      $display("[link] %s", summary());
      close();
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Engine handle for the driver model and tests
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  virtual class nr_tb_engine;
    string name;

    // Register port
    pure virtual task write32(input logic [19:0] addr, input logic [31:0] data,
                              output logic [1:0] resp);
    pure virtual task read32(input logic [19:0] addr, output logic [31:0] data,
                             output logic [1:0] resp);
    pure virtual function int unsigned axil_aborts();

    // Host memory backdoor
    pure virtual function void mem_write(longint unsigned addr, nr_tb_bytes_t data);
    pure virtual function nr_tb_bytes_t mem_read(longint unsigned addr, int unsigned length);
    pure virtual function void mem_write64(longint unsigned addr, longint unsigned value);
    pure virtual function longint unsigned mem_read64(longint unsigned addr);
    pure virtual function void mem_dump(longint unsigned addr, int unsigned length, string path);
    pure virtual function void mem_dump_image(string path);

    // Host memory behaviour
    pure virtual function void mem_set_latency(int unsigned read_cycles, int unsigned write_cycles);
    pure virtual function void mem_set_pass_per_mille(int unsigned per_mille);
    pure virtual function void mem_set_stall_per_mille(int unsigned per_mille);

    // MSI-X log
    pure virtual function int unsigned msix_count();
    pure virtual function bit msix_pop(output int unsigned vector, output longint unsigned cycle);

    // MAC
    pure virtual function void mac_set_tx_stall_per_mille(int unsigned per_mille);
    pure virtual function int unsigned mac_tx_frames();
    pure virtual function int unsigned mac_rx_frames();
    pure virtual function real mac_tx_bits_per_cycle();
    pure virtual function void mac_clear_tx_stats();
    pure virtual function bit mac_rx_ready_seen();

    // Clock and reset
    pure virtual task wait_cycles(int unsigned count);
    pure virtual task wait_ready();
    pure virtual task reset(int unsigned cycles);
    pure virtual function longint unsigned cycle();
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Host access checks
  // ---------------------------------------------------------------------------

  typedef enum int {
    REGION_CONTEXT    = 0,
    REGION_CQ         = 1,
    REGION_SQ         = 2,
    REGION_RQ         = 3,
    REGION_MR         = 4,
    REGION_PAGE_TABLE = 5
  } nr_tb_region_e;

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class nr_tb_region;
    longint unsigned start;
    longint unsigned stop;
    nr_tb_region_e   kind;
    int              pd;
    int              tag;
  endclass

  class nr_tb_region_list;
    nr_tb_region items[$];
  endclass

  virtual class nr_tb_cqe_observer;
    pure virtual function void cqe(int engine, int cqn, bit [511:0] line);
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  nr_tb_cqe_observer cqe_observers[$];

  function automatic string region_name(nr_tb_region_e kind);
    case (kind)
      REGION_CONTEXT: return "context area";
      REGION_CQ: return "CQ ring";
      REGION_SQ: return "SQ ring";
      REGION_RQ: return "RQ ring";
      REGION_MR: return "memory region";
      default: return "page table";
    endcase
  endfunction

  // Every host access of one engine must fall inside an area the driver has
  // handed to the engine: the context images, a CQ ring, an SQ or RQ ring, a
  // page table, or the pages of a registered memory key whose PD is a PD of
  // one of the engine's QPs. The AXI port does not name the QP, so the PD
  // of the accessing QP itself cannot be checked here.
  //
  // Payload bytes of Sends and Writes are also counted here. A test arms the
  // bytes a message will place, and each armed byte may be written once per
  // message that targets it, so a duplicate that is executed again writes
  // an unarmed byte.
  class nr_tb_host_check;
    string                    name;
    int                       engine;
    int unsigned              checked_reads;
    int unsigned              checked_writes;
    int unsigned              checked_cqes;
    int unsigned              watched_beats;
    local nr_tb_region_list   pages         [longint unsigned];
    local nr_tb_region_list   by_key        [int];
    local bit                 pds           [int];
    local bit         [511:0] credit        [longint unsigned];
    local int unsigned        cqe_next      [int unsigned];
    local nr_tb_region        reads_open    [64][$];
    local nr_tb_region        writes_open   [64][$];
    local int unsigned        key_open      [int];
    local int unsigned        walks_open    [int];
    local int unsigned        key_issued    [int];
    local longint unsigned    sq_read_cycle [int];
    longint unsigned          cq_responses  [int][$];

    function new(int engine);
      this.engine = engine;
      name = engine == 0 ? "a" : "b";
    endfunction

    function void add_pd(int pd);
      pds[pd] = 1'b1;
    endfunction

    function void add_region(longint unsigned start, longint unsigned length, nr_tb_region_e kind,
                             int pd = 0, int tag = 0);
      nr_tb_region region;
      if (length == 0) return;
      region = new;
      region.start = start;
      region.stop = start + length;
      region.kind = kind;
      region.pd = pd;
      region.tag = tag;
      for (longint unsigned page = start >> 12; page <= (region.stop - 1) >> 12; page++) begin
        if (!pages.exists(page)) pages[page] = new;
        pages[page].items.push_back(region);
      end
      if (kind == REGION_MR || kind == REGION_PAGE_TABLE) begin
        if (!by_key.exists(tag)) by_key[tag] = new;
        by_key[tag].items.push_back(region);
      end
    endfunction

    // DEREG_MR removes the pages and the page table of the key
    function void remove_key(int key);
      nr_tb_region region;
      if (!by_key.exists(key)) return;
      foreach (by_key[key].items[i]) begin
        region = by_key[key].items[i];
        for (longint unsigned page = region.start >> 12; page <= (region.stop - 1) >> 12; page++) begin
          for (int k = pages[page].items.size() - 1; k >= 0; k--) begin
            if (pages[page].items[k] == region) pages[page].items.delete(k);
          end
        end
      end
      by_key.delete(key);
    endfunction

    // The burst [first, stop) is allowed when its lines lie within the lines
    // of one area. Bursts move whole 64-byte beats, so a byte of the first
    // or last line outside the area is not an access outside it.
    function nr_tb_region find(longint unsigned first, longint unsigned stop);
      longint unsigned page;
      nr_tb_region region;
      page = first >> 12;
      if (!pages.exists(page)) return null;
      foreach (pages[page].items[i]) begin
        region = pages[page].items[i];
        if ((first & ~64'd63) >= (region.start & ~64'd63)
            && stop <= ((region.stop + 64'd63) & ~64'd63)) begin
          return region;
        end
      end
      return null;
    endfunction

    function nr_tb_region check_access(bit write, longint unsigned addr, int unsigned len,
                                       int unsigned size, bit atomic);
      nr_tb_region     region;
      longint unsigned stop;
      longint unsigned first;
      first = addr;
      if (atomic) begin
        first = addr & ~((64'd1 << size) - 1);
        stop  = first + (64'd1 << size);
      end else begin
        stop = (addr & ~64'd63) + 64'(64 * (len + 1));
      end
      if (write) checked_writes++;
      else checked_reads++;
      region = find(first, stop);
      if (region != null && region.kind == REGION_SQ && !write) begin
        sq_read_cycle[region.tag] = now_cycle();
      end
      if (region == null) begin
        fail($sformatf(
             "engine %s: %s of %h to %h lies in no area the driver registered",
             name,
             write ? (atomic ? "atomic" : "write") : "read",
             addr,
             stop
             ));
      end else if (region.kind == REGION_MR && !pds.exists(region.pd)) begin
        fail($sformatf(
             "engine %s: %s of %h in key %h of PD %0d, which no QP of the engine uses",
             name,
             write ? "write" : "read",
             addr,
             region.tag,
             region.pd
             ));
      end
      return region;
    endfunction

    // Credits are one byte lane each, so at most 255 messages may target one
    // byte before it is written.
    function void arm(longint unsigned addr, int unsigned length);
      longint unsigned line;
      longint unsigned stop;
      bit [511:0] add;
      int first;
      int last;
      stop = addr + 64'(length);
      for (line = addr >> 6; line <= (stop - 1) >> 6 && length != 0; line++) begin
        first = line == addr >> 6 ? int'(addr % 64) : 0;
        last  = line == (stop - 1) >> 6 ? int'((stop - 1) % 64) : 63;
        add   = '0;
        for (int lane = first; lane <= last; lane++) add[lane*8+:8] = 8'd1;
        if (!credit.exists(line)) credit[line] = '0;
        for (int lane = first; lane <= last; lane++) begin
          if (credit[line][lane*8+:8] == 8'hff) begin
            fail($sformatf("engine %s: more than 255 messages target byte %h", name,
                           line * 64 + 64'(lane)));
          end
        end
        credit[line] = credit[line] + add;
      end
    endfunction

    function void write_beat(longint unsigned addr, bit [511:0] data, bit [63:0] strobe,
                             nr_tb_region region);
      longint unsigned line;
      line = addr >> 6;
      if (region != null && region.kind == REGION_CQ && strobe == '1) cqe(region.tag, addr, data);
      if (!credit.exists(line)) return;
      watched_beats++;
      for (int lane = 0; lane < 64; lane++) begin
        if (!strobe[lane]) continue;
        if (credit[line][lane*8+:8] == 8'd0) begin
          fail($sformatf(
               "engine %s: byte %h written again after its message was placed (a duplicate executed twice)",
               name,
               line * 64 + 64'(lane)
               ));
          return;
        end
        credit[line][lane*8+:8] -= 8'd1;
      end
    endfunction

    // Send and receive CQEs of one QP each carry WQE indices that only move
    // forward, so a CQE repeated or written out of posting order fails here
    // when it is written. A missing CQE is found by the reference model at
    // the end of the test.
    function void cqe(int cqn, longint unsigned addr, bit [511:0] line);
      int unsigned qpn;
      int unsigned index;
      int unsigned key;
      int unsigned distance;
      bit receive;
      qpn = line[16*8+:32];
      index = line[24*8+:16];
      receive = line[61*8+7];
      key = {qpn[23:0], 7'd0, receive};
      checked_cqes++;
      if (cqe_next.exists(key)) begin
        distance = (index - cqe_next[key]) & 32'hffff;
        if (distance >= 32'h8000) begin
          fail($sformatf(
               "engine %s: CQ %0d CQE at %h for %s WQE %0d of QP %h, after WQE %0d had completed",
               name,
               cqn,
               addr,
               receive ? "receive" : "send",
               index,
               qpn,
               (cqe_next[key] - 1) & 32'hffff
               ));
        end
      end
      cqe_next[key] = (index + 1) & 32'hffff;
      foreach (cqe_observers[i]) cqe_observers[i].cqe(engine, cqn, line);
    endfunction

    // -------------------------------------------------------------------------
    // Accesses in flight per key
    // -------------------------------------------------------------------------

    // Each AXI ID returns in order, so a transfer is retired from the head
    // of its ID's queue. An atomic returns its data on R as well as its B.
    local function void open_access(nr_tb_region region);
      if (region == null || (region.kind != REGION_MR && region.kind != REGION_PAGE_TABLE)) return;
      if (!key_open.exists(region.tag)) key_open[region.tag] = 0;
      key_open[region.tag]++;
      if (!key_issued.exists(region.tag)) key_issued[region.tag] = 0;
      key_issued[region.tag]++;
      if (region.kind == REGION_PAGE_TABLE) begin
        if (!walks_open.exists(region.tag)) walks_open[region.tag] = 0;
        walks_open[region.tag]++;
      end
    endfunction

    local function void close_access(nr_tb_region region);
      if (region == null || (region.kind != REGION_MR && region.kind != REGION_PAGE_TABLE)) return;
      if (key_open.exists(region.tag) && key_open[region.tag] != 0) key_open[region.tag]--;
      if (region.kind == REGION_PAGE_TABLE && walks_open.exists(region.tag) &&
          walks_open[region.tag] != 0) begin
        walks_open[region.tag]--;
      end
    endfunction

    function void read_issued(int id, nr_tb_region region);
      reads_open[id].push_back(region);
      open_access(region);
    endfunction

    function void write_issued(int id, nr_tb_region region, bit atomic);
      writes_open[id].push_back(region);
      open_access(region);
      if (atomic) reads_open[id].push_back(null);
    endfunction

    function void read_done(int id);
      if (reads_open[id].size() == 0) begin
        fail($sformatf("engine %s: read data on ID %0d with no read outstanding", name, id));
        return;
      end
      close_access(reads_open[id].pop_front());
    endfunction

    function void write_done(int id);
      nr_tb_region region;
      if (writes_open[id].size() == 0) begin
        fail($sformatf("engine %s: write response on ID %0d with no write outstanding", name, id));
        return;
      end
      region = writes_open[id].pop_front();
      if (region != null && region.kind == REGION_CQ) begin
        cq_responses[region.tag].push_back(now_cycle());
      end
      close_access(region);
    endfunction

    // A reset abandons every transfer in flight
    function void clear_open();
      for (int id = 0; id < 64; id++) begin
        reads_open[id].delete();
        writes_open[id].delete();
      end
      key_open.delete();
      walks_open.delete();
    endfunction

    // Host accesses under a key, page-table reads included, that have not
    // completed at the port
    function int unsigned open_under_key(int key);
      return key_open.exists(key) ? key_open[key] : 0;
    endfunction

    function int unsigned walks_under_key(int key);
      return walks_open.exists(key) ? walks_open[key] : 0;
    endfunction

    // Host accesses under a key issued since the start, page-table reads
    // included
    function int unsigned issued_under_key(int key);
      return key_issued.exists(key) ? key_issued[key] : 0;
    endfunction

    // Cycle of the latest read of a QP's SQ ring, or 0
    function longint unsigned last_sq_read(int qpn);
      return sq_read_cycle.exists(qpn) ? sq_read_cycle[qpn] : 0;
    endfunction

    // A QPN created again starts its WQE indices from zero
    function void forget_qp(int qpn);
      sq_read_cycle.delete(qpn);
      cqe_next.delete({qpn[23:0], 8'd0});
      cqe_next.delete({qpn[23:0], 8'd1});
    endfunction

    function string summary();
      return $sformatf("engine %s: %0d reads and %0d writes inside registered areas, %0d CQEs in order, %0d payload beats counted",
                       name, checked_reads, checked_writes, checked_cqes, watched_beats);
    endfunction
  endclass

  nr_tb_host_check host_checks[2];

  function automatic nr_tb_host_check host_check(int engine);
    if (host_checks[engine] == null) host_checks[engine] = new(engine);
    return host_checks[engine];
  endfunction

  nr_tb_engine engines[2];
  nr_tb_link link;

endpackage
