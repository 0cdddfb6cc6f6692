// =============================================================================
// nr_rsp_tb.sv
// Responder testbench against a sequential model
// =============================================================================

module nr_rsp_tb;
  import nr_pkg::*;
  import nr_unit_pkg::chance;

  import "DPI-C" function int nr_tb_error_count();
  import "DPI-C" function void nr_tb_error_limit(int limit);

  localparam nr_cfg_t Cfg = NR_CFG_DEFAULT;
  localparam int unsigned NumQps = 8;
  localparam int unsigned RqLogDepth = 4;
  localparam int unsigned RqDepth = 1 << RqLogDepth;
  localparam int unsigned Emits = 2500;
  localparam longint unsigned Timeout = 400_000;
  localparam longint unsigned Watchdog = 80_000;

  // Error cases, one QP each, raised near the end of its traffic
  localparam int unsigned QpSequenceError = 2;
  localparam int unsigned QpAccessDisabled = 3;
  localparam int unsigned QpBadRkey = 4;
  localparam int unsigned QpShortBuffer = 5;

  // Receive-WQE strides of 512 and 64 bytes. The wide QP posts WQEs with up to
  // 16 SGEs (272 bytes), more than a 256-byte WQE holds.
  localparam int unsigned QpWideStride = 6;
  localparam int unsigned QpNarrowStride = 7;
  localparam int unsigned RqLogStrideOf[NumQps] = '{2, 2, 2, 2, 2, 2, 3, 0};

  // Slots chosen to share low address bits
  localparam int unsigned SlotOf[NumQps] = '{5, 69, 133, 1029, 2047, 700, 1541, 262};

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned errors;
  longint unsigned cycle;

  nr_unit_clock #(
      .Bench  ("nr_rsp_tb"),
      .Timeout(Watchdog)
  ) u_clock (
      .clk(clk)
  );

  function automatic void fail(string message);
    nr_unit_pkg::count_error(errors, 20, "", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  nr_csr_t                                          csr;
  logic                                             tbl_wr_valid;
  nr_tbl_wr_t                                       tbl_wr;
  logic                                             slice_req_valid;
  logic                                             slice_req_ready;
  nr_slice_req_t                                    slice_req;
  logic                                             slice_rsp_valid;
  nr_slice_rsp_t                                    slice_rsp;
  logic                                             rx_req_valid;
  logic                                             rx_req_ready;
  nr_rx_slot_desc_t                                 rx_req;
  logic                                             rsp_op_valid;
  logic                                             rsp_op_ready;
  nr_rsp_op_t                                       rsp_op;
  logic                                             rwqe_rd_req_valid;
  logic                                             rwqe_rd_req_ready;
  nr_dma_rd_req_t                                   rwqe_rd_req;
  logic                                             rwqe_rd_data_valid;
  logic                                             rwqe_rd_data_ready;
  nr_dma_rd_data_t                                  rwqe_rd_data;
  logic                                             xlat_req_valid;
  logic                                             xlat_req_ready;
  nr_xlat_req_t                                     xlat_req;
  logic                                             xlat_rsp_valid;
  logic                                             xlat_rsp_ready;
  nr_xlat_rsp_t                                     xlat_rsp;
  logic                                             wr_req_valid;
  logic                                             wr_req_ready;
  nr_dma_wr_req_t                                   wr_req;
  logic                                             wr_done_valid;
  nr_dma_wr_done_t                                  wr_done;
  logic                                             wr_read_valid;
  nr_tag_t                                          wr_read_tag;
  logic                                             rxb_free_valid;
  logic                                             rxb_free_ready;
  nr_rxb_span_t                                     rxb_free;
  logic                                             cq_valid;
  logic                                             cq_ready;
  nr_cq_req_t                                       cq;
  logic                                             uevent_valid;
  logic                                             uevent_ready;
  nr_uevent_t                                       uevent;
  logic                                             rdat_error_valid;
  logic                                             rdat_error_ready;
  nr_uevent_t                                       rdat_error;
  logic             [Cfg.num_slots-1:0]             hold;
  logic             [  CNT_RSP_NUM-1:0][STAT_W-1:0] counters;

  nr_rsp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr                 (csr),
      .tbl_wr_valid        (tbl_wr_valid),
      .tbl_wr              (tbl_wr),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready),
      .slice_req           (slice_req),
      .slice_rsp_valid     (slice_rsp_valid),
      .slice_rsp           (slice_rsp),
      .rx_req_valid        (rx_req_valid),
      .rx_req_ready        (rx_req_ready),
      .rx_req              (rx_req),
      .rsp_op_valid        (rsp_op_valid),
      .rsp_op_ready        (rsp_op_ready),
      .rsp_op              (rsp_op),
      .rwqe_rd_req_valid   (rwqe_rd_req_valid),
      .rwqe_rd_req_ready   (rwqe_rd_req_ready),
      .rwqe_rd_req         (rwqe_rd_req),
      .rwqe_rd_data_valid  (rwqe_rd_data_valid),
      .rwqe_rd_data_ready  (rwqe_rd_data_ready),
      .rwqe_rd_data        (rwqe_rd_data),
      .place_xlat_req_valid(xlat_req_valid),
      .place_xlat_req_ready(xlat_req_ready),
      .place_xlat_req      (xlat_req),
      .place_xlat_rsp_valid(xlat_rsp_valid),
      .place_xlat_rsp_ready(xlat_rsp_ready),
      .place_xlat_rsp      (xlat_rsp),
      .place_wr_req_valid  (wr_req_valid),
      .place_wr_req_ready  (wr_req_ready),
      .place_wr_req        (wr_req),
      .place_wr_done_valid (wr_done_valid),
      .place_wr_done       (wr_done),
      .place_wr_read_valid (wr_read_valid),
      .place_wr_read_tag   (wr_read_tag),
      .rxb_free_valid      (rxb_free_valid),
      .rxb_free_ready      (rxb_free_ready),
      .rxb_free            (rxb_free),
      .cq_valid            (cq_valid),
      .cq_ready            (cq_ready),
      .cq                  (cq),
      .uevent_valid        (uevent_valid),
      .uevent_ready        (uevent_ready),
      .uevent              (uevent),
      .rdat_error_valid    (rdat_error_valid),
      .rdat_error_ready    (rdat_error_ready),
      .rdat_error          (rdat_error),
      .hold                (hold),
      .counters            (counters)
  );

  // ---------------------------------------------------------------------------
  // QP setup and host memory
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned        slot;
    nr_qpn_t            qpn;
    nr_qpn_t            dest_qpn;
    logic [2:0]         pmtu;
    logic [3:0] access;
    logic [4:0]         min_rnr;
    int unsigned        pkey_index;
    logic [7:0]         sgid;
    logic [15:0][7:0]   dgid;
    logic [63:0]        rq_base;
    logic [31:0]        pd;
    logic [31:0]        rkey;
    logic [63:0]        region;
    logic [63:0]        recv_region;
    logic [31:0]        lkey;
    nr_psn_t            start_psn;
  } tb_qp_t;

  typedef struct {
    logic [63:0] base;
    logic [63:0] length;
    logic [31:0] pd;
    logic [3:0] access;
  } tb_key_t;

  typedef struct {
    logic [63:0] addr;
    int unsigned length;
    logic [31:0] lkey;
  } tb_sge_t;

  localparam logic [15:0] PkeyTable[2] = '{16'hffff, 16'h8123};
  localparam longint unsigned RegionSize = 64'h10_0000;

  tb_qp_t        qp    [NumQps];
  tb_key_t       keys  [logic              [31:0]];
  logic    [7:0] host  [longint unsigned];
  tb_sge_t       rq_sge[NumQps]                    [RqDepth][$];

  function automatic logic [7:0] rxb_byte(int unsigned address);
    logic [15:0] a;
    a = 16'(address);
    return 8'(a * 7) ^ 8'(a >> 8) ^ 8'h5c;
  endfunction

  function automatic int unsigned mtu_len(logic [2:0] code);
    return 128 << code;
  endfunction

  function automatic int unsigned qp_of_slot(int unsigned slot);
    for (int q = 0; q < NumQps; q++) begin
      if (qp[q].slot == slot) return q;
    end
    return NumQps;
  endfunction

  function automatic int unsigned rq_stride(int unsigned q);
    return 64 << RqLogStrideOf[q];
  endfunction

  function automatic bit error_case(int unsigned q);
    return q >= QpSequenceError && q <= QpShortBuffer;
  endfunction

  function automatic int unsigned qp_of_address(longint unsigned address);
    for (int q = 0; q < NumQps; q++) begin
      if (address >= qp[q].region && address < qp[q].region + RegionSize) return q;
      if (address >= qp[q].recv_region && address < qp[q].recv_region + RegionSize) return q;
    end
    return NumQps;
  endfunction

  task automatic setup_qps();
    for (int q = 0; q < NumQps; q++) begin
      qp[q].slot       = SlotOf[q];
      qp[q].qpn        = nr_qpn_t'(32'h100 + q * 37);
      qp[q].dest_qpn   = nr_qpn_t'(32'ha000 + q);
      qp[q].pmtu       = 3'(1 + $urandom % 3);
      qp[q].access     = 4'b1111;
      qp[q].min_rnr    = 5'(1 + $urandom % 30);
      qp[q].pkey_index = q % 2;
      qp[q].sgid       = 8'(q % 4);
      for (int b = 0; b < 16; b++) qp[q].dgid[b] = 8'(8'h20 + b + 16 * q);
      qp[q].rq_base     = 64'h2000_0000 + 64'(q) * 64'h1_0000;
      qp[q].pd          = 32'h70 + q;
      qp[q].rkey        = {24'(q + 1), 8'h5a};
      qp[q].lkey        = {24'(q + 65), 8'h33};
      qp[q].region      = 64'h1_0000_0000 + 64'(q) * RegionSize;
      qp[q].recv_region = 64'h4000_0000 + 64'(q) * RegionSize;
      qp[q].start_psn   = (q == 0) ? 24'hffffe0 : 24'($urandom);
      keys[qp[q].rkey]  = '{qp[q].region, RegionSize, qp[q].pd, 4'b1110};
      keys[qp[q].lkey]  = '{qp[q].recv_region, RegionSize, qp[q].pd, 4'b0001};
    end
    qp[QpAccessDisabled].access = 4'b0111;

    // Receive WQEs: every ring slot holds fixed SGEs that add up to at least
    // three packets, except on the QP that tests a short buffer.
    for (int q = 0; q < NumQps; q++) begin
      for (int s = 0; s < RqDepth; s++) begin
        int unsigned count;
        int unsigned total;
        longint unsigned wqe;
        longint unsigned cursor;
        count = 1 + $urandom % 4;
        total = (q == QpShortBuffer) ? 2 * mtu_len(qp[q].pmtu) + 10 :
            3 * mtu_len(qp[q].pmtu) + $urandom % 100;
        if (q == QpNarrowStride) count = 1 + $urandom % 3;

        // A full-length Send on the wide QP reaches its last SGE, because
        // the SGEs add up to exactly three packets there
        if (q == QpWideStride) begin
          count = (s % 2 == 0) ? MAX_SGE : 1 + $urandom % MAX_SGE;
          total = 3 * mtu_len(qp[q].pmtu);
        end
        cursor = qp[q].recv_region + 64'(s) * 64'h8000 + 64'($urandom % 64);
        rq_sge[q][s] = {};
        for (int i = 0; i < count; i++) begin
          tb_sge_t sge;
          if (i == count - 1) begin
            sge.length = total;
          end else if (count > 4) begin
            // Split near evenly, so that every later SGE keeps at least a byte
            sge.length = 1 + $urandom % (2 * (total / (count - i)) - 1);
          end else begin
            sge.length = 1 + $urandom % (total / 2 + 1);
            if (sge.length >= total) sge.length = total - 1;
            if (sge.length == 0) sge.length = 1;
          end
          total -= sge.length;
          sge.addr = cursor;
          sge.lkey = qp[q].lkey;
          cursor += 64'(sge.length) + 64'($urandom % 300);
          rq_sge[q][s].push_back(sge);
        end
        wqe = qp[q].rq_base + 64'(s) * 64'(rq_stride(q));
        for (int b = 0; b < 8; b++) host[wqe+b] = 8'(wr_id_of(q, s) >> (8 * b));
        host[wqe+8] = 8'(count);
        for (int i = 0; i < count; i++) begin
          longint unsigned segment;
          segment = wqe + 16 + 16 * i;
          for (int b = 0; b < 8; b++) host[segment+b] = 8'(rq_sge[q][s][i].addr >> (8 * b));
          for (int b = 0; b < 4; b++) host[segment+8+b] = 8'(rq_sge[q][s][i].length >> (8 * b));
          for (int b = 0; b < 4; b++) host[segment+12+b] = 8'(rq_sge[q][s][i].lkey >> (8 * b));
        end
      end
    end
  endtask

  function automatic logic [63:0] wr_id_of(int unsigned q, int unsigned s);
    return {32'hbeef_0000 + 32'(q), 32'(s)};
  endfunction

  // ---------------------------------------------------------------------------
  // Sequential model of the responder
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_rsp_op_e  op;
    nr_psn_t     psn;
    logic [7:0]  syndrome;
    logic [23:0] msn;
    bit          big;
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] dma_len;
    nr_psn_t     num_rsp;
    bit          ring_valid;
    logic [4:0]  ring_index;
    logic [4:0]  ring_count;
    int unsigned seq;
  } exp_rsp_t;

  typedef struct {
    bit          error;
    logic [7:0]  status;
    logic [7:0]  opcode;
    logic [63:0] wr_id;
    logic [31:0] byte_len;
    logic [31:0] imm;
    bit          imm_valid;
    int unsigned wqe_index;
    int unsigned seq;
  } exp_cqe_t;

  typedef struct {
    nr_psn_t     epsn;
    logic [23:0] msn;
    bit          nak_sent;
    bit          send_busy;
    bit          write_busy;
    int unsigned recv_offset;
    logic [63:0] write_va;
    logic [31:0] write_rkey;
    int unsigned write_remaining;
    int unsigned rq_pi;
    int unsigned rq_ci;
    logic [4:0]  ring_head;
    logic [4:0]  ring_count;
    bit          dead;
  } model_qp_t;

  typedef enum {
    M_DROP,
    M_SEQ_NAK,
    M_DUPLICATE,
    M_RNR,
    M_FATAL,
    M_ACCEPT
  } model_outcome_e;

  model_qp_t             mq          [NumQps];
  exp_rsp_t              exp_rsp     [NumQps]                    [$];
  exp_cqe_t              exp_cqe     [NumQps]                    [$];
  int unsigned           exp_events  [NumQps];
  logic            [7:0] exp_mem     [longint unsigned];
  int unsigned           exp_owner   [longint unsigned];
  longint unsigned       exp_bytes   [NumQps];
  longint unsigned       barred_first[NumQps];
  longint unsigned       barred_stop [NumQps];
  int unsigned           deep_sge    [NumQps];
  int unsigned           exp_free    [logic              [28:0]];

  function automatic exp_rsp_t plain_rsp(nr_rsp_op_e op, nr_psn_t psn, logic [1:0] kind,
                                         logic [4:0] code, logic [23:0] msn);
    exp_rsp_t r;
    r          = '{op: op, default: '0};
    r.psn      = psn;
    r.syndrome = {1'b0, kind, code};
    r.msn      = msn;
    return r;
  endfunction

  // Place a Send packet into the receive WQE; returns 0 when the buffer ends
  function automatic bit model_send_place(int unsigned q, int unsigned s, int unsigned offset,
                                          int unsigned length, int unsigned rxb, int unsigned seq);
    int unsigned prefix;
    int unsigned done;
    prefix = 0;
    done   = 0;
    foreach (rq_sge[q][s][i]) begin
      int unsigned seg_start;
      int unsigned seg_end;
      seg_start = prefix;
      seg_end   = prefix + rq_sge[q][s][i].length;
      while (done < length && offset + done >= seg_start && offset + done < seg_end) begin
        longint unsigned address;
        address            = rq_sge[q][s][i].addr + 64'(offset + done - seg_start);
        exp_mem[address]   = rxb_byte(rxb + done);
        exp_owner[address] = seq;
        exp_bytes[q]++;
        done++;
        if (deep_sge[q] < i + 1) deep_sge[q] = i + 1;
      end
      prefix = seg_end;
    end
    return done == length;
  endfunction

  // The QP stops at a fatal error. The test moves it to Error, which completes
  // every posted receive WQE not yet consumed with a flush error. A Send in
  // progress consumed its WQE at its first packet, and that WQE goes first.
  function automatic void model_kill(int unsigned q);
    mq[q].dead = 1;
    if (mq[q].send_busy) begin
      exp_cqe_t c;
      c               = '{error: 1, default: '0};
      c.status        = WC_WR_FLUSH_ERR;
      c.wr_id         = wr_id_of(q, (mq[q].rq_ci - 1) % RqDepth);
      mq[q].send_busy = 0;
      exp_cqe[q].push_back(c);
    end
    while (mq[q].rq_ci != mq[q].rq_pi) begin
      exp_cqe_t c;
      c        = '{error: 1, default: '0};
      c.status = WC_WR_FLUSH_ERR;
      c.wr_id  = wr_id_of(q, mq[q].rq_ci % RqDepth);
      exp_cqe[q].push_back(c);
      mq[q].rq_ci++;
    end
  endfunction

  function automatic model_outcome_e model_packet(int unsigned q, nr_rx_desc_t d, int unsigned seq);
    model_qp_t m;
    logic [7:0] op;
    bit send, write, read, atomic, first, middle, last, only, imm;
    bit                 seq_ok;
    bit                 len_ok;
    bit                 enabled;
    bit                 wqe_needed;
    nr_psn_t            delta;
    int unsigned        pmtu;
    logic        [23:0] msn_before;
    nr_psn_t            num_rsp;
    logic        [15:0] pkey;
    bit                 pkey_ok;

    m  = mq[q];
    op = d.opcode;
    send   = (op <= 8'h05) || op == 8'h16 || op == 8'h17;
    write  = op >= 8'h06 && op <= 8'h0b;
    read   = op == 8'h0c;
    atomic = op == 8'h13 || op == 8'h14;
    first  = op == 8'h00 || op == 8'h06;
    middle = op == 8'h01 || op == 8'h07;
    last   = op == 8'h02 || op == 8'h03 || op == 8'h08 || op == 8'h09 || op == 8'h16;
    only   = op == 8'h04 || op == 8'h05 || op == 8'h0a || op == 8'h0b || op == 8'h17;
    imm    = op == 8'h03 || op == 8'h05 || op == 8'h09 || op == 8'h0b;
    pmtu   = mtu_len(qp[q].pmtu);

    exp_free[{d.rxb_addr, d.pay_len}]++;

    // State, P_Key and source path
    if (m.dead) return M_DROP;
    pkey    = PkeyTable[qp[q].pkey_index];
    pkey_ok = d.pkey[14:0] == pkey[14:0] && (d.pkey[15] || pkey[15]);
    if (!pkey_ok) return M_DROP;
    if (d.gid_index != qp[q].sgid[3:0] || d.src_ip[15:12] != qp[q].dgid[15:12]) return M_DROP;

    // PSN class
    delta = d.psn - m.epsn;
    if (delta[23]) begin
      if (read) begin
        exp_rsp_t r;
        r         = plain_rsp(RSPOP_DUP_READ, d.psn, 2'b00, 5'd0, m.msn);
        r.big     = 1;
        r.va      = d.va;
        r.rkey    = d.rkey;
        r.dma_len = d.dma_len;
        r.num_rsp = d.dma_len == 0 ? 1 : (d.dma_len + pmtu - 1) / pmtu;
        exp_rsp[q].push_back(r);
      end else if (atomic) begin
        exp_rsp_t r;
        r            = plain_rsp(RSPOP_DUP_ATOMIC, d.psn, 2'b00, 5'd0, m.msn);
        r.big        = 1;
        r.va         = d.va;
        r.rkey       = d.rkey;
        r.ring_valid = 1;
        r.ring_index = m.ring_head;
        r.ring_count = m.ring_count;
        exp_rsp[q].push_back(r);
      end else begin
        exp_rsp[q].push_back(plain_rsp(
                             RSPOP_ACK, m.epsn - 1, AETH_TYPE_ACK, AETH_CREDIT_INVALID, m.msn));
      end
      return M_DUPLICATE;
    end
    if (delta != 0) begin
      if (m.nak_sent) return M_DROP;
      exp_rsp[q].push_back(plain_rsp(RSPOP_NAK, m.epsn, AETH_TYPE_NAK, NAK_PSN_SEQ_ERROR, m.msn));
      mq[q].nak_sent = 1;
      return M_SEQ_NAK;
    end

    // Opcode sequence and lengths
    if (first || only || read || atomic) seq_ok = !m.send_busy && !m.write_busy;
    else if (send) seq_ok = m.send_busy;
    else seq_ok = m.write_busy;
    len_ok = 1;
    if (first || middle) len_ok = d.pay_len == pmtu;
    if (last || only) len_ok = d.pay_len <= pmtu;
    if (send && last && d.pay_len == 0) len_ok = 0;
    if (write && first && !(d.dma_len > d.pay_len)) len_ok = 0;
    if (write && middle && !(m.write_remaining > d.pay_len)) len_ok = 0;
    if (write && last && m.write_remaining != d.pay_len) len_ok = 0;
    if (write && only && d.dma_len != d.pay_len) len_ok = 0;
    if (atomic && d.va[2:0] != 0) len_ok = 0;
    if (!seq_ok || !len_ok || !(send || write || read || atomic)) begin
      exp_rsp[q].push_back(plain_rsp(RSPOP_NAK, d.psn, AETH_TYPE_NAK, NAK_INVALID_REQUEST, m.msn));
      exp_events[q]++;
      model_kill(q);
      return M_FATAL;
    end
    enabled = write ? qp[q].access[ACC_REMOTE_WRITE] : read ? qp[q].access[ACC_REMOTE_READ] :
              atomic ? qp[q].access[ACC_REMOTE_ATOMIC] : 1'b1;
    if (!enabled) begin
      // An Atomic on a QP without atomics is an invalid request
      exp_rsp[q].push_back(
          plain_rsp(
          RSPOP_NAK, d.psn, AETH_TYPE_NAK, atomic ? NAK_INVALID_REQUEST : NAK_REMOTE_ACCESS, m.msn
          ));
      exp_events[q]++;
      model_kill(q);
      return M_FATAL;
    end
    wqe_needed = (send && (first || only)) || (write && imm);
    if (wqe_needed && m.rq_pi == m.rq_ci) begin
      exp_rsp[q].push_back(plain_rsp(RSPOP_NAK, d.psn, AETH_TYPE_RNR, qp[q].min_rnr, m.msn));
      mq[q].nak_sent = 1;
      return M_RNR;
    end

    // Accepted
    msn_before = m.msn;
    num_rsp    = d.dma_len == 0 ? 1 : (d.dma_len + pmtu - 1) / pmtu;
    m.nak_sent = 0;
    m.epsn     = m.epsn + (read ? num_rsp : 1);
    if (last || only || read || atomic) m.msn = m.msn + 1;

    if (read || atomic) begin
      exp_rsp_t r;
      r            = plain_rsp(read ? RSPOP_READ : RSPOP_ATOMIC, d.psn, 2'b00, 5'd0, m.msn);
      r.big        = 1;
      r.va         = d.va;
      r.rkey       = d.rkey;
      r.dma_len    = d.dma_len;
      r.num_rsp    = read ? num_rsp : 24'd0;
      r.ring_valid = 1;
      r.ring_index = m.ring_head;
      r.ring_count = m.ring_count;
      m.ring_head  = m.ring_head + 1;
      if (m.ring_count < RING_ENTRIES) m.ring_count = m.ring_count + 1;
      exp_rsp[q].push_back(r);
      mq[q] = m;
      return M_ACCEPT;
    end

    begin
      int unsigned wqe;
      int unsigned slot_index;
      bit          place_ok;
      bit          access_error;
      int unsigned offset;
      offset       = m.recv_offset;
      wqe          = (send && !(first || only)) ? m.rq_ci - 1 : m.rq_ci;
      slot_index   = wqe % RqDepth;
      place_ok     = 1;
      access_error = 0;
      if (wqe_needed) m.rq_ci++;

      if (send) begin
        if (d.pay_len != 0)
          place_ok = model_send_place(q, slot_index, offset, d.pay_len, d.rxb_addr, seq);
        m.send_busy   = first || middle;
        m.recv_offset = (first || middle) ? offset + d.pay_len : 0;
      end else begin
        logic [63:0] va;
        logic [31:0] rkey;
        va   = (first || only) ? d.va : m.write_va;
        rkey = (first || only) ? d.rkey : m.write_rkey;
        if (d.pay_len != 0) begin
          if (!keys.exists(
                  rkey
              ) || keys[rkey].pd != qp[q].pd || va < keys[rkey].base ||
                  va + d.pay_len > keys[rkey].base + keys[rkey].length) begin
            access_error = 1;
          end else begin
            for (int i = 0; i < d.pay_len; i++) begin
              exp_mem[va+i]   = rxb_byte(d.rxb_addr + i);
              exp_owner[va+i] = seq;
              exp_bytes[q]++;
            end
          end
        end
        m.write_busy  = first || middle;
        m.recv_offset = (first || middle) ? offset + d.pay_len : 0;
        if (first) begin
          m.write_rkey      = d.rkey;
          m.write_remaining = d.dma_len - d.pay_len;
        end else begin
          m.write_remaining = m.write_remaining - d.pay_len;
        end
        m.write_va = va + d.pay_len;
      end

      if (!place_ok || access_error) begin
        // NAK at the packet PSN, carrying the MSN before this packet
        exp_rsp[q].push_back(plain_rsp(
                             RSPOP_NAK,
                             d.psn,
                             AETH_TYPE_NAK,
                             access_error ? NAK_REMOTE_ACCESS : NAK_INVALID_REQUEST,
                             msn_before
                             ));
        exp_events[q]++;
        if (wqe_needed || (send && !(first || only))) begin
          exp_cqe_t c;
          c        = '{error: 1, default: '0};
          c.status = access_error ? WC_LOC_PROT_ERR : WC_LOC_LEN_ERR;
          c.wr_id  = wr_id_of(q, slot_index);
          c.seq    = seq;
          exp_cqe[q].push_back(c);
        end
        // The failing packet has completed the WQE of its Send
        if (send) m.send_busy = 0;
        mq[q] = m;
        model_kill(q);
        return M_FATAL;
      end

      if (d.ack_req) begin
        exp_rsp[q].push_back(plain_rsp(RSPOP_ACK, d.psn, AETH_TYPE_ACK, AETH_CREDIT_INVALID, m.msn
                             ));
      end
      if ((send && (last || only)) || (write && imm)) begin
        exp_cqe_t c;
        c           = '{error: 0, default: '0};
        c.status    = WC_SUCCESS;
        c.opcode    = write ? WC_OP_RECV_RDMA_IMM : WC_OP_RECV;
        c.wr_id     = wr_id_of(q, slot_index);
        c.byte_len  = offset + d.pay_len;
        c.imm       = d.imm;
        c.imm_valid = imm;
        c.wqe_index = wqe % 65536;
        c.seq       = seq;
        exp_cqe[q].push_back(c);
      end
    end
    mq[q] = m;
    return M_ACCEPT;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus: requesters that react to the model like the far end would
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_rx_desc_t desc;
    int unsigned next_psn_gap;
  } gen_pkt_t;

  nr_rx_slot_desc_t stream         [     $];
  int unsigned      stream_qp      [     $];
  gen_pkt_t         sent_pkts      [NumQps] [$];
  int unsigned      cursor         [NumQps];
  nr_psn_t          next_psn       [NumQps];
  int unsigned      rewind_in      [NumQps];
  int unsigned      posted         [NumQps];
  int unsigned      rxb_cursor;
  int unsigned      error_done     [NumQps];
  int unsigned      count_dup;
  int unsigned      count_gap;
  int unsigned      count_seq_nak;
  int unsigned      count_rnr;
  int unsigned      count_doorbell;

  function automatic nr_rx_desc_t base_desc(int unsigned q, logic [7:0] opcode, nr_psn_t psn,
                                            int unsigned pay_len);
    nr_rx_desc_t d;
    d           = '0;
    d.opcode    = opcode;
    d.pkey      = PkeyTable[qp[q].pkey_index];
    d.dest_qp   = qp[q].qpn;
    d.psn       = psn;
    d.gid_index = qp[q].sgid[3:0];
    d.src_ip    = qp[q].dgid;
    d.pay_len   = PLEN_W'(pay_len);
    return d;
  endfunction

  // Append one message of a random kind to the QP's packet list
  function automatic void new_message(int unsigned q, bit force_error);
    int unsigned pmtu;
    int unsigned kind;
    int unsigned length;
    int unsigned packets;
    logic [63:0] va;
    logic [31:0] imm;
    pmtu = mtu_len(qp[q].pmtu);
    kind = $urandom % 10;
    imm  = $urandom;
    if (force_error) begin
      kind = (q == QpSequenceError) ? 10 : (q == QpAccessDisabled) ? 9 : (q == QpBadRkey) ? 5 : 0;
    end

    if (kind == 10) begin
      // Write middle with no message in progress
      gen_pkt_t p;
      p.desc = base_desc(q, OP_WRITE_MIDDLE, next_psn[q], pmtu);
      p.desc.ack_req = 1;
      sent_pkts[q].push_back(p);
      next_psn[q]++;
      return;
    end
    if (kind == 8 || kind == 9) begin
      gen_pkt_t p;
      p.desc = base_desc(q, kind == 8 ? OP_READ_REQ : OP_FETCH_ADD, next_psn[q], 0);
      p.desc.va = qp[q].region + 64'($urandom % 4096) * 8;
      p.desc.rkey = qp[q].rkey;
      if (kind == 8) begin
        // Now and then the 70,000-byte Read of the design review (69 responses at
        // PMTU 1024)
        p.desc.dma_len = chance(10) ? 70000 : $urandom % (5 * pmtu);
        next_psn[q] += p.desc.dma_len == 0 ? 1 : (p.desc.dma_len + pmtu - 1) / pmtu;
      end else begin
        p.desc.swap_add = {$urandom, $urandom};
        next_psn[q]++;
      end
      p.desc.ack_req = 1;
      sent_pkts[q].push_back(p);
      return;
    end

    // Sends (0..4) and Writes (5..7), with or without immediate
    length = (kind <= 4) ? $urandom % (3 * pmtu + 1) : 1 + $urandom % (3 * pmtu);
    if (force_error && q == QpShortBuffer) length = 3 * pmtu;
    if (q == QpWideStride && kind <= 4 && chance(40)) length = 3 * pmtu;
    packets = (length == 0) ? 1 : (length + pmtu - 1) / pmtu;
    va      = qp[q].region + 64'($urandom % (RegionSize - 16384));
    for (int i = 0; i < packets; i++) begin
      gen_pkt_t p;
      int unsigned bytes;
      bit with_imm;
      logic [7:0] opcode;
      bytes    = (i == packets - 1) ? length - i * pmtu : pmtu;
      with_imm = (kind == 1 || kind == 2 || kind == 7);
      if (kind <= 4) begin
        opcode = (packets == 1) ? (with_imm ? OP_SEND_ONLY_IMM : OP_SEND_ONLY) :
                 (i == 0) ? OP_SEND_FIRST :
                 (i == packets - 1) ? (with_imm ? OP_SEND_LAST_IMM : OP_SEND_LAST) :
                 OP_SEND_MIDDLE;
      end else begin
        opcode = (packets == 1) ? (with_imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY) :
                 (i == 0) ? OP_WRITE_FIRST :
                 (i == packets - 1) ? (with_imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST) :
                 OP_WRITE_MIDDLE;
      end
      p.desc         = base_desc(q, opcode, next_psn[q], bytes);
      p.desc.ack_req = (i == packets - 1) || chance(30);
      p.desc.imm     = imm;
      if (kind > 4 && i == 0) begin
        p.desc.va      = va;
        p.desc.rkey    = (force_error && q == QpBadRkey) ? qp[q].rkey ^ 32'h1 : qp[q].rkey;
        p.desc.dma_len = length;
      end
      sent_pkts[q].push_back(p);
      next_psn[q]++;
    end
  endfunction

  function automatic void push_doorbell(int unsigned q);
    nr_rx_slot_desc_t item;
    int unsigned room;
    room = RqDepth - (posted[q] - mq[q].rq_ci);
    if (room == 0) return;
    posted[q] += 1 + $urandom % room;
    mq[q].rq_pi = posted[q];
    item        = '0;
    item.kind   = RX_RQ_DB;
    item.slot   = nr_slot_t'(qp[q].slot);
    item.rq_pi  = nr_idx_t'(posted[q]);
    stream.push_back(item);
    stream_qp.push_back(q);
    count_doorbell++;
  endfunction

  function automatic void push_packet(int unsigned q, nr_rx_desc_t d);
    nr_rx_slot_desc_t item;
    model_outcome_e   outcome;
    int unsigned      first_new;
    d.rxb_addr = RXB_ADDR_W'(rxb_cursor);
    rxb_cursor = (rxb_cursor + ((int'(d.pay_len) + 63) / 64) * 64) % 65536;
    item       = '0;
    item.kind  = RX_PKT;
    item.slot  = nr_slot_t'(qp[q].slot);
    item.desc  = d;
    first_new  = exp_rsp[q].size();
    outcome    = model_packet(q, d, stream.size());
    for (int i = first_new; i < exp_rsp[q].size(); i++) exp_rsp[q][i].seq = stream.size();
    stream.push_back(item);
    stream_qp.push_back(q);
    if (outcome == M_SEQ_NAK) begin
      count_seq_nak++;
      rewind_in[q] = 1 + $urandom % 4;
    end
    if (outcome == M_RNR) begin
      count_rnr++;
      rewind_in[q] = 1;
    end
  endfunction

  // Packets already in flight behind a placement error: the rest of the
  // failing message and a Write right behind it must place nothing. The
  // Write targets the top 4 KB of the region, which no other Write reaches.
  function automatic void push_trailing(int unsigned q);
    nr_rx_desc_t d;
    int unsigned length;
    if (q < QpBadRkey || q > QpShortBuffer || !mq[q].dead || barred_stop[q] != 0) return;
    for (int i = cursor[q]; i < sent_pkts[q].size(); i++) begin
      logic [7:0] op;
      op = sent_pkts[q][i].desc.opcode;
      if (!(op == OP_SEND_MIDDLE || op == OP_SEND_LAST || op == OP_SEND_LAST_IMM ||
            op == OP_WRITE_MIDDLE || op == OP_WRITE_LAST || op == OP_WRITE_LAST_IMM))
        break;
      push_packet(q, sent_pkts[q][i].desc);
    end
    cursor[q] = sent_pkts[q].size();
    length = mtu_len(qp[q].pmtu);
    d = base_desc(q, OP_WRITE_ONLY, next_psn[q], length);
    d.ack_req = 1'b1;
    d.va = qp[q].region + RegionSize - 64'd4096;
    d.rkey = qp[q].rkey;
    d.dma_len = length;
    next_psn[q]++;
    barred_first[q] = d.va;
    barred_stop[q]  = d.va + 64'(length);
    push_packet(q, d);
  endfunction

  task automatic generate_stream();
    stream.delete();
    stream_qp.delete();
    exp_mem.delete();
    exp_owner.delete();
    exp_free.delete();
    count_dup      = 0;
    count_gap      = 0;
    count_seq_nak  = 0;
    count_rnr      = 0;
    count_doorbell = 0;
    for (int q = 0; q < NumQps; q++) begin
      sent_pkts[q].delete();
      exp_rsp[q].delete();
      exp_cqe[q].delete();
      mq[q]           = '{dead: 0, default: '0};
      mq[q].epsn      = qp[q].start_psn;
      next_psn[q]     = qp[q].start_psn;
      cursor[q]       = 0;
      posted[q]       = (q == 1) ? 0 : 2;
      mq[q].rq_pi     = posted[q];
      rewind_in[q]    = 0;
      error_done[q]   = 0;
      exp_events[q]   = 0;
      exp_bytes[q]    = 0;
      deep_sge[q]     = 0;
      barred_first[q] = 0;
      barred_stop[q]  = 0;
    end
    rxb_cursor = 0;

    for (int n = 0; n < Emits; n++) begin
      int unsigned q;
      q = $urandom % NumQps;
      if (mq[q].dead) continue;

      // Receive doorbells, now and then
      if (chance(8)) begin
        push_doorbell(q);
        continue;
      end

      // Go back to the expected PSN after a NAK, like a requester
      if (rewind_in[q] != 0) begin
        rewind_in[q]--;
        if (rewind_in[q] == 0) begin
          for (int i = 0; i < sent_pkts[q].size(); i++) begin
            if (sent_pkts[q][i].desc.psn == mq[q].epsn) cursor[q] = i;
          end
          if (chance(50)) push_doorbell(q);
        end
      end

      if (cursor[q] >= sent_pkts[q].size()) begin
        bit force_error;
        force_error = error_case(q) && n > Emits * 3 / 4 && error_done[q] == 0;
        if (force_error) error_done[q] = 1;
        new_message(q, force_error);
      end

      // Duplicate of a recent packet
      if (cursor[q] > 0 && chance(6)) begin
        int unsigned back;
        back = 1 + $urandom % (cursor[q] < 6 ? cursor[q] : 6);
        push_packet(q, sent_pkts[q][cursor[q]-back].desc);
        count_dup++;
        continue;
      end

      // Lost packet: skip it, and the model sees the gap
      if (chance(4) && cursor[q] + 1 < sent_pkts[q].size()) begin
        cursor[q]++;
        count_gap++;
      end

      // Occasional P_Key or source mismatch
      if (chance(2)) begin
        nr_rx_desc_t d;
        d = sent_pkts[q][cursor[q]].desc;
        if (chance(50)) d.pkey = 16'h0042;
        else d.src_ip[15] = d.src_ip[15] ^ 8'h01;
        push_packet(q, d);
        continue;
      end

      push_packet(q, sent_pkts[q][cursor[q]].desc);
      cursor[q]++;
      push_trailing(q);
    end

    // Finish each error case with a clean tail of its QP's traffic
    for (int q = QpSequenceError; q <= QpShortBuffer; q++) begin
      for (int n = 0; n < 400 && !mq[q].dead; n++) begin
        // Every step resumes at the expected PSN, as after a timeout
        cursor[q] = sent_pkts[q].size();
        for (int i = 0; i < sent_pkts[q].size(); i++) begin
          if (sent_pkts[q][i].desc.psn == mq[q].epsn) cursor[q] = i;
        end
        if (rewind_in[q] != 0) begin
          rewind_in[q] = 0;
          push_doorbell(q);
        end
        if (cursor[q] >= sent_pkts[q].size()) begin
          new_message(q, error_done[q] == 0);
          error_done[q] = 1;
        end
        push_packet(q, sent_pkts[q][cursor[q]].desc);
        cursor[q]++;
        push_trailing(q);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice commands and P_Key table
  // ---------------------------------------------------------------------------

  int unsigned slice_reads_left;

  task automatic slice_command(nr_slice_op_e op, int unsigned q);
    nr_qpc_t       image;
    nr_attr_mask_t mask;
    image                         = '0;
    image.attr.qpn                = qp[q].qpn;
    image.attr.dest_qpn           = qp[q].dest_qpn;
    image.attr.state              = 8'(QPS_RTS);
    image.attr.pmtu               = 8'(qp[q].pmtu);
    image.attr.access             = 8'(qp[q].access);
    image.attr.min_rnr_timer      = 8'(qp[q].min_rnr);
    image.attr.max_dest_rd_atomic = 8'd16;
    image.attr.rq_base            = qp[q].rq_base;
    image.attr.rq_log_depth       = 4'(RqLogDepth);
    image.attr.rq_log_stride      = 4'(RqLogStrideOf[q]);
    image.attr.rcq                = 16'(q);
    image.attr.pd                 = qp[q].pd;
    image.path.pkey_index         = 16'(qp[q].pkey_index);
    image.path.sgid_index         = qp[q].sgid;
    image.path.dgid               = qp[q].dgid;
    image.dyn.epsn                = qp[q].start_psn;
    image.dyn.rq_pi               = (q == 1) ? 16'd0 : 16'd2;
    mask                          = '0;
    if (op == SLICE_MODIFY) begin
      image.attr.state = 8'(QPS_ERR);
      mask[ATTR_STATE] = 1'b1;
    end
    do @(posedge clk); while (!slice_req_ready && rst_n);
    if (!rst_n) return;
    slice_req_valid <= 1'b1;
    slice_req.op    <= op;
    slice_req.slot  <= nr_slot_t'(qp[q].slot);
    slice_req.mask  <= mask;
    slice_req.qpc   <= image;
    @(posedge clk);
    slice_req_valid <= 1'b0;
  endtask

  task automatic write_pkey_table();
    for (int i = 0; i < 2; i++) begin
      @(posedge clk);
      tbl_wr_valid <= 1'b1;
      tbl_wr.addr  <= REG_PKEY_TABLE + REG_ADDR_W'(4 * i);
      tbl_wr.data  <= 32'(PkeyTable[i]);
    end
    @(posedge clk);
    tbl_wr_valid <= 1'b0;
  endtask

  // Moves to Error asked for by error events, sent by one process
  int unsigned error_moves[$];
  bit          slice_busy;

  initial begin
    slice_busy = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && !slice_busy && error_moves.size() != 0) begin
        int unsigned q;
        slice_busy = 1'b1;
        q          = error_moves.pop_front();
        slice_command(SLICE_MODIFY, q);
        // The MODIFY sets hold only when it reaches S3, so the drain check
        // waits out the pipeline before it looks at hold again
        repeat (8) @(posedge clk);
        slice_busy = 1'b0;
      end
    end
  end

  // Slice reads return in order; each is checked against the model
  int unsigned read_order[$];

  always @(posedge clk) begin
    if (rst_n && slice_rsp_valid) begin
      int unsigned q;
      if (read_order.size() == 0) begin
        fail("slice response without a read");
      end else begin
        q = read_order.pop_front();
        if (slice_rsp.slot != nr_slot_t'(qp[q].slot)) fail("slice response slot");
        // Packets behind a placement error pass S2 before the error is found,
        // so the PSN, MSN, ring and NAK fields of a QP stopped that way are
        // not the model's. Its RQ indices are.
        if (!mq[q].dead && (slice_rsp.qpc.dyn.epsn != mq[q].epsn ||
                            slice_rsp.qpc.attr.rq_psn != mq[q].epsn))
          fail($sformatf("qp %0d slice epsn %h, model %h", q, slice_rsp.qpc.dyn.epsn, mq[q].epsn));
        if (!mq[q].dead && slice_rsp.qpc.dyn.msn != mq[q].msn)
          fail($sformatf("qp %0d slice msn %h, model %h", q, slice_rsp.qpc.dyn.msn, mq[q].msn));
        if (slice_rsp.qpc.dyn.rq_pi != nr_idx_t'(mq[q].rq_pi) ||
            slice_rsp.qpc.dyn.rq_ci != nr_idx_t'(mq[q].rq_ci))
          fail($sformatf(
               "qp %0d slice rq pi/ci %0d/%0d, model %0d/%0d",
               q,
               slice_rsp.qpc.dyn.rq_pi,
               slice_rsp.qpc.dyn.rq_ci,
               mq[q].rq_pi,
               mq[q].rq_ci
               ));
        if (!mq[q].dead && slice_rsp.qpc.dyn.ring_count != 8'(mq[q].ring_count))
          fail($sformatf(
               "qp %0d ring count %0d, model %0d", q, slice_rsp.qpc.dyn.ring_count, mq[q].ring_count
               ));
        if (!mq[q].dead && slice_rsp.qpc.dyn.ring_head != 8'(mq[q].ring_head))
          fail($sformatf(
               "qp %0d ring head %0d, model %0d", q, slice_rsp.qpc.dyn.ring_head, mq[q].ring_head));
        if (!mq[q].dead && slice_rsp.qpc.dyn.resp_flags[RESP_FLAG_NAK_SENT] != mq[q].nak_sent)
          fail($sformatf("qp %0d NAK-sent flag", q));
        if (slice_rsp.qpc.attr.rcq != 16'(q) || slice_rsp.qpc.attr.rq_base != qp[q].rq_base ||
            slice_rsp.qpc.attr.rq_log_depth != 4'(RqLogDepth) ||
            slice_rsp.qpc.attr.rq_log_stride != 4'(RqLogStrideOf[q]))
          fail($sformatf(
               "qp %0d slice read RCQ %0d, RQ base %h, sizes %0d/%0d, not those it was created with",
               q,
               slice_rsp.qpc.attr.rcq,
               slice_rsp.qpc.attr.rq_base,
               slice_rsp.qpc.attr.rq_log_depth,
               slice_rsp.qpc.attr.rq_log_stride
               ));
        if (slice_rsp.qpc.attr.qpn != '0 || slice_rsp.qpc.path != '0)
          fail("slice read returned a field owned by another unit");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------

  int unsigned stream_index;
  int unsigned accepted;
  bit          bursty;
  bit          traffic_on;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_req_valid <= 1'b0;
      stream_index <= 0;
      accepted     <= 0;
    end else begin
      if (rx_req_valid && rx_req_ready) begin
        accepted <= accepted + 1;
        if (accepted == perf_first_index) perf_first_cycle <= cycle;
        if (perf_mode && accepted == stream.size() - 1) perf_last_cycle <= cycle;
      end
      if (!rx_req_valid || rx_req_ready) begin
        if (traffic_on && stream_index < stream.size() && (bursty || chance(35))) begin
          rx_req_valid <= 1'b1;
          rx_req       <= stream[stream_index];
          stream_index <= stream_index + 1;
        end else begin
          rx_req_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (perf_mode) bursty <= 1'b1;
    else if (cycle % 400 == 0) bursty <= chance(50);
  end

  // ---------------------------------------------------------------------------
  // Response obligations, completions, events and RX buffer releases
  // ---------------------------------------------------------------------------

  // Payload writes still waiting for their response, by packet sequence
  typedef struct {
    int unsigned q;
    int unsigned seq;
    nr_tag_t     tag;
  } tb_write_t;

  tb_write_t   writes_open[     $];

  int unsigned got_rsp;
  int unsigned got_flush;
  int unsigned got_cqe;
  int unsigned got_events [NumQps];

  // Rate check: 64-byte Writes of one QP back to back with no backpressure
  localparam int unsigned PerfPackets = 200;
  bit              perf_mode = 1'b0;
  int unsigned     perf_first_index = '1;
  longint unsigned perf_first_cycle;
  longint unsigned perf_last_cycle;

  always @(posedge clk) begin
    rsp_op_ready   <= perf_mode || chance(70);
    cq_ready       <= perf_mode || chance(70);
    uevent_ready   <= perf_mode || chance(60);
    rxb_free_ready <= perf_mode || chance(80);
  end

  always @(posedge clk) begin
    if (rst_n && rsp_op_valid && rsp_op_ready) begin
      int unsigned q;
      exp_rsp_t e;
      q = qp_of_slot(rsp_op.slot);
      got_rsp++;
      if (q == NumQps || exp_rsp[q].size() == 0) begin
        fail($sformatf(
             "unexpected rsp_op %s psn %h slot %0d", rsp_op.op.name(), rsp_op.psn, rsp_op.slot));
      end else begin
        e = exp_rsp[q].pop_front();
        if (rsp_op.op != e.op || rsp_op.psn != e.psn || rsp_op.msn != e.msn ||
            (!e.big && rsp_op.syndrome != e.syndrome))
          fail($sformatf(
               "qp %0d rsp_op %s psn %h syn %h msn %h, expected %s psn %h syn %h msn %h",
               q,
               rsp_op.op.name(),
               rsp_op.psn,
               rsp_op.syndrome,
               rsp_op.msn,
               e.op.name(),
               e.psn,
               e.syndrome,
               e.msn
               ));
        if (e.big && (rsp_op.va != e.va || rsp_op.rkey != e.rkey ||
                      (e.op != RSPOP_DUP_ATOMIC && e.op != RSPOP_ATOMIC &&
                       (rsp_op.dma_len != e.dma_len || rsp_op.num_rsp != e.num_rsp)) ||
                      rsp_op.pmtu != qp[q].pmtu || rsp_op.pd != qp[q].pd))
          fail($sformatf("qp %0d %s fields", q, rsp_op.op.name()));
        if (e.ring_valid && rsp_op.ring_index != e.ring_index)
          fail($sformatf("qp %0d ring index %0d, expected %0d", q, rsp_op.ring_index, e.ring_index
               ));
        if (e.ring_valid && rsp_op.ring_count != e.ring_count)
          fail($sformatf("qp %0d ring count %0d, expected %0d", q, rsp_op.ring_count, e.ring_count
               ));
        // Ordering rule: nr_rdat issues a Read or Atomic when it takes it, so
        // every payload write of the packets before it has its response
        if (e.big) begin
          foreach (writes_open[i]) begin
            if (writes_open[i].q == q && writes_open[i].seq < e.seq)
              fail($sformatf(
                   "qp %0d %s before the write response of packet %0d",
                   q,
                   rsp_op.op.name(),
                   writes_open[i].seq
                   ));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && uevent_valid && uevent_ready) begin
      int unsigned q;
      q = qp_of_slot(uevent.slot);
      if (q == NumQps || uevent.kind != UEV_QP_ERROR || uevent.qpn != qp[q].qpn)
        fail("unexpected unit event");
      else begin
        got_events[q]++;
        // Like the command unit, move the QP to Error
        error_moves.push_back(q);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && rxb_free_valid && rxb_free_ready) begin
      logic [28:0] key;
      key = {rxb_free.addr, rxb_free.len};
      if (!exp_free.exists(key) || exp_free[key] == 0) fail("RX span freed twice or unknown");
      else exp_free[key]--;
      // No write may still read from a span once it is freed
      foreach (reads_pending[i]) begin
        if (reads_pending[i].addr < 32'(rxb_free.addr) + 32'(rxb_free.len) &&
            reads_pending[i].addr + reads_pending[i].len > 32'(rxb_free.addr)) begin
          fail($sformatf("RX span %h freed before the write from %h was read", rxb_free.addr,
                         reads_pending[i].addr));
        end
      end
    end
  end

  // Host error injection: the write to this address answers SLVERR late
  bit              fail_write_armed = 1'b0;
  longint unsigned fail_write_addr;

  always @(posedge clk) begin
    if (rst_n && cq_valid && cq_ready) begin
      int unsigned q;
      exp_cqe_t e;
      q = cq.cqn;
      got_cqe++;
      if (cq.cqe.status == WC_WR_FLUSH_ERR) got_flush++;
      if (q >= NumQps || exp_cqe[q].size() == 0) begin
        fail("unexpected CQE");
      end else begin
        e = exp_cqe[q].pop_front();
        if (cq.cqe.wr_id != e.wr_id || cq.cqe.status != e.status || cq.cqe.qpn != 32'(qp[q].qpn))
          fail($sformatf(
               "qp %0d CQE wr_id %h status %0d, expected %h %0d",
               q,
               cq.cqe.wr_id,
               cq.cqe.status,
               e.wr_id,
               e.status
               ));
        if (!e.error && (cq.cqe.opcode != e.opcode || cq.cqe.byte_len != e.byte_len ||
                         cq.cqe.src_qp != 32'(qp[q].dest_qpn) ||
                         cq.cqe.wqe_index != nr_idx_t'(e.wqe_index) ||
                         cq.cqe.flags[CQE_FLAG_IMM] != e.imm_valid ||
                         (e.imm_valid && cq.cqe.imm != e.imm)))
          fail($sformatf(
               "qp %0d CQE fields: opcode %0d len %0d index %0d, expected %0d %0d %0d",
               q,
               cq.cqe.opcode,
               cq.cqe.byte_len,
               cq.cqe.wqe_index,
               e.opcode,
               e.byte_len,
               e.wqe_index
               ));
        // Ordering rule: every payload write of the message and before it
        // has its response
        foreach (writes_open[i]) begin
          if (writes_open[i].q == q && writes_open[i].seq <= e.seq)
            fail($sformatf(
                 "qp %0d CQE before the write response of packet %0d", q, writes_open[i].seq));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Translation model
  // ---------------------------------------------------------------------------

  nr_xlat_rsp_t pieces[Cfg.num_slots][$];
  int unsigned pieces_total;

  always @(posedge clk) xlat_req_ready <= perf_mode || chance(75);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlat_rsp_valid <= 1'b0;
      pieces_total = 0;
    end else begin
      if (xlat_req_valid && xlat_req_ready) begin
        nr_xlat_rsp_t piece;
        logic [63:0] va;
        longint unsigned left;
        nr_xlat_status_e status;
        status = XLAT_OK;
        if (!keys.exists(xlat_req.key)) status = XLAT_BAD_KEY;
        else if (keys[xlat_req.key].pd != xlat_req.pd) status = XLAT_BAD_PD;
        else if ((xlat_req.access & ~keys[xlat_req.key].access) != 0) status = XLAT_BAD_ACCESS;
        else if (xlat_req.va < keys[xlat_req.key].base ||
                 xlat_req.va + xlat_req.len > keys[xlat_req.key].base + keys[xlat_req.key].length)
          status = XLAT_BAD_BOUNDS;
        if (xlat_req.len == 0) fail("zero-length translation request");
        piece      = '0;
        piece.slot = xlat_req.slot;
        piece.tag  = xlat_req.tag;
        if (status != XLAT_OK) begin
          piece.status = status;
          piece.last   = 1'b1;
          pieces[xlat_req.slot].push_back(piece);
          pieces_total++;
        end else begin
          va   = xlat_req.va;
          left = xlat_req.len;
          while (left != 0) begin
            longint unsigned span;
            span = 4096 - (va % 4096);
            if (span > left) span = left;
            piece.pa   = va;
            piece.len  = PLEN_W'(span);
            piece.last = (span == left);
            pieces[xlat_req.slot].push_back(piece);
            pieces_total++;
            va += span;
            left -= span;
          end
        end
      end

      // Pieces leave in order per slot, in any order across slots
      if (!xlat_rsp_valid || xlat_rsp_ready) begin
        xlat_rsp_valid <= 1'b0;
        if (pieces_total != 0 && (perf_mode || chance(70))) begin
          int unsigned pick;
          int unsigned found;
          found = 0;
          pick  = $urandom % pieces_total;
          foreach (qp[q]) begin
            if (found == 0 && pieces[qp[q].slot].size() != 0) begin
              if (pick < pieces[qp[q].slot].size() || chance(30)) begin
                xlat_rsp_valid <= 1'b1;
                xlat_rsp       <= pieces[qp[q].slot].pop_front();
                pieces_total--;
                found = 1;
              end else begin
                pick -= pieces[qp[q].slot].size();
              end
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DMA model: WQE reads and placement writes
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_dma_rd_req_t  req;
    longint unsigned due;
  } tb_read_t;

  typedef struct {
    nr_tag_t         tag;
    longint unsigned due;
    int unsigned     index;
    bit              error;
  } tb_done_t;


  tb_read_t              reads     [     $];
  int unsigned           read_beat;
  tb_done_t              dones     [     $];
  logic            [7:0] dut_mem   [longint unsigned];
  longint unsigned       dut_bytes [NumQps];

  // A receive-WQE read starts on a ring slot of its QP, stays inside that
  // slot and covers the SGEs posted there
  function automatic void check_wqe_read(nr_dma_rd_req_t req);
    int unsigned     q;
    int unsigned     stride;
    int unsigned     s;
    int unsigned     needed;
    longint unsigned offset;
    q = NumQps;
    for (int i = 0; i < NumQps; i++) begin
      stride = rq_stride(i);
      if (req.addr >= qp[i].rq_base && req.addr < qp[i].rq_base + 64'(RqDepth * stride)) q = i;
    end
    if (q == NumQps) begin
      fail($sformatf("receive-WQE read at %h outside every ring", req.addr));
      return;
    end
    stride = rq_stride(q);
    offset = req.addr - qp[q].rq_base;
    s      = int'(offset / stride);
    needed = RWQE_DATA_OFFSET + 16 * rq_sge[q][s].size();
    if (offset % stride != 0 || int'(req.len) > stride || int'(req.len) < needed)
      fail($sformatf(
           "qp %0d receive-WQE read of %0d bytes at offset %0d, stride %0d, %0d bytes posted",
           q,
           req.len,
           offset,
           stride,
           needed
           ));
  endfunction

  always @(posedge clk) begin
    rwqe_rd_req_ready <= perf_mode || chance(60);
    wr_req_ready      <= perf_mode || chance(70);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwqe_rd_data_valid <= 1'b0;
      read_beat = 0;
    end else begin
      if (rwqe_rd_req_valid && rwqe_rd_req_ready) begin
        check_wqe_read(rwqe_rd_req);
        reads.push_back('{rwqe_rd_req, cycle + 20 + $urandom % 60});
      end
      if (rwqe_rd_data_valid && rwqe_rd_data_ready) begin
        rwqe_rd_data_valid <= 1'b0;
        if (rwqe_rd_data.last) begin
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if ((!rwqe_rd_data_valid || rwqe_rd_data_ready) && reads.size() != 0 &&
          reads[0].due <= cycle && chance(
              80
          )) begin
        nr_dma_rd_data_t beat;
        int unsigned beats;
        beats = (int'(reads[0].req.len) + 63) / 64;
        beat  = '0;
        for (int b = 0; b < 64; b++) begin
          longint unsigned address;
          address = reads[0].req.addr + 64'(read_beat * 64 + b);
          if (read_beat * 64 + b < reads[0].req.len && host.exists(address)) begin
            beat.data[8*b+:8] = host[address];
          end
        end
        beat.last = (read_beat == beats - 1);
        // The data channel holds a beat until it is taken
        if (!(rwqe_rd_data_valid && !rwqe_rd_data_ready)) begin
          rwqe_rd_data_valid <= 1'b1;
          rwqe_rd_data       <= beat;
        end
      end
    end
  end

  // Source data of accepted writes, read out in issue order two cycles
  // after acceptance, always ahead of the write response
  typedef struct {
    nr_tag_t         tag;
    int unsigned     addr;
    int unsigned     len;
    longint unsigned due;
  } pending_read_t;

  pending_read_t reads_pending[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_read_valid <= 1'b0;
      reads_pending.delete();
    end else begin
      wr_read_valid <= 1'b0;
      if (reads_pending.size() != 0 && reads_pending[0].due <= cycle) begin
        wr_read_valid <= 1'b1;
        wr_read_tag   <= reads_pending[0].tag;
        void'(reads_pending.pop_front());
      end
      if (wr_req_valid && wr_req_ready) begin
        reads_pending.push_back('{wr_req.tag, 32'(wr_req.rxb_addr), 32'(wr_req.len), cycle + 2});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_valid <= 1'b0;
    end else begin
      wr_done_valid <= 1'b0;
      if (wr_req_valid && wr_req_ready) begin
        int unsigned q;
        q = qp_of_address(wr_req.addr);
        if (!wr_req.from_rxb || wr_req.len == 0) fail("placement write format");
        if (q == NumQps) begin
          fail($sformatf("placement write outside every region at %h", wr_req.addr));
        end else begin
          if (wr_req.addr < barred_stop[q] && wr_req.addr + 64'(wr_req.len) > barred_first[q]) begin
            fail($sformatf(
                 "qp %0d: write at %h for a packet behind a placement error", q, wr_req.addr));
          end
          for (int i = 0; i < wr_req.len; i++) begin
            dut_mem[wr_req.addr+i] = rxb_byte(32'(wr_req.rxb_addr) + i);
            dut_bytes[q]++;
          end
          writes_open.push_back('{q, exp_owner.exists(wr_req.addr) ? exp_owner[wr_req.addr] : 0,
                                wr_req.tag});
          if (fail_write_armed && wr_req.addr == fail_write_addr) begin
            dones.push_back('{wr_req.tag, cycle + 400, 0, 1});
            fail_write_armed = 1'b0;
          end else begin
            dones.push_back('{wr_req.tag, cycle + 5 + $urandom % (perf_mode ? 20 : 80), 0, 0});
          end
        end
      end
      if (dones.size() != 0) begin
        int unsigned pick;
        pick = $urandom % dones.size();
        // The rate run answers the oldest due write, so write responses
        // never fall behind one per cycle there
        if (perf_mode) begin
          pick = 0;
          while (pick + 1 < dones.size() && dones[pick].due > cycle) pick++;
        end
        if (dones[pick].due <= cycle) begin
          wr_done_valid <= 1'b1;
          wr_done.tag   <= dones[pick].tag;
          wr_done.error <= dones[pick].error;
          // The oldest open write with this tag is the one answered
          foreach (writes_open[i]) begin
            if (writes_open[i].tag == dones[pick].tag) begin
              writes_open.delete(i);
              break;
            end
          end
          dones.delete(pick);
        end
      end
    end
  end

  // Hold against the open writes and requests in flight
  always @(posedge clk) begin
    if (rst_n) begin
      foreach (writes_open[i]) begin
        if (!hold[qp[writes_open[i].q].slot])
          fail($sformatf("hold low on qp %0d with a write open", writes_open[i].q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    nr_tb_error_limit(1_000_000);
    seed = nr_unit_pkg::plusarg_seed();
    void'($urandom(seed));
    errors           = 0;
    cycle            = 0;
    rst_n            = 1'b0;
    csr              = '0;
    tbl_wr_valid     = 1'b0;
    tbl_wr           = '0;
    slice_req_valid  = 1'b0;
    slice_req        = '0;
    rdat_error_valid = 1'b0;
    rdat_error       = '0;
    bursty           = 1'b1;
    traffic_on       = 1'b0;
    got_rsp          = 0;
    got_cqe          = 0;
    got_flush        = 0;
    foreach (got_events[q]) got_events[q] = 0;
    foreach (dut_bytes[q]) dut_bytes[q] = 0;

    setup_qps();

    // First run, cut short by a reset in mid-traffic
    generate_stream();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    write_pkey_table();
    for (int q = 0; q < NumQps; q++) slice_command(SLICE_FILL, q);
    traffic_on = 1'b1;
    repeat (200 + $urandom % 600) @(posedge clk);
    if (accepted == 0) fail("no traffic before the reset");
    rst_n       <= 1'b0;
    check_quiet <= 1'b1;
    repeat (2) @(posedge clk);
    traffic_on = 1'b0;
    clear_models();
    repeat (4) @(posedge clk);

    // Checked run from a fresh model. The slice FILL is the first access
    // after the reset ends.
    generate_stream();
    @(posedge clk);
    rst_n       <= 1'b1;
    check_quiet <= 1'b0;
    for (int q = 0; q < NumQps; q++) slice_command(SLICE_FILL, q);
    write_pkey_table();
    traffic_on = 1'b1;

    // Traffic, then wait for everything to drain
    begin
      longint unsigned start;
      start = cycle;
      while ((stream_index < stream.size() || !drained()) && cycle - start < Timeout &&
             nr_tb_error_count() < 100) begin
        @(posedge clk);
      end
      if (cycle - start >= Timeout) fail("timed out waiting for the responder to drain");
      if (!drained()) fail("responder did not drain");
    end
    repeat (20) @(posedge clk);

    // Rate run on QP 0, reloaded so that no message is in progress
    slice_command(SLICE_FILL, 0);
    mq[0]       = '{dead: 0, default: '0};
    mq[0].epsn  = qp[0].start_psn;
    mq[0].rq_pi = 2;
    perf_mode   = 1'b1;
    repeat (40) @(posedge clk);
    perf_first_index = stream.size();
    for (int i = 0; i < PerfPackets; i++) begin
      nr_rx_desc_t d;
      d         = base_desc(0, OP_WRITE_ONLY, qp[0].start_psn + 24'(i), 64);
      d.ack_req = 1'b1;
      d.va      = qp[0].region + 64'(64 * i);
      d.rkey    = qp[0].rkey;
      d.dma_len = 64;
      push_packet(0, d);
    end
    begin
      longint unsigned start;
      start = cycle;
      while ((stream_index < stream.size() || !drained()) && cycle - start < Timeout) begin
        @(posedge clk);
      end
      if (!drained()) fail("responder did not drain after the rate run");
    end
    perf_mode = 1'b0;
    if (perf_last_cycle - perf_first_cycle > 2 * (PerfPackets - 1) + 4)
      fail($sformatf(
           "%0d Writes took %0d cycles, more than two per packet",
           PerfPackets,
           perf_last_cycle - perf_first_cycle
           ));
    repeat (20) @(posedge clk);

    // QP error from nr_rdat: relayed on uevent, and the next Write of the QP,
    // sent in the cycle the error is taken, is neither acknowledged nor
    // placed. The event also moves the QP to Error and flushes its RQ.
    rdat_error_case();
    repeat (20) @(posedge clk);

    // Payload write error: six Writes of QP 0, each asking for an ACK. The
    // write of one of them answers SLVERR after every later write has its
    // response. The packets before it are acknowledged, it is answered with
    // a remote operational error NAK, and nothing after it is acknowledged.
    write_error_case();
    repeat (20) @(posedge clk);

    // A move to Reset keeps the attributes of the QP's creation. QP 1 goes
    // to Reset and back to RTS with images that hold only the fields under
    // each mask, and then takes a Send with Immediate.
    reset_reuse_case(1);
    repeat (20) @(posedge clk);

    // A Send cut in mid-message by a move to Error, an invalid request, an
    // nr_rdat error and a receive buffer that ends inside it. The receive WQE
    // that each consumed at its first packet completes once, ahead of the
    // later ones.
    cut_send_case(QpWideStride, CutByModify);
    cut_send_case(QpNarrowStride, CutByInvalidRequest);
    cut_send_case(0, CutByRdatError);
    cut_send_case(QpShortBuffer, CutByShortBuffer);
    repeat (20) @(posedge clk);

    // Slice reads against the model
    for (int q = 0; q < NumQps; q++) begin
      read_order.push_back(q);
      slice_command(SLICE_READ, q);
    end
    repeat (20) @(posedge clk);

    final_checks();
    $display(
        "nr_rsp_tb: seed %0d, %0d Writes in %0d cycles, %0d items, %0d responses, %0d CQEs (%0d flushed), %0d duplicates, %0d gaps, %0d sequence NAKs, %0d RNR NAKs, %0d doorbells",
        seed, PerfPackets, perf_last_cycle - perf_first_cycle, stream.size(), got_rsp, got_cqe,
        got_flush, count_dup, count_gap, count_seq_nak, count_rnr, count_doorbell);
    if (nr_tb_error_count() != 0) fail("design assertion failed, see the first %Error above");
    nr_unit_pkg::finish("nr_rsp_tb", errors);
  end

  task automatic rdat_error_case();
    nr_rx_desc_t d;
    exp_events[0]++;
    model_kill(0);
    rdat_error_valid <= 1'b1;
    rdat_error <= '{
        kind: UEV_QP_ERROR,
        slot: nr_slot_t'(qp[0].slot),
        qpn: qp[0].qpn,
        default: '0
    };
    do @(posedge clk); while (!(rdat_error_valid && rdat_error_ready));
    rdat_error_valid <= 1'b0;
    d         = base_desc(0, OP_WRITE_ONLY, mq[0].epsn, 64);
    d.ack_req = 1'b1;
    d.va      = qp[0].region;
    d.rkey    = qp[0].rkey;
    d.dma_len = 64;
    push_packet(0, d);
    begin
      longint unsigned start;
      start = cycle;
      while ((stream_index < stream.size() || !drained()) && cycle - start < Timeout) begin
        @(posedge clk);
      end
      if (!drained()) fail("responder did not drain after the nr_rdat error");
    end
    if (got_events[0] != exp_events[0]) fail("nr_rdat error not raised on uevent");
  endtask

  task automatic write_error_case();
    int unsigned        bad;
    logic        [23:0] msn;
    nr_psn_t            psn;
    slice_command(SLICE_FILL, 0);
    mq[0]       = '{dead: 0, default: '0};
    mq[0].epsn  = qp[0].start_psn;
    mq[0].rq_pi = 2;
    repeat (40) @(posedge clk);
    bad = $urandom % 6;
    psn = qp[0].start_psn;
    msn = mq[0].msn;
    fail_write_addr = qp[0].region + 64'(64 * bad);
    fail_write_armed = 1'b1;
    for (int i = 0; i < 6; i++) begin
      nr_rx_desc_t d;
      d         = base_desc(0, OP_WRITE_ONLY, psn + 24'(i), 64);
      d.ack_req = 1'b1;
      d.va      = qp[0].region + 64'(64 * i);
      d.rkey    = qp[0].rkey;
      d.dma_len = 64;
      push_packet(0, d);
    end
    // The model acknowledges all six; keep the ACKs before the failed write
    while (exp_rsp[0].size() > bad) void'(exp_rsp[0].pop_back());
    exp_rsp[0].push_back(plain_rsp(
                         RSPOP_NAK, psn + 24'(bad), AETH_TYPE_NAK, NAK_REMOTE_OP, msn + 24'(bad)));
    exp_events[0]++;
    model_kill(0);
    begin
      longint unsigned start;
      start = cycle;
      while ((stream_index < stream.size() || !drained()) && cycle - start < Timeout) begin
        @(posedge clk);
      end
      if (!drained()) fail("responder did not drain after the write error");
    end
    if (fail_write_armed) fail("the failing write was never issued");
    if (exp_rsp[0].size() != 0) fail("write error: NAK remote operational error not sent");
    if (got_events[0] != exp_events[0]) fail("write error not raised on uevent");
  endtask

  typedef enum {
    CutByModify,
    CutByInvalidRequest,
    CutByRdatError,
    CutByShortBuffer
  } tb_cut_e;

  // MODIFY whose image holds only the QPN, the state and the fields under the
  // mask, as the command unit builds it
  task automatic slice_modify(int unsigned q, nr_qp_state_e state, nr_attr_mask_t mask,
                              nr_psn_t rq_psn);
    nr_qpc_t image;
    image                         = '0;
    image.attr.qpn                = qp[q].qpn;
    image.attr.state              = 8'(state);
    image.attr.access             = mask[ATTR_ACCESS_FLAGS] ? 8'(qp[q].access) : 8'd0;
    image.attr.pmtu               = mask[ATTR_PATH_MTU] ? 8'(qp[q].pmtu) : 8'd0;
    image.attr.dest_qpn           = mask[ATTR_DEST_QPN] ? qp[q].dest_qpn : '0;
    image.attr.rq_psn             = mask[ATTR_RQ_PSN] ? rq_psn : '0;
    image.attr.min_rnr_timer      = mask[ATTR_MIN_RNR_TIMER] ? 8'(qp[q].min_rnr) : 8'd0;
    image.attr.max_dest_rd_atomic = mask[ATTR_MAX_DEST_RD_ATOMIC] ? 8'd16 : 8'd0;
    if (mask[ATTR_PKEY_INDEX] || mask[ATTR_AV]) image.path.pkey_index = 16'(qp[q].pkey_index);
    if (mask[ATTR_AV]) begin
      image.path.sgid_index = qp[q].sgid;
      image.path.dgid       = qp[q].dgid;
    end
    while (slice_busy) @(posedge clk);
    slice_busy = 1'b1;
    do @(posedge clk); while (!slice_req_ready);
    slice_req_valid <= 1'b1;
    slice_req.op    <= SLICE_MODIFY;
    slice_req.slot  <= nr_slot_t'(qp[q].slot);
    slice_req.mask  <= mask;
    slice_req.qpc   <= image;
    @(posedge clk);
    slice_req_valid <= 1'b0;
    repeat (8) @(posedge clk);
    slice_busy = 1'b0;
  endtask

  task automatic wait_drained(string what);
    longint unsigned start;
    start = cycle;
    while ((stream_index < stream.size() || !drained()) && cycle - start < Timeout) begin
      @(posedge clk);
    end
    if (!drained()) fail($sformatf("responder did not drain after %s", what));
  endtask

  task automatic reset_reuse_case(int unsigned q);
    nr_attr_mask_t        mask;
    nr_psn_t              psn;
    int unsigned          length;
    int unsigned          packets;
    int unsigned          pmtu;
    logic          [31:0] imm;

    // Reset clears the connection and the RQ indices
    slice_modify(q, QPS_RESET, nr_attr_mask_t'(1 << ATTR_STATE), '0);
    mq[q] = '{dead: 0, default: '0};
    read_order.push_back(q);
    slice_command(SLICE_READ, q);
    repeat (20) @(posedge clk);

    // Back to RTS with a new receive PSN
    psn                     = 24'($urandom);
    mask                    = '0;
    mask[ATTR_STATE]        = 1'b1;
    mask[ATTR_PKEY_INDEX]   = 1'b1;
    mask[ATTR_ACCESS_FLAGS] = 1'b1;
    slice_modify(q, QPS_INIT, mask, '0);
    mask                          = '0;
    mask[ATTR_STATE]              = 1'b1;
    mask[ATTR_AV]                 = 1'b1;
    mask[ATTR_PATH_MTU]           = 1'b1;
    mask[ATTR_DEST_QPN]           = 1'b1;
    mask[ATTR_RQ_PSN]             = 1'b1;
    mask[ATTR_MAX_DEST_RD_ATOMIC] = 1'b1;
    mask[ATTR_MIN_RNR_TIMER]      = 1'b1;
    slice_modify(q, QPS_RTR, mask, psn);
    slice_modify(q, QPS_RTS, nr_attr_mask_t'(1 << ATTR_STATE), '0);
    mq[q].epsn = psn;

    // Receive WQEs from index 0, then a Send with Immediate of 600 bytes
    posted[q]  = 0;
    push_doorbell(q);
    pmtu    = mtu_len(qp[q].pmtu);
    length  = 600;
    packets = (length + pmtu - 1) / pmtu;
    imm     = $urandom;
    for (int i = 0; i < packets; i++) begin
      nr_rx_desc_t d;
      logic [7:0] opcode;
      opcode = (packets == 1) ? OP_SEND_ONLY_IMM : (i == 0) ? OP_SEND_FIRST :
          (i == packets - 1) ? OP_SEND_LAST_IMM : OP_SEND_MIDDLE;
      d = base_desc(q, opcode, psn + 24'(i), (i == packets - 1) ? length - i * pmtu : pmtu);
      d.ack_req = (i == packets - 1);
      d.imm = imm;
      push_packet(q, d);
    end
    wait_drained("the Send after a move to Reset");
  endtask

  task automatic cut_send_case(int unsigned q, tb_cut_e kind);
    int unsigned pmtu;
    nr_psn_t     psn;
    pmtu = mtu_len(qp[q].pmtu);

    // Fresh QP with four receive WQEs posted
    slice_command(SLICE_FILL, q);
    mq[q]       = '{dead: 0, default: '0};
    mq[q].epsn  = qp[q].start_psn;
    mq[q].rq_pi = 4;
    push_doorbell_at(q, 4);
    repeat (20) @(posedge clk);
    psn = qp[q].start_psn;

    // One Send completes, and the next one is cut after two packets
    begin
      nr_rx_desc_t d;
      d         = base_desc(q, OP_SEND_ONLY, psn, pmtu / 2);
      d.ack_req = 1'b1;
      push_packet(q, d);
      push_packet(q, base_desc(q, OP_SEND_FIRST, psn + 24'd1, pmtu));
      push_packet(q, base_desc(q, OP_SEND_MIDDLE, psn + 24'd2, pmtu));
    end

    unique case (kind)
      CutByModify: begin
        wait_drained("a cut Send");
        model_kill(q);
        slice_modify(q, QPS_ERR, nr_attr_mask_t'(1 << ATTR_STATE), '0);
      end
      CutByInvalidRequest: begin
        // A Write first inside the Send
        nr_rx_desc_t d;
        d         = base_desc(q, OP_WRITE_FIRST, psn + 24'd3, pmtu);
        d.va      = qp[q].region;
        d.rkey    = qp[q].rkey;
        d.dma_len = 2 * pmtu;
        push_packet(q, d);
      end
      CutByRdatError: begin
        wait_drained("a cut Send");
        exp_events[q]++;
        model_kill(q);
        rdat_error_valid <= 1'b1;
        rdat_error <= '{
            kind: UEV_QP_ERROR,
            slot: nr_slot_t'(qp[q].slot),
            qpn: qp[q].qpn,
            default: '0
        };
        do @(posedge clk); while (!(rdat_error_valid && rdat_error_ready));
        rdat_error_valid <= 1'b0;
      end
      default: begin
        // The third packet runs past the receive buffer
        push_packet(q, base_desc(q, OP_SEND_MIDDLE, psn + 24'd3, pmtu));
      end
    endcase
    wait_drained("a move to Error inside a Send");

    // The rest of the Send arrives, and one more WQE is posted
    begin
      nr_rx_desc_t d;
      exp_cqe_t    c;
      d = base_desc(q, OP_SEND_LAST, psn + ((kind == CutByShortBuffer) ? 24'd4 : 24'd3), pmtu);
      d.ack_req = 1'b1;
      push_packet(q, d);
      c        = '{error: 1, default: '0};
      c.status = WC_WR_FLUSH_ERR;
      c.wr_id  = wr_id_of(q, 4);
      exp_cqe[q].push_back(c);
      push_doorbell_at(q, 5);
      mq[q].rq_ci = 5;
    end
    wait_drained("a doorbell after a cut Send");

    // Without a placement error nothing was placed or advanced past the
    // model, so the slice and memory checks at the end cover the QP in full
    if (kind == CutByModify || kind == CutByInvalidRequest) mq[q].dead = 0;
  endtask

  function automatic void push_doorbell_at(int unsigned q, int unsigned index);
    nr_rx_slot_desc_t item;
    posted[q]   = index;
    mq[q].rq_pi = index;
    item        = '0;
    item.kind   = RX_RQ_DB;
    item.slot   = nr_slot_t'(qp[q].slot);
    item.rq_pi  = nr_idx_t'(index);
    stream.push_back(item);
    stream_qp.push_back(q);
  endfunction

  // Nothing may move on any port while the unit is in reset
  bit check_quiet = 1'b0;

  always @(posedge clk) begin
    if (check_quiet && !rst_n) begin
      if (rx_req_ready || slice_req_ready || rsp_op_valid || cq_valid || uevent_valid ||
          rdat_error_ready ||
          rxb_free_valid || rwqe_rd_req_valid || rwqe_rd_data_ready || xlat_req_valid ||
          xlat_rsp_ready || wr_req_valid || slice_rsp_valid || hold != '0)
        fail("port active during reset");
    end
  end

  task automatic clear_models();
    reads.delete();
    dones.delete();
    writes_open.delete();
    foreach (qp[q]) pieces[qp[q].slot].delete();
    pieces_total = 0;
    dut_mem.delete();
    read_order.delete();
    error_moves.delete();
    got_rsp   = 0;
    got_cqe   = 0;
    got_flush = 0;
    foreach (got_events[q]) got_events[q] = 0;
    foreach (dut_bytes[q]) dut_bytes[q] = 0;
  endtask

  function automatic bit drained();
    int unsigned events_expected;
    int unsigned events_seen;
    events_expected = 0;
    events_seen     = 0;
    foreach (got_events[q]) begin
      events_expected += exp_events[q];
      events_seen += got_events[q];
    end
    if (events_seen != events_expected || error_moves.size() != 0 || slice_busy) return 0;
    if (hold != '0) return 0;
    if (accepted != stream.size()) return 0;
    if (writes_open.size() != 0) return 0;
    foreach (exp_cqe[q]) if (exp_cqe[q].size() != 0) return 0;
    return 1;
  endfunction

  task automatic final_checks();
    for (int q = 0; q < NumQps; q++) begin
      if (exp_rsp[q].size() != 0)
        fail($sformatf(
             "qp %0d: %0d responses never came, next %s psn %h",
             q,
             exp_rsp[q].size(),
             exp_rsp[q][0].op.name(),
             exp_rsp[q][0].psn
             ));
      if (exp_cqe[q].size() != 0)
        fail($sformatf("qp %0d: %0d CQEs never came", q, exp_cqe[q].size()));
      if (got_events[q] != exp_events[q])
        fail($sformatf("qp %0d: %0d error events, expected %0d", q, got_events[q], exp_events[q]));
      if (!mq[q].dead && dut_bytes[q] != exp_bytes[q])
        fail($sformatf("qp %0d: %0d bytes placed, expected %0d", q, dut_bytes[q], exp_bytes[q]));
    end
    foreach (exp_mem[address]) begin
      int unsigned q;
      q = qp_of_address(address);
      if (!mq[q].dead && (!dut_mem.exists(address) || dut_mem[address] != exp_mem[address])) begin
        fail($sformatf("qp %0d memory at %h", q, address));
        break;
      end
    end
    foreach (exp_free[key]) begin
      if (exp_free[key] != 0) begin
        fail($sformatf("RX span %h never freed", key));
        break;
      end
    end
    if (hold != '0) fail("hold still set after the drain");
    for (int q = 0; q < NumQps; q++) begin
      if (error_case(q) && !mq[q].dead) fail($sformatf("qp %0d error case not reached", q));
    end
    if (deep_sge[QpWideStride] <= 15)
      fail($sformatf("wide QP: deepest SGE used is %0d of 16", deep_sge[QpWideStride]));
    if (count_dup == 0 || count_seq_nak == 0 || count_rnr == 0 || got_flush == 0)
      fail("stimulus missed duplicates, gaps, RNR or flushed WQEs");
  endtask

endmodule
