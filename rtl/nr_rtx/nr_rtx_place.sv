// =============================================================================
// nr_rtx_place.sv
// Read-response placement through translation and DMA
// =============================================================================

module nr_rtx_place
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // One job per accepted read response with payload
    input  logic                                       job_valid,
    output logic                                       job_room,
    input  nr_slot_t                                   job_slot,
    input  logic         [$clog2(Cfg.num_records)-1:0] job_rec,
    input  logic         [                   PD_W-1:0] job_pd,
    input  logic         [                 MLEN_W-1:0] job_offset,
    input  nr_rxb_span_t                               job_span,
    input  logic                                       job_read_done,
    input  logic                                       job_inline,
    input  logic         [                       63:0] job_value,

    // SGE list of the record, read through the record store
    output logic                                       sge_rd_valid,
    input  logic                                       sge_rd_ready,
    output logic         [$clog2(Cfg.num_records)-1:0] sge_rd_rec,
    input  logic                                       sge_valid,
    output logic                                       sge_ready,
    input  nr_sge_beat_t                               sge_beat,
    output logic                                       sge_rd_from,
    output logic         [   $clog2(Cfg.num_sges)-1:0] sge_rd_sge,
    input  logic         [   $clog2(Cfg.num_sges)-1:0] sge_next,
    input  logic         [                        4:0] sge_left,

    // Translation and host writes
    output logic            xlat_req_valid,
    input  logic            xlat_req_ready,
    output nr_xlat_req_t    xlat_req,
    input  logic            xlat_rsp_valid,
    output logic            xlat_rsp_ready,
    // Pieces return in request order, so their slot and tag are not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  nr_xlat_rsp_t    xlat_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic            wr_req_valid,
    input  logic            wr_req_ready,
    output nr_dma_wr_req_t  wr_req,
    output logic            wr_data_valid,
    input  logic            wr_data_ready,
    output nr_dma_wr_data_t wr_data,
    input  logic            wr_done_valid,
    // Write completions return in issue order, so their tag is not needed.
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_wr_done_t wr_done,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            wr_read_valid,

    // RX buffer rows of placed responses
    output logic         free_valid,
    input  logic         free_ready,
    output nr_rxb_span_t free_span,

    // Placed responses, in job order
    output logic                                   done_valid,
    input  logic                                   done_ready,
    output nr_slot_t                               done_slot,
    output logic     [$clog2(Cfg.num_records)-1:0] done_rec,
    output logic                                   done_read_done,
    output logic                                   done_error,
    output logic                                   done_write_error
);

  localparam int unsigned RecW = $clog2(Cfg.num_records);
  localparam int unsigned JobDepth = 16;
  localparam int unsigned XlatDepth = 4;
  localparam int unsigned CountW = 8;
  localparam int unsigned PositionDepth = 8;
  localparam int unsigned PositionW = $clog2(PositionDepth);
  localparam int unsigned SgeW = $clog2(Cfg.num_sges);
  localparam int unsigned ReadW = CountW + $clog2(JobDepth + 1);

  typedef logic [SgeW-1:0] sge_t;

  typedef struct packed {
    nr_slot_t          slot;
    logic [RecW-1:0]   rec;
    logic [PD_W-1:0]   pd;
    logic [MLEN_W-1:0] offset;
    nr_rxb_span_t      span;
    logic              read_done;
    logic              inline_data;
    logic [63:0]       value;
  } job_t;

  typedef struct packed {
    job_t job;
    logic error;
    logic has_writes;
  } tail_t;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  logic                          job_head_valid;
  job_t                          job_head;
  logic                          job_pop;
  logic [$clog2(JobDepth+1)-1:0] job_count;
  logic                          job_push_ready;

  nr_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_valid),
      .push_ready(job_push_ready),
      .push_data({
        job_slot, job_rec, job_pd, job_offset, job_span, job_read_done, job_inline, job_value
      }),
      .pop_valid(job_head_valid),
      .pop_ready(job_pop),
      .pop_data(job_head),
      .count(job_count)
  );

  assign job_room = 32'(job_count) + 3 <= JobDepth;

  // ---------------------------------------------------------------------------
  // Walk positions
  // ---------------------------------------------------------------------------

  // The last SGE a placed response overlapped, kept per record in a small
  // table indexed by the low record bits. A response that starts where the
  // last one of its record ended goes on from that SGE, so the SGEs before
  // it are not read again. Any other response walks the whole list.
  typedef struct packed {
    logic              valid;
    logic [RecW-1:0]   rec;
    logic [MLEN_W-1:0] stop;
    nr_sge_t           sge;
    logic [MLEN_W-1:0] prefix;
    sge_t              next;
    logic [4:0]        left;
  } position_t;

  position_t                 position_q     [PositionDepth];
  position_t                 position;
  logic                      hit;
  logic      [PositionW-1:0] position_index;

  assign position_index = job_head.rec[PositionW-1:0];
  assign position = position_q[position_index];
  assign hit = position.valid && position.rec == job_head.rec && position.stop == job_head.offset &&
      !job_head.inline_data;

  // ---------------------------------------------------------------------------
  // SGE walk: one translation request per SGE the payload overlaps
  // ---------------------------------------------------------------------------

  // A full walk takes every SGE of the list from the store. A continued walk
  // starts from the kept SGE and reads one SGE at a time through the chain
  // until the payload ends.
  typedef enum logic [1:0] {
    WALK_IDLE = 2'd0,
    WALK_FULL = 2'd1,
    WALK_STEP = 2'd2,
    WALK_READ = 2'd3
  } walk_e;

  walk_e                     walk_q;
  logic                      read_sent_q;
  nr_sge_t                   step_sge_q;
  sge_t                      step_next_q;
  logic         [       4:0] step_left_q;
  logic                      found_q;
  position_t                 last_q;
  logic         [MLEN_W-1:0] prefix_q;
  logic         [CountW-1:0] requests_q;
  logic         [MLEN_W-1:0] span_start;
  logic         [MLEN_W-1:0] span_end;
  logic                      cand_valid;
  nr_sge_t                   cand_sge;
  sge_t                      cand_next;
  logic         [       4:0] cand_left;
  logic                      cand_last;
  logic         [MLEN_W-1:0] sge_end;
  logic                      overlap;
  logic         [MLEN_W-1:0] piece_start;
  logic         [MLEN_W-1:0] piece_end;
  logic                      xq_push;
  logic                      xq_ready;
  nr_xlat_req_t              xq_data;
  logic                      mid_push;
  logic                      mid_ready;
  logic                      count_push;
  logic                      count_ready;
  logic                      step_fire;
  logic                      start_full;
  logic                      start_step;
  position_t                 position_new;

  assign span_start = job_head.offset;
  assign span_end   = job_head.offset + MLEN_W'(job_head.span.len);

  // The SGE under test comes from the store, or from the kept position
  always_comb begin
    cand_valid = sge_valid;
    cand_sge   = sge_beat.sge;
    cand_next  = sge_next;
    cand_left  = sge_left;
    case (walk_q)
      WALK_STEP: begin
        cand_valid = 1'b1;
        cand_sge   = step_sge_q;
        cand_next  = step_next_q;
        cand_left  = step_left_q;
      end
      WALK_READ: cand_left = step_left_q;
      WALK_IDLE: cand_valid = 1'b0;
      default:   ;
    endcase
  end

  // A zero-length SGE places nothing, even strictly inside the span
  assign sge_end = prefix_q + cand_sge.length;
  assign overlap = (cand_sge.length != '0) && (sge_end > span_start) && (prefix_q < span_end);
  assign piece_start = (prefix_q > span_start) ? prefix_q : span_start;
  assign piece_end = (sge_end < span_end) ? sge_end : span_end;
  assign cand_last   = (walk_q == WALK_FULL) ? sge_beat.last :
      (sge_end >= span_end || cand_left == '0);

  // A job enters the answer stage when its walk starts and its request count
  // follows at the last SGE. Answers are then taken while the walk still
  // issues requests, because the translation unit may hold later requests
  // until an answer is taken.
  assign start_step = walk_q == WALK_IDLE && job_head_valid && mid_ready && hit;
  assign start_full = walk_q == WALK_IDLE && job_head_valid && mid_ready && !hit && sge_rd_ready;
  assign sge_rd_valid = (walk_q == WALK_IDLE && job_head_valid && mid_ready && !hit) ||
      (walk_q == WALK_READ && !read_sent_q);
  assign sge_rd_rec = job_head.rec;
  assign sge_rd_from = (walk_q == WALK_READ);
  assign sge_rd_sge = step_next_q;
  assign sge_ready = (walk_q == WALK_FULL || walk_q == WALK_READ) && xq_ready;
  assign step_fire = cand_valid && xq_ready;
  assign xq_push = step_fire && overlap;
  assign mid_push = start_step || start_full;
  assign count_push = step_fire && cand_last;
  assign job_pop = count_push;

  always_comb begin
    xq_data        = '0;
    xq_data.slot   = job_head.slot;
    xq_data.key    = cand_sge.lkey;
    xq_data.pd     = job_head.pd;
    xq_data.access = 4'b0001 << ACC_LOCAL_WRITE;
    xq_data.va     = cand_sge.addr + 64'(piece_start - prefix_q);
    xq_data.len    = piece_end - piece_start;
  end

  // Position left by this walk: the last SGE it placed into
  always_comb begin
    position_new       = last_q;
    position_new.valid = (found_q || overlap) && !job_head.inline_data;
    position_new.rec   = job_head.rec;
    position_new.stop  = span_end;
    if (overlap) begin
      position_new.sge    = cand_sge;
      position_new.prefix = prefix_q;
      position_new.next   = cand_next;
      position_new.left   = cand_left;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q      <= WALK_IDLE;
      read_sent_q <= 1'b0;
      step_sge_q  <= '0;
      step_next_q <= '0;
      step_left_q <= '0;
      found_q     <= 1'b0;
      last_q      <= '0;
      prefix_q    <= '0;
      requests_q  <= '0;
      for (int index = 0; index < PositionDepth; index++) begin
        position_q[index] <= '0;
      end
    end else begin
      if (start_step) begin
        walk_q      <= WALK_STEP;
        step_sge_q  <= position.sge;
        step_next_q <= position.next;
        step_left_q <= position.left;
        prefix_q    <= position.prefix;
        requests_q  <= '0;
        found_q     <= 1'b0;
      end else if (start_full) begin
        walk_q     <= WALK_FULL;
        prefix_q   <= '0;
        requests_q <= '0;
        found_q    <= 1'b0;
      end else if (step_fire) begin
        prefix_q   <= sge_end;
        requests_q <= requests_q + CountW'(overlap);
        if (overlap) begin
          found_q <= 1'b1;
          last_q  <= position_new;
        end
        if (cand_last) begin
          walk_q                     <= WALK_IDLE;
          position_q[position_index] <= position_new;
        end else if (walk_q != WALK_FULL) begin
          // The next SGE of the chain, read on its own
          walk_q      <= WALK_READ;
          read_sent_q <= 1'b0;
          step_next_q <= cand_next;
          step_left_q <= cand_left - 1'b1;
        end
      end
      if (sge_rd_valid && sge_rd_ready && walk_q == WALK_READ) begin
        read_sent_q <= 1'b1;
      end
    end
  end

  nr_fifo #(
      .T    (nr_xlat_req_t),
      .Depth(XlatDepth)
  ) u_xlat_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(xq_push),
      .push_ready(xq_ready),
      .push_data (xq_data),
      .pop_valid (xlat_req_valid),
      .pop_ready (xlat_req_ready),
      .pop_data  (xlat_req),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Pieces to host writes
  // ---------------------------------------------------------------------------

  logic                  mid_valid;
  job_t                  mid_job;
  logic                  mid_pop;
  logic                  count_valid;
  logic [    CountW-1:0] count_head;
  logic                  answers_done;
  logic [    CountW-1:0] answered_q;
  logic [    CountW-1:0] writes_q;
  logic                  error_q;
  logic [RXB_ADDR_W-1:0] rxb_cursor_q;
  logic                  mid_started_q;
  logic                  tail_push;
  logic                  tail_ready;
  logic                  tail_fifo_ready;
  logic                  read_push_ready;
  logic                  piece_fire;
  logic                  piece_write;
  logic                  data_room;

  nr_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_mid_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mid_push),
      .push_ready(mid_ready),
      .push_data (job_head),
      .pop_valid (mid_valid),
      .pop_ready (mid_pop),
      .pop_data  (mid_job),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Request counts of walked jobs, in the order of the answer stage
  nr_fifo #(
      .T    (logic [CountW-1:0]),
      .Depth(JobDepth)
  ) u_count_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(count_push),
      .push_ready(count_ready),
      .push_data (requests_q + CountW'(overlap)),
      .pop_valid (count_valid),
      .pop_ready (mid_pop),
      .pop_data  (count_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Every answer of the head job is in once its count is known and reached.
  // A job whose payload overlaps no SGE (a response past the message) passes
  // straight through with an error.
  assign answers_done = count_valid && (answered_q == count_head);

  assign piece_write = xlat_rsp.status == XLAT_OK;
  assign xlat_rsp_ready = mid_valid && !answers_done && tail_ready &&
      (!piece_write || (wr_req_ready && data_room));
  assign piece_fire = xlat_rsp_valid && xlat_rsp_ready;
  assign wr_req_valid   = mid_valid && !answers_done && xlat_rsp_valid && piece_write &&
      tail_ready && data_room;

  // An inline job counts bytes from zero instead of RX buffer addresses
  logic            [RXB_ADDR_W-1:0] piece_cursor;
  logic                             data_push;
  nr_dma_wr_data_t                  data_beat;
  logic                             data_push_ready;
  logic            [           1:0] data_count;

  assign piece_cursor = mid_started_q ? rxb_cursor_q : mid_job.span.addr;
  assign data_room    = !mid_job.inline_data || (data_count < 2'd2);
  assign data_push    = wr_req_valid && wr_req_ready && mid_job.inline_data;

  // The original value goes in host byte order, its low byte first
  always_comb begin
    data_beat      = '0;
    data_beat.data = DATA_W'(mid_job.value >> (8 * piece_cursor[2:0]));
    data_beat.keep = BYTES_W'((65'd1 << xlat_rsp.len[3:0]) - 1);
    data_beat.last = 1'b1;
  end

  nr_fifo #(
      .T    (nr_dma_wr_data_t),
      .Depth(2)
  ) u_data_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_push),
      .push_ready(data_push_ready),
      .push_data (data_beat),
      .pop_valid (wr_data_valid),
      .pop_ready (wr_data_ready),
      .pop_data  (wr_data),
      .count     (data_count)
  );

  always_comb begin
    wr_req          = '0;
    wr_req.addr     = xlat_rsp.pa;
    wr_req.len      = xlat_rsp.len;
    wr_req.from_rxb = !mid_job.inline_data;
    wr_req.rxb_addr = mid_job.inline_data ? '0 : piece_cursor;
    wr_req.epoch    = xlat_rsp.epoch;
    wr_req.tag      = nr_tag_t'(mid_job.rec);
  end

  assign mid_pop = mid_valid && tail_ready && (answers_done ||
      (count_valid && piece_fire && xlat_rsp.last && (answered_q + 1'b1 == count_head)));
  assign tail_push = mid_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_q    <= '0;
      writes_q      <= '0;
      error_q       <= 1'b0;
      rxb_cursor_q  <= '0;
      mid_started_q <= 1'b0;
    end else if (mid_pop) begin
      answered_q    <= '0;
      writes_q      <= '0;
      error_q       <= 1'b0;
      mid_started_q <= 1'b0;
    end else if (piece_fire) begin
      mid_started_q <= 1'b1;
      rxb_cursor_q  <= piece_cursor + RXB_ADDR_W'(xlat_rsp.len);
      if (xlat_rsp.last) begin
        answered_q <= answered_q + 1'b1;
      end
      if (piece_write) begin
        writes_q <= writes_q + 1'b1;
      end else begin
        error_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write completions
  // ---------------------------------------------------------------------------

  logic               tail_valid;
  tail_t              tail_head;
  logic               tail_pop;
  tail_t              tail_in;
  logic  [CountW-1:0] tail_writes;

  always_comb begin
    tail_writes        = writes_q + CountW'(piece_fire && piece_write);
    tail_in.job        = mid_job;
    tail_in.error      = (count_head == '0) || error_q || (piece_fire && !piece_write);
    tail_in.has_writes = tail_writes != '0;
  end

  assign tail_ready = tail_fifo_ready && read_push_ready;

  nr_fifo #(
      .T    (tail_t),
      .Depth(JobDepth)
  ) u_tail_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tail_push),
      .push_ready(tail_fifo_ready),
      .push_data (tail_in),
      .pop_valid (tail_valid),
      .pop_ready (tail_pop),
      .pop_data  (tail_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // Completions return in issue order, so a cursor counts them off against
  // the write count of each job in turn and keeps whether any of them failed.
  // It can run ahead of the tail head, and the completions of the job still
  // in the answer stage wait in its count until that job's total is known.
  // Only jobs with writes enter the cursor, so a completion that arrives as
  // a job ends always belongs to the next job in the cursor.
  logic              cursor_push;
  logic              cursor_valid;
  logic [CountW-1:0] cursor_writes;
  logic              cursor_done;
  logic              cursor_full;
  logic              cursor_error;
  logic [CountW-1:0] cursor_count_q;
  logic              cursor_error_q;
  logic              cursor_push_ready;
  logic              outcome_valid;
  logic              outcome_error;
  logic              outcome_push_ready;
  logic              outcome_pop;

  assign cursor_push = tail_push && tail_in.has_writes;

  nr_fifo #(
      .T    (logic [CountW-1:0]),
      .Depth(JobDepth)
  ) u_cursor_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cursor_push),
      .push_ready(cursor_push_ready),
      .push_data (tail_writes),
      .pop_valid (cursor_valid),
      .pop_ready (cursor_done),
      .pop_data  (cursor_writes),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // A job already complete ends before this cycle's completion, which then
  // belongs to the next job with writes.
  assign cursor_full = cursor_valid && (cursor_count_q == cursor_writes);
  assign cursor_done  = cursor_full ||
      (cursor_valid && wr_done_valid && (cursor_count_q + 1'b1 == cursor_writes));
  assign cursor_error = cursor_error_q || (!cursor_full && wr_done_valid && wr_done.error);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_count_q <= '0;
      cursor_error_q <= 1'b0;
    end else if (cursor_full) begin
      cursor_count_q <= CountW'(wr_done_valid);
      cursor_error_q <= wr_done_valid && wr_done.error;
    end else if (cursor_done) begin
      cursor_count_q <= '0;
      cursor_error_q <= 1'b0;
    end else if (wr_done_valid) begin
      cursor_count_q <= cursor_count_q + 1'b1;
      cursor_error_q <= cursor_error_q || wr_done.error;
    end
  end

  nr_fifo #(
      .T    (logic),
      .Depth(JobDepth)
  ) u_outcome_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cursor_done),
      .push_ready(outcome_push_ready),
      .push_data (cursor_error),
      .pop_valid (outcome_valid),
      .pop_ready (outcome_pop),
      .pop_data  (outcome_error),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign done_valid       = tail_valid && (outcome_valid || !tail_head.has_writes);
  assign tail_pop         = done_valid && done_ready;
  assign outcome_pop      = tail_pop && tail_head.has_writes;
  assign done_slot        = tail_head.job.slot;
  assign done_rec         = tail_head.job.rec;
  assign done_read_done   = tail_head.job.read_done;
  assign done_error       = tail_head.error;
  assign done_write_error = tail_head.has_writes && outcome_error;

  // ---------------------------------------------------------------------------
  // RX buffer release
  // ---------------------------------------------------------------------------

  // The rows of a job go back to nr_pkt once nr_dma has read the data of
  // every write of the job. Waiting for the write responses instead would
  // hold the rows for the host write latency and starve the RX buffer.
  // Read pulses arrive in issue order and are counted ahead of their job,
  // like the completions.
  typedef struct packed {
    nr_rxb_span_t      span;
    logic              inline_data;
    logic [CountW-1:0] writes;
  } read_t;

  logic              read_valid;
  read_t             read_head;
  read_t             read_in;
  logic              read_pop;
  logic              read_complete;
  logic  [ReadW-1:0] reads_q;

  always_comb begin
    read_in.span        = mid_job.span;
    read_in.inline_data = mid_job.inline_data;
    read_in.writes      = tail_writes;
  end

  nr_fifo #(
      .T    (read_t),
      .Depth(JobDepth)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tail_push),
      .push_ready(read_push_ready),
      .push_data (read_in),
      .pop_valid (read_valid),
      .pop_ready (read_pop),
      .pop_data  (read_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign read_complete = read_valid && (reads_q >= ReadW'(read_head.writes));
  assign read_pop      = read_complete && (read_head.inline_data || free_ready);
  assign free_valid    = read_complete && !read_head.inline_data;
  assign free_span     = read_head.span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else begin
      reads_q <= reads_q + ReadW'(wr_read_valid) - (read_pop ? ReadW'(read_head.writes) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  job_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_push_ready)
  else $error("nr_rtx_place job queue overflow");

  // A count belongs to a job already in the answer stage
  count_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) count_push |-> count_ready)
  else $error("nr_rtx_place request count queue overflow");

  answer_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) xlat_rsp_valid |-> mid_valid)
  else $error("nr_rtx_place translation answer without a job");

  write_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_req_valid && !wr_req_ready |=> wr_req_valid && $stable(
      wr_req
  ))
  else $error("nr_rtx_place write request changed under stall");

  data_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_push_ready)
  else $error("nr_rtx_place inline data overflow");

  inline_short :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_push |-> 32'(xlat_rsp.len) + 32'(piece_cursor) <= 8)
  else $error("nr_rtx_place inline write past eight bytes");

  // The cursor queue is pushed with the tail queue
  cursor_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) tail_push |-> cursor_push_ready)
  else $error("nr_rtx_place cursor queue overflow");

  // A job leaves the outcome queue only with its tail entry
  outcome_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cursor_done |-> outcome_push_ready)
  else $error("nr_rtx_place outcome queue overflow");

  read_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) wr_read_valid |-> reads_q != '1)
  else $error("nr_rtx_place read count overflow");

  outcome_with_job :
  assert property (@(posedge clk) disable iff (!rst_n) outcome_valid |-> tail_valid)
  else $error("nr_rtx_place write outcome without its job");

  // The count of the cursor head never passes its write total
  cursor_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      cursor_valid |-> cursor_writes != '0 && cursor_count_q <= cursor_writes)
  else $error("nr_rtx_place write completions counted past the cursor job");

  // Every completion belongs to a write issued before it
  logic [15:0] writes_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out_q <= '0;
    end else begin
      writes_out_q <= writes_out_q + 16'(wr_req_valid && wr_req_ready) - 16'(wr_done_valid);
    end
  end

  completion_of_issued_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> writes_out_q != '0)
  else $error("nr_rtx_place write completion with no write outstanding");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
