// =============================================================================
// nr_rsp_done.sv
// Responder receive completions
// =============================================================================

module nr_rsp_done
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type work_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic work_valid,
    // Only the completion fields are kept, the rest serve placement
    // verilator lint_off UNUSEDSIGNAL
    input work_t work,
    // verilator lint_on UNUSEDSIGNAL
    input logic [$clog2(Entries)-1:0] tail,

    input logic                       wr_id_we,
    input logic [$clog2(Entries)-1:0] wr_id_index,
    input logic [               63:0] wr_id_wdata,

    // Oldest entry, and whether it is acknowledged with its writes answered
    output logic [$clog2(Entries)-1:0] head,
    input  logic                       head_ready,

    // Outcome of the entry in C2
    output logic          [$clog2(Entries)-1:0] index,
    input  logic                                failed,
    input  nr_wc_status_e                       status,
    input  logic                                poisoned,

    output logic    cq_valid,
    input  logic    cq_ready,
    output cq_req_t cq,

    output logic     done_valid,
    output nr_slot_t done_slot
);

  localparam int unsigned IndexW = $clog2(Entries);

  typedef logic [IndexW-1:0] nr_rsp_index_t;

  typedef struct packed {
    nr_slot_t    slot;
    nr_qpn_t     qpn;
    nr_qpn_t     src_qp;
    logic [15:0] rcq;
    logic        has_wqe;
    logic        flush;
    logic        consumes_wqe;
    logic        need_cqe;
    logic        cqe_rdma_imm;
    logic        imm_valid;
    logic [31:0] imm;
    logic [31:0] byte_len;
    nr_idx_t     wqe_index;
  } nr_rsp_done_info_t;

  // ---------------------------------------------------------------------------
  // Entry fields
  // ---------------------------------------------------------------------------

  nr_rsp_done_info_t        info_wdata;
  nr_rsp_done_info_t        info;
  logic              [63:0] wr_id;
  logic                     c1_read;

  always_comb begin
    info_wdata              = '0;
    info_wdata.slot         = work.slot;
    info_wdata.qpn          = work.qpn;
    info_wdata.src_qp       = work.src_qp;
    info_wdata.rcq          = work.rcq;
    info_wdata.has_wqe      = work.need_rwqe;
    info_wdata.flush        = work.flush;
    info_wdata.consumes_wqe = work.consumes_wqe;
    info_wdata.need_cqe     = work.need_cqe;
    info_wdata.cqe_rdma_imm = work.cqe_rdma_imm;
    info_wdata.imm_valid    = work.imm_valid;
    info_wdata.imm          = work.imm;
    info_wdata.byte_len     = work.byte_len;
    info_wdata.wqe_index    = work.wqe_index;
  end

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(nr_rsp_done_info_t))
  ) u_info_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (work_valid),
      .waddr(tail),
      .wdata(info_wdata),
      .re   (c1_read),
      .raddr(head),
      .rdata(info)
  );

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width(64)
  ) u_wr_id_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_id_we),
      .waddr(wr_id_index),
      .wdata(wr_id_wdata),
      .re   (c1_read),
      .raddr(head),
      .rdata(wr_id)
  );

  // ---------------------------------------------------------------------------
  // C1 read, C2 completion
  // ---------------------------------------------------------------------------

  logic          c2_valid_q;
  nr_rsp_index_t c2_index_q;
  logic          c2_cq_sent_q;
  nr_rsp_index_t head_index_q;
  logic          c2_finish;
  logic          c2_send_cqe;

  assign c1_read = head_ready && (!c2_valid_q || c2_finish);

  // An entry stopped by an earlier error still completes the receive WQE it
  // consumed, with a flush error.
  assign c2_send_cqe = poisoned ? info.consumes_wqe : failed ? info.has_wqe : info.need_cqe;
  assign c2_finish = c2_valid_q && (!c2_send_cqe || c2_cq_sent_q || cq_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid_q   <= 1'b0;
      c2_index_q   <= '0;
      c2_cq_sent_q <= 1'b0;
      head_index_q <= '0;
    end else begin
      if (c1_read) begin
        head_index_q <= head_index_q + 1'b1;
        c2_valid_q   <= 1'b1;
        c2_index_q   <= head_index_q;
        c2_cq_sent_q <= 1'b0;
      end else if (c2_finish) begin
        c2_valid_q <= 1'b0;
      end else begin
        if (cq_valid && cq_ready) begin
          c2_cq_sent_q <= 1'b1;
        end
      end
    end
  end

  assign head  = head_index_q;
  assign index = c2_index_q;

  // ---------------------------------------------------------------------------
  // Receive CQE
  // ---------------------------------------------------------------------------

  always_comb begin
    cq                         = '0;
    cq.cqn                     = info.rcq;
    cq.cqe.wr_id               = wr_id;
    cq.cqe.byte_len            = info.byte_len;
    cq.cqe.imm                 = info.imm;
    cq.cqe.qpn                 = 32'(info.qpn);
    cq.cqe.src_qp              = 32'(info.src_qp);
    cq.cqe.wqe_index           = info.wqe_index;
    cq.cqe.opcode              = info.cqe_rdma_imm ? WC_OP_RECV_RDMA_IMM : WC_OP_RECV;
    cq.cqe.status              = failed ? status : WC_SUCCESS;
    cq.cqe.flags[CQE_FLAG_IMM] = info.imm_valid;
    if (poisoned || info.flush) begin
      cq.cqe.status = WC_WR_FLUSH_ERR;
    end
  end

  assign cq_valid   = c2_valid_q && c2_send_cqe && !c2_cq_sent_q;
  assign done_valid = c2_finish;
  assign done_slot  = info.slot;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  cq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_valid && !cq_ready |=> cq_valid && $stable(
      cq
  ))
  else $error("nr_rsp_done cq changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
