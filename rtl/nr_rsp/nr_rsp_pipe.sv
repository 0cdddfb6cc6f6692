// =============================================================================
// nr_rsp_pipe.sv
// Responder input queues and slice pipeline
// =============================================================================

module nr_rsp_pipe
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter int unsigned PipeLive = 7,
    parameter type rx_slot_desc_t = nr_rx_slot_desc_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t,
    parameter type slice_t = logic,
    parameter type slice_cmd_t = logic,
    parameter type work_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    input  logic          rx_req_valid,
    output logic          rx_req_ready,
    input  rx_slot_desc_t rx_req,

    // Checked work into the placement queue, with its free space
    output logic        work_valid,
    output work_t       work,
    input  logic  [3:0] work_space,

    // Placement error that stops the slot until it is reloaded or reset
    input logic     [3:0] place_stop_valid,
    input nr_slot_t [3:0] place_stop_slot,
    input logic           stop_valid,
    input nr_slot_t       stop_slot,

    // Request items inside this block, and an RQ doorbell leaving it
    output logic     [PipeLive-1:0] live_valid,
    output nr_slot_t [PipeLive-1:0] live_slot,
    output logic                    retire_valid,
    output nr_slot_t                retire_slot,

    // Work or a flush step that holds the slot, from any operation
    output logic     hold_set_valid,
    output nr_slot_t hold_set_slot,

    output logic [CNT_RSP_NUM-1:0] count_event
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIndexW = $clog2(NumSlots);
  localparam int unsigned SliceW = $bits(slice_t);
  localparam int unsigned RxDepth = 4;
  localparam int unsigned RxPtrW = 2;
  localparam int unsigned SeqW = 4;
  localparam int unsigned NumPkeys = Cfg.num_pkeys;
  localparam int unsigned PkeyIndexW = $clog2(NumPkeys);

  // A flush step completes one receive WQE of a QP in Error. It carries its
  // slot in rx.slot.
  typedef struct packed {
    logic          is_slice;
    logic          is_flush;
    slice_cmd_t    cmd;
    rx_slot_desc_t rx;
  } nr_rsp_item_t;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    slice_cmd_t      cmd;
  } nr_rsp_slice_entry_t;

  // ---------------------------------------------------------------------------
  // Slice command queue
  // ---------------------------------------------------------------------------

  nr_rsp_slice_entry_t            slice_in;
  nr_rsp_slice_entry_t            slice_head;
  logic                           slice_head_valid;
  logic                           slice_pop;
  logic                [SeqW-1:0] seq_q;
  logic                           slice_accept;
  // Occupancy is not needed, the queue's own ready covers it
  // verilator lint_off UNUSEDSIGNAL
  logic                [     1:0] slice_count;
  // verilator lint_on UNUSEDSIGNAL

  // The deferred-doorbell flag of a FILL is for nr_sched only
  logic                           unused_sq_deferred;
  assign unused_sq_deferred = slice_req.sq_deferred;

  always_comb begin
    slice_in = '0;
    slice_in.seq = seq_q;
    slice_in.cmd.op = slice_req.op;
    slice_in.cmd.slot = slice_req.slot;
    slice_in.cmd.mask = slice_req.mask;
    slice_in.cmd.image.state = slice_req.qpc.attr.state[2:0];
    slice_in.cmd.image.epsn           = (slice_req.op == SLICE_FILL) ?
        slice_req.qpc.dyn.epsn : slice_req.qpc.attr.rq_psn;
    slice_in.cmd.image.msn = slice_req.qpc.dyn.msn;
    slice_in.cmd.image.nak_sent = slice_req.qpc.dyn.resp_flags[RESP_FLAG_NAK_SENT];
    slice_in.cmd.image.send_busy = slice_req.qpc.dyn.resp_flags[RESP_FLAG_SEND_IN_PROGRESS];
    slice_in.cmd.image.write_busy = slice_req.qpc.dyn.resp_flags[RESP_FLAG_WRITE_IN_PROGRESS];
    slice_in.cmd.image.pmtu = slice_req.qpc.attr.pmtu[2:0];
    slice_in.cmd.image.access = slice_req.qpc.attr.access[3:0];
    slice_in.cmd.image.min_rnr_timer = slice_req.qpc.attr.min_rnr_timer[4:0];
    slice_in.cmd.image.max_dest_rd_atomic = slice_req.qpc.attr.max_dest_rd_atomic;
    slice_in.cmd.image.ring_head = slice_req.qpc.dyn.ring_head[4:0];
    slice_in.cmd.image.ring_count = slice_req.qpc.dyn.ring_count[4:0];
    slice_in.cmd.image.pkey_index = slice_req.qpc.path.pkey_index;
    slice_in.cmd.image.sgid_index = slice_req.qpc.path.sgid_index;
    slice_in.cmd.image.dgid_low = {
      slice_req.qpc.path.dgid[12],
      slice_req.qpc.path.dgid[13],
      slice_req.qpc.path.dgid[14],
      slice_req.qpc.path.dgid[15]
    };
    slice_in.cmd.image.rq_pi = slice_req.qpc.dyn.rq_pi;
    slice_in.cmd.image.rq_ci = slice_req.qpc.dyn.rq_ci;
    slice_in.cmd.image.rq_log_depth = slice_req.qpc.attr.rq_log_depth;
    slice_in.cmd.image.rq_log_stride = slice_req.qpc.attr.rq_log_stride;
    slice_in.cmd.image.rq_base = slice_req.qpc.attr.rq_base;
    slice_in.cmd.image.recv_offset = slice_req.qpc.dyn.recv_offset;
    slice_in.cmd.image.write_va = slice_req.qpc.dyn.write_va;
    slice_in.cmd.image.write_rkey = slice_req.qpc.dyn.write_rkey;
    slice_in.cmd.image.write_remaining = slice_req.qpc.dyn.write_remaining;
    slice_in.cmd.image.rcq = slice_req.qpc.attr.rcq;
    slice_in.cmd.image.pd = slice_req.qpc.attr.pd;
    slice_in.cmd.image.qpn = slice_req.qpc.attr.qpn;
    slice_in.cmd.image.mig_state = slice_req.qpc.attr.path_mig_state[1:0];
    slice_in.cmd.image.dest_qpn = slice_req.qpc.attr.dest_qpn;
  end

  nr_fifo #(
      .T    (nr_rsp_slice_entry_t),
      .Depth(2)
  ) u_slice_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (slice_in),
      .pop_valid (slice_head_valid),
      .pop_ready (slice_pop),
      .pop_data  (slice_head),
      .count     (slice_count)
  );

  assign slice_accept = slice_req_valid && slice_req_ready;

  // ---------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------

  rx_slot_desc_t              rx_entries_q  [RxDepth];
  logic          [  SeqW-1:0] rx_seq_q      [RxDepth];
  logic          [RxPtrW-1:0] rx_write_q;
  logic          [RxPtrW-1:0] rx_read_q;
  logic          [  RxPtrW:0] rx_count_q;
  logic          [  RxPtrW:0] rx_count_next;
  logic                       rx_ready_q;
  logic                       rx_accept;
  logic                       rx_pop;
  logic                       rx_head_valid;

  assign rx_accept     = rx_req_valid && rx_ready_q;
  assign rx_req_ready  = rx_ready_q;
  assign rx_head_valid = (rx_count_q != '0);

  always_comb begin
    rx_count_next = rx_count_q;
    if (rx_accept && !rx_pop) begin
      rx_count_next = rx_count_q + 1'b1;
    end else if (rx_pop && !rx_accept) begin
      rx_count_next = rx_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_write_q <= '0;
      rx_read_q  <= '0;
      rx_count_q <= '0;
      rx_ready_q <= 1'b0;
      seq_q      <= '0;
    end else begin
      if (rx_accept) begin
        rx_write_q <= rx_write_q + 1'b1;
      end
      if (rx_pop) begin
        rx_read_q <= rx_read_q + 1'b1;
      end
      rx_count_q <= rx_count_next;
      rx_ready_q <= (rx_count_next != (RxPtrW + 1)'(RxDepth));
      if (rx_accept || slice_accept) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_accept) begin
      rx_entries_q[rx_write_q] <= rx_req;
      rx_seq_q[rx_write_q]     <= seq_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  // S0 issues the slice read. It waits while S1 is occupied, which spaces
  // issues two cycles apart, and while S3 writes the RAM, which is the one
  // port's other use.
  logic                            s1_valid_q;
  nr_rsp_item_t                    s1_item_q;
  logic                            s2_valid_q;
  nr_rsp_item_t                    s2_item_q;
  slice_t                          s2_slice_q;
  logic          [      PSN_W-1:0] s2_num_rsp_q      [1:5];
  nr_slot_t                        s2_slot_q;
  logic                            s3_valid_q;
  logic                            s3_write_q;
  logic                            s3_is_rx_q;
  nr_slot_t                        s3_slot_q;
  slice_t                          s3_slice_q;
  logic                            s3_va_carry_q;
  slice_t                          s3_slice_final;
  logic                            s3_work_valid_q;
  work_t                           s3_work_q;
  logic                            s3_clear_error_q;
  logic                            s3_slice_rsp_q;
  // Only the fields this unit returns on a slice read are used
  // verilator lint_off UNUSEDSIGNAL
  slice_t                          s3_read_slice_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          [CNT_RSP_NUM-1:0] s3_count_q;

  logic                            pick_slice;
  logic                            pick_flush;
  logic                            flush_pop;
  nr_slot_t                        flush_head;
  logic                            flush_head_valid;
  logic          [            2:0] flush_free;
  logic                            s3_flush_q;
  logic                            s3_non_packet_q;
  logic                            head_valid;
  logic                            head_is_packet;
  logic          [       SeqW-1:0] seq_diff;
  logic                            port_free;
  logic          [            1:0] packets_in_flight;
  logic                            space_ok;
  logic                            issue;
  nr_rsp_item_t                    issue_item;
  rx_slot_desc_t                   rx_head;

  assign rx_head = rx_entries_q[rx_read_q];
  assign seq_diff = rx_seq_q[rx_read_q] - slice_head.seq;

  // Equal tags arrived together, and the slice command goes first
  assign pick_slice = slice_head_valid && (!rx_head_valid || !seq_diff[SeqW-1]);
  assign head_valid = slice_head_valid || rx_head_valid;
  assign head_is_packet = !pick_slice && (rx_head.kind == RX_PKT);

  // Operations in S1 to S3 that may still hand off work or a flush step
  always_comb begin
    packets_in_flight = '0;
    if (s1_valid_q) begin
      packets_in_flight = packets_in_flight + 1'b1;
    end
    if (s2_valid_q) begin
      packets_in_flight = packets_in_flight + 1'b1;
    end
    if (s3_work_valid_q || s3_flush_q) begin
      packets_in_flight = packets_in_flight + 1'b1;
    end
  end

  // A MODIFY, an RQ doorbell or a flush step can produce flush work and one
  // more flush step, so it issues only with room for both.
  assign space_ok = (pick_flush || !head_is_packet) ?
      (work_space > 4'(packets_in_flight)) &&
      (32'(flush_free) + 32'(pick_flush) > 32'(packets_in_flight)) :
      (work_space > 4'(packets_in_flight));
  assign port_free = !s1_valid_q && !(s3_valid_q && s3_write_q);
  assign issue = (head_valid || flush_head_valid) && port_free && space_ok;
  assign flush_pop = issue && pick_flush;
  assign slice_pop = issue && !pick_flush && pick_slice;
  assign rx_pop = issue && !pick_flush && !pick_slice;

  always_comb begin
    issue_item          = '0;
    issue_item.is_slice = !pick_flush && pick_slice;
    issue_item.is_flush = pick_flush;
    issue_item.cmd      = slice_head.cmd;
    issue_item.rx       = rx_head;
    if (pick_flush) begin
      issue_item.rx      = '0;
      issue_item.rx.slot = flush_head;
    end
  end

  // ---------------------------------------------------------------------------
  // Flush steps
  // ---------------------------------------------------------------------------

  // Flush steps go ahead of everything else. Their order against other work
  // of the slot is free, because each step reads the slot's indices afresh.
  localparam int unsigned FlushDepth = 4;

  nr_slot_t       flush_q       [FlushDepth];
  logic     [1:0] flush_write_q;
  logic     [1:0] flush_read_q;
  logic     [2:0] flush_count_q;
  logic           flush_push;

  assign flush_head       = flush_q[flush_read_q];
  assign flush_head_valid = (flush_count_q != '0);
  assign pick_flush       = flush_head_valid;
  assign flush_free       = 3'(FlushDepth) - flush_count_q;
  assign flush_push       = s3_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_write_q <= '0;
      flush_read_q  <= '0;
      flush_count_q <= '0;
    end else begin
      if (flush_push) begin
        flush_write_q <= flush_write_q + 1'b1;
      end
      if (flush_pop) begin
        flush_read_q <= flush_read_q + 1'b1;
      end
      if (flush_push && !flush_pop) begin
        flush_count_q <= flush_count_q + 1'b1;
      end else if (flush_pop && !flush_push) begin
        flush_count_q <= flush_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_push) begin
      flush_q[flush_write_q] <= s3_slot_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Slice RAM
  // ---------------------------------------------------------------------------

  nr_slot_t                  issue_slot;
  logic                      ram_en;
  logic     [SlotIndexW-1:0] ram_addr;
  logic     [    SliceW-1:0] ram_rdata;

  assign issue_slot = pick_flush ? flush_head : pick_slice ? slice_head.cmd.slot : rx_head.slot;
  assign ram_en = issue || (s3_valid_q && s3_write_q);
  assign ram_addr   = (s3_valid_q && s3_write_q) ? s3_slot_q[SlotIndexW-1:0]
                                                 : issue_slot[SlotIndexW-1:0];

  nr_ram_sp #(
      .Depth(NumSlots),
      .Width(SliceW)
  ) u_slice_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (s3_valid_q && s3_write_q),
      .addr (ram_addr),
      .wdata(s3_slice_final),
      .rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // S1: slice data and forwarding
  // ---------------------------------------------------------------------------

  // Only S3 can hold a newer image of the slot in S1: S2 is always empty
  // while S1 is occupied, because issues are two cycles apart.
  nr_slot_t             s1_slot;
  logic                 s1_forward;
  slice_t               s1_slice;
  logic     [PSN_W-1:0] s1_num_rsp [1:5];

  assign s1_slot    = s1_item_q.is_slice ? s1_item_q.cmd.slot : s1_item_q.rx.slot;
  assign s1_forward = s3_valid_q && s3_write_q && (s3_slot_q == s1_slot);
  assign s1_slice   = s1_forward ? s3_slice_final : slice_t'(ram_rdata);

  // Read response count for each path MTU, selected in S2
  always_comb begin
    for (int code = 1; code <= 5; code++) begin
      logic [31:0] length;
      logic        part;
      length = s1_item_q.rx.desc.dma_len;
      part = (length & ((32'd1 << (7 + code)) - 1)) != '0;
      s1_num_rsp[code] = (length == '0) ? PSN_W'(1) : PSN_W'(length >> (7 + code)) + PSN_W'(part);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_item_q <= issue_item;
    end
    if (s1_valid_q) begin
      s2_item_q    <= s1_item_q;
      s2_slot_q    <= s1_slot;
      s2_slice_q   <= s1_slice;
      s2_num_rsp_q <= s1_num_rsp;
    end
  end

  // ---------------------------------------------------------------------------
  // P_Key table and error latch
  // ---------------------------------------------------------------------------

  logic [  NumPkeys-1:0][15:0] pkey_table_q;
  logic [  NumSlots-1:0]       error_q;
  logic [  NumSlots-1:0]       entry_stop_q;
  logic [REG_ADDR_W-1:0]       pkey_offset;

  assign pkey_offset = tbl_wr.addr - REG_PKEY_TABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkey_table_q <= {NumPkeys{PKEY_DEFAULT}};
    end else if (tbl_wr_valid && tbl_wr.addr >= REG_PKEY_TABLE &&
                 32'(pkey_offset) < 4 * NumPkeys) begin
      pkey_table_q[pkey_offset[2+:PkeyIndexW]] <= tbl_wr.data[15:0];
    end
  end

  // A stop from the placement queue also marks the slot, because its failing
  // or poisoned entries complete the receive WQE of a Send in progress. A stop
  // from nr_rdat does not, so the move to Error flushes that WQE.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q      <= '0;
      entry_stop_q <= '0;
    end else begin
      if (s3_valid_q && s3_clear_error_q) begin
        error_q[s3_slot_q[SlotIndexW-1:0]]      <= 1'b0;
        entry_stop_q[s3_slot_q[SlotIndexW-1:0]] <= 1'b0;
      end
      for (int s = 0; s < 4; s++) begin
        if (place_stop_valid[s]) begin
          error_q[place_stop_slot[s][SlotIndexW-1:0]]      <= 1'b1;
          entry_stop_q[place_stop_slot[s][SlotIndexW-1:0]] <= 1'b1;
        end
      end
      if (stop_valid) begin
        error_q[stop_slot[SlotIndexW-1:0]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // S2: checks and next state
  // ---------------------------------------------------------------------------

  slice_t                              next;
  logic                                write_slice;
  logic                                clear_error;
  logic                                rsp_read;
  work_t                               result;
  logic                                result_valid;
  logic                                va_advance;
  logic                                flush_step;
  logic   [CNT_RSP_NUM-1:0]            count;
  logic   [           15:0]            table_pkey;
  logic   [            5:1][PSN_W-1:0] num_rsp_by_mtu;

  assign table_pkey = (32'(s2_slice_q.pkey_index) < NumPkeys) ?
      pkey_table_q[s2_slice_q.pkey_index[PkeyIndexW-1:0]] : 16'h0000;

  always_comb begin
    for (int code = 1; code <= 5; code++) begin
      num_rsp_by_mtu[code] = s2_num_rsp_q[code];
    end
  end

  nr_rsp_check #(
      .item_t (nr_rsp_item_t),
      .slice_t(slice_t),
      .work_t (work_t)
  ) u_check (
      .item                 (s2_item_q),
      .cur                  (s2_slice_q),
      .num_rsp_by_mtu       (num_rsp_by_mtu),
      .slot_error           (error_q[s2_item_q.rx.slot[SlotIndexW-1:0]]),
      .slot_stopped_by_entry(entry_stop_q[s2_slot_q[SlotIndexW-1:0]]),
      .table_pkey           (table_pkey),
      .next                 (next),
      .write_slice          (write_slice),
      .clear_error          (clear_error),
      .rsp_read             (rsp_read),
      .result               (result),
      .result_valid         (result_valid),
      .va_advance           (va_advance),
      .flush_step           (flush_step),
      .count                (count)
  );

  // ---------------------------------------------------------------------------
  // S3: slice write and hand-off
  // ---------------------------------------------------------------------------

  // The write VA adds a full packet to 64 bits over two stages: the low word
  // and its carry in S2, the high word on the way into the RAM.
  logic [32:0] va_low_sum;

  assign va_low_sum = {1'b0, next.write_va[31:0]} +
      (va_advance ? 33'(s2_item_q.rx.desc.pay_len) : 33'd0);

  always_comb begin
    s3_slice_final = s3_slice_q;
    s3_slice_final.write_va[63:32] = s3_slice_q.write_va[63:32] + 32'(s3_va_carry_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q       <= 1'b0;
      s3_write_q       <= 1'b0;
      s3_is_rx_q       <= 1'b0;
      s3_flush_q       <= 1'b0;
      s3_non_packet_q  <= 1'b0;
      s3_work_valid_q  <= 1'b0;
      s3_clear_error_q <= 1'b0;
      s3_slice_rsp_q   <= 1'b0;
      s3_count_q       <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_write_q <= s2_valid_q && write_slice;
      s3_is_rx_q <= s2_valid_q && !s2_item_q.is_slice;
      s3_flush_q <= s2_valid_q && flush_step;
      s3_non_packet_q  <= s2_valid_q && !s2_item_q.is_slice &&
          (s2_item_q.is_flush || s2_item_q.rx.kind == RX_RQ_DB);
      s3_work_valid_q <= s2_valid_q && result_valid;
      s3_clear_error_q <= s2_valid_q && clear_error;
      s3_slice_rsp_q <= s2_valid_q && rsp_read;
      s3_count_q <= s2_valid_q ? count : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_slot_q                 <= s2_item_q.is_slice ? s2_item_q.cmd.slot : s2_item_q.rx.slot;
      s3_slice_q                <= next;
      s3_slice_q.write_va[31:0] <= va_low_sum[31:0];
      s3_va_carry_q             <= va_low_sum[32];
      s3_work_q                 <= result;
      s3_read_slice_q           <= s2_slice_q;
    end
  end

  assign work_valid     = s3_work_valid_q;
  assign work           = s3_work_q;
  // An RQ doorbell or flush step that hands off nothing leaves the unit here
  assign retire_valid   = s3_non_packet_q && !s3_work_valid_q && !s3_flush_q;
  assign retire_slot    = s3_slot_q;
  assign hold_set_valid = s3_work_valid_q || s3_flush_q;
  assign hold_set_slot  = s3_slot_q;
  assign count_event    = s3_count_q;

  // Slice read return
  always_comb begin
    slice_rsp = '0;
    slice_rsp.slot = s3_slot_q;
    slice_rsp.qpc.attr.rq_psn = s3_read_slice_q.epsn;
    slice_rsp.qpc.attr.rcq = s3_read_slice_q.rcq;
    slice_rsp.qpc.attr.rq_base = s3_read_slice_q.rq_base;
    slice_rsp.qpc.attr.rq_log_depth = s3_read_slice_q.rq_log_depth;
    slice_rsp.qpc.attr.rq_log_stride = s3_read_slice_q.rq_log_stride;
    slice_rsp.qpc.attr.access = 8'(s3_read_slice_q.access);
    slice_rsp.qpc.attr.min_rnr_timer = 8'(s3_read_slice_q.min_rnr_timer);
    slice_rsp.qpc.attr.max_dest_rd_atomic = s3_read_slice_q.max_dest_rd_atomic;
    slice_rsp.qpc.dyn.rq_pi = s3_read_slice_q.rq_pi;
    slice_rsp.qpc.dyn.rq_ci = s3_read_slice_q.rq_ci;
    slice_rsp.qpc.dyn.epsn = s3_read_slice_q.epsn;
    slice_rsp.qpc.dyn.msn = s3_read_slice_q.msn;
    slice_rsp.qpc.dyn.resp_flags[RESP_FLAG_NAK_SENT] = s3_read_slice_q.nak_sent;
    slice_rsp.qpc.dyn.resp_flags[RESP_FLAG_SEND_IN_PROGRESS] = s3_read_slice_q.send_busy;
    slice_rsp.qpc.dyn.resp_flags[RESP_FLAG_WRITE_IN_PROGRESS] = s3_read_slice_q.write_busy;
    slice_rsp.qpc.dyn.recv_offset = s3_read_slice_q.recv_offset;
    slice_rsp.qpc.dyn.write_va = s3_read_slice_q.write_va;
    slice_rsp.qpc.dyn.write_rkey = s3_read_slice_q.write_rkey;
    slice_rsp.qpc.dyn.write_remaining = s3_read_slice_q.write_remaining;
    slice_rsp.qpc.dyn.ring_head = 8'(s3_read_slice_q.ring_head);
    slice_rsp.qpc.dyn.ring_count = 8'(s3_read_slice_q.ring_count);
    slice_rsp.qpc.dyn.ring_tail = 8'(s3_read_slice_q.ring_head - s3_read_slice_q.ring_count);
  end

  assign slice_rsp_valid = s3_slice_rsp_q;

  // ---------------------------------------------------------------------------
  // Live request items
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < RxDepth; i++) begin
      logic [RxPtrW-1:0] position;
      position      = rx_read_q + RxPtrW'(i);
      live_valid[i] = (RxPtrW + 1)'(i) < rx_count_q;
      live_slot[i]  = rx_entries_q[position].slot;
    end
    live_valid[RxDepth]   = s1_valid_q && !s1_item_q.is_slice;
    live_slot[RxDepth]    = s1_item_q.rx.slot;
    live_valid[RxDepth+1] = s2_valid_q && !s2_item_q.is_slice;
    live_slot[RxDepth+1]  = s2_item_q.rx.slot;
    live_valid[RxDepth+2] = s3_is_rx_q && !retire_valid;
    live_slot[RxDepth+2]  = s3_slot_q;
    for (int i = 0; i < FlushDepth; i++) begin
      logic [1:0] position;
      position                = flush_read_q + 2'(i);
      live_valid[RxDepth+3+i] = 3'(i) < flush_count_q;
      live_slot[RxDepth+3+i]  = flush_q[position];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  if (PipeLive != RxDepth + 3 + FlushDepth) begin : g_bad_live
    $error("nr_rsp_pipe PipeLive must be the two queue depths plus three");
  end

  issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) issue |=> !issue)
  else $error("nr_rsp_pipe issued on two consecutive cycles");

  one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(issue && s3_valid_q && s3_write_q))
  else $error("nr_rsp_pipe slice read and write in one cycle");

  stages_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(s1_valid_q && s2_valid_q))
  else $error("nr_rsp_pipe S1 and S2 occupied together");

  rx_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_accept |-> rx_count_q != (RxPtrW + 1)'(RxDepth))
  else $error("nr_rsp_pipe request queue overflow");

  work_has_space :
  assert property (@(posedge clk) disable iff (!rst_n) work_valid |-> work_space != '0)
  else $error("nr_rsp_pipe work handed off without placement space");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
