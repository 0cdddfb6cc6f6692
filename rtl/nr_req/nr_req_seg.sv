// =============================================================================
// nr_req_seg.sv
// Message segmentation into request packets
// =============================================================================

module nr_req_seg
  import nr_pkg::*;
#(
    parameter type msg_t = logic,
    parameter type pkt_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic [15:0] ackreq_period,

    input  logic msg_valid,
    output logic msg_ready,
    input  msg_t msg,

    output logic pkt_valid,
    input  logic pkt_ready,
    output pkt_t pkt
);

  localparam int unsigned RowBytes = 2 * DATA_W / 8;
  localparam int unsigned RowShift = $clog2(RowBytes);

  logic                 busy_q;
  // The epoch and PD are for the lane and the gather, not the packet
  // verilator lint_off UNUSEDSIGNAL
  msg_t                 cur_q;
  // verilator lint_on UNUSEDSIGNAL
  logic    [MLEN_W-1:0] offset_q;
  nr_psn_t              psn_q;
  logic    [      15:0] period_left_q;
  logic    [MLEN_W-1:0] remaining;
  logic    [MLEN_W-1:0] mtu;
  logic                 is_read;
  logic                 is_atomic;
  logic                 is_write;
  logic                 has_imm;
  logic                 has_se;
  logic                 first;
  logic                 last;
  logic    [PLEN_W-1:0] pay_len;
  logic    [       7:0] opcode;
  logic                 period_hit;
  logic                 advance;

  assign msg_ready = !busy_q;
  assign advance   = busy_q && pkt_ready;

  // ---------------------------------------------------------------------------
  // Packet position
  // ---------------------------------------------------------------------------

  assign mtu       = MLEN_W'(mtu_bytes(cur_q.pmtu));
  assign remaining = cur_q.length - offset_q;
  assign is_read   = cur_q.op == WQE_READ;
  assign is_atomic = (cur_q.op == WQE_CMP_SWAP) || (cur_q.op == WQE_FETCH_ADD);
  assign is_write  = (cur_q.op == WQE_WRITE) || (cur_q.op == WQE_WRITE_IMM);
  assign has_imm   = (cur_q.op == WQE_SEND_IMM) || (cur_q.op == WQE_WRITE_IMM);
  assign has_se    = !is_read && !is_atomic && (!is_write || has_imm);
  assign first     = offset_q == '0;
  assign last      = is_read || is_atomic || (remaining <= mtu);
  assign pay_len   = (is_read || is_atomic) ? '0 : (last ? PLEN_W'(remaining) : PLEN_W'(mtu));

  // Opcode from the message kind and the packet position
  always_comb begin
    opcode = OP_SEND_ONLY;
    unique case (1'b1)
      is_read: opcode = OP_READ_REQ;
      cur_q.op == WQE_CMP_SWAP: opcode = OP_CMP_SWAP;
      cur_q.op == WQE_FETCH_ADD: opcode = OP_FETCH_ADD;
      is_write: begin
        if (first && last) opcode = has_imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
        else if (first) opcode = OP_WRITE_FIRST;
        else if (last) opcode = has_imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
        else opcode = OP_WRITE_MIDDLE;
      end
      default: begin
        if (first && last) opcode = has_imm ? OP_SEND_ONLY_IMM : OP_SEND_ONLY;
        else if (first) opcode = OP_SEND_FIRST;
        else if (last) opcode = has_imm ? OP_SEND_LAST_IMM : OP_SEND_LAST;
        else opcode = OP_SEND_MIDDLE;
      end
    endcase
  end

  // The AckReq period counts packets from the start of each message
  assign period_hit = (ackreq_period != '0) && (period_left_q == 16'd1);

  // ---------------------------------------------------------------------------
  // Packet out
  // ---------------------------------------------------------------------------

  always_comb begin
    pkt               = '0;
    pkt.desc.slot     = cur_q.slot;
    pkt.desc.opcode   = opcode;
    pkt.desc.se       = last && cur_q.solicited && has_se;
    // A paced packet always asks for an ACK, so the ACK timer never runs
    // across the pacing gap
    pkt.desc.ack_req  = last || period_hit || cur_q.single;
    pkt.desc.psn      = psn_q;
    pkt.desc.pay_len  = pay_len;
    pkt.desc.imm      = cur_q.imm;
    pkt.desc.rkey     = cur_q.rkey;
    // A restarted Read comes with its address already moved past the
    // responses received, and asks only for the rest
    pkt.desc.va       = cur_q.raddr;
    pkt.desc.dma_len  = is_read ? (cur_q.length - offset_q) : cur_q.length;
    pkt.desc.swap_add = cur_q.swap_add;
    pkt.desc.compare  = cur_q.compare;
    pkt.desc.syndrome = '0;
    pkt.desc.msn      = '0;
    pkt.epoch         = cur_q.epoch;
    pkt.rows          = 7'((32'(pay_len) + RowBytes - 1) >> RowShift);
    pkt.msg_last      = last || cur_q.single;
    pkt.wr_id         = cur_q.wr_id;
    pkt.wqe_index     = cur_q.wqe_index;
    pkt.op            = cur_q.op;
  end

  assign pkt_valid = busy_q;

  // ---------------------------------------------------------------------------
  // Message walk
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      offset_q      <= '0;
      psn_q         <= '0;
      period_left_q <= '0;
    end else if (msg_valid && msg_ready) begin
      busy_q        <= 1'b1;
      offset_q      <= msg.offset;
      psn_q         <= msg.psn;
      period_left_q <= ackreq_period;
    end else if (advance) begin
      busy_q        <= !last && !cur_q.single;
      offset_q      <= offset_q + mtu;
      psn_q         <= psn_q + 1'b1;
      period_left_q <= (period_left_q <= 16'd1) ? ackreq_period : period_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (msg_valid && msg_ready) begin
      cur_q <= msg;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  pkt_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid && !pkt_ready |=> $stable(pkt))
  else $error("nr_req_seg packet changed under stall");

  pay_within_mtu :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> 32'(pay_len) <= 32'(mtu))
  else $error("nr_req_seg payload above the path MTU");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
