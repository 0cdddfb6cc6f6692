// =============================================================================
// nr_ctx_wb.sv
// Writebacks, producer-index writes and query reads
// =============================================================================

module nr_ctx_wb
  import nr_pkg::*;
#(
    parameter int unsigned Misses = 16,
    parameter int unsigned Tracks = 20
) (
    input logic clk,
    input logic rst_n,

    input nr_addr_t ctx_base,

    // Jobs from the decision stage, in decision order
    input  logic                          job_valid,
    output logic                          job_space,
    input  logic     [               1:0] job_kind,
    input  nr_slot_t                      job_slot,
    input  nr_lqpn_t                      job_qpn,
    input  nr_idx_t                       job_pi,
    input  logic                          job_keep_pi,
    input  logic     [$clog2(Misses)-1:0] job_miss,

    // Write tracking, one entry per host write until its response. A failed
    // writeback stays poisoned until its miss entry is retired.
    output logic                          track_free,
    output logic     [        Tracks-1:0] track_valid,
    output logic     [        Tracks-1:0] track_poison,
    output nr_lqpn_t [        Tracks-1:0] track_qpn,
    input  logic                          unpoison_valid,
    input  logic     [$clog2(Misses)-1:0] unpoison_miss,

    // Write response of a victim writeback, for its miss entry
    output logic                      victim_done_valid,
    output logic [$clog2(Misses)-1:0] victim_done_miss,
    output logic                      victim_done_error,

    // Slice READ, issued by the slice bus arbiter
    output logic     read_valid,
    output nr_slot_t read_slot,
    input  logic     read_grant,

    // Victim READ issued for a miss entry
    output logic                      victim_read_valid,
    output logic [$clog2(Misses)-1:0] victim_read_miss,

    input logic          [NUM_SLICE_UNITS-1:0] slice_rsp_valid,
    input nr_slice_rsp_t [NUM_SLICE_UNITS-1:0] slice_rsp,

    // Merged image for a query
    output logic    query_valid,
    output nr_qpc_t query_image,

    output logic            dma_wr_req_valid,
    input  logic            dma_wr_req_ready,
    output nr_dma_wr_req_t  dma_wr_req,
    output logic            dma_wr_data_valid,
    input  logic            dma_wr_data_ready,
    output nr_dma_wr_data_t dma_wr_data,
    input  logic            dma_wr_done_valid,
    input  nr_dma_wr_done_t dma_wr_done,

    output logic writeback_done
);

  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned TrackW = $clog2(Tracks);
  localparam int unsigned Beats = CTX_BYTES / BYTES_W;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned ImageShift = $clog2(CTX_IMAGE_BYTES);
  localparam int unsigned JobDepth = Tracks + 2;

  // Job kinds
  localparam logic [1:0] JobWriteback = 2'd0;
  localparam logic [1:0] JobSqPi = 2'd1;
  localparam logic [1:0] JobRqPi = 2'd2;
  localparam logic [1:0] JobQuery = 2'd3;

  // Producer-index offsets in the image (line 3, bytes 0 and 12)
  localparam logic [ImageShift-1:0] SqPiOffset = ImageShift'(CTX_LINE_DYN * BYTES_W);
  localparam logic [ImageShift-1:0] RqPiOffset = ImageShift'(CTX_LINE_DYN * BYTES_W + 12);

  // The alternate path is line 2 of the image and is written only by nr_cmd
  localparam logic [BeatW-1:0] AltPathBeat = BeatW'(CTX_LINE_ALT_PATH);
  localparam logic [BeatW-1:0] DynBeat = BeatW'(CTX_LINE_DYN);

  typedef struct packed {
    logic [1:0]        kind;
    nr_slot_t          slot;
    nr_lqpn_t          qpn;
    nr_idx_t           pi;
    logic              keep_pi;
    logic [MissW-1:0]  miss;
    logic [TrackW-1:0] track;
  } job_t;

  typedef enum logic [2:0] {
    WB_IDLE,
    WB_READ,
    WB_GATHER,
    WB_ADDRESS,
    WB_WRITE
  } wb_state_e;

  wb_state_e                                     state_q;
  job_t                                          job_q;
  job_t                                          head;
  job_t                                          pushed;
  logic                                          head_valid;
  logic                                          head_pop;
  logic      [$clog2(JobDepth+1)-1:0]            job_count;
  logic      [   NUM_SLICE_UNITS-1:0]            gathered_q;
  nr_qpc_t                                       merged_q;
  logic      [                  32:0]            sum_low_q;
  nr_addr_t                                      address_q;
  logic                                          request_sent_q;
  logic      [             BeatW-1:0]            beat_q;
  logic                                          data_done_q;
  nr_qpc_t                                       returned;
  nr_data_t  [             Beats-1:0]            merged_lines;
  logic      [            Tracks-1:0]            track_valid_q;
  logic      [            Tracks-1:0]            track_poison_q;
  logic      [            Tracks-1:0]            track_victim_q;
  logic      [            Tracks-1:0][MissW-1:0] track_miss_q;
  nr_lqpn_t  [            Tracks-1:0]            track_qpn_q;
  logic      [            TrackW-1:0]            done_track;
  logic      [            TrackW-1:0]            track_index;
  logic                                          needs_track;
  logic                                          is_image_job;
  logic                                          last_beat;
  logic                                          write_finished;
  logic                                          unused_ready;
  logic                                          unused_job_qpn;

  // ---------------------------------------------------------------------------
  // Write tracking
  // ---------------------------------------------------------------------------

  always_comb begin
    track_free  = 1'b0;
    track_index = '0;
    for (int index = Tracks - 1; index >= 0; index--) begin
      if (!track_valid_q[index]) begin
        track_free  = 1'b1;
        track_index = TrackW'(index);
      end
    end
  end

  assign needs_track = job_valid && (job_kind != JobQuery);

  assign done_track  = TrackW'(dma_wr_done.tag);

  // Producer-index writes carry no outcome, and their errors are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q  <= '0;
      track_poison_q <= '0;
      track_victim_q <= '0;
      track_miss_q   <= '0;
      track_qpn_q    <= '0;
    end else begin
      for (int track = 0; track < Tracks; track++) begin
        if (unpoison_valid && track_poison_q[track] && track_miss_q[track] == unpoison_miss) begin
          track_valid_q[track]  <= 1'b0;
          track_poison_q[track] <= 1'b0;
        end
      end
      if (dma_wr_done_valid) begin
        if (track_victim_q[done_track] && dma_wr_done.error) begin
          track_poison_q[done_track] <= 1'b1;
        end else begin
          track_valid_q[done_track] <= 1'b0;
        end
      end
      if (needs_track) begin
        track_valid_q[track_index]  <= 1'b1;
        track_poison_q[track_index] <= 1'b0;
        track_victim_q[track_index] <= (job_kind == JobWriteback);
        track_miss_q[track_index]   <= job_miss;
        track_qpn_q[track_index]    <= job_qpn;
      end
    end
  end

  assign track_valid       = track_valid_q;
  assign track_poison      = track_poison_q;
  assign track_qpn         = track_qpn_q;
  assign victim_done_valid = dma_wr_done_valid && track_victim_q[done_track];
  assign victim_done_miss  = track_miss_q[done_track];
  assign victim_done_error = dma_wr_done.error;
  assign unused_job_qpn    = ^job_q.qpn;

  // ---------------------------------------------------------------------------
  // Job queue
  // ---------------------------------------------------------------------------

  assign pushed.kind       = job_kind;
  assign pushed.slot       = job_slot;
  assign pushed.qpn        = job_qpn;
  assign pushed.pi         = job_pi;
  assign pushed.keep_pi    = job_keep_pi;
  assign pushed.miss       = job_miss;
  assign pushed.track      = track_index;

  nr_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(job_valid),
      .push_ready(unused_ready),
      .push_data(pushed),
      .pop_valid(head_valid),
      .pop_ready(head_pop),
      .pop_data(head),
      .count(job_count)
  );

  // Room is kept for one job beyond the tracked writes, for a query
  assign job_space = (32'(job_count) < JobDepth - 1);
  assign head_pop = head_valid && (state_q == WB_IDLE);

  // ---------------------------------------------------------------------------
  // Job sequence
  // ---------------------------------------------------------------------------

  assign is_image_job = (job_q.kind == JobWriteback);
  assign last_beat = !is_image_job || (beat_q == BeatW'(Beats - 1));
  assign write_finished = (request_sent_q || (dma_wr_req_valid && dma_wr_req_ready)) &&
      (data_done_q || (dma_wr_data_valid && dma_wr_data_ready && last_beat));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= WB_IDLE;
      job_q          <= '0;
      gathered_q     <= '0;
      sum_low_q      <= '0;
      address_q      <= '0;
      request_sent_q <= 1'b0;
      beat_q         <= '0;
      data_done_q    <= 1'b0;
    end else begin
      unique case (state_q)
        WB_IDLE: begin
          if (head_pop) begin
            job_q      <= head;
            gathered_q <= '0;
            sum_low_q  <= {1'b0, ctx_base[31:0]} + 33'({head.qpn, ImageShift'(0)});
            if (head.kind == JobSqPi) begin
              sum_low_q <= {1'b0, ctx_base[31:0]} + 33'({head.qpn, SqPiOffset});
            end else if (head.kind == JobRqPi) begin
              sum_low_q <= {1'b0, ctx_base[31:0]} + 33'({head.qpn, RqPiOffset});
            end
            state_q <= (head.kind == JobWriteback || head.kind == JobQuery) ? WB_READ : WB_ADDRESS;
          end
        end
        WB_READ: begin
          if (read_grant) begin
            state_q <= WB_GATHER;
          end
        end
        WB_GATHER: begin
          if ((gathered_q | slice_rsp_valid) == '1) begin
            state_q <= (job_q.kind == JobQuery) ? WB_IDLE : WB_ADDRESS;
          end
        end
        WB_ADDRESS: begin
          state_q <= WB_WRITE;
        end
        WB_WRITE: begin
          if (write_finished) begin
            state_q <= WB_IDLE;
          end
        end
        default: state_q <= WB_IDLE;
      endcase

      if (state_q == WB_GATHER) begin
        gathered_q <= gathered_q | slice_rsp_valid;
      end

      if (state_q == WB_ADDRESS) begin
        address_q      <= {ctx_base[63:32] + 32'(sum_low_q[32]), sum_low_q[31:0]};
        request_sent_q <= 1'b0;
        beat_q         <= '0;
        data_done_q    <= 1'b0;
      end

      if (state_q == WB_WRITE) begin
        if (dma_wr_req_valid && dma_wr_req_ready) begin
          request_sent_q <= 1'b1;
        end
        if (dma_wr_data_valid && dma_wr_data_ready) begin
          if (last_beat) begin
            data_done_q <= 1'b1;
          end else begin
            beat_q <= beat_q + 1'b1;
          end
        end
      end
    end
  end

  // Six owners answer each READ with their own fields and zeros elsewhere
  always_comb begin
    returned = '0;
    for (int unit = 0; unit < NUM_SLICE_UNITS; unit++) begin
      if (slice_rsp_valid[unit]) begin
        returned = returned | slice_rsp[unit].qpc;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == WB_READ) begin
      merged_q <= '0;
    end else if (state_q == WB_GATHER) begin
      merged_q <= merged_q | returned;
    end
  end

  assign merged_lines = merged_q;

  assign read_valid = (state_q == WB_READ);
  assign read_slot = job_q.slot;
  assign victim_read_valid = (state_q == WB_READ) && read_grant && (job_q.kind == JobWriteback);
  assign victim_read_miss = job_q.miss;
  assign query_valid       = (state_q == WB_GATHER) && (job_q.kind == JobQuery) &&
      ((gathered_q | slice_rsp_valid) == '1);
  assign query_image = merged_q | returned;
  assign writeback_done = (state_q == WB_WRITE) && write_finished && is_image_job;

  // ---------------------------------------------------------------------------
  // Host write
  // ---------------------------------------------------------------------------

  assign dma_wr_req_valid = (state_q == WB_WRITE) && !request_sent_q;
  assign dma_wr_req.addr = address_q;
  assign dma_wr_req.len = is_image_job ? PLEN_W'(CTX_BYTES) : PLEN_W'(2);
  assign dma_wr_req.from_rxb = 1'b0;
  assign dma_wr_req.rxb_addr = '0;
  assign dma_wr_req.epoch = 1'b0;
  assign dma_wr_req.tag = TAG_W'(job_q.track);

  assign dma_wr_data_valid = (state_q == WB_WRITE) && !data_done_q;
  assign dma_wr_data.last = last_beat;

  always_comb begin
    if (is_image_job) begin
      dma_wr_data.data = merged_lines[beat_q];
      dma_wr_data.keep = (beat_q == AltPathBeat) ? '0 : '1;
      if (job_q.keep_pi && beat_q == DynBeat) begin
        dma_wr_data.data[$bits(nr_idx_t)-1:0] = job_q.pi;
      end
    end else begin
      dma_wr_data.data = nr_data_t'(job_q.pi);
      dma_wr_data.keep = nr_keep_t'(2'b11);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_req_valid && !dma_wr_req_ready |=> dma_wr_req_valid && $stable(
      dma_wr_req
  ))
  else $error("nr_ctx_wb write request changed under stall");

  data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_data_valid && !dma_wr_data_ready |=> dma_wr_data_valid && $stable(
      dma_wr_data
  ))
  else $error("nr_ctx_wb write data changed under stall");

  alt_path_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_data_valid && is_image_job && beat_q == AltPathBeat |-> dma_wr_data.keep == '0)
  else $error("nr_ctx_wb writeback would overwrite the alternate path");

  track_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) needs_track |-> track_free)
  else $error("nr_ctx_wb host write without a free tracking entry");

  done_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_done_valid |-> track_valid_q[done_track] && !track_poison_q[done_track])
  else $error("nr_ctx_wb write response for an idle tracking entry");

  single_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == WB_GATHER |-> (gathered_q & slice_rsp_valid) == '0)
  else $error("nr_ctx_wb a slice owner answered one READ twice");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
