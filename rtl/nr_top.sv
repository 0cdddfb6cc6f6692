// =============================================================================
// nr_top.sv
// RoCE v2 RC transport engine top level
// =============================================================================

module nr_top
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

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
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,

    // Frames to the MAC
    output logic [ DATA_W-1:0] m_axis_tx_tdata,
    output logic [BYTES_W-1:0] m_axis_tx_tkeep,
    output logic               m_axis_tx_tlast,
    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,

    // Frames from the MAC
    input  logic [ DATA_W-1:0] s_axis_rx_tdata,
    input  logic [BYTES_W-1:0] s_axis_rx_tkeep,
    input  logic               s_axis_rx_tlast,
    input  logic               s_axis_rx_tuser,
    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,

    // MSI-X requests
    output logic             msix_valid,
    output logic [VEC_W-1:0] msix_vector,
    input  logic             msix_ready
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic core_rst_n;

  nr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Registers, tables and counters
  // ---------------------------------------------------------------------------

  nr_csr_t                                  csr;
  logic                                     tbl_wr_valid;
  nr_tbl_wr_t                               tbl_wr;
  logic       [NUM_COUNTERS-1:0][STAT_W-1:0] counters;
  logic       [ CNT_PKT_NUM-1:0][STAT_W-1:0] pkt_counters;
  logic       [ CNT_CTX_NUM-1:0][STAT_W-1:0] ctx_counters;
  logic       [ CNT_RSP_NUM-1:0][STAT_W-1:0] rsp_counters;
  logic       [ CNT_RTX_NUM-1:0][STAT_W-1:0] rtx_counters;
  logic       [  CNT_CQ_NUM-1:0][STAT_W-1:0] cq_counters;
  logic       [ CNT_DMA_NUM-1:0][STAT_W-1:0] dma_counters;
  logic       [ CNT_MPT_NUM-1:0][STAT_W-1:0] mpt_counters;
  logic                                      dma_epoch;
  logic       [    NUM_XLAT-1:0]             dma_answer;
  logic       [      PLEN_W-1:0]             dma_answer_len;
  logic       [             1:0]             dma_epoch_busy;
  logic                                      restart_read_wait;

  always_comb begin
    counters = '0;
    counters[CNT_PKT_BASE+:CNT_PKT_NUM] = pkt_counters;
    counters[CNT_CTX_BASE+:CNT_CTX_NUM] = ctx_counters;
    counters[CNT_RSP_BASE+:CNT_RSP_NUM] = rsp_counters;
    counters[CNT_RTX_BASE+:CNT_RTX_NUM] = rtx_counters;
    counters[CNT_CQ_BASE+:CNT_CQ_NUM]   = cq_counters;
    counters[CNT_DMA_BASE+:CNT_DMA_NUM] = dma_counters;
    counters[CNT_MPT_BASE+:CNT_MPT_NUM] = mpt_counters;
  end

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  // Doorbells and commands
  logic              sq_db_valid;
  logic              sq_db_ready;
  nr_sq_db_t         sq_db;
  logic              rq_db_valid;
  logic              rq_db_ready;
  nr_sq_db_t         rq_db;
  logic              ctx_cmd_valid;
  logic              ctx_cmd_ready;
  nr_ctx_cmd_req_t   ctx_cmd;
  logic              ctx_cmd_rsp_valid;
  nr_ctx_cmd_rsp_t   ctx_cmd_rsp;
  logic              cq_cmd_valid;
  logic              cq_cmd_ready;
  nr_cq_cmd_t        cq_cmd;
  logic              cq_cmd_rsp_valid;
  nr_cq_cmd_rsp_t    cq_cmd_rsp;
  logic              mr_cmd_valid;
  logic              mr_cmd_ready;
  nr_mr_cmd_t        mr_cmd;
  logic              mr_done_valid;
  nr_mr_done_t       mr_done;
  logic              ev_msix_valid;
  logic              ev_msix_ready;
  nr_msix_t          ev_msix;
  logic        [1:0] sq_done_valid;
  nr_lqpn_t    [1:0] sq_done_qpn;
  nr_idx_t     [1:0] sq_done_index;
  nr_cq_progress_t   cq_progress;
  logic              db_lookup_valid;
  logic              db_lookup_ready;
  nr_db_lookup_req_t db_lookup;
  logic              db_lookup_rsp_valid;
  logic              db_lookup_rsp_ready;
  nr_db_lookup_rsp_t db_lookup_rsp;

  // Unit events
  logic       [NUM_UEV_SRC-1:0] uevent_valid;
  logic       [NUM_UEV_SRC-1:0] uevent_ready;
  nr_uevent_t [NUM_UEV_SRC-1:0] uevent;

  // Receive path
  logic                                 rx_request_valid;
  logic                                 rx_request_ready;
  nr_rx_desc_t                          rx_request;
  logic                                 rx_answer_valid;
  logic                                 rx_answer_ready;
  nr_rx_desc_t                          rx_answer;
  logic                                 rx_req_valid;
  logic                                 rx_req_ready;
  nr_rx_slot_desc_t                     rx_req;
  logic                                 rx_rsp_valid;
  logic                                 rx_rsp_ready;
  nr_rx_slot_desc_t                     rx_rsp;
  logic             [NUM_RXB_FREE-1:0] rxb_free_valid;
  logic             [NUM_RXB_FREE-1:0] rxb_free_ready;
  nr_rxb_span_t     [NUM_RXB_FREE-1:0] rxb_free;
  logic                                 rxb_rd_req_valid;
  logic                                 rxb_rd_req_ready;
  nr_rxb_span_t                         rxb_rd_req;
  logic                                 rxb_rd_data_valid;
  logic                                 rxb_rd_data_ready;
  nr_beat_t                             rxb_rd_data;

  // Answer counts for the ACK expiry hold
  nr_answer_count_t                     answers_stored;
  nr_answer_count_t                     answers_stored_q;
  nr_answer_count_t                     answers_dropped;
  nr_answer_count_t                     answers_dropped_q;
  nr_answer_count_t                     answers_acted;

  // Slice bus and pins
  logic                                              slice_req_valid;
  nr_slice_req_t                                     slice_req;
  logic          [NUM_SLICE_UNITS-1:0]               slice_req_ready;
  logic          [NUM_SLICE_UNITS-1:0]               slice_rsp_valid;
  nr_slice_rsp_t [NUM_SLICE_UNITS-1:0]               slice_rsp;
  logic          [    NUM_HOLDERS-1:0][Cfg.num_slots-1:0] hold;

  // Scheduler, requester and tracker
  logic              grant_valid;
  logic              grant_ready;
  nr_grant_t         grant;
  logic              grant_ret_valid;
  logic              grant_ret_ready;
  nr_grant_ret_t     grant_ret;
  logic              wake_valid;
  logic              wake_ready;
  nr_wake_t          wake;
  logic              rec_alloc_valid;
  logic              rec_alloc_ready;
  nr_rec_hdr_t       rec_alloc;
  logic              sge_wr_valid;
  logic              sge_wr_ready;
  nr_sge_beat_t      sge_wr;
  logic              rec_alloc_rsp_valid;
  logic              rec_alloc_rsp_ready;
  nr_rec_alloc_rsp_t rec_alloc_rsp;
  logic              rec_rd_valid;
  logic              rec_rd_ready;
  nr_rec_rd_req_t    rec_rd;
  logic              rec_rd_rsp_valid;
  logic              rec_rd_rsp_ready;
  nr_rec_rd_rsp_t    rec_rd_rsp;
  logic              rec_sge_valid;
  logic              rec_sge_ready;
  nr_sge_beat_t      rec_sge;
  logic              restart_valid;
  logic              restart_ready;
  nr_restart_t       restart;
  logic              sent_valid;
  logic              sent_ready;
  nr_sent_t          sent;
  logic              una_valid;
  nr_una_t           una;
  logic              tmr_req_valid;
  logic              tmr_req_ready;
  nr_tmr_req_t       tmr_req;
  logic              tmr_expiry_valid;
  logic              tmr_expiry_ready;
  nr_tmr_expiry_t    tmr_expiry;

  // Responder to Read/Atomic unit
  logic       rsp_op_valid;
  logic       rsp_op_ready;
  nr_rsp_op_t rsp_op;
  logic       rdat_error_valid;
  logic       rdat_error_ready;
  nr_uevent_t rdat_error;

  // Transmit lanes
  logic        tx_ack_desc_valid;
  logic        tx_ack_desc_ready;
  nr_tx_desc_t tx_ack_desc;
  logic        tx_rtx_desc_valid;
  logic        tx_rtx_desc_ready;
  nr_tx_desc_t tx_rtx_desc;
  logic        tx_rtx_data_valid;
  logic        tx_rtx_data_ready;
  nr_beat_t    tx_rtx_data;
  logic        tx_rsp_desc_valid;
  logic        tx_rsp_desc_ready;
  nr_tx_desc_t tx_rsp_desc;
  logic        tx_rsp_data_valid;
  logic        tx_rsp_data_ready;
  nr_beat_t    tx_rsp_data;
  logic        tx_req_desc_valid;
  logic        tx_req_desc_ready;
  nr_tx_desc_t tx_req_desc;
  logic        tx_req_data_valid;
  logic        tx_req_data_ready;
  nr_beat_t    tx_req_data;

  logic        tx_rtx_data_whole;
  logic        tx_rsp_data_whole;
  logic        tx_req_data_whole;

  // Completions
  logic       [NUM_CQ_SRC-1:0] cq_req_valid;
  logic       [NUM_CQ_SRC-1:0] cq_req_ready;
  nr_cq_req_t [NUM_CQ_SRC-1:0] cq_req;

  // DMA clients
  logic               [NUM_DMA_RD-1:0] dma_rd_req_valid;
  logic               [NUM_DMA_RD-1:0] dma_rd_req_ready;
  nr_dma_rd_req_t     [NUM_DMA_RD-1:0] dma_rd_req;
  logic               [NUM_DMA_RD-1:0] dma_rd_data_valid;
  logic               [NUM_DMA_RD-1:0] dma_rd_data_ready;
  nr_dma_rd_data_t    [NUM_DMA_RD-1:0] dma_rd_data;
  logic               [NUM_DMA_WR-1:0] dma_wr_req_valid;
  logic               [NUM_DMA_WR-1:0] dma_wr_req_ready;
  nr_dma_wr_req_t     [NUM_DMA_WR-1:0] dma_wr_req;
  logic               [NUM_DMA_WR-1:0] dma_wr_data_valid;
  // The ready bit of the responder placement lane is never read (see below)
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [NUM_DMA_WR-1:0] dma_wr_data_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  nr_dma_wr_data_t    [NUM_DMA_WR-1:0] dma_wr_data;
  logic               [NUM_DMA_WR-1:0] dma_wr_done_valid;
  nr_dma_wr_done_t    [NUM_DMA_WR-1:0] dma_wr_done;
  // Only the placement clients take the read pulses
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [NUM_DMA_WR-1:0] dma_wr_read_valid;
  nr_tag_t            [NUM_DMA_WR-1:0] dma_wr_read_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                atomic_req_valid;
  logic                                atomic_req_ready;
  nr_dma_atomic_req_t                  atomic_req;
  logic                                atomic_rsp_valid;
  logic                                atomic_rsp_ready;
  nr_dma_atomic_rsp_t                  atomic_rsp;

  // Responder placement takes its data from the RX buffer, so its write
  // data channel is tied off and its ready bit is left unread.
  assign dma_wr_data_valid[DMA_WR_PLACE]  = 1'b0;
  assign dma_wr_data[DMA_WR_PLACE]        = '0;

  // Translation clients
  logic             [NUM_XLAT-1:0] xlat_req_valid;
  logic             [NUM_XLAT-1:0] xlat_req_ready;
  nr_xlat_req_t     [NUM_XLAT-1:0] xlat_req;
  logic             [NUM_XLAT-1:0] xlat_rsp_valid;
  logic             [NUM_XLAT-1:0] xlat_rsp_ready;
  nr_xlat_rsp_t     [NUM_XLAT-1:0] xlat_rsp;
  nr_xlat_release_t [NUM_XLAT-1:0] xlat_release;

  // The read-response placement of nr_rtx writes every translated piece it
  // takes, so it never releases one
  assign xlat_release[XLAT_RPLACE] = '0;

  // ---------------------------------------------------------------------------
  // Commands and registers
  // ---------------------------------------------------------------------------

  nr_cmd #(
      .Cfg(Cfg)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .csr              (csr),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr           (tbl_wr),
      .counters         (counters),
      .sq_db_valid      (sq_db_valid),
      .sq_db_ready      (sq_db_ready),
      .sq_db            (sq_db),
      .rq_db_valid      (rq_db_valid),
      .rq_db_ready      (rq_db_ready),
      .rq_db            (rq_db),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .ctx_cmd_ready    (ctx_cmd_ready),
      .ctx_cmd          (ctx_cmd),
      .ctx_cmd_rsp_valid(ctx_cmd_rsp_valid),
      .ctx_cmd_rsp      (ctx_cmd_rsp),
      .cq_cmd_valid     (cq_cmd_valid),
      .cq_cmd_ready     (cq_cmd_ready),
      .cq_cmd           (cq_cmd),
      .cq_cmd_rsp_valid (cq_cmd_rsp_valid),
      .cq_cmd_rsp       (cq_cmd_rsp),
      .mr_cmd_valid     (mr_cmd_valid),
      .mr_cmd_ready     (mr_cmd_ready),
      .mr_cmd           (mr_cmd),
      .mr_done_valid    (mr_done_valid),
      .mr_done          (mr_done),
      .dma_rd_req_valid (dma_rd_req_valid[DMA_RD_CMD]),
      .dma_rd_req_ready (dma_rd_req_ready[DMA_RD_CMD]),
      .dma_rd_req       (dma_rd_req[DMA_RD_CMD]),
      .dma_rd_data_valid(dma_rd_data_valid[DMA_RD_CMD]),
      .dma_rd_data_ready(dma_rd_data_ready[DMA_RD_CMD]),
      .dma_rd_data      (dma_rd_data[DMA_RD_CMD]),
      .dma_wr_req_valid (dma_wr_req_valid[DMA_WR_CMD]),
      .dma_wr_req_ready (dma_wr_req_ready[DMA_WR_CMD]),
      .dma_wr_req       (dma_wr_req[DMA_WR_CMD]),
      .dma_wr_data_valid(dma_wr_data_valid[DMA_WR_CMD]),
      .dma_wr_data_ready(dma_wr_data_ready[DMA_WR_CMD]),
      .dma_wr_data      (dma_wr_data[DMA_WR_CMD]),
      .dma_wr_done_valid(dma_wr_done_valid[DMA_WR_CMD]),
      .dma_wr_done      (dma_wr_done[DMA_WR_CMD]),
      .uevent_valid     (uevent_valid),
      .uevent_ready     (uevent_ready),
      .uevent           (uevent),
      .sq_done_valid    (sq_done_valid),
      .sq_done_qpn      (sq_done_qpn),
      .sq_done_index    (sq_done_index),
      .cq_progress      (cq_progress),
      .ev_msix_valid    (ev_msix_valid),
      .ev_msix_ready    (ev_msix_ready),
      .ev_msix          (ev_msix)
  );

  // ---------------------------------------------------------------------------
  // Context cache
  // ---------------------------------------------------------------------------

  nr_ctx #(
      .Cfg(Cfg)
  ) u_ctx (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .csr                (csr),
      .rx_request_valid   (rx_request_valid),
      .rx_request_ready   (rx_request_ready),
      .rx_request         (rx_request),
      .rx_answer_valid    (rx_answer_valid),
      .rx_answer_ready    (rx_answer_ready),
      .rx_answer          (rx_answer),
      .rx_req_valid       (rx_req_valid),
      .rx_req_ready       (rx_req_ready),
      .rx_req             (rx_req),
      .rx_rsp_valid       (rx_rsp_valid),
      .rx_rsp_ready       (rx_rsp_ready),
      .rx_rsp             (rx_rsp),
      .answers_dropped    (answers_dropped),
      .rxb_free_valid     (rxb_free_valid[RXB_FREE_CTX]),
      .rxb_free_ready     (rxb_free_ready[RXB_FREE_CTX]),
      .rxb_free           (rxb_free[RXB_FREE_CTX]),
      .db_lookup_valid    (db_lookup_valid),
      .db_lookup_ready    (db_lookup_ready),
      .db_lookup          (db_lookup),
      .db_lookup_rsp_valid(db_lookup_rsp_valid),
      .db_lookup_rsp_ready(db_lookup_rsp_ready),
      .db_lookup_rsp      (db_lookup_rsp),
      .rq_db_valid        (rq_db_valid),
      .rq_db_ready        (rq_db_ready),
      .rq_db              (rq_db),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .ctx_cmd_ready      (ctx_cmd_ready),
      .ctx_cmd            (ctx_cmd),
      .ctx_cmd_rsp_valid  (ctx_cmd_rsp_valid),
      .ctx_cmd_rsp        (ctx_cmd_rsp),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req),
      .slice_rsp_valid    (slice_rsp_valid),
      .slice_rsp          (slice_rsp),
      .hold               (hold),
      .dma_rd_req_valid   (dma_rd_req_valid[DMA_RD_CTX]),
      .dma_rd_req_ready   (dma_rd_req_ready[DMA_RD_CTX]),
      .dma_rd_req         (dma_rd_req[DMA_RD_CTX]),
      .dma_rd_data_valid  (dma_rd_data_valid[DMA_RD_CTX]),
      .dma_rd_data_ready  (dma_rd_data_ready[DMA_RD_CTX]),
      .dma_rd_data        (dma_rd_data[DMA_RD_CTX]),
      .dma_wr_req_valid   (dma_wr_req_valid[DMA_WR_CTX]),
      .dma_wr_req_ready   (dma_wr_req_ready[DMA_WR_CTX]),
      .dma_wr_req         (dma_wr_req[DMA_WR_CTX]),
      .dma_wr_data_valid  (dma_wr_data_valid[DMA_WR_CTX]),
      .dma_wr_data_ready  (dma_wr_data_ready[DMA_WR_CTX]),
      .dma_wr_data        (dma_wr_data[DMA_WR_CTX]),
      .dma_wr_done_valid  (dma_wr_done_valid[DMA_WR_CTX]),
      .dma_wr_done        (dma_wr_done[DMA_WR_CTX]),
      .uevent_valid       (uevent_valid[UEV_SRC_CTX]),
      .uevent_ready       (uevent_ready[UEV_SRC_CTX]),
      .uevent             (uevent[UEV_SRC_CTX]),
      .counters           (ctx_counters)
  );

  // ---------------------------------------------------------------------------
  // Scheduler
  // ---------------------------------------------------------------------------

  nr_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .csr                (csr),
      .tbl_wr_valid       (tbl_wr_valid),
      .tbl_wr             (tbl_wr),
      .sq_db_valid        (sq_db_valid),
      .sq_db_ready        (sq_db_ready),
      .sq_db              (sq_db),
      .db_lookup_valid    (db_lookup_valid),
      .db_lookup_ready    (db_lookup_ready),
      .db_lookup          (db_lookup),
      .db_lookup_rsp_valid(db_lookup_rsp_valid),
      .db_lookup_rsp_ready(db_lookup_rsp_ready),
      .db_lookup_rsp      (db_lookup_rsp),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready[SLICE_SCHED]),
      .slice_req          (slice_req),
      .slice_rsp_valid    (slice_rsp_valid[SLICE_SCHED]),
      .slice_rsp          (slice_rsp[SLICE_SCHED]),
      .grant_valid        (grant_valid),
      .grant_ready        (grant_ready),
      .grant              (grant),
      .grant_ret_valid    (grant_ret_valid),
      .grant_ret_ready    (grant_ret_ready),
      .grant_ret          (grant_ret),
      .wake_valid         (wake_valid),
      .wake_ready         (wake_ready),
      .wake               (wake),
      .hold               (hold[HOLD_SCHED])
  );

  // ---------------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------------

  nr_req #(
      .Cfg(Cfg)
  ) u_req (
      .clk                   (clk),
      .rst_n                 (core_rst_n),
      .csr                   (csr),
      .slice_req_valid       (slice_req_valid),
      .slice_req_ready       (slice_req_ready[SLICE_REQ]),
      .slice_req             (slice_req),
      .slice_rsp_valid       (slice_rsp_valid[SLICE_REQ]),
      .slice_rsp             (slice_rsp[SLICE_REQ]),
      .grant_valid           (grant_valid),
      .grant_ready           (grant_ready),
      .grant                 (grant),
      .grant_ret_valid       (grant_ret_valid),
      .grant_ret_ready       (grant_ret_ready),
      .grant_ret             (grant_ret),
      .wqe_rd_req_valid      (dma_rd_req_valid[DMA_RD_WQE]),
      .wqe_rd_req_ready      (dma_rd_req_ready[DMA_RD_WQE]),
      .wqe_rd_req            (dma_rd_req[DMA_RD_WQE]),
      .wqe_rd_data_valid     (dma_rd_data_valid[DMA_RD_WQE]),
      .wqe_rd_data_ready     (dma_rd_data_ready[DMA_RD_WQE]),
      .wqe_rd_data           (dma_rd_data[DMA_RD_WQE]),
      .gather_xlat_req_valid (xlat_req_valid[XLAT_GATHER]),
      .gather_xlat_req_ready (xlat_req_ready[XLAT_GATHER]),
      .gather_xlat_req       (xlat_req[XLAT_GATHER]),
      .gather_xlat_rsp_valid (xlat_rsp_valid[XLAT_GATHER]),
      .gather_xlat_rsp_ready (xlat_rsp_ready[XLAT_GATHER]),
      .gather_xlat_rsp       (xlat_rsp[XLAT_GATHER]),
      .gather_xlat_release   (xlat_release[XLAT_GATHER]),
      .gather_rd_req_valid   (dma_rd_req_valid[DMA_RD_GATHER]),
      .gather_rd_req_ready   (dma_rd_req_ready[DMA_RD_GATHER]),
      .gather_rd_req         (dma_rd_req[DMA_RD_GATHER]),
      .gather_rd_data_valid  (dma_rd_data_valid[DMA_RD_GATHER]),
      .gather_rd_data_ready  (dma_rd_data_ready[DMA_RD_GATHER]),
      .gather_rd_data        (dma_rd_data[DMA_RD_GATHER]),
      .restart_xlat_req_valid(xlat_req_valid[XLAT_RESTART]),
      .restart_xlat_req_ready(xlat_req_ready[XLAT_RESTART]),
      .restart_xlat_req      (xlat_req[XLAT_RESTART]),
      .restart_xlat_rsp_valid(xlat_rsp_valid[XLAT_RESTART]),
      .restart_xlat_rsp_ready(xlat_rsp_ready[XLAT_RESTART]),
      .restart_xlat_rsp      (xlat_rsp[XLAT_RESTART]),
      .restart_xlat_release  (xlat_release[XLAT_RESTART]),
      .restart_rd_req_valid  (dma_rd_req_valid[DMA_RD_RESTART]),
      .restart_rd_req_ready  (dma_rd_req_ready[DMA_RD_RESTART]),
      .restart_rd_req        (dma_rd_req[DMA_RD_RESTART]),
      .restart_rd_data_valid (dma_rd_data_valid[DMA_RD_RESTART]),
      .restart_rd_data_ready (dma_rd_data_ready[DMA_RD_RESTART]),
      .restart_rd_data       (dma_rd_data[DMA_RD_RESTART]),
      .restart_read_wait     (restart_read_wait),
      .rec_alloc_valid       (rec_alloc_valid),
      .rec_alloc_ready       (rec_alloc_ready),
      .rec_alloc             (rec_alloc),
      .sge_wr_valid          (sge_wr_valid),
      .sge_wr_ready          (sge_wr_ready),
      .sge_wr                (sge_wr),
      .rec_alloc_rsp_valid   (rec_alloc_rsp_valid),
      .rec_alloc_rsp_ready   (rec_alloc_rsp_ready),
      .rec_alloc_rsp         (rec_alloc_rsp),
      .rec_rd_valid          (rec_rd_valid),
      .rec_rd_ready          (rec_rd_ready),
      .rec_rd                (rec_rd),
      .rec_rd_rsp_valid      (rec_rd_rsp_valid),
      .rec_rd_rsp_ready      (rec_rd_rsp_ready),
      .rec_rd_rsp            (rec_rd_rsp),
      .rec_sge_valid         (rec_sge_valid),
      .rec_sge_ready         (rec_sge_ready),
      .rec_sge               (rec_sge),
      .restart_valid         (restart_valid),
      .restart_ready         (restart_ready),
      .restart               (restart),
      .sent_valid            (sent_valid),
      .sent_ready            (sent_ready),
      .sent                  (sent),
      .una_valid             (una_valid),
      .una                   (una),
      .tx_req_desc_valid     (tx_req_desc_valid),
      .tx_req_desc_ready     (tx_req_desc_ready),
      .tx_req_desc           (tx_req_desc),
      .tx_req_data_valid     (tx_req_data_valid),
      .tx_req_data_ready     (tx_req_data_ready),
      .tx_req_data           (tx_req_data),
      .tx_req_data_whole     (tx_req_data_whole),
      .tx_rtx_desc_valid     (tx_rtx_desc_valid),
      .tx_rtx_desc_ready     (tx_rtx_desc_ready),
      .tx_rtx_desc           (tx_rtx_desc),
      .tx_rtx_data_valid     (tx_rtx_data_valid),
      .tx_rtx_data_ready     (tx_rtx_data_ready),
      .tx_rtx_data           (tx_rtx_data),
      .tx_rtx_data_whole     (tx_rtx_data_whole),
      .hold                  (hold[HOLD_REQ])
  );

  // ---------------------------------------------------------------------------
  // Answer counts
  // ---------------------------------------------------------------------------

  // Registered once on their way to nr_rtx, which holds ACK expiries
  // against them and so only sees them late
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      answers_stored_q  <= '0;
      answers_dropped_q <= '0;
    end else begin
      answers_stored_q  <= answers_stored;
      answers_dropped_q <= answers_dropped;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker and timers
  // ---------------------------------------------------------------------------

  nr_rtx #(
      .Cfg(Cfg)
  ) u_rtx (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready[SLICE_RTX]),
      .slice_req           (slice_req),
      .slice_rsp_valid     (slice_rsp_valid[SLICE_RTX]),
      .slice_rsp           (slice_rsp[SLICE_RTX]),
      .rx_rsp_valid        (rx_rsp_valid),
      .rx_rsp_ready        (rx_rsp_ready),
      .rx_rsp              (rx_rsp),
      .rec_alloc_valid     (rec_alloc_valid),
      .rec_alloc_ready     (rec_alloc_ready),
      .rec_alloc           (rec_alloc),
      .sge_wr_valid        (sge_wr_valid),
      .sge_wr_ready        (sge_wr_ready),
      .sge_wr              (sge_wr),
      .rec_alloc_rsp_valid (rec_alloc_rsp_valid),
      .rec_alloc_rsp_ready (rec_alloc_rsp_ready),
      .rec_alloc_rsp       (rec_alloc_rsp),
      .rec_rd_valid        (rec_rd_valid),
      .rec_rd_ready        (rec_rd_ready),
      .rec_rd              (rec_rd),
      .rec_rd_rsp_valid    (rec_rd_rsp_valid),
      .rec_rd_rsp_ready    (rec_rd_rsp_ready),
      .rec_rd_rsp          (rec_rd_rsp),
      .rec_sge_valid       (rec_sge_valid),
      .rec_sge_ready       (rec_sge_ready),
      .rec_sge             (rec_sge),
      .restart_valid       (restart_valid),
      .restart_ready       (restart_ready),
      .restart             (restart),
      .sent_valid          (sent_valid),
      .sent_ready          (sent_ready),
      .sent                (sent),
      .una_valid           (una_valid),
      .una                 (una),
      .wake_valid          (wake_valid),
      .wake_ready          (wake_ready),
      .wake                (wake),
      .tmr_req_valid       (tmr_req_valid),
      .tmr_req_ready       (tmr_req_ready),
      .tmr_req             (tmr_req),
      .tmr_expiry_valid    (tmr_expiry_valid),
      .tmr_expiry_ready    (tmr_expiry_ready),
      .tmr_expiry          (tmr_expiry),
      .answers_stored      (answers_stored_q),
      .answers_dropped     (answers_dropped_q),
      .answers_acted       (answers_acted),
      .place_xlat_req_valid(xlat_req_valid[XLAT_RPLACE]),
      .place_xlat_req_ready(xlat_req_ready[XLAT_RPLACE]),
      .place_xlat_req      (xlat_req[XLAT_RPLACE]),
      .place_xlat_rsp_valid(xlat_rsp_valid[XLAT_RPLACE]),
      .place_xlat_rsp_ready(xlat_rsp_ready[XLAT_RPLACE]),
      .place_xlat_rsp      (xlat_rsp[XLAT_RPLACE]),
      .place_wr_req_valid  (dma_wr_req_valid[DMA_WR_RPLACE]),
      .place_wr_req_ready  (dma_wr_req_ready[DMA_WR_RPLACE]),
      .place_wr_req        (dma_wr_req[DMA_WR_RPLACE]),
      .place_wr_data_valid (dma_wr_data_valid[DMA_WR_RPLACE]),
      .place_wr_data_ready (dma_wr_data_ready[DMA_WR_RPLACE]),
      .place_wr_data       (dma_wr_data[DMA_WR_RPLACE]),
      .place_wr_done_valid (dma_wr_done_valid[DMA_WR_RPLACE]),
      .place_wr_done       (dma_wr_done[DMA_WR_RPLACE]),
      .place_wr_read_valid (dma_wr_read_valid[DMA_WR_RPLACE]),
      .rxb_free_valid      (rxb_free_valid[RXB_FREE_RTX]),
      .rxb_free_ready      (rxb_free_ready[RXB_FREE_RTX]),
      .rxb_free            (rxb_free[RXB_FREE_RTX]),
      .cq_valid            (cq_req_valid[CQ_SRC_RTX]),
      .cq_ready            (cq_req_ready[CQ_SRC_RTX]),
      .cq                  (cq_req[CQ_SRC_RTX]),
      .uevent_valid        (uevent_valid[UEV_SRC_RTX]),
      .uevent_ready        (uevent_ready[UEV_SRC_RTX]),
      .uevent              (uevent[UEV_SRC_RTX]),
      .hold                (hold[HOLD_RTX]),
      .counters            (rtx_counters)
  );

  nr_tmr #(
      .Cfg(Cfg)
  ) u_tmr (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .csr             (csr),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr          (tbl_wr),
      .tmr_req_valid   (tmr_req_valid),
      .tmr_req_ready   (tmr_req_ready),
      .tmr_req         (tmr_req),
      .tmr_expiry_valid(tmr_expiry_valid),
      .tmr_expiry_ready(tmr_expiry_ready),
      .tmr_expiry      (tmr_expiry),
      .hold            (hold[HOLD_TMR])
  );

  // ---------------------------------------------------------------------------
  // Responder
  // ---------------------------------------------------------------------------

  nr_rsp #(
      .Cfg(Cfg)
  ) u_rsp (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .csr                 (csr),
      .tbl_wr_valid        (tbl_wr_valid),
      .tbl_wr              (tbl_wr),
      .slice_req_valid     (slice_req_valid),
      .slice_req_ready     (slice_req_ready[SLICE_RSP]),
      .slice_req           (slice_req),
      .slice_rsp_valid     (slice_rsp_valid[SLICE_RSP]),
      .slice_rsp           (slice_rsp[SLICE_RSP]),
      .rx_req_valid        (rx_req_valid),
      .rx_req_ready        (rx_req_ready),
      .rx_req              (rx_req),
      .rsp_op_valid        (rsp_op_valid),
      .rsp_op_ready        (rsp_op_ready),
      .rsp_op              (rsp_op),
      .rwqe_rd_req_valid   (dma_rd_req_valid[DMA_RD_RWQE]),
      .rwqe_rd_req_ready   (dma_rd_req_ready[DMA_RD_RWQE]),
      .rwqe_rd_req         (dma_rd_req[DMA_RD_RWQE]),
      .rwqe_rd_data_valid  (dma_rd_data_valid[DMA_RD_RWQE]),
      .rwqe_rd_data_ready  (dma_rd_data_ready[DMA_RD_RWQE]),
      .rwqe_rd_data        (dma_rd_data[DMA_RD_RWQE]),
      .place_xlat_req_valid(xlat_req_valid[XLAT_PLACE]),
      .place_xlat_req_ready(xlat_req_ready[XLAT_PLACE]),
      .place_xlat_req      (xlat_req[XLAT_PLACE]),
      .place_xlat_rsp_valid(xlat_rsp_valid[XLAT_PLACE]),
      .place_xlat_rsp_ready(xlat_rsp_ready[XLAT_PLACE]),
      .place_xlat_rsp      (xlat_rsp[XLAT_PLACE]),
      .place_xlat_release  (xlat_release[XLAT_PLACE]),
      .place_wr_req_valid  (dma_wr_req_valid[DMA_WR_PLACE]),
      .place_wr_req_ready  (dma_wr_req_ready[DMA_WR_PLACE]),
      .place_wr_req        (dma_wr_req[DMA_WR_PLACE]),
      .place_wr_done_valid (dma_wr_done_valid[DMA_WR_PLACE]),
      .place_wr_done       (dma_wr_done[DMA_WR_PLACE]),
      .place_wr_read_valid (dma_wr_read_valid[DMA_WR_PLACE]),
      .place_wr_read_tag   (dma_wr_read_tag[DMA_WR_PLACE]),
      .rxb_free_valid      (rxb_free_valid[RXB_FREE_RSP]),
      .rxb_free_ready      (rxb_free_ready[RXB_FREE_RSP]),
      .rxb_free            (rxb_free[RXB_FREE_RSP]),
      .cq_valid            (cq_req_valid[CQ_SRC_RSP]),
      .cq_ready            (cq_req_ready[CQ_SRC_RSP]),
      .cq                  (cq_req[CQ_SRC_RSP]),
      .uevent_valid        (uevent_valid[UEV_SRC_RSP]),
      .uevent_ready        (uevent_ready[UEV_SRC_RSP]),
      .uevent              (uevent[UEV_SRC_RSP]),
      .rdat_error_valid    (rdat_error_valid),
      .rdat_error_ready    (rdat_error_ready),
      .rdat_error          (rdat_error),
      .hold                (hold[HOLD_RSP]),
      .counters            (rsp_counters)
  );

  nr_rdat #(
      .Cfg(Cfg)
  ) u_rdat (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .csr                (csr),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready[SLICE_RDAT]),
      .slice_req          (slice_req),
      .slice_rsp_valid    (slice_rsp_valid[SLICE_RDAT]),
      .slice_rsp          (slice_rsp[SLICE_RDAT]),
      .rsp_op_valid       (rsp_op_valid),
      .rsp_op_ready       (rsp_op_ready),
      .rsp_op             (rsp_op),
      .qp_error_valid     (rdat_error_valid),
      .qp_error_ready     (rdat_error_ready),
      .qp_error           (rdat_error),
      .tx_ack_desc_valid  (tx_ack_desc_valid),
      .tx_ack_desc_ready  (tx_ack_desc_ready),
      .tx_ack_desc        (tx_ack_desc),
      .tx_rsp_desc_valid  (tx_rsp_desc_valid),
      .tx_rsp_desc_ready  (tx_rsp_desc_ready),
      .tx_rsp_desc        (tx_rsp_desc),
      .tx_rsp_data_valid  (tx_rsp_data_valid),
      .tx_rsp_data_ready  (tx_rsp_data_ready),
      .tx_rsp_data        (tx_rsp_data),
      .tx_rsp_data_whole  (tx_rsp_data_whole),
      .read_xlat_req_valid(xlat_req_valid[XLAT_RDAT]),
      .read_xlat_req_ready(xlat_req_ready[XLAT_RDAT]),
      .read_xlat_req      (xlat_req[XLAT_RDAT]),
      .read_xlat_rsp_valid(xlat_rsp_valid[XLAT_RDAT]),
      .read_xlat_rsp_ready(xlat_rsp_ready[XLAT_RDAT]),
      .read_xlat_rsp      (xlat_rsp[XLAT_RDAT]),
      .read_xlat_release  (xlat_release[XLAT_RDAT]),
      .read_rd_req_valid  (dma_rd_req_valid[DMA_RD_RDAT]),
      .read_rd_req_ready  (dma_rd_req_ready[DMA_RD_RDAT]),
      .read_rd_req        (dma_rd_req[DMA_RD_RDAT]),
      .read_rd_data_valid (dma_rd_data_valid[DMA_RD_RDAT]),
      .read_rd_data_ready (dma_rd_data_ready[DMA_RD_RDAT]),
      .read_rd_data       (dma_rd_data[DMA_RD_RDAT]),
      .atomic_req_valid   (atomic_req_valid),
      .atomic_req_ready   (atomic_req_ready),
      .atomic_req         (atomic_req),
      .atomic_rsp_valid   (atomic_rsp_valid),
      .atomic_rsp_ready   (atomic_rsp_ready),
      .atomic_rsp         (atomic_rsp),
      .ring_rd_req_valid  (dma_rd_req_valid[DMA_RD_RING]),
      .ring_rd_req_ready  (dma_rd_req_ready[DMA_RD_RING]),
      .ring_rd_req        (dma_rd_req[DMA_RD_RING]),
      .ring_rd_data_valid (dma_rd_data_valid[DMA_RD_RING]),
      .ring_rd_data_ready (dma_rd_data_ready[DMA_RD_RING]),
      .ring_rd_data       (dma_rd_data[DMA_RD_RING]),
      .ring_wr_req_valid  (dma_wr_req_valid[DMA_WR_RING]),
      .ring_wr_req_ready  (dma_wr_req_ready[DMA_WR_RING]),
      .ring_wr_req        (dma_wr_req[DMA_WR_RING]),
      .ring_wr_data_valid (dma_wr_data_valid[DMA_WR_RING]),
      .ring_wr_data_ready (dma_wr_data_ready[DMA_WR_RING]),
      .ring_wr_data       (dma_wr_data[DMA_WR_RING]),
      .ring_wr_done_valid (dma_wr_done_valid[DMA_WR_RING]),
      .ring_wr_done       (dma_wr_done[DMA_WR_RING]),
      .hold               (hold[HOLD_RDAT])
  );

  // ---------------------------------------------------------------------------
  // Keys and translation
  // ---------------------------------------------------------------------------

  nr_mpt #(
      .Cfg(Cfg)
  ) u_mpt (
      .clk             (clk),
      .rst_n           (core_rst_n),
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
      .pt_rd_req_valid (dma_rd_req_valid[DMA_RD_MPT]),
      .pt_rd_req_ready (dma_rd_req_ready[DMA_RD_MPT]),
      .pt_rd_req       (dma_rd_req[DMA_RD_MPT]),
      .pt_rd_data_valid(dma_rd_data_valid[DMA_RD_MPT]),
      .pt_rd_data_ready(dma_rd_data_ready[DMA_RD_MPT]),
      .pt_rd_data      (dma_rd_data[DMA_RD_MPT]),
      .dma_epoch       (dma_epoch),
      .dma_answer      (dma_answer),
      .dma_answer_len  (dma_answer_len),
      .dma_epoch_busy  (dma_epoch_busy),
      .counters        (mpt_counters)
  );

  // ---------------------------------------------------------------------------
  // Host DMA
  // ---------------------------------------------------------------------------

  nr_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .rd_req_valid     (dma_rd_req_valid),
      .rd_req_ready     (dma_rd_req_ready),
      .rd_req           (dma_rd_req),
      .rd_data_valid    (dma_rd_data_valid),
      .rd_data_ready    (dma_rd_data_ready),
      .rd_data          (dma_rd_data),
      .payload_hold     (restart_read_wait),
      .wr_req_valid     (dma_wr_req_valid),
      .wr_req_ready     (dma_wr_req_ready),
      .wr_req           (dma_wr_req),
      .wr_data_valid    (dma_wr_data_valid),
      .wr_data_ready    (dma_wr_data_ready),
      .wr_data          (dma_wr_data),
      .wr_done_valid    (dma_wr_done_valid),
      .wr_done          (dma_wr_done),
      .wr_read_valid    (dma_wr_read_valid),
      .wr_read_tag      (dma_wr_read_tag),
      .atomic_req_valid (atomic_req_valid),
      .atomic_req_ready (atomic_req_ready),
      .atomic_req       (atomic_req),
      .atomic_rsp_valid (atomic_rsp_valid),
      .atomic_rsp_ready (atomic_rsp_ready),
      .atomic_rsp       (atomic_rsp),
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
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .epoch            (dma_epoch),
      .xlat_answer      (dma_answer),
      .xlat_answer_len  (dma_answer_len),
      .xlat_release     (xlat_release),
      .epoch_busy       (dma_epoch_busy),
      .counters         (dma_counters)
  );

  // ---------------------------------------------------------------------------
  // Completion queues
  // ---------------------------------------------------------------------------

  nr_cq #(
      .Cfg(Cfg)
  ) u_cq (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .cq_cmd_valid     (cq_cmd_valid),
      .cq_cmd_ready     (cq_cmd_ready),
      .cq_cmd           (cq_cmd),
      .cq_cmd_rsp_valid (cq_cmd_rsp_valid),
      .cq_cmd_rsp       (cq_cmd_rsp),
      .cq_req_valid     (cq_req_valid),
      .cq_req_ready     (cq_req_ready),
      .cq_req           (cq_req),
      .cqe_wr_req_valid (dma_wr_req_valid[DMA_WR_CQE]),
      .cqe_wr_req_ready (dma_wr_req_ready[DMA_WR_CQE]),
      .cqe_wr_req       (dma_wr_req[DMA_WR_CQE]),
      .cqe_wr_data_valid(dma_wr_data_valid[DMA_WR_CQE]),
      .cqe_wr_data_ready(dma_wr_data_ready[DMA_WR_CQE]),
      .cqe_wr_data      (dma_wr_data[DMA_WR_CQE]),
      .cqe_wr_done_valid(dma_wr_done_valid[DMA_WR_CQE]),
      .cqe_wr_done      (dma_wr_done[DMA_WR_CQE]),
      .uevent_valid     (uevent_valid[UEV_SRC_CQ]),
      .uevent_ready     (uevent_ready[UEV_SRC_CQ]),
      .uevent           (uevent[UEV_SRC_CQ]),
      .ev_msix_valid    (ev_msix_valid),
      .ev_msix_ready    (ev_msix_ready),
      .ev_msix          (ev_msix),
      .msix_valid       (msix_valid),
      .msix_ready       (msix_ready),
      .msix_vector      (msix_vector),
      .sq_done_valid    (sq_done_valid),
      .sq_done_qpn      (sq_done_qpn),
      .sq_done_index    (sq_done_index),
      .cq_progress      (cq_progress),
      .counters         (cq_counters)
  );

  // ---------------------------------------------------------------------------
  // Packet path
  // ---------------------------------------------------------------------------

  nr_pkt #(
      .Cfg(Cfg)
  ) u_pkt (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .csr              (csr),
      .tbl_wr_valid     (tbl_wr_valid),
      .tbl_wr           (tbl_wr),
      .slice_req_valid  (slice_req_valid),
      .slice_req_ready  (slice_req_ready[SLICE_PKT]),
      .slice_req        (slice_req),
      .slice_rsp_valid  (slice_rsp_valid[SLICE_PKT]),
      .slice_rsp        (slice_rsp[SLICE_PKT]),
      .tx_ack_desc_valid(tx_ack_desc_valid),
      .tx_ack_desc_ready(tx_ack_desc_ready),
      .tx_ack_desc      (tx_ack_desc),
      .tx_rtx_desc_valid(tx_rtx_desc_valid),
      .tx_rtx_desc_ready(tx_rtx_desc_ready),
      .tx_rtx_desc      (tx_rtx_desc),
      .tx_rtx_data_valid(tx_rtx_data_valid),
      .tx_rtx_data_ready(tx_rtx_data_ready),
      .tx_rtx_data      (tx_rtx_data),
      .tx_rtx_data_whole(tx_rtx_data_whole),
      .tx_rsp_desc_valid(tx_rsp_desc_valid),
      .tx_rsp_desc_ready(tx_rsp_desc_ready),
      .tx_rsp_desc      (tx_rsp_desc),
      .tx_rsp_data_valid(tx_rsp_data_valid),
      .tx_rsp_data_ready(tx_rsp_data_ready),
      .tx_rsp_data      (tx_rsp_data),
      .tx_rsp_data_whole(tx_rsp_data_whole),
      .tx_req_desc_valid(tx_req_desc_valid),
      .tx_req_desc_ready(tx_req_desc_ready),
      .tx_req_desc      (tx_req_desc),
      .tx_req_data_valid(tx_req_data_valid),
      .tx_req_data_ready(tx_req_data_ready),
      .tx_req_data      (tx_req_data),
      .tx_req_data_whole(tx_req_data_whole),
      .m_axis_tx_tdata  (m_axis_tx_tdata),
      .m_axis_tx_tkeep  (m_axis_tx_tkeep),
      .m_axis_tx_tlast  (m_axis_tx_tlast),
      .m_axis_tx_tvalid (m_axis_tx_tvalid),
      .m_axis_tx_tready (m_axis_tx_tready),
      .s_axis_rx_tdata  (s_axis_rx_tdata),
      .s_axis_rx_tkeep  (s_axis_rx_tkeep),
      .s_axis_rx_tlast  (s_axis_rx_tlast),
      .s_axis_rx_tuser  (s_axis_rx_tuser),
      .s_axis_rx_tvalid (s_axis_rx_tvalid),
      .s_axis_rx_tready (s_axis_rx_tready),
      .rx_request_valid (rx_request_valid),
      .rx_request_ready (rx_request_ready),
      .rx_request       (rx_request),
      .rx_answer_valid  (rx_answer_valid),
      .rx_answer_ready  (rx_answer_ready),
      .rx_answer        (rx_answer),
      .answers_stored   (answers_stored),
      .rxb_free_valid   (rxb_free_valid),
      .rxb_free_ready   (rxb_free_ready),
      .rxb_free         (rxb_free),
      .rxb_rd_req_valid (rxb_rd_req_valid),
      .rxb_rd_req_ready (rxb_rd_req_ready),
      .rxb_rd_req       (rxb_rd_req),
      .rxb_rd_data_valid(rxb_rd_data_valid),
      .rxb_rd_data_ready(rxb_rd_data_ready),
      .rxb_rd_data      (rxb_rd_data),
      .counters         (pkt_counters)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Answers between nr_pkt and the tracker decision: the nr_pkt answer
  // queue, the nr_ctx answer lane, lookup stages, park queue and response
  // queue, and the nr_rtx response queue
  localparam int unsigned RowBytes = 2 * DATA_W / 8;
  localparam int unsigned AnswerQueueDepth = 2 * (Cfg.rx_answer_bytes / RowBytes) +
      Cfg.rxbuf_bytes / RowBytes / 4;
  localparam int unsigned AnswerPathDepth = AnswerQueueDepth + 4 + 2 + Cfg.park_depth + 4 + 2;

  nr_answer_count_t answers_in_path;

  // Every count is taken from its unit's own register, one cycle after the
  // event, so their difference is exact. A miscount below zero wraps high.
  assign answers_in_path = answers_stored - answers_dropped - answers_acted;

  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  answers_in_path_bounded :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      32'(answers_in_path) <= AnswerPathDepth)
  else $error("nr_top %0d answers counted in the answer path, which holds %0d",
              answers_in_path, AnswerPathDepth);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
