// =============================================================================
// nr_tb_check.sv
// Retry-count check and port frame log
// =============================================================================

// Classes of the checks share this package file.
/* verilator lint_off DECLFILENAME */

package nr_tb_chk_pkg;

  import nr_tb_pkg::*;
  import nr_tb_drv_pkg::*;

  localparam int unsigned StatusRetryExceeded = 12;
  localparam int unsigned StatusRnrRetryExceeded = 13;
  localparam int unsigned RnrRetryForever = 7;
  localparam longint unsigned SendSlack = 1024;

  function automatic bit is_request(int unsigned opcode);
    return opcode <= 8'h0c || opcode == 8'h13 || opcode == 8'h14;
  endfunction

  function automatic bit is_response(int unsigned opcode);
    return opcode >= 8'h0d && opcode <= 8'h12;
  endfunction

  // ---------------------------------------------------------------------------
  // Restart PSNs
  // ---------------------------------------------------------------------------

  // A Read or Atomic whose answers have not all arrived, with the next PSN
  // it expects
  class owed_answer;
    int unsigned first;
    int unsigned last;
    int unsigned next;
    bit          atomic;
  endclass

  // A cycle at which the requester may decide a restart, with the range of
  // PSNs that the restart may begin at
  class restart_cause;
    longint unsigned cycle;
    int unsigned     low;
    int unsigned     high;
    string           kind;

    function new(longint unsigned cycle, int unsigned low, int unsigned high, string kind);
      this.cycle = cycle;
      this.low   = low;
      this.high  = high;
      this.kind  = kind;
    endfunction
  endclass

  // The oldest unacknowledged PSN of one requester QP under go-back-N, from
  // the answers of one view (the receive port, or what the engine kept). An
  // answer acknowledges up to its PSN but never past the next answer owed by
  // the oldest Read or Atomic. An ACK or NAK past that answer is still
  // progress when it covers new PSNs (interface specification, section 9.4),
  // and covered keeps its PSN, so the PSNs behind the Read or Atomic count as
  // acknowledged once it has all its answers. Covered also takes the PSNs
  // that read responses and atomic acknowledges acknowledged, so an ACK that
  // repeats one of them is not progress. A read response at the next
  // PSN of a Read acknowledges that PSN, and acked takes it as covering
  // every PSN before it too, while floor does not. The interface
  // specification leaves that open, so a restart anywhere from floor + 1 to
  // acked + 1 is accepted and counted apart.
  class answer_view;
    int unsigned     acked;
    int unsigned     floor;
    int unsigned     covered;
    int unsigned     highest;
    bit              idle;
    longint unsigned armed;
    owed_answer      owed    [$];
    owed_answer      writing [$];
    restart_cause    causes  [$];

    function new(int unsigned start_psn);
      acked = (start_psn - 1) & 32'h00ff_ffff;
      floor = acked;
      covered = acked;
      highest = acked;
      idle = 1'b1;
    endfunction

    function int unsigned oldest();
      return (acked + 1) & 32'h00ff_ffff;
    endfunction

    // Every PSN before psn is acknowledged
    function bit acknowledged_before(int unsigned psn);
      return !psn_before(oldest(), psn);
    endfunction

    local function void add_cause(longint unsigned cycle, int unsigned low, int unsigned high,
                                  string kind);
      restart_cause cause;
      cause = new(cycle, low, high, kind);
      causes.push_back(cause);
      if (causes.size() > 256) void'(causes.pop_front());
    endfunction

    // A new request from first to last. The ACK timer starts with the first
    // packet sent while nothing is outstanding.
    function void sent(int unsigned first, int unsigned last, bit read, bit atomic,
                       longint unsigned cycle);
      owed_answer item;
      if (!psn_before(highest, last)) return;
      if (idle) begin
        idle  = 1'b0;
        armed = cycle;
      end
      highest = last;
      if (!read && !atomic) return;
      item = new;
      item.first = first;
      item.last = last;
      item.next = first;
      item.atomic = atomic;
      owed.push_back(item);
    endfunction

    // The current stretch without progress closes. It is kept as a timeout
    // cause when the ACK timer could have fired in it.
    local function void moved(longint unsigned cycle, longint unsigned timeout,
                              longint unsigned slack);
      if (!idle && timeout != 0 && armed + timeout <= cycle + slack) begin
        add_cause(armed + timeout > slack ? armed + timeout - slack : 0,
                  (floor + 1) & 32'h00ff_ffff, oldest(), "ACK timeout");
      end
      armed = cycle;
    endfunction

    // A Read or Atomic with all its answers may still be writing its data,
    // and it counts as unacknowledged until then (interface specification,
    // section 9.4). The port does not show when the writes end, so a restart
    // may also begin at its first PSN, and the ACK timer may run, until a
    // restart begins past it.
    local function void answered();
      writing.push_back(owed.pop_front());
      if (writing.size() > 64) void'(writing.pop_front());
    endfunction

    // A restart on the ACK timer of the current stretch leaves, and its
    // first packet starts a new stretch, because the fired timer is idle
    // until then. A restart that took an earlier timeout, which progress has
    // overtaken since, leaves the timer as that progress armed it, so the
    // current stretch goes on and may still run out (interface
    // specification, section 9.4).
    function void restarted(longint unsigned cycle, restart_cause taken);
      foreach (causes[i]) if (causes[i] == taken) return;
      armed = cycle;
    endfunction

    function void retire_writing(int unsigned psn);
      while (writing.size() != 0 && psn_before(writing[0].first, psn)) void'(writing.pop_front());
    endfunction

    local function bit allowed(int unsigned psn, int unsigned low);
      if (psn_before(oldest(), psn)) return 1'b0;
      if (!psn_before(psn, low)) return 1'b1;
      foreach (writing[i]) if (writing[i].first == psn) return 1'b1;
      return 1'b0;
    endfunction

    // The newest PSN that covered reaches without passing an owed answer
    local function int unsigned reachable();
      if (owed.size() != 0 && !psn_before(covered, owed[0].next)) begin
        return (owed[0].next - 1) & 32'h00ff_ffff;
      end
      return covered;
    endfunction

    local function void acknowledge(int unsigned psn, bit cumulative_floor);
      if (psn_before(acked, psn)) acked = psn;
      if (psn_before(covered, psn)) covered = psn;
      if (cumulative_floor && psn_before(floor, psn)) floor = psn;
      else if (psn == ((floor + 1) & 32'h00ff_ffff)) floor = psn;
    endfunction

    // Returns 1 when the answer is progress
    function bit answer(int unsigned opcode, int unsigned psn, int unsigned syndrome,
                        longint unsigned cycle, longint unsigned timeout,
                        longint unsigned slack);
      int unsigned previous;
      int unsigned expected;
      int unsigned reach;
      bit read_response;
      bit nak;
      bit past;
      bit fresh;
      previous = acked;
      read_response = opcode >= 8'h0d && opcode <= 8'h10;

      // Read responses
      if (read_response) begin
        if (owed.size() == 0) return 1'b0;
        expected = owed[0].next;
        if (psn == expected && !owed[0].atomic) begin
          if (psn_before(acked, psn)) begin
            moved(cycle, timeout, slack);
            acknowledge(psn, 1'b0);
          end
          owed[0].next = (psn + 1) & 32'h00ff_ffff;
          if (psn == owed[0].last) answered();
          if (psn_before(acked, reachable())) acknowledge(reachable(), 1'b1);
          idle = !psn_before(acked, highest) && writing.size() == 0;
          return 1'b1;
        end
        if (psn_before(expected, psn) && !psn_before(highest, psn)) begin
          add_cause(cycle, (floor + 1) & 32'h00ff_ffff, expected, "read-response gap");
        end
        return 1'b0;
      end

      // ACKs, atomic acknowledges and NAKs
      case (syndrome[7:5])
        3'b000: reach = psn;
        3'b001, 3'b011: reach = (psn - 1) & 32'h00ff_ffff;
        default: return 1'b0;
      endcase
      nak = syndrome[7:5] == 3'b011;
      if (nak && syndrome[4:0] != 5'd0) return 1'b0;
      if (psn_before(highest, reach)) return 1'b0;
      past = 1'b0;
      if (opcode == 8'h12 && owed.size() != 0 && owed[0].atomic && psn == owed[0].first) begin
        answered();
      end else if (owed.size() != 0 && !psn_before(reach, owed[0].next)) begin
        past = syndrome[7:5] == 3'b000;
      end
      fresh = psn_before(covered, reach);
      if (fresh) covered = reach;
      reach = reachable();
      if (fresh || psn_before(acked, reach)) moved(cycle, timeout, slack);
      if (psn_before(acked, reach)) acknowledge(reach, 1'b1);
      if (past) begin
        add_cause(cycle, (floor + 1) & 32'h00ff_ffff, oldest(),
                  "answer past an owed Read or Atomic");
      end
      if (nak) add_cause(cycle, (floor + 1) & 32'h00ff_ffff, oldest(), "sequence-error NAK");
      idle = !psn_before(acked, highest) && writing.size() == 0;
      return fresh || acked != previous;
    endfunction

    // The earliest cause after the one the previous restart took and no
    // later than cycle that allows a restart at psn, with a timeout of the
    // current stretch as one more candidate, or null. A restart that waited
    // may begin past the PSN of its cause, up to the current oldest
    // unacknowledged PSN, because the specification does not say which of
    // the two it takes.
    function restart_cause find_cause(int unsigned psn, longint unsigned after,
                                      longint unsigned cycle, longint unsigned timeout,
                                      longint unsigned slack);
      restart_cause found;
      longint unsigned due;
      found = null;
      foreach (causes[i]) begin
        if (causes[i].cycle <= after && after != 0) continue;
        if (causes[i].cycle > cycle) continue;
        if (!allowed(psn, causes[i].low)) continue;
        found = causes[i];
        break;
      end
      if (idle || timeout == 0) return found;
      due = armed + timeout > slack ? armed + timeout - slack : 0;
      if (due <= after) due = after + 1;
      if (due > cycle || (found != null && found.cycle <= due)) return found;
      if (!allowed(psn, (floor + 1) & 32'h00ff_ffff)) return found;
      found = new(due, (floor + 1) & 32'h00ff_ffff, oldest(), "ACK timeout");
      return found;
    endfunction

    function string describe(longint unsigned after);
      string text;
      text = $sformatf("oldest unacknowledged %06x", oldest());
      if (floor != acked) begin
        text = {text, $sformatf(" (%06x without read-response coverage)",
                                (floor + 1) & 32'h00ff_ffff)};
      end
      if (psn_before(acked, covered)) begin
        text = {text, $sformatf(", acknowledged up to %06x behind an owed answer", covered)};
      end
      if (!idle) text = {text, $sformatf(", ACK timer armed at %0d", armed)};
      foreach (causes[i]) begin
        if (causes[i].cycle <= after && after != 0) continue;
        text = {text, $sformatf(", %s at %0d for %06x..%06x", causes[i].kind, causes[i].cycle,
                                causes[i].low, causes[i].high)};
      end
      return text;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Retry counts
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class read_range;
    int unsigned first;
    int unsigned last;
  endclass

  // The last PSN of the newest WR known complete from a CQE, and the cycle of
  // that CQE
  class completed_mark;
    longint unsigned cycle;
    int unsigned     psn;
  endclass

  class retry_state;
    nr_tb_qp         owner;
    bit              started;
    bit              done;
    int unsigned     highest;
    int unsigned     last;
    int unsigned     acked;
    int unsigned     newest;
    int unsigned     retries;
    int unsigned     stalled;
    int unsigned     rnr_retries;
    bit              rnr_pending;
    longint unsigned rnr_cycle;
    longint unsigned sent_cycle;
    bit              mig_req;
    read_range       reads       [$];
    answer_view      port;
    answer_view      kept;
    longint unsigned restart_after;
    bit              resending;
    bit              overtaken;
    int unsigned     resend_next;
    int unsigned     firsts      [$];
    completed_mark   marks       [$];
    bit              settled_valid;
    int unsigned     settled;
    longint unsigned settled_cycle;
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // Watches the requester side of every QP at the stream ports. A Read
  // request stands for the PSNs of all its responses. A resend is a request
  // whose PSN lies at or below both the highest PSN sent and the last PSN of
  // the request sent before it, which takes in a Read reissued from inside
  // its own range.
  //
  // A resend after an RNR NAK is not a restart. The requester reads the
  // NAKed WQE again from its SQ ring after the backoff, while a restart
  // resends from its tracker records. So a resend is taken as an RNR retry
  // when an RNR NAK arrived since the previous resend and the QP's SQ ring
  // was read after both the first such NAK and the QP's previous request. Any other
  // resend is a restart (timeout, sequence-error NAK or read-response gap)
  // and is counted against the retry count. An RNR NAK that the engine
  // dropped for want of room is then followed by a timeout restart, which is
  // counted as one.
  //
  // Progress is an advance of the oldest unacknowledged PSN, as the
  // requester sees it: a read response exactly at the next PSN, or an ACK,
  // atomic acknowledge, RNR NAK or sequence-error NAK that covers new PSNs.
  // Coverage stops below the oldest Read whose responses have not all
  // arrived, because such an ACK means those responses were lost, but such
  // an ACK or sequence-error NAK still clears the counts when its PSN is
  // newer than every PSN acknowledged before. Out-of-
  // order read responses are not progress, because the requester drops them
  // while a restart is pending. A restart that begins past the next PSN the
  // check expects is progress as well. Progress clears both counts. Neither
  // count may pass its limit, and a WR that fails with RNR_RETRY_EXC_ERR must
  // find its count at the limit.
  //
  // The restarts are also counted since the newest PSN ever acknowledged at
  // the port last advanced, which no restart takes back. An ACK that only
  // repeats an acknowledged PSN is no progress there, so a WR that fails with
  // RETRY_EXC_ERR must find at least the retry count of such restarts. That
  // count can be higher than the engine's when the engine dropped the first
  // copy of an acknowledgement for want of room.
  //
  // A test whose link loses none of an engine's requests and none of the
  // answers toward it, with every peer QP in RTS, sets answers_kept for that
  // engine. Whatever either engine drops inside for want of room must then
  // be recovered by the resends, so a RETRY_EXC_ERR at that engine fails
  // whatever the count.
  //
  // A migration starts both counts again. It shows at the ports as the first
  // request of the QP with MigReq set after requests without it, and that
  // request, the resend on the new path, is not a restart. The path migrated
  // event is not used because the driver may read it after later restarts.
  //
  // Every restart must also begin at the oldest unacknowledged PSN
  // (interface specification, section 9.4), taken from the answers that the
  // engine passed on to its requester, so an answer dropped inside the
  // engine for room is not counted. An answer counts from the cycle the
  // requester acts on it, because one can wait there behind another
  // response for longer than SendSlack. The first beat of the restart must
  // follow a cause that allows its PSN: a sequence-error NAK, a gap in read
  // responses, an ACK or atomic acknowledge past a Read or Atomic still owed
  // answers, or the ACK timer, which may fire once a stretch without
  // progress has lasted the QP's timeout. A stretch starts at the progress
  // that began it, or at the first packet sent while nothing was
  // outstanding, and SendSlack cycles are allowed for a packet between its
  // send and its first beat at the port, beside every cycle in which the
  // port held tready low over the QP's timeout before it. A fired timer
  // starts again with the restart's first packet. A resend that goes on at a
  // later PSN, having skipped only PSNs acknowledged in the meantime, is not
  // a new restart. Causes are taken in order, each by one
  // restart at most. Where the specification leaves the PSN open (a
  // restart that waited, a Read or Atomic still writing its data, a read
  // response that covers earlier PSNs) the restart is accepted and counted
  // apart. Resends after an RNR NAK and on a migrated path are not restarts
  // and are not held to this.
  //
  // No request may carry a PSN of a WR that has completed (interface
  // specification, section 9.4), which also means no request once every WR
  // has completed and none is posted. Every WR sends one message, so the
  // first PSN of each new message is kept in posting order, and a successful
  // send CQE with WQE index k marks every PSN up to the end of message k as
  // complete. A resend of a complete PSN fails once SendSlack cycles have
  // passed from that CQE to the resend's send, which allows for a resend
  // decided just before the last answer arrived.
  class nr_tb_retry_check extends nr_tb_port_observer;
    nr_tb_env           env;
    int unsigned        restarts;
    int unsigned        rnr_resends;
    int unsigned        exhausted;
    int unsigned        migrations;
    int unsigned        restart_checks;
    int unsigned        timer_restarts;
    int unsigned        dropped_restarts;
    int unsigned        open_restarts;
    int unsigned        wrong_restarts;
    int unsigned        continued_resends;
    int unsigned        skipped_resends;
    int unsigned        completed_resends;
    string              first_wrong;
    string              first_completed;
    bit                 answers_kept[2];
    local retry_state   states    [2][int unsigned];

    function new(nr_tb_env env);
      this.env = env;
    endfunction

    // A QPN destroyed and created again starts with a fresh state
    local function retry_state state(int engine, nr_tb_qp qp);
      retry_state s;
      int unsigned qpn;
      qpn = int'(qp.qpn);
      if (!states[engine].exists(qpn) || states[engine][qpn].owner != qp) begin
        s = new;
        s.owner = qp;
        s.acked = (qp.sq_psn - 1) & 32'h00ff_ffff;
        s.newest = s.acked;
        s.port = new(qp.sq_psn);
        s.kept = new(qp.sq_psn);
        states[engine][qpn] = s;
      end
      return states[engine][qpn];
    endfunction

    local function nr_tb_qp find_qp(int engine, int unsigned qpn);
      if (!env.drivers[engine].qps.exists(int'(qpn))) return null;
      return env.drivers[engine].qps[int'(qpn)];
    endfunction

    local function nr_tb_qp find_by_dest(int engine, int unsigned dest_qpn);
      foreach (env.drivers[engine].qps[qpn]) begin
        if (env.drivers[engine].qps[qpn].dest_qpn == int'(dest_qpn)) begin
          return env.drivers[engine].qps[qpn];
        end
      end
      return null;
    endfunction

    local function longint unsigned ack_timeout(int engine, nr_tb_qp qp);
      if (qp.timeout == 0) return 0;
      return 64'(env.drivers[engine].ack_ticks[qp.timeout]) * 64'(env.drivers[engine].ack_tick);
    endfunction

    // The earliest cycle at which a request whose first beat left at cycle
    // can have been sent, allowing for the cycles in which the transmit port
    // held tready low over the QP's timeout before it
    local function longint unsigned send_cycle(int engine, nr_tb_qp qp, longint unsigned cycle);
      longint unsigned window;
      longint unsigned held;
      window = ack_timeout(engine, qp) + SendSlack;
      held = tx_held_since(engine, cycle > window ? cycle - window : 0);
      return cycle > held ? cycle - held : 0;
    endfunction

    local function void check_restart(int engine, nr_tb_qp qp, retry_state s,
                                      nr_tb_frame_info info);
      restart_cause cause;
      string text;
      restart_checks++;
      cause = s.kept.find_cause(info.psn, s.restart_after, info.first_cycle,
                                ack_timeout(engine, qp), SendSlack);
      if (cause != null) begin
        s.restart_after = cause.cycle;
        s.kept.retire_writing(info.psn);
        if (cause.kind == "ACK timeout") begin
          timer_restarts++;
          s.kept.restarted(send_cycle(engine, qp, info.first_cycle), cause);
        end
        if (info.psn != cause.high) open_restarts++;
        if (s.kept.oldest() != s.port.oldest()) dropped_restarts++;
        return;
      end
      wrong_restarts++;
      text = $sformatf(
          "engine %s QP %h: restart from PSN %06x at cycle %0d, no cause allows it. Kept answers: %s. Receive port: %s",
          env.drivers[engine].name(), qp.qpn, info.psn, info.first_cycle,
          s.kept.describe(s.restart_after), s.port.describe(s.restart_after));
      if (wrong_restarts <= 16) $display("[check] cycle %0d %s", info.last_cycle, text);
      if (first_wrong == "") first_wrong = text;
    endfunction

    // Answers as the requester of engine took them
    function void kept_answer(int engine, int unsigned opcode, int unsigned qpn, int unsigned psn,
                              int unsigned syndrome, longint unsigned cycle);
      nr_tb_qp qp;
      retry_state s;
      qp = find_qp(engine, qpn);
      if (qp == null) return;
      s = state(engine, qp);
      if (s.done) return;
      void'(s.kept.answer(opcode, psn, syndrome, cycle, ack_timeout(engine, qp), SendSlack));
    endfunction

    local function void retire_reads(retry_state s);
      while (s.reads.size() != 0 && !psn_before(s.acked, s.reads[0].last)) begin
        void'(s.reads.pop_front());
      end
    endfunction

    local function void advance(retry_state s, int unsigned psn);
      if (!psn_before(s.newest, psn)) return;
      s.newest = psn;
      s.stalled = 0;
    endfunction

    // An ACK or sequence-error NAK that acknowledges a PSN newer than every
    // PSN acknowledged before is progress also when it lies past a Read or
    // Atomic still owed answers (interface specification, section 9.4), so
    // fresh clears the counts although the acknowledged PSN stops below it.
    local function void progress(retry_state s, int unsigned psn, bit fresh_counts);
      int unsigned limit;
      if (fresh_counts && psn_before(s.newest, psn)) begin
        s.retries = 0;
        s.rnr_retries = 0;
      end
      advance(s, psn);
      limit = psn;
      foreach (s.reads[i]) begin
        if (!psn_before(s.acked, s.reads[i].last)) continue;
        if (psn_before(s.acked, s.reads[i].first)) begin
          if (!psn_before(psn, s.reads[i].first)) limit = (s.reads[i].first - 1) & 32'h00ff_ffff;
        end else begin
          // The oldest Read is partly answered, so an ACK covers nothing
          // past its next response
          limit = s.acked;
        end
        break;
      end
      if (!psn_before(s.acked, limit)) return;
      s.acked = limit;
      s.retries = 0;
      s.rnr_retries = 0;
      retire_reads(s);
    endfunction

    // Keeps the PSN range of a Read that is not fully answered, in PSN order.
    // A Read reissued from inside its range keeps the range it already has.
    local function void note_read(retry_state s, int unsigned first, int unsigned last);
      read_range range;
      int position;
      if (!psn_before(s.acked, last)) return;
      position = s.reads.size();
      foreach (s.reads[i]) begin
        if (s.reads[i].last == last) return;
        if (psn_before(last, s.reads[i].last)) begin
          position = i;
          break;
        end
      end
      range = new;
      range.first = first;
      range.last = last;
      s.reads.insert(position, range);
    endfunction

    local function void read_response(retry_state s, int unsigned psn);
      if (psn == ((s.newest + 1) & 32'h00ff_ffff)) advance(s, psn);
      if (psn != ((s.acked + 1) & 32'h00ff_ffff)) return;
      s.acked = psn;
      s.retries = 0;
      s.rnr_retries = 0;
      retire_reads(s);
    endfunction

    local function bit starts_message(int unsigned opcode);
      return opcode inside {8'h00, 8'h04, 8'h05, 8'h06, 8'h0a, 8'h0b, 8'h0c, 8'h13, 8'h14};
    endfunction

    // Takes the completions whose CQE came more than SendSlack cycles before
    // cycle
    local function void settle(retry_state s, longint unsigned cycle);
      while (s.marks.size() != 0 && s.marks[0].cycle + SendSlack < cycle) begin
        if (!s.settled_valid || psn_before(s.settled, s.marks[0].psn)) begin
          s.settled = s.marks[0].psn;
          s.settled_cycle = s.marks[0].cycle;
        end
        s.settled_valid = 1'b1;
        void'(s.marks.pop_front());
      end
    endfunction

    local function void check_completed(int engine, nr_tb_qp qp, retry_state s,
                                        nr_tb_frame_info info);
      string text;
      settle(s, send_cycle(engine, qp, info.first_cycle));
      if (!s.settled_valid || psn_before(s.settled, info.psn)) return;
      completed_resends++;
      text = $sformatf(
          "engine %s QP %h: request at PSN %06x at cycle %0d, the WRs up to PSN %06x completed at cycle %0d",
          env.drivers[engine].name(), qp.qpn, info.psn, info.first_cycle, s.settled,
          s.settled_cycle);
      if (completed_resends <= 16) $display("[check] cycle %0d %s", info.last_cycle, text);
      if (first_completed == "") first_completed = text;
    endfunction

    local function void transmitted(int engine, nr_tb_frame_info info);
      nr_tb_qp peer;
      nr_tb_qp qp;
      retry_state s;
      int unsigned stop;
      bit migrated;
      bit rnr_resend;
      bit continued;
      bit skipped;
      bit resent;
      longint unsigned sq_read;
      peer = find_qp(1 - engine, info.dest_qpn);
      if (peer != null) begin
        qp = find_qp(engine, int'(peer.dest_qpn));
      end else begin
        // The peer's driver forgets its QPs when that engine is reset, so the
        // sender is then found by its own destination QPN
        qp = find_by_dest(engine, info.dest_qpn);
      end
      if (qp == null) return;
      s = state(engine, qp);
      if (s.done) return;
      migrated = s.started && info.mig_req && !s.mig_req;
      if (migrated) begin
        migrations++;
        s.retries = 0;
        s.stalled = 0;
        s.rnr_retries = 0;
        s.rnr_pending = 1'b0;
      end
      stop = info.psn;
      if (info.opcode == 8'h0c && info.dma_length > qp.mtu_bytes()) begin
        stop = (info.psn + (info.dma_length + qp.mtu_bytes() - 1) / qp.mtu_bytes() - 1)
            & 32'h00ff_ffff;
      end
      s.port.sent(info.psn, stop, info.opcode == 8'h0c, info.opcode inside {8'h13, 8'h14},
                  send_cycle(engine, qp, info.first_cycle));
      s.kept.sent(info.psn, stop, info.opcode == 8'h0c, info.opcode inside {8'h13, 8'h14},
                  send_cycle(engine, qp, info.first_cycle));
      continued = 1'b0;
      // A new request can leave inside a resend, and the resend then goes on
      // where it stopped. The specification does not order the two, so the
      // rest of the resend is taken as part of it, not as a new restart.
      // A resend also skips the PSNs that the engine took acknowledges for
      // while it ran, so it may go on at any later PSN that leaves no
      // unacknowledged PSN behind.
      skipped = s.resending && psn_before(s.last, info.psn)
          && info.psn != ((s.last + 1) & 32'h00ff_ffff) && !psn_before(s.highest, info.psn)
          && !migrated && s.kept.acknowledged_before(info.psn);
      if (s.resending && s.overtaken && psn_before((s.resend_next - 1) & 32'h00ff_ffff, info.psn)
          && !psn_before(s.highest, info.psn)
          && (info.psn == s.resend_next || s.kept.acknowledged_before(info.psn))) begin
        skipped = info.psn != s.resend_next;
        continued = 1'b1;
      end
      if (continued) continued_resends++;
      if (skipped) skipped_resends++;
      resent = 1'b0;
      if (!s.started || psn_before(s.highest, info.psn)) begin
        if (starts_message(info.opcode)) s.firsts.push_back(info.psn);
        if (s.resending) s.overtaken = 1'b1;
        s.started = 1'b1;
        s.highest = stop;
      end else begin
        check_completed(engine, qp, s, info);
        if (!psn_before(s.last, info.psn) && !migrated && !continued) begin
          resent = 1'b1;
          sq_read = host_check(engine).last_sq_read(qp.qpn);
          rnr_resend = s.rnr_pending && sq_read > s.rnr_cycle && sq_read > s.sent_cycle;

          // A go-back-N restart begins where the requester has taken every
          // answer before it, so the acknowledged PSN is set to the PSN
          // before the restart. It moves back when the engine dropped
          // answers it could not store, and forward when the engine kept
          // answers taken before an earlier restart while the resent ones
          // were lost. A forward move is progress, because the requester has
          // acknowledged PSNs that the check still held open, and the Reads
          // it passes are no longer owed. A resend after an RNR NAK begins at
          // the first PSN of its message, which the NAK may already have
          // acknowledged, so it leaves the acknowledged PSN alone.
          if (rnr_resend) begin
            rnr_resends++;
            s.rnr_retries++;
          end else begin
            if (psn_before((s.acked + 1) & 32'h00ff_ffff, info.psn)) begin
              s.retries = 0;
              s.rnr_retries = 0;
            end
            // An RNR NAK since the last resend can also have rewound the QP
            // to the first PSN of its message, so that resend is not held to
            // the restart rule
            if (!s.rnr_pending) check_restart(engine, qp, s, info);
            s.acked = (info.psn - 1) & 32'h00ff_ffff;
            retire_reads(s);
            restarts++;
            s.retries++;
            s.stalled++;
          end
          s.rnr_pending = 1'b0;
          if (s.retries > qp.retry) begin
            fail($sformatf(
                 "engine %s QP %h: restart %0d from PSN %h without progress, retry count %0d",
                 env.drivers[engine].name(),
                 qp.qpn,
                 s.retries,
                 info.psn,
                 qp.retry
                 ));
          end
          if (qp.rnr_retry != RnrRetryForever && s.rnr_retries > qp.rnr_retry) begin
            fail($sformatf(
                 "engine %s QP %h: resend %0d after an RNR NAK from PSN %h, RNR retry count %0d",
                 env.drivers[engine].name(),
                 qp.qpn,
                 s.rnr_retries,
                 info.psn,
                 qp.rnr_retry
                 ));
          end
        end
        // A jump forward inside the PSNs already sent skips PSNs that a
        // restart must resend, so it is held to the restart rule too
        if (psn_before(s.last, info.psn) && info.psn != ((s.last + 1) & 32'h00ff_ffff) && !migrated
            && !skipped)
          check_restart(engine, qp, s, info);
        if (psn_before(s.highest, stop)) s.highest = stop;
      end
      if (resent) begin
        s.resending = 1'b1;
        s.overtaken = 1'b0;
      end
      if (resent || skipped || (s.resending && info.psn == s.resend_next)) begin
        s.resend_next = (stop + 1) & 32'h00ff_ffff;
      end
      if (psn_before(s.highest, s.resend_next)) s.resending = 1'b0;
      if (info.opcode == 8'h0c) note_read(s, info.psn, stop);
      s.last = stop;
      s.sent_cycle = info.last_cycle;
      s.mig_req = info.mig_req;
    endfunction

    local function void received(int engine, nr_tb_frame_info info);
      nr_tb_qp qp;
      retry_state s;
      qp = find_qp(engine, info.dest_qpn);
      if (qp == null) return;
      s = state(engine, qp);
      if (s.done) return;
      void'(s.port.answer(info.opcode, info.psn, info.syndrome, info.last_cycle,
                          ack_timeout(engine, qp), SendSlack));
      if (info.opcode >= 8'h0d && info.opcode <= 8'h10) begin
        read_response(s, info.psn);
        return;
      end
      case (info.syndrome[7:5])
        3'b000: progress(s, info.psn, 1'b1);
        3'b001: begin
          progress(s, (info.psn - 1) & 32'h00ff_ffff, 1'b0);
          if (!s.rnr_pending) s.rnr_cycle = info.last_cycle;
          s.rnr_pending = 1'b1;
        end
        3'b011: if (info.syndrome[4:0] == 5'd0) progress(s, (info.psn - 1) & 32'h00ff_ffff, 1'b1);
        default: ;
      endcase
    endfunction

    virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                     nr_tb_frame_info info);
      if (transmit && is_request(info.opcode)) transmitted(engine, info);
      else if (!transmit && is_response(info.opcode)) received(engine, info);
    endfunction

    function void completion(int engine, bit [511:0] line);
      int unsigned qpn;
      int unsigned status;
      int unsigned index;
      nr_tb_qp qp;
      retry_state s;
      completed_mark mark;
      qpn = line[16*8+:32];
      status = line[62*8+:8];
      index = line[24*8+:16];
      if (line[61*8+7]) return;
      qp = find_qp(engine, qpn);
      if (qp == null || !states[engine].exists(qpn)) return;
      s = states[engine][qpn];
      if (s.owner != qp) return;
      if (s.done) return;
      if (status == 0 && index < s.firsts.size() && s.firsts.size() < 32'h10000) begin
        mark = new;
        mark.cycle = now_cycle();
        mark.psn = index + 1 < s.firsts.size() ? (s.firsts[index+1] - 1) & 32'h00ff_ffff : s.highest;
        s.marks.push_back(mark);
      end
      if (status == StatusRetryExceeded) begin
        exhausted++;
        s.done = 1'b1;
        if (answers_kept[engine]) begin
          fail($sformatf(
               "engine %s QP %h: RETRY_EXC_ERR after %0d restarts counted, with none of its requests or answers lost on the link",
               env.drivers[engine].name(),
               qpn,
               s.retries
               ));
        end
        if (s.stalled < qp.retry) begin
          fail($sformatf(
               "engine %s QP %h: RETRY_EXC_ERR after %0d restarts since PSN %h was first acknowledged, retry count %0d",
               env.drivers[engine].name(),
               qpn,
               s.stalled,
               s.newest,
               qp.retry
               ));
        end
      end else if (status == StatusRnrRetryExceeded) begin
        exhausted++;
        s.done = 1'b1;
        if (s.rnr_retries != qp.rnr_retry || !s.rnr_pending) begin
          fail($sformatf(
               "engine %s QP %h: RNR_RETRY_EXC_ERR after %0d resends after RNR NAKs, RNR retry count %0d, %s",
               env.drivers[engine].name(),
               qpn,
               s.rnr_retries,
               qp.rnr_retry,
               s.rnr_pending ? "an RNR NAK since the last resend" : "no RNR NAK since the last resend"
               ));
        end
      end else if (status != 0) begin
        s.done = 1'b1;
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Immediate data
  // ---------------------------------------------------------------------------

  import "DPI-C" function int nr_ref_check_immediate(
    int engine,
    int dest_qpn,
    int write,
    int value,
    int solicited
  );

  // Every request with ImmDt that an engine sends is checked against the WR
  // it came from. A mismatch is reported at once and fails the test at its
  // end, so that a test still shows the rest of its outcome.
  class nr_tb_immediate_check extends nr_tb_port_observer;
    int unsigned checked;
    int unsigned mismatches;
    string       first_mismatch;

    virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                     nr_tb_frame_info info);
      string text;
      if (!transmit || !info.has_immediate) return;
      checked++;
      if (nr_ref_check_immediate(engine, int'(info.dest_qpn), int'(info.opcode >= 8'h06),
                                 int'(info.immediate), int'(info.solicited)) == 0) begin
        return;
      end
      text = nr_ref_message();
      mismatches++;
      if (mismatches <= 8) $display("[check] cycle %0d %s", info.last_cycle, text);
      if (first_mismatch == "") first_mismatch = text;
    endfunction
  endclass

  class nr_tb_answer_link extends nr_tb_answer_observer;
    nr_tb_retry_check retry;

    function new(nr_tb_retry_check retry);
      this.retry = retry;
    endfunction

    virtual function void answer(int engine, int unsigned opcode, int unsigned qpn,
                                 int unsigned psn, int unsigned syndrome, longint unsigned cycle);
      if (opcode >= 8'h0d && opcode <= 8'h12) begin
        retry.kept_answer(engine, opcode, qpn, psn, syndrome, cycle);
      end
    endfunction
  endclass

  class nr_tb_cqe_link extends nr_tb_cqe_observer;
    nr_tb_retry_check retry;

    function new(nr_tb_retry_check retry);
      this.retry = retry;
    endfunction

    virtual function void cqe(int engine, int cqn, bit [511:0] line);
      retry.completion(engine, line);
    endfunction
  endclass

  // Prints what the running checks saw, so a log shows that they ran
  class nr_tb_check_summary extends nr_tb_final_check;
    nr_tb_retry_check     retry;
    nr_tb_immediate_check immediate;

    function new(nr_tb_retry_check retry, nr_tb_immediate_check immediate);
      this.retry = retry;
      this.immediate = immediate;
    endfunction

    virtual function string run();
      for (int e = 0; e < 2; e++) $display("[check] %s", host_check(e).summary());
      $display(
          "[check] %0d restarts and %0d resends after RNR NAKs counted, %0d retry limits reached, %0d migrations",
          retry.restarts, retry.rnr_resends, retry.exhausted, retry.migrations);
      $display(
          "[check] %0d restart PSNs checked, %0d on the ACK timer, %0d with answers seen at the port and not yet taken by the engine, %0d from a PSN other than that of their cause (cases the specification leaves open), %0d without a cause, %0d resends continued after a new request, %0d resends continued past acknowledged PSNs",
          retry.restart_checks, retry.timer_restarts, retry.dropped_restarts, retry.open_restarts,
          retry.wrong_restarts, retry.continued_resends, retry.skipped_resends);
      $display("[check] %0d requests at PSNs of completed WRs", retry.completed_resends);
      $display("[check] %0d requests with immediate data checked, %0d mismatches",
               immediate.checked, immediate.mismatches);
      if (retry.wrong_restarts != 0) begin
        return $sformatf("%0d restarts that no cause allows at their PSN and cycle, first: %s",
                         retry.wrong_restarts, retry.first_wrong);
      end
      if (retry.completed_resends != 0) begin
        return $sformatf("%0d requests at PSNs of completed WRs, first: %s",
                         retry.completed_resends, retry.first_completed);
      end
      if (immediate.mismatches != 0) begin
        return $sformatf("%0d requests with wrong immediate data or SE, first: %s",
                         immediate.mismatches, immediate.first_mismatch);
      end
      return "";
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Copies of Read requests at the responder
  // ---------------------------------------------------------------------------

  // Cycles after a copy enters the response unit within which a response at
  // or after its PSN may have been handed to the response lane before the
  // copy got there. The datasheet of nr_pkt gives only the idle case (15
  // cycles), so this is twice the largest time from a read response's first
  // offer on the response lane to its first beat at the port, 18 cycles in
  // read_dup_held seeds 1 to 6. A run that measures more fails. The copy's
  // own time from the port to the response unit is measured per copy and
  // added, because it grows when the response unit holds its input.
  localparam longint unsigned CopyQuiet = 2 * 18;

  // One copy of a Read request. Guarded when no response of the Read at or
  // after its PSN had left the port when it arrived.
  class read_copy;
    int unsigned     qpn;
    int unsigned     psn;
    longint unsigned arrival;
    bit              guarded;
    bit              closed;
    bit              answered;
    longint unsigned answer_cycle;
    longint unsigned intake;
    bit              sent    [int unsigned];
  endclass

  // One Read of a responder QP, known by its last PSN. top is the furthest
  // response sent, counted from first, or -1.
  class read_copy_read;
    int unsigned     first;
    int unsigned     last;
    int              top;
    longint unsigned arrival;
    read_copy        copies[$];
  endclass

  class read_copy_qp;
    read_copy_read by_last[int unsigned];
    read_copy_read reads  [$];
  endclass

  // At the ports of the responder engine, every copy that arrives with no
  // response at or after its PSN sent, and whose first such response leaves
  // more than CopyQuiet cycles after the copy entered the response unit,
  // must be followed by each response PSN at or after its own once. A later
  // copy that arrives after such a response has left, or is answered within
  // CopyQuiet cycles, may ask for those PSNs again, so it ends the watch of
  // every earlier copy of its Read.
  class nr_tb_read_copy_check extends nr_tb_port_observer;
    nr_tb_env          env;
    int                engine;
    int unsigned       reads;
    int unsigned       copies;
    int unsigned       guarded;
    int unsigned       decided;
    int unsigned       twice;
    string             first_twice;
    int unsigned       unmatched;
    bit                printed;
    longint unsigned   lane_worst;
    longint unsigned   lane_count;
    longint unsigned   intake_worst;
    int unsigned       intake_missing;
    local bit          intake_used[int];
    longint            answers [$];
    longint            delays  [$];
    longint            guarded_delays[$];
    local read_copy_qp table_of[int unsigned];
    local int unsigned owner   [int unsigned];

    function new(nr_tb_env env, int engine);
      this.env = env;
      this.engine = engine;
      lane_probe_on = 1'b1;
    endfunction

    local function int unsigned span(int unsigned from, int unsigned to);
      return (to - from) & 32'h00ff_ffff;
    endfunction

    local function void request(nr_tb_frame_info info);
      nr_tb_qp qp;
      read_copy_read read;
      read_copy copy;
      int unsigned mtu;
      int unsigned last;
      qp = env.drivers[engine].qps.exists(int'(info.dest_qpn)) ?
          env.drivers[engine].qps[int'(info.dest_qpn)] : null;
      if (qp == null) return;
      owner[32'(qp.dest_qpn)] = info.dest_qpn;
      mtu = qp.mtu_bytes();
      last = info.dma_length == 0 ? info.psn :
          (info.psn + (info.dma_length + mtu - 1) / mtu - 1) & 32'h00ff_ffff;

      if (!table_of.exists(info.dest_qpn)) table_of[info.dest_qpn] = new;

      // A new Read
      if (!table_of[info.dest_qpn].by_last.exists(last)) begin
        read = new;
        read.first = info.psn;
        read.last = last;
        read.top = -1;
        read.arrival = info.last_cycle;
        table_of[info.dest_qpn].by_last[last] = read;
        table_of[info.dest_qpn].reads.push_back(read);
        reads++;
        return;
      end

      // A copy
      read = table_of[info.dest_qpn].by_last[last];
      if (psn_before(info.psn, read.first)) begin
        if (read.top >= 0) read.top += int'(span(info.psn, read.first));
        read.first = info.psn;
      end
      copy = new;
      copy.qpn = info.dest_qpn;
      copy.psn = info.psn;
      copy.arrival = info.last_cycle;
      copy.guarded = read.top < int'(span(read.first, info.psn));
      copies++;
      if (!copy.guarded) begin
        foreach (read.copies[i]) read.copies[i].closed = 1'b1;
      end else begin
        guarded++;
      end
      read.copies.push_back(copy);
    endfunction

    local function void lane_time(nr_tb_frame_info info);
      nr_tb_lane_event offer;
      while (lane_offers[engine].size() != 0) begin
        offer = lane_offers[engine].pop_front();
        if (offer.psn == info.psn && offer.opcode == info.opcode) begin
          lane_count++;
          if (info.first_cycle - offer.cycle > lane_worst) begin
            lane_worst = info.first_cycle - offer.cycle;
          end
          return;
        end
        unmatched++;
      end
      unmatched++;
    endfunction

    local function void response(nr_tb_frame_info info);
      int unsigned qpn;
      read_copy_read read;
      read_copy copy;
      lane_time(info);
      if (!owner.exists(info.dest_qpn)) return;
      qpn = owner[info.dest_qpn];
      read = null;
      for (int i = table_of[qpn].reads.size() - 1; i >= 0 && read == null; i--) begin
        if (span(table_of[qpn].reads[i].first, info.psn) <=
            span(table_of[qpn].reads[i].first, table_of[qpn].reads[i].last)) begin
          read = table_of[qpn].reads[i];
        end
      end
      if (read == null) return;
      if (read.top < 0) answers.push_back(longint'(info.first_cycle) - longint'(read.arrival));
      if (int'(span(read.first, info.psn)) > read.top) read.top = int'(span(read.first, info.psn));
      foreach (read.copies[i]) begin
        copy = read.copies[i];
        if (span(read.first, info.psn) < span(read.first, copy.psn)) continue;
        if (!copy.answered) begin
          copy.answered = 1'b1;
          copy.answer_cycle = info.first_cycle;
          copy.intake = intake_of(copy);
          delays.push_back(longint'(info.first_cycle) - longint'(copy.arrival));
          if (copy.guarded) begin
            guarded_delays.push_back(longint'(info.first_cycle) - longint'(copy.arrival));
            if (info.first_cycle > copy.intake + CopyQuiet) decided++;
          end

          // This response may have been handed on before the copy got to
          // the response unit, and then the copy may ask for its PSNs again
          if (info.first_cycle <= copy.intake + CopyQuiet) begin
            for (int j = 0; j < i; j++) read.copies[j].closed = 1'b1;
          end
        end
        if (copy.sent.exists(info.psn) && copy.guarded && !copy.closed &&
            copy.answer_cycle > copy.intake + CopyQuiet) begin
          twice++;
          if (first_twice == "") begin
            first_twice = $sformatf(
                "QP %06h: copy of a Read at PSN %06h arrived at cycle %0d with no response at or after it sent, first such response at cycle %0d, response PSN %06h sent again at cycle %0d%s",
                copy.qpn, copy.psn, copy.arrival, copy.answer_cycle, info.psn,
                info.first_cycle, intake_text(copy));
            $display("[check] %s", first_twice);
          end
        end
        copy.sent[info.psn] = 1'b1;
      end
    endfunction

    // The first entry into the response unit at the copy's PSN since it
    // arrived, else its arrival
    local function longint unsigned intake_of(read_copy copy);
      foreach (dup_intakes[engine][i]) begin
        if (intake_used.exists(i) || dup_intakes[engine][i].psn != copy.psn ||
            dup_intakes[engine][i].cycle < copy.arrival)
          continue;
        intake_used[i] = 1'b1;
        if (dup_intakes[engine][i].cycle - copy.arrival > intake_worst) begin
          intake_worst = dup_intakes[engine][i].cycle - copy.arrival;
        end
        return dup_intakes[engine][i].cycle;
      end
      intake_missing++;
      return copy.arrival;
    endfunction

    local function string intake_text(read_copy copy);
      return $sformatf(" (copy taken by the response unit at cycle %0d)", copy.intake);
    endfunction

    virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                     nr_tb_frame_info info);
      if (engine != this.engine) return;
      if (!transmit && info.opcode == 8'h0c) request(info);
      if (transmit && info.opcode >= 8'h0d && info.opcode <= 8'h10) response(info);
    endfunction

    // Sorted with an offset, because a response can start before the copy
    // that it follows has arrived
    local function string median_max(longint values[$]);
      longint unsigned sorted[$];
      if (values.size() == 0) return "none";
      foreach (values[i]) sorted.push_back(64'(values[i] + 64'sh1_0000_0000));
      sorted.sort();
      return $sformatf("median %0d, maximum %0d",
                       longint'(sorted[sorted.size()/2]) - 64'sh1_0000_0000,
                       longint'(sorted[sorted.size()-1]) - 64'sh1_0000_0000);
    endfunction

    function void print_summary();
      if (printed) return;
      printed = 1'b1;
      $display("[check] %s", summary());
    endfunction

    function string summary();
      return $sformatf(
          "%0d Reads at engine %s, first request to first response %s cycles. %0d copies (%0d unanswered), %0d with no response at or after their PSN sent, %0d of them first answered more than %0d cycles after entering the response unit, %0d response PSNs sent twice after such a copy. Copy to first response at or after its PSN: %s cycles; for the copies with nothing sent: %s cycles. Lane offer to port: %0d read responses, at most %0d cycles, %0d unmatched. Copy at the port to the response unit: at most %0d cycles, %0d copies not seen there",
          reads, env.drivers[engine].name(), median_max(answers), copies, copies - delays.size(),
          guarded, decided, CopyQuiet, twice, median_max(delays), median_max(guarded_delays),
          lane_count, lane_worst, unmatched, intake_worst, intake_missing);
    endfunction
  endclass

  class nr_tb_read_copy_result extends nr_tb_final_check;
    nr_tb_read_copy_check check;

    function new(nr_tb_read_copy_check check);
      this.check = check;
    endfunction

    virtual function string run();
      check.print_summary();
      if (check.twice != 0) begin
        return {"response sent twice after a copy of its Read: ", check.first_twice};
      end
      if (check.unmatched != 0) begin
        return $sformatf("%0d read responses at the port and lane offers did not match",
                         check.unmatched);
      end
      if (check.lane_worst > CopyQuiet) begin
        return $sformatf(
            "a read response took %0d cycles from the lane to the port, above the %0d of the copy check",
            check.lane_worst, CopyQuiet);
      end
      if (check.decided == 0) return "no copy of a Read met the condition of the copy check";
      return "";
    endfunction
  endclass

  class nr_tb_read_copy_report extends nr_tb_fail_report;
    nr_tb_read_copy_check check;

    function new(nr_tb_read_copy_check check);
      this.check = check;
    endfunction

    virtual function void report();
      check.print_summary();
    endfunction
  endclass

  nr_tb_retry_check      retry_check;
  nr_tb_immediate_check  immediate_check;
  nr_tb_read_copy_check  read_copy_check;
  nr_tb_read_copy_result read_copy_result;
  nr_tb_read_copy_report read_copy_report;

  function automatic void start_checks(nr_tb_env env);
    nr_tb_cqe_link cqe_link;
    nr_tb_answer_link answer_link;
    nr_tb_check_summary summary;
    if (retry_check != null) begin
      retry_check.env = env;
      if (read_copy_check != null) read_copy_check.env = env;
      return;
    end
    retry_check = new(env);
    add_port_observer(retry_check);
    immediate_check = new;
    add_port_observer(immediate_check);
    cqe_link = new(retry_check);
    cqe_observers.push_back(cqe_link);
    answer_link = new(retry_check);
    answer_observers.push_back(answer_link);
    summary = new(retry_check, immediate_check);
    add_final_check(summary);
    if ($test$plusargs("read_copy_check")) begin
      read_copy_check = new(env, 1);
      add_port_observer(read_copy_check);
      read_copy_result = new(read_copy_check);
      add_final_check(read_copy_result);
      read_copy_report = new(read_copy_check);
      fail_reports.push_back(read_copy_report);
    end
  endfunction

  // Arms the bytes [va, va + length) of a buffer in the host check of its
  // engine, page by page through its physical pages
  function automatic void arm_buffer(nr_tb_buffer buffer, longint unsigned va, int unsigned length);
    longint unsigned first_page;
    longint unsigned stop;
    longint unsigned piece;
    int unsigned page;
    stop = va + 64'(length);
    first_page = buffer.va & ~64'hfff;
    while (va < stop) begin
      page  = int'((va - first_page) >> 12);
      piece = ((va | 64'hfff) + 1) - va;
      if (piece > stop - va) piece = stop - va;
      host_check(buffer.engine).arm(buffer.pages[page] + (va & 64'hfff), int'(piece));
      va += piece;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Port frame log
  // ---------------------------------------------------------------------------

  // Keeps the header fields and port cycles of the frames of one engine, for
  // the measuring tests
  class nr_tb_port_log extends nr_tb_port_observer;
    int              engine;
    nr_tb_frame_info sent    [$];
    nr_tb_frame_info received[$];

    function new(int engine);
      this.engine = engine;
    endfunction

    virtual function void port_frame(int engine, bit transmit, nr_tb_frame frame,
                                     nr_tb_frame_info info);
      if (engine != this.engine) return;
      if (transmit) sent.push_back(info);
      else received.push_back(info);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Link filter for the NAK budget case
  // ---------------------------------------------------------------------------

  // Drops the request with PSN lost once, and every ACK for the PSNs just
  // before it, so that the NAK for lost acknowledges exactly those.
  class nr_tb_nak_filter extends nr_tb_link_filter;
    int unsigned lost;
    int unsigned acked_by_nak;
    bit          lost_dropped;
    int unsigned acks_dropped;

    function new(int unsigned lost, int unsigned acked_by_nak);
      this.lost = lost;
      this.acked_by_nak = acked_by_nak;
    endfunction

    virtual function bit drop(nr_tb_direction_e direction, nr_tb_frame_info info);
      int unsigned distance;
      if (direction == A_TO_B) begin
        if (!lost_dropped && is_request(info.opcode) && info.psn == lost) begin
          lost_dropped = 1'b1;
          return 1'b1;
        end
        return 1'b0;
      end
      if (info.opcode != 8'h11 || info.syndrome[7:5] != 3'b000) return 1'b0;
      distance = (lost - info.psn) & 32'h00ff_ffff;
      if (distance >= 1 && distance <= acked_by_nak) begin
        acks_dropped++;
        return 1'b1;
      end
      return 1'b0;
    endfunction
  endclass

endpackage
