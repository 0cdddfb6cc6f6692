// =============================================================================
// nr_pkt_rx_commit.sv
// Receive verdict, descriptor queue and drop release
// =============================================================================

module nr_pkt_rx_commit
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg       = NR_CFG_DEFAULT,
    parameter type     rx_hdr_t  = logic,
    parameter type     rx_desc_t = nr_rx_desc_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    hdr_valid,
    output logic    hdr_pop,
    input  rx_hdr_t hdr,

    input  logic end_valid,
    output logic end_pop,
    input  logic end_bad,
    input  logic end_truncated,
    input  logic end_icrc_ok,

    input  logic                  place_valid,
    output logic                  place_pop,
    input  logic [RXB_ADDR_W-1:0] place_addr,
    input  logic [           5:0] place_rows,
    input  logic                  place_space_fail,

    output logic                  drop_valid,
    input  logic                  drop_ready,
    output logic [RXB_ADDR_W-1:0] drop_addr,
    output logic [           5:0] drop_rows,

    // Requests, and answers to the engine's own requests
    output logic     rx_request_valid,
    input  logic     rx_request_ready,
    output rx_desc_t rx_request,
    output logic     rx_answer_valid,
    input  logic     rx_answer_ready,
    output rx_desc_t rx_answer,

    // Answers pushed into the answer queue, free running
    output nr_answer_count_t answers_stored,

    // One pulse per frame: good, or dropped with the first failing check
    output logic       count_good,
    output logic       count_drop,
    output logic [3:0] drop_reason
);

  // A frame with payload holds at least one buffer row until its consumer
  // frees it, so one entry per row means such a frame is dropped only for
  // buffer room. The request queue has an entry per shared row and a share
  // for requests without payload. The answer queue has an entry per answer
  // area row and a share for every other answer, ACKs and Read responses
  // kept in the shared rows alike.
  localparam int unsigned RowBytes = 2 * DATA_W / 8;
  localparam int unsigned Rows = Cfg.rxbuf_bytes / RowBytes;
  localparam int unsigned AreaRows = Cfg.rx_answer_bytes / RowBytes;
  localparam int unsigned RequestShare = Rows / 4;
  localparam int unsigned RequestDepth = Rows + RequestShare;
  localparam int unsigned AnswerShare = RequestShare + AreaRows;
  localparam int unsigned AnswerDepth = AreaRows + AnswerShare;
  localparam int unsigned RequestShareWidth = $clog2(RequestShare + 1);
  localparam int unsigned AnswerShareWidth = $clog2(AnswerShare + 1);

  // Drop reasons in the order they are checked
  localparam logic [3:0] DropBadFrame = 4'd0;
  localparam logic [3:0] DropMac = 4'd1;
  localparam logic [3:0] DropNotRoce = 4'd2;
  localparam logic [3:0] DropLength = 4'd3;
  localparam logic [3:0] DropChecksum = 4'd4;
  localparam logic [3:0] DropGid = 4'd5;
  localparam logic [3:0] DropUdpPort = 4'd6;
  localparam logic [3:0] DropBth = 4'd7;
  localparam logic [3:0] DropIcrc = 4'd8;
  localparam logic [3:0] DropSpace = 4'd9;
  localparam logic [3:0] DropDescFull = 4'd10;

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  logic     commit;
  logic     failed;
  logic     good;
  logic     request_ready;
  logic     answer_ready;
  logic     header_only;
  logic     answer;
  logic     in_area;
  logic     request_share_room_q;
  logic     answer_share_room_q;
  rx_desc_t desc;

  assign header_only = place_rows == '0;
  assign answer      = opcode_is_answer(hdr.bth.opcode);
  assign in_area     = place_addr[RXB_ANSWER_BIT] && !header_only;

  always_comb begin
    failed      = 1'b1;
    drop_reason = DropDescFull;
    if (end_bad) begin
      drop_reason = DropBadFrame;
    end else if (!hdr.mac_ok) begin
      drop_reason = DropMac;
    end else if (!hdr.ip_ok) begin
      drop_reason = DropNotRoce;
    end else if (end_truncated || !hdr.len_ok) begin
      drop_reason = DropLength;
    end else if (!hdr.csum_ok) begin
      drop_reason = DropChecksum;
    end else if (!hdr.gid_ok) begin
      drop_reason = DropGid;
    end else if (!hdr.udp_ok) begin
      drop_reason = DropUdpPort;
    end else if (!hdr.bth_ok) begin
      drop_reason = DropBth;
    end else if (!end_icrc_ok) begin
      drop_reason = DropIcrc;
    end else if (place_space_fail) begin
      drop_reason = DropSpace;
    end else if (answer) begin
      failed = !answer_ready || (!in_area && !answer_share_room_q);
    end else begin
      failed = !request_ready || (header_only && !request_share_room_q);
    end
  end

  // A drop waits for room to release its rows, which the buffer gives at
  // once unless two drops are already queued.
  assign commit     = hdr_valid && end_valid && place_valid && drop_ready;
  assign good       = commit && !failed;
  assign hdr_pop    = commit;
  assign end_pop    = commit;
  assign place_pop  = commit;
  assign drop_valid = commit && failed && place_rows != '0;
  assign drop_addr  = place_addr;
  assign drop_rows  = place_rows;
  assign count_good = good;
  assign count_drop = commit && failed;

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------

  logic                  ext_reth;
  logic                  ext_imm;
  logic                  ext_aeth;
  logic                  ext_atomic;
  logic                  ext_atomic_ack;
  nr_reth_t              reth;
  nr_aeth_t              aeth;
  nr_atomic_eth_t        atomic_eth;
  logic           [63:0] orig_value;
  nr_immdt_t             imm;

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_pkt_ext u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .opcode        (hdr.bth.opcode),
      .known         (),
      .has_reth      (ext_reth),
      .has_imm       (ext_imm),
      .has_aeth      (ext_aeth),
      .has_atomic    (ext_atomic),
      .has_atomic_ack(ext_atomic_ack),
      .ext_len       ()
  );

  assign reth       = {<<8{hdr.ext[15:0]}};
  assign aeth       = {<<8{hdr.ext[3:0]}};
  assign atomic_eth = {<<8{hdr.ext}};
  assign orig_value = {<<8{hdr.ext[11:4]}};
  assign imm        = ext_reth ? hdr.ext[19:16] : hdr.ext[3:0];

  always_comb begin
    desc           = '0;
    desc.opcode    = hdr.bth.opcode;
    desc.se        = hdr.bth.se;
    desc.mig       = hdr.bth.mig;
    desc.pad_count = hdr.bth.pad_count;
    desc.pkey      = hdr.bth.pkey;
    desc.fecn      = hdr.bth.fecn;
    desc.becn      = hdr.bth.becn;
    desc.dest_qp   = hdr.bth.dest_qp;
    desc.ack_req   = hdr.bth.ack_req;
    desc.psn       = hdr.bth.psn;
    if (ext_reth) begin
      desc.va      = reth.va;
      desc.rkey    = reth.rkey;
      desc.dma_len = reth.dma_len;
    end
    if (ext_atomic) begin
      desc.va       = atomic_eth.va;
      desc.rkey     = atomic_eth.rkey;
      desc.swap_add = atomic_eth.swap_add;
      desc.compare  = atomic_eth.compare;
    end
    if (ext_aeth) begin
      desc.syndrome = aeth.syndrome;
      desc.msn      = aeth.msn;
    end
    if (ext_atomic_ack) begin
      desc.swap_add = orig_value;
    end
    if (ext_imm) begin
      desc.imm = imm;
    end
    desc.ipv6      = hdr.ipv6;
    desc.src_ip    = hdr.src_ip;
    desc.gid_index = hdr.gid_index;
    desc.rxb_addr  = place_addr;
    desc.pay_len   = hdr.pay_len;
  end

  nr_pkt_rx_desc_fifo #(
      .T    (rx_desc_t),
      .Depth(RequestDepth)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(good && !answer),
      .push_ready(request_ready),
      .push_data (desc),
      .pop_valid (rx_request_valid),
      .pop_ready (rx_request_ready),
      .pop_data  (rx_request),
      .count     ()
  );

  nr_pkt_rx_desc_fifo #(
      .T    (rx_desc_t),
      .Depth(AnswerDepth)
  ) u_answer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(good && answer),
      .push_ready(answer_ready),
      .push_data (desc),
      .pop_valid (rx_answer_valid),
      .pop_ready (rx_answer_ready),
      .pop_data  (rx_answer),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Stored answers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answers_stored <= '0;
    end else if (good && answer) begin
      answers_stored <= answers_stored + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shares
  // ---------------------------------------------------------------------------

  // Requests without payload, and answers outside the answer area
  logic [RequestShareWidth-1:0] request_share_q;
  logic [RequestShareWidth-1:0] request_share_next;
  logic [ AnswerShareWidth-1:0] answer_share_q;
  logic [ AnswerShareWidth-1:0] answer_share_next;
  logic                         request_share_push;
  logic                         request_share_pop;
  logic                         answer_share_push;
  logic                         answer_share_pop;

  assign request_share_push = good && !answer && header_only;
  assign request_share_pop = rx_request_valid && rx_request_ready && rx_request.pay_len == '0;
  assign request_share_next = request_share_q + RequestShareWidth'(request_share_push) -
      RequestShareWidth'(request_share_pop);

  assign answer_share_push = good && answer && !in_area;
  assign answer_share_pop = rx_answer_valid && rx_answer_ready &&
      (rx_answer.pay_len == '0 || !rx_answer.rxb_addr[RXB_ANSWER_BIT]);
  assign answer_share_next = answer_share_q + AnswerShareWidth'(answer_share_push) -
      AnswerShareWidth'(answer_share_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_share_q      <= '0;
      request_share_room_q <= 1'b0;
      answer_share_q       <= '0;
      answer_share_room_q  <= 1'b0;
    end else begin
      request_share_q      <= request_share_next;
      request_share_room_q <= request_share_next < RequestShareWidth'(RequestShare);
      answer_share_q       <= answer_share_next;
      answer_share_room_q  <= answer_share_next < AnswerShareWidth'(AnswerShare);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_request_valid && !rx_request_ready |=> rx_request_valid && $stable(
      rx_request
  ))
  else $error("nr_pkt_rx_commit request descriptor changed before acceptance");

  answer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_answer_valid && !rx_answer_ready |=> rx_answer_valid && $stable(
      rx_answer
  ))
  else $error("nr_pkt_rx_commit answer descriptor changed before acceptance");

  // Every request with payload that got its rows also gets an entry
  payload_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !answer && !header_only && drop_reason == DropDescFull |-> !failed)
  else $error("nr_pkt_rx_commit frame with payload refused by the descriptor queue");

  // Every answer stored in the answer area also gets an entry
  area_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && in_area && drop_reason == DropDescFull |-> !failed)
  else $error("nr_pkt_rx_commit answer in the answer area refused by its queue");

  area_holds_answers :
  assert property (@(posedge clk) disable iff (!rst_n) commit && in_area |-> answer)
  else $error("nr_pkt_rx_commit request stored in the answer area");

  requests_on_request_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_request_valid |-> !opcode_is_answer(
      rx_request.opcode
  ))
  else $error("nr_pkt_rx_commit answer in the request queue");

  answers_on_answer_port :
  assert property (@(posedge clk) disable iff (!rst_n) rx_answer_valid |-> opcode_is_answer(
      rx_answer.opcode
  ))
  else $error("nr_pkt_rx_commit request in the answer queue");

  // Descriptors of each kind leave in frame order. The shadow queues hold
  // the descriptors written, oldest first.
  rx_desc_t request_order[$];
  rx_desc_t answer_order [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      request_order.delete();
      answer_order.delete();
    end else begin
      if (rx_request_valid && rx_request_ready) begin
        request_in_order :
        assert (request_order.size() != 0 && rx_request == request_order[0])
        else $error("nr_pkt_rx_commit request descriptor out of frame order");
        if (request_order.size() != 0) void'(request_order.pop_front());
      end
      if (rx_answer_valid && rx_answer_ready) begin
        answer_in_order :
        assert (answer_order.size() != 0 && rx_answer == answer_order[0])
        else $error("nr_pkt_rx_commit answer descriptor out of frame order");
        if (answer_order.size() != 0) void'(answer_order.pop_front());
      end
      if (good && !answer) request_order.push_back(desc);
      if (good && answer) answer_order.push_back(desc);
    end
  end

  share_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(request_share_q) <= RequestShare && 32'(answer_share_q) <= AnswerShare)
  else $error("nr_pkt_rx_commit shares overbooked (%0d, %0d)", request_share_q, answer_share_q);

  good_has_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      good |-> 32'(place_rows) == (32'(hdr.pay_len) + 127) >> 7)
  else $error("nr_pkt_rx_commit %0d rows stored for %0d bytes", place_rows, hdr.pay_len);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
