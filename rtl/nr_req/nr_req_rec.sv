// =============================================================================
// nr_req_rec.sv
// Record requests, SGE stream, responses and grant returns
// =============================================================================

module nr_req_rec
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter type         rec_hdr_t       = nr_rec_hdr_t,
    parameter type         rec_alloc_rsp_t = nr_rec_alloc_rsp_t,
    parameter type         grant_ret_t     = nr_grant_ret_t,
    parameter type         batch_t         = logic,
    parameter type         pend_t          = logic,
    parameter type         msg_t           = logic,
    parameter type         sge_job_t       = logic,
    parameter int unsigned FifoDepth       = 4,
    parameter int unsigned PendDepth       = 16
) (
    input logic clk,
    input logic rst_n,

    // Pushes from the slice pipeline, with the room they need
    input  logic                                 hdr_push,
    input  rec_hdr_t                             hdr,
    output logic       [$clog2(FifoDepth+1)-1:0] hdr_count,
    input  logic                                 job_push,
    input  sge_job_t                             job,
    output logic       [$clog2(FifoDepth+1)-1:0] job_count,
    input  logic                                 pend_push,
    input  pend_t                                pend,
    output logic                                 pend_pop,
    input  logic                                 ret_p1_push,
    input  grant_ret_t                           ret_p1,
    output logic       [$clog2(FifoDepth+1)-1:0] ret_p1_count,

    // SGEs of the WQE in the park
    input  nr_sge_t [MAX_SGE-1:0] park_sges,
    input  logic                  park_drop,
    output logic                  park_release,

    // Tracker records in nr_rtx
    output logic           rec_alloc_valid,
    input  logic           rec_alloc_ready,
    output rec_hdr_t       rec_alloc,
    output logic           sge_wr_valid,
    input  logic           sge_wr_ready,
    output nr_sge_beat_t   sge_wr,
    input  logic           rec_alloc_rsp_valid,
    output logic           rec_alloc_rsp_ready,
    input  rec_alloc_rsp_t rec_alloc_rsp,

    // Request lane
    output logic    normal_sge_valid,
    input  logic    stage_ready,
    output nr_sge_t normal_sge,
    output logic    normal_msg_valid,
    input  logic    normal_msg_ready,
    output logic    normal_commit_valid,
    input  logic    normal_commit_ready,
    output logic    normal_commit_drop,
    output msg_t    normal_msg,
    output logic [4:0] normal_commit_count,

    // Grant continuations and the flags they clear
    output logic     batch_h_push,
    input  logic     batch_h_ready,
    output batch_t   batch_h,
    output logic     clear_granted_h,
    output logic     taken_h,
    output logic     refuse_first_h,
    output nr_slot_t slot_h,

    // Run of the head's slot, to tell the later requests of a refused run
    output nr_slot_t rsp_slot,
    input  logic     rsp_run,

    // Refused request, held until the slice pipeline takes it
    output logic           refuse_valid,
    input  logic           refuse_take,
    output nr_slot_t       refuse_slot,
    output nr_idx_t        refuse_index,
    output nr_psn_t        refuse_psn,
    output nr_rec_status_e refuse_status,

    // Grant returns to nr_sched
    output logic       grant_ret_valid,
    input  logic       grant_ret_ready,
    output grant_ret_t grant_ret
);

  // ---------------------------------------------------------------------------
  // Record requests and SGEs
  // ---------------------------------------------------------------------------

  logic               job_valid;
  logic               job_pop;
  sge_job_t           job_head;
  logic         [4:0] job_index_q;
  logic               sge_out_ready;
  logic               sge_wr_push_ready;
  nr_sge_beat_t       sge_beat;
  logic               job_step;

  // Room is tracked by occupancy or credit, not by this output
  // verilator lint_off UNUSEDSIGNAL
  logic               headers_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (rec_hdr_t),
      .Depth(FifoDepth)
  ) u_headers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(hdr_push),
      .push_ready(headers_ready_unused),
      .push_data (hdr),
      .pop_valid (rec_alloc_valid),
      .pop_ready (rec_alloc_ready),
      .pop_data  (rec_alloc),
      .count     (hdr_count)
  );

  // Room is tracked by occupancy or credit, not by this output
  // verilator lint_off UNUSEDSIGNAL
  logic jobs_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (sge_job_t),
      .Depth(FifoDepth)
  ) u_jobs (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_push),
      .push_ready(jobs_ready_unused),
      .push_data (job),
      .pop_valid (job_valid),
      .pop_ready (job_pop),
      .pop_data  (job_head),
      .count     (job_count)
  );

  // One SGE per cycle to nr_rtx and, for payload messages, to the gather. A
  // resumed packet's record already holds its SGEs.
  assign sge_out_ready = (!job_head.to_rtx || sge_wr_push_ready) &&
      (!job_head.to_gather || stage_ready);

  assign sge_beat.sge     = job_head.multi ? park_sges[job_index_q] : job_head.sge0;
  assign sge_beat.last    = job_index_q + 1'b1 == job_head.count;
  assign job_step         = job_valid && sge_out_ready;
  assign job_pop          = job_step && sge_beat.last;
  assign park_release     = (job_pop && job_head.multi) || park_drop;
  assign normal_sge_valid = job_step && job_head.to_gather;
  assign normal_sge       = sge_beat.sge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_index_q <= '0;
    end else if (job_step) begin
      job_index_q <= sge_beat.last ? '0 : job_index_q + 1'b1;
    end
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FifoDepth+1)-1:0] sge_wr_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (nr_sge_beat_t),
      .Depth(FifoDepth)
  ) u_sge_wr (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(job_step && job_head.to_rtx),
      .push_ready(sge_wr_push_ready),
      .push_data (sge_beat),
      .pop_valid (sge_wr_valid),
      .pop_ready (sge_wr_ready),
      .pop_data  (sge_wr),
      .count     (sge_wr_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Record responses
  // ---------------------------------------------------------------------------

  logic       ret_p1_valid;
  logic       ret_p1_pop;
  grant_ret_t ret_p1_head;
  logic       ret_h_push;
  logic       ret_h_ready;
  grant_ret_t ret_h;
  logic       pend_valid;
  pend_t      pend_head;
  logic       rsp_ok;
  logic       rsp_fire;
  logic       head_go;
  logic       head_resume;
  logic       leftover;
  logic       refuse_first;
  nr_idx_t    next_index;
  logic       more;

  // Room is tracked by the count of outstanding record requests
  // verilator lint_off UNUSEDSIGNAL
  logic       pend_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_req_ram_fifo #(
      .T    (pend_t),
      .Depth(PendDepth)
  ) u_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pend_push),
      .push_ready(pend_ready_unused),
      .push_data (pend),
      .pop_valid (pend_valid),
      .pop_ready (pend_pop),
      .pop_data  (pend_head)
  );

  assign normal_msg = pend_head.msg;
  assign normal_commit_count = pend_head.to_gather ? pend_head.num_sge : 5'd0;

  // Responses are taken at once, so nr_rtx never waits on the request lane.
  // Each outstanding request has one pending entry and at most one queued
  // response, so the queue cannot overflow.
  logic                                     rsp_valid;
  logic                                     rsp_ready;
  // The record index stays with nr_rtx, which finds records by PSN
  // verilator lint_off UNUSEDSIGNAL
  rec_alloc_rsp_t                           rsp_head;
  // verilator lint_on UNUSEDSIGNAL

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic           [$clog2(PendDepth+1)-1:0] rsp_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (rec_alloc_rsp_t),
      .Depth(PendDepth)
  ) u_responses (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rec_alloc_rsp_valid),
      .push_ready(rec_alloc_rsp_ready),
      .push_data (rec_alloc_rsp),
      .pop_valid (rsp_valid),
      .pop_ready (rsp_ready),
      .pop_data  (rsp_head),
      .count     (rsp_count_unused)
  );

  assign head_resume = pend_head.kind == PEND_RESUME;
  assign rsp_ok = (pend_head.kind != PEND_NORMAL) || (rsp_head.status == REC_OK);
  assign next_index = pend_head.batch.index + 1'b1;
  assign more = next_index != pend_head.batch.gpi;

  // Requests of a slot sent after its first refusal of a run are refused
  // too, and only their SGEs are dropped. The run bit flips at that refusal.
  assign rsp_slot = pend_head.msg.slot;
  assign leftover = pend_head.kind == PEND_NORMAL && pend_head.run != rsp_run;

  // Every lane the response may feed must have room before it is taken. A
  // resumed packet has no response and leaves the queue of responses alone.
  assign head_go = pend_valid && (leftover || !refuse_valid) && ret_h_ready && batch_h_ready &&
      ((pend_head.kind != PEND_NORMAL && !head_resume) ||
       (normal_msg_ready && normal_commit_ready));
  assign rsp_ready = head_go && !head_resume;
  assign rsp_fire = head_go && (head_resume || rsp_valid);
  assign pend_pop = rsp_fire;
  assign refuse_first = rsp_fire && !rsp_ok && !leftover;
  assign refuse_first_h = refuse_first;
  assign taken_h = rsp_fire;

  assign normal_msg_valid = rsp_fire && (pend_head.kind == PEND_NORMAL || head_resume) && rsp_ok;
  assign normal_commit_valid = rsp_fire && (pend_head.kind == PEND_NORMAL || head_resume);
  assign normal_commit_drop = !rsp_ok;

  always_comb begin
    ret_h_push = 1'b0;
    ret_h = '0;
    ret_h.slot = pend_head.batch.slot;
    ret_h.fetch_index = next_index;
    ret_h.reason = GRANT_SQ_EMPTY;
    ret_h.quantum_left = pend_head.batch.quantum;
    ret_h.msg_open = pend_head.keep;
    batch_h_push = 1'b0;
    batch_h = pend_head.batch;
    batch_h.tail = 1'b0;
    batch_h.index = next_index;
    batch_h.count = batch_count(next_index, pend_head.batch.gpi, pend_head.batch.log_depth,
                                pend_head.batch.log_stride);
    clear_granted_h = 1'b0;
    slot_h = pend_head.msg.slot;
    if (rsp_fire && rsp_ok && pend_head.kind != PEND_ERROR) begin
      if (pend_head.batch_last) begin
        if (pend_head.end_grant) begin
          ret_h_push      = 1'b1;
          ret_h.reason    = GRANT_QUANTUM;
          clear_granted_h = 1'b1;
          // A message still open is read again at the next grant
          if (pend_head.keep) begin
            ret_h.fetch_index = pend_head.batch.index;
          end
        end else if (more) begin
          batch_h_push = 1'b1;
        end else begin
          ret_h_push      = 1'b1;
          clear_granted_h = 1'b1;
        end
      end
    end
  end

  // Room is tracked by occupancy or credit, not by this output
  // verilator lint_off UNUSEDSIGNAL
  logic ret_p1_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (grant_ret_t),
      .Depth(FifoDepth)
  ) u_ret_p1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ret_p1_push),
      .push_ready(ret_p1_ready_unused),
      .push_data (ret_p1),
      .pop_valid (ret_p1_valid),
      .pop_ready (ret_p1_pop),
      .pop_data  (ret_p1_head),
      .count     (ret_p1_count)
  );

  logic                                 ret_h_valid;
  logic                                 ret_h_pop;
  grant_ret_t                           ret_h_head;

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic       [$clog2(FifoDepth+1)-1:0] ret_h_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (grant_ret_t),
      .Depth(FifoDepth)
  ) u_ret_h (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ret_h_push),
      .push_ready(ret_h_ready),
      .push_data (ret_h),
      .pop_valid (ret_h_valid),
      .pop_ready (ret_h_pop),
      .pop_data  (ret_h_head),
      .count     (ret_h_count_unused)
  );

  assign grant_ret_valid = ret_p1_valid || ret_h_valid;
  assign grant_ret       = ret_p1_valid ? ret_p1_head : ret_h_head;
  assign ret_p1_pop      = grant_ret_ready && ret_p1_valid;
  assign ret_h_pop       = grant_ret_ready && !ret_p1_valid && ret_h_valid;

  // ---------------------------------------------------------------------------
  // Refusals
  // ---------------------------------------------------------------------------

  // A refused request waits here for its turn in the slice pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refuse_valid  <= 1'b0;
      refuse_status <= REC_OK;
    end else begin
      if (refuse_take) begin
        refuse_valid <= 1'b0;
      end
      if (refuse_first) begin
        refuse_valid  <= 1'b1;
        refuse_status <= rsp_head.status;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (refuse_first) begin
      refuse_slot  <= pend_head.batch.slot;
      refuse_index <= pend_head.batch.index;
      refuse_psn   <= pend_head.msg.psn;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  response_slot_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_fire && pend_head.kind != PEND_ERROR && !head_resume |->
      rsp_head.slot == pend_head.batch.slot)
  else $error("nr_req_rec record response for the wrong slot");

  // nr_rtx refuses every later request of a slot after refusing one, until
  // the slot's requests start again from the refused WQE
  later_request_refused :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_fire && leftover |-> !rsp_ok)
  else
    $error(
        "nr_req_rec record taken for slot %0d after a refused earlier request", pend_head.msg.slot
    );

  response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid |-> pend_valid)
  else $error("nr_req_rec record response with no request waiting");

  response_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rec_alloc_rsp_valid |-> rec_alloc_rsp_ready)
  else $error("nr_req_rec record response queue full");

  grant_ret_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_ret_valid && !grant_ret_ready |=> grant_ret_valid && $stable(
      grant_ret
  ))
  else $error("nr_req_rec grant return changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
