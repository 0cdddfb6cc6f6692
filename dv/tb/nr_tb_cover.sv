// =============================================================================
// nr_tb_cover.sv
// Functional cover points bound into the engine
// =============================================================================

module nr_tb_cover
  import nr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Received packets, requests and answers
    input logic        rx_request_valid,
    input logic        rx_request_ready,
    input nr_rx_desc_t rx_request,
    input logic        rx_answer_valid,
    input logic        rx_answer_ready,
    input nr_rx_desc_t rx_answer,

    // Transmit lanes
    input logic        tx_req_desc_valid,
    input logic        tx_req_desc_ready,
    input nr_tx_desc_t tx_req_desc,
    input logic        tx_rtx_desc_valid,
    input logic        tx_rtx_desc_ready,
    input nr_tx_desc_t tx_rtx_desc,
    input logic        tx_rsp_desc_valid,
    input logic        tx_rsp_desc_ready,
    input nr_tx_desc_t tx_rsp_desc,
    input logic        tx_ack_desc_valid,
    input logic        tx_ack_desc_ready,
    input nr_tx_desc_t tx_ack_desc,

    // Requester records and restarts
    input logic        rec_alloc_valid,
    input logic        rec_alloc_ready,
    input nr_rec_hdr_t rec_alloc,
    input logic        restart_valid,
    input logic        restart_ready,

    // Completions, unit events and command results
    input logic       [ NUM_CQ_SRC-1:0] cq_req_valid,
    input logic       [ NUM_CQ_SRC-1:0] cq_req_ready,
    input nr_cq_req_t [ NUM_CQ_SRC-1:0] cq_req,
    input logic       [NUM_UEV_SRC-1:0] uevent_valid,
    input logic       [NUM_UEV_SRC-1:0] uevent_ready,
    input nr_uevent_t [NUM_UEV_SRC-1:0] uevent,
    input logic                         cmd_result_valid,
    input logic       [           23:0] cmd_result
);

  logic [       7:0] sent_opcode;
  logic [       7:0] received_opcode;
  logic [       7:0] sent_syndrome;
  logic [       7:0] received_syndrome;
  logic [       7:0] wrapped_opcode;
  logic [       7:0] resent_opcode;
  logic              restart_seen_q;
  logic [PLEN_W-1:0] segment_bytes;
  logic              segment_ipv6;
  logic [       4:0] send_sges;
  logic [       2:0] event_kind;
  logic [       7:0] cqe_status;
  logic [       7:0] command_opcode;
  logic [       7:0] command_status;

  // ---------------------------------------------------------------------------
  // Opcodes
  // ---------------------------------------------------------------------------

  // Send with Invalidate has no bins. No send WQE opcode produces it, so
  // neither engine of the testbench can send or receive it.
  covergroup opcode_sent_cg;
    opcode: coverpoint sent_opcode {
      bins send_first = {OP_SEND_FIRST};
      bins send_middle = {OP_SEND_MIDDLE};
      bins send_last = {OP_SEND_LAST};
      bins send_last_imm = {OP_SEND_LAST_IMM};
      bins send_only = {OP_SEND_ONLY};
      bins send_only_imm = {OP_SEND_ONLY_IMM};
      bins write_first = {OP_WRITE_FIRST};
      bins write_middle = {OP_WRITE_MIDDLE};
      bins write_last = {OP_WRITE_LAST};
      bins write_last_imm = {OP_WRITE_LAST_IMM};
      bins write_only = {OP_WRITE_ONLY};
      bins write_only_imm = {OP_WRITE_ONLY_IMM};
      bins read_request = {OP_READ_REQ};
      bins read_response_first = {OP_READ_RSP_FIRST};
      bins read_response_middle = {OP_READ_RSP_MIDDLE};
      bins read_response_last = {OP_READ_RSP_LAST};
      bins read_response_only = {OP_READ_RSP_ONLY};
      bins ack = {OP_ACK};
      bins atomic_ack = {OP_ATOMIC_ACK};
      bins compare_swap = {OP_CMP_SWAP};
      bins fetch_add = {OP_FETCH_ADD};
    }
  endgroup

  covergroup opcode_received_cg;
    opcode: coverpoint received_opcode {
      bins send_first = {OP_SEND_FIRST};
      bins send_middle = {OP_SEND_MIDDLE};
      bins send_last = {OP_SEND_LAST};
      bins send_last_imm = {OP_SEND_LAST_IMM};
      bins send_only = {OP_SEND_ONLY};
      bins send_only_imm = {OP_SEND_ONLY_IMM};
      bins write_first = {OP_WRITE_FIRST};
      bins write_middle = {OP_WRITE_MIDDLE};
      bins write_last = {OP_WRITE_LAST};
      bins write_last_imm = {OP_WRITE_LAST_IMM};
      bins write_only = {OP_WRITE_ONLY};
      bins write_only_imm = {OP_WRITE_ONLY_IMM};
      bins read_request = {OP_READ_REQ};
      bins read_response_first = {OP_READ_RSP_FIRST};
      bins read_response_middle = {OP_READ_RSP_MIDDLE};
      bins read_response_last = {OP_READ_RSP_LAST};
      bins read_response_only = {OP_READ_RSP_ONLY};
      bins ack = {OP_ACK};
      bins atomic_ack = {OP_ATOMIC_ACK};
      bins compare_swap = {OP_CMP_SWAP};
      bins fetch_add = {OP_FETCH_ADD};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Path MTU and IP version
  // ---------------------------------------------------------------------------

  // Sampled on first and middle packets, whose payload is exactly one PMTU
  covergroup path_cg;
    pmtu: coverpoint segment_bytes {
      bins mtu_256 = {256};
      bins mtu_512 = {512};
      bins mtu_1024 = {1024};
      bins mtu_2048 = {2048};
      bins mtu_4096 = {4096};
    }
    ip: coverpoint segment_ipv6 {bins ipv4 = {1'b0}; bins ipv6 = {1'b1};}
    pmtu_ip: cross pmtu, ip;
  endgroup

  // ---------------------------------------------------------------------------
  // Scatter/gather lists
  // ---------------------------------------------------------------------------

  covergroup send_sge_cg;
    sges: coverpoint send_sges {
      bins one = {1}; bins two_to_fifteen = {[2 : 15]}; bins sixteen = {16};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Acknowledgements
  // ---------------------------------------------------------------------------

  // The invalid RD request code belongs to the RD transport and has no bin
  covergroup aeth_sent_cg;
    syndrome: coverpoint sent_syndrome {
      bins ack = {[8'h00 : 8'h1f]};
      bins rnr_nak = {[8'h20 : 8'h3f]};
      bins nak_psn_sequence = {8'h60};
      bins nak_invalid_request = {8'h61};
      bins nak_remote_access = {8'h62};
      bins nak_remote_operational = {8'h63};
    }
  endgroup

  covergroup aeth_received_cg;
    syndrome: coverpoint received_syndrome {
      bins ack = {[8'h00 : 8'h1f]};
      bins rnr_nak = {[8'h20 : 8'h3f]};
      bins nak_psn_sequence = {8'h60};
      bins nak_invalid_request = {8'h61};
      bins nak_remote_access = {8'h62};
      bins nak_remote_operational = {8'h63};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Retransmission and PSN wrap
  // ---------------------------------------------------------------------------

  covergroup resend_cg;
    kind: coverpoint resent_opcode {
      bins send = {[OP_SEND_FIRST : OP_SEND_ONLY_IMM]};
      bins write = {[OP_WRITE_FIRST : OP_WRITE_ONLY_IMM]};
      bins read_request = {OP_READ_REQ};
      bins atomic = {OP_CMP_SWAP, OP_FETCH_ADD};
    }
  endgroup

  // First packet resent after a restart, by its place in the message
  covergroup restart_point_cg;
    point: coverpoint resent_opcode {
      bins message_start = {
        OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM, OP_WRITE_FIRST, OP_WRITE_ONLY,
        OP_WRITE_ONLY_IMM, OP_READ_REQ, OP_CMP_SWAP, OP_FETCH_ADD
      };
      bins inside_message = {
        OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_LAST_IMM, OP_WRITE_MIDDLE, OP_WRITE_LAST,
        OP_WRITE_LAST_IMM
      };
    }
  endgroup

  // A middle or last packet carrying PSN 0 follows PSN 0xffffff in its message
  covergroup psn_wrap_cg;
    kind: coverpoint wrapped_opcode {
      bins send = {OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_LAST_IMM};
      bins write = {OP_WRITE_MIDDLE, OP_WRITE_LAST, OP_WRITE_LAST_IMM};
      bins read_response = {OP_READ_RSP_MIDDLE, OP_READ_RSP_LAST};
    }
  endgroup

  // ---------------------------------------------------------------------------
  // Events, completions and commands
  // ---------------------------------------------------------------------------

  covergroup event_cg;
    kind: coverpoint event_kind {
      bins qp_error = {UEV_QP_ERROR};
      bins retry_exceeded = {UEV_RETRY_EXC};
      bins sq_drained = {UEV_SQ_DRAINED};
      bins cq_overrun = {UEV_CQ_OVERRUN};
      bins flush_done = {UEV_FLUSH_DONE};
    }
  endgroup

  // Statuses the interface specification names as outcomes
  covergroup completion_cg;
    status: coverpoint cqe_status {
      bins success = {WC_SUCCESS};
      bins local_length = {WC_LOC_LEN_ERR};
      bins local_qp_operation = {WC_LOC_QP_OP_ERR};
      bins local_protection = {WC_LOC_PROT_ERR};
      bins flush = {WC_WR_FLUSH_ERR};
      bins remote_invalid_request = {WC_REM_INV_REQ_ERR};
      bins remote_access = {WC_REM_ACCESS_ERR};
      bins remote_operation = {WC_REM_OP_ERR};
      bins retry_exceeded = {WC_RETRY_EXC_ERR};
      bins rnr_retry_exceeded = {WC_RNR_RETRY_EXC_ERR};
    }
  endgroup

  covergroup command_cg;
    opcode: coverpoint command_opcode {
      bins nop = {CMD_NOP};
      bins create_qp = {CMD_CREATE_QP};
      bins modify_qp = {CMD_MODIFY_QP};
      bins query_qp = {CMD_QUERY_QP};
      bins destroy_qp = {CMD_DESTROY_QP};
      bins create_cq = {CMD_CREATE_CQ};
      bins destroy_cq = {CMD_DESTROY_CQ};
      bins reg_mr = {CMD_REG_MR};
      bins dereg_mr = {CMD_DEREG_MR};
    }
    status: coverpoint command_status {
      bins ok = {CMD_OK};
      bins bad_opcode = {CMD_BAD_OPCODE};
      bins bad_state = {CMD_BAD_STATE};
      bins bad_mask = {CMD_BAD_MASK};
      bins bad_param = {CMD_BAD_PARAM};
      bins busy = {CMD_BUSY};
      bins bad_resource = {CMD_BAD_RESOURCE};
    }
  endgroup

  opcode_sent_cg     opcode_sent = new;
  opcode_received_cg opcode_received = new;
  path_cg            path = new;
  send_sge_cg        send_sge = new;
  aeth_sent_cg       aeth_sent = new;
  aeth_received_cg   aeth_received = new;
  resend_cg          resend = new;
  restart_point_cg   restart_point = new;
  psn_wrap_cg        psn_wrap = new;
  event_cg           unit_event = new;
  completion_cg      completion = new;
  command_cg         command = new;

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------

  function automatic logic is_inside_message(logic [7:0] opcode);
    return opcode inside {OP_SEND_MIDDLE, OP_SEND_LAST, OP_SEND_LAST_IMM, OP_WRITE_MIDDLE,
                          OP_WRITE_LAST, OP_WRITE_LAST_IMM, OP_READ_RSP_MIDDLE, OP_READ_RSP_LAST};
  endfunction

  function automatic logic is_full_segment(logic [7:0] opcode);
    return opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_WRITE_FIRST, OP_WRITE_MIDDLE,
                          OP_READ_RSP_FIRST, OP_READ_RSP_MIDDLE};
  endfunction

  function automatic void sample_sent(nr_tx_desc_t desc);
    sent_opcode = desc.opcode;
    opcode_sent.sample();
    if (desc.opcode inside {OP_ACK, OP_ATOMIC_ACK, OP_READ_RSP_FIRST, OP_READ_RSP_LAST,
                            OP_READ_RSP_ONLY}) begin
      sent_syndrome = desc.syndrome;
      aeth_sent.sample();
    end
    if (is_inside_message(desc.opcode) && desc.psn == '0) begin
      wrapped_opcode = desc.opcode;
      psn_wrap.sample();
    end
  endfunction

  function automatic void sample_received(nr_rx_desc_t desc);
    received_opcode = desc.opcode;
    opcode_received.sample();
    if (desc.opcode inside {OP_ACK, OP_ATOMIC_ACK, OP_READ_RSP_FIRST, OP_READ_RSP_LAST,
                            OP_READ_RSP_ONLY}) begin
      received_syndrome = desc.syndrome;
      aeth_received.sample();
    end
    if (is_full_segment(desc.opcode)) begin
      segment_bytes = desc.pay_len;
      segment_ipv6  = desc.ipv6;
      path.sample();
    end
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (tx_req_desc_valid && tx_req_desc_ready) sample_sent(tx_req_desc);
      if (tx_rsp_desc_valid && tx_rsp_desc_ready) sample_sent(tx_rsp_desc);
      if (tx_ack_desc_valid && tx_ack_desc_ready) sample_sent(tx_ack_desc);
      if (tx_rtx_desc_valid && tx_rtx_desc_ready) begin
        sample_sent(tx_rtx_desc);
        resent_opcode = tx_rtx_desc.opcode;
        resend.sample();
        if (restart_seen_q) restart_point.sample();
      end

      if (rx_request_valid && rx_request_ready) sample_received(rx_request);
      if (rx_answer_valid && rx_answer_ready) sample_received(rx_answer);

      if (rec_alloc_valid && rec_alloc_ready && !rec_alloc.flush) begin
        send_sges = rec_alloc.num_sge;
        send_sge.sample();
      end

      for (int source = 0; source < NUM_UEV_SRC; source++) begin
        if (uevent_valid[source] && uevent_ready[source]) begin
          event_kind = uevent[source].kind;
          unit_event.sample();
        end
      end

      for (int source = 0; source < NUM_CQ_SRC; source++) begin
        if (cq_req_valid[source] && cq_req_ready[source]) begin
          cqe_status = cq_req[source].cqe.status;
          completion.sample();
        end
      end

      if (cmd_result_valid) begin
        command_opcode = cmd_result[7:0];
        command_status = cmd_result[23:16];
        command.sample();
      end
    end
  end

  // A restart marks the next resent packet as the restart point
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen_q <= 1'b0;
    end else if (restart_valid && restart_ready) begin
      restart_seen_q <= 1'b1;
    end else if (tx_rtx_desc_valid && tx_rtx_desc_ready) begin
      restart_seen_q <= 1'b0;
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Receive WQE scatter lists
// -----------------------------------------------------------------------------

module nr_tb_cover_recv (
    input logic       clk,
    input logic       rst_n,
    input logic       walk_start,
    input logic [7:0] num_sge
);

  logic [7:0] receive_sges;

  covergroup receive_sge_cg;
    sges: coverpoint receive_sges {
      bins one = {1}; bins two_to_fifteen = {[2 : 15]}; bins sixteen = {16};
    }
  endgroup

  receive_sge_cg receive_sge = new;

  always_ff @(posedge clk) begin
    if (rst_n && walk_start) begin
      receive_sges = num_sge;
      receive_sge.sample();
    end
  end

endmodule

// -----------------------------------------------------------------------------
// Binds
// -----------------------------------------------------------------------------

bind nr_top nr_tb_cover u_tb_cover (
    .clk              (clk),
    .rst_n            (core_rst_n),
    .rx_request_valid (rx_request_valid),
    .rx_request_ready (rx_request_ready),
    .rx_request       (rx_request),
    .rx_answer_valid  (rx_answer_valid),
    .rx_answer_ready  (rx_answer_ready),
    .rx_answer        (rx_answer),
    .tx_req_desc_valid(tx_req_desc_valid),
    .tx_req_desc_ready(tx_req_desc_ready),
    .tx_req_desc      (tx_req_desc),
    .tx_rtx_desc_valid(tx_rtx_desc_valid),
    .tx_rtx_desc_ready(tx_rtx_desc_ready),
    .tx_rtx_desc      (tx_rtx_desc),
    .tx_rsp_desc_valid(tx_rsp_desc_valid),
    .tx_rsp_desc_ready(tx_rsp_desc_ready),
    .tx_rsp_desc      (tx_rsp_desc),
    .tx_ack_desc_valid(tx_ack_desc_valid),
    .tx_ack_desc_ready(tx_ack_desc_ready),
    .tx_ack_desc      (tx_ack_desc),
    .rec_alloc_valid  (rec_alloc_valid),
    .rec_alloc_ready  (rec_alloc_ready),
    .rec_alloc        (rec_alloc),
    .restart_valid    (restart_valid),
    .restart_ready    (restart_ready),
    .cq_req_valid     (cq_req_valid),
    .cq_req_ready     (cq_req_ready),
    .cq_req           (cq_req),
    .uevent_valid     (uevent_valid),
    .uevent_ready     (uevent_ready),
    .uevent           (uevent),
    .cmd_result_valid (u_cmd.result_valid),
    .cmd_result       (u_cmd.result)
);

// The walk starts once the receive WQE is captured and neither poisoned nor
// failed, which is the state where the scatter list length is checked.
bind nr_rsp_xlat nr_tb_cover_recv u_tb_cover_recv (
    .clk(clk),
    .rst_n(rst_n),
    .walk_start(x_state_q == X_AFTER_CAPTURE && x_work_q.place_send
                && !poison[x_work_q.index] && !x_error_q),
    .num_sge(num_sge)
);
