// =============================================================================
// nr_rsp_place.sv
// Responder placement queue, acknowledgements and completions
// =============================================================================

module nr_rsp_place
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter type rsp_op_t = nr_rsp_op_t,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type work_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic        work_valid,
    input  work_t       work,
    output logic  [3:0] work_space,

    // Slots stopped by an error found this cycle
    output logic     [3:0] stop_valid,
    output nr_slot_t [3:0] stop_slot,

    output logic    rsp_op_valid,
    input  logic    rsp_op_ready,
    output rsp_op_t rsp_op,

    output logic            rwqe_rd_req_valid,
    input  logic            rwqe_rd_req_ready,
    output nr_dma_rd_req_t  rwqe_rd_req,
    input  logic            rwqe_rd_data_valid,
    output logic            rwqe_rd_data_ready,
    input  nr_dma_rd_data_t rwqe_rd_data,

    output logic            place_xlat_req_valid,
    input  logic            place_xlat_req_ready,
    output nr_xlat_req_t    place_xlat_req,
    input  logic            place_xlat_rsp_valid,
    output logic            place_xlat_rsp_ready,
    // The tag names the entry, so the returned slot is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  nr_xlat_rsp_t    place_xlat_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output nr_xlat_release_t place_xlat_release,
    output logic            place_wr_req_valid,
    input  logic            place_wr_req_ready,
    output nr_dma_wr_req_t  place_wr_req,
    input  logic            place_wr_done_valid,
    input  nr_dma_wr_done_t place_wr_done,
    input  logic            place_wr_read_valid,
    input  nr_tag_t         place_wr_read_tag,

    output logic         rxb_free_valid,
    input  logic         rxb_free_ready,
    output nr_rxb_span_t rxb_free,

    output logic       cq_valid,
    input  logic       cq_ready,
    output cq_req_t    cq,
    output logic       uevent_valid,
    input  logic       uevent_ready,
    output nr_uevent_t uevent,

    // Completed entry, and the entries still live after this cycle
    output logic                   done_valid,
    output nr_slot_t               done_slot,
    output logic     [Entries-1:0] live_valid,
    output nr_slot_t [Entries-1:0] live_slot
);

  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] nr_rsp_index_t;

  typedef enum logic [1:0] {
    PLACE_OK     = 2'd0,
    PLACE_ACCESS = 2'd1,
    PLACE_LENGTH = 2'd2,
    PLACE_HOST   = 2'd3
  } nr_rsp_place_err_e;

  // Fields read by the acknowledgement stage
  typedef struct packed {
    logic             has_rsp;
    logic             big_rsp;
    logic             fatal;
    logic             mig_req;
    logic             msg_end;
    nr_rsp_op_e       op;
    nr_psn_t          psn;
    logic [7:0]       syndrome;
    logic [MSN_W-1:0] msn;
    nr_slot_t         slot;
    nr_qpn_t          qpn;
  } nr_rsp_ack_info_t;

  // Translation work, in queue order
  typedef struct packed {
    nr_rsp_index_t     index;
    nr_slot_t          slot;
    logic [PD_W-1:0]   pd;
    logic              place_write;
    logic              place_send;
    logic              need_rwqe;
    logic [63:0]       va;
    logic [31:0]       rkey;
    logic [31:0]       position;
    logic [PLEN_W-1:0] pay_len;
  } nr_rsp_xlat_work_t;

  typedef struct packed {
    logic [63:0]     va;
    logic [31:0]     rkey;
    logic [31:0]     dma_len;
    logic [7:0]      opcode;
    logic [63:0]     swap_add;
    logic [63:0]     compare;
    logic [2:0]      pmtu;
    nr_psn_t         num_rsp;
    logic [7:0]      max_dest_rd_atomic;
    logic [4:0]      ring_index;
    logic [4:0]      ring_count;
    logic [PD_W-1:0] pd;
  } nr_rsp_big_t;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic              [Entries-1:0]                 valid_q;
  logic              [Entries-1:0]                 acked_q;
  logic              [Entries-1:0]                 poison_q;
  logic              [Entries-1:0]                 xlat_done_q;
  nr_slot_t          [Entries-1:0]                 slot_q;
  logic              [Entries-1:0][           5:0] xlat_out_q;
  logic              [Entries-1:0][           6:0] write_out_q;
  logic              [Entries-1:0][           6:0] read_out_q;
  logic              [Entries-1:0]                 released_q;
  logic              [Entries-1:0]                 free_rxb_q;
  nr_rxb_span_t      [Entries-1:0]                 span_q;
  nr_rsp_index_t                                   release_q;
  nr_rsp_place_err_e [Entries-1:0]                 error_q;
  logic              [Entries-1:0][RXB_ADDR_W-1:0] rxb_next_q;
  nr_rsp_index_t                                   tail_q;
  nr_rsp_index_t                                   ack_q;
  logic              [   IndexW:0]                 count_q;

  // ---------------------------------------------------------------------------
  // Side queues
  // ---------------------------------------------------------------------------

  nr_rsp_xlat_work_t                               xlat_head;
  logic                                            xlat_head_valid;
  logic                                            xlat_pop;
  nr_rsp_big_t                                     big_head;
  logic                                            big_head_valid;
  logic                                            big_pop;

  nr_rsp_queues #(
      .Entries    (Entries),
      .work_t     (work_t),
      .xlat_work_t(nr_rsp_xlat_work_t),
      .big_t      (nr_rsp_big_t)
  ) u_queues (
      .clk              (clk),
      .rst_n            (rst_n),
      .work_valid       (work_valid),
      .work             (work),
      .tail             (tail_q),
      .used             (count_q),
      .work_space       (work_space),
      .xlat_head_valid  (xlat_head_valid),
      .xlat_head        (xlat_head),
      .xlat_pop         (xlat_pop),
      .big_head_valid   (big_head_valid),
      .big_head         (big_head),
      .big_pop          (big_pop),
      .rwqe_rd_req_valid(rwqe_rd_req_valid),
      .rwqe_rd_req_ready(rwqe_rd_req_ready),
      .rwqe_rd_req      (rwqe_rd_req)
  );

  // ---------------------------------------------------------------------------
  // Translation requests
  // ---------------------------------------------------------------------------

  logic                 x_issue;
  nr_rsp_index_t        x_issue_index;
  logic                 x_finish;
  nr_rsp_index_t        x_finish_index;
  logic                 x_error;
  logic          [ 1:0] x_error_kind;
  logic                 wr_id_we;
  nr_rsp_index_t        wr_id_index;
  logic          [63:0] wr_id_wdata;

  nr_rsp_xlat #(
      .Entries(Entries),
      .work_t (nr_rsp_xlat_work_t)
  ) u_xlat (
      .clk               (clk),
      .rst_n             (rst_n),
      .head_valid        (xlat_head_valid),
      .head              (xlat_head),
      .pop               (xlat_pop),
      .poison            (poison_q),
      .rwqe_rd_data_valid(rwqe_rd_data_valid),
      .rwqe_rd_data_ready(rwqe_rd_data_ready),
      .rwqe_rd_data      (rwqe_rd_data),
      .xlat_req_valid    (place_xlat_req_valid),
      .xlat_req_ready    (place_xlat_req_ready),
      .xlat_req          (place_xlat_req),
      .issue             (x_issue),
      .issue_index       (x_issue_index),
      .finish            (x_finish),
      .finish_index      (x_finish_index),
      .finish_error      (x_error),
      .finish_error_kind (x_error_kind),
      .wr_id_we          (wr_id_we),
      .wr_id_index       (wr_id_index),
      .wr_id_wdata       (wr_id_wdata)
  );

  // ---------------------------------------------------------------------------
  // Translation pieces to payload writes
  // ---------------------------------------------------------------------------

  nr_dma_wr_req_t                   wr_in;
  logic                             wr_push_ready;
  logic                             piece_fire;
  nr_rsp_index_t                    piece_index;
  logic                             piece_ok;
  logic                             piece_denied;
  logic           [$clog2(2+1)-1:0] wr_count_unused;

  assign piece_index          = nr_rsp_index_t'(place_xlat_rsp.tag);
  assign place_xlat_rsp_ready = wr_push_ready;
  assign piece_fire           = place_xlat_rsp_valid && wr_push_ready;
  assign piece_denied         = (place_xlat_rsp.status != XLAT_OK);
  assign piece_ok             = !piece_denied && !poison_q[piece_index];

  always_comb begin
    wr_in          = '0;
    wr_in.addr     = place_xlat_rsp.pa;
    wr_in.len      = place_xlat_rsp.len;
    wr_in.from_rxb = 1'b1;
    wr_in.rxb_addr = rxb_next_q[piece_index];
    wr_in.epoch    = place_xlat_rsp.epoch;
    wr_in.tag      = TAG_W'(piece_index);
  end

  // A translated piece of a poisoned entry is not written, so its bytes go
  // back to the epoch count
  always_comb begin
    place_xlat_release = '0;
    if (piece_fire && !piece_denied && poison_q[piece_index]) begin
      place_xlat_release.len[place_xlat_rsp.epoch] = place_xlat_rsp.len;
    end
  end

  nr_fifo #(
      .T    (nr_dma_wr_req_t),
      .Depth(2)
  ) u_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(piece_fire && piece_ok),
      .push_ready(wr_push_ready),
      .push_data (wr_in),
      .pop_valid (place_wr_req_valid),
      .pop_ready (place_wr_req_ready),
      .pop_data  (place_wr_req),
      .count     (wr_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Acknowledgement stage
  // ---------------------------------------------------------------------------

  // A1 reads the entry at the acknowledgement pointer once its translations
  // are all answered and its payload writes have their responses, A2 sends
  // its response obligation and error event. Entries are acknowledged in
  // queue order, so the writes of every earlier packet of the QP have their
  // responses too, and an ACK never covers a write that can still fail.
  logic             a2_valid_q;
  nr_rsp_index_t    a2_index_q;
  logic             a2_rsp_sent_q;
  logic             a2_event_sent_q;
  nr_rsp_ack_info_t ack_wdata;
  nr_rsp_ack_info_t ack_rdata;
  logic             a1_read;
  logic             a2_finish;
  logic             a2_send_rsp;
  logic             a2_send_event;
  logic             a2_error;
  logic             resolved;

  always_comb begin
    ack_wdata          = '0;
    ack_wdata.has_rsp  = work.has_rsp;
    ack_wdata.big_rsp  = work.big_rsp;
    ack_wdata.fatal    = work.fatal;
    ack_wdata.mig_req  = work.mig_req;
    ack_wdata.msg_end  = work.msg_end;
    ack_wdata.op       = work.op;
    ack_wdata.psn      = work.psn;
    ack_wdata.syndrome = work.syndrome;
    ack_wdata.msn      = work.msn;
    ack_wdata.slot     = work.slot;
    ack_wdata.qpn      = work.qpn;
  end

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(nr_rsp_ack_info_t))
  ) u_ack_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (work_valid),
      .waddr(tail_q),
      .wdata(ack_wdata),
      .re   (a1_read),
      .raddr(ack_q),
      .rdata(ack_rdata)
  );

  assign resolved = valid_q[ack_q] && !acked_q[ack_q] && xlat_done_q[ack_q] &&
      (xlat_out_q[ack_q] == '0) && (write_out_q[ack_q] == '0);
  assign a1_read = resolved && (!a2_valid_q || a2_finish);

  assign a2_error = (error_q[a2_index_q] != PLACE_OK);
  assign a2_send_rsp = !poison_q[a2_index_q] && (a2_error || ack_rdata.has_rsp);
  assign a2_send_event = !poison_q[a2_index_q] &&
      (a2_error || ack_rdata.fatal || ack_rdata.mig_req);
  assign a2_finish     = a2_valid_q && (!a2_send_rsp || a2_rsp_sent_q || rsp_op_ready) &&
      (!a2_send_event || a2_event_sent_q || uevent_ready);
  assign big_pop = a2_finish && ack_rdata.big_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q      <= 1'b0;
      a2_index_q      <= '0;
      a2_rsp_sent_q   <= 1'b0;
      a2_event_sent_q <= 1'b0;
      ack_q           <= '0;
    end else begin
      if (a1_read) begin
        ack_q <= ack_q + 1'b1;
      end
      if (a1_read) begin
        a2_valid_q      <= 1'b1;
        a2_index_q      <= ack_q;
        a2_rsp_sent_q   <= 1'b0;
        a2_event_sent_q <= 1'b0;
      end else if (a2_finish) begin
        a2_valid_q <= 1'b0;
      end else begin
        if (rsp_op_valid && rsp_op_ready) begin
          a2_rsp_sent_q <= 1'b1;
        end
        if (uevent_valid && uevent_ready) begin
          a2_event_sent_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    rsp_op          = '0;
    rsp_op.op       = ack_rdata.op;
    rsp_op.slot     = ack_rdata.slot;
    rsp_op.psn      = ack_rdata.psn;
    rsp_op.syndrome = ack_rdata.syndrome;
    rsp_op.msn      = ack_rdata.msn;
    rsp_op.qpn      = ack_rdata.qpn;
    if (ack_rdata.big_rsp) begin
      rsp_op.va                 = big_head.va;
      rsp_op.rkey               = big_head.rkey;
      rsp_op.dma_len            = big_head.dma_len;
      rsp_op.opcode             = big_head.opcode;
      rsp_op.swap_add           = big_head.swap_add;
      rsp_op.compare            = big_head.compare;
      rsp_op.pmtu               = big_head.pmtu;
      rsp_op.num_rsp            = big_head.num_rsp;
      rsp_op.max_dest_rd_atomic = big_head.max_dest_rd_atomic;
      rsp_op.ring_index         = big_head.ring_index;
      rsp_op.ring_count         = big_head.ring_count;
      rsp_op.pd                 = big_head.pd;
    end
    // A placement error turns the acknowledgement into a NAK of the packet.
    // The MSN is that of the last message completed before it.
    if (a2_error) begin
      rsp_op.op  = RSPOP_NAK;
      rsp_op.msn = ack_rdata.msg_end ? ack_rdata.msn - 1'b1 : ack_rdata.msn;
      unique case (error_q[a2_index_q])
        PLACE_ACCESS: rsp_op.syndrome = {1'b0, AETH_TYPE_NAK, NAK_REMOTE_ACCESS};
        PLACE_HOST:   rsp_op.syndrome = {1'b0, AETH_TYPE_NAK, NAK_REMOTE_OP};
        default:      rsp_op.syndrome = {1'b0, AETH_TYPE_NAK, NAK_INVALID_REQUEST};
      endcase
    end
  end

  assign rsp_op_valid = a2_valid_q && a2_send_rsp && !a2_rsp_sent_q;

  always_comb begin
    uevent      = '0;
    uevent.kind = (a2_error || ack_rdata.fatal) ? UEV_QP_ERROR : UEV_MIG_REQ;
    uevent.slot = ack_rdata.slot;
    uevent.qpn  = ack_rdata.qpn;
  end

  assign uevent_valid = a2_valid_q && a2_send_event && !a2_event_sent_q;

  // ---------------------------------------------------------------------------
  // Completion stage
  // ---------------------------------------------------------------------------

  nr_rsp_index_t done_index;
  logic          head_ready;
  nr_rsp_index_t head_index;
  logic          done_failed;
  nr_wc_status_e done_status;

  assign head_ready = valid_q[head_index] && acked_q[head_index] && released_q[head_index] &&
      (write_out_q[head_index] == '0);
  assign done_failed = (error_q[done_index] != PLACE_OK);

  always_comb begin
    unique case (error_q[done_index])
      PLACE_ACCESS: done_status = WC_LOC_PROT_ERR;
      PLACE_LENGTH: done_status = WC_LOC_LEN_ERR;
      PLACE_HOST:   done_status = WC_LOC_QP_OP_ERR;
      default:      done_status = WC_SUCCESS;
    endcase
  end

  nr_rsp_done #(
      .Entries (Entries),
      .cq_req_t(cq_req_t),
      .work_t  (work_t)
  ) u_done (
      .clk        (clk),
      .rst_n      (rst_n),
      .work_valid (work_valid),
      .work       (work),
      .tail       (tail_q),
      .wr_id_we   (wr_id_we),
      .wr_id_index(wr_id_index),
      .wr_id_wdata(wr_id_wdata),
      .head       (head_index),
      .head_ready (head_ready),
      .index      (done_index),
      .failed     (done_failed),
      .status     (done_status),
      .poisoned   (poison_q[done_index]),
      .cq_valid   (cq_valid),
      .cq_ready   (cq_ready),
      .cq         (cq),
      .done_valid (done_valid),
      .done_slot  (done_slot)
  );

  // ---------------------------------------------------------------------------
  // RX buffer release
  // ---------------------------------------------------------------------------

  // Rows go back in queue order once an entry has issued all its writes and
  // nr_dma has read their data, ahead of the write responses, so the RX
  // buffer is not held for the host write latency. The entry completes only
  // after its release.
  logic release_ready;
  logic release_fire;

  assign release_ready = valid_q[release_q] && !released_q[release_q] &&
      xlat_done_q[release_q] && (xlat_out_q[release_q] == '0) &&
      (read_out_q[release_q] == '0);
  assign rxb_free_valid = release_ready && free_rxb_q[release_q];
  assign rxb_free = span_q[release_q];
  assign release_fire = release_ready && (!free_rxb_q[release_q] || rxb_free_ready);

  // ---------------------------------------------------------------------------
  // Entry bookkeeping
  // ---------------------------------------------------------------------------

  localparam int unsigned Stops = 4;

  logic          [Entries-1:0] poison_now;
  logic                        alloc_poison;
  logic                        fatal_stop;
  logic          [  Stops-1:1] found_valid;
  nr_slot_t      [  Stops-1:1] found_slot;
  nr_rsp_index_t [  Stops-1:0] stop_index;
  logic          [  Stops-1:0] stop_prev_q;
  nr_slot_t      [  Stops-1:0] stop_prev_slot_q;
  nr_rsp_index_t               done_tag;

  assign done_tag = place_wr_done.tag[IndexW-1:0];

  // An error stops the slot in the cycle it is found, so no later packet of
  // the QP reaches host memory while the failing entry waits for its NAK.
  // The check latch is set a cycle later, and work checked before it is
  // caught on its way in.
  always_comb begin
    found_valid[1] = x_finish && x_error && !poison_q[x_finish_index];
    found_slot[1]  = slot_q[x_finish_index];
    found_valid[2] = piece_fire && piece_denied && !poison_q[piece_index];
    found_slot[2]  = slot_q[piece_index];
    found_valid[3] = place_wr_done_valid && place_wr_done.error && !poison_q[done_tag];
    found_slot[3]  = slot_q[done_tag];

    alloc_poison   = 1'b0;
    for (int s = 1; s < Stops; s++) begin
      if (found_valid[s] && found_slot[s] == work.slot) alloc_poison = 1'b1;
    end
    for (int s = 0; s < Stops; s++) begin
      if (stop_prev_q[s] && stop_prev_slot_q[s] == work.slot) alloc_poison = 1'b1;
    end
  end

  assign fatal_stop = work_valid && work.fatal && !alloc_poison;
  assign stop_valid = {found_valid, fatal_stop};
  assign stop_slot  = {found_slot, work.slot};
  assign stop_index = {done_tag, piece_index, x_finish_index, tail_q};

  // Entries younger than the failing one, by queue position from the head.
  // The entry in C2 is behind the head pointer already, so only entries not
  // yet acknowledged are compared.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      nr_rsp_index_t position;
      position = nr_rsp_index_t'(e) - head_index;
      poison_now[e] = 1'b0;
      for (int s = 0; s < Stops; s++) begin
        if (stop_valid[s] && valid_q[e] && !acked_q[e] && slot_q[e] == stop_slot[s] &&
            position > stop_index[s] - head_index) begin
          poison_now[e] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q          <= '0;
      acked_q          <= '0;
      poison_q         <= '0;
      xlat_done_q      <= '0;
      slot_q           <= '0;
      xlat_out_q       <= '0;
      write_out_q      <= '0;
      read_out_q       <= '0;
      released_q       <= '0;
      free_rxb_q       <= '0;
      span_q           <= '0;
      release_q        <= '0;
      error_q          <= {Entries{PLACE_OK}};
      rxb_next_q       <= '0;
      tail_q           <= '0;
      count_q          <= '0;
      stop_prev_q      <= '0;
      stop_prev_slot_q <= '0;
    end else begin
      stop_prev_q      <= stop_valid;
      stop_prev_slot_q <= stop_slot;
      poison_q         <= poison_q | poison_now;

      // Translation counts
      for (int e = 0; e < Entries; e++) begin
        logic up;
        logic down;
        up   = x_issue && (x_issue_index == nr_rsp_index_t'(e));
        down = piece_fire && place_xlat_rsp.last && (piece_index == nr_rsp_index_t'(e));
        if (up && !down) begin
          xlat_out_q[e] <= xlat_out_q[e] + 1'b1;
        end else if (down && !up) begin
          xlat_out_q[e] <= xlat_out_q[e] - 1'b1;
        end
      end

      // Payload write counts
      for (int e = 0; e < Entries; e++) begin
        logic up;
        logic down;
        up   = piece_fire && piece_ok && (piece_index == nr_rsp_index_t'(e));
        down = place_wr_done_valid && (place_wr_done.tag == TAG_W'(e));
        if (up && !down) begin
          write_out_q[e] <= write_out_q[e] + 1'b1;
        end else if (down && !up) begin
          write_out_q[e] <= write_out_q[e] - 1'b1;
        end
      end

      // Writes whose data is still in the RX buffer
      for (int e = 0; e < Entries; e++) begin
        logic up;
        logic down;
        up   = piece_fire && piece_ok && (piece_index == nr_rsp_index_t'(e));
        down = place_wr_read_valid && (place_wr_read_tag == TAG_W'(e));
        if (up && !down) begin
          read_out_q[e] <= read_out_q[e] + 1'b1;
        end else if (down && !up) begin
          read_out_q[e] <= read_out_q[e] - 1'b1;
        end
      end

      if (release_fire) begin
        released_q[release_q] <= 1'b1;
        release_q             <= release_q + 1'b1;
      end

      if (piece_fire && piece_ok) begin
        rxb_next_q[piece_index] <= rxb_next_q[piece_index] + RXB_ADDR_W'(place_xlat_rsp.len);
      end
      if (piece_fire && piece_denied && error_q[piece_index] == PLACE_OK) begin
        error_q[piece_index] <= PLACE_ACCESS;
      end

      // A write error response is kept unless the entry already failed
      if (place_wr_done_valid && place_wr_done.error && error_q[done_tag] == PLACE_OK) begin
        error_q[done_tag] <= PLACE_HOST;
      end

      if (x_finish) begin
        xlat_done_q[x_finish_index] <= 1'b1;
        if (x_error) begin
          error_q[x_finish_index] <= nr_rsp_place_err_e'(x_error_kind);
        end
      end

      if (a2_finish) begin
        acked_q[a2_index_q] <= 1'b1;
      end

      if (done_valid) begin
        valid_q[done_index] <= 1'b0;
      end

      // Allocation
      if (work_valid) begin
        tail_q              <= tail_q + 1'b1;
        valid_q[tail_q]     <= 1'b1;
        acked_q[tail_q]     <= 1'b0;
        poison_q[tail_q]    <= alloc_poison;
        xlat_done_q[tail_q] <= !(work.place_write || work.place_send || work.need_rwqe);
        slot_q[tail_q]      <= work.slot;
        error_q[tail_q]     <= PLACE_OK;
        rxb_next_q[tail_q]  <= work.rxb_addr;
        released_q[tail_q]  <= 1'b0;
        free_rxb_q[tail_q]  <= work.free_rxb;
        span_q[tail_q]      <= '{addr: work.rxb_addr, len: work.pay_len};
      end

      if (work_valid && !done_valid) begin
        count_q <= count_q + 1'b1;
      end else if (done_valid && !work_valid) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      live_valid[e] = valid_q[e] && !(done_valid && done_index == nr_rsp_index_t'(e));
      live_slot[e]  = slot_q[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid |-> !valid_q[tail_q] && count_q < (IndexW + 1)'(Entries))
  else $error("nr_rsp_place queue overflow");

  big_rsp_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      a2_valid_q && ack_rdata.big_rsp |-> big_head_valid)
  else $error("nr_rsp_place Read or Atomic fields missing");

  piece_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_xlat_rsp_valid |-> valid_q[piece_index] && !acked_q[piece_index])
  else $error("nr_rsp_place translation piece for an idle entry");

  write_done_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_wr_done_valid |-> valid_q[place_wr_done.tag[IndexW-1:0]] &&
      write_out_q[place_wr_done.tag[IndexW-1:0]] != '0)
  else $error("nr_rsp_place write response without a write");

  read_of_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      place_wr_read_valid |-> read_out_q[place_wr_read_tag[IndexW-1:0]] != '0)
  else $error("nr_rsp_place data read without a write");

  // Rows are released before the entry's write responses can complete it
  rows_before_done :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> released_q[done_index])
  else $error("nr_rsp_place entry completed with its RX rows held");

  rxb_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rxb_free_valid && !rxb_free_ready |=> rxb_free_valid && $stable(
      rxb_free
  ))
  else $error("nr_rsp_place RX span changed under stall");

  rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_op_valid && !rsp_op_ready |=> rsp_op_valid && $stable(
      rsp_op
  ))
  else $error("nr_rsp_place rsp_op changed under stall");

  // Ordering rule 3 at its source: nr_rdat issues a Read or Atomic as soon
  // as it takes it, so no earlier entry of the QP may still wait for a
  // payload write response when A2 offers one
  logic [Entries-1:0] earlier_open;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      nr_rsp_index_t position;
      position = nr_rsp_index_t'(e) - head_index;
      earlier_open[e] = valid_q[e] && slot_q[e] == ack_rdata.slot &&
          position < a2_index_q - head_index && write_out_q[e] != '0;
    end
  end

  read_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_op_valid && rsp_op.op inside {RSPOP_READ, RSPOP_DUP_READ, RSPOP_ATOMIC, RSPOP_DUP_ATOMIC}
      |-> earlier_open == '0)
  else $error("nr_rsp_place Read or Atomic passed before an earlier write response");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
