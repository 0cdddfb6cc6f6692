// =============================================================================
// nr_tb_driver.sv
// Driver model, reference model calls and end-of-test checks
// =============================================================================

// Classes of the driver share this package file.
/* verilator lint_off DECLFILENAME */

package nr_tb_drv_pkg;

  import nr_tb_pkg::*;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  import "DPI-C" function void nr_ref_init();
  import "DPI-C" function void nr_ref_mem_set(
    int engine,
    longint addr,
    int value
  );
  import "DPI-C" function int nr_ref_mem_get(
    int engine,
    longint addr
  );
  import "DPI-C" function void nr_ref_region(
    int engine,
    longint addr,
    longint length
  );
  import "DPI-C" function void nr_tb_ref_mem_set64(
    int engine,
    longint addr,
    longint value
  );
  import "DPI-C" function int nr_tb_ref_mem_diff64(
    int engine,
    longint addr,
    longint value,
    int count
  );
  import "DPI-C" function int nr_ref_region_count(int engine);
  import "DPI-C" function int nr_ref_regions_dropped(int engine);
  import "DPI-C" function void nr_ref_region_get(
    int engine,
    int index,
    output longint addr,
    output longint length
  );
  import "DPI-C" function void nr_ref_create_cq(
    int engine,
    int cqn,
    int log_size
  );
  import "DPI-C" function void nr_ref_create_qp(
    int engine,
    int qpn,
    int pd,
    int scq,
    int rcq,
    int sig_all
  );
  import "DPI-C" function void nr_ref_modify_qp(
    int engine,
    int qpn,
    int mask,
    int state,
    int dest_qpn,
    int retry,
    int rnr_retry,
    int access,
    int max_rd,
    int max_dest_rd
  );
  import "DPI-C" function void nr_ref_destroy_qp(
    int engine,
    int qpn
  );
  import "DPI-C" function void nr_ref_reg_mr(
    int engine,
    int key,
    int pd,
    int access,
    int page_size,
    longint base_va,
    longint length
  );
  import "DPI-C" function void nr_ref_mr_page(
    int engine,
    int key,
    int index,
    longint pa
  );
  import "DPI-C" function void nr_ref_dereg_mr(
    int engine,
    int key
  );
  import "DPI-C" function void nr_ref_sge(
    int engine,
    longint addr,
    int length,
    int key
  );
  import "DPI-C" function void nr_ref_post_send(
    int engine,
    int qpn,
    int wqe_index,
    int opcode,
    int flags,
    int imm,
    longint wr_id,
    longint raddr,
    int rkey,
    longint swap_add,
    longint compare
  );
  import "DPI-C" function void nr_ref_post_recv(
    int engine,
    int qpn,
    int wqe_index,
    longint wr_id
  );
  import "DPI-C" function void nr_ref_link_dead(int dead);
  import "DPI-C" function void nr_ref_qp_queues(
    int engine,
    int qpn,
    longint sq_base,
    int sq_log_stride,
    int sq_log_depth
  );
  import "DPI-C" function void nr_ref_mr_table(
    int engine,
    int key,
    longint table_pa,
    longint bytes
  );
  import "DPI-C" function void nr_ref_host_fault(
    int engine,
    longint addr,
    longint length,
    int reads,
    int writes
  );
  import "DPI-C" function void nr_ref_clear_faults(int engine);
  import "DPI-C" function void nr_ref_expect_event(
    int engine,
    int qpn
  );
  import "DPI-C" function void nr_ref_cq_drop(
    int engine,
    int cqn
  );
  import "DPI-C" function void nr_ref_cq_room(
    int engine,
    int cqn,
    int count
  );
  import "DPI-C" function void nr_ref_fail_wr(
    int engine,
    int qpn,
    int wqe_index,
    int status,
    int peer_error
  );
  import "DPI-C" function void nr_ref_qp_abort(
    int engine,
    int qpn
  );
  import "DPI-C" function void nr_ref_qp_abort_status(
    int engine,
    int qpn,
    int status
  );
  import "DPI-C" function void nr_ref_run();
  import "DPI-C" function int nr_ref_check_cqe(
    int engine,
    int cqn,
    longint wr_id,
    int byte_len,
    int imm,
    int qpn,
    int src_qp,
    int wqe_index,
    int opcode,
    int status,
    int flags
  );
  import "DPI-C" function int nr_ref_check_event(
    int engine,
    int kind,
    int number
  );
  import "DPI-C" function int nr_ref_pending(int engine);
  import "DPI-C" function int nr_ref_pending_qp(
    int engine,
    int qpn
  );
  import "DPI-C" function int nr_ref_events_pending(int engine);
  import "DPI-C" function string nr_ref_pending_text(int engine);
  import "DPI-C" function string nr_ref_message();

  // ---------------------------------------------------------------------------
  // Constants from the interface specification
  // ---------------------------------------------------------------------------

  localparam logic [19:0] RegCtxBaseLo = 20'h00010;
  localparam logic [19:0] RegCtxBaseHi = 20'h00014;
  localparam logic [19:0] RegAckReqPeriod = 20'h00018;
  localparam logic [19:0] RegAckTick = 20'h0001c;
  localparam logic [19:0] RegRnrTick = 20'h00020;
  localparam logic [19:0] RegPaceTick = 20'h00024;
  localparam logic [19:0] RegLocalMacLo = 20'h00028;
  localparam logic [19:0] RegLocalMacHi = 20'h0002c;
  localparam logic [19:0] RegEventVector = 20'h00030;
  localparam logic [19:0] RegEvent = 20'h00034;
  localparam logic [19:0] RegEventCount = 20'h00038;
  localparam logic [19:0] RegMailbox = 20'h00100;
  localparam logic [19:0] RegCmdSubmit = 20'h00180;
  localparam logic [19:0] RegCmdResult = 20'h00184;
  localparam logic [19:0] RegCmdFree = 20'h00188;
  localparam logic [19:0] RegQueryData = 20'h00400;
  localparam logic [19:0] RegSqDoorbell = 20'h01000;
  localparam logic [19:0] RegRqDoorbell = 20'h01004;
  localparam logic [19:0] RegCqDoorbell = 20'h01008;
  localparam logic [19:0] RegGidTable = 20'h02000;
  localparam logic [19:0] RegPkeyTable = 20'h02400;
  localparam logic [19:0] RegAckTimerTable = 20'h02800;
  localparam logic [19:0] RegRnrTimerTable = 20'h02880;
  localparam logic [19:0] RegSlQuantum = 20'h02900;
  localparam logic [19:0] RegRateTable = 20'h02a00;
  localparam logic [19:0] RegCounters = 20'h03000;

  localparam int CmdCreateQp = 1;
  localparam int CmdModifyQp = 2;
  localparam int CmdQueryQp = 3;
  localparam int CmdDestroyQp = 4;
  localparam int CmdCreateCq = 5;
  localparam int CmdDestroyCq = 6;
  localparam int CmdRegMr = 7;
  localparam int CmdDeregMr = 8;

  localparam int StatusOk = 0;
  localparam int StatusBusy = 5;

  localparam int QpsReset = 0;
  localparam int QpsInit = 1;
  localparam int QpsRtr = 2;
  localparam int QpsRts = 3;
  localparam int QpsErr = 6;

  localparam int AttrState = 1 << 0;
  localparam int AttrAccessFlags = 1 << 3;
  localparam int AttrPkeyIndex = 1 << 4;
  localparam int AttrAv = 1 << 7;
  localparam int AttrPathMtu = 1 << 8;
  localparam int AttrTimeout = 1 << 9;
  localparam int AttrRetryCnt = 1 << 10;
  localparam int AttrRnrRetry = 1 << 11;
  localparam int AttrRqPsn = 1 << 12;
  localparam int AttrMaxQpRdAtomic = 1 << 13;
  localparam int AttrMinRnrTimer = 1 << 15;
  localparam int AttrSqPsn = 1 << 16;
  localparam int AttrMaxDestRdAtomic = 1 << 17;
  localparam int AttrDestQpn = 1 << 20;

  localparam int AccLocalWrite = 1;
  localparam int AccRemoteWrite = 2;
  localparam int AccRemoteRead = 4;
  localparam int AccRemoteAtomic = 8;
  localparam int AccAll = 15;

  localparam int WqeSend = 0;
  localparam int WqeSendImm = 1;
  localparam int WqeWrite = 2;
  localparam int WqeWriteImm = 3;
  localparam int WqeRead = 4;
  localparam int WqeCmpSwap = 5;
  localparam int WqeFetchAdd = 6;
  localparam int WqeFlagSignaled = 1;
  localparam int WqeFlagFence = 4;

  localparam int EventQpError = 1;
  localparam int EventPathMigrated = 2;
  localparam int EventSqDrained = 3;
  localparam int EventCqError = 4;
  localparam int EventCmdDone = 5;
  localparam int EventPathMigrationFailed = 6;

  localparam int WcSuccess = 0;
  localparam int WcLocLenErr = 1;
  localparam int WcLocQpOpErr = 2;
  localparam int WcLocProtErr = 4;
  localparam int WcWrFlushErr = 5;
  localparam int WcRemInvReqErr = 9;
  localparam int WcRemAccessErr = 10;
  localparam int WcRemOpErr = 11;
  localparam int WcRetryExcErr = 12;
  localparam int WcRnrRetryExcErr = 13;

  localparam longint unsigned PageBytes = 4096;
  localparam longint unsigned CtxBase = 64'h0000_0000_4000_0000;
  localparam longint unsigned HeapBase = 64'h0000_0001_0000_0000;
  localparam int unsigned CmdPollLimit = 20000;

  // ---------------------------------------------------------------------------
  // Objects the driver hands out
  // ---------------------------------------------------------------------------

  // Lint does not follow class members used through handles.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  // A registered buffer: one memory key over [va, va + length)
  class nr_tb_buffer;
    int              engine;
    longint unsigned va;
    int unsigned     length;
    int unsigned     key;
    int              pd;
    int              access;
    longint unsigned pages  [$];
    longint unsigned table_base;
  endclass

  class nr_tb_sge;
    longint unsigned addr;
    int unsigned     length;
    int unsigned     key;
  endclass

  class nr_tb_wr;
    int              opcode;
    int              flags;
    int unsigned     imm;
    longint unsigned wr_id;
    longint unsigned raddr;
    int unsigned     rkey;
    longint unsigned swap_add;
    longint unsigned compare;
    nr_tb_sge        sges     [$];

    function void add_sge(longint unsigned addr, int unsigned length, int unsigned key);
      nr_tb_sge sge;
      sge = new;
      sge.addr = addr;
      sge.length = length;
      sge.key = key;
      sges.push_back(sge);
    endfunction
  endclass

  class nr_tb_cq;
    int              cqn;
    int              log_size;
    int              vector;
    longint unsigned base;
    int unsigned     ci;
    int unsigned     seen;
  endclass

  class nr_tb_qp;
    int              engine;
    int              qpn;
    int              pd;
    int              scq;
    int              rcq;
    int              sq_log_depth;
    int              sq_log_stride;
    int              rq_log_depth;
    int              rq_log_stride;
    bit              sig_all;
    longint unsigned sq_base;
    longint unsigned rq_base;
    int unsigned     sq_pi;
    int unsigned     rq_pi;

    // Connection attributes
    int              dest_qpn;
    int              pmtu;
    bit              ipv6;
    bit              vlan;
    int              sl;
    int unsigned     sq_psn;
    int unsigned     rq_psn;
    int              retry;
    int              rnr_retry;
    int              timeout;
    int              min_rnr_timer;
    int              max_rd;
    int              max_dest_rd;
    int              access;
    int              pkey_index;
    bit              foreign_dgid;
    int              static_rate;
    int              mig_state;

    // Alternate path
    bit              alt_valid;
    bit              alt_ipv6;
    int              alt_sl;
    int              alt_flow_label;
    int              alt_traffic_class;
    int              alt_hop_limit;
    int              alt_static_rate;

    function int unsigned mtu_bytes();
      return 128 << pmtu;
    endfunction
  endclass
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // Smallest log2 stride, in 64-byte units, for a WQE of fixed part plus SGEs
  function automatic int log_stride(int fixed_bytes, int sges);
    int bytes;
    int log_units;
    bytes = fixed_bytes + 16 * sges;
    log_units = 0;
    while ((64 << log_units) < bytes) log_units++;
    return log_units;
  endfunction

  // Returns data with count bytes of value placed little-endian at offset
  function automatic nr_tb_bytes_t put_bytes(nr_tb_bytes_t data, int offset, longint unsigned value,
                                             int count);
    for (int i = 0; i < count; i++) data[offset+i] = byte'(value >> (8 * i));
    return data;
  endfunction

  function automatic longint unsigned get_bytes(nr_tb_bytes_t data, int offset, int count);
    longint unsigned value;
    value = 0;
    for (int i = 0; i < count; i++) value |= longint'(data[offset+i]) << (8 * i);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Driver of one engine
  // ---------------------------------------------------------------------------

  class nr_tb_driver;
    int                     index;
    nr_tb_engine            engine;
    nr_tb_random            rng;
    longint unsigned        heap;
    longint unsigned        ctx_base;
    int unsigned            token;
    nr_tb_cq                cqs[int];
    nr_tb_qp                qps[int];
    int                     qp_errors    [$];
    logic            [31:0] events       [$];
    int unsigned            cmd_count;
    int unsigned            cqe_count;
    int unsigned            next_key;
    bit                     check_events;
    logic            [31:0] mailbox[int];
    int unsigned            ack_tick;
    int unsigned            ack_ticks       [32];

    // Posted commands
    bit                     posting;
    int unsigned            post_room;
    int                     posted_ops   [$];
    int unsigned            posted_tokens[$];
    int                     posted_qpns  [$];

    function new(int index);
      this.index   = index;
      engine       = engines[index];
      rng          = new($sformatf("driver_%0d", index));
      heap         = HeapBase;
      ctx_base     = CtxBase;
      next_key     = 1;
      check_events = 1'b1;
    endfunction

    function string name();
      return engine.name;
    endfunction

    // -------------------------------------------------------------------------
    // Register access
    // -------------------------------------------------------------------------

    task write_reg(logic [19:0] addr, logic [31:0] data);
      logic [1:0] resp;
      engine.write32(addr, data, resp);
      if (resp != 2'b00) fail($sformatf("engine %s: write of %h answered %0d", name(), addr, resp));
      if (addr == RegAckTick) ack_tick = data;
      if (addr >= RegAckTimerTable && addr < RegAckTimerTable + 20'd128) begin
        ack_ticks[(addr-RegAckTimerTable)/4] = data;
      end
    endtask

    task read_reg(logic [19:0] addr, output logic [31:0] data);
      logic [1:0] resp;
      engine.read32(addr, data, resp);
      if (resp != 2'b00) fail($sformatf("engine %s: read of %h answered %0d", name(), addr, resp));
    endtask

    task read_counter(int number, output logic [31:0] value);
      read_reg(RegCounters + 20'(4 * number), value);
    endtask

    // -------------------------------------------------------------------------
    // Host memory
    // -------------------------------------------------------------------------

    function longint unsigned alloc(longint unsigned length, longint unsigned align);
      longint unsigned addr;
      addr = (heap + align - 1) & ~(align - 1);
      heap = addr + length;
      return addr;
    endfunction

    // Random page contents, mirrored in the reference model and compared at
    // the end of the test
    function void fill_page(longint unsigned pa);
      longint unsigned word;
      for (int i = 0; i < int'(PageBytes); i += 8) begin
        word = rng.next();
        nr_tb_ref_mem_set64(index, longint'(pa) + i, longint'(word));
        engine.mem_write64(pa + 64'(i), word);
      end
      nr_ref_region(index, longint'(pa), longint'(PageBytes));
    endfunction

    // -------------------------------------------------------------------------
    // Commands
    // -------------------------------------------------------------------------

    task drain_events();
      logic [31:0] count;
      logic [31:0] value;
      read_reg(RegEventCount, count);
      for (int i = 0; i < int'(count); i++) begin
        read_reg(RegEvent, value);
        if (!value[31]) break;
        if (int'(value[27:24]) != EventCmdDone) events.push_back(value);
        if (int'(value[27:24]) == EventQpError) qp_errors.push_back(int'(value[23:0]));
      end
    endtask

    task submit(int op, logic [31:0] words[$]);
      if (words.size() > 32) fail($sformatf("engine %s: %0d mailbox words", name(), words.size()));

      // The mailbox keeps its contents after a submit, so only changed words
      // are written.
      foreach (words[i]) begin
        if (mailbox.exists(i) && mailbox[i] == words[i]) continue;
        write_reg(RegMailbox + 20'(4 * i), words[i]);
        mailbox[i] = words[i];
      end
      token = (token + 1) % 256;
      write_reg(RegCmdSubmit, {16'h0, 8'(token), 8'(op)});
    endtask

    task wait_result(int op, int unsigned expected_token, output int status);
      logic [31:0] result;
      int unsigned polls;
      polls = 0;
      do begin
        read_reg(RegCmdResult, result);
        polls++;
        if (polls == CmdPollLimit) begin
          fail($sformatf("engine %s: command %0d got no result after %0d polls", name(), op, polls
               ));
        end
      end while (!result[31]);
      if (int'(result[15:8]) != expected_token || int'(result[7:0]) != op) begin
        fail($sformatf("engine %s: result %h for command %0d token %0d", name(), result, op,
                       expected_token));
      end
      status = int'(result[23:16]);
      $display("[drv %s] cycle %0d command %0d token %0d result %h", name(), engine.cycle(), op,
               expected_token, result);
      cmd_count++;
    endtask

    task cmd(int op, logic [31:0] words[$], output int status);
      if (posting && op != CmdQueryQp) begin
        post(op, words);
        status = StatusOk;
        return;
      end
      flush_posted();
      submit(op, words);
      wait_result(op, token, status);
      drain_events();
    endtask

    // While posting, commands are submitted back to back up to the room of
    // the command queue, and their results are read later in order. A posted
    // command must succeed, so the caller's bookkeeping for success is safe.
    task start_posting();
      logic [31:0] free;
      flush_posted();
      read_reg(RegCmdFree, free);
      if (free == 0) fail($sformatf("engine %s: no room in the command queue", name()));
      post_room = int'(free);
      posting   = 1'b1;
    endtask

    task stop_posting();
      flush_posted();
      posting = 1'b0;
    endtask

    task post(int op, logic [31:0] words[$]);
      if (posted_tokens.size() >= post_room) collect_posted();
      submit(op, words);
      posted_ops.push_back(op);
      posted_tokens.push_back(token);
      posted_qpns.push_back(words.size() != 0 ? int'(words[0]) : -1);
    endtask

    // Results of the oldest half of the window, then the events they raised
    task collect_posted();
      int status;
      int count;
      count = (posted_tokens.size() + 1) / 2;
      for (int i = 0; i < count; i++) begin
        wait_result(posted_ops[0], posted_tokens[0], status);
        if (status != StatusOk) begin
          fail($sformatf("engine %s: posted command %0d (word 0 %h) returned status %0d", name(),
                         posted_ops[0], posted_qpns[0], status));
        end
        void'(posted_ops.pop_front());
        void'(posted_tokens.pop_front());
        void'(posted_qpns.pop_front());
      end
      drain_events();
    endtask

    task flush_posted();
      while (posted_tokens.size() != 0) collect_posted();
    endtask

    task cmd_ok(int op, logic [31:0] words[$], string what);
      int status;
      cmd(op, words, status);
      if (status != StatusOk)
        fail($sformatf("engine %s: %s returned status %0d", name(), what, status));
    endtask

    // -------------------------------------------------------------------------
    // Tables and registers
    // -------------------------------------------------------------------------

    function logic [47:0] mac(int engine_index);
      return {40'h02_00_00_00_00, 8'(8'h0a + engine_index)};
    endfunction

    // Entry 0 is IPv4-mapped (::ffff:10.0.0.n), entry 1 is IPv6 (fd00::n)
    function logic [15:0][7:0] gid(int engine_index, bit ipv6);
      logic [15:0][7:0] value;
      for (int i = 0; i < 16; i++) value[15-i] = 8'h00;
      if (ipv6) begin
        value[15] = 8'hfd;
        value[0]  = 8'(1 + engine_index);
      end else begin
        value[15-10] = 8'hff;
        value[15-11] = 8'hff;
        value[15-12] = 8'd10;
        value[0]     = 8'(1 + engine_index);
      end
      return value;
    endfunction

    // Tables use short ticks: each ACK timeout is the IBA duration divided
    // by 2^7 ACK ticks, and RNR delays are a few RNR ticks.
    task setup();
      logic [47:0] local_mac;
      logic [15:0][7:0] value;
      int unsigned ticks;

      write_reg(RegCtxBaseLo, ctx_base[31:0]);
      write_reg(RegCtxBaseHi, ctx_base[63:32]);
      host_check(index).add_region(ctx_base, 64'd512 * 65536, REGION_CONTEXT);
      write_reg(RegAckReqPeriod, 32'(plusarg_int("ackreq_period", 0)));
      write_reg(RegAckTick, 32'(plusarg_int("ack_tick", 64)));
      write_reg(RegRnrTick, 32'(plusarg_int("rnr_tick", 64)));
      write_reg(RegPaceTick, 32'd16);
      local_mac = mac(index);
      write_reg(RegLocalMacLo, local_mac[31:0]);
      write_reg(RegLocalMacHi, {16'h0, local_mac[47:32]});
      write_reg(RegEventVector, 32'd1000);

      for (int entry = 0; entry < 2; entry++) begin
        value = gid(index, entry == 1);
        for (int w = 0; w < 4; w++) begin
          write_reg(RegGidTable + 20'(32 * entry + 4 * w), {
                    value[15-(4*w+3)], value[15-(4*w+2)], value[15-(4*w+1)], value[15-4*w]});
        end
        write_reg(RegGidTable + 20'(32 * entry + 16), 32'd1);
      end
      write_reg(RegPkeyTable, 32'h0000_ffff);

      for (int code = 0; code < 32; code++) begin
        ticks = code == 0 ? 0 : ((32'd1 << code) >> 7);
        if (code != 0 && ticks == 0) ticks = 1;
        write_reg(RegAckTimerTable + 20'(4 * code), ticks);
        write_reg(RegRnrTimerTable + 20'(4 * code), code == 0 ? 32'd64 : 32'(code + 1));
      end
      for (int sl = 0; sl < 16; sl++) write_reg(RegSlQuantum + 20'(4 * sl), 32'd8192);
      for (int code = 0; code < 64; code++) write_reg(RegRateTable + 20'(4 * code), 32'(2 * code));
    endtask

    // -------------------------------------------------------------------------
    // CQs, memory keys and buffers
    // -------------------------------------------------------------------------

    task create_cq(int cqn, int log_size, int vector = -1);
      nr_tb_cq cq;
      logic [31:0] words[$];
      cq = new;
      cq.cqn = cqn;
      cq.log_size = log_size;
      cq.vector = vector < 0 ? cqn : vector;
      cq.base = alloc(64'd64 << log_size, 64'd64 << log_size);
      for (int i = 0; i < (1 << log_size); i++) engine.mem_write64(cq.base + 64 * i + 56, 0);
      words = {32'(cqn), 32'(log_size), 32'(cq.vector), cq.base[31:0], cq.base[63:32]};
      cmd_ok(CmdCreateCq, words, $sformatf("CREATE_CQ %0d", cqn));
      host_check(index).add_region(cq.base, 64'd64 << log_size, REGION_CQ, 0, cqn);
      nr_ref_create_cq(index, cqn, log_size);
      cqs[cqn] = cq;
    endtask

    // Physical pages are taken in reverse order with a gap, so a buffer that
    // is contiguous in VA never is in host memory.
    task reg_buffer(output nr_tb_buffer buffer, input longint unsigned va,
                    input int unsigned length, input int access, input int pd,
                    input int unsigned key = 0);
      longint unsigned first;
      longint unsigned block;
      longint unsigned table_base;
      int count;
      logic [31:0] words[$];

      buffer = new;
      buffer.engine = index;
      buffer.va = va;
      buffer.length = length;
      buffer.access = access;
      buffer.pd = pd;
      if (key == 0) begin
        key = (next_key << 8) | 32'(rng.range(1, 255));
        next_key++;
      end
      buffer.key = key;

      first = va & ~(PageBytes - 1);
      count = int'(((va + 64'(length) + PageBytes - 1) & ~(PageBytes - 1)) - first) / PageBytes;
      if (count == 0) count = 1;
      block = alloc(PageBytes * 64'(2 * count + 1), PageBytes);
      for (int i = 0; i < count; i++) begin
        buffer.pages.push_back(block + PageBytes * 64'(2 * (count - 1 - i) + 1));
        fill_page(buffer.pages[i]);
      end
      table_base = alloc(64'(8 * count), 64);
      buffer.table_base = table_base;
      for (int i = 0; i < count; i++) engine.mem_write64(table_base + 64'(8 * i), buffer.pages[i]);

      words = {
        32'(key),
        32'(pd),
        32'(access),
        va[31:0],
        va[63:32],
        32'(length),
        32'h0,
        table_base[31:0],
        table_base[63:32]
      };
      cmd_ok(CmdRegMr, words, $sformatf("REG_MR %h", key));
      for (int i = 0; i < count; i++) begin
        block = first + PageBytes * 64'(i);
        block = block < va ? va : block;
        host_check(index).add_region(buffer.pages[i] + (block & (PageBytes - 1)),
                                     ((block | (PageBytes - 1)) + 1 < va + 64'(length) ?
                                      (block | (PageBytes - 1)) + 1 : va + 64'(length)) - block,
                                     REGION_MR, pd, int'(key));
      end
      host_check(index).add_region(table_base, 64'(8 * count), REGION_PAGE_TABLE, pd, int'(key));
      nr_ref_reg_mr(index, int'(key), pd, access, 0, longint'(va), longint'(length));
      for (int i = 0; i < count; i++)
        nr_ref_mr_page(index, int'(key), i, longint'(buffer.pages[i]));
      nr_ref_mr_table(index, int'(key), longint'(table_base), longint'(8 * count));
    endtask

    task destroy_cq(nr_tb_cq cq);
      cmd_ok(CmdDestroyCq, {32'(cq.cqn)}, $sformatf("DESTROY_CQ %0d", cq.cqn));
      cqs.delete(cq.cqn);
    endtask

    task dereg_buffer(nr_tb_buffer buffer);
      cmd_ok(CmdDeregMr, {32'(buffer.key)}, $sformatf("DEREG_MR %h", buffer.key));
      host_check(index).remove_key(int'(buffer.key));
      nr_ref_dereg_mr(index, int'(buffer.key));
    endtask

    // -------------------------------------------------------------------------
    // QPs
    // -------------------------------------------------------------------------

    // Packed words are built apart from the queue literals, because a
    // concatenation nested in a queue literal is taken as queue elements.
    task create_qp(nr_tb_qp qp);
      logic [31:0] words[$];
      logic [31:0] cq_word;
      logic [31:0] size_word;
      qp.engine = index;
      qp.sq_base = alloc(64'd64 << (qp.sq_log_depth + qp.sq_log_stride), 64);
      qp.rq_base = alloc(64'd64 << (qp.rq_log_depth + qp.rq_log_stride), 64);
      cq_word = {16'(qp.rcq), 16'(qp.scq)};
      size_word = {
        15'h0,
        qp.sig_all,
        4'(qp.rq_log_stride),
        4'(qp.rq_log_depth),
        4'(qp.sq_log_stride),
        4'(qp.sq_log_depth)
      };
      words = {
        32'(qp.qpn),
        32'(qp.pd),
        cq_word,
        size_word,
        qp.sq_base[31:0],
        qp.sq_base[63:32],
        qp.rq_base[31:0],
        qp.rq_base[63:32]
      };
      cmd_ok(CmdCreateQp, words, $sformatf("CREATE_QP %h", qp.qpn));
      host_check(index).add_pd(qp.pd);
      host_check(index).forget_qp(qp.qpn);
      host_check(index).add_region(qp.sq_base, 64'd64 << (qp.sq_log_depth + qp.sq_log_stride),
                                   REGION_SQ, qp.pd, qp.qpn);
      host_check(index).add_region(qp.rq_base, 64'd64 << (qp.rq_log_depth + qp.rq_log_stride),
                                   REGION_RQ, qp.pd, qp.qpn);
      nr_ref_create_qp(index, qp.qpn, qp.pd, qp.scq, qp.rcq, int'(qp.sig_all));
      nr_ref_qp_queues(index, qp.qpn, longint'(qp.sq_base), qp.sq_log_stride, qp.sq_log_depth);
      qps[qp.qpn] = qp;
    endtask

    // The 256-byte context image of the QP, read from QUERY_DATA
    task query_qp(nr_tb_qp qp, output nr_tb_bytes_t image, output int status);
      logic [31:0] word;
      image = {};
      cmd(CmdQueryQp, {32'(qp.qpn)}, status);
      if (status != StatusOk) return;
      for (int w = 0; w < 64; w++) begin
        read_reg(RegQueryData + 20'(4 * w), word);
        for (int b = 0; b < 4; b++) image.push_back(word[8*b+:8]);
      end
    endtask

    task destroy_qp(nr_tb_qp qp, output int status);
      cmd(CmdDestroyQp, {32'(qp.qpn)}, status);
      if (status == StatusOk) begin
        nr_ref_destroy_qp(index, qp.qpn);
        qps.delete(qp.qpn);
      end
    endtask

    // Bytes 0 to 35 of the path line toward the peer engine
    function nr_tb_bytes_t path_bytes(nr_tb_qp qp, bit alternate = 1'b0);
      nr_tb_bytes_t path;
      logic [47:0] peer_mac;
      logic [15:0][7:0] peer_gid;
      path = {};
      for (int i = 0; i < 36; i++) path.push_back(8'h00);
      peer_mac = mac(1 - index);
      if (alternate) begin
        peer_gid = gid(1 - index, qp.alt_ipv6);
        for (int i = 0; i < 6; i++) path[i] = peer_mac[8*(5-i)+:8];
        for (int i = 0; i < 16; i++) path[8+i] = peer_gid[15-i];
        path = put_bytes(path, 24, 64'(qp.alt_flow_label & 20'hfffff), 4);
        path[28] = 8'(qp.alt_traffic_class);
        path[29] = 8'(qp.alt_hop_limit);
        path[30] = qp.alt_ipv6 ? 8'd1 : 8'd0;
        path[31] = 8'(qp.alt_sl);
        path[32] = 8'(qp.alt_static_rate);
        path[33] = 8'(qp.timeout);
        path = put_bytes(path, 34, 64'(qp.pkey_index), 2);
        return path;
      end
      peer_gid = gid(1 - index, qp.ipv6);
      for (int i = 0; i < 6; i++) path[i] = peer_mac[8*(5-i)+:8];
      if (qp.vlan) path = put_bytes(path, 6, 64'h8000 | 64'(qp.sl[2:0]) << 12 | 64'd100, 2);
      for (int i = 0; i < 16; i++) path[8+i] = peer_gid[15-i];
      if (qp.foreign_dgid) path[23] = 8'h99;
      path = put_bytes(path, 24, 64'(qp.qpn & 20'hfffff), 4);
      path[28] = 8'h00;
      path[29] = 8'd64;
      path[30] = qp.ipv6 ? 8'd1 : 8'd0;
      path[31] = 8'(qp.sl);
      path[32] = 8'(qp.static_rate);
      path[33] = 8'(qp.timeout);
      path = put_bytes(path, 34, 64'(qp.pkey_index), 2);
      return path;
    endfunction

    task modify_qp(nr_tb_qp qp, int mask, int state, output int status);
      logic [31:0] words[$];
      logic [31:0] scalars;
      logic [31:0] limits;
      nr_tb_bytes_t path;
      nr_tb_bytes_t alternate;
      path = path_bytes(qp);
      alternate = path_bytes(qp, 1'b1);
      scalars = {
        3'h0, 5'(qp.min_rnr_timer), 4'(qp.rnr_retry), 4'(qp.retry), 8'(qp.pmtu), 8'(state)
      };
      limits = {6'h0, 2'(qp.mig_state), 8'(qp.access), 8'(qp.max_dest_rd), 8'(qp.max_rd)};
      words = {
        32'(qp.qpn), 32'(mask), scalars, 32'(qp.dest_qpn), 32'(qp.sq_psn), 32'(qp.rq_psn), limits
      };
      for (int w = 0; w < 9; w++) words.push_back(32'(get_bytes(path, 4 * w, 4)));
      for (int w = 0; w < 9; w++) begin
        words.push_back(qp.alt_valid ? 32'(get_bytes(alternate, 4 * w, 4)) : 32'h0);
      end
      cmd(CmdModifyQp, words, status);
      if (status == StatusOk) begin
        nr_ref_modify_qp(index, qp.qpn, mask, state, qp.dest_qpn, qp.retry, qp.rnr_retry, qp.access,
                         qp.max_rd, qp.max_dest_rd);
      end
    endtask

    task modify_ok(nr_tb_qp qp, int mask, int state, string what);
      int status;
      modify_qp(qp, mask, state, status);
      if (status != StatusOk) begin
        fail($sformatf(
             "engine %s: MODIFY_QP %h to %s returned status %0d", name(), qp.qpn, what, status));
      end
    endtask

    task to_init(nr_tb_qp qp);
      modify_ok(qp, AttrState | AttrPkeyIndex | AttrAccessFlags, QpsInit, "Init");
    endtask

    task to_rtr(nr_tb_qp qp);
      modify_ok(qp,
                AttrState | AttrAv | AttrPathMtu | AttrDestQpn | AttrRqPsn |
                AttrMaxDestRdAtomic | AttrMinRnrTimer,
                QpsRtr, "RTR");
    endtask

    task to_rts(nr_tb_qp qp);
      modify_ok(
          qp, AttrState | AttrSqPsn | AttrMaxQpRdAtomic | AttrRetryCnt | AttrRnrRetry | AttrTimeout,
          QpsRts, "RTS");
    endtask

    task to_error(nr_tb_qp qp);
      modify_ok(qp, AttrState, QpsErr, "Error");
    endtask

    // -------------------------------------------------------------------------
    // Work requests and doorbells
    // -------------------------------------------------------------------------

    task post_send(nr_tb_qp qp, nr_tb_wr wr);
      nr_tb_bytes_t wqe;
      int stride;
      longint unsigned addr;
      stride = 64 << qp.sq_log_stride;
      if (48 + 16 * wr.sges.size() > stride) begin
        fail($sformatf(
             "engine %s: %0d SGEs do not fit a %0d-byte WQE", name(), wr.sges.size(), stride));
      end
      for (int i = 0; i < stride; i++) wqe.push_back(8'h00);
      wqe[0] = 8'(wr.opcode);
      wqe[1] = 8'(wr.flags);
      wqe[2] = 8'(wr.sges.size());
      wqe = put_bytes(wqe, 4, 64'(wr.imm), 4);
      wqe = put_bytes(wqe, 8, wr.wr_id, 8);
      wqe = put_bytes(wqe, 16, wr.raddr, 8);
      wqe = put_bytes(wqe, 24, 64'(wr.rkey), 4);
      wqe = put_bytes(wqe, 32, wr.swap_add, 8);
      wqe = put_bytes(wqe, 40, wr.compare, 8);
      foreach (wr.sges[i]) begin
        wqe = put_bytes(wqe, 48 + 16 * i, wr.sges[i].addr, 8);
        wqe = put_bytes(wqe, 56 + 16 * i, 64'(wr.sges[i].length), 4);
        wqe = put_bytes(wqe, 60 + 16 * i, 64'(wr.sges[i].key), 4);
        nr_ref_sge(index, longint'(wr.sges[i].addr), int'(wr.sges[i].length), int'(wr.sges[i].key));
      end
      addr = qp.sq_base + 64'((qp.sq_pi % (1 << qp.sq_log_depth)) * stride);
      engine.mem_write(addr, wqe);
      nr_ref_post_send(index, qp.qpn, int'(qp.sq_pi % 65536), wr.opcode, wr.flags, int'(wr.imm),
                       longint'(wr.wr_id), longint'(wr.raddr), int'(wr.rkey), longint'(wr.swap_add),
                       longint'(wr.compare));
      qp.sq_pi++;
    endtask

    task ring_sq(nr_tb_qp qp);
      write_reg(RegSqDoorbell, {16'(qp.sq_pi), 16'(qp.qpn)});
    endtask

    task post_recv(nr_tb_qp qp, nr_tb_wr wr);
      nr_tb_bytes_t wqe;
      int stride;
      longint unsigned addr;
      stride = 64 << qp.rq_log_stride;
      for (int i = 0; i < stride; i++) wqe.push_back(8'h00);
      wqe = put_bytes(wqe, 0, wr.wr_id, 8);
      wqe[8] = 8'(wr.sges.size());
      foreach (wr.sges[i]) begin
        wqe = put_bytes(wqe, 16 + 16 * i, wr.sges[i].addr, 8);
        wqe = put_bytes(wqe, 24 + 16 * i, 64'(wr.sges[i].length), 4);
        wqe = put_bytes(wqe, 28 + 16 * i, 64'(wr.sges[i].key), 4);
        nr_ref_sge(index, longint'(wr.sges[i].addr), int'(wr.sges[i].length), int'(wr.sges[i].key));
      end
      addr = qp.rq_base + 64'((qp.rq_pi % (1 << qp.rq_log_depth)) * stride);
      engine.mem_write(addr, wqe);
      nr_ref_post_recv(index, qp.qpn, int'(qp.rq_pi % 65536), longint'(wr.wr_id));
      qp.rq_pi++;
    endtask

    task ring_rq(nr_tb_qp qp);
      write_reg(RegRqDoorbell, {16'(qp.rq_pi), 16'(qp.qpn)});
    endtask

    // -------------------------------------------------------------------------
    // Completions
    // -------------------------------------------------------------------------

    // Reads every new CQE by its owner bit, checks it against the model and
    // returns the consumer index to the engine.
    task poll_cq(nr_tb_cq cq, output int found, input bit arm = 1'b0);
      nr_tb_bytes_t cqe;
      longint unsigned addr;
      int size;
      bit owner;
      int result;
      size  = 1 << cq.log_size;
      found = 0;
      forever begin
        addr  = cq.base + 64'(64 * (cq.ci % size));
        cqe   = engine.mem_read(addr, 64);
        owner = ((cq.ci / size) % 2) == 0;
        if (cqe[63][7] != owner) break;
        result = nr_ref_check_cqe(
            index,
            cq.cqn,
            longint'(get_bytes(
                cqe, 0, 8
            )),
            int'(get_bytes(
                cqe, 8, 4
            )),
            int'(get_bytes(
                cqe, 12, 4
            )),
            int'(get_bytes(
                cqe, 16, 4
            )),
            int'(get_bytes(
                cqe, 20, 4
            )),
            int'(get_bytes(
                cqe, 24, 2
            )),
            int'(cqe[61]),
            int'(cqe[62]),
            int'(cqe[63])
        );
        $display("[drv %s] cycle %0d cq %0d CQE wr_id %h qpn %h opcode %0d status %0d bytes %0d",
                 name(), engine.cycle(), cq.cqn, get_bytes(cqe, 0, 8), get_bytes(cqe, 16, 4),
                 cqe[61], cqe[62], get_bytes(cqe, 8, 4));
        if (result != 0) fail(nr_ref_message());
        cq.ci++;
        cq.seen++;
        cqe_count++;
        found++;
      end
      if (found != 0 || arm) write_reg(RegCqDoorbell, {arm, 5'h0, 10'(cq.cqn), 16'(cq.ci)});
    endtask

    task poll_all(output int found);
      int count;
      found = 0;
      foreach (cqs[cqn]) begin
        poll_cq(cqs[cqn], count);
        found += count;
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------
  // Two drivers, connection setup and end-of-test checks
  // ---------------------------------------------------------------------------

  class nr_tb_env;
    nr_tb_driver     drivers          [2];
    nr_tb_random     rng;
    int unsigned     completion_limit;
    int unsigned     settle_cycles;
    longint unsigned memory_errors;

    function new();
      nr_ref_init();
      drivers[0] = new(0);
      drivers[1] = new(1);
      rng = new("env");
      completion_limit = int'(plusarg_int("completion_limit", 400_000));
      settle_cycles = int'(plusarg_int("settle_cycles", 4000));
    endfunction

    task setup();
      fork
        drivers[0].setup();
        drivers[1].setup();
      join
    endtask

    // A QP with the attributes of the requirements' example sequence
    function nr_tb_qp new_qp(int engine, int qpn, int max_sge = 8);
      nr_tb_qp qp;
      qp = new;
      qp.engine = engine;
      qp.qpn = qpn;
      qp.pd = 7;
      qp.scq = 3;
      qp.rcq = 4;
      qp.sq_log_depth = 8;
      qp.sq_log_stride = log_stride(48, max_sge);
      qp.rq_log_depth = 8;
      qp.rq_log_stride = log_stride(16, max_sge);
      qp.sig_all = 1'b0;
      qp.pmtu = 3;
      qp.ipv6 = 1'b0;
      qp.sl = 0;
      qp.retry = 7;
      qp.rnr_retry = 7;
      qp.timeout = 14;
      qp.min_rnr_timer = 1;
      qp.max_rd = 8;
      qp.max_dest_rd = 16;
      qp.access = AccAll;
      return qp;
    endfunction

    // Brings a pair of QPs, one on each engine, to RTS toward each other.
    // Engine A's send PSN is B's receive PSN and the other way round.
    task connect(nr_tb_qp qa, nr_tb_qp qb);
      qa.dest_qpn = qb.qpn;
      qb.dest_qpn = qa.qpn;
      qb.rq_psn   = qa.sq_psn;
      qa.rq_psn   = qb.sq_psn;
      qb.pmtu     = qa.pmtu;
      qb.ipv6     = qa.ipv6;
      fork
        begin
          drivers[0].create_qp(qa);
          drivers[0].to_init(qa);
          drivers[0].to_rtr(qa);
          drivers[0].to_rts(qa);
        end
        begin
          drivers[1].create_qp(qb);
          drivers[1].to_init(qb);
          drivers[1].to_rtr(qb);
          drivers[1].to_rts(qb);
        end
      join
    endtask

    // Host writes are answered after a few cycles while a test connects
    // many QPs, because every CREATE_QP waits for the write that clears the
    // QP's Read/Atomic ring. Traffic afterwards sees the plusarg latencies.
    function void quick_host_writes(bit on);
      int unsigned read_cycles;
      int unsigned write_cycles;
      read_cycles  = int'(plusarg_int("mem_read_latency", 480));
      write_cycles = on ? 4 : int'(plusarg_int("mem_write_latency", 100));
      for (int e = 0; e < 2; e++) drivers[e].engine.mem_set_latency(read_cycles, write_cycles);
    endfunction

    // Commands of both engines are posted between these two calls
    task start_posting();
      fork
        drivers[0].start_posting();
        drivers[1].start_posting();
      join
    endtask

    task stop_posting();
      fork
        drivers[0].stop_posting();
        drivers[1].stop_posting();
      join
    endtask

    task create_cqs(int scq, int rcq, int log_size = 10);
      fork
        begin
          drivers[0].create_cq(scq, log_size);
          if (rcq != scq) drivers[0].create_cq(rcq, log_size);
        end
        begin
          drivers[1].create_cq(scq, log_size);
          if (rcq != scq) drivers[1].create_cq(rcq, log_size);
        end
      join
    endtask

    // Non-zero counters of both engines
    task print_counters(string tag);
      logic [31:0] value;
      for (int e = 0; e < 2; e++) begin
        for (int c = 0; c <= 52; c++) begin
          drivers[e].read_counter(c, value);
          if (value != 0) begin
            $display("[%s] cycle %0d engine %s counter %0d = %0d", tag, drivers[0].engine.cycle(),
                     drivers[e].name(), c, value);
          end
        end
      end
    endtask

    // Prints the context of one QP and of its peer, and the events each
    // engine raised so far, for a stall seen in a failing run. QUERY_QP can
    // fetch the QP into the cache, so a probe may change what follows it.
    task probe_qp(int engine, int qpn);
      nr_tb_bytes_t image;
      int status;
      int side;
      int number;

      // Counters first, because they do not wait on the command queue
      print_counters("probe");

      for (int k = 0; k < 2; k++) begin
        side   = k == 0 ? engine : 1 - engine;
        number = k == 0 ? qpn : drivers[engine].qps.exists(qpn) ?
            int'(drivers[engine].qps[qpn].dest_qpn) : -1;
        if (number < 0 || !drivers[side].qps.exists(number)) begin
          $display("[probe] cycle %0d engine %s QP %h not known to the driver",
                   drivers[0].engine.cycle(), drivers[side].name(), number);
          continue;
        end
        drivers[side].query_qp(drivers[side].qps[number], image, status);
        if (status != StatusOk) begin
          $display("[probe] cycle %0d engine %s QP %h: QUERY_QP status %0d",
                   drivers[0].engine.cycle(), drivers[side].name(), number, status);
          continue;
        end
        $display("[probe] cycle %0d engine %s QP %h: state %0d, SQ PSN %h, RQ PSN %h",
                 drivers[0].engine.cycle(), drivers[side].name(), number, image[3],
                 get_bytes(image, 8, 3), get_bytes(image, 12, 3));
        $display("[probe]   next PSN %h, oldest unacked %h, expected PSN %h, responder flags %02h",
                 get_bytes(image, 196, 3), get_bytes(image, 200, 3), get_bytes(image, 208, 3),
                 image[211]);
        $display("[probe]   MSN %h, RQ pi %0d ci %0d, SQ pi %0d fetch %0d, ring %0d/%0d/%0d",
                 get_bytes(image, 212, 3), get_bytes(image, 204, 2), get_bytes(image, 206, 2),
                 get_bytes(image, 192, 2), get_bytes(image, 194, 2), image[240], image[241],
                 image[242]);
      end
      for (int e = 0; e < 2; e++) begin
        drivers[e].drain_events();
        foreach (drivers[e].events[i]) begin
          $display("[probe] engine %s event type %0d word %h", drivers[e].name(),
                   drivers[e].events[i][27:24], drivers[e].events[i][23:0]);
        end
      end
    endtask

    // Polls both engines until the model has no CQE outstanding
    task wait_completions(string what = "");
      longint unsigned start;
      longint unsigned probe_at;
      longint unsigned probe_period;
      int probe_engine;
      int probe_number;
      int found;
      nr_ref_run();
      start = drivers[0].engine.cycle();
      probe_at = plusarg_int("probe_cycle", 0);
      probe_period = plusarg_int("probe_period", 0);
      probe_engine = int'(plusarg_int("probe_engine", 0));
      probe_number = int'(plusarg_int("probe_qpn", 0));
      forever begin
        if (probe_at != 0 && drivers[0].engine.cycle() >= probe_at) begin
          probe_qp(probe_engine, probe_number);
          probe_at = probe_period != 0 ? probe_at + probe_period : 0;
        end
        drivers[0].poll_all(found);
        drivers[1].poll_all(found);
        if (nr_ref_pending(0) == 0 && nr_ref_pending(1) == 0) break;
        if (drivers[0].engine.cycle() - start > completion_limit) begin
          print_counters("env");
          for (int e = 0; e < 2; e++) begin
            if (nr_ref_pending(e) != 0) begin
              fail($sformatf(
                   "%s: engine %s still owes %0d CQEs after %0d cycles, first: %s",
                   what,
                   drivers[e].name(),
                   nr_ref_pending(
                       e
                   ),
                   completion_limit,
                   nr_ref_pending_text(
                       e
                   )
                   ));
            end
          end
        end
        drivers[0].engine.wait_cycles(64);
      end
    endtask

    // Compares every tracked page of both engines with the model. Bytes the
    // model marks as either value are skipped.
    // Regions are compared eight bytes at a time from an aligned address.
    function int compare_memory(int engine);
      longint addr;
      longint length;
      longint word_addr;
      longint unsigned word;
      int first;
      int count;
      int differ;
      int expected;
      int errors;
      errors = 0;
      for (int r = 0; r < nr_ref_region_count(engine); r++) begin
        nr_ref_region_get(engine, r, addr, length);
        word_addr = addr & ~64'd7;
        while (word_addr < addr + length) begin
          first  = word_addr < addr ? int'(addr - word_addr) : 0;
          count  = word_addr + 8 > addr + length ? int'(addr + length - word_addr) : 8;
          word   = drivers[engine].engine.mem_read64(longint'(word_addr));
          differ = nr_tb_ref_mem_diff64(engine, word_addr, longint'(word), count);
          for (int i = first; i < count; i++) begin
            if (!differ[i]) continue;
            if (errors < 8) begin
              expected = nr_ref_mem_get(engine, word_addr + i);
              $display("[env] engine %s memory %h holds %02x, model %02x", drivers[engine].name(),
                       word_addr + i, word[8*i+:8], expected);
            end
            errors++;
          end
          word_addr += 8;
        end
      end
      return errors;
    endfunction

    // Waits for every predicted CQE, lets the engines settle, checks that no
    // further CQE or event appears, and compares both memory images.
    task finish(string what = "");
      int found;
      int errors;
      wait_completions(what);
      drivers[0].engine.wait_cycles(settle_cycles);
      nr_ref_run();
      for (int e = 0; e < 2; e++) begin
        drivers[e].poll_all(found);
        drivers[e].drain_events();
      end
      for (int e = 0; e < 2; e++) begin
        if (nr_ref_pending(e) != 0) begin
          fail($sformatf(
               "%s: engine %s owes %0d CQEs, first: %s",
               what,
               drivers[e].name(),
               nr_ref_pending(
                   e
               ),
               nr_ref_pending_text(
                   e
               )
               ));
        end
        if (drivers[e].check_events) begin
          foreach (drivers[e].qp_errors[i]) begin
            if (nr_ref_check_event(e, EventQpError, drivers[e].qp_errors[i]) != 0) begin
              fail(nr_ref_message());
            end
          end

          // Each event is matched once, so a later finish sees only new ones
          drivers[e].qp_errors.delete();
          if (nr_ref_events_pending(e) != 0) begin
            fail($sformatf(
                 "%s: engine %s raised %0d fewer QP error events than QPs moved to Error",
                 what,
                 drivers[e].name(),
                 nr_ref_events_pending(
                     e
                 )
                 ));
          end
        end
        if (nr_ref_regions_dropped(e) != 0) begin
          fail($sformatf("%s: engine %s has %0d pages the model cannot track", what,
                         drivers[e].name(), nr_ref_regions_dropped(e)));
        end
        errors = compare_memory(e);
        if (errors != 0) begin
          fail($sformatf(
               "%s: engine %s host memory differs from the model in %0d bytes",
               what,
               drivers[e].name(),
               errors
               ));
        end
        $display("[env] engine %s: %0d commands, %0d CQEs checked, %0d pages compared",
                 drivers[e].name(), drivers[e].cmd_count, drivers[e].cqe_count,
                 nr_ref_region_count(e));
      end
    endtask
  endclass

endpackage
