// =============================================================================
// nr_dma_read_check.sv
// nr_dma read clients against a reordering AXI slave
// =============================================================================

module nr_dma_read_check
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg         = NR_CFG_DEFAULT,
    parameter string       Name        = "shipped",
    parameter int unsigned Latency     = 480,
    parameter int unsigned Jitter      = 40,
    parameter int unsigned RunCycles   = 60000,
    parameter int unsigned StallStart  = 20000,
    parameter int unsigned StallCycles = 20000,
    parameter int unsigned DrainCycles = 30000,
    parameter int unsigned BurstReads  = 32
) (
    input  logic        clk,
    input  int unsigned seed,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned ReadIds = Cfg.axi_ids - 1;
  localparam int unsigned StallClient = DMA_RD_WQE;

  // ---------------------------------------------------------------------------
  // Memory pattern
  // ---------------------------------------------------------------------------

  function automatic logic [7:0] pattern_byte(logic [63:0] address);
    logic [63:0] word;
    word = (address >> 3) * 64'h9e37_79b9_7f4a_7c15 ^ 64'h0123_4567_89ab_cdef;
    return word[8*address[2:0]+:8];
  endfunction

  function automatic nr_data_t pattern_beat(logic [63:0] address);
    nr_data_t data;
    for (int unsigned lane = 0; lane < DATA_W / 8; lane++) begin
      data[8*lane+:8] = pattern_byte(address + 64'(lane));
    end
    return data;
  endfunction

  // Largest read of each client, in bytes at any alignment
  function automatic int unsigned max_len(int unsigned client);
    case (client)
      DMA_RD_CTX:                                 return 256;
      DMA_RD_CMD, DMA_RD_MPT:                     return 64;
      DMA_RD_WQE, DMA_RD_RWQE:                    return 512;
      DMA_RD_GATHER, DMA_RD_RESTART, DMA_RD_RDAT: return 4096;
      default:                                    return 256;
    endcase
  endfunction

  // Translation client of the reads that carry translated addresses
  function automatic int xlat_client(int unsigned client);
    case (client)
      DMA_RD_GATHER:  return XLAT_GATHER;
      DMA_RD_RESTART: return XLAT_RESTART;
      DMA_RD_RDAT:    return XLAT_RDAT;
      default:        return -1;
    endcase
  endfunction

  // Chance per mille that an idle client starts a read
  function automatic int unsigned issue_per_mille(int unsigned client);
    case (client)
      DMA_RD_GATHER, DMA_RD_RDAT, DMA_RD_WQE: return 900;
      DMA_RD_RESTART:                         return 5;
      default:                                return 150;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                                          rst_n;
  logic            [ NUM_DMA_RD-1:0]             rd_req_valid;
  logic            [ NUM_DMA_RD-1:0]             rd_req_ready;
  nr_dma_rd_req_t  [ NUM_DMA_RD-1:0]             rd_req;
  logic            [ NUM_DMA_RD-1:0]             rd_data_valid;
  logic            [ NUM_DMA_RD-1:0]             rd_data_ready;
  nr_dma_rd_data_t [ NUM_DMA_RD-1:0]             rd_data;
  logic            [   AXI_ID_W-1:0]             arid;
  logic            [     ADDR_W-1:0]             araddr;
  logic            [            7:0]             arlen;
  logic                                          arvalid;
  logic                                          arready;
  logic            [   AXI_ID_W-1:0]             rid;
  logic            [     DATA_W-1:0]             rdata;
  logic                                          rlast;
  logic                                          rvalid;
  logic                                          rready;
  logic            [CNT_DMA_NUM-1:0][STAT_W-1:0] counters;
  logic            [   NUM_XLAT-1:0]             xlat_answer;
  logic            [     PLEN_W-1:0]             xlat_answer_len;
  logic                                          payload_hold;

  // The write side, atomics and the epoch outputs are not exercised here
  // verilator lint_off PINCONNECTEMPTY
  nr_dma #(
      .Cfg(Cfg)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .rd_data_valid    (rd_data_valid),
      .rd_data_ready    (rd_data_ready),
      .rd_data          (rd_data),
      .payload_hold     (payload_hold),
      .wr_req_valid     ('0),
      .wr_req_ready     (),
      .wr_req           ('0),
      .wr_data_valid    ('0),
      .wr_data_ready    (),
      .wr_data          ('0),
      .wr_done_valid    (),
      .wr_done          (),
      .wr_read_valid    (),
      .wr_read_tag      (),
      .atomic_req_valid (1'b0),
      .atomic_req_ready (),
      .atomic_req       ('0),
      .atomic_rsp_valid (),
      .atomic_rsp_ready (1'b1),
      .atomic_rsp       (),
      .rxb_rd_req_valid (),
      .rxb_rd_req_ready (1'b0),
      .rxb_rd_req       (),
      .rxb_rd_data_valid(1'b0),
      .rxb_rd_data_ready(),
      .rxb_rd_data      ('0),
      .m_axi_awid       (),
      .m_axi_awaddr     (),
      .m_axi_awlen      (),
      .m_axi_awsize     (),
      .m_axi_awburst    (),
      .m_axi_awatop     (),
      .m_axi_awvalid    (),
      .m_axi_awready    (1'b0),
      .m_axi_wdata      (),
      .m_axi_wstrb      (),
      .m_axi_wlast      (),
      .m_axi_wvalid     (),
      .m_axi_wready     (1'b0),
      .m_axi_bid        ('0),
      .m_axi_bresp      ('0),
      .m_axi_bvalid     (1'b0),
      .m_axi_bready     (),
      .m_axi_arid       (arid),
      .m_axi_araddr     (araddr),
      .m_axi_arlen      (arlen),
      .m_axi_arsize     (),
      .m_axi_arburst    (),
      .m_axi_arvalid    (arvalid),
      .m_axi_arready    (arready),
      .m_axi_rid        (rid),
      .m_axi_rdata      (rdata),
      .m_axi_rresp      (2'b00),
      .m_axi_rlast      (rlast),
      .m_axi_rvalid     (rvalid),
      .m_axi_rready     (rready),
      .epoch            (1'b0),
      .xlat_answer      (xlat_answer),
      .xlat_answer_len  (xlat_answer_len),
      .xlat_release     ('0),
      .epoch_busy       (),
      .counters         (counters)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // AXI slave
  // ---------------------------------------------------------------------------

  // Bursts of one ID return in order. Among the IDs whose oldest burst is
  // due, each beat goes to one picked at random, so bursts interleave.
  typedef struct {
    logic [63:0]     address;
    int unsigned     beats;
    int unsigned     sent;
    longint unsigned due;
  } burst_t;

  burst_t          bursts     [ReadIds][$];
  longint unsigned cycle;
  int unsigned     ar_count;
  int unsigned     beat_count;
  int              current_id;

  task automatic fail(string message);
    nr_unit_pkg::count_error(errors, 20, Name, cycle, message);
  endtask

  always @(posedge clk) begin
    int eligible[$];
    int pick;
    if (!rst_n) begin
      arready    <= 1'b0;
      rvalid     <= 1'b0;
      current_id <= -1;
    end else begin
      if (arvalid && arready) begin
        burst_t burst;
        burst.address = {araddr[63:6], 6'h00};
        burst.beats   = int'(arlen) + 1;
        burst.sent    = 0;
        burst.due     = cycle + Latency + $urandom_range(Jitter, 0);
        bursts[arid].push_back(burst);
        ar_count++;
      end
      arready <= ($urandom_range(99, 0) < 90);

      if (bursting && !burst_returned && arvalid && arready) burst_ar++;
      if (bursting && rvalid && rready) burst_returned = 1'b1;
      if (rvalid && rready) begin
        bursts[rid][0].sent++;
        if (bursts[rid][0].sent == bursts[rid][0].beats) void'(bursts[rid].pop_front());
        beat_count++;
      end
      if (!rvalid || rready) begin
        eligible = {};
        for (int id = 0; id < int'(ReadIds); id++) begin
          if (bursts[id].size() != 0 && bursts[id][0].due <= cycle) eligible.push_back(id);
        end
        rvalid <= 1'b0;
        if (eligible.size() != 0 && $urandom_range(99, 0) < 95) begin
          pick = eligible[$urandom_range(eligible.size()-1, 0)];
          foreach (eligible[i]) begin
            if (eligible[i] == current_id && $urandom_range(99, 0) < 70) pick = current_id;
          end
          current_id <= pick;
          rvalid     <= 1'b1;
          rid        <= AXI_ID_W'(pick);
          rdata      <= pattern_beat(bursts[pick][0].address + 64'(64 * bursts[pick][0].sent));
          rlast      <= (bursts[pick][0].sent + 1 == bursts[pick][0].beats);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Clients
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [63:0] address;
    int unsigned len;
    nr_tag_t     tag;
  } read_t;

  read_t       expected [NUM_DMA_RD] [$];
  nr_tag_t     next_tag [NUM_DMA_RD];
  int unsigned issued   [NUM_DMA_RD];
  int unsigned finished [NUM_DMA_RD];
  int unsigned in_stall [NUM_DMA_RD];
  int unsigned beat     [NUM_DMA_RD];
  logic        issuing;
  logic        stalling;
  logic        bursting;
  int unsigned burst_issued;
  int unsigned burst_ar;
  logic        burst_returned;

  assign issuing  = cycle < RunCycles;
  assign stalling = cycle >= StallStart && cycle < StallStart + StallCycles;

  // Restart holds of payload reads: now and then a hold of 1 to 64 cycles,
  // as nr_req raises one from a restart to its first read
  int unsigned hold_left;
  int unsigned hold_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      payload_hold <= 1'b0;
      hold_left   = 0;
      hold_cycles = 0;
    end else begin
      if (hold_left != 0) begin
        hold_left--;
        hold_cycles++;
      end else if (issuing && $urandom_range(999, 0) < 3) begin
        hold_left = $urandom_range(64, 1);
      end
      payload_hold <= hold_left != 0;
    end
  end

  // A translated read is answered in the cycle it is presented, one answer
  // per cycle as nr_mpt gives them
  always @(posedge clk) begin
    logic answered;
    answered = 1'b0;
    xlat_answer <= '0;
    if (!rst_n) begin
      rd_req_valid    <= '0;
      rd_req          <= '0;
      rd_data_ready   <= '0;
      xlat_answer_len <= '0;
    end else begin
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          read_t read;
          read.address = rd_req[client].addr;
          read.len     = int'(rd_req[client].len);
          read.tag     = rd_req[client].tag;
          expected[client].push_back(read);
          issued[client]++;
        end
        if (!rd_req_valid[client] || rd_req_ready[client]) begin
          rd_req_valid[client] <= 1'b0;
          if (bursting && client == DMA_RD_RESTART && burst_issued < BurstReads) begin
            xlat_answer[XLAT_RESTART] <= 1'b1;
            xlat_answer_len <= PLEN_W'(256);
            rd_req_valid[client] <= 1'b1;
            rd_req[client].addr <= {44'h0, 8'(client), 12'h0} + 64'(256 * burst_issued);
            rd_req[client].len <= PLEN_W'(256);
            rd_req[client].epoch <= 1'b0;
            rd_req[client].tag <= next_tag[client];
            next_tag[client] <= next_tag[client] + 1'b1;
            burst_issued++;
          end else if (issuing && !(answered && xlat_client(
                  client
              ) >= 0) && $urandom_range(
                  999, 0
              ) < issue_per_mille(
                  client
              )) begin
            int unsigned len;
            len = $urandom_range(99, 0) < 60 ? max_len(client) - $urandom_range(63, 0) :
                $urandom_range(max_len(client), 1);
            if (xlat_client(client) >= 0) begin
              answered = 1'b1;
              xlat_answer[xlat_client(client)] <= 1'b1;
              xlat_answer_len <= PLEN_W'(len);
            end
            rd_req_valid[client] <= 1'b1;
            rd_req[client].addr <= {44'h0, 8'(client), 6'h0, 6'h0} + 64'($urandom_range(
                (1 << 20) - 1, 0
            ));
            rd_req[client].len <= PLEN_W'(len);
            rd_req[client].epoch <= 1'b0;
            rd_req[client].tag <= next_tag[client];
            next_tag[client] <= next_tag[client] + 1'b1;
          end
        end
        rd_data_ready[client] <= !(stalling && client == StallClient) && (bursting || $urandom_range(
            99, 0
        ) < 80);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        if (rd_data_valid[client] && rd_data_ready[client]) begin
          if (expected[client].size() == 0) begin
            fail($sformatf("client %0d: beat with no read outstanding", client));
          end else begin
            read_t       read;
            nr_data_t    want;
            int unsigned beats;
            int unsigned offset;
            read  = expected[client][0];
            beats = (read.len + 63) / 64;
            want  = '0;
            for (int unsigned lane = 0; lane < DATA_W / 8; lane++) begin
              offset = 64 * beat[client] + lane;
              if (offset < read.len) want[8*lane+:8] = pattern_byte(read.address + 64'(offset));
            end
            if (rd_data[client].data !== want || rd_data[client].tag !== read.tag ||
                rd_data[client].last !== (beat[client] + 1 == beats) || rd_data[client].error) begin
              fail($sformatf(
                   "client %0d: read at %h len %0d tag %0d beat %0d differs",
                   client,
                   read.address,
                   read.len,
                   read.tag,
                   beat[client]
                   ));
            end
            if (beat[client] + 1 == beats) begin
              void'(expected[client].pop_front());
              beat[client] = 0;
              finished[client]++;
              if (stalling) in_stall[client]++;
            end else begin
              beat[client]++;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  // Every client but the stopped one must finish reads while its data sits
  // unread. GATHER and RDAT take turns on their shared reserve, one turn per
  // host read latency or so, which sets their floor.
  function automatic int unsigned stall_minimum(int unsigned client);
    case (client)
      StallClient:                return 0;
      DMA_RD_RESTART:             return 1;
      DMA_RD_GATHER, DMA_RD_RDAT: return 10;
      default:                    return 20;
    endcase
  endfunction

  initial begin
    done     = 1'b0;
    errors   = 0;
    bursting = 1'b0;
    cycle  = 0;
    rst_n  = 1'b0;
    void'($urandom(seed));
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      next_tag[client] = '0;
      issued[client]   = 0;
      finished[client] = 0;
      in_stall[client] = 0;
      beat[client]     = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (cycle < RunCycles + DrainCycles) begin
      @(posedge clk);
      cycle++;
    end
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      $display("[%s] client %0d: %0d reads issued, %0d finished, %0d while client %0d stopped",
               Name, client, issued[client], finished[client], in_stall[client], StallClient);
      if (expected[client].size() != 0) begin
        fail($sformatf("client %0d: %0d reads never finished", client, expected[client].size()));
      end
      if (in_stall[client] < stall_minimum(client)) begin
        fail($sformatf(
             "client %0d: %0d reads while client %0d stopped, under %0d",
             client,
             in_stall[client],
             StallClient,
             stall_minimum(
                 client
             )
             ));
      end
    end

    // Restart burst: with every other client idle, the restart client issues
    // BurstReads reads of 256 bytes at once, and all of them must be on AR
    // before the first of them returns.
    burst_issued   = 0;
    burst_ar       = 0;
    burst_returned = 1'b0;
    bursting       = 1'b1;
    repeat (Latency + Jitter + 2000) begin
      @(posedge clk);
      cycle++;
    end
    $display("[%s] restart burst: %0d of %0d reads on AR before the first returned", Name,
             burst_ar, BurstReads);
    if (burst_issued != BurstReads || burst_ar < BurstReads) begin
      fail($sformatf("restart burst: %0d of %0d reads on AR before the first returned", burst_ar,
                     BurstReads));
    end
    if (expected[DMA_RD_RESTART].size() != 0) begin
      fail($sformatf("restart burst: %0d reads never finished", expected[DMA_RD_RESTART].size()));
    end
    bursting = 1'b0;

    if (counters[2] != STAT_W'(ar_count)) begin
      fail($sformatf("AR counter %0d, slave saw %0d", counters[2], ar_count));
    end
    $display("[%s] %0d AR bursts, %0d R beats, payload reads held %0d cycles, %0d errors", Name,
             ar_count, beat_count, hold_cycles, errors);
    done = 1'b1;
  end

endmodule
