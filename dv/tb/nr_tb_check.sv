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

  function automatic bit is_request(int unsigned opcode);
    return opcode <= 8'h0c || opcode == 8'h13 || opcode == 8'h14;
  endfunction

  function automatic bit is_response(int unsigned opcode);
    return opcode >= 8'h0d && opcode <= 8'h12;
  endfunction

  // ---------------------------------------------------------------------------
  // Retry counts
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  class read_range;
    int unsigned first;
    int unsigned last;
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
  // arrived, because such an ACK means those responses were lost. Out-of-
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
  class nr_tb_retry_check extends nr_tb_port_observer;
    nr_tb_env           env;
    int unsigned        restarts;
    int unsigned        rnr_resends;
    int unsigned        exhausted;
    int unsigned        migrations;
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

    local function void progress(retry_state s, int unsigned psn);
      int unsigned limit;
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

    local function void transmitted(int engine, nr_tb_frame_info info);
      nr_tb_qp peer;
      nr_tb_qp qp;
      retry_state s;
      int unsigned stop;
      bit migrated;
      bit rnr_resend;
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
      if (!s.started || psn_before(s.highest, info.psn)) begin
        s.started = 1'b1;
        s.highest = stop;
      end else begin
        if (!psn_before(s.last, info.psn) && !migrated) begin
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
        if (psn_before(s.highest, stop)) s.highest = stop;
      end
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
      if (info.opcode >= 8'h0d && info.opcode <= 8'h10) begin
        read_response(s, info.psn);
        return;
      end
      case (info.syndrome[7:5])
        3'b000: progress(s, info.psn);
        3'b001: begin
          progress(s, (info.psn - 1) & 32'h00ff_ffff);
          if (!s.rnr_pending) s.rnr_cycle = info.last_cycle;
          s.rnr_pending = 1'b1;
        end
        3'b011: if (info.syndrome[4:0] == 5'd0) progress(s, (info.psn - 1) & 32'h00ff_ffff);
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
      nr_tb_qp qp;
      retry_state s;
      qpn = line[16*8+:32];
      status = line[62*8+:8];
      if (line[61*8+7]) return;
      qp = find_qp(engine, qpn);
      if (qp == null || !states[engine].exists(qpn)) return;
      s = states[engine][qpn];
      if (s.owner != qp) return;
      if (s.done) return;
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
      $display("[check] %0d requests with immediate data checked, %0d mismatches",
               immediate.checked, immediate.mismatches);
      if (immediate.mismatches != 0) begin
        return $sformatf("%0d requests with wrong immediate data or SE, first: %s",
                         immediate.mismatches, immediate.first_mismatch);
      end
      return "";
    endfunction
  endclass

  nr_tb_retry_check     retry_check;
  nr_tb_immediate_check immediate_check;

  function automatic void start_checks(nr_tb_env env);
    nr_tb_cqe_link cqe_link;
    nr_tb_check_summary summary;
    if (retry_check != null) begin
      retry_check.env = env;
      return;
    end
    retry_check = new(env);
    add_port_observer(retry_check);
    immediate_check = new;
    add_port_observer(immediate_check);
    cqe_link = new(retry_check);
    cqe_observers.push_back(cqe_link);
    summary = new(retry_check, immediate_check);
    add_final_check(summary);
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
