// =============================================================================
// nr_rsp.sv
// Responder checks, receive WQEs and payload placement
// =============================================================================

module nr_rsp
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rx_slot_desc_t = nr_rx_slot_desc_t,
    parameter type rsp_op_t = nr_rsp_op_t,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // No register field applies to the responder checks
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t    csr,
    // verilator lint_on UNUSEDSIGNAL
    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Requests and RQ doorbells from nr_ctx
    input  logic          rx_req_valid,
    output logic          rx_req_ready,
    input  rx_slot_desc_t rx_req,

    // Response obligations to nr_rdat, in PSN order per QP
    output logic    rsp_op_valid,
    input  logic    rsp_op_ready,
    output rsp_op_t rsp_op,

    // Receive WQE reads
    output logic            rwqe_rd_req_valid,
    input  logic            rwqe_rd_req_ready,
    output nr_dma_rd_req_t  rwqe_rd_req,
    input  logic            rwqe_rd_data_valid,
    output logic            rwqe_rd_data_ready,
    input  nr_dma_rd_data_t rwqe_rd_data,

    // Placement
    output logic            place_xlat_req_valid,
    input  logic            place_xlat_req_ready,
    output nr_xlat_req_t    place_xlat_req,
    input  logic            place_xlat_rsp_valid,
    output logic            place_xlat_rsp_ready,
    input  nr_xlat_rsp_t    place_xlat_rsp,
    output nr_xlat_release_t place_xlat_release,
    output logic            place_wr_req_valid,
    input  logic            place_wr_req_ready,
    output nr_dma_wr_req_t  place_wr_req,
    input  logic            place_wr_done_valid,
    input  nr_dma_wr_done_t place_wr_done,
    input  logic            place_wr_read_valid,
    input  nr_tag_t         place_wr_read_tag,

    // RX buffer release
    output logic         rxb_free_valid,
    input  logic         rxb_free_ready,
    output nr_rxb_span_t rxb_free,

    // Receive completions and errors
    output logic       cq_valid,
    input  logic       cq_ready,
    output cq_req_t    cq,
    output logic       uevent_valid,
    input  logic       uevent_ready,
    output nr_uevent_t uevent,

    // QP errors found by nr_rdat, raised on uevent
    input  logic       rdat_error_valid,
    output logic       rdat_error_ready,
    input  nr_uevent_t rdat_error,

    output logic [Cfg.num_slots-1:0] hold,
    output logic [CNT_RSP_NUM-1:0][STAT_W-1:0] counters
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned PlaceEntries = 64;
  localparam int unsigned PipeLive = 11;

  // ---------------------------------------------------------------------------
  // Internal formats
  // ---------------------------------------------------------------------------

  // Responder slice, one RAM word per slot
  typedef struct packed {
    logic [2:0]         state;
    nr_psn_t            epsn;
    logic [MSN_W-1:0]   msn;
    logic               nak_sent;
    logic               send_busy;
    logic               write_busy;
    logic [2:0]         pmtu;
    logic [3:0] access;
    logic [4:0]         min_rnr_timer;
    logic [7:0]         max_dest_rd_atomic;
    logic [4:0]         ring_head;
    logic [4:0]         ring_count;
    logic [15:0]        pkey_index;
    logic [7:0]         sgid_index;
    logic [31:0]        dgid_low;
    nr_idx_t            rq_pi;
    nr_idx_t            rq_ci;
    logic [3:0]         rq_log_depth;
    logic [3:0]         rq_log_stride;
    logic [63:0]        rq_base;
    logic [31:0]        recv_offset;
    logic [63:0]        write_va;
    logic [31:0]        write_rkey;
    logic [31:0]        write_remaining;
    logic [15:0]        rcq;
    logic [PD_W-1:0]    pd;
    nr_qpn_t            qpn;
    nr_qpn_t            dest_qpn;
    logic [1:0]         mig_state;
  } nr_rsp_slice_t;

  // Slice operation after the slice port, with the image already in slice form
  typedef struct packed {
    nr_slice_op_e  op;
    nr_slot_t      slot;
    nr_attr_mask_t mask;
    nr_rsp_slice_t image;
  } nr_rsp_slice_cmd_t;

  // Work leaving the check pipeline, one per packet
  typedef struct packed {
    nr_slot_t              slot;
    nr_qpn_t               qpn;
    nr_qpn_t               src_qp;
    logic [PD_W-1:0]       pd;
    logic [15:0]           rcq;
    // response obligation
    logic                  has_rsp;
    logic                  big_rsp;
    logic                  fatal;
    logic                  mig_req;
    logic                  msg_end;
    nr_rsp_op_e            op;
    nr_psn_t               psn;
    logic [7:0]            syndrome;
    logic [MSN_W-1:0]      msn;
    // Read and Atomic fields
    logic [63:0]           va;
    logic [31:0]           rkey;
    logic [31:0]           dma_len;
    logic [7:0]            opcode;
    logic [63:0]           swap_add;
    logic [63:0]           compare;
    logic [2:0]            pmtu;
    nr_psn_t               num_rsp;
    logic [7:0]            max_dest_rd_atomic;
    logic [4:0]            ring_index;
    logic [4:0]            ring_count;
    // placement
    logic                  place_write;
    logic                  place_send;
    logic                  need_rwqe;
    logic [63:0]           rq_base;
    logic [31:0]           rwqe_offset;
    logic [PLEN_W-1:0]     rwqe_len;
    logic [31:0]           position;
    logic [RXB_ADDR_W-1:0] rxb_addr;
    logic [PLEN_W-1:0]     pay_len;
    // receive completion
    logic                  flush;
    logic                  consumes_wqe;
    logic                  free_rxb;
    logic                  need_cqe;
    logic                  cqe_rdma_imm;
    logic                  imm_valid;
    logic [31:0]           imm;
    logic [31:0]           byte_len;
    nr_idx_t               wqe_index;
  } nr_rsp_work_t;

  // ---------------------------------------------------------------------------
  // Check pipeline
  // ---------------------------------------------------------------------------

  logic                           work_valid;
  nr_rsp_work_t                   work;
  logic         [            3:0] work_space;
  logic         [            3:0] place_stop_valid;
  nr_slot_t     [            3:0] place_stop_slot;
  logic         [   PipeLive-1:0] pipe_live_valid;
  nr_slot_t     [   PipeLive-1:0] pipe_live_slot;
  logic                           pipe_retire_valid;
  logic                           pipe_hold_set_valid;
  nr_slot_t                       pipe_hold_set_slot;
  nr_slot_t                       pipe_retire_slot;
  logic                           rx_accept;
  logic         [CNT_RSP_NUM-1:0] count_event;
  logic                           rdat_error_fire;

  nr_rsp_pipe #(
      .Cfg           (Cfg),
      .PipeLive      (PipeLive),
      .rx_slot_desc_t(rx_slot_desc_t),
      .slice_req_t   (slice_req_t),
      .slice_rsp_t   (slice_rsp_t),
      .slice_t       (nr_rsp_slice_t),
      .slice_cmd_t   (nr_rsp_slice_cmd_t),
      .work_t        (nr_rsp_work_t)
  ) u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr          (tbl_wr),
      .slice_req_valid (slice_req_valid),
      .slice_req_ready (slice_req_ready),
      .slice_req       (slice_req),
      .slice_rsp_valid (slice_rsp_valid),
      .slice_rsp       (slice_rsp),
      .rx_req_valid    (rx_req_valid),
      .rx_req_ready    (rx_req_ready),
      .rx_req          (rx_req),
      .work_valid      (work_valid),
      .work            (work),
      .work_space      (work_space),
      .place_stop_valid(place_stop_valid),
      .place_stop_slot (place_stop_slot),
      .stop_valid      (rdat_error_fire),
      .stop_slot       (rdat_error.slot),
      .live_valid      (pipe_live_valid),
      .live_slot       (pipe_live_slot),
      .retire_valid    (pipe_retire_valid),
      .retire_slot     (pipe_retire_slot),
      .hold_set_valid  (pipe_hold_set_valid),
      .hold_set_slot   (pipe_hold_set_slot),
      .count_event     (count_event)
  );

  assign rx_accept = rx_req_valid && rx_req_ready;

  // ---------------------------------------------------------------------------
  // Placement and responses
  // ---------------------------------------------------------------------------

  logic                          place_done_valid;
  nr_slot_t                      place_done_slot;
  logic                          place_event_valid;
  logic                          place_event_ready;
  nr_uevent_t                    place_event;
  logic       [PlaceEntries-1:0] place_live_valid;
  nr_slot_t   [PlaceEntries-1:0] place_live_slot;

  nr_rsp_place #(
      .Entries (PlaceEntries),
      .rsp_op_t(rsp_op_t),
      .cq_req_t(cq_req_t),
      .work_t  (nr_rsp_work_t)
  ) u_place (
      .clk                 (clk),
      .rst_n               (rst_n),
      .work_valid          (work_valid),
      .work                (work),
      .work_space          (work_space),
      .stop_valid          (place_stop_valid),
      .stop_slot           (place_stop_slot),
      .rsp_op_valid        (rsp_op_valid),
      .rsp_op_ready        (rsp_op_ready),
      .rsp_op              (rsp_op),
      .rwqe_rd_req_valid   (rwqe_rd_req_valid),
      .rwqe_rd_req_ready   (rwqe_rd_req_ready),
      .rwqe_rd_req         (rwqe_rd_req),
      .rwqe_rd_data_valid  (rwqe_rd_data_valid),
      .rwqe_rd_data_ready  (rwqe_rd_data_ready),
      .rwqe_rd_data        (rwqe_rd_data),
      .place_xlat_req_valid(place_xlat_req_valid),
      .place_xlat_req_ready(place_xlat_req_ready),
      .place_xlat_req      (place_xlat_req),
      .place_xlat_rsp_valid(place_xlat_rsp_valid),
      .place_xlat_rsp_ready(place_xlat_rsp_ready),
      .place_xlat_rsp      (place_xlat_rsp),
      .place_xlat_release  (place_xlat_release),
      .place_wr_req_valid  (place_wr_req_valid),
      .place_wr_req_ready  (place_wr_req_ready),
      .place_wr_req        (place_wr_req),
      .place_wr_done_valid (place_wr_done_valid),
      .place_wr_done       (place_wr_done),
      .place_wr_read_valid (place_wr_read_valid),
      .place_wr_read_tag   (place_wr_read_tag),
      .rxb_free_valid      (rxb_free_valid),
      .rxb_free_ready      (rxb_free_ready),
      .rxb_free            (rxb_free),
      .cq_valid            (cq_valid),
      .cq_ready            (cq_ready),
      .cq                  (cq),
      .uevent_valid        (place_event_valid),
      .uevent_ready        (place_event_ready),
      .uevent              (place_event),
      .done_valid          (place_done_valid),
      .done_slot           (place_done_slot),
      .live_valid          (place_live_valid),
      .live_slot           (place_live_slot)
  );

  // ---------------------------------------------------------------------------
  // Event merge
  // ---------------------------------------------------------------------------

  // Placement errors go first. Once an nr_rdat error is offered it keeps the
  // port until it is taken, so the event never changes under stall.
  logic rdat_error_lock_q;
  logic rdat_error_selected;

  assign rdat_error_selected = rdat_error_lock_q || (!place_event_valid && rdat_error_valid);

  assign uevent_valid        = place_event_valid || rdat_error_valid;
  assign uevent              = rdat_error_selected ? rdat_error : place_event;
  assign place_event_ready   = uevent_ready && !rdat_error_selected;
  assign rdat_error_ready    = uevent_ready && rdat_error_selected;
  assign rdat_error_fire     = rdat_error_valid && rdat_error_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_error_lock_q <= 1'b0;
    end else begin
      rdat_error_lock_q <= rdat_error_selected && rdat_error_valid && !uevent_ready;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot holds
  // ---------------------------------------------------------------------------

  // Work of one slot moves in order from the input queue through the pipeline
  // into the placement queue, so a slot is released when its retiring item
  // finds no other live item with the same slot.
  logic pipe_retire_last;
  logic place_done_last;
  logic [NumSlots-1:0] hold_q;
  logic [NumSlots-1:0] accept_onehot;

  always_comb begin
    pipe_retire_last = 1'b1;
    place_done_last  = 1'b1;
    for (int i = 0; i < PipeLive; i++) begin
      if (pipe_live_valid[i] && pipe_live_slot[i] == pipe_retire_slot) begin
        pipe_retire_last = 1'b0;
      end
      if (pipe_live_valid[i] && pipe_live_slot[i] == place_done_slot) begin
        place_done_last = 1'b0;
      end
    end
    for (int i = 0; i < PlaceEntries; i++) begin
      if (place_live_valid[i] && place_live_slot[i] == pipe_retire_slot) begin
        pipe_retire_last = 1'b0;
      end
      if (place_live_valid[i] && place_live_slot[i] == place_done_slot) begin
        place_done_last = 1'b0;
      end
    end
  end

  always_comb begin
    accept_onehot = '0;
    if (rx_accept) begin
      accept_onehot[rx_req.slot[SlotIndexW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      if (pipe_retire_valid && pipe_retire_last) begin
        hold_q[pipe_retire_slot[SlotIndexW-1:0]] <= 1'b0;
      end
      if (place_done_valid && place_done_last) begin
        hold_q[place_done_slot[SlotIndexW-1:0]] <= 1'b0;
      end
      if (pipe_hold_set_valid) begin
        hold_q[pipe_hold_set_slot[SlotIndexW-1:0]] <= 1'b1;
      end
      if (rx_accept) begin
        hold_q[rx_req.slot[SlotIndexW-1:0]] <= 1'b1;
      end
    end
  end

  assign hold = hold_q | accept_onehot;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  logic [CNT_RSP_NUM-1:0][STAT_W-1:0] counters_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_q <= '0;
    end else begin
      for (int i = 0; i < CNT_RSP_NUM; i++) begin
        if (count_event[i]) begin
          counters_q[i] <= counters_q[i] + 1'b1;
        end
      end
    end
  end

  assign counters = counters_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_req_valid && !rx_req_ready |=> rx_req_valid && $stable(
      rx_req
  ))
  else $error("nr_rsp rx_req changed before it was accepted");

  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rx_req_valid |-> 32'(rx_req.slot) < NumSlots)
  else $error("nr_rsp slot %0d beyond the cache", rx_req.slot);

  rdat_error_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdat_error_valid && !rdat_error_ready |=> rdat_error_valid && $stable(
      rdat_error
  ))
  else $error("nr_rsp rdat_error changed before it was accepted");

  uevent_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      uevent_valid && !uevent_ready |=> uevent_valid && $stable(
      uevent
  ))
  else $error("nr_rsp uevent changed before it was accepted");

  place_retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_done_valid |-> hold_q[place_done_slot[SlotIndexW-1:0]])
  else $error("nr_rsp retired work of a slot that was not held");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
