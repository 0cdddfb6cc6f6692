// =============================================================================
// nr_req_fetch.sv
// WQE read chains and parsing
// =============================================================================

module nr_req_fetch
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter type         batch_t       = logic,
    parameter type         wqe_t         = logic,
    parameter int unsigned InflightDepth = 176
) (
    input logic clk,
    input logic rst_n,

    // Batches to read, from grants and continuations
    input  logic   batch_valid,
    output logic   batch_ready,
    input  batch_t batch,

    output logic            rd_req_valid,
    input  logic            rd_req_ready,
    output nr_dma_rd_req_t  rd_req,
    input  logic            rd_data_valid,
    output logic            rd_data_ready,
    // Reads return in order, so the tag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t rd_data,
    // verilator lint_on UNUSEDSIGNAL

    // Parsed WQEs, in read order
    output logic wqe_valid,
    input  logic wqe_ready,
    output wqe_t wqe,

    // SGEs of a multi-SGE WQE stay here until the top has sent them
    output nr_sge_t [MAX_SGE-1:0] park_sges,
    input  logic                  park_release
);

  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam int unsigned SgeBytes = $bits(nr_sge_t) / 8;

  // ---------------------------------------------------------------------------
  // Address generation
  // ---------------------------------------------------------------------------

  // Offset of the WQE in the ring, then the 64-bit base add split over two
  // stages at bit 32
  logic            tail_req_valid;
  batch_t          tail_req;
  logic            next_valid_q;
  batch_t          next_q;
  batch_t          successor;
  logic            from_chain;
  logic            issue_valid;
  batch_t          issue;
  logic            a0_valid_q;
  batch_t          a0_batch_q;
  logic     [32:0] a0_low_q;
  logic            a1_valid_q;
  batch_t          a1_batch_q;
  nr_addr_t        a1_addr_q;
  logic            a1_advance;
  logic            a0_advance;
  logic            infl_push_ready;
  logic     [31:0] ring_offset;
  logic     [15:0] wrapped;

  // Tail reads first, then the rest of a chain, then new chains
  assign issue_valid = tail_req_valid || next_valid_q || batch_valid;
  assign from_chain  = !tail_req_valid && (next_valid_q || batch_valid);
  assign batch_ready = a0_advance && !tail_req_valid && !next_valid_q;

  always_comb begin
    if (tail_req_valid) begin
      issue = tail_req;
    end else if (next_valid_q) begin
      issue = next_q;
    end else begin
      issue = batch;
    end
  end

  // Next batch of the chain, read without waiting for this one
  always_comb begin
    successor       = issue;
    successor.index = issue.index + 16'(issue.count);
    successor.count = batch_count(successor.index, issue.gpi, issue.log_depth, issue.log_stride);
    successor.more  = issue.more - 1'b1;
  end

  always_comb begin
    wrapped     = issue.index & ((16'd1 << issue.log_depth) - 1'b1);
    ring_offset = 32'(wrapped) << (6 + issue.log_stride);
    if (issue.tail) begin
      ring_offset = ring_offset + 32'(BeatBytes);
    end
  end

  assign a1_advance = !a1_valid_q || (rd_req_ready && infl_push_ready);
  assign a0_advance = !a0_valid_q || a1_advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a0_valid_q   <= 1'b0;
      a1_valid_q   <= 1'b0;
      next_valid_q <= 1'b0;
    end else begin
      if (a0_advance) begin
        a0_valid_q <= issue_valid;
      end
      if (a1_advance) begin
        a1_valid_q <= a0_valid_q;
      end
      if (a0_advance && from_chain) begin
        next_valid_q <= issue.more != '0 && successor.index != issue.gpi;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a0_advance && from_chain) begin
      next_q <= successor;
    end
  end

  always_ff @(posedge clk) begin
    if (a0_advance && issue_valid) begin
      a0_batch_q <= issue;
      a0_low_q   <= {1'b0, issue.base[31:0]} + {1'b0, ring_offset};
    end
    if (a1_advance && a0_valid_q) begin
      a1_batch_q <= a0_batch_q;
      a1_addr_q  <= {a0_batch_q.base[63:32] + 32'(a0_low_q[32]), a0_low_q[31:0]};
    end
  end

  assign rd_req_valid = a1_valid_q && infl_push_ready;
  always_comb begin
    rd_req      = '0;
    rd_req.addr = a1_addr_q;
    rd_req.tag  = '0;
    if (a1_batch_q.tail) begin
      rd_req.len = PLEN_W'(SgeBytes * (32'(a1_batch_q.num_sge) - 1));
    end else begin
      rd_req.len = PLEN_W'(BeatBytes * 32'(a1_batch_q.count));
    end
  end

  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------

  logic   infl_valid;
  logic   infl_ready;
  batch_t infl;

  nr_req_ram_fifo #(
      .T    (batch_t),
      .Depth(InflightDepth)
  ) u_inflight (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_req_valid && rd_req_ready),
      .push_ready(infl_push_ready),
      .push_data (a1_batch_q),
      .pop_valid (infl_valid),
      .pop_ready (infl_ready),
      .pop_data  (infl)
  );

  // ---------------------------------------------------------------------------
  // Parse
  // ---------------------------------------------------------------------------

  logic                         beat_ready;
  logic                         beat_fire;
  logic           [        3:0] beat_k_q;
  logic                         stopped_q;
  nr_wqe_ctrl_t                 ctrl;
  nr_wqe_remote_t               remote;
  nr_wqe_atomic_t               atomic;
  nr_sge_t                      sge0;
  logic                         last_beat;
  logic                         is_multi;
  logic                         park_free;
  logic                         live;
  logic                         park_busy_q;
  logic           [        2:0] tail_beat_q;
  logic           [        2:0] tail_beats;
  logic           [       31:0] tail_sum_q;
  logic                         tail_error_q;
  logic           [       31:0] beat_sum;
  logic                         out_valid_q;
  wqe_t                         out_q;
  logic                         out_free;
  nr_sge_t        [MAX_SGE-1:0] park_q;
  nr_wqe_ctrl_t                 park_ctrl_q;
  nr_wqe_remote_t               park_remote_q;
  nr_wqe_atomic_t               park_atomic_q;
  logic           [       31:0] length;
  logic           [       31:0] mtu_mask;
  nr_psn_t                      num_psn;
  logic                         is_atomic;

  assign ctrl = nr_wqe_ctrl_t'(rd_data.data[127:0]);
  assign remote = nr_wqe_remote_t'(rd_data.data[255:128]);
  assign atomic = nr_wqe_atomic_t'(rd_data.data[383:256]);
  assign sge0 = nr_sge_t'(rd_data.data[511:384]);
  assign is_atomic = !infl.tail &&
      ((ctrl.opcode == WQE_CMP_SWAP) || (ctrl.opcode == WQE_FETCH_ADD));
  assign is_multi = !infl.flush && !rd_data.error && (ctrl.num_sge > 8'd1) && !is_atomic;
  assign last_beat = infl.tail ? (tail_beat_q == tail_beats - 1'b1) :
      (32'(beat_k_q) == 32'(infl.count) - 1);
  assign out_free = !out_valid_q || wqe_ready;

  // Tail beats hold four SGEs each, after the one in the first beat
  assign tail_beats = 3'((32'(infl.num_sge) + 2) >> 2);

  // A multi-SGE WQE that finds the park taken is handed on marked for a
  // later read, which ends its grant. Waiting here instead could deadlock,
  // since the tail that frees the park may be queued behind this beat.
  assign park_free = !park_busy_q && !tail_req_valid;
  assign beat_ready = infl_valid && out_free;
  assign beat_fire = beat_ready && rd_data_valid;
  assign rd_data_ready = beat_ready;
  assign infl_ready = beat_fire && last_beat;
  assign live = !(stopped_q && beat_k_q != '0);

  // Message length and PSN count
  always_comb begin
    length   = (ctrl.num_sge == '0) ? '0 : sge0.length;
    mtu_mask = 32'(mtu_bytes(infl.pmtu)) - 1;
    if (infl.tail) begin
      length = tail_sum_q + beat_sum;
    end
  end

  always_comb begin
    logic [32:0] rounded;
    rounded = 33'(length) + 33'(mtu_mask);
    num_psn = nr_psn_t'(rounded >> (7 + infl.pmtu));
    if (is_atomic || length == '0) begin
      num_psn = 24'd1;
    end
  end

  always_comb begin
    beat_sum = '0;
    for (int i = 0; i < 4; i++) begin
      if (32'(tail_beat_q) * 4 + 1 + i < 32'(infl.num_sge)) begin
        beat_sum = beat_sum + rd_data.data[128*i+64+:32];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_k_q       <= '0;
      stopped_q      <= 1'b0;
      out_valid_q    <= 1'b0;
      park_busy_q    <= 1'b0;
      tail_beat_q    <= '0;
      tail_sum_q     <= '0;
      tail_req_valid <= 1'b0;
      tail_error_q   <= 1'b0;
    end else begin
      if (wqe_ready) begin
        out_valid_q <= 1'b0;
      end
      if (park_release) begin
        park_busy_q <= 1'b0;
      end
      if (tail_req_valid && a0_advance) begin
        tail_req_valid <= 1'b0;
      end

      if (beat_fire && infl.tail) begin
        tail_beat_q  <= last_beat ? '0 : tail_beat_q + 1'b1;
        tail_sum_q   <= last_beat ? '0 : tail_sum_q + beat_sum;
        tail_error_q <= !last_beat && (tail_error_q || rd_data.error);
        if (last_beat) begin
          out_valid_q <= 1'b1;
        end
      end else if (beat_fire) begin
        beat_k_q <= last_beat ? '0 : beat_k_q + 1'b1;
        if (beat_k_q == '0) begin
          stopped_q <= 1'b0;
        end
        if (live) begin
          if (is_multi && !park_free) begin
            out_valid_q <= 1'b1;
            stopped_q   <= 1'b1;
          end else if (is_multi) begin
            // The rest of the batch is read again after the tail
            park_busy_q    <= 1'b1;
            tail_req_valid <= 1'b1;
            stopped_q      <= 1'b1;
            tail_sum_q     <= sge0.length;
          end else begin
            out_valid_q <= 1'b1;
            if (rd_data.error) begin
              stopped_q <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Tail read for a multi-SGE WQE, carrying the rest of its grant
  always_ff @(posedge clk) begin
    if (beat_fire && !infl.tail && is_multi && park_free && live) begin
      tail_req         <= infl;
      tail_req.index   <= infl.index + 16'(beat_k_q);
      tail_req.tail    <= 1'b1;
      tail_req.num_sge <= 5'(ctrl.num_sge);
      tail_req.count   <= 4'd1;
      tail_req.more    <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Park and output
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (beat_fire && !infl.tail && is_multi && park_free && live) begin
      park_q[0]     <= sge0;
      park_ctrl_q   <= ctrl;
      park_remote_q <= remote;
      park_atomic_q <= atomic;
    end
    if (beat_fire && infl.tail) begin
      for (int i = 0; i < 4; i++) begin
        if (32'(tail_beat_q) * 4 + 1 + i < MAX_SGE) begin
          park_q[32'(tail_beat_q)*4+1+i] <= nr_sge_t'(rd_data.data[128*i+:128]);
        end
      end
      if (last_beat) begin
        out_q.batch      <= infl;
        out_q.ctrl       <= park_ctrl_q;
        out_q.remote     <= park_remote_q;
        out_q.atomic     <= park_atomic_q;
        out_q.sge0       <= park_q[0];
        out_q.length     <= length;
        out_q.num_psn    <= num_psn;
        out_q.multi      <= 1'b1;
        out_q.refetch    <= 1'b0;
        out_q.batch_last <= 1'b1;
        out_q.rd_error   <= tail_error_q || rd_data.error;
      end
    end else if (beat_fire && live && is_multi && !park_free) begin
      out_q.batch       <= infl;
      out_q.batch.index <= infl.index + 16'(beat_k_q);
      out_q.multi       <= 1'b0;
      out_q.refetch     <= 1'b1;
      out_q.rd_error    <= 1'b0;
    end else if (beat_fire && live && !is_multi) begin
      out_q.batch       <= infl;
      out_q.batch.index <= infl.index + 16'(beat_k_q);
      out_q.ctrl        <= ctrl;
      out_q.remote      <= remote;
      out_q.atomic      <= atomic;
      out_q.sge0        <= sge0;
      out_q.length      <= length;
      out_q.num_psn     <= infl.flush ? '0 : num_psn;
      out_q.multi       <= 1'b0;
      out_q.refetch     <= 1'b0;
      out_q.batch_last  <= last_beat || rd_data.error;
      out_q.rd_error    <= rd_data.error;
    end
  end

  assign wqe_valid = out_valid_q;
  assign wqe       = out_q;
  assign park_sges = park_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  rd_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("nr_req_fetch WQE read changed under stall");

  batch_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      batch_valid |-> batch.count != '0 && 32'(batch.count) <= MaxBatch)
  else $error("nr_req_fetch batch of %0d WQEs", batch.count);

  beat_has_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> infl_valid)
  else $error("nr_req_fetch WQE data with no read in flight");

  tail_needs_park :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire && infl.tail |-> park_busy_q)
  else $error("nr_req_fetch tail beat without a parked WQE");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
