// =============================================================================
// nr_dma_wr.sv
// DMA writes, atomics and write completions
// =============================================================================

module nr_dma_wr
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg          = NR_CFG_DEFAULT,
    parameter type     wr_req_t     = nr_dma_wr_req_t,
    parameter type     wr_data_t    = nr_dma_wr_data_t,
    parameter type     wr_done_t    = nr_dma_wr_done_t,
    parameter type     atomic_req_t = nr_dma_atomic_req_t,
    parameter type     atomic_rsp_t = nr_dma_atomic_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Write clients
    input  logic     [NUM_DMA_WR-1:0] wr_req_valid,
    output logic     [NUM_DMA_WR-1:0] wr_req_ready,
    input  wr_req_t  [NUM_DMA_WR-1:0] wr_req,
    input  logic     [NUM_DMA_WR-1:0] wr_data_valid,
    output logic     [NUM_DMA_WR-1:0] wr_data_ready,
    input  wr_data_t [NUM_DMA_WR-1:0] wr_data,
    output logic     [NUM_DMA_WR-1:0] wr_done_valid,
    output wr_done_t [NUM_DMA_WR-1:0] wr_done,
    output logic     [NUM_DMA_WR-1:0] wr_read_valid,
    output nr_tag_t  [NUM_DMA_WR-1:0] wr_read_tag,

    // Atomics and their read data
    input  logic        atomic_req_valid,
    output logic        atomic_req_ready,
    input  atomic_req_t atomic_req,
    output logic        atomic_rsp_valid,
    input  logic        atomic_rsp_ready,
    output atomic_rsp_t atomic_rsp,
    input  logic        atomic_r_valid,
    input  nr_data_t    atomic_r_data,
    input  logic        atomic_r_error,

    // RX buffer source
    output logic         rxb_rd_req_valid,
    input  logic         rxb_rd_req_ready,
    output nr_rxb_span_t rxb_rd_req,
    input  logic         rxb_rd_data_valid,
    output logic         rxb_rd_data_ready,
    // Beats are counted, so the RX buffer's last flag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  nr_beat_t     rxb_rd_data,
    // verilator lint_on UNUSEDSIGNAL

    // AXI4 write channels
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic [         5:0] m_axi_awatop,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  DATA_W-1:0] m_axi_wdata,
    output logic [ BYTES_W-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    output logic write_error
);

  // FIFO levels are left open where credits or the tag queue bound a queue.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned Requesters = NUM_DMA_WR + 1;
  localparam int unsigned AtomicPort = NUM_DMA_WR;
  localparam int unsigned IndexWidth = $clog2(Requesters);
  localparam logic [AXI_ID_W-1:0] AtomicId = AXI_ID_W'(Cfg.axi_ids - 1);
  localparam int unsigned WriteCredits = 5;
  localparam logic [5:0] AtopCompare = 6'b110001;
  localparam logic [5:0] AtopLoadAdd = 6'b100000;

  if (Cfg.axi_ids <= NUM_DMA_WR) begin : g_bad_ids
    $error("nr_dma_wr needs a write ID per client and one for atomics");
  end

  // ---------------------------------------------------------------------------
  // Request shaping
  // ---------------------------------------------------------------------------

  // A job turns source beats (client data or RX buffer beats) into bus
  // beats. Output byte i of a bus beat is byte (i + shift) of the previous
  // and current source beats. With lead set the destination sits further
  // into its beat than the source, so the first bus beat is built from a
  // zero beat and source beat 0.
  typedef struct packed {
    nr_addr_t              addr;
    nr_addr_t              next_page;
    logic                  atomic;
    logic                  from_rxb;
    logic [RXB_ADDR_W-1:0] rxb_addr;
    logic [PLEN_W-1:0]     len;
    nr_tag_t               tag;
    logic                  lead;
    logic [5:0]            shift;
    logic [6:0]            source_beats;
    logic [6:0]            bus_beats;
    logic [6:0]            first_beats;
    logic                  split;
    logic [5:0]            source_first_lane;
    logic [5:0]            source_last_end;
    logic [5:0]            atop;
    logic [2:0]            size;
    nr_data_t              atomic_data;
    nr_keep_t              atomic_strb;
  } job_t;

  job_t [Requesters-1:0] job_in;
  job_t [Requesters-1:0] job;
  logic [Requesters-1:0] job_valid;
  logic [Requesters-1:0] job_take;
  logic [Requesters-1:0] request_valid;
  logic [Requesters-1:0] request_ready;

  // The epoch of a request is counted in nr_dma_epoch, not here
  // verilator lint_off UNUSEDSIGNAL
  function automatic job_t shape_write(wr_req_t request);
  // verilator lint_on UNUSEDSIGNAL
    job_t        shaped;
    // Only the beat counts of the spans are used
    // verilator lint_off UNUSEDSIGNAL
    logic [13:0] bus_span;
    logic [13:0] source_span;
    // verilator lint_on UNUSEDSIGNAL
    logic [ 6:0] to_page_end;
    logic [ 5:0] source_lane;
    logic [ 6:0] distance;
    shaped                   = '0;
    source_lane              = request.from_rxb ? request.rxb_addr[5:0] : 6'd0;
    bus_span                 = 14'(request.addr[5:0]) + 14'(request.len) + 14'd63;
    source_span              = 14'(source_lane) + 14'(request.len) + 14'd63;
    to_page_end              = 7'd64 - 7'(request.addr[11:6]);
    distance                 = 7'(request.addr[5:0]) - 7'(source_lane);
    shaped.addr              = request.addr;
    shaped.next_page         = {request.addr[ADDR_W-1:12] + 1'b1, 12'h000};
    shaped.from_rxb          = request.from_rxb;
    shaped.rxb_addr          = request.rxb_addr;
    shaped.len               = request.len;
    shaped.tag               = request.tag;
    shaped.lead              = !distance[6] && (distance != '0);
    shaped.shift             = 6'(7'd0 - distance);
    shaped.source_beats      = source_span[12:6];
    shaped.bus_beats         = bus_span[12:6];
    shaped.split             = bus_span[12:6] > to_page_end;
    shaped.first_beats       = shaped.split ? to_page_end : bus_span[12:6];
    shaped.source_first_lane = source_lane;
    shaped.source_last_end   = 6'(source_lane + 6'(request.len));
    shaped.size              = 3'd6;
    return shaped;
  endfunction

  // Atomics follow the AXI5 placement: the operand sits in the lanes of its
  // address, and for AtomicCompare the swap value takes the other half of the
  // 16-byte window.
  // verilator lint_off UNUSEDSIGNAL
  function automatic job_t shape_atomic(atomic_req_t request);
  // verilator lint_on UNUSEDSIGNAL
    job_t       shaped;
    logic [5:0] lane;
    logic [5:0] window;
    shaped              = '0;
    lane                = {request.addr[5:3], 3'b000};
    window              = {request.addr[5:4], 4'h0};
    shaped.addr         = {request.addr[ADDR_W-1:3], 3'b000};
    shaped.atomic       = 1'b1;
    shaped.tag          = request.tag;
    shaped.bus_beats    = 7'd1;
    shaped.first_beats  = 7'd1;
    shaped.source_beats = 7'd1;
    if (request.op == ATOMIC_CMP_SWAP) begin
      shaped.atop = AtopCompare;
      shaped.size = 3'd4;
      shaped.atomic_data[8*lane+:64] = request.compare;
      shaped.atomic_data[8*(lane^6'd8)+:64] = request.swap_add;
      shaped.atomic_strb = nr_keep_t'(16'hffff) << window;
    end else begin
      shaped.atop = AtopLoadAdd;
      shaped.size = 3'd3;
      shaped.atomic_data[8*lane+:64] = request.swap_add;
      shaped.atomic_strb = nr_keep_t'(8'hff) << lane;
    end
    return shaped;
  endfunction

  for (genvar port = 0; port < Requesters; port++) begin : g_port
    if (port == AtomicPort) begin : g_atomic
      assign job_in[port]        = shape_atomic(atomic_req);
      assign request_valid[port] = atomic_req_valid;
      assign atomic_req_ready    = request_ready[port];
    end else begin : g_write
      assign job_in[port]        = shape_write(wr_req[port]);
      assign request_valid[port] = wr_req_valid[port];
      assign wr_req_ready[port]  = request_ready[port];
    end

    nr_skid #(
        .T(job_t)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (request_valid[port]),
        .in_ready (request_ready[port]),
        .in_data  (job_in[port]),
        .out_valid(job_valid[port]),
        .out_ready(job_take[port]),
        .out_data (job[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Arbitration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [IndexWidth-1:0] port;
    job_t                  job;
  } queued_job_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    nr_addr_t            first_addr;
    logic [7:0]          first_len;
    logic                split;
    nr_addr_t            second_addr;
    logic [7:0]          second_len;
    logic [5:0]          atop;
    logic [2:0]          size;
  } aw_entry_t;

  logic         [Requesters-1:0] eligible;
  logic         [Requesters-1:0] grant;
  logic         [IndexWidth-1:0] grant_index;
  logic                          grant_valid;
  logic                          job_push_ready;
  logic                          aw_push_ready;
  logic                          rxb_push_ready;
  logic         [NUM_DMA_WR-1:0] completion_ready;
  logic                          atomic_tag_ready;
  job_t                          granted;
  queued_job_t                   job_push;
  aw_entry_t                     aw_push;
  nr_rxb_span_t                  rxb_push;

  always_comb begin
    for (int unsigned port = 0; port < Requesters; port++) begin
      logic tracked;
      tracked = (port == AtomicPort) ? atomic_tag_ready : completion_ready[port];
      eligible[port] = job_valid[port] && tracked && job_push_ready && aw_push_ready &&
          (!job[port].from_rxb || rxb_push_ready);
    end
  end

  nr_rr_arb #(
      .Width(Requesters)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (grant_valid),
      .grant      (grant),
      .grant_index(grant_index)
  );

  assign grant_valid = (eligible != '0);
  assign job_take    = grant;
  assign granted     = job[grant_index];

  always_comb begin
    job_push.port = grant_index;
    job_push.job = granted;

    aw_push.id = granted.atomic ? AtomicId : AXI_ID_W'(grant_index);
    aw_push.first_addr = granted.atomic ? granted.addr : {granted.addr[ADDR_W-1:6], 6'h00};
    aw_push.first_len = 8'(granted.first_beats - 1'b1);
    aw_push.split = granted.split;
    aw_push.second_addr = granted.next_page;
    aw_push.second_len = 8'(granted.bus_beats - granted.first_beats - 1'b1);
    aw_push.atop = granted.atop;
    aw_push.size = granted.size;

    rxb_push.addr = granted.rxb_addr;
    rxb_push.len = granted.len;
  end

  // ---------------------------------------------------------------------------
  // AW channel and RX buffer requests
  // ---------------------------------------------------------------------------

  aw_entry_t aw_head;
  logic      aw_head_valid;
  logic      aw_pop;
  logic      aw_second_q;

  nr_fifo #(
      .T    (aw_entry_t),
      .Depth(4)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid),
      .push_ready(aw_push_ready),
      .push_data (aw_push),
      .pop_valid (aw_head_valid),
      .pop_ready (aw_pop),
      .pop_data  (aw_head),
      .count     ()
  );

  assign aw_pop = m_axi_awvalid && m_axi_awready && (!aw_head.split || aw_second_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_second_q <= 1'b0;
    end else if (m_axi_awvalid && m_axi_awready) begin
      aw_second_q <= aw_head.split && !aw_second_q;
    end
  end

  assign m_axi_awvalid = aw_head_valid;
  assign m_axi_awid    = aw_head.id;
  assign m_axi_awaddr  = aw_second_q ? aw_head.second_addr : aw_head.first_addr;
  assign m_axi_awlen   = aw_second_q ? aw_head.second_len : aw_head.first_len;
  assign m_axi_awsize  = aw_head.size;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awatop  = aw_head.atop;

  nr_fifo #(
      .T    (nr_rxb_span_t),
      .Depth(4)
  ) u_rxb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid && granted.from_rxb),
      .push_ready(rxb_push_ready),
      .push_data (rxb_push),
      .pop_valid (rxb_rd_req_valid),
      .pop_ready (rxb_rd_req_ready),
      .pop_data  (rxb_rd_req),
      .count     ()
  );

  // ---------------------------------------------------------------------------
  // Write data engine
  // ---------------------------------------------------------------------------

  queued_job_t       head;
  logic              head_valid;
  logic              head_pop;
  logic        [6:0] op_q;
  logic        [6:0] emitted_q;
  logic        [2:0] credit_q;
  nr_data_t          previous_q;
  nr_keep_t          previous_keep_q;
  logic              op_consumes;
  logic              op_emits;
  logic              op_last;
  logic              source_valid;
  nr_data_t          source_data;
  nr_keep_t          source_keep;
  logic              op_fire;
  logic              w_pop;

  nr_fifo #(
      .T    (queued_job_t),
      .Depth(4)
  ) u_job_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid),
      .push_ready(job_push_ready),
      .push_data (job_push),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     ()
  );

  // Op k takes source beat k while there is one, and every op but the first
  // of a job without lead emits a bus beat.
  always_comb begin
    logic plain;
    logic [6:0] ops;
    plain       = head.job.atomic || (head.job.shift == '0) || head.job.lead;
    ops         = head.job.bus_beats + (plain ? 7'd0 : 7'd1);
    op_consumes = !head.job.atomic && (op_q < head.job.source_beats);
    op_emits    = plain || (op_q != '0);
    op_last     = (op_q == ops - 1'b1);
  end

  always_comb begin
    nr_keep_t first_mask;
    nr_keep_t last_mask;
    first_mask = '1;
    last_mask  = '1;
    if (op_q == '0) begin
      first_mask = '1 << head.job.source_first_lane;
    end
    if (op_q == head.job.source_beats - 1'b1 && head.job.source_last_end != '0) begin
      last_mask = ~('1 << head.job.source_last_end);
    end
    if (head.job.from_rxb) begin
      source_valid = rxb_rd_data_valid;
      source_data  = rxb_rd_data.data;
      source_keep  = first_mask & last_mask;
    end else begin
      source_valid = wr_data_valid[head.port];
      source_data  = wr_data[head.port].data;
      source_keep  = wr_data[head.port].keep & last_mask;
    end
  end

  assign op_fire  = head_valid && (!op_consumes || source_valid) && (!op_emits || credit_q != '0);
  assign head_pop = op_fire && op_last;

  always_comb begin
    wr_data_ready     = '0;
    rxb_rd_data_ready = 1'b0;
    if (op_fire && op_consumes) begin
      if (head.job.from_rxb) begin
        rxb_rd_data_ready = 1'b1;
      end else begin
        wr_data_ready[head.port] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q      <= '0;
      emitted_q <= '0;
      credit_q  <= 3'(WriteCredits);
    end else begin
      if (op_fire) begin
        op_q      <= op_last ? '0 : op_q + 1'b1;
        emitted_q <= op_last ? '0 : emitted_q + 7'(op_emits);
      end
      credit_q <= credit_q - 3'(op_fire && op_emits) + 3'(w_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (op_fire && op_consumes) begin
      previous_q      <= source_data;
      previous_keep_q <= source_keep;
    end
  end

  // Source data of a write read out, one pulse per write in issue order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_read_valid <= '0;
      wr_read_tag   <= '0;
    end else begin
      wr_read_valid <= '0;
      if (head_pop && !head.job.atomic) begin
        wr_read_valid[head.port] <= 1'b1;
        wr_read_tag[head.port]   <= head.job.tag;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bus beat assembly
  // ---------------------------------------------------------------------------

  typedef struct packed {logic last;} beat_side_t;

  nr_data_t   align_high;
  nr_data_t   align_low;
  nr_keep_t   align_high_keep;
  nr_keep_t   align_low_keep;
  beat_side_t align_side;
  logic       beat_valid;
  nr_data_t   beat_data;
  nr_keep_t   beat_strb;
  beat_side_t beat_side;

  always_comb begin
    align_high      = '0;
    align_high_keep = '0;
    align_low       = '0;
    align_low_keep  = '0;
    if (head.job.atomic) begin
      align_low      = head.job.atomic_data;
      align_low_keep = head.job.atomic_strb;
    end else if (head.job.shift == '0) begin
      align_low      = source_data;
      align_low_keep = source_keep;
    end else begin
      if (op_consumes) begin
        align_high      = source_data;
        align_high_keep = source_keep;
      end
      if (op_q != '0) begin
        align_low      = previous_q;
        align_low_keep = previous_keep_q;
      end
    end
    align_side.last = (head.job.split && emitted_q == head.job.first_beats - 1'b1) ||
        (emitted_q == head.job.bus_beats - 1'b1);
  end

  nr_dma_align #(
      .side_t(beat_side_t)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (op_fire && op_emits),
      .in_high     (align_high),
      .in_low      (align_low),
      .in_high_keep(align_high_keep),
      .in_low_keep (align_low_keep),
      .in_shift    (head.job.atomic ? 6'd0 : head.job.shift),
      .in_side     (align_side),
      .out_valid   (beat_valid),
      .out_data    (beat_data),
      .out_keep    (beat_strb),
      .out_side    (beat_side)
  );

  typedef struct packed {
    nr_data_t data;
    nr_keep_t strb;
    logic     last;
  } w_beat_t;

  w_beat_t w_head;
  logic    w_push_ready;

  nr_fifo #(
      .T    (w_beat_t),
      .Depth(WriteCredits)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(beat_valid),
      .push_ready(w_push_ready),
      .push_data ({beat_data, beat_strb, beat_side.last}),
      .pop_valid (m_axi_wvalid),
      .pop_ready (m_axi_wready),
      .pop_data  (w_head),
      .count     ()
  );

  assign w_pop       = m_axi_wvalid && m_axi_wready;
  assign m_axi_wdata = w_head.data;
  assign m_axi_wstrb = w_head.strb;
  assign m_axi_wlast = w_head.last;

  // ---------------------------------------------------------------------------
  // Completions
  // ---------------------------------------------------------------------------

  nr_dma_done #(
      .Cfg         (Cfg),
      .wr_done_t   (wr_done_t),
      .atomic_rsp_t(atomic_rsp_t),
      .PortWidth   (IndexWidth)
  ) u_done (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_valid     (grant_valid),
      .issue_port      (grant_index),
      .issue_tag       (granted.tag),
      .issue_split     (granted.split),
      .issue_atomic    (granted.atomic),
      .issue_lane      (granted.addr[5:3]),
      .completion_ready(completion_ready),
      .atomic_ready    (atomic_tag_ready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .atomic_r_valid  (atomic_r_valid),
      .atomic_r_data   (atomic_r_data),
      .atomic_r_error  (atomic_r_error),
      .wr_done_valid   (wr_done_valid),
      .wr_done         (wr_done),
      .atomic_rsp_valid(atomic_rsp_valid),
      .atomic_rsp_ready(atomic_rsp_ready),
      .atomic_rsp      (atomic_rsp),
      .write_error     (write_error)
  );

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  for (genvar client = 0; client < NUM_DMA_WR; client++) begin : g_check
    request_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[client] |-> wr_req[client].len != '0 && wr_req[client].len <= 13'd4096)
    else $error("nr_dma_wr client %0d write length out of range", client);

    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[client] && !wr_req_ready[client] |=> wr_req_valid[client] && $stable(
        wr_req[client]
    ))
    else $error("nr_dma_wr client %0d request changed before acceptance", client);
  end

  atomic_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_req_valid |-> atomic_req.addr[2:0] == 3'b000)
  else $error("nr_dma_wr atomic address not 8-byte aligned");

  w_credit_covers_push :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> w_push_ready)
  else $error("nr_dma_wr write data queue overflow");

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awatop}
  ))
  else $error("nr_dma_wr AW changed before acceptance");

  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("nr_dma_wr W changed before acceptance");

  aw_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && m_axi_awatop == '0 |-> 32'(m_axi_awaddr[11:6]) + 32'(m_axi_awlen) < 64)
  else $error("nr_dma_wr burst crosses 4 KB");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
