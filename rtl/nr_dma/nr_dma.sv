// =============================================================================
// nr_dma.sv
// AXI4 host master with client arbitration and reordering
// =============================================================================

module nr_dma
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rd_req_t = nr_dma_rd_req_t,
    parameter type rd_data_t = nr_dma_rd_data_t,
    parameter type wr_req_t = nr_dma_wr_req_t,
    parameter type wr_data_t = nr_dma_wr_data_t,
    parameter type wr_done_t = nr_dma_wr_done_t,
    parameter type atomic_req_t = nr_dma_atomic_req_t,
    parameter type atomic_rsp_t = nr_dma_atomic_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Read clients
    input  logic     [NUM_DMA_RD-1:0] rd_req_valid,
    output logic     [NUM_DMA_RD-1:0] rd_req_ready,
    input  rd_req_t  [NUM_DMA_RD-1:0] rd_req,
    output logic     [NUM_DMA_RD-1:0] rd_data_valid,
    input  logic     [NUM_DMA_RD-1:0] rd_data_ready,
    output rd_data_t [NUM_DMA_RD-1:0] rd_data,

    // Payload reads held while a restart waits for its first read
    input logic payload_hold,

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

    // Atomics
    input  logic        atomic_req_valid,
    output logic        atomic_req_ready,
    input  atomic_req_t atomic_req,
    output logic        atomic_rsp_valid,
    input  logic        atomic_rsp_ready,
    output atomic_rsp_t atomic_rsp,

    // RX buffer read for placement
    output logic         rxb_rd_req_valid,
    input  logic         rxb_rd_req_ready,
    output nr_rxb_span_t rxb_rd_req,
    input  logic         rxb_rd_data_valid,
    output logic         rxb_rd_data_ready,
    input  nr_beat_t     rxb_rd_data,

    // AXI4 master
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
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    input  logic [AXI_ID_W-1:0] m_axi_rid,
    input  logic [  DATA_W-1:0] m_axi_rdata,
    // RRESP[0] only tells EXOKAY from OKAY, which no transaction here uses
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         1:0] m_axi_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // Translation epoch, answers given and pieces released by the clients,
    // and translated bytes or accesses outstanding under each value
    input  logic                            epoch,
    input  logic             [NUM_XLAT-1:0] xlat_answer,
    input  logic             [  PLEN_W-1:0] xlat_answer_len,
    input  nr_xlat_release_t [NUM_XLAT-1:0] xlat_release,
    output logic             [         1:0] epoch_busy,

    output logic [CNT_DMA_NUM-1:0][STAT_W-1:0] counters
);

  localparam int unsigned ReadIds = Cfg.axi_ids - 1;
  localparam int unsigned CountWidth = $clog2(Cfg.rob_bytes / (DATA_W / 8) + 1);
  localparam int unsigned ClientWidth = $clog2(NUM_DMA_RD);
  localparam logic [AXI_ID_W-1:0] AtomicId = AXI_ID_W'(Cfg.axi_ids - 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    nr_data_t            data;
    logic                error;
    logic                last;
  } r_beat_t;

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  logic    [ NUM_DMA_RD-1:0][CountWidth-1:0] room;
  logic    [ NUM_DMA_RD-1:0]                 need_valid;
  logic    [ NUM_DMA_RD-1:0][           6:0] need_beats;
  logic    [ NUM_DMA_RD-1:0]                 desc_room;
  logic    [    ReadIds-1:0]                 id_room;
  logic                                      alloc_valid;
  logic    [ClientWidth-1:0]                 alloc_client;
  logic    [   AXI_ID_W-1:0]                 alloc_id;
  logic    [            6:0]                 alloc_host_beats;
  logic                                      alloc_split;
  logic    [            5:0]                 alloc_offset;
  logic    [            6:0]                 alloc_out_beats;
  logic    [            5:0]                 alloc_last_bytes;
  nr_tag_t                                   alloc_tag;

  nr_dma_rd #(
      .Cfg        (Cfg),
      .rd_req_t   (rd_req_t),
      .ReadIds    (ReadIds),
      .CountWidth (CountWidth),
      .ClientWidth(ClientWidth)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req          (rd_req),
      .room            (room),
      .need_valid      (need_valid),
      .need_beats      (need_beats),
      .desc_room       (desc_room),
      .id_room         (id_room),
      .payload_hold    (payload_hold),
      .alloc_valid     (alloc_valid),
      .alloc_client    (alloc_client),
      .alloc_id        (alloc_id),
      .alloc_host_beats(alloc_host_beats),
      .alloc_split     (alloc_split),
      .alloc_offset    (alloc_offset),
      .alloc_out_beats (alloc_out_beats),
      .alloc_last_bytes(alloc_last_bytes),
      .alloc_tag       (alloc_tag),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready)
  );

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  // R is registered once, then split between the reorder buffer and the
  // atomic results, which always take their beat.
  r_beat_t r_in;
  r_beat_t r_beat;
  logic    r_beat_valid;
  logic    r_beat_ready;
  logic    r_atomic;
  logic    rob_r_ready;

  assign r_in.id    = m_axi_rid;
  assign r_in.data  = m_axi_rdata;
  assign r_in.error = m_axi_rresp[1];
  assign r_in.last  = m_axi_rlast;

  nr_skid #(
      .T(r_beat_t)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  (r_in),
      .out_valid(r_beat_valid),
      .out_ready(r_beat_ready),
      .out_data (r_beat)
  );

  assign r_atomic     = (r_beat.id == AtomicId);
  assign r_beat_ready = r_atomic || rob_r_ready;

  nr_dma_rob #(
      .Cfg        (Cfg),
      .rd_data_t  (rd_data_t),
      .ReadIds    (ReadIds),
      .CountWidth (CountWidth),
      .ClientWidth(ClientWidth)
  ) u_rob (
      .clk             (clk),
      .rst_n           (rst_n),
      .room            (room),
      .need_valid      (need_valid),
      .need_beats      (need_beats),
      .desc_room       (desc_room),
      .id_room         (id_room),
      .alloc_valid     (alloc_valid),
      .alloc_client    (alloc_client),
      .alloc_id        (alloc_id),
      .alloc_host_beats(alloc_host_beats),
      .alloc_split     (alloc_split),
      .alloc_offset    (alloc_offset),
      .alloc_out_beats (alloc_out_beats),
      .alloc_last_bytes(alloc_last_bytes),
      .alloc_tag       (alloc_tag),
      .r_valid         (r_beat_valid && !r_atomic),
      .r_ready         (rob_r_ready),
      .r_id            (r_beat.id),
      .r_data          (r_beat.data),
      .r_error         (r_beat.error),
      .r_last          (r_beat.last),
      .rd_data_valid   (rd_data_valid),
      .rd_data_ready   (rd_data_ready),
      .rd_data         (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Writes and atomics
  // ---------------------------------------------------------------------------

  logic write_error;

  nr_dma_wr #(
      .Cfg         (Cfg),
      .wr_req_t    (wr_req_t),
      .wr_data_t   (wr_data_t),
      .wr_done_t   (wr_done_t),
      .atomic_req_t(atomic_req_t),
      .atomic_rsp_t(atomic_rsp_t)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .wr_req           (wr_req),
      .wr_data_valid    (wr_data_valid),
      .wr_data_ready    (wr_data_ready),
      .wr_data          (wr_data),
      .wr_done_valid    (wr_done_valid),
      .wr_done          (wr_done),
      .wr_read_valid    (wr_read_valid),
      .wr_read_tag      (wr_read_tag),
      .atomic_req_valid (atomic_req_valid),
      .atomic_req_ready (atomic_req_ready),
      .atomic_req       (atomic_req),
      .atomic_rsp_valid (atomic_rsp_valid),
      .atomic_rsp_ready (atomic_rsp_ready),
      .atomic_rsp       (atomic_rsp),
      .atomic_r_valid   (r_beat_valid && r_atomic),
      .atomic_r_data    (r_beat.data),
      .atomic_r_error   (r_beat.error),
      .rxb_rd_req_valid (rxb_rd_req_valid),
      .rxb_rd_req_ready (rxb_rd_req_ready),
      .rxb_rd_req       (rxb_rd_req),
      .rxb_rd_data_valid(rxb_rd_data_valid),
      .rxb_rd_data_ready(rxb_rd_data_ready),
      .rxb_rd_data      (rxb_rd_data),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awatop     (m_axi_awatop),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .write_error      (write_error)
  );

  // ---------------------------------------------------------------------------
  // Deregistration drain
  // ---------------------------------------------------------------------------

  // Only the clients that carry translated addresses are counted. A piece
  // counts in bytes from its answer until the client's request for it is
  // taken or the client releases it, and then as an access until the last
  // read beat reaches the client or the write completes.
  localparam int unsigned Streams = 6;
  localparam int unsigned HoldWidth = 24;
  localparam int unsigned AtomicBytes = 8;

  logic [ Streams-1:0]                          epoch_start;
  logic [ Streams-1:0]                          epoch_start_epoch;
  logic [ Streams-1:0]                          epoch_finish;
  logic [NUM_XLAT-1:0][PLEN_W-1:0]              answer_len;
  logic [NUM_XLAT-1:0][     1:0][HoldWidth-1:0] used_len;

  always_comb begin
    epoch_start = {
      atomic_req_valid && atomic_req_ready,
      wr_req_valid[DMA_WR_RPLACE] && wr_req_ready[DMA_WR_RPLACE],
      wr_req_valid[DMA_WR_PLACE] && wr_req_ready[DMA_WR_PLACE],
      rd_req_valid[DMA_RD_RDAT] && rd_req_ready[DMA_RD_RDAT],
      rd_req_valid[DMA_RD_RESTART] && rd_req_ready[DMA_RD_RESTART],
      rd_req_valid[DMA_RD_GATHER] && rd_req_ready[DMA_RD_GATHER]
    };
    epoch_start_epoch = {
      atomic_req.epoch,
      wr_req[DMA_WR_RPLACE].epoch,
      wr_req[DMA_WR_PLACE].epoch,
      rd_req[DMA_RD_RDAT].epoch,
      rd_req[DMA_RD_RESTART].epoch,
      rd_req[DMA_RD_GATHER].epoch
    };
    epoch_finish = {
      atomic_rsp_valid && atomic_rsp_ready,
      wr_done_valid[DMA_WR_RPLACE],
      wr_done_valid[DMA_WR_PLACE],
      rd_data_valid[DMA_RD_RDAT] && rd_data_ready[DMA_RD_RDAT] && rd_data[DMA_RD_RDAT].last,
      rd_data_valid[DMA_RD_RESTART] && rd_data_ready[DMA_RD_RESTART] &&
          rd_data[DMA_RD_RESTART].last,
      rd_data_valid[DMA_RD_GATHER] && rd_data_ready[DMA_RD_GATHER] && rd_data[DMA_RD_GATHER].last
    };
  end

  // Bytes used per translation client
  always_comb begin
    for (int unsigned client = 0; client < NUM_XLAT; client++) begin
      answer_len[client] = xlat_answer[client] ? xlat_answer_len : '0;
      for (int unsigned value = 0; value < 2; value++) begin
        used_len[client][value] = HoldWidth'(xlat_release[client].len[value]);
      end
    end
    if (epoch_start[0]) begin
      used_len[XLAT_GATHER][epoch_start_epoch[0]] += HoldWidth'(rd_req[DMA_RD_GATHER].len);
    end
    if (epoch_start[1]) begin
      used_len[XLAT_RESTART][epoch_start_epoch[1]] += HoldWidth'(rd_req[DMA_RD_RESTART].len);
    end
    if (epoch_start[2]) begin
      used_len[XLAT_RDAT][epoch_start_epoch[2]] += HoldWidth'(rd_req[DMA_RD_RDAT].len);
    end
    if (epoch_start[3]) begin
      used_len[XLAT_PLACE][epoch_start_epoch[3]] += HoldWidth'(wr_req[DMA_WR_PLACE].len);
    end
    if (epoch_start[4]) begin
      used_len[XLAT_RPLACE][epoch_start_epoch[4]] += HoldWidth'(wr_req[DMA_WR_RPLACE].len);
    end
    if (epoch_start[5]) begin
      used_len[XLAT_RDAT][epoch_start_epoch[5]] += HoldWidth'(AtomicBytes);
    end
  end

  nr_dma_epoch #(
      .Streams   (Streams),
      .Clients   (NUM_XLAT),
      .CountWidth(10),
      .HoldWidth (HoldWidth)
  ) u_epoch (
      .clk        (clk),
      .rst_n      (rst_n),
      .epoch      (epoch),
      .answer_len (answer_len),
      .used_len   (used_len),
      .start      (epoch_start),
      .start_epoch(epoch_start_epoch),
      .finish     (epoch_finish),
      .busy       (epoch_busy)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Read error responses, write error responses, read bursts, write bursts
  logic [CNT_DMA_NUM-1:0][STAT_W-1:0] counters_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_q <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rresp[1]) begin
        counters_q[0] <= counters_q[0] + 1'b1;
      end
      if (write_error) begin
        counters_q[1] <= counters_q[1] + 1'b1;
      end
      if (m_axi_arvalid && m_axi_arready) begin
        counters_q[2] <= counters_q[2] + 1'b1;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        counters_q[3] <= counters_q[3] + 1'b1;
      end
    end
  end

  assign counters = counters_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  rd_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_data_valid & ~rd_data_ready) != '0 |=>
      ((rd_data_valid & $past(
      rd_data_valid & ~rd_data_ready
  )) == $past(
      rd_data_valid & ~rd_data_ready
  )))
  else $error("nr_dma read data withdrawn before acceptance");

  atomic_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      atomic_rsp_valid && !atomic_rsp_ready |=> atomic_rsp_valid && $stable(
      atomic_rsp
  ))
  else $error("nr_dma atomic response changed before acceptance");

  ids_fit :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid != AtomicId)
  else $error("nr_dma read issued on the atomic ID");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
