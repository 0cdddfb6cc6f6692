// =============================================================================
// nr_rdat_tb.sv
// Read/Atomic responder testbench with directed cases
// =============================================================================

module nr_rdat_tb;
  import nr_pkg::*;
  import nr_unit_pkg::chance;

  import "DPI-C" function int nr_tb_error_count();
  import "DPI-C" function void nr_tb_error_limit(int limit);

`ifdef NR_RDAT_REDUCED
  localparam nr_cfg_t Cfg = NR_CFG_REDUCED;
`else
  localparam nr_cfg_t Cfg = NR_CFG_DEFAULT;
`endif
  localparam logic [63:0] CtxBase = 64'h0000_0040_0000_0000;
  localparam logic [63:0] PaOffset = 64'h0000_0001_0000_0000;
  localparam logic [2:0] Mtu256 = 3'd1;
  localparam int unsigned MtuBytes = 256;
  localparam logic [7:0] SyndromeAck = {1'b0, AETH_TYPE_ACK, AETH_CREDIT_INVALID};
  localparam logic [7:0] SyndromeInvalid = {1'b0, AETH_TYPE_NAK, NAK_INVALID_REQUEST};
  localparam longint unsigned Timeout = 200_000;
  localparam int unsigned Slots[5] = '{10, 20, 21, 30, 40};

  logic            clk;
  logic            rst_n;
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;

  nr_unit_clock #(
      .Bench  ("nr_rdat_tb"),
      .Timeout(Timeout * 5)
  ) u_clock (
      .clk(clk)
  );

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    nr_unit_pkg::count_error(errors, 20, "", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  nr_csr_t                                csr;
  logic                                   slice_req_valid;
  logic                                   slice_req_ready;
  nr_slice_req_t                          slice_req;
  logic                                   slice_rsp_valid;
  nr_slice_rsp_t                          slice_rsp;
  logic                                   rsp_op_valid;
  logic                                   rsp_op_ready;
  nr_rsp_op_t                             rsp_op;
  logic                                   qp_error_valid;
  logic                                   qp_error_ready;
  nr_uevent_t                             qp_error;
  logic                                   tx_ack_desc_valid;
  logic                                   tx_ack_desc_ready;
  nr_tx_desc_t                            tx_ack_desc;
  logic                                   tx_rsp_desc_valid;
  logic                                   tx_rsp_desc_ready;
  nr_tx_desc_t                            tx_rsp_desc;
  logic                                   tx_rsp_data_valid;
  logic                                   tx_rsp_data_ready;
  nr_beat_t                               tx_rsp_data;
  logic                                   xlat_req_valid;
  logic                                   xlat_req_ready;
  nr_xlat_req_t                           xlat_req;
  logic                                   xlat_rsp_valid;
  logic                                   xlat_rsp_ready;
  nr_xlat_rsp_t                           xlat_rsp;
  nr_xlat_release_t                       xlat_release;
  logic                                   rd_req_valid;
  logic                                   rd_req_ready;
  nr_dma_rd_req_t                         rd_req;
  logic                                   rd_data_valid;
  logic                                   rd_data_ready;
  nr_dma_rd_data_t                        rd_data;
  logic                                   atomic_req_valid;
  logic                                   atomic_req_ready;
  nr_dma_atomic_req_t                     atomic_req;
  logic                                   atomic_rsp_valid;
  logic                                   atomic_rsp_ready;
  nr_dma_atomic_rsp_t                     atomic_rsp;
  logic                                   ring_rd_req_valid;
  logic                                   ring_rd_req_ready;
  nr_dma_rd_req_t                         ring_rd_req;
  logic                                   ring_rd_data_valid;
  logic                                   ring_rd_data_ready;
  nr_dma_rd_data_t                        ring_rd_data;
  logic                                   ring_wr_req_valid;
  logic                                   ring_wr_req_ready;
  nr_dma_wr_req_t                         ring_wr_req;
  logic                                   ring_wr_data_valid;
  logic                                   ring_wr_data_ready;
  nr_dma_wr_data_t                        ring_wr_data;
  logic                                   ring_wr_done_valid;
  nr_dma_wr_done_t                        ring_wr_done;
  logic               [Cfg.num_slots-1:0] hold;

  nr_rdat #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr                (csr),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req),
      .slice_rsp_valid    (slice_rsp_valid),
      .slice_rsp          (slice_rsp),
      .rsp_op_valid       (rsp_op_valid),
      .rsp_op_ready       (rsp_op_ready),
      .rsp_op             (rsp_op),
      .qp_error_valid     (qp_error_valid),
      .qp_error_ready     (qp_error_ready),
      .qp_error           (qp_error),
      .tx_ack_desc_valid  (tx_ack_desc_valid),
      .tx_ack_desc_ready  (tx_ack_desc_ready),
      .tx_ack_desc        (tx_ack_desc),
      .tx_rsp_desc_valid  (tx_rsp_desc_valid),
      .tx_rsp_desc_ready  (tx_rsp_desc_ready),
      .tx_rsp_desc        (tx_rsp_desc),
      .tx_rsp_data_valid  (tx_rsp_data_valid),
      .tx_rsp_data_ready  (tx_rsp_data_ready),
      .tx_rsp_data        (tx_rsp_data),
      .read_xlat_req_valid(xlat_req_valid),
      .read_xlat_req_ready(xlat_req_ready),
      .read_xlat_req      (xlat_req),
      .read_xlat_rsp_valid(xlat_rsp_valid),
      .read_xlat_rsp_ready(xlat_rsp_ready),
      .read_xlat_rsp      (xlat_rsp),
      .read_xlat_release  (xlat_release),
      .read_rd_req_valid  (rd_req_valid),
      .read_rd_req_ready  (rd_req_ready),
      .read_rd_req        (rd_req),
      .read_rd_data_valid (rd_data_valid),
      .read_rd_data_ready (rd_data_ready),
      .read_rd_data       (rd_data),
      .atomic_req_valid   (atomic_req_valid),
      .atomic_req_ready   (atomic_req_ready),
      .atomic_req         (atomic_req),
      .atomic_rsp_valid   (atomic_rsp_valid),
      .atomic_rsp_ready   (atomic_rsp_ready),
      .atomic_rsp         (atomic_rsp),
      .ring_rd_req_valid  (ring_rd_req_valid),
      .ring_rd_req_ready  (ring_rd_req_ready),
      .ring_rd_req        (ring_rd_req),
      .ring_rd_data_valid (ring_rd_data_valid),
      .ring_rd_data_ready (ring_rd_data_ready),
      .ring_rd_data       (ring_rd_data),
      .ring_wr_req_valid  (ring_wr_req_valid),
      .ring_wr_req_ready  (ring_wr_req_ready),
      .ring_wr_req        (ring_wr_req),
      .ring_wr_data_valid (ring_wr_data_valid),
      .ring_wr_data_ready (ring_wr_data_ready),
      .ring_wr_data       (ring_wr_data),
      .ring_wr_done_valid (ring_wr_done_valid),
      .ring_wr_done       (ring_wr_done),
      .hold               (hold)
  );

  // ---------------------------------------------------------------------------
  // Host memory
  // ---------------------------------------------------------------------------

  // Untouched bytes hold a pattern of their address
  logic [7:0] mem[longint unsigned];

  function automatic logic [7:0] host_byte(longint unsigned address);
    if (mem.exists(address)) return mem[address];
    return address[7:0] ^ address[15:8] ^ address[23:16] ^ 8'h5a;
  endfunction

  function automatic logic [63:0] host_word(longint unsigned address);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = host_byte(address + i);
    return value;
  endfunction

  function automatic void host_write_word(longint unsigned address, logic [63:0] value);
    for (int i = 0; i < 8; i++) mem[address+i] = value[8*i+:8];
  endfunction

  function automatic longint unsigned ring_address(nr_qpn_t qpn, int unsigned index);
    return CtxBase + 64'(qpn) * CTX_IMAGE_BYTES + CTX_RING_OFFSET + 64'(index) * 16;
  endfunction

  function automatic nr_ring_entry_t ring_entry(nr_qpn_t qpn, int unsigned index);
    logic [127:0] bits;
    for (int i = 0; i < 16; i++) bits[8*i+:8] = host_byte(ring_address(qpn, index) + i);
    return nr_ring_entry_t'(bits);
  endfunction

  function automatic void ring_store(nr_qpn_t qpn, int unsigned index, nr_ring_entry_t entry);
    logic [127:0] bits;
    bits = 128'(entry);
    for (int i = 0; i < 16; i++) mem[ring_address(qpn, index)+i] = bits[8*i+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Backpressure
  // ---------------------------------------------------------------------------

  // Percent of cycles each sink is ready, changed by the cases
  int unsigned rsp_lane_rate = 80;
  int unsigned ring_done_delay = 20;

  always @(posedge clk) begin
    tx_ack_desc_ready  <= chance(80);
    tx_rsp_desc_ready  <= chance(rsp_lane_rate);
    tx_rsp_data_ready  <= chance(rsp_lane_rate);
    xlat_req_ready     <= chance(70);
    rd_req_ready       <= chance(70);
    atomic_req_ready   <= chance(70);
    ring_rd_req_ready  <= chance(70);
    ring_wr_req_ready  <= chance(70);
    ring_wr_data_ready <= chance(70);
    qp_error_ready     <= chance(50);
  end

  // ---------------------------------------------------------------------------
  // Translation model
  // ---------------------------------------------------------------------------

  // Pieces cut at 4 KB boundaries, physical address at a fixed offset. Each
  // request is answered after a random delay, now and then a long one as
  // for a page walk, and pieces of other slots pass a waiting request as
  // they do in nr_mpt. A page marked bad fails its piece and ends the
  // request.
  typedef struct {
    longint unsigned due;
    nr_xlat_rsp_t    piece;
  } timed_piece_t;

  timed_piece_t    xlat_pieces        [$];
  bit              xlat_bad_page      [longint unsigned];
  int unsigned     xlat_miss_rate = 5;
  int              xlat_pick;
  longint unsigned xlat_last_va;
  int unsigned     xlat_seen_va       [longint unsigned];

  always @(posedge clk) begin
    if (rst_n && xlat_req_valid && xlat_req_ready) begin
      longint unsigned va;
      longint unsigned left;
      longint unsigned due;
      va   = xlat_req.va;
      left = xlat_req.len;
      xlat_last_va = va;
      xlat_seen_va[va] = xlat_seen_va.exists(va) ? xlat_seen_va[va] + 1 : 1;
      due  = cycle + (chance(xlat_miss_rate) ? 300 + $urandom % 200 : $urandom % 6);
      if (xlat_req.access != 4'(1 << ACC_REMOTE_READ) &&
          xlat_req.access != 4'(1 << ACC_REMOTE_ATOMIC))
        fail("translation asks for the wrong right");
      while (left > 0) begin
        nr_xlat_rsp_t piece;
        longint unsigned span;
        span = 4096 - (va % 4096);
        if (span > left) span = left;
        piece        = '0;
        piece.slot   = xlat_req.slot;
        piece.tag    = xlat_req.tag;
        piece.pa     = va + PaOffset;
        piece.len    = PLEN_W'(span);
        piece.status = XLAT_OK;
        if (xlat_bad_page.exists(va / 4096)) begin
          piece.status = XLAT_BAD_PTE;
          left         = span;
        end
        va += span;
        left -= span;
        piece.last = (left == 0);
        xlat_pieces.push_back('{due, piece});
      end
    end
  end

  // The oldest piece that is due and has no older piece of its slot waiting
  function automatic int next_piece();
    for (int i = 0; i < xlat_pieces.size(); i++) begin
      bit blocked;
      blocked = 0;
      for (int j = 0; j < i; j++) begin
        if (xlat_pieces[j].piece.slot == xlat_pieces[i].piece.slot) blocked = 1;
      end
      if (!blocked && xlat_pieces[i].due <= cycle) return i;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlat_rsp_valid <= 1'b0;
    end else begin
      int pick;
      if (xlat_rsp_valid && xlat_rsp_ready) begin
        xlat_pieces.delete(xlat_pick);
        xlat_rsp_valid <= 1'b0;
      end
      pick = next_piece();
      if ((!xlat_rsp_valid || xlat_rsp_ready) && pick >= 0 && chance(60)) begin
        xlat_rsp_valid <= 1'b1;
        xlat_rsp       <= xlat_pieces[pick].piece;
        xlat_pick = pick;
      end
    end
  end

  // Translations asked for, per slot
  int unsigned xlat_asked[int unsigned];

  always @(posedge clk) begin
    if (rst_n && xlat_req_valid && xlat_req_ready) begin
      if (!xlat_asked.exists(int'(xlat_req.slot))) xlat_asked[int'(xlat_req.slot)] = 0;
      xlat_asked[int'(xlat_req.slot)]++;
    end
  end

  // Translated bytes that good pieces hand out, and the bytes that come back
  // as host reads, atomics or releases
  longint unsigned xlat_bytes;
  longint unsigned used_bytes;

  always @(posedge clk) begin
    if (rst_n && xlat_rsp_valid && xlat_rsp_ready && xlat_rsp.status == XLAT_OK)
      xlat_bytes += xlat_rsp.len;
    if (rst_n && rd_req_valid && rd_req_ready) used_bytes += rd_req.len;
    if (rst_n && atomic_req_valid && atomic_req_ready) used_bytes += 8;
    if (rst_n) used_bytes += xlat_release.len[0] + xlat_release.len[1];
  end

  // ---------------------------------------------------------------------------
  // Host reads, atomics and ring accesses
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned due;
    nr_dma_rd_data_t beat;
  } timed_beat_t;

  // Reads that touch a 256-byte block marked bad return every beat with an
  // error, as a host error response does
  bit                 read_bad_block[longint unsigned];
  timed_beat_t        read_beats    [$];
  timed_beat_t        ring_beats    [$];
  int unsigned        atomic_count  [longint unsigned];
  nr_dma_atomic_rsp_t atomic_rsps   [$];

  function automatic void queue_read(ref timed_beat_t beats[$], input longint unsigned address,
                                     input int unsigned len, input longint unsigned due);
    int unsigned count;
    bit          error;
    count = (len + 63) / 64;
    error = 0;
    for (longint unsigned block = address / 256; block <= (address + len - 1) / 256; block++) begin
      if (read_bad_block.exists(block)) error = 1;
    end
    for (int b = 0; b < count; b++) begin
      timed_beat_t t;
      t.due        = due;
      t.beat       = '0;
      t.beat.last  = (b == count - 1);
      t.beat.error = error;
      for (int i = 0; i < 64; i++) begin
        if (64 * b + i < len) t.beat.data[8*i+:8] = host_byte(address + 64 * b + i);
      end
      beats.push_back(t);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && rd_req_valid && rd_req_ready)
      queue_read(read_beats, rd_req.addr - PaOffset, rd_req.len, cycle + 20 + $urandom % 40);
    if (rst_n && ring_rd_req_valid && ring_rd_req_ready)
      queue_read(ring_beats, ring_rd_req.addr, ring_rd_req.len, cycle + 20 + $urandom % 40);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_valid      <= 1'b0;
      ring_rd_data_valid <= 1'b0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        void'(read_beats.pop_front());
        rd_data_valid <= 1'b0;
      end
      if ((!rd_data_valid || rd_data_ready) && read_beats.size() != 0 &&
          read_beats[0].due <= cycle && chance(
              75
          )) begin
        rd_data_valid <= 1'b1;
        rd_data       <= read_beats[0].beat;
      end
      if (ring_rd_data_valid && ring_rd_data_ready) begin
        void'(ring_beats.pop_front());
        ring_rd_data_valid <= 1'b0;
      end
      if ((!ring_rd_data_valid || ring_rd_data_ready) &&
          ring_beats.size() != 0 &&
          ring_beats[0].due <= cycle && chance(
              75
          )) begin
        ring_rd_data_valid <= 1'b1;
        ring_rd_data       <= ring_beats[0].beat;
      end
    end
  end

  // Atomics execute on the host word when accepted
  always @(posedge clk) begin
    if (rst_n && atomic_req_valid && atomic_req_ready) begin
      longint unsigned address;
      logic [63:0] old;
      nr_dma_atomic_rsp_t r;
      address = atomic_req.addr - PaOffset;
      if (address % 8 != 0) fail("atomic on an unaligned address");
      old = host_word(address);
      if (atomic_req.op == ATOMIC_FETCH_ADD) host_write_word(address, old + atomic_req.swap_add);
      else if (old == atomic_req.compare) host_write_word(address, atomic_req.swap_add);
      if (!atomic_count.exists(address)) atomic_count[address] = 0;
      atomic_count[address]++;
      r            = '0;
      r.orig_value = old;
      atomic_rsps.push_back(r);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_rsp_valid <= 1'b0;
    end else begin
      if (atomic_rsp_valid && atomic_rsp_ready) begin
        void'(atomic_rsps.pop_front());
        atomic_rsp_valid <= 1'b0;
      end
      if ((!atomic_rsp_valid || atomic_rsp_ready) && atomic_rsps.size() != 0 && chance(50)) begin
        atomic_rsp_valid <= 1'b1;
        atomic_rsp       <= atomic_rsps[0];
      end
    end
  end

  // Ring writes land in host memory when their data is taken, and answer
  // after ring_done_delay cycles
  typedef struct {
    longint unsigned address;
    int unsigned     len;
    nr_tag_t         tag;
  } ring_write_t;

  typedef struct {
    longint unsigned due;
    nr_tag_t         tag;
  } ring_done_t;

  ring_write_t ring_writes[$];
  ring_done_t ring_dones[$];
  int unsigned ring_write_count;

  always @(posedge clk) begin
    if (rst_n && ring_wr_req_valid && ring_wr_req_ready)
      ring_writes.push_back('{ring_wr_req.addr, ring_wr_req.len, ring_wr_req.tag});
    if (rst_n && ring_wr_data_valid && ring_wr_data_ready) begin
      ring_write_t w;
      if (ring_writes.size() == 0) begin
        fail("ring write data without a request");
      end else begin
        w = ring_writes.pop_front();
        for (int i = 0; i < 64; i++) begin
          if (ring_wr_data.keep[i]) mem[w.address+i] = ring_wr_data.data[8*i+:8];
        end
        ring_write_count++;
        ring_dones.push_back('{cycle + ring_done_delay, w.tag});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_done_valid <= 1'b0;
    end else begin
      ring_wr_done_valid <= 1'b0;
      if (ring_dones.size() != 0 && ring_dones[0].due <= cycle) begin
        ring_done_t d;
        d = ring_dones.pop_front();
        ring_wr_done_valid <= 1'b1;
        ring_wr_done       <= '{tag: d.tag, error: 1'b0};
      end
    end
  end

  // A ring read must follow the write responses of every ring write of its
  // QP. Writes of the QP that come later cannot be issued before the read
  // returns, because they follow the duplicate's answer in pool order, so no
  // write of the QP may be open when its ring is read.
  int unsigned ring_open    [nr_qpn_t];
  nr_qpn_t     ring_tag_qpn [int unsigned];
  int unsigned ring_reads;

  function automatic nr_qpn_t ring_qpn(longint unsigned address);
    return nr_qpn_t'((address - CtxBase) / CTX_IMAGE_BYTES);
  endfunction

  always @(posedge clk) begin
    if (rst_n && ring_wr_req_valid && ring_wr_req_ready) begin
      nr_qpn_t qpn;
      qpn = ring_qpn(ring_wr_req.addr);
      if (!ring_open.exists(qpn)) ring_open[qpn] = 0;
      ring_open[qpn]++;
      ring_tag_qpn[int'(ring_wr_req.tag)] = qpn;
    end
    if (rst_n && ring_wr_done_valid) begin
      nr_qpn_t qpn;
      qpn = ring_tag_qpn[int'(ring_wr_done.tag)];
      if (ring_open[qpn] == 0) fail("ring write response without a write");
      else ring_open[qpn]--;
    end
    if (rst_n && ring_rd_req_valid && ring_rd_req_ready) begin
      nr_qpn_t qpn;
      qpn = ring_qpn(ring_rd_req.addr);
      ring_reads++;
      if (ring_open.exists(qpn) && ring_open[qpn] != 0)
        fail($sformatf("ring of QP %h read with %0d of its writes open", qpn, ring_open[qpn]));
    end
  end

  // ---------------------------------------------------------------------------
  // Responses leaving the unit
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_tx_desc_t desc;
    logic [7:0]  payload[$];
    bit          ack_lane;
  } packet_t;

  // Packets are recorded in descriptor order, the order nr_pkt sends them,
  // and their payload is filled in as it arrives
  typedef struct {
    int unsigned slot;
    int unsigned index;
  } open_t;

  packet_t got[int unsigned][$];
  open_t rsp_open[$];
  int unsigned got_total;

  always @(posedge clk) begin
    if (rst_n && tx_ack_desc_valid && tx_ack_desc_ready) begin
      packet_t p;
      p.desc     = tx_ack_desc;
      p.ack_lane = 1;
      got[int'(tx_ack_desc.slot)].push_back(p);
      got_total++;
    end
    if (rst_n && tx_rsp_desc_valid && tx_rsp_desc_ready) begin
      packet_t p;
      p.desc     = tx_rsp_desc;
      p.ack_lane = 0;
      got[int'(tx_rsp_desc.slot)].push_back(p);
      got_total++;
      if (tx_rsp_desc.pay_len != 0)
        rsp_open.push_back('{int'(tx_rsp_desc.slot), got[int'(tx_rsp_desc.slot)].size() - 1});
    end
    if (rst_n && tx_rsp_data_valid && tx_rsp_data_ready) begin
      if (rsp_open.size() == 0) begin
        fail("response data without a descriptor");
      end else begin
        int unsigned have;
        int unsigned slot;
        int unsigned index;
        slot  = rsp_open[0].slot;
        index = rsp_open[0].index;
        have  = got[slot][index].payload.size();
        for (int i = 0; i < 64; i++) begin
          if (have + i < int'(got[slot][index].desc.pay_len))
            got[slot][index].payload.push_back(tx_rsp_data.data[8*i+:8]);
        end
        if (tx_rsp_data.last !=
            (got[slot][index].payload.size() == int'(got[slot][index].desc.pay_len)))
          fail("response data last flag");
        if (tx_rsp_data.last) void'(rsp_open.pop_front());
      end
    end
  end

  nr_uevent_t events[$];

  // Returns of the fetch stage for a restarted Read, and cycles with the
  // replay table full
  int unsigned returns;
  int unsigned replay_full;

  // Duplicates that left their Read uncut, and those among them taken while
  // another Read was cut
  int unsigned keeps;
  int unsigned keeps_beside_cut;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_exec.keep) keeps++;
    if (rst_n && u_dut.u_exec.keep && u_dut.u_exec.cut_valid_q) keeps_beside_cut++;
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_exec.restart) returns++;
    if (rst_n && !u_dut.u_exec.replay_ready) replay_full++;
  end

  always @(posedge clk) begin
    if (rst_n && qp_error_valid && qp_error_ready) events.push_back(qp_error);
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  // Read/Atomic numbering and ring window of each slot, kept as nr_rsp keeps
  // them: every new Read or Atomic takes the next number, and a duplicate
  // carries the current one
  logic [4:0] ring_seq  [int unsigned];
  logic [4:0] ring_count[int unsigned];

  function automatic logic [4:0] next_seq(int unsigned slot, bit duplicate);
    logic [4:0] number;
    number = ring_seq[slot];
    if (!duplicate) begin
      ring_seq[slot] = ring_seq[slot] + 1;
      if (ring_count[slot] < RING_ENTRIES) ring_count[slot] = ring_count[slot] + 1;
    end
    return number;
  endfunction

  // The operation is driven at the falling edge and ready is sampled there,
  // where it holds the value the next rising edge will see
  task automatic send_op(nr_rsp_op_t op);
    @(negedge clk);
    rsp_op_valid = 1'b1;
    rsp_op       = op;
    #1;
    while (!rsp_op_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    rsp_op_valid = 1'b0;
    repeat ($urandom % 3) @(posedge clk);
  endtask

  function automatic nr_rsp_op_t read_op(int unsigned slot, nr_qpn_t qpn, nr_psn_t psn,
                                         longint unsigned va, int unsigned len, int unsigned limit,
                                         bit duplicate, int unsigned mtu = MtuBytes);
    nr_rsp_op_t op;
    op                    = '0;
    op.op                 = duplicate ? RSPOP_DUP_READ : RSPOP_READ;
    op.slot               = nr_slot_t'(slot);
    op.qpn                = qpn;
    op.psn                = psn;
    op.msn                = 24'(psn) + 24'h100;
    op.va                 = va;
    op.rkey               = 32'h9a;
    op.dma_len            = len;
    op.opcode             = OP_READ_REQ;
    op.pmtu               = 3'($clog2(mtu / 128));
    op.num_rsp            = PSN_W'(len == 0 ? 1 : (len + mtu - 1) / mtu);
    op.max_dest_rd_atomic = 8'(limit);
    op.ring_count         = ring_count[slot];
    op.ring_index         = next_seq(slot, duplicate);
    return op;
  endfunction

  function automatic nr_rsp_op_t ack_op(int unsigned slot, nr_psn_t psn);
    nr_rsp_op_t op;
    op          = '0;
    op.op       = RSPOP_ACK;
    op.slot     = nr_slot_t'(slot);
    op.psn      = psn;
    op.msn      = 24'(psn);
    op.syndrome = SyndromeAck;
    return op;
  endfunction

  function automatic nr_rsp_op_t atomic_op(int unsigned slot, nr_qpn_t qpn, nr_psn_t psn,
                                           longint unsigned va, logic [63:0] add, bit duplicate);
    nr_rsp_op_t op;
    op                    = '0;
    op.op                 = duplicate ? RSPOP_DUP_ATOMIC : RSPOP_ATOMIC;
    op.slot               = nr_slot_t'(slot);
    op.qpn                = qpn;
    op.psn                = psn;
    op.msn                = 24'(psn);
    op.va                 = va;
    op.rkey               = 32'h77;
    op.opcode             = OP_FETCH_ADD;
    op.swap_add           = add;
    op.pmtu               = Mtu256;
    op.max_dest_rd_atomic = 8'd16;
    op.ring_count         = ring_count[slot];
    op.ring_index         = next_seq(slot, duplicate);
    return op;
  endfunction

  // A load carries a random Read/Atomic number, as a context written back
  // earlier would
  task automatic slice_fill(int unsigned slot);
    nr_slice_req_t request;
    ring_seq[slot]            = 5'($urandom);
    ring_count[slot]          = 0;
    request                   = '0;
    request.op                = SLICE_FILL;
    request.slot              = nr_slot_t'(slot);
    request.qpc.dyn.ring_head = 8'(ring_seq[slot]);
    do @(posedge clk); while (!slice_req_ready);
    slice_req_valid <= 1'b1;
    slice_req       <= request;
    @(posedge clk);
    slice_req_valid <= 1'b0;
  endtask

  task automatic slice_modify(int unsigned slot, nr_qp_state_e state);
    nr_slice_req_t request;
    request                 = '0;
    request.op              = SLICE_MODIFY;
    request.slot            = nr_slot_t'(slot);
    request.mask[ATTR_STATE] = 1'b1;
    request.qpc.attr.state  = 8'(state);
    if (state == QPS_RESET) begin
      ring_seq[slot]   = '0;
      ring_count[slot] = '0;
    end
    do @(posedge clk); while (!slice_req_ready);
    slice_req_valid <= 1'b1;
    slice_req       <= request;
    @(posedge clk);
    slice_req_valid <= 1'b0;
  endtask

  // Nothing may stay reserved or translated once the unit is idle
  task automatic check_released(string what, longint unsigned xlat_before,
                                longint unsigned used_before);
    if (u_dut.u_exec.u_read.u_fetch.used_q != '0)
      fail($sformatf("%s: %0d buffer rows still reserved", what,
                     u_dut.u_exec.u_read.u_fetch.used_q));
    if (xlat_bytes - xlat_before != used_bytes - used_before)
      fail($sformatf("%s: %0d bytes translated, %0d read or released", what,
                     xlat_bytes - xlat_before, used_bytes - used_before));
  endtask

  task automatic wait_quiet(string what);
    longint unsigned start;
    start = cycle;
    while ((hold != '0 || rsp_open.size() != 0) && cycle - start < Timeout) @(posedge clk);
    if (hold != '0) fail($sformatf("%s: unit did not drain", what));
    repeat (ring_done_delay + 20) @(posedge clk);
  endtask

  // With whole set, also wait until every payload has arrived
  task automatic wait_packets(int unsigned slot, int unsigned count, bit whole = 1);
    longint unsigned start;
    start = cycle;
    while ((got[slot].size() < count || (whole && rsp_open.size() != 0)) && cycle - start < Timeout)
      @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  // One read response against the Read it belongs to
  function automatic void check_read_packet(string what, packet_t p, nr_psn_t first, int unsigned k,
                                            int unsigned count, longint unsigned va,
                                            int unsigned len, int unsigned mtu = MtuBytes);
    logic [7:0] opcode;
    int unsigned size;
    if (count == 1) opcode = OP_READ_RSP_ONLY;
    else if (k == 0) opcode = OP_READ_RSP_FIRST;
    else if (k == count - 1) opcode = OP_READ_RSP_LAST;
    else opcode = OP_READ_RSP_MIDDLE;
    size = (len - k * mtu > mtu) ? mtu : len - k * mtu;
    if (p.ack_lane || p.desc.opcode != opcode || p.desc.psn != first + PSN_W'(k) ||
        int'(p.desc.pay_len) != size || p.desc.syndrome != SyndromeAck) begin
      fail($sformatf(
           "%s: packet %0d opcode %h psn %h len %0d, expected %h psn %h len %0d",
           what,
           k,
           p.desc.opcode,
           p.desc.psn,
           p.desc.pay_len,
           opcode,
           first + PSN_W'(k),
           size
           ));
      return;
    end
    for (int i = 0; i < size; i++) begin
      if (p.payload[i] != host_byte(va + k * mtu + i)) begin
        fail($sformatf("%s: packet %0d byte %0d", what, k, i));
        return;
      end
    end
  endfunction

  function automatic void check_plain(string what, packet_t p, logic [7:0] opcode, nr_psn_t psn,
                                      logic [7:0] syndrome);
    if (p.desc.opcode != opcode || p.desc.psn != psn || p.desc.syndrome != syndrome)
      fail($sformatf(
           "%s: opcode %h psn %h syndrome %h, expected %h psn %h syndrome %h",
           what,
           p.desc.opcode,
           p.desc.psn,
           p.desc.syndrome,
           opcode,
           psn,
           syndrome
           ));
  endfunction

  // ---------------------------------------------------------------------------
  // Case 1: duplicate Read inside a Read in progress
  // ---------------------------------------------------------------------------

  // A 40-packet Read whose PSNs wrap has sent its first ten packets when a
  // duplicate for its last 32 arrives, so the Read is cut. It must stop
  // (apart from packets already offered), the duplicate must run from its own
  // PSN and address as a new response, and a later ACK must follow it.
  task automatic case_restart();
    localparam int unsigned Slot = 10;
    localparam nr_qpn_t Qpn = 24'h000101;
    localparam int unsigned Count = 40;
    localparam int unsigned Skip = 8;
    nr_psn_t               first;
    longint unsigned       va;
    int unsigned           sent;
    int unsigned           kept;
    int unsigned           writes_before;
    logic            [3:0] index;
    first         = 24'hfffff0;
    va            = 64'h1000_0f3c;
    writes_before = ring_write_count;
    rsp_lane_rate = 15;
    index         = ring_seq[Slot][3:0];
    send_op(read_op(Slot, Qpn, first, va, Count * MtuBytes, 16, 0));
    wait_packets(Slot, Skip + 2, 0);
    sent = got[Slot].size();
    send_op(read_op(Slot, Qpn, first + Skip, va + Skip * MtuBytes, (Count - Skip) * MtuBytes, 16, 1
            ));
    send_op(ack_op(Slot, first + Count));
    rsp_lane_rate = 80;
    wait_quiet("restart");

    // Cut Read, then the restart as a new response, then the ACK
    kept = 0;
    while (kept < got[Slot].size() && !(got[Slot][kept].desc.psn == first + Skip &&
                                        got[Slot][kept].desc.opcode == OP_READ_RSP_FIRST))
      kept++;
    if (kept < sent || kept > Count)
      fail($sformatf("restart: %0d packets before the cut", kept));
    if (got[Slot].size() != kept + (Count - Skip) + 1) begin
      fail($sformatf(
           "restart: %0d packets, expected %0d", got[Slot].size(), kept + (Count - Skip) + 1));
    end else begin
      for (int k = 0; k < kept; k++)
      check_read_packet("restart original", got[Slot][k], first, k, Count, va, Count * MtuBytes);
      for (int k = 0; k < Count - Skip; k++)
      check_read_packet("restart", got[Slot][kept+k], first + Skip, k, Count - Skip,
                        va + Skip * MtuBytes, (Count - Skip) * MtuBytes);
      check_plain("restart ACK", got[Slot][kept+Count-Skip], OP_ACK, first + Count, SyndromeAck);
    end

    // The Read keeps its one entry, written once with its whole range
    if (ring_write_count != writes_before + 1)
      fail($sformatf("restart: %0d ring writes", ring_write_count - writes_before));
    begin
      nr_ring_entry_t e;
      e = ring_entry(Qpn, index);
      if (!e.valid || e.atomic != '0 || e.first_psn != first ||
          e.last_psn != first + PSN_W'(Count - 1))
        fail("restart: ring entry of the Read");
    end
    got[Slot].delete();

    // A duplicate of the whole Read after it has finished runs again in full
    send_op(read_op(Slot, Qpn, first, va, Count * MtuBytes, 16, 1));
    wait_quiet("full duplicate");
    if (got[Slot].size() != Count) begin
      fail($sformatf("full duplicate: %0d packets", got[Slot].size()));
    end else begin
      for (int k = 0; k < Count; k++)
      check_read_packet("full duplicate", got[Slot][k], first, k, Count, va, Count * MtuBytes);
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 9: duplicate Read inside a taken Read behind the lane's entry
  // ---------------------------------------------------------------------------

  // Two Reads of one QP wait with the response lane stopped until the fetch
  // stage has asked for the last packet of the second one. A duplicate for
  // the second Read's last five packets finds nothing of them handed on, so
  // it sends nothing and the second Read sends all its packets once, as one
  // response with the data read for it. The duplicate names another address
  // to show where the data came from, and it is never translated. A later
  // ACK follows.
  task automatic case_restart_taken();
    localparam int unsigned Slot = 11;
    localparam nr_qpn_t Qpn = 24'h000102;
    localparam int unsigned FirstCount = 4;
    localparam int unsigned Count = 8;
    localparam int unsigned Skip = 3;
    localparam longint unsigned FirstVa = 64'h1800_0000;
    localparam longint unsigned Va = 64'h1800_4f00;
    localparam longint unsigned DupVa = 64'h1877_4f00;
    nr_psn_t         first;
    nr_psn_t         second;
    longint unsigned start;
    int unsigned     writes_before;
    int unsigned     returns_before;
    int unsigned     expected;
    logic      [3:0] index;
    slice_fill(Slot);
    first          = 24'hfffffc;
    second         = first + PSN_W'(FirstCount);
    writes_before  = ring_write_count;
    returns_before = returns;
    rsp_lane_rate  = 0;
    send_op(read_op(Slot, Qpn, first, FirstVa, FirstCount * MtuBytes, 16, 0));
    index = ring_seq[Slot][3:0];
    send_op(read_op(Slot, Qpn, second, Va, Count * MtuBytes, 16, 0));
    start = cycle;
    while (xlat_last_va != Va + (Count - 1) * MtuBytes && cycle - start < Timeout) @(posedge clk);
    if (got[Slot].size() != 0) fail("taken duplicate: lane not stopped");
    send_op(read_op(Slot, Qpn, second + Skip, DupVa + Skip * MtuBytes, (Count - Skip) * MtuBytes,
                    16, 1));
    send_op(ack_op(Slot, second + Count));
    rsp_lane_rate = 80;
    wait_quiet("taken duplicate");

    // First Read, second Read whole, then the ACK
    expected = FirstCount + Count + 1;
    if (got[Slot].size() != expected) begin
      fail($sformatf("taken duplicate: %0d packets, expected %0d", got[Slot].size(), expected));
    end else begin
      for (int k = 0; k < FirstCount; k++)
      check_read_packet("taken duplicate first", got[Slot][k], first, k, FirstCount, FirstVa,
                        FirstCount * MtuBytes);
      for (int k = 0; k < Count; k++)
      check_read_packet("taken duplicate second", got[Slot][FirstCount+k], second, k, Count, Va,
                        Count * MtuBytes);
      check_plain("taken duplicate ACK", got[Slot][expected-1], OP_ACK, second + Count,
                  SyndromeAck);
    end
    if (xlat_seen_va.exists(DupVa + Skip * MtuBytes))
      fail("taken duplicate: the duplicate was translated");
    if (returns != returns_before)
      fail($sformatf("taken duplicate: %0d returns of the fetch stage", returns - returns_before));

    // Both Reads write their entries with their whole ranges
    if (ring_write_count != writes_before + 2)
      fail($sformatf("taken duplicate: %0d ring writes", ring_write_count - writes_before));
    begin
      nr_ring_entry_t e;
      e = ring_entry(Qpn, index);
      if (!e.valid || e.atomic != '0 || e.first_psn != second ||
          e.last_psn != second + PSN_W'(Count - 1))
        fail("taken duplicate: ring entry of the second Read");
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 2: Reads beyond max_dest_rd_atomic
  // ---------------------------------------------------------------------------

  task automatic case_limit();
    localparam int unsigned Slot = 20;
    localparam int unsigned Other = 21;
    localparam int unsigned Lone = 30;
    localparam nr_qpn_t Qpn = 24'h000202;
    localparam longint unsigned Va = 64'h2000_0000;
    rsp_lane_rate = 10;
    send_op(read_op(Slot, Qpn, 24'd100, Va, 4 * MtuBytes, 2, 0));
    send_op(read_op(Slot, Qpn, 24'd104, Va, 4 * MtuBytes, 2, 0));
    send_op(read_op(Slot, Qpn, 24'd108, Va, MtuBytes, 2, 0));
    send_op(ack_op(Slot, 24'd109));
    send_op(read_op(Slot, Qpn, 24'd109, Va, MtuBytes, 2, 0));
    send_op(ack_op(Other, 24'd7));
    send_op(read_op(Other, 24'h000203, 24'd8, Va, MtuBytes, 1, 0));

    // The command unit moves the QP to Error on the event, and the Reads
    // ahead of the NAK must still be answered
    begin
      longint unsigned start;
      start = cycle;
      while (events.size() == 0 && cycle - start < Timeout) @(posedge clk);
    end
    slice_modify(Slot, QPS_ERR);
    rsp_lane_rate = 80;
    wait_quiet("limit");

    // Two Reads run, the third draws a NAK, and the QP sends nothing more
    if (got[Slot].size() != 9) begin
      fail($sformatf("limit: %0d packets, expected 9", got[Slot].size()));
    end else begin
      for (int k = 0; k < 4; k++)
      check_read_packet("limit first", got[Slot][k], 24'd100, k, 4, Va, 4 * MtuBytes);
      for (int k = 0; k < 4; k++)
      check_read_packet("limit second", got[Slot][4+k], 24'd104, k, 4, Va, 4 * MtuBytes);
      check_plain("limit NAK", got[Slot][8], OP_ACK, 24'd108, SyndromeInvalid);
    end
    if (events.size() != 1 || events[0].kind != UEV_QP_ERROR || events[0].slot != Slot ||
        events[0].qpn != Qpn)
      fail($sformatf("limit: %0d QP error events", events.size()));
    if (got[Other].size() != 2) begin
      fail("limit: other QP affected");
    end else begin
      check_plain("limit other ACK", got[Other][0], OP_ACK, 24'd7, SyndromeAck);
      check_read_packet("limit other", got[Other][1], 24'd8, 0, 1, Va, MtuBytes);
    end
    got[Slot].delete();
    got[Other].delete();
    events.delete();

    // A reload starts the QP afresh
    slice_fill(Slot);
    send_op(ack_op(Slot, 24'd300));
    wait_quiet("limit reload");
    if (got[Slot].size() != 1) fail("limit: ACK after the reload missing");
    got[Slot].delete();

    // With a limit of one, a Read sent after the previous one's response has
    // left is within the limit even while that Read's ring write is open
    ring_done_delay = 400;
    send_op(read_op(Lone, 24'h000303, 24'd50, Va, 2 * MtuBytes, 1, 0));
    wait_packets(Lone, 2);
    send_op(read_op(Lone, 24'h000303, 24'd52, Va, MtuBytes, 1, 0));
    wait_quiet("limit one");
    ring_done_delay = 20;
    if (got[Lone].size() != 3 || events.size() != 0) begin
      fail($sformatf("limit one: %0d packets, %0d events", got[Lone].size(), events.size()));
    end else begin
      check_read_packet("limit one", got[Lone][2], 24'd52, 0, 1, Va, MtuBytes);
    end
    got[Lone].delete();
    events.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 3: duplicate Atomics and stale ring entries
  // ---------------------------------------------------------------------------

  task automatic case_ring();
    localparam int unsigned Slot = 40;
    localparam nr_qpn_t Qpn = 24'h000abc;
    localparam longint unsigned Word = 64'h3000_0008;
    nr_ring_entry_t stale;
    logic [63:0] original;

    // An entry left by an earlier QP with this QPN, outside the live window
    stale            = '0;
    stale.first_psn  = 24'h000500;
    stale.last_psn   = 24'h000500;
    stale.valid      = 1'b1;
    stale.atomic     = 7'd1;
    stale.orig_value = 64'hdead_beef_0000_0001;
    ring_store(Qpn, (ring_seq[Slot] + 5) % RING_ENTRIES, stale);
    ring_store(Qpn, ring_seq[Slot] % RING_ENTRIES, stale);
    original = host_word(Word);

    send_op(atomic_op(Slot, Qpn, 24'h000500, Word, 64'd5, 1));
    wait_quiet("stale");
    if (got[Slot].size() != 1) fail("stale: no answer");
    else check_plain("stale", got[Slot][0], OP_ACK, 24'h000500, SyndromeInvalid);
    got[Slot].delete();

    // A new FetchAdd takes index 0, and its duplicate is answered from there
    send_op(atomic_op(Slot, Qpn, 24'h000600, Word, 64'd5, 0));
    send_op(atomic_op(Slot, Qpn, 24'h000600, Word, 64'd5, 1));
    send_op(atomic_op(Slot, Qpn, 24'h000500, Word, 64'd5, 1));
    wait_quiet("replay");
    if (got[Slot].size() != 3) begin
      fail($sformatf("replay: %0d answers", got[Slot].size()));
    end else begin
      check_plain("replay new", got[Slot][0], OP_ATOMIC_ACK, 24'h000600, SyndromeAck);
      check_plain("replay duplicate", got[Slot][1], OP_ATOMIC_ACK, 24'h000600, SyndromeAck);
      check_plain("replay stale", got[Slot][2], OP_ACK, 24'h000500, SyndromeInvalid);
      if (got[Slot][0].desc.swap_add != original || got[Slot][1].desc.swap_add != original)
        fail("replay: original value");
    end
    if (host_word(Word) != original + 64'd5 || atomic_count[Word] != 1)
      fail("replay: FetchAdd not executed exactly once");
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 4: pool capacity
  // ---------------------------------------------------------------------------

  // With the response lane stopped, a one-packet Read and a run of ACKs of
  // one QP fill the lane's descriptor register, the pool, the obligation in
  // execution and the 8-entry response queue. The next ACK is then held
  // off. Once the lane runs again, everything leaves in order.
  //
  // The count ends after 1,000 cycles without a taken ACK. The Read reaches
  // the descriptor register only once its data is in, and a translation
  // miss of this testbench alone takes up to 499 cycles.
  task automatic case_pool();
    localparam int unsigned Slot = 50;
    localparam nr_qpn_t Qpn = 24'h000505;
    localparam longint unsigned Va = 64'h4000_0000;
    localparam int unsigned Capacity = 1 + Cfg.rdat_entries + 1 + 8;
    localparam int unsigned IdleLimit = 1000;
    int unsigned     accepted;
    longint unsigned idle;
    slice_fill(Slot);
    rsp_lane_rate = 0;
    send_op(read_op(Slot, Qpn, 24'd1000, Va, MtuBytes, 16, 0));
    accepted = 1;
    idle     = 0;
    while (idle < IdleLimit && accepted < Capacity + 10) begin
      rsp_op_valid <= 1'b1;
      rsp_op       <= ack_op(Slot, 24'd1000 + PSN_W'(accepted));
      @(posedge clk);
      if (rsp_op_ready) begin
        accepted++;
        idle = 0;
      end else begin
        idle++;
      end
    end
    if (accepted != Capacity)
      fail($sformatf(
           "pool: %0d obligations taken with the lane stopped, expected %0d", accepted, Capacity));
    rsp_lane_rate = 80;
    do @(posedge clk); while (!rsp_op_ready);
    rsp_op_valid <= 1'b0;
    accepted++;
    wait_quiet("pool");
    if (got[Slot].size() != accepted) begin
      fail($sformatf("pool: %0d responses for %0d obligations", got[Slot].size(), accepted));
    end else begin
      check_read_packet("pool Read", got[Slot][0], 24'd1000, 0, 1, Va, MtuBytes);
      for (int k = 1; k < accepted; k++) begin
        if (got[Slot][k].ack_lane || got[Slot][k].desc.opcode != OP_ACK ||
            got[Slot][k].desc.psn != 24'd1000 + PSN_W'(k)) begin
          fail($sformatf("pool: response %0d out of order", k));
          break;
        end
      end
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 5: page-aligned Reads
  // ---------------------------------------------------------------------------

  // Every translation piece of these Reads is a whole 4 KB page. Three Reads
  // are sent with the response lane stopped, so at the reduced size they
  // need twice the buffer while each one alone fits it.
  task automatic case_pages();
    localparam int unsigned Slot = 60;
    localparam nr_qpn_t Qpn = 24'h000606;
    localparam longint unsigned Va = 64'h5000_0000;
    localparam int unsigned Pages[3] = '{1, 2, 1};
    localparam int unsigned PerPage = 4096 / MtuBytes;
    localparam int unsigned Reads = 3;
    nr_psn_t     first    [3];
    int unsigned expected;
    int unsigned k;
    slice_fill(Slot);
    expected = 0;
    rsp_lane_rate = 0;
    fork
      begin
        repeat (500) @(posedge clk);
        rsp_lane_rate = 80;
      end
    join_none
    for (int i = 0; i < Reads; i++) begin
      first[i] = 24'd2000 + PSN_W'(expected);
      send_op(read_op(Slot, Qpn, first[i], Va + 64'(i) * 64'h4000, Pages[i] * 4096, 16, 0));
      expected += Pages[i] * PerPage;
    end
    wait_packets(Slot, expected);
    wait_quiet("pages");

    if (got[Slot].size() != expected) begin
      fail($sformatf("pages: %0d packets, expected %0d", got[Slot].size(), expected));
    end else begin
      k = 0;
      for (int i = 0; i < Reads; i++) begin
        for (int n = 0; n < Pages[i] * PerPage; n++) begin
          check_read_packet("pages", got[Slot][k], first[i], n, Pages[i] * PerPage,
                            Va + 64'(i) * 64'h4000, Pages[i] * 4096);
          k++;
        end
      end
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 6: eight 64 KB Reads at PMTU 4096 off a page boundary (DR-24)
  // ---------------------------------------------------------------------------

  // Each Read starts 0x40 past a 4 KB boundary, so every response packet
  // needs two host reads. With the lane stopped the Reads fill the buffer,
  // and reserving per host read would leave every Read holding the first
  // piece of a packet that never completes. Whole-packet reservations must
  // let all eight finish once the lane runs.
  task automatic case_dr24();
    localparam int unsigned First = 41;
    localparam int unsigned Reads = 8;
    localparam int unsigned Mtu = 4096;
    localparam int unsigned Len = 65536;
    localparam int unsigned Count = Len / Mtu;
    localparam longint unsigned Base = 64'h6000_0000;
    for (int i = 0; i < Reads; i++) slice_fill(First + i);
    rsp_lane_rate = 0;
    for (int i = 0; i < Reads; i++) begin
      send_op(read_op(
              First + i,
              nr_qpn_t'(24'h000700 + i),
              nr_psn_t'(24'h100 * i),
              Base + 64'(i) * 64'h1_0000 + 64'h40,
              Len,
              16,
              0,
              Mtu
              ));
    end
    repeat (2000) @(posedge clk);
    rsp_lane_rate = 80;
    for (int i = 0; i < Reads; i++) wait_packets(First + i, Count);
    wait_quiet("dr24");
    for (int i = 0; i < Reads; i++) begin
      if (got[First+i].size() != Count) begin
        fail($sformatf(
             "dr24: Read %0d sent %0d packets, expected %0d", i, got[First+i].size(), Count));
      end else begin
        for (int k = 0; k < Count; k++) begin
          check_read_packet("dr24", got[First+i][k], nr_psn_t'(24'h100 * i), k, Count,
                            Base + 64'(i) * 64'h1_0000 + 64'h40, Len, Mtu);
        end
      end
      got[First+i].delete();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Case 8: Read lengths and offsets
  // ---------------------------------------------------------------------------

  // Reads of lengths that end inside a beat and inside a row, at offsets
  // that cut packets across 4 KB boundaries, at every PMTU, including the
  // 70,000-byte Read of the example driver sequence and a zero-length Read
  task automatic case_lengths();
    localparam int unsigned Slot = 35;
    localparam nr_qpn_t Qpn = 24'h000909;
    int unsigned     lens  [10] = '{1, 63, 65, 127, 129, 1000, 4097, 70000, 0, 8191};
    int unsigned     mtus  [10] = '{256, 512, 256, 1024, 2048, 256, 4096, 1024, 256, 512};
    longint unsigned vas   [10];
    nr_psn_t         firsts[10];
    int unsigned     counts[10];
    nr_psn_t         psn;
    int unsigned     k;
    slice_fill(Slot);
    psn = 24'hfffff0;
    for (int i = 0; i < 10; i++) begin
      vas[i]    = 64'h8000_0000 + 64'(i) * 64'h2_0000 + 64'($urandom % 4096);
      counts[i] = lens[i] == 0 ? 1 : (lens[i] + mtus[i] - 1) / mtus[i];
      firsts[i] = psn;
      send_op(read_op(Slot, Qpn, psn, vas[i], lens[i], 16, 0, mtus[i]));
      psn += PSN_W'(counts[i]);
      if (i == 5) wait_quiet("lengths");
    end
    wait_quiet("lengths");
    k = 0;
    for (int i = 0; i < 10; i++) begin
      for (int n = 0; n < counts[i]; n++) begin
        if (k >= got[Slot].size()) begin
          fail($sformatf("lengths: Read %0d packet %0d missing", i, n));
          break;
        end
        check_read_packet("lengths", got[Slot][k], firsts[i], n, counts[i], vas[i], lens[i],
                          mtus[i]);
        k++;
      end
    end
    if (got[Slot].size() != k) fail($sformatf("lengths: %0d extra packets", got[Slot].size() - k));
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 7: translation failure and host error inside a Read
  // ---------------------------------------------------------------------------

  // A Read whose second page fails translation sends its first 16 packets
  // and then a NAK remote access error at the PSN of the 17th. A Read whose
  // fourth packet gets a host error sends three packets and a NAK remote
  // operational error at the fourth. Each stops its QP with one QP error
  // event, and the obligations of that QP behind the failed Read are
  // dropped. A Read of another QP running beside them is unaffected.
  task automatic case_read_errors();
    localparam int unsigned Bad = 32;
    localparam int unsigned Host = 33;
    localparam int unsigned Good = 34;
    localparam longint unsigned Va = 64'h7000_0000;
    localparam longint unsigned HostVa = 64'h7100_0000;
    localparam longint unsigned GoodVa = 64'h7200_0000;
    slice_fill(Bad);
    slice_fill(Host);
    slice_fill(Good);
    xlat_bad_page[(Va+4096)/4096] = 1;
    read_bad_block[(HostVa+3*MtuBytes)/256] = 1;
    rsp_lane_rate = 30;
    send_op(read_op(Bad, 24'h000808, 24'd400, Va, 24 * MtuBytes, 16, 0));
    send_op(read_op(Host, 24'h000809, 24'd500, HostVa, 8 * MtuBytes, 16, 0));
    send_op(read_op(Good, 24'h00080a, 24'd600, GoodVa, 20 * MtuBytes, 16, 0));
    send_op(read_op(Bad, 24'h000808, 24'd424, Va, MtuBytes, 16, 0));
    send_op(ack_op(Bad, 24'd425));
    send_op(ack_op(Host, 24'd508));
    send_op(ack_op(Good, 24'd620));
    rsp_lane_rate = 80;
    wait_quiet("read errors");
    xlat_bad_page.delete();
    read_bad_block.delete();

    if (got[Bad].size() != 17) begin
      fail($sformatf("xlat error: %0d packets, expected 17", got[Bad].size()));
    end else begin
      for (int k = 0; k < 16; k++)
      check_read_packet("xlat error", got[Bad][k], 24'd400, k, 24, Va, 24 * MtuBytes);
      check_plain("xlat error NAK", got[Bad][16], OP_ACK, 24'd416, {
                  1'b0, AETH_TYPE_NAK, NAK_REMOTE_ACCESS});
    end
    if (got[Host].size() != 4) begin
      fail($sformatf("host error: %0d packets, expected 4", got[Host].size()));
    end else begin
      for (int k = 0; k < 3; k++)
      check_read_packet("host error", got[Host][k], 24'd500, k, 8, HostVa, 8 * MtuBytes);
      check_plain("host error NAK", got[Host][3], OP_ACK, 24'd503, {
                  1'b0, AETH_TYPE_NAK, NAK_REMOTE_OP});
    end
    if (got[Good].size() != 21) begin
      fail($sformatf("read errors: other QP sent %0d packets, expected 21", got[Good].size()));
    end else begin
      for (int k = 0; k < 20; k++)
      check_read_packet("read errors other", got[Good][k], 24'd600, k, 20, GoodVa, 20 * MtuBytes);
      check_plain("read errors other ACK", got[Good][20], OP_ACK, 24'd620, SyndromeAck);
    end
    if (events.size() != 2) begin
      fail($sformatf("read errors: %0d QP error events, expected 2", events.size()));
    end else begin
      foreach (events[i]) begin
        if (events[i].kind != UEV_QP_ERROR || !(events[i].slot inside {Bad, Host}))
          fail("read errors: QP error event for the wrong QP");
      end
      if (events[0].slot == events[1].slot) fail("read errors: two events for one QP");
    end
    got[Bad].delete();
    got[Host].delete();
    got[Good].delete();
    events.delete();
    slice_fill(Bad);
    slice_fill(Host);
  endtask


  // ---------------------------------------------------------------------------
  // Case 10: move to Error during a Read
  // ---------------------------------------------------------------------------

  // A long Read, a Read and an Atomic queued behind it and two ACKs of one QP
  // are under way when the QP moves to Error. Apart from the one response
  // already offered to nr_pkt, nothing more of the QP may leave, the Reads
  // and the Atomic write no ring entry, and every buffer row and translated
  // byte must come back. Another QP's Read beside it is unaffected.
  task automatic case_cancel_error();
    localparam int unsigned Slot = 12;
    localparam int unsigned Other = 22;
    localparam nr_qpn_t Qpn = 24'h000104;
    localparam longint unsigned Va = 64'h1900_0000;
    localparam longint unsigned OtherVa = 64'h1a00_0000;
    localparam int unsigned Count = 64;
    int unsigned     at_move;
    int unsigned     writes_before;
    longint unsigned xlat_before;
    longint unsigned used_before;
    slice_fill(Slot);
    slice_fill(Other);
    xlat_before   = xlat_bytes;
    used_before   = used_bytes;
    writes_before = ring_write_count;
    rsp_lane_rate = 20;
    send_op(read_op(Slot, Qpn, 24'd700, Va, Count * MtuBytes, 16, 0));
    send_op(read_op(Other, 24'h000105, 24'd40, OtherVa, 12 * MtuBytes, 16, 0));
    send_op(read_op(Slot, Qpn, 24'd700 + Count, Va, 16 * MtuBytes, 16, 0));
    send_op(ack_op(Slot, 24'd701 + Count + 16));
    send_op(atomic_op(Slot, Qpn, 24'd702 + Count + 16, 64'h1900_8000, 64'd3, 0));
    send_op(ack_op(Slot, 24'd703 + Count + 16));
    wait_packets(Slot, 5, 0);
    slice_modify(Slot, QPS_ERR);
    #1;
    at_move = got[Slot].size();
    rsp_lane_rate = 80;
    wait_quiet("cancel error");

    if (got[Slot].size() > at_move + 1) begin
      fail($sformatf("cancel error: %0d responses after the move to Error",
                     got[Slot].size() - at_move));
    end else begin
      for (int k = 0; k < got[Slot].size(); k++)
      check_read_packet("cancel error", got[Slot][k], 24'd700, k, Count, Va, Count * MtuBytes);
    end
    if (ring_write_count != writes_before + 1)
      fail($sformatf("cancel error: %0d ring writes, expected 1 of the other QP",
                     ring_write_count - writes_before));
    if (got[Other].size() != 12) begin
      fail($sformatf("cancel error: other QP sent %0d packets, expected 12", got[Other].size()));
    end else begin
      for (int k = 0; k < 12; k++)
      check_read_packet("cancel error other", got[Other][k], 24'd40, k, 12, OtherVa,
                        12 * MtuBytes);
    end
    check_released("cancel error", xlat_before, used_before);
    if (events.size() != 0) fail("cancel error: QP error event raised");
    got[Slot].delete();
    got[Other].delete();
    slice_fill(Slot);
  endtask

  // ---------------------------------------------------------------------------
  // Case 11: move to Reset during a Read, and a new connection
  // ---------------------------------------------------------------------------

  // The Read of another QP holds the head of the pool with the response lane
  // stopped while a long Read and an ACK of the QP stand behind it. The QP
  // moves to Reset and then to Init, and the new connection sends a Read
  // with a limit of one. Nothing of the old Read may leave after the move to
  // Reset, the new Read must follow in full with its ring entry at number 0,
  // and the old Read must not disturb the new limit count.
  task automatic case_cancel_reset();
    localparam int unsigned Slot = 13;
    localparam int unsigned Other = 23;
    localparam nr_qpn_t Qpn = 24'h000106;
    localparam longint unsigned Va = 64'h1b00_0000;
    localparam longint unsigned NewVa = 64'h1b10_0f00;
    localparam longint unsigned OtherVa = 64'h1c00_0000;
    localparam int unsigned Count = 48;
    localparam int unsigned NewCount = 6;
    int unsigned     at_move;
    int unsigned     writes_before;
    longint unsigned xlat_before;
    longint unsigned used_before;
    slice_fill(Slot);
    slice_fill(Other);
    xlat_before   = xlat_bytes;
    used_before   = used_bytes;
    writes_before = ring_write_count;
    rsp_lane_rate = 20;
    send_op(read_op(Slot, Qpn, 24'd900, Va, Count * MtuBytes, 16, 0));
    send_op(ack_op(Slot, 24'd900 + Count));
    wait_packets(Slot, 3, 0);
    rsp_lane_rate = 0;
    repeat (20) @(posedge clk);
    send_op(read_op(Other, 24'h000107, 24'd60, OtherVa, 20 * MtuBytes, 16, 0));
    slice_modify(Slot, QPS_RESET);
    #1;
    at_move = got[Slot].size();
    slice_modify(Slot, QPS_INIT);
    send_op(read_op(Slot, Qpn, 24'd10, NewVa, NewCount * MtuBytes, 1, 0));
    send_op(ack_op(Slot, 24'd10 + NewCount));
    rsp_lane_rate = 80;
    wait_quiet("cancel reset");

    if (got[Slot].size() < at_move + NewCount + 1 ||
        got[Slot].size() > at_move + NewCount + 2) begin
      fail($sformatf("cancel reset: %0d responses after the move to Reset, expected %0d",
                     got[Slot].size() - at_move, NewCount + 1));
    end else begin
      int unsigned base;
      base = got[Slot].size() - NewCount - 1;
      for (int k = 0; k < base; k++)
      check_read_packet("cancel reset old", got[Slot][k], 24'd900, k, Count, Va, Count * MtuBytes);
      for (int k = 0; k < NewCount; k++)
      check_read_packet("cancel reset new", got[Slot][base+k], 24'd10, k, NewCount, NewVa,
                        NewCount * MtuBytes);
      check_plain("cancel reset ACK", got[Slot][base+NewCount], OP_ACK, 24'd10 + NewCount,
                  SyndromeAck);
    end
    if (got[Other].size() != 20) begin
      fail($sformatf("cancel reset: other QP sent %0d packets, expected 20", got[Other].size()));
    end else begin
      for (int k = 0; k < 20; k++)
      check_read_packet("cancel reset other", got[Other][k], 24'd60, k, 20, OtherVa,
                        20 * MtuBytes);
    end
    if (ring_write_count != writes_before + 2)
      fail($sformatf("cancel reset: %0d ring writes, expected 2", ring_write_count - writes_before));
    begin
      nr_ring_entry_t e;
      e = ring_entry(Qpn, 0);
      if (!e.valid || e.first_psn != 24'd10 || e.last_psn != 24'd10 + PSN_W'(NewCount - 1))
        fail("cancel reset: ring entry of the new Read");
    end
    check_released("cancel reset", xlat_before, used_before);
    if (events.size() != 0) fail("cancel reset: QP error event raised");
    events.delete();
    got[Slot].delete();
    got[Other].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 13: move to Error after a fatal NAK of nr_rsp
  // ---------------------------------------------------------------------------

  // A Read and a NAK remote access error behind it are queued when the QP
  // moves to Error, as the command unit does on the event that nr_rsp
  // raises with the NAK. The Read must be answered in full and the NAK must
  // follow it.
  task automatic case_error_after_nak();
    localparam int unsigned Slot = 16;
    localparam nr_qpn_t Qpn = 24'h00010a;
    localparam longint unsigned Va = 64'h1e00_0000;
    localparam int unsigned Count = 12;
    localparam logic [7:0] SyndromeAccess = {1'b0, AETH_TYPE_NAK, NAK_REMOTE_ACCESS};
    nr_rsp_op_t nak;
    slice_fill(Slot);
    rsp_lane_rate = 10;
    send_op(read_op(Slot, Qpn, 24'd1500, Va, Count * MtuBytes, 16, 0));
    nak          = ack_op(Slot, 24'd1500 + Count);
    nak.op       = RSPOP_NAK;
    nak.syndrome = SyndromeAccess;
    send_op(nak);
    wait_packets(Slot, 2, 0);
    slice_modify(Slot, QPS_ERR);
    rsp_lane_rate = 80;
    wait_quiet("error after NAK");
    if (got[Slot].size() != Count + 1) begin
      fail($sformatf("error after NAK: %0d packets, expected %0d", got[Slot].size(), Count + 1));
    end else begin
      for (int k = 0; k < Count; k++)
      check_read_packet("error after NAK", got[Slot][k], 24'd1500, k, Count, Va, Count * MtuBytes);
      check_plain("error after NAK", got[Slot][Count], OP_ACK, 24'd1500 + Count, SyndromeAccess);
    end
    got[Slot].delete();
    slice_fill(Slot);
  endtask

  // ---------------------------------------------------------------------------
  // Case 12: responses of a restarted Read ahead of a later Read
  // ---------------------------------------------------------------------------

  // Two Reads of one QP are fetched while the response lane is slow. After
  // twelve responses of the first, a duplicate restarts it ten packets in.
  // Every response of the restarted Read must leave before the first
  // response of the second Read, which follows in full.
  task automatic case_restart_order();
    localparam int unsigned Slot = 14;
    localparam nr_qpn_t Qpn = 24'h000108;
    localparam longint unsigned Va = 64'h1d00_0000;
    localparam longint unsigned SecondVa = 64'h1d10_0000;
    localparam int unsigned Count = 32;
    localparam int unsigned SecondCount = 8;
    localparam int unsigned Skip = 10;
    nr_psn_t     first;
    nr_psn_t     second;
    int unsigned last_first;
    int unsigned first_second;
    int unsigned restart_at;
    slice_fill(Slot);
    first  = 24'd1200;
    second = first + PSN_W'(Count);
    rsp_lane_rate = 10;
    send_op(read_op(Slot, Qpn, first, Va, Count * MtuBytes, 16, 0));
    send_op(read_op(Slot, Qpn, second, SecondVa, SecondCount * MtuBytes, 16, 0));
    wait_packets(Slot, Skip + 2, 0);
    send_op(read_op(Slot, Qpn, first + Skip, Va + Skip * MtuBytes, (Count - Skip) * MtuBytes, 16,
                    1));
    send_op(ack_op(Slot, second + SecondCount));
    rsp_lane_rate = 80;
    wait_quiet("restart order");

    // The restart starts at the last packet at the duplicate's PSN
    restart_at = got[Slot].size();
    last_first = 0;
    first_second = got[Slot].size();
    for (int k = got[Slot].size() - 1; k >= 0; k--) begin
      if (got[Slot][k].desc.psn == first + Skip && restart_at == got[Slot].size()) restart_at = k;
    end
    for (int k = 0; k < got[Slot].size(); k++) begin
      if (got[Slot][k].desc.psn == first + PSN_W'(Count - 1)) last_first = k;
      if (got[Slot][k].desc.psn == second && first_second == got[Slot].size()) first_second = k;
    end
    if (restart_at + Count - Skip > got[Slot].size()) begin
      fail("restart order: restarted Read missing");
    end else begin
      for (int k = 0; k < Count - Skip; k++)
      check_read_packet("restart order restart", got[Slot][restart_at+k], first + Skip, k,
                        Count - Skip, Va + Skip * MtuBytes, (Count - Skip) * MtuBytes);
    end
    if (first_second < last_first)
      fail($sformatf("restart order: response %0d of the later Read leaves before response %0d of the restarted Read",
                     first_second, last_first));
    if (first_second + SecondCount + 1 != got[Slot].size()) begin
      fail("restart order: later Read and ACK not at the end");
    end else begin
      for (int k = 0; k < SecondCount; k++)
      check_read_packet("restart order later", got[Slot][first_second+k], second, k, SecondCount,
                        SecondVa, SecondCount * MtuBytes);
      check_plain("restart order ACK", got[Slot][first_second+SecondCount], OP_ACK,
                  second + SecondCount, SyndromeAck);
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 14: duplicate Read beside another QP
  // ---------------------------------------------------------------------------

  // A duplicate of a finished Read whose ring write is still open must not
  // hold the Read of another QP behind it until that write has its response
  task automatic case_duplicate_beside();
    localparam int unsigned Slot = 55;
    localparam int unsigned Other = 56;
    localparam int unsigned Delay = 3000;
    localparam longint unsigned Va = 64'h2400_0000;
    longint unsigned start;
    longint unsigned took;
    slice_fill(Slot);
    slice_fill(Other);
    ring_done_delay = Delay;
    send_op(read_op(Slot, 24'h000505, 24'd400, Va, 2 * MtuBytes, 4, 0));
    wait_packets(Slot, 2);
    start = cycle;
    send_op(read_op(Slot, 24'h000505, 24'd400, Va, 2 * MtuBytes, 4, 1));
    send_op(read_op(Other, 24'h000506, 24'd20, Va, MtuBytes, 4, 0));
    wait_packets(Other, 1);
    took = cycle - start;
    wait_quiet("duplicate beside");
    ring_done_delay = 20;

    if (took >= Delay / 2)
      fail($sformatf("duplicate beside: other QP answered after %0d cycles", took));
    if (got[Slot].size() != 4) begin
      fail($sformatf("duplicate beside: %0d packets, expected 4", got[Slot].size()));
    end else begin
      for (int k = 0; k < 2; k++)
      check_read_packet("duplicate beside first", got[Slot][k], 24'd400, k, 2, Va, 2 * MtuBytes);
      for (int k = 0; k < 2; k++)
      check_read_packet("duplicate beside again", got[Slot][2+k], 24'd400, k, 2, Va, 2 * MtuBytes);
    end
    if (got[Other].size() != 1) begin
      fail($sformatf("duplicate beside: %0d packets of the other QP", got[Other].size()));
    end else begin
      check_read_packet("duplicate beside other", got[Other][0], 24'd20, 0, 1, Va, MtuBytes);
    end
    got[Slot].delete();
    got[Other].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 15: duplicate Read whose Read left a reused pool entry
  // ---------------------------------------------------------------------------

  // A Read is answered in full, and its pool entry is taken again by a
  // queued ACK that waits with the response lane stopped. The restart index
  // still names that entry for the Read. A duplicate inside the finished
  // Read must run from its own PSN and address behind the QP's entries, and
  // must not restart the ACK's entry.
  task automatic case_stale_restart();
    localparam int unsigned Slot = 17;
    localparam nr_qpn_t Qpn = 24'h00010b;
    localparam longint unsigned Va = 64'h1f00_0000;
    localparam longint unsigned SecondVa = 64'h1f10_0000;
    localparam int unsigned Count = 4;
    localparam int unsigned Fill = Cfg.rdat_entries - 2;
    localparam int unsigned PoolIndexW = $clog2(Cfg.rdat_entries);
    nr_psn_t               first;
    nr_psn_t               second;
    logic [PoolIndexW-1:0] entry;
    longint unsigned       start;
    int unsigned           expected;
    slice_fill(Slot);
    first  = 24'h000200;
    second = first + PSN_W'(Count + 1);

    // Read and ACK, answered in full
    rsp_lane_rate = 0;
    entry         = u_dut.u_exec.u_pool.write_q;
    send_op(read_op(Slot, Qpn, first, Va, Count * MtuBytes, 16, 0));
    send_op(ack_op(Slot, first + PSN_W'(Count)));
    rsp_lane_rate = 80;
    wait_quiet("stale restart first Read");
    if (got[Slot].size() != Count + 1)
      fail($sformatf("stale restart: %0d packets of the first Read, expected %0d", got[Slot].size(),
                     Count + 1));
    got[Slot].delete();

    // A second Read holds the lane while ACKs fill the pool round to the
    // first Read's entry
    rsp_lane_rate = 0;
    send_op(read_op(Slot, Qpn, second, SecondVa, MtuBytes, 16, 0));
    for (int k = 0; k < Fill; k++) send_op(ack_op(Slot, second + 1));
    start = cycle;
    while (u_dut.u_exec.u_pool.write_q != entry + 1'b1 && cycle - start < Timeout) @(posedge clk);
    if (u_dut.u_exec.u_pool.write_q != entry + 1'b1) fail("stale restart: pool not filled round");

    send_op(read_op(Slot, Qpn, first + 1, Va + MtuBytes, (Count - 1) * MtuBytes, 16, 1));
    rsp_lane_rate = 80;
    wait_quiet("stale restart");

    // Second Read, the ACKs, then the duplicate in full
    expected = 1 + Fill + Count - 1;
    if (got[Slot].size() != expected) begin
      fail($sformatf("stale restart: %0d packets, expected %0d", got[Slot].size(), expected));
    end else begin
      check_read_packet("stale restart second", got[Slot][0], second, 0, 1, SecondVa, MtuBytes);
      for (int k = 1; k <= Fill; k++)
      check_plain("stale restart ACK", got[Slot][k], OP_ACK, second + 1, SyndromeAck);
      for (int k = 0; k < Count - 1; k++)
      check_read_packet("stale restart duplicate", got[Slot][1+Fill+k], first + 1, k, Count - 1,
                        Va + MtuBytes, (Count - 1) * MtuBytes);
    end
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 16: patched Read cut at the head of the pool
  // ---------------------------------------------------------------------------

  // A queued Read is restarted in place by a duplicate while the fetch stage
  // is held on an earlier long Read, and a FetchAdd or a Read of another QP
  // takes the next order position. Once the fetch stage has taken both and
  // the patched Read is at the head of the pool, a second duplicate arrives,
  // naming another address.
  //
  // Without handed set, no response of the patched Read has been handed on,
  // so the second duplicate sends nothing, the patched Read sends all its
  // packets once with the data read for it, and the fetch stage does not
  // return. With handed set, the lane has handed on a response at or past the
  // second duplicate's PSN, so the duplicate cuts the patched Read. Behind a
  // FetchAdd the fetch stage must not return, and behind a Read it returns to
  // the patched Read and not to the other QP's Read. The wire is the same
  // either way: the patched Read up to the cut, the rest from the second
  // duplicate's PSN and address as a new response. A later ACK follows, and
  // the FetchAdd executes once.
  task automatic case_patched_cut(bit atomic, bit handed);
    localparam int unsigned Slot = 18;
    localparam int unsigned Other = 24;
    localparam nr_qpn_t Qpn = 24'h00010c;
    localparam nr_qpn_t OtherQpn = 24'h000441;
    localparam longint unsigned LongVa = 64'h2100_0000;
    localparam longint unsigned Va = 64'h2110_0000;
    localparam longint unsigned OtherVa = 64'h2120_0000;
    localparam longint unsigned DupVa = 64'h2177_0000;
    localparam longint unsigned Words = 64'h3100_0010;
    localparam logic [63:0] Add = 64'd9;
    localparam int unsigned LongMtu = 1024;
    localparam int unsigned LongCount = 64;
    localparam int unsigned Count = 8;
    localparam int unsigned OtherCount = 2;
    localparam int unsigned Patch = 2;
    localparam int unsigned Cut = 5;
    string                  what;
    longint unsigned        word;
    nr_psn_t                first;
    nr_psn_t                second;
    nr_psn_t                other_psn;
    logic            [63:0] original;
    longint unsigned        start;
    int unsigned            writes_before;
    int unsigned            returns_before;
    int unsigned            expected;
    int unsigned            at;
    int unsigned            sent;
    int unsigned            kept;
    what = {"patched ", handed ? "cut " : "kept ", atomic ? "FetchAdd" : "Read"};
    word = Words + (handed ? 64'h100 : 64'h0);
    slice_fill(Slot);
    slice_fill(Other);
    first         = (atomic ? 24'h3ebc00 : 24'h5ea000) + (handed ? 24'h400 : 24'h0);
    second        = first + PSN_W'(LongCount);
    other_psn     = (atomic ? 24'h441d91 : 24'h441e00) + (handed ? 24'h400 : 24'h0);
    original      = host_word(word);
    writes_before = ring_write_count;

    // The long Read holds the fetch stage while the lane is stopped
    rsp_lane_rate = 0;
    send_op(read_op(Slot, Qpn, first, LongVa, LongCount * LongMtu, 16, 0, LongMtu));
    send_op(read_op(Slot, Qpn, second, Va, Count * MtuBytes, 16, 0));
    send_op(read_op(Slot, Qpn, second + PSN_W'(Patch), Va + Patch * MtuBytes,
                    (Count - Patch) * MtuBytes, 16, 1));
    if (atomic) send_op(atomic_op(Other, OtherQpn, other_psn, word, Add, 0));
    else send_op(read_op(Other, OtherQpn, other_psn, OtherVa, OtherCount * MtuBytes, 16, 0));
    if (got[Slot].size() != 0 || got[Other].size() != 0)
      fail($sformatf("%s: lane not stopped", what));

    // The long Read leaves, and the lane stops again with the patched Read
    // at the head of the pool once the fetch stage has asked for the other
    // QP's last packet
    rsp_lane_rate = 80;
    wait_packets(Slot, LongCount, 0);
    rsp_lane_rate = 0;
    start = cycle;
    if (atomic) begin
      while (!atomic_count.exists(word) && cycle - start < Timeout) @(posedge clk);
    end else begin
      while (xlat_last_va != OtherVa + (OtherCount - 1) * MtuBytes && cycle - start < Timeout)
        @(posedge clk);
    end
    if (cycle - start >= Timeout) fail($sformatf("%s: other QP not fetched", what));
    repeat (50) @(posedge clk);
    if (got[Slot].size() > LongCount + 1) fail($sformatf("%s: lane not stopped", what));
    returns_before = returns;

    // The lane hands on the patched Read's response at the second
    // duplicate's PSN and stops again
    if (handed) begin
      rsp_lane_rate = 80;
      wait_packets(Slot, LongCount + (Cut - Patch) + 1, 0);
      rsp_lane_rate = 0;
    end
    sent = got[Slot].size();

    send_op(read_op(Slot, Qpn, second + PSN_W'(Cut), DupVa + Cut * MtuBytes,
                    (Count - Cut) * MtuBytes, 16, 1));
    send_op(ack_op(Slot, second + PSN_W'(Count)));
    rsp_lane_rate = 80;
    wait_quiet(what);
    if (returns - returns_before != ((handed && !atomic) ? 1 : 0))
      fail($sformatf("%s: %0d returns of the fetch stage", what, returns - returns_before));

    // Long Read, patched Read up to the cut, the rest from the second
    // duplicate as a new response, then the ACK. Kept, the patched Read runs
    // to its end and nothing follows from the second duplicate.
    kept = handed ? LongCount : LongCount + (Count - Patch);
    while (handed && kept < got[Slot].size() &&
           !(got[Slot][kept].desc.psn == second + PSN_W'(Cut) &&
             got[Slot][kept].desc.opcode == OP_READ_RSP_FIRST))
      kept++;
    if (handed && (kept < sent || kept <= LongCount + (Cut - Patch) || kept >= LongCount + (Count - Patch)))
      fail($sformatf("%s: %0d packets of the patched Read before the cut", what, kept - LongCount));
    expected = kept + (handed ? Count - Cut : 0) + 1;
    if (got[Slot].size() != expected) begin
      fail($sformatf("%s: %0d packets, expected %0d", what, got[Slot].size(), expected));
    end else begin
      for (int k = 0; k < LongCount; k++)
      check_read_packet({what, " long"}, got[Slot][k], first, k, LongCount, LongVa,
                        LongCount * LongMtu, LongMtu);
      for (int k = 0; k < kept - LongCount; k++)
      check_read_packet({what, " patched"}, got[Slot][LongCount+k], second + PSN_W'(Patch), k,
                        Count - Patch, Va + Patch * MtuBytes, (Count - Patch) * MtuBytes);
      at = kept;
      for (int k = 0; handed && k < Count - Cut; k++)
      check_read_packet({what, " duplicate"}, got[Slot][at+k], second + PSN_W'(Cut), k,
                        Count - Cut, DupVa + Cut * MtuBytes, (Count - Cut) * MtuBytes);
      check_plain({what, " ACK"}, got[Slot][expected-1], OP_ACK, second + PSN_W'(Count),
                  SyndromeAck);
    end
    if (!handed && xlat_seen_va.exists(DupVa + Cut * MtuBytes))
      fail($sformatf("%s: the second duplicate was translated", what));

    // The other QP is answered once, a FetchAdd with the original value
    if (atomic) begin
      if (host_word(word) != original + Add || atomic_count[word] != 1)
        fail($sformatf("%s: executed %0d times", what, atomic_count[word]));
      if (got[Other].size() != 1) begin
        fail($sformatf("%s: %0d answers to the FetchAdd", what, got[Other].size()));
      end else begin
        check_plain({what, " answer"}, got[Other][0], OP_ATOMIC_ACK, other_psn, SyndromeAck);
        if (got[Other][0].desc.swap_add != original) fail($sformatf("%s: original value", what));
      end
    end else if (got[Other].size() != OtherCount) begin
      fail($sformatf("%s: %0d packets of the other QP", what, got[Other].size()));
    end else begin
      for (int k = 0; k < OtherCount; k++)
      check_read_packet({what, " other"}, got[Other][k], other_psn, k, OtherCount, OtherVa,
                        OtherCount * MtuBytes);
    end
    if (ring_write_count != writes_before + 3)
      fail($sformatf("%s: %0d ring writes", what, ring_write_count - writes_before));
    got[Slot].delete();
    got[Other].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 20: duplicate inside a taken Read while another Read is cut
  // ---------------------------------------------------------------------------

  // Reads of two QPs are taken by the fetch stage with the lane stopped. The
  // lane then hands on the first Read's response at the PSN of a duplicate
  // of it, which cuts that Read, and the fetch stage returns to it and takes
  // both Reads again. The lane is stopped at the first response fetched
  // again, so the cut stays set. A duplicate inside the second Read then
  // finds nothing of it handed on. It must send nothing, the second Read
  // must send every packet once with the data read for it, and its
  // duplicate, which names another address, is never translated.
  task automatic case_cut_beside();
    localparam int unsigned CutSlot = 25;
    localparam int unsigned Slot = 27;
    localparam nr_qpn_t CutQpn = 24'h000150;
    localparam nr_qpn_t Qpn = 24'h000152;
    localparam longint unsigned CutVa = 64'h2400_0000;
    localparam longint unsigned CutDupVa = 64'h2433_0000;
    localparam longint unsigned Va = 64'h2500_0000;
    localparam longint unsigned DupVa = 64'h2544_0000;
    localparam int unsigned CutCount = 12;
    localparam int unsigned CutSkip = 4;
    localparam int unsigned Count = 6;
    localparam int unsigned Skip = 2;
    string           what;
    nr_psn_t         cut_first;
    nr_psn_t         first;
    longint unsigned start;
    longint unsigned last_va;
    int unsigned     writes_before;
    int unsigned     returns_before;
    int unsigned     keeps_before;
    int unsigned     sent;
    int unsigned     kept;
    int unsigned     expected;
    what = "taken duplicate beside a cut";
    slice_fill(CutSlot);
    slice_fill(Slot);
    cut_first      = 24'h150ff8;
    first          = 24'hfffffe;
    last_va        = Va + (Count - 1) * MtuBytes;
    writes_before  = ring_write_count;
    returns_before = returns;
    keeps_before   = keeps_beside_cut;

    rsp_lane_rate = 0;
    send_op(read_op(CutSlot, CutQpn, cut_first, CutVa, CutCount * MtuBytes, 16, 0));
    send_op(read_op(Slot, Qpn, first, Va, Count * MtuBytes, 16, 0));
    start = cycle;
    while (!xlat_seen_va.exists(last_va) && cycle - start < Timeout) @(posedge clk);

    // The first Read hands on its response at the duplicate's PSN, and the
    // cut returns the fetch stage to it
    rsp_lane_rate = 80;
    wait_packets(CutSlot, CutSkip + 1, 0);
    rsp_lane_rate = 0;
    sent = got[CutSlot].size();
    send_op(read_op(CutSlot, CutQpn, cut_first + PSN_W'(CutSkip), CutDupVa + CutSkip * MtuBytes,
                    (CutCount - CutSkip) * MtuBytes, 16, 1));
    start = cycle;
    while (xlat_seen_va[last_va] < 2 && cycle - start < Timeout) @(posedge clk);
    if (cycle - start >= Timeout) fail($sformatf("%s: second Read not fetched again", what));
    if (!u_dut.u_exec.cut_valid_q) fail($sformatf("%s: cut not set", what));

    send_op(read_op(Slot, Qpn, first + PSN_W'(Skip), DupVa + Skip * MtuBytes,
                    (Count - Skip) * MtuBytes, 16, 1));
    send_op(ack_op(CutSlot, cut_first + PSN_W'(CutCount)));
    send_op(ack_op(Slot, first + PSN_W'(Count)));
    repeat (20) @(posedge clk);
    if (keeps_beside_cut != keeps_before + 1)
      fail($sformatf("%s: %0d duplicates left their Read uncut beside a cut", what,
                     keeps_beside_cut - keeps_before));
    rsp_lane_rate = 80;
    wait_quiet(what);
    if (returns != returns_before + 1)
      fail($sformatf("%s: %0d returns of the fetch stage", what, returns - returns_before));

    // Cut Read up to the cut, the rest from its duplicate as a new response,
    // then the ACK
    kept = 0;
    while (kept < got[CutSlot].size() &&
           !(got[CutSlot][kept].desc.psn == cut_first + PSN_W'(CutSkip) &&
             got[CutSlot][kept].desc.opcode == OP_READ_RSP_FIRST))
      kept++;
    if (kept < sent || kept <= CutSkip || kept >= CutCount)
      fail($sformatf("%s: %0d packets before the cut", what, kept));
    expected = kept + (CutCount - CutSkip) + 1;
    if (got[CutSlot].size() != expected) begin
      fail($sformatf("%s: %0d packets of the cut QP, expected %0d", what, got[CutSlot].size(),
                     expected));
    end else begin
      for (int k = 0; k < kept; k++)
      check_read_packet({what, " cut"}, got[CutSlot][k], cut_first, k, CutCount, CutVa,
                        CutCount * MtuBytes);
      for (int k = 0; k < CutCount - CutSkip; k++)
      check_read_packet({what, " cut duplicate"}, got[CutSlot][kept+k],
                        cut_first + PSN_W'(CutSkip), k, CutCount - CutSkip,
                        CutDupVa + CutSkip * MtuBytes, (CutCount - CutSkip) * MtuBytes);
      check_plain({what, " cut ACK"}, got[CutSlot][expected-1], OP_ACK,
                  cut_first + PSN_W'(CutCount), SyndromeAck);
    end

    // The taken Read once and whole, then its ACK
    if (got[Slot].size() != Count + 1) begin
      fail($sformatf("%s: %0d packets, expected %0d", what, got[Slot].size(), Count + 1));
    end else begin
      for (int k = 0; k < Count; k++)
      check_read_packet(what, got[Slot][k], first, k, Count, Va, Count * MtuBytes);
      check_plain({what, " ACK"}, got[Slot][Count], OP_ACK, first + PSN_W'(Count), SyndromeAck);
    end
    if (xlat_seen_va.exists(DupVa + Skip * MtuBytes))
      fail($sformatf("%s: the duplicate was translated", what));
    if (ring_write_count != writes_before + 2)
      fail($sformatf("%s: %0d ring writes", what, ring_write_count - writes_before));
    got[CutSlot].delete();
    got[Slot].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 17: duplicate Atomics beside another QP
  // ---------------------------------------------------------------------------

  // The ring write of a FetchAdd is answered only after 3,000 cycles. One
  // duplicate of it arrives, then Reads of another QP, then more duplicates
  // than the replay table holds. The duplicates wait for that write, but
  // the other QP's Reads must all be taken and translated meanwhile. Every
  // answer then follows, the duplicates with the saved value.
  task automatic case_atomic_beside();
    localparam int unsigned Slot = 57;
    localparam int unsigned Other = 58;
    localparam nr_qpn_t Qpn = 24'h000707;
    localparam nr_qpn_t OtherQpn = 24'h000708;
    localparam int unsigned Delay = 3000;
    localparam int unsigned Reads = 10;
    localparam longint unsigned Va = 64'h2600_0000;
    localparam longint unsigned Word = 64'h3000_0010;
    localparam nr_psn_t AtomicPsn = 24'd702;
    logic [63:0]     original;
    longint unsigned start;
    longint unsigned took;
    int unsigned     asked;
    int unsigned     full;
    int unsigned     duplicates;
    duplicates = u_dut.u_exec.ReplayDepth + 2;
    slice_fill(Slot);
    slice_fill(Other);
    ring_done_delay = Delay;
    original = host_word(Word);
    if (!xlat_asked.exists(Other)) xlat_asked[Other] = 0;
    asked = xlat_asked[Other];

    send_op(read_op(Slot, Qpn, 24'd700, Va, 2 * MtuBytes, 16, 0));
    send_op(atomic_op(Slot, Qpn, AtomicPsn, Word, 64'd9, 0));
    wait_packets(Slot, 3);

    start = cycle;
    send_op(atomic_op(Slot, Qpn, AtomicPsn, Word, 64'd9, 1));
    for (int i = 0; i < Reads; i++)
    send_op(read_op(Other, OtherQpn, 24'd50 + PSN_W'(i), Va + 64'(i * MtuBytes), MtuBytes, 16, 0));
    while (xlat_asked[Other] - asked < Reads && cycle - start < Timeout) @(posedge clk);
    took = cycle - start;
    full = replay_full;
    for (int i = 1; i < duplicates; i++) send_op(atomic_op(Slot, Qpn, AtomicPsn, Word, 64'd9, 1));
    wait_quiet("atomic beside");
    ring_done_delay = 20;

    if (took >= Delay / 2)
      fail($sformatf("atomic beside: other QP's Reads translated after %0d cycles", took));
`ifndef NR_RDAT_REDUCED
    // The reduced pool fills before the table does
    if (replay_full == full) fail("atomic beside: replay table never full");
`endif
    if (got[Slot].size() != 3 + duplicates) begin
      fail($sformatf("atomic beside: %0d answers, expected %0d", got[Slot].size(), 3 + duplicates));
    end else begin
      for (int k = 0; k < 2; k++)
      check_read_packet("atomic beside Read", got[Slot][k], 24'd700, k, 2, Va, 2 * MtuBytes);
      for (int k = 2; k < 3 + duplicates; k++) begin
        check_plain("atomic beside answer", got[Slot][k], OP_ATOMIC_ACK, AtomicPsn, SyndromeAck);
        if (got[Slot][k].desc.swap_add != original)
          fail($sformatf("atomic beside: answer %0d value %h, expected %h", k,
                         got[Slot][k].desc.swap_add, original));
      end
    end
    if (host_word(Word) != original + 64'd9 || atomic_count[Word] != 1)
      fail("atomic beside: FetchAdd not executed exactly once");
    if (got[Other].size() != Reads) begin
      fail($sformatf("atomic beside: %0d packets of the other QP", got[Other].size()));
    end else begin
      for (int i = 0; i < Reads; i++)
      check_read_packet("atomic beside other", got[Other][i], 24'd50 + PSN_W'(i), 0, 1,
                        Va + 64'(i * MtuBytes), MtuBytes);
    end
    got[Slot].delete();
    got[Other].delete();
  endtask

  // ---------------------------------------------------------------------------
  // Case 18: move to Error with a replay waiting
  // ---------------------------------------------------------------------------

  // A duplicate FetchAdd waits for the ring write of its Atomic, answered
  // after 3,000 cycles, when its QP moves to Error. The replay must send
  // nothing, and a Read of another QP behind it must be answered in full
  // once the replay's ring read is done.
  task automatic case_cancel_replay();
    localparam int unsigned Slot = 59;
    localparam int unsigned Other = 61;
    localparam nr_qpn_t Qpn = 24'h000709;
    localparam longint unsigned Va = 64'h2700_0000;
    localparam longint unsigned Word = 64'h3000_0018;
    logic [63:0] original;
    int unsigned reads_before;
    slice_fill(Slot);
    slice_fill(Other);
    ring_done_delay = 3000;
    original        = host_word(Word);
    reads_before    = ring_reads;

    send_op(atomic_op(Slot, Qpn, 24'd800, Word, 64'd4, 0));
    wait_packets(Slot, 1);
    send_op(atomic_op(Slot, Qpn, 24'd800, Word, 64'd4, 1));
    send_op(read_op(Other, 24'h00070a, 24'd90, Va, 2 * MtuBytes, 16, 0));
    repeat (100) @(posedge clk);
    slice_modify(Slot, QPS_ERR);
    wait_quiet("cancel replay");
    ring_done_delay = 20;

    if (got[Slot].size() != 1) begin
      fail($sformatf("cancel replay: %0d answers, expected the FetchAdd's alone", got[Slot].size()));
    end else begin
      check_plain("cancel replay FetchAdd", got[Slot][0], OP_ATOMIC_ACK, 24'd800, SyndromeAck);
      if (got[Slot][0].desc.swap_add != original) fail("cancel replay: original value");
    end
    if (host_word(Word) != original + 64'd4 || atomic_count[Word] != 1)
      fail("cancel replay: FetchAdd not executed exactly once");
    if (ring_reads != reads_before + 1)
      fail($sformatf("cancel replay: %0d ring reads, expected 1", ring_reads - reads_before));
    if (got[Other].size() != 2) begin
      fail($sformatf("cancel replay: other QP sent %0d packets, expected 2", got[Other].size()));
    end else begin
      for (int k = 0; k < 2; k++)
      check_read_packet("cancel replay other", got[Other][k], 24'd90, k, 2, Va, 2 * MtuBytes);
    end
    if (events.size() != 0) fail("cancel replay: QP error event raised");
    got[Slot].delete();
    got[Other].delete();
    slice_fill(Slot);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    nr_tb_error_limit(1000);
    seed = nr_unit_pkg::plusarg_seed();
    void'($urandom(seed));
    errors           = 0;
    cycle            = 0;
    rst_n            = 1'b0;
    csr              = '0;
    csr.ctx_base     = CtxBase;
    slice_req_valid  = 1'b0;
    slice_req        = '0;
    rsp_op_valid     = 1'b0;
    rsp_op           = '0;
    ring_write_count = 0;
    returns          = 0;
    keeps            = 0;
    keeps_beside_cut = 0;
    replay_full      = 0;
    ring_reads       = 0;
    got_total        = 0;
    xlat_bytes       = 0;
    used_bytes       = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    foreach (Slots[i]) slice_fill(Slots[i]);

`ifdef NR_RDAT_ORDER
    case_restart_order();
`else
    case_pages();
    case_lengths();
    case_dr24();
    case_read_errors();
    case_restart();
    case_restart_taken();
    case_limit();
    case_ring();
    case_pool();
    case_cancel_error();
    case_cancel_reset();
    case_error_after_nak();
    case_duplicate_beside();
    case_atomic_beside();
    case_cancel_replay();
    case_stale_restart();
    case_patched_cut(1, 0);
    case_patched_cut(0, 0);
    case_patched_cut(1, 1);
    case_patched_cut(0, 1);
    case_cut_beside();
`endif

    if (got_total == 0) fail("no responses at all");
    foreach (got[slot]) begin
      if (got[slot].size() != 0)
        fail($sformatf("slot %0d: %0d stray responses", slot, got[slot].size()));
    end
    if (hold != '0) fail("hold still set at the end");
`ifndef NR_RDAT_ORDER
    if (ring_reads == 0) fail("no ring read at all");
`endif
    $display("nr_rdat_tb: seed %0d, %0d responses, %0d ring writes, %0d ring reads, %0d cycles",
             seed, got_total, ring_write_count, ring_reads, cycle);
    if (nr_tb_error_count() != 0) fail("design assertion failed, see the first %Error above");
    nr_unit_pkg::finish("nr_rdat_tb", errors);
  end

endmodule
