// =============================================================================
// nr_dma_rd.sv
// DMA read arbitration, 4 KB split and AR issue
// =============================================================================

module nr_dma_rd
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg         = NR_CFG_DEFAULT,
    parameter type         rd_req_t    = nr_dma_rd_req_t,
    parameter int unsigned ReadIds     = Cfg.axi_ids - 1,
    parameter int unsigned CountWidth  = 11,
    parameter int unsigned ClientWidth = 4,
    parameter int unsigned PaceBeats   = 65
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic    [NUM_DMA_RD-1:0] rd_req_valid,
    output logic    [NUM_DMA_RD-1:0] rd_req_ready,
    input  rd_req_t [NUM_DMA_RD-1:0] rd_req,

    // Room in the reorder buffer and its queues, and the beats each client
    // waits to place
    input  logic [NUM_DMA_RD-1:0][CountWidth-1:0] room,
    output logic [NUM_DMA_RD-1:0]                 need_valid,
    output logic [NUM_DMA_RD-1:0][           6:0] need_beats,
    input  logic [NUM_DMA_RD-1:0]                 desc_room,
    input  logic [   ReadIds-1:0]                 id_room,

    // Payload reads held while a restart waits for its first read
    input logic payload_hold,

    // Allocation of one read
    output logic                      alloc_valid,
    output logic    [ClientWidth-1:0] alloc_client,
    output logic    [   AXI_ID_W-1:0] alloc_id,
    output logic    [            6:0] alloc_host_beats,
    output logic                      alloc_split,
    output logic    [            5:0] alloc_offset,
    output logic    [            6:0] alloc_out_beats,
    output logic    [            5:0] alloc_last_bytes,
    output nr_tag_t                   alloc_tag,

    // AXI4 read address
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready
);

  // FIFO levels are left open where credits or ready already bound a queue.
  // verilator lint_off PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // ID assignment
  // ---------------------------------------------------------------------------

  // Each client owns a run of read IDs in proportion to the reads it keeps in
  // flight. The weights give the shipped split of 63 IDs, and a smaller ID
  // space keeps one ID per client and shares out the rest.
  localparam int unsigned WeightTotal = 63;
  localparam int unsigned PointerWidth = 5;

  function automatic int unsigned id_weight(int unsigned client);
    case (client)
      DMA_RD_CTX:     return 2;
      DMA_RD_CMD:     return 1;
      DMA_RD_MPT:     return 3;
      DMA_RD_WQE:     return 22;
      DMA_RD_GATHER:  return 22;
      DMA_RD_RESTART: return 3;
      DMA_RD_RWQE:    return 3;
      DMA_RD_RDAT:    return 6;
      default:        return 1;
    endcase
  endfunction

  function automatic int unsigned id_count(int unsigned client);
    return 1 + ((id_weight(client) - 1) * (ReadIds - NUM_DMA_RD)) / (WeightTotal - NUM_DMA_RD);
  endfunction

  function automatic int unsigned id_base(int unsigned client);
    int unsigned base = 0;
    for (int unsigned other = 0; other < client; other++) begin
      base += id_count(other);
    end
    return base;
  endfunction

  if (ReadIds < NUM_DMA_RD || ReadIds > 63) begin : g_bad_ids
    $error("nr_dma_rd needs one read ID per client and at most 63");
  end

  if (PaceBeats < 65) begin : g_bad_pace
    $error("nr_dma_rd pacing must admit a 65-beat read with nothing ahead");
  end

  // ---------------------------------------------------------------------------
  // Request shaping
  // ---------------------------------------------------------------------------

  typedef struct packed {
    nr_addr_t   addr;
    nr_addr_t   next_page;
    logic [6:0] host_beats;
    logic [6:0] first_beats;
    logic       split;
    logic [6:0] out_beats;
    logic [5:0] last_bytes;
    nr_tag_t    tag;
  } job_t;

  job_t [NUM_DMA_RD-1:0] job_in;
  job_t [NUM_DMA_RD-1:0] job;
  logic [NUM_DMA_RD-1:0] job_valid;
  logic [NUM_DMA_RD-1:0] job_take;

  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_client
    // Only the beat count of the span is used
    // verilator lint_off UNUSEDSIGNAL
    logic [13:0] span;
    // verilator lint_on UNUSEDSIGNAL
    logic [ 6:0] to_page_end;

    // Beats on the bus, beats to the client and the 4 KB split
    always_comb begin
      span                       = 14'(rd_req[client].addr[5:0]) + 14'(rd_req[client].len) + 14'd63;
      to_page_end                = 7'd64 - 7'(rd_req[client].addr[11:6]);
      job_in[client].addr        = rd_req[client].addr;
      job_in[client].next_page   = {rd_req[client].addr[ADDR_W-1:12] + 1'b1, 12'h000};
      job_in[client].host_beats  = span[12:6];
      job_in[client].split       = span[12:6] > to_page_end;
      job_in[client].first_beats = job_in[client].split ? to_page_end : span[12:6];
      job_in[client].out_beats   = 7'((14'(rd_req[client].len) + 14'd63) >> 6);
      job_in[client].last_bytes  = rd_req[client].len[5:0];
      job_in[client].tag         = rd_req[client].tag;
    end

    nr_skid #(
        .T(job_t)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_req_valid[client]),
        .in_ready (rd_req_ready[client]),
        .in_data  (job_in[client]),
        .out_valid(job_valid[client]),
        .out_ready(job_take[client]),
        .out_data (job[client])
    );
  end

  // ---------------------------------------------------------------------------
  // Read pacing
  // ---------------------------------------------------------------------------

  // R returns one beat a cycle, so payload reads admitted faster than that
  // only queue at the host, and a restart read behind them waits for all of
  // their beats. The backlog counts the beats admitted and not yet due on a
  // schedule of one beat a cycle. A GATHER read is admitted only while it
  // leaves the backlog at most PaceBeats, one read of 4 KB at any alignment.
  // GATHER and RDAT both wait while a restart waits for its first read.
  // Other reads add to the backlog and are never held.
  localparam logic [NUM_DMA_RD-1:0] PacedClients = NUM_DMA_RD'(1 << DMA_RD_GATHER);
  localparam logic [NUM_DMA_RD-1:0] HeldClients = NUM_DMA_RD'((1 << DMA_RD_GATHER) |
                                                              (1 << DMA_RD_RDAT));

  logic [CountWidth-1:0] backlog_q;
  logic [CountWidth-1:0] backlog_drained;
  logic [CountWidth-1:0] backlog_added;
  logic [NUM_DMA_RD-1:0] pace_open;

  always_comb begin
    backlog_drained = (backlog_q == '0) ? '0 : backlog_q - 1'b1;
    backlog_added   = alloc_valid ? CountWidth'(alloc_host_beats) : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_drained + backlog_added;
    end
  end

  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      pace_open[client] = (!PacedClients[client] ||
                           backlog_q <= CountWidth'(PaceBeats - 32'(job[client].host_beats))) &&
          !(HeldClients[client] && payload_hold);
    end
  end

  // ---------------------------------------------------------------------------
  // Eligibility
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    nr_addr_t            first_addr;
    logic [7:0]          first_len;
    logic                split;
    nr_addr_t            second_addr;
    logic [7:0]          second_len;
  } ar_entry_t;

  logic      [ NUM_DMA_RD-1:0]                   eligible;
  logic      [ NUM_DMA_RD-1:0][PointerWidth-1:0] id_pointer_q;
  logic      [ NUM_DMA_RD-1:0][    AXI_ID_W-1:0] client_id;
  logic      [ NUM_DMA_RD-1:0][PointerWidth-1:0] id_last;
  logic      [ NUM_DMA_RD-1:0]                   rr_request;
  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic      [ NUM_DMA_RD-1:0]                   rr_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic      [ClientWidth-1:0]                   rr_index;
  logic                                          restart_pick;
  logic                                          grant_valid;
  logic      [ClientWidth-1:0]                   grant_client;
  logic                                          ar_push_ready;
  ar_entry_t                                     ar_push;
  ar_entry_t                                     ar_head;
  logic                                          ar_head_valid;
  logic                                          ar_pop;
  logic                                          second_part_q;

  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      need_valid[client] = job_valid[client];
      need_beats[client] = job[client].host_beats;
      client_id[client] = AXI_ID_W'(id_base(client)) + AXI_ID_W'(id_pointer_q[client]);
      eligible[client] = job_valid[client] && desc_room[client] && id_room[client_id[client]] &&
          (CountWidth'(job[client].host_beats) <= room[client]) && ar_push_ready &&
          pace_open[client];
    end
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  // Restart reads go first and have their own IDs and buffer reserve, so
  // they never queue behind ordinary gathers.
  always_comb begin
    rr_request                 = eligible;
    rr_request[DMA_RD_RESTART] = 1'b0;
  end

  nr_rr_arb #(
      .Width(NUM_DMA_RD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rr_request),
      .advance    (grant_valid && !restart_pick),
      .grant      (rr_grant),
      .grant_index(rr_index)
  );

  assign restart_pick = eligible[DMA_RD_RESTART];
  assign grant_valid  = restart_pick || (rr_request != '0);
  assign grant_client = restart_pick ? ClientWidth'(DMA_RD_RESTART) : rr_index;

  always_comb begin
    job_take = '0;
    if (grant_valid) begin
      job_take[grant_client] = 1'b1;
    end
  end

  // Last ID of each client, fixed at elaboration
  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_id_last
    assign id_last[client] = PointerWidth'(id_count(client) - 1);
  end

  // Restart reads stay on one ID until it is full. The host returns the
  // reads of one ID in order, so the first packet of a walk is never
  // overtaken by the next one on R.
  logic restart_id_full;

  assign restart_id_full = !id_room[client_id[DMA_RD_RESTART]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_pointer_q <= '0;
    end else begin
      if (grant_valid && !restart_pick) begin
        id_pointer_q[grant_client] <= (id_pointer_q[grant_client] == id_last[grant_client]) ? '0 :
            id_pointer_q[grant_client] + 1'b1;
      end
      if (restart_id_full) begin
        id_pointer_q[DMA_RD_RESTART] <=
            (id_pointer_q[DMA_RD_RESTART] == id_last[DMA_RD_RESTART]) ? '0 :
            id_pointer_q[DMA_RD_RESTART] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  always_comb begin
    job_t granted;
    granted             = job[grant_client];
    alloc_valid         = grant_valid;
    alloc_client        = grant_client;
    alloc_id            = client_id[grant_client];
    alloc_host_beats    = granted.host_beats;
    alloc_split         = granted.split;
    alloc_offset        = granted.addr[5:0];
    alloc_out_beats     = granted.out_beats;
    alloc_last_bytes    = granted.last_bytes;
    alloc_tag           = granted.tag;

    ar_push.id          = client_id[grant_client];
    ar_push.first_addr  = {granted.addr[ADDR_W-1:6], 6'h00};
    ar_push.first_len   = 8'(granted.first_beats - 1'b1);
    ar_push.split       = granted.split;
    ar_push.second_addr = granted.next_page;
    ar_push.second_len  = 8'(granted.host_beats - granted.first_beats - 1'b1);
  end

  // ---------------------------------------------------------------------------
  // AR channel
  // ---------------------------------------------------------------------------

  nr_fifo #(
      .T    (ar_entry_t),
      .Depth(4)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid),
      .push_ready(ar_push_ready),
      .push_data (ar_push),
      .pop_valid (ar_head_valid),
      .pop_ready (ar_pop),
      .pop_data  (ar_head),
      .count     ()
  );

  // A read across a 4 KB boundary goes out as two bursts on one ID, so its
  // beats still return in order.
  assign ar_pop = m_axi_arvalid && m_axi_arready && (!ar_head.split || second_part_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_part_q <= 1'b0;
    end else if (m_axi_arvalid && m_axi_arready) begin
      second_part_q <= ar_head.split && !second_part_q;
    end
  end

  assign m_axi_arvalid = ar_head_valid;
  assign m_axi_arid    = ar_head.id;
  assign m_axi_araddr  = second_part_q ? ar_head.second_addr : ar_head.first_addr;
  assign m_axi_arlen   = second_part_q ? ar_head.second_len : ar_head.first_len;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_check
    request_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] |-> rd_req[client].len != '0 && rd_req[client].len <= 13'd4096)
    else $error("nr_dma_rd client %0d read length out of range", client);

    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_req_valid[client] && !rd_req_ready[client] |=> rd_req_valid[client] && $stable(
        rd_req[client]
    ))
    else $error("nr_dma_rd client %0d request changed before acceptance", client);
  end

  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else $error("nr_dma_rd AR changed before acceptance");

  ar_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> 32'(m_axi_araddr[11:6]) + 32'(m_axi_arlen) < 64)
  else $error("nr_dma_rd burst crosses 4 KB");

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(job_take))
  else $error("nr_dma_rd more than one read granted");

  // Every beat of the backlog is still in the reorder buffer, because R
  // cannot return it earlier than the schedule does
  backlog_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(backlog_q) <= Cfg.rob_bytes / (DATA_W / 8))
  else $error("nr_dma_rd read backlog past the reorder buffer");

  paced_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      (job_take & PacedClients) != '0 |-> 32'(backlog_q) + 32'(alloc_host_beats) <= PaceBeats)
  else $error("nr_dma_rd payload read admitted past the pacing backlog");

  held_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      payload_hold |-> (job_take & HeldClients) == '0)
  else $error("nr_dma_rd payload read admitted during a restart hold");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
