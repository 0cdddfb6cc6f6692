// =============================================================================
// nr_mpt_tb.sv
// Key table and translation testbench against a page-table model
// =============================================================================

module nr_mpt_tb;
  import nr_pkg::*;
  import nr_unit_pkg::chance;

  localparam nr_cfg_t Cfg = NR_CFG_DEFAULT;
  localparam int unsigned ResidentKeys = 1024;
  localparam int unsigned ColdKeys = 16;
  localparam int unsigned RandomKeys = 48;
  localparam int unsigned RandomRequests = 6000;
  localparam int unsigned Latency = 480;
  localparam int unsigned Passes = 4;
  localparam int unsigned TagCount = 1 << TAG_W;
  localparam longint unsigned Timeout = 2_000_000;

  // Key indices of the three groups and the key whose page table fails
  localparam int unsigned ColdBase = ResidentKeys;
  localparam int unsigned RandomBase = ColdBase + ColdKeys;
  localparam int unsigned ErrorIndex = RandomBase + RandomKeys - 1;

  // Physical pages and page tables live apart from every VA
  localparam longint unsigned TableBase = 64'h0000_0100_0000_0000;
  localparam longint unsigned FrameBase = 64'h0000_0200_0000_0000;

  typedef enum int {
    IN_ORDER,
    PER_SLOT,
    PER_TAG
  } order_e;

  // Order that each client sees, as the datasheet gives it
  localparam order_e ClientOrder[NUM_XLAT] = '{IN_ORDER, IN_ORDER, PER_SLOT, IN_ORDER, PER_TAG};

  logic            clk;
  logic            rst_n;
  int unsigned     seed;
  int unsigned     errors;
  longint unsigned cycle;

  nr_unit_clock #(
      .Bench  ("nr_mpt_tb"),
      .Timeout(2_000_000)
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

  logic                                          mr_cmd_valid;
  logic                                          mr_cmd_ready;
  nr_mr_cmd_t                                    mr_cmd;
  logic                                          mr_done_valid;
  nr_mr_done_t                                   mr_done;
  logic            [   NUM_XLAT-1:0]             xlat_req_valid;
  logic            [   NUM_XLAT-1:0]             xlat_req_ready;
  nr_xlat_req_t    [   NUM_XLAT-1:0]             xlat_req;
  logic            [   NUM_XLAT-1:0]             xlat_rsp_valid;
  logic            [   NUM_XLAT-1:0]             xlat_rsp_ready;
  nr_xlat_rsp_t    [   NUM_XLAT-1:0]             xlat_rsp;
  logic                                          pt_rd_req_valid;
  logic                                          pt_rd_req_ready;
  nr_dma_rd_req_t                                pt_rd_req;
  logic                                          pt_rd_data_valid;
  logic                                          pt_rd_data_ready;
  nr_dma_rd_data_t                               pt_rd_data;
  logic                                          dma_epoch;
  logic            [   NUM_XLAT-1:0]             dma_answer;
  logic            [     PLEN_W-1:0]             dma_answer_len;
  logic            [CNT_MPT_NUM-1:0][STAT_W-1:0] counters;

  nr_mpt #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .mr_cmd_valid    (mr_cmd_valid),
      .mr_cmd_ready    (mr_cmd_ready),
      .mr_cmd          (mr_cmd),
      .mr_done_valid   (mr_done_valid),
      .mr_done         (mr_done),
      .xlat_req_valid  (xlat_req_valid),
      .xlat_req_ready  (xlat_req_ready),
      .xlat_req        (xlat_req),
      .xlat_rsp_valid  (xlat_rsp_valid),
      .xlat_rsp_ready  (xlat_rsp_ready),
      .xlat_rsp        (xlat_rsp),
      .pt_rd_req_valid (pt_rd_req_valid),
      .pt_rd_req_ready (pt_rd_req_ready),
      .pt_rd_req       (pt_rd_req),
      .pt_rd_data_valid(pt_rd_data_valid),
      .pt_rd_data_ready(pt_rd_data_ready),
      .pt_rd_data      (pt_rd_data),
      .dma_epoch       (dma_epoch),
      .dma_answer      (dma_answer),
      .dma_answer_len  (dma_answer_len),
      .dma_epoch_busy  (2'b00),
      .counters        (counters)
  );

  // ---------------------------------------------------------------------------
  // Key model
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [31:0]        key;
    logic [PD_W-1:0]    pd;
    logic [3:0] access;
    nr_page_size_e      page_size;
    longint unsigned    base_va;
    longint unsigned    length;
    longint unsigned    pt_base;
    longint unsigned    pt_end;
  } key_t;

  key_t keys[int unsigned];
  longint unsigned pte[longint unsigned];
  longint unsigned table_cursor;
  longint unsigned frame_cursor;
  longint unsigned va_cursor;

  function automatic int unsigned shift_of(nr_page_size_e size);
    case (size)
      PAGE_2M: return 21;
      PAGE_1G: return 30;
      default: return 12;
    endcase
  endfunction

  // A region with its own page table, one frame per page, frames not
  // contiguous
  function automatic key_t make_key(int unsigned index, nr_page_size_e size,
                                    longint unsigned length, bit page_start);
    key_t entry;
    longint unsigned page_bytes;
    longint unsigned first;
    longint unsigned pages;
    page_bytes      = 64'd1 << shift_of(size);
    entry.key       = {24'(index), 8'($urandom_range(1, 255))};
    entry.pd        = PD_W'($urandom_range(1, 3));
    entry.access    = 4'($urandom_range(0, 15));
    entry.page_size = size;
    va_cursor       = (va_cursor + page_bytes - 1) & ~(page_bytes - 1);
    entry.base_va   = va_cursor + (page_start ? 0 : longint'($urandom_range(0, 4000)));
    entry.length    = length;
    va_cursor       = entry.base_va + length + page_bytes;
    first           = entry.base_va & ~(page_bytes - 1);
    pages           = (entry.base_va + length + page_bytes - 1 - first) >> shift_of(size);
    entry.pt_base   = TableBase + table_cursor;
    table_cursor += (8 * pages + 63) & ~64'd63;
    entry.pt_end = TableBase + table_cursor;
    for (longint unsigned page = 0; page < pages; page++) begin
      frame_cursor += 2 * page_bytes;
      pte[entry.pt_base+8*page] = (FrameBase + frame_cursor) & ~(page_bytes - 1);
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  task automatic register(key_t entry);
    nr_mr_cmd_t command;
    command                 = '0;
    command.op              = MR_REG;
    command.key             = entry.key;
    command.entry.valid     = 1'b1;
    command.entry.variant   = entry.key[7:0];
    command.entry.pd        = entry.pd;
    command.entry.access    = entry.access;
    command.entry.page_size = entry.page_size;
    command.entry.base_va   = entry.base_va;
    command.entry.length    = entry.length;
    command.entry.pt_base   = entry.pt_base;
    mr_cmd       <= command;
    mr_cmd_valid <= 1'b1;
    do @(posedge clk); while (!mr_cmd_ready);
    mr_cmd_valid <= 1'b0;
    do @(posedge clk); while (!mr_done_valid);
    if (mr_done.error) fail($sformatf("REG_MR %h refused", entry.key));
    keys[32'(entry.key[31:8])] = entry;
  endtask

  // ---------------------------------------------------------------------------
  // Expected answers
  // ---------------------------------------------------------------------------

  typedef struct {
    nr_xlat_rsp_t rsp;
    bit           check_pa;
  } expect_t;

  expect_t     expected        [longint]  [$];
  int unsigned pieces_expected;
  int unsigned pieces_seen;
  int unsigned requests_sent   [NUM_XLAT];
  bit          tag_busy        [TagCount];

  function automatic longint queue_of(int unsigned client, nr_slot_t slot, nr_tag_t tag);
    case (ClientOrder[client])
      PER_SLOT: return longint'(client) * 65536 + longint'(slot);
      PER_TAG:  return longint'(client) * 65536 + longint'(tag);
      default:  return longint'(client) * 65536;
    endcase
  endfunction

  // Independent cut of a request into its answers
  function automatic void predict(int unsigned client, nr_xlat_req_t request);
    expect_t item;
    key_t entry;
    longint unsigned mask;
    longint unsigned offset;
    longint unsigned va;
    longint unsigned left;
    longint unsigned cut;
    longint queue;
    bit present;
    nr_xlat_status_e status;
    queue         = queue_of(client, request.slot, request.tag);
    item.rsp      = '0;
    item.rsp.slot = request.slot;
    item.rsp.tag  = request.tag;
    item.check_pa = 1'b0;
    present       = keys.exists(32'(request.key[31:8]));
    if (present) entry = keys[32'(request.key[31:8])];
    if (!present || entry.key[7:0] != request.key[7:0]) status = XLAT_BAD_KEY;
    else if (entry.pd != request.pd) status = XLAT_BAD_PD;
    else if (request.va < entry.base_va ||
             {1'b0, request.va} + 65'(request.len) > {1'b0, entry.base_va} + {1'b0, entry.length})
      status = XLAT_BAD_BOUNDS;
    else if ((request.access & ~entry.access) != 0) status = XLAT_BAD_ACCESS;
    else if (32'(request.key[31:8]) == ErrorIndex && request.len != 0) status = XLAT_BAD_PTE;
    else status = XLAT_OK;

    if (status != XLAT_OK || request.len == 0) begin
      item.rsp.status = status;
      item.rsp.last   = 1'b1;
      expected[queue].push_back(item);
      pieces_expected++;
      return;
    end

    mask = (64'd1 << shift_of(entry.page_size)) - 1;
    va   = request.va;
    left = 64'(request.len);
    while (left != 0) begin
      cut = 4096 - (va & 64'hfff);
      if (cut > left) cut = left;
      offset = va - (entry.base_va & ~mask);
      item.rsp.status = XLAT_OK;
      item.rsp.len = PLEN_W'(cut);
      item.rsp.last = (cut == left);
      item.rsp.pa = (pte[entry.pt_base+8*(offset>>shift_of(entry.page_size))] & ~mask) |
          (offset & mask);
      item.check_pa = 1'b1;
      expected[queue].push_back(item);
      pieces_expected++;
      va += cut;
      left -= cut;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  logic [NUM_XLAT-1:0] answer_pressure;

  always @(posedge clk) begin
    for (int client = 0; client < NUM_XLAT; client++) begin
      xlat_rsp_ready[client] <= !answer_pressure[client] || chance(60);
    end
    if (rst_n) begin
      for (int client = 0; client < NUM_XLAT; client++) begin
        if (xlat_rsp_valid[client] && xlat_rsp_ready[client]) begin
          nr_xlat_rsp_t got;
          longint queue;
          expect_t want;
          got   = xlat_rsp[client];
          queue = queue_of(client, got.slot, got.tag);
          pieces_seen++;
          if (!expected.exists(queue) || expected[queue].size() == 0) begin
            fail($sformatf(
                 "client %0d: answer for slot %0d tag %0d with none expected",
                 client,
                 got.slot,
                 got.tag
                 ));
          end else begin
            want = expected[queue].pop_front();
            if (got.slot != want.rsp.slot || got.tag != want.rsp.tag ||
                got.status != want.rsp.status || got.last != want.rsp.last ||
                (want.check_pa && (got.pa != want.rsp.pa || got.len != want.rsp.len))) begin
              fail($sformatf(
                   "client %0d: got slot %0d tag %0d %s pa %h len %0d last %0d, want slot %0d tag %0d %s pa %h len %0d last %0d",
                   client,
                   got.slot,
                   got.tag,
                   got.status.name(),
                   got.pa,
                   got.len,
                   got.last,
                   want.rsp.slot,
                   want.rsp.tag,
                   want.rsp.status.name(),
                   want.rsp.pa,
                   want.rsp.len,
                   want.rsp.last
                   ));
            end
            if (ClientOrder[client] == PER_TAG && got.last) tag_busy[got.tag] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Page-table reads
  // ---------------------------------------------------------------------------

  // Reads return in request order, as nr_dma returns a client's reads
  typedef struct {
    longint unsigned due;
    longint unsigned addr;
    int unsigned     len;
  } walk_t;

  walk_t       walks           [$];
  int unsigned walks_in_flight;
  int unsigned walks_peak;
  bit          walk_pressure;

  // The head read is offered from the cycle after it is due
  function automatic nr_dma_rd_data_t line_of(walk_t walk);
    nr_dma_rd_data_t data;
    data      = '0;
    data.last = 1'b1;
    if (keys.exists(ErrorIndex)) begin
      data.error = (walk.addr >= keys[ErrorIndex].pt_base) && (walk.addr < keys[ErrorIndex].pt_end);
    end
    for (int word = 0; word < 8; word++) begin
      longint unsigned addr;
      addr = walk.addr + 64'(8 * word);
      if (8 * word < walk.len) begin
        data.data[64*word+:64] = pte.exists(addr) ? pte[addr] : 64'hdead_0000_0000_0000;
      end
    end
    return data;
  endfunction

  always @(posedge clk) begin
    pt_rd_req_ready <= !walk_pressure || chance(70);
    if (!rst_n) begin
      pt_rd_data_valid <= 1'b0;
      pt_rd_data       <= '0;
    end else begin
      if (pt_rd_req_valid && pt_rd_req_ready) begin
        walk_t walk;
        walk.due  = cycle + Latency + longint'($urandom_range(0, 40));
        walk.addr = pt_rd_req.addr;
        walk.len  = int'(pt_rd_req.len);
        if (pt_rd_req.addr[5:0] != 0 || pt_rd_req.len == 0 || pt_rd_req.len > 64 ||
            pt_rd_req.len[2:0] != 0) begin
          fail($sformatf("page-table read at %h of %0d bytes", pt_rd_req.addr, pt_rd_req.len));
        end
        walks.push_back(walk);
        walks_in_flight++;
        if (walks_in_flight > walks_peak) walks_peak = walks_in_flight;
      end
      if (pt_rd_data_valid && pt_rd_data_ready) begin
        void'(walks.pop_front());
        walks_in_flight--;
      end
      pt_rd_data_valid <= walks.size() != 0 && cycle + 1 >= walks[0].due;
      pt_rd_data       <= walks.size() != 0 ? line_of(walks[0]) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  nr_xlat_req_t pending[NUM_XLAT][$];

  // Requests are queued per client and offered in order, each held until
  // taken
  always @(posedge clk) begin
    if (!rst_n) begin
      xlat_req_valid <= '0;
      xlat_req       <= '0;
    end else begin
      for (int client = 0; client < NUM_XLAT; client++) begin
        if (xlat_req_valid[client] && xlat_req_ready[client]) begin
          predict(client, xlat_req[client]);
          void'(pending[client].pop_front());
          requests_sent[client]++;
        end
        xlat_req_valid[client] <= pending[client].size() != 0;
        xlat_req[client]       <= pending[client].size() != 0 ? pending[client][0] : '0;
      end
    end
  end

  function automatic nr_xlat_req_t good_request(int unsigned index, longint unsigned max_len);
    nr_xlat_req_t request;
    key_t entry;
    longint unsigned start;
    longint unsigned room;
    entry          = keys[index];
    start          = longint'($urandom_range(0, int'(entry.length - 1)));
    room           = entry.length - start;
    request        = '0;
    request.key    = entry.key;
    request.pd     = entry.pd;
    request.access = entry.access & 4'($urandom);
    request.va     = entry.base_va + start;
    request.len    = MLEN_W'(room < max_len ? room : max_len);
    if (request.len > 1) request.len = MLEN_W'($urandom_range(1, int'(request.len)));
    return request;
  endfunction

  // A random request, one in eight broken in one of the four checks
  function automatic nr_xlat_req_t random_request(int unsigned client);
    nr_xlat_req_t request;
    request      = good_request(RandomBase + $urandom_range(0, RandomKeys - 1), 10000);
    request.slot = nr_slot_t'($urandom_range(0, 3));
    if (chance(3)) request.len = '0;
    if (chance(12)) begin
      case ($urandom_range(
          0, 3
      ))
        0: request.key[7:0] = request.key[7:0] + 8'd1;
        1: request.pd = request.pd + 1'b1;
        2: request.len = request.len + MLEN_W'(keys[32'(request.key[31:8])].length);
        default: request.access = 4'hf;
      endcase
    end
    return request;
  endfunction

  function automatic int take_tag();
    for (int attempt = 0; attempt < 4 * TagCount; attempt++) begin
      int tag;
      tag = $urandom_range(0, TagCount - 1);
      if (!tag_busy[tag]) begin
        tag_busy[tag] = 1'b1;
        return tag;
      end
    end
    return -1;
  endfunction

  task automatic wait_answers(string phase);
    longint unsigned start;
    start = cycle;
    while (pieces_seen != pieces_expected || pending_count() != 0) begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf(
             "%s: %0d of %0d answers after %0d cycles", phase, pieces_seen, pieces_expected, Timeout
             ));
        return;
      end
    end
  endtask

  function automatic int unsigned pending_count();
    int unsigned total;
    total = 0;
    for (int client = 0; client < NUM_XLAT; client++) total += pending[client].size();
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  longint unsigned walks_before;
  longint unsigned pass_start;
  real             rate;

  initial begin
    seed = nr_unit_pkg::plusarg_seed();
    void'($urandom(seed));
    rst_n           = 1'b0;
    mr_cmd_valid    = 1'b0;
    mr_cmd          = '0;
    answer_pressure = '0;
    walk_pressure   = 1'b0;
    table_cursor    = 0;
    frame_cursor    = 0;
    va_cursor       = 64'h0000_0000_1000_0000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // One 64-byte region per key, key indices in order, as in the small-Write
    // target. After one pass every translation must stay in the cache.
    for (int unsigned index = 0; index < ResidentKeys; index++) begin
      register(make_key(index, PAGE_4K, 64, 1'b0));
    end
    for (int pass = 0; pass < Passes; pass++) begin
      if (pass == 1) begin
        walks_before = longint'(counters[0]);
        pass_start   = cycle;
      end
      for (int unsigned index = 0; index < ResidentKeys; index++) begin
        nr_xlat_req_t request;
        request      = good_request(index, 64);
        request.slot = nr_slot_t'(index);
        pending[XLAT_GATHER].push_back(request);
      end
      wait_answers($sformatf("resident pass %0d", pass));
    end
    rate = real'(cycle - pass_start) / real'((Passes - 1) * ResidentKeys);
    $display(
        "[mpt] resident: %0d page-table reads after the first pass, %0.2f cycles a translation",
        longint'(counters[0]) - walks_before, rate);
    if (longint'(counters[0]) != walks_before) begin
      fail($sformatf(
           "resident: %0d page-table reads after the first pass",
           longint'(counters[0]) - walks_before
           ));
    end

    // Misses of one in-order client on different lines must overlap
    for (int unsigned index = ColdBase; index < ColdBase + ColdKeys; index++) begin
      register(make_key(index, PAGE_4K, 64, 1'b0));
    end
    walks_peak = 0;
    for (int unsigned index = ColdBase; index < ColdBase + ColdKeys; index++) begin
      nr_xlat_req_t request;
      request      = good_request(index, 64);
      request.slot = nr_slot_t'(index);
      pending[XLAT_GATHER].push_back(request);
    end
    pass_start = cycle;
    wait_answers("cold misses");
    $display(
        "[mpt] cold: %0d misses answered in %0d cycles, %0d page-table reads in flight at most",
        ColdKeys, cycle - pass_start, walks_peak);
    if (walks_peak < ColdKeys / 2) begin
      fail($sformatf("cold: at most %0d page-table reads in flight", walks_peak));
    end

    // Random requests of every client over regions of every page size, with
    // answer and page-table back-pressure
    for (int unsigned index = RandomBase; index < RandomBase + RandomKeys; index++) begin
      nr_page_size_e   size;
      longint unsigned length;
      size   = chance(70) ? PAGE_4K : (chance(50) ? PAGE_2M : PAGE_1G);
      length = longint'($urandom_range(1, 40000));
      register(make_key(index, size, length, chance(20)));
    end
    answer_pressure = '1;
    walk_pressure   = 1'b1;
    for (int unsigned count = 0; count < RandomRequests; count++) begin
      int unsigned  client;
      nr_xlat_req_t request;
      client  = $urandom_range(0, NUM_XLAT - 1);
      request = random_request(client);
      if (ClientOrder[client] == PER_TAG) begin
        int tag;
        tag = take_tag();
        while (tag < 0) begin
          @(posedge clk);
          tag = take_tag();
        end
        request.tag = nr_tag_t'(tag);
      end else begin
        request.tag = nr_tag_t'($urandom);
      end
      pending[client].push_back(request);
      if (chance(30)) @(posedge clk);
      while (pending[client].size() > 8) @(posedge clk);
    end
    wait_answers("random");
    $display("[mpt] random: %0d requests, %0d answers, %0d page-table reads", RandomRequests,
             pieces_seen, counters[0]);

    foreach (expected[queue]) begin
      if (expected[queue].size() != 0) begin
        fail($sformatf("queue %0d: %0d answers never came", queue, expected[queue].size()));
      end
    end
    nr_unit_pkg::finish("nr_mpt_tb", errors);
  end

endmodule
