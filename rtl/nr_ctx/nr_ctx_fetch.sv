// =============================================================================
// nr_ctx_fetch.sv
// Context image fetch behind pending writes
// =============================================================================

module nr_ctx_fetch
  import nr_pkg::*;
#(
    parameter int unsigned Misses = 16,
    parameter int unsigned Tracks = 20
) (
    input logic clk,
    input logic rst_n,

    input nr_addr_t ctx_base,

    // Fetch requests from the decision stage
    input  logic                          push_valid,
    output logic                          push_ready,
    input  logic     [$clog2(Misses)-1:0] push_miss,
    input  nr_lqpn_t                      push_qpn,

    // Host writes still in flight, by QPN. A poisoned entry is a writeback
    // that failed, and a fetch of its QPN fails without an event.
    input logic     [Tracks-1:0] track_valid,
    input logic     [Tracks-1:0] track_poison,
    input nr_lqpn_t [Tracks-1:0] track_qpn,

    // Assembled image, held until taken
    output logic                         image_valid,
    input  logic                         image_ready,
    output logic    [$clog2(Misses)-1:0] image_miss,
    output nr_qpc_t                      image,
    output logic                         image_error,
    output logic                         image_quiet,

    output logic            dma_rd_req_valid,
    input  logic            dma_rd_req_ready,
    output nr_dma_rd_req_t  dma_rd_req,
    input  logic            dma_rd_data_valid,
    output logic            dma_rd_data_ready,
    input  nr_dma_rd_data_t dma_rd_data
);

  localparam int unsigned MissW = $clog2(Misses);
  localparam int unsigned Beats = CTX_BYTES / BYTES_W;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned ImageShift = $clog2(CTX_IMAGE_BYTES);

  typedef struct packed {
    logic [MissW-1:0] miss;
    nr_lqpn_t         qpn;
  } fetch_t;

  fetch_t                                head;
  fetch_t                                pushed;
  logic                                  head_valid;
  logic                                  head_blocked;
  logic                                  head_poisoned;
  logic           [          Misses-1:0] poison_q;
  logic                                  error_q;
  logic                                  image_error_q;
  logic                                  head_pop;
  logic                                  sum_valid_q;
  logic           [           MissW-1:0] sum_miss_q;
  logic           [                32:0] sum_low_q;
  logic                                  request_valid_q;
  nr_dma_rd_req_t                        request_q;
  logic           [           BeatW-1:0] beat_q;
  logic                                  image_valid_q;
  logic                                  live_q;
  logic           [           MissW-1:0] image_miss_q;
  nr_data_t       [           Beats-1:0] image_q;
  logic           [$clog2(Misses+1)-1:0] unused_count;

  // ---------------------------------------------------------------------------
  // Request queue and write ordering
  // ---------------------------------------------------------------------------

  assign pushed.miss = push_miss;
  assign pushed.qpn  = push_qpn;

  nr_fifo #(
      .T    (fetch_t),
      .Depth(Misses)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (pushed),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (unused_count)
  );

  // A read is not ordered behind a write on AXI, so the head waits while a
  // writeback or producer-index write of the same QPN is still in flight.
  always_comb begin
    head_blocked  = 1'b0;
    head_poisoned = 1'b0;
    for (int track = 0; track < Tracks; track++) begin
      if (track_valid[track] && track_qpn[track] == head.qpn) begin
        if (track_poison[track]) begin
          head_poisoned = 1'b1;
        end else begin
          head_blocked = 1'b1;
        end
      end
    end
  end

  // The read of a poisoned QPN is still issued, so that images keep
  // returning in request order, and its data is thrown away.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else if (head_pop) begin
      poison_q[head.miss] <= head_poisoned;
    end
  end

  assign head_pop = head_valid && !head_blocked && !sum_valid_q;

  // ---------------------------------------------------------------------------
  // Address, two stages
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid_q     <= 1'b0;
      sum_miss_q      <= '0;
      sum_low_q       <= '0;
      request_valid_q <= 1'b0;
      request_q       <= '0;
    end else begin
      if (head_pop) begin
        sum_valid_q <= 1'b1;
        sum_miss_q  <= head.miss;
        sum_low_q   <= {1'b0, ctx_base[31:0]} + 33'({head.qpn, ImageShift'(0)});
      end else if (sum_valid_q && !request_valid_q) begin
        sum_valid_q <= 1'b0;
      end
      if (sum_valid_q && !request_valid_q) begin
        request_valid_q <= 1'b1;
        request_q.addr  <= {ctx_base[63:32] + 32'(sum_low_q[32]), sum_low_q[31:0]};
        request_q.len   <= PLEN_W'(CTX_BYTES);
        request_q.tag   <= TAG_W'(sum_miss_q);
      end else if (request_valid_q && dma_rd_req_ready) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  assign dma_rd_req_valid  = request_valid_q;
  assign dma_rd_req        = request_q;

  // ---------------------------------------------------------------------------
  // Image assembly
  // ---------------------------------------------------------------------------

  // Reads return in request order, so one assembly buffer serves every entry.
  // Nothing is taken until a cycle after reset.
  assign dma_rd_data_ready = live_q && !image_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      image_valid_q <= 1'b0;
      image_miss_q  <= '0;
      error_q       <= 1'b0;
      image_error_q <= 1'b0;
    end else begin
      if (dma_rd_data_valid && dma_rd_data_ready) begin
        beat_q  <= dma_rd_data.last ? '0 : beat_q + 1'b1;
        error_q <= dma_rd_data.last ? 1'b0 : (error_q || dma_rd_data.error);
        if (dma_rd_data.last) begin
          image_valid_q <= 1'b1;
          image_miss_q  <= MissW'(dma_rd_data.tag);
          image_error_q <= error_q || dma_rd_data.error;
        end
      end else if (image_valid_q && image_ready) begin
        image_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dma_rd_data_valid && dma_rd_data_ready) begin
      image_q[beat_q] <= dma_rd_data.data;
    end
  end

  assign image_valid  = image_valid_q;
  assign image_miss   = image_miss_q;
  assign image        = nr_qpc_t'(image_q);
  assign image_error  = image_error_q || poison_q[image_miss_q];
  assign image_quiet  = poison_q[image_miss_q];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_req_valid && !dma_rd_req_ready |=> dma_rd_req_valid && $stable(
      dma_rd_req
  ))
  else $error("nr_ctx_fetch read request changed under stall");

  image_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_data_valid && dma_rd_data_ready |-> dma_rd_data.last == (beat_q == BeatW'(Beats - 1)))
  else $error("nr_ctx_fetch image is not %0d beats", Beats);

  no_blocked_issue :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> !head_blocked)
  else $error("nr_ctx_fetch fetch passed a write of the same QPN");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
