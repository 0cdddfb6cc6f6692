// =============================================================================
// nr_req_lanes.sv
// Request and retransmission lanes with their epochs
// =============================================================================

module nr_req_lanes
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type msg_t = logic,
    parameter type rec_rd_req_t = nr_rec_rd_req_t,
    parameter type rec_rd_rsp_t = nr_rec_rd_rsp_t,
    parameter type sent_t = nr_sent_t,
    parameter type tx_desc_t = nr_tx_desc_t,
    parameter int unsigned EpochW = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] ackreq_period,

    // Epoch writes from the slice pipeline
    input logic                  epoch_wr_valid,
    input nr_slot_t              epoch_wr_slot,
    input logic     [EpochW-1:0] epoch_wr_value,

    // Committed messages and staged SGEs for the request lane
    input  logic          normal_msg_valid,
    output logic          normal_msg_ready,
    input  msg_t          normal_msg,
    input  logic          normal_sge_valid,
    output logic          stage_ready,
    input  nr_sge_t       normal_sge,
    input  logic          normal_commit_valid,
    output logic          normal_commit_ready,
    input  logic          normal_commit_drop,
    input  logic    [4:0] normal_commit_count,

    // Message retired by the request lane
    output logic     msg_dec,
    output nr_slot_t msg_dec_slot,

    // Translation errors of both lanes
    output logic         error_in_valid,
    input  logic         error_pop,
    output nr_req_fail_t error_head,

    // Restart engine
    input  logic                  start_valid,
    input  nr_slot_t              start_slot,
    input  nr_rec_t               start_rec,
    input  nr_psn_t               start_psn,
    input  logic     [       2:0] start_pmtu,
    input  logic     [  PD_W-1:0] start_pd,
    input  logic     [EpochW-1:0] start_epoch,
    output logic                  restart_busy,
    output logic                  restart_finish,
    input  logic                  restart_finish_ready,
    output nr_slot_t              restart_finish_slot,

    output logic         rec_rd_valid,
    input  logic         rec_rd_ready,
    output rec_rd_req_t  rec_rd,
    input  logic         rec_rd_rsp_valid,
    output logic         rec_rd_rsp_ready,
    input  rec_rd_rsp_t  rec_rd_rsp,
    input  logic         rec_sge_valid,
    output logic         rec_sge_ready,
    input  nr_sge_beat_t rec_sge,

    // Gather translation and reads
    output logic            gather_xlat_req_valid,
    input  logic            gather_xlat_req_ready,
    output nr_xlat_req_t    gather_xlat_req,
    input  logic            gather_xlat_rsp_valid,
    output logic            gather_xlat_rsp_ready,
    input  nr_xlat_rsp_t    gather_xlat_rsp,
    output nr_xlat_release_t gather_xlat_release,
    output logic            gather_rd_req_valid,
    input  logic            gather_rd_req_ready,
    output nr_dma_rd_req_t  gather_rd_req,
    input  logic            gather_rd_data_valid,
    output logic            gather_rd_data_ready,
    input  nr_dma_rd_data_t gather_rd_data,

    // Restart gather translation and reads
    output logic            restart_xlat_req_valid,
    input  logic            restart_xlat_req_ready,
    output nr_xlat_req_t    restart_xlat_req,
    input  logic            restart_xlat_rsp_valid,
    output logic            restart_xlat_rsp_ready,
    input  nr_xlat_rsp_t    restart_xlat_rsp,
    output nr_xlat_release_t restart_xlat_release,
    output logic            restart_rd_req_valid,
    input  logic            restart_rd_req_ready,
    output nr_dma_rd_req_t  restart_rd_req,
    input  logic            restart_rd_data_valid,
    output logic            restart_rd_data_ready,
    input  nr_dma_rd_data_t restart_rd_data,

    output logic  sent_valid,
    input  logic  sent_ready,
    output sent_t sent,

    // Oldest unacknowledged PSN of a slot, from nr_rtx
    input logic    una_valid,
    input nr_una_t una,

    output logic     tx_req_desc_valid,
    input  logic     tx_req_desc_ready,
    output tx_desc_t tx_req_desc,
    output logic     tx_req_data_valid,
    input  logic     tx_req_data_ready,
    output nr_beat_t tx_req_data,
    output logic     tx_req_data_whole,
    output logic     tx_rtx_desc_valid,
    input  logic     tx_rtx_desc_ready,
    output tx_desc_t tx_rtx_desc,
    output logic     tx_rtx_data_valid,
    input  logic     tx_rtx_data_ready,
    output nr_beat_t tx_rtx_data,
    output logic     tx_rtx_data_whole
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);

  // ---------------------------------------------------------------------------
  // Epochs seen by the lanes
  // ---------------------------------------------------------------------------

  nr_slot_t              normal_epoch_slot;
  logic     [EpochW-1:0] normal_epoch;
  nr_slot_t              rtx_epoch_slot;
  logic     [EpochW-1:0] rtx_epoch;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(EpochW)
  ) u_epoch_normal (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (epoch_wr_valid),
      .waddr(SlotIdxW'(epoch_wr_slot)),
      .wdata(epoch_wr_value),
      .re   (1'b1),
      .raddr(SlotIdxW'(normal_epoch_slot)),
      .rdata(normal_epoch)
  );

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(EpochW)
  ) u_epoch_rtx (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (epoch_wr_valid),
      .waddr(SlotIdxW'(epoch_wr_slot)),
      .wdata(epoch_wr_value),
      .re   (1'b1),
      .raddr(SlotIdxW'(rtx_epoch_slot)),
      .rdata(rtx_epoch)
  );

  // The resend lane reads the oldest unacknowledged PSN with the epoch
  nr_psn_t rtx_una_psn;

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width(PSN_W)
  ) u_una_rtx (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (una_valid),
      .waddr(SlotIdxW'(una.slot)),
      .wdata(una.psn),
      .re   (1'b1),
      .raddr(SlotIdxW'(rtx_epoch_slot)),
      .rdata(rtx_una_psn)
  );

  // ---------------------------------------------------------------------------
  // Request lane
  // ---------------------------------------------------------------------------

  logic         normal_sent_valid;
  logic         normal_sent_ready;
  nr_sent_t     normal_sent;
  logic         normal_stale_offer;
  logic         normal_error;
  nr_req_fail_t normal_error_info;

  nr_req_gather #(
      .msg_t    (msg_t),
      .BufBytes (Cfg.txbuf_bytes),
      .PktDepth (256),
      .SgeDepth (128),
      .ReadDepth(192),
      .XlatDepth(64),
      .EpochW   (EpochW),
      .DropAcked(1'b0)
  ) u_normal (
      .clk           (clk),
      .rst_n         (rst_n),
      .ackreq_period (ackreq_period),
      .msg_valid     (normal_msg_valid),
      .msg_ready     (normal_msg_ready),
      .msg           (normal_msg),
      .sge_valid     (normal_sge_valid),
      .sge_ready     (stage_ready),
      .sge           (normal_sge),
      .commit_valid  (normal_commit_valid),
      .commit_ready  (normal_commit_ready),
      .commit_drop   (normal_commit_drop),
      .commit_count  (normal_commit_count),
      .xlat_req_valid(gather_xlat_req_valid),
      .xlat_req_ready(gather_xlat_req_ready),
      .xlat_req      (gather_xlat_req),
      .xlat_rsp_valid(gather_xlat_rsp_valid),
      .xlat_rsp_ready(gather_xlat_rsp_ready),
      .xlat_rsp      (gather_xlat_rsp),
      .xlat_release  (gather_xlat_release),
      .rd_req_valid  (gather_rd_req_valid),
      .rd_req_ready  (gather_rd_req_ready),
      .rd_req        (gather_rd_req),
      .rd_data_valid (gather_rd_data_valid),
      .rd_data_ready (gather_rd_data_ready),
      .rd_data       (gather_rd_data),
      .tx_desc_valid (tx_req_desc_valid),
      .tx_desc_ready (tx_req_desc_ready),
      .tx_desc       (tx_req_desc),
      .tx_data_valid (tx_req_data_valid),
      .tx_data_ready (tx_req_data_ready),
      .tx_data       (tx_req_data),
      .tx_data_whole (tx_req_data_whole),
      .sent_valid    (normal_sent_valid),
      .sent_ready    (normal_sent_ready),
      .sent          (normal_sent),
      .stale_offer   (normal_stale_offer),
      .offer_hold    (1'b0),
      .epoch_slot    (normal_epoch_slot),
      .epoch_value   (normal_epoch),
      .una_psn       ('0),
      .done_valid    (msg_dec),
      .done_slot     (msg_dec_slot),
      .error_valid   (normal_error),
      .error         (normal_error_info)
  );

  // Translation errors of both lanes wait for their turn in the slice
  // pipeline. A lane reports at most one error per message, and a QP stops
  // after its first, so eight entries each cover every QP in flight.
  logic                           errors_ready;
  logic                           rtx_errors_ready;
  logic                           normal_error_valid;
  logic                           normal_error_pop;
  nr_req_fail_t                   normal_error_head;
  logic                           rtx_error;
  nr_req_fail_t                   rtx_error_info;
  logic                           rtx_error_valid;
  logic                           rtx_error_pop;
  nr_req_fail_t                   rtx_error_head;
  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic         [$clog2(8+1)-1:0] errors_count_unused;
  logic         [$clog2(8+1)-1:0] rtx_errors_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (nr_req_fail_t),
      .Depth(8)
  ) u_errors (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(normal_error),
      .push_ready(errors_ready),
      .push_data (normal_error_info),
      .pop_valid (normal_error_valid),
      .pop_ready (normal_error_pop),
      .pop_data  (normal_error_head),
      .count     (errors_count_unused)
  );

  nr_fifo #(
      .T    (nr_req_fail_t),
      .Depth(8)
  ) u_rtx_errors (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rtx_error),
      .push_ready(rtx_errors_ready),
      .push_data (rtx_error_info),
      .pop_valid (rtx_error_valid),
      .pop_ready (rtx_error_pop),
      .pop_data  (rtx_error_head),
      .count     (rtx_errors_count_unused)
  );

  assign error_in_valid   = normal_error_valid || rtx_error_valid;
  assign error_head       = normal_error_valid ? normal_error_head : rtx_error_head;
  assign normal_error_pop = error_pop && normal_error_valid;
  assign rtx_error_pop    = error_pop && !normal_error_valid;

  // ---------------------------------------------------------------------------
  // Retransmission lane
  // ---------------------------------------------------------------------------

  logic           rtx_msg_valid;
  logic           rtx_msg_ready;
  msg_t           rtx_msg;
  logic           rtx_sge_valid;
  logic           rtx_sge_ready;
  nr_sge_t        rtx_sge;
  logic           rtx_commit_valid;
  logic           rtx_commit_ready;
  logic     [4:0] rtx_commit_count;
  logic           rtx_done;
  nr_slot_t       rtx_done_slot;
  logic           rtx_sent_valid;
  logic           rtx_sent_ready;
  nr_sent_t       rtx_sent;
  // The request lane is never held, so the resend lane's flag is not used
  // verilator lint_off UNUSEDSIGNAL
  logic           rtx_stale_offer_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_req_restart #(
      .msg_t       (msg_t),
      .rec_rd_req_t(rec_rd_req_t),
      .rec_rd_rsp_t(rec_rd_rsp_t),
      .EpochW      (EpochW)
  ) u_restart (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_slot      (start_slot),
      .start_rec       (start_rec),
      .start_psn       (start_psn),
      .start_pmtu      (start_pmtu),
      .start_pd        (start_pd),
      .start_epoch     (start_epoch),
      .busy            (restart_busy),
      .finish_valid    (restart_finish),
      .finish_ready    (restart_finish_ready),
      .finish_slot     (restart_finish_slot),
      .rec_rd_valid    (rec_rd_valid),
      .rec_rd_ready    (rec_rd_ready),
      .rec_rd          (rec_rd),
      .rec_rd_rsp_valid(rec_rd_rsp_valid),
      .rec_rd_rsp_ready(rec_rd_rsp_ready),
      .rec_rd_rsp      (rec_rd_rsp),
      .rec_sge_valid   (rec_sge_valid),
      .rec_sge_ready   (rec_sge_ready),
      .rec_sge         (rec_sge),
      .msg_valid       (rtx_msg_valid),
      .msg_ready       (rtx_msg_ready),
      .msg             (rtx_msg),
      .sge_valid       (rtx_sge_valid),
      .sge_ready       (rtx_sge_ready),
      .sge             (rtx_sge),
      .commit_valid    (rtx_commit_valid),
      .commit_ready    (rtx_commit_ready),
      .commit_count    (rtx_commit_count),
      .lane_done       (rtx_done),
      .lane_done_slot  (rtx_done_slot)
  );

  nr_req_gather #(
      .msg_t    (msg_t),
      .BufBytes (8192),
      .PktDepth (32),
      .SgeDepth (32),
      .ReadDepth(32),
      .XlatDepth(16),
      .EpochW   (EpochW),
      .DropAcked(1'b1)
  ) u_rtx (
      .clk           (clk),
      .rst_n         (rst_n),
      .ackreq_period (ackreq_period),
      .msg_valid     (rtx_msg_valid),
      .msg_ready     (rtx_msg_ready),
      .msg           (rtx_msg),
      .sge_valid     (rtx_sge_valid),
      .sge_ready     (rtx_sge_ready),
      .sge           (rtx_sge),
      .commit_valid  (rtx_commit_valid),
      .commit_ready  (rtx_commit_ready),
      .commit_drop   (1'b0),
      .commit_count  (rtx_commit_count),
      .xlat_req_valid(restart_xlat_req_valid),
      .xlat_req_ready(restart_xlat_req_ready),
      .xlat_req      (restart_xlat_req),
      .xlat_rsp_valid(restart_xlat_rsp_valid),
      .xlat_rsp_ready(restart_xlat_rsp_ready),
      .xlat_rsp      (restart_xlat_rsp),
      .xlat_release  (restart_xlat_release),
      .rd_req_valid  (restart_rd_req_valid),
      .rd_req_ready  (restart_rd_req_ready),
      .rd_req        (restart_rd_req),
      .rd_data_valid (restart_rd_data_valid),
      .rd_data_ready (restart_rd_data_ready),
      .rd_data       (restart_rd_data),
      .tx_desc_valid (tx_rtx_desc_valid),
      .tx_desc_ready (tx_rtx_desc_ready),
      .tx_desc       (tx_rtx_desc),
      .tx_data_valid (tx_rtx_data_valid),
      .tx_data_ready (tx_rtx_data_ready),
      .tx_data       (tx_rtx_data),
      .tx_data_whole (tx_rtx_data_whole),
      .sent_valid    (rtx_sent_valid),
      .sent_ready    (rtx_sent_ready),
      .sent          (rtx_sent),
      .stale_offer   (rtx_stale_offer_unused),
      .offer_hold    (normal_stale_offer),
      .epoch_slot    (rtx_epoch_slot),
      .epoch_value   (rtx_epoch),
      .una_psn       (rtx_una_psn),
      .done_valid    (rtx_done),
      .done_slot     (rtx_done_slot),
      .error_valid   (rtx_error),
      .error         (rtx_error_info)
  );

  // Sent reports of both lanes share one port, retransmissions first. A
  // request-lane report that is stalled keeps the port until it is taken,
  // because a retransmission arriving behind it must not replace it.
  logic sent_hold_normal_q;
  logic sent_pick_rtx;

  assign sent_pick_rtx     = rtx_sent_valid && !sent_hold_normal_q;
  assign sent_valid        = rtx_sent_valid || normal_sent_valid;
  assign sent              = sent_pick_rtx ? rtx_sent : normal_sent;
  assign rtx_sent_ready    = sent_ready && sent_pick_rtx;
  assign normal_sent_ready = sent_ready && !sent_pick_rtx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_hold_normal_q <= 1'b0;
    end else begin
      sent_hold_normal_q <= normal_sent_valid && !sent_pick_rtx && !sent_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  error_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) normal_error |-> errors_ready)
  else $error("nr_req_lanes translation error lost");

  rtx_error_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) rtx_error |-> rtx_errors_ready)
  else $error("nr_req_lanes resend translation error lost");

  sent_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid && !sent_ready |=> sent_valid && $stable(
      sent
  ))
  else $error("nr_req_lanes sent report changed under stall");

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !restart_busy)
  else $error("nr_req_lanes restart started while the engine is busy");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
