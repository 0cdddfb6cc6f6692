// =============================================================================
// nr_rsp_queues.sv
// Responder placement side queues and receive WQE reads
// =============================================================================

module nr_rsp_queues
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter type work_t = logic,
    parameter type xlat_work_t = logic,
    parameter type big_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic                        work_valid,
    // Placement keeps the completion and acknowledgement fields itself
    // verilator lint_off UNUSEDSIGNAL
    input  work_t                       work,
    // verilator lint_on UNUSEDSIGNAL
    input  logic  [$clog2(Entries)-1:0] tail,
    input  logic  [  $clog2(Entries):0] used,
    output logic  [                3:0] work_space,

    output logic       xlat_head_valid,
    output xlat_work_t xlat_head,
    input  logic       xlat_pop,

    output logic big_head_valid,
    output big_t big_head,
    input  logic big_pop,

    output logic           rwqe_rd_req_valid,
    input  logic           rwqe_rd_req_ready,
    output nr_dma_rd_req_t rwqe_rd_req
);

  localparam int unsigned XDepth = 16;
  localparam int unsigned BigDepth = 8;
  localparam int unsigned RwqeDepth = 4;

  typedef struct packed {
    logic [63:0]       base;
    logic [31:0]       offset;
    logic [PLEN_W-1:0] len;
  } nr_rsp_rwqe_t;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  xlat_work_t                             xlat_in;
  logic         [   $clog2(XDepth+1)-1:0] xlat_count;
  logic                                   xlat_push;
  logic                                   xlat_push_ready;
  logic                                   big_push_ready;
  logic                                   rwqe_push_ready;
  big_t                                   big_in;
  logic         [ $clog2(BigDepth+1)-1:0] big_count;
  nr_rsp_rwqe_t                           rwqe_in;
  nr_rsp_rwqe_t                           rwqe_head;
  logic                                   rwqe_head_valid;
  logic                                   rwqe_pop;
  logic         [$clog2(RwqeDepth+1)-1:0] rwqe_count;

  always_comb begin
    xlat_in                   = '0;
    xlat_in.index             = tail;
    xlat_in.slot              = work.slot;
    xlat_in.pd                = work.pd;
    xlat_in.place_write       = work.place_write;
    xlat_in.place_send        = work.place_send;
    xlat_in.need_rwqe         = work.need_rwqe;
    xlat_in.va                = work.va;
    xlat_in.rkey              = work.rkey;
    xlat_in.position          = work.position;
    xlat_in.pay_len           = work.pay_len;

    big_in                    = '0;
    big_in.va                 = work.va;
    big_in.rkey               = work.rkey;
    big_in.dma_len            = work.dma_len;
    big_in.opcode             = work.opcode;
    big_in.swap_add           = work.swap_add;
    big_in.compare            = work.compare;
    big_in.pmtu               = work.pmtu;
    big_in.num_rsp            = work.num_rsp;
    big_in.max_dest_rd_atomic = work.max_dest_rd_atomic;
    big_in.ring_index         = work.ring_index;
    big_in.ring_count         = work.ring_count;
    big_in.pd                 = work.pd;

    rwqe_in                   = '0;
    rwqe_in.base              = work.rq_base;
    rwqe_in.offset            = work.rwqe_offset;
    rwqe_in.len               = work.rwqe_len;
  end

  assign xlat_push = work_valid && (work.place_write || work.place_send || work.need_rwqe);

  nr_fifo #(
      .T    (xlat_work_t),
      .Depth(XDepth)
  ) u_xlat_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(xlat_push),
      .push_ready(xlat_push_ready),
      .push_data (xlat_in),
      .pop_valid (xlat_head_valid),
      .pop_ready (xlat_pop),
      .pop_data  (xlat_head),
      .count     (xlat_count)
  );

  nr_fifo #(
      .T    (big_t),
      .Depth(BigDepth)
  ) u_big_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(work_valid && work.big_rsp),
      .push_ready(big_push_ready),
      .push_data (big_in),
      .pop_valid (big_head_valid),
      .pop_ready (big_pop),
      .pop_data  (big_head),
      .count     (big_count)
  );

  nr_fifo #(
      .T    (nr_rsp_rwqe_t),
      .Depth(RwqeDepth)
  ) u_rwqe_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(work_valid && work.need_rwqe),
      .push_ready(rwqe_push_ready),
      .push_data (rwqe_in),
      .pop_valid (rwqe_head_valid),
      .pop_ready (rwqe_pop),
      .pop_data  (rwqe_head),
      .count     (rwqe_count)
  );

  // Space is the smallest free count, saturated, so the pipeline can hand
  // off every packet it has issued.
  always_comb begin
    int unsigned space;
    space = Entries - int'(used);
    if (XDepth - int'(xlat_count) < space) space = XDepth - int'(xlat_count);
    if (BigDepth - int'(big_count) < space) space = BigDepth - int'(big_count);
    if (RwqeDepth - int'(rwqe_count) < space) space = RwqeDepth - int'(rwqe_count);
    work_space = (space > 15) ? 4'd15 : 4'(space);
  end

  // ---------------------------------------------------------------------------
  // Receive WQE reads
  // ---------------------------------------------------------------------------

  // The 64-bit address add is split over two registers.
  logic                        rwqe_low_valid_q;
  logic           [      31:0] rwqe_high_q;
  logic           [      32:0] rwqe_low_q;
  logic           [PLEN_W-1:0] rwqe_len_q;
  logic                        rwqe_req_valid_q;
  nr_dma_rd_req_t              rwqe_req_q;
  logic                        rwqe_out_open;
  logic                        rwqe_low_open;

  assign rwqe_out_open = !rwqe_req_valid_q || rwqe_rd_req_ready;
  assign rwqe_low_open = !rwqe_low_valid_q || rwqe_out_open;
  assign rwqe_pop      = rwqe_head_valid && rwqe_low_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rwqe_low_valid_q <= 1'b0;
      rwqe_req_valid_q <= 1'b0;
    end else begin
      if (rwqe_low_open) begin
        rwqe_low_valid_q <= rwqe_head_valid;
      end
      if (rwqe_out_open) begin
        rwqe_req_valid_q <= rwqe_low_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rwqe_pop) begin
      rwqe_high_q <= rwqe_head.base[63:32];
      rwqe_low_q  <= {1'b0, rwqe_head.base[31:0]} + {1'b0, rwqe_head.offset};
      rwqe_len_q  <= rwqe_head.len;
    end
    if (rwqe_out_open && rwqe_low_valid_q) begin
      rwqe_req_q.addr  <= {rwqe_high_q + 32'(rwqe_low_q[32]), rwqe_low_q[31:0]};
      rwqe_req_q.len   <= rwqe_len_q;
      rwqe_req_q.epoch <= 1'b0;
      rwqe_req_q.tag   <= '0;
    end
  end

  assign rwqe_rd_req_valid = rwqe_req_valid_q;
  assign rwqe_rd_req       = rwqe_req_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  queues_have_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid |-> (xlat_push_ready || !xlat_push) && (big_push_ready || !work.big_rsp) &&
      (rwqe_push_ready || !work.need_rwqe))
  else $error("nr_rsp_queues side queue overflow");

  rwqe_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_rd_req_valid && !rwqe_rd_req_ready |=> rwqe_rd_req_valid && $stable(
      rwqe_rd_req
  ))
  else $error("nr_rsp_queues WQE read changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
