// =============================================================================
// nr_rtx_records.sv
// Record pools, store, deferred release and placement
// =============================================================================

module nr_rtx_records
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rec_hdr_t = nr_rec_hdr_t,
    parameter type rec_rd_req_t = nr_rec_rd_req_t,
    parameter type rec_rd_rsp_t = nr_rec_rd_rsp_t,
    parameter int unsigned WalkDepth = 16
) (
    input logic clk,
    input logic rst_n,

    // Allocation from stage 2
    output logic                                   rec_pool_valid,
    input  logic                                   rec_pool_take,
    output logic     [$clog2(Cfg.num_records)-1:0] rec_pool_index,
    input  logic                                   hdr_we,
    input  rec_hdr_t                               hdr,
    input  logic                                   link_valid,
    input  logic     [$clog2(Cfg.num_records)-1:0] link_prev,
    input  logic                                   plan_push,
    input  logic                                   plan_store,
    output logic                                   plan_room,
    output logic     [ $clog2(Cfg.num_sges+1)-1:0] sge_available,
    output logic     [ $clog2(Cfg.num_sges+1)-1:0] sges_promised,

    // Retirement from stage 2
    input  logic                               release_push,
    input  logic                               defer_push,
    input  logic [$clog2(Cfg.num_records)-1:0] release_rec,
    input  logic [                        4:0] release_count,
    output logic                               release_room,

    // Restart walks of nr_req
    input  logic           walk_start,
    input  nr_slot_t       walk_slot,
    input  nr_slot_t       query_slot,
    output logic           query_walking,
    output logic     [4:0] walk_count,

    // SGE beats and record reads of nr_req
    input  logic         sge_wr_valid,
    output logic         sge_wr_ready,
    input  nr_sge_beat_t sge_wr,
    input  logic         rec_rd_valid,
    output logic         rec_rd_ready,
    input  rec_rd_req_t  rec_rd,
    output logic         rec_rd_rsp_valid,
    input  logic         rec_rd_rsp_ready,
    output rec_rd_rsp_t  rec_rd_rsp,
    output logic         rec_sge_valid,
    input  logic         rec_sge_ready,
    output nr_sge_beat_t rec_sge,

    // Placement jobs from stage 2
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

    // Translation and host writes
    output logic            xlat_req_valid,
    input  logic            xlat_req_ready,
    output nr_xlat_req_t    xlat_req,
    input  logic            xlat_rsp_valid,
    output logic            xlat_rsp_ready,
    input  nr_xlat_rsp_t    xlat_rsp,
    output logic            wr_req_valid,
    input  logic            wr_req_ready,
    output nr_dma_wr_req_t  wr_req,
    output logic            wr_data_valid,
    input  logic            wr_data_ready,
    output nr_dma_wr_data_t wr_data,
    input  logic            wr_done_valid,
    input  nr_dma_wr_done_t wr_done,
    input  logic            wr_read_valid,

    // RX buffer rows of placed responses
    output logic         free_valid,
    input  logic         free_ready,
    output nr_rxb_span_t free_span,

    // Placed responses
    output logic                                   placed_valid,
    input  logic                                   placed_ready,
    output nr_slot_t                               placed_slot,
    output logic     [$clog2(Cfg.num_records)-1:0] placed_rec,
    output logic                                   placed_read_done,
    output logic                                   placed_error,
    output logic                                   placed_write_error
);

  localparam int unsigned NumRecords = Cfg.num_records;

  typedef logic [$clog2(NumRecords)-1:0] rec_t;
  typedef logic [$clog2(Cfg.num_sges)-1:0] sge_t;

  // ---------------------------------------------------------------------------
  // Record pool
  // ---------------------------------------------------------------------------

  logic                                 pool_free_valid;
  rec_t                                 pool_free_index;
  logic [$clog2(Cfg.num_records+1)-1:0] rec_available;

  nr_rtx_freelist #(
      .Depth(NumRecords)
  ) u_rec_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_valid (pool_free_valid),
      .free_index (pool_free_index),
      .alloc_valid(rec_pool_valid),
      .alloc_ready(rec_pool_take),
      .alloc_index(rec_pool_index),
      .available  (rec_available)
  );

  // ---------------------------------------------------------------------------
  // Release behind retransmission reads
  // ---------------------------------------------------------------------------

  // A record retired while nr_req may still read it for a restart of its
  // slot keeps its index and SGEs until that read is over.
  logic       walk_end;
  logic       deferred_valid;
  logic       deferred_take;
  rec_t       deferred_rec;
  logic [4:0] deferred_sges;
  logic       release_spare;
  logic       release_ready;
  logic       store_release_valid;
  rec_t       store_release_rec;
  logic [4:0] store_release_count;

  nr_rtx_defer #(
      .Cfg      (Cfg),
      .WalkDepth(WalkDepth)
  ) u_defer (
      .clk          (clk),
      .rst_n        (rst_n),
      .walk_start   (walk_start),
      .walk_slot    (walk_slot),
      .walk_end     (walk_end),
      .walk_count   (walk_count),
      .query_slot   (query_slot),
      .query_walking(query_walking),
      .defer_valid  (defer_push),
      .defer_rec    (release_rec),
      .defer_sges   (release_count),
      .release_valid(deferred_valid),
      .release_ready(deferred_take),
      .release_rec  (deferred_rec),
      .release_sges (deferred_sges)
  );

  // Deferred releases join the release queue in cycles stage 2 leaves idle
  assign deferred_take       = deferred_valid && !release_push && release_spare;
  assign store_release_valid = release_push || deferred_take;
  assign store_release_rec   = release_push ? release_rec : deferred_rec;
  assign store_release_count = release_push ? release_count : deferred_sges;

  // ---------------------------------------------------------------------------
  // Store
  // ---------------------------------------------------------------------------

  logic               plan_ready;
  logic               sge_stored;
  logic               place_rd_valid;
  logic               place_rd_ready;
  rec_t               place_rd_rec;
  logic               place_sge_valid;
  logic               place_sge_ready;
  nr_sge_beat_t       place_sge;
  logic               place_rd_from;
  sge_t               place_rd_sge;
  sge_t               place_sge_next;
  logic         [4:0] place_sge_left;

  nr_rtx_store #(
      .Cfg         (Cfg),
      .rec_hdr_t   (rec_hdr_t),
      .rec_rd_req_t(rec_rd_req_t),
      .rec_rd_rsp_t(rec_rd_rsp_t)
  ) u_store (
      .clk             (clk),
      .rst_n           (rst_n),
      .hdr_we          (hdr_we),
      .hdr_rec         (rec_pool_index),
      .hdr             (hdr),
      .link_valid      (link_valid),
      .link_prev       (link_prev),
      .retire_valid    (release_push || defer_push),
      .retire_rec      (release_rec),
      .plan_valid      (plan_push),
      .plan_ready      (plan_ready),
      .plan_store      (plan_store),
      .plan_rec        (rec_pool_index),
      .plan_room       (plan_room),
      .sge_available   (sge_available),
      .release_valid   (store_release_valid),
      .release_ready   (release_ready),
      .release_rec     (store_release_rec),
      .release_count   (store_release_count),
      .release_room    (release_room),
      .release_spare   (release_spare),
      .rec_free_valid  (pool_free_valid),
      .rec_free_index  (pool_free_index),
      .sge_stored      (sge_stored),
      .place_rd_valid  (place_rd_valid),
      .place_rd_ready  (place_rd_ready),
      .place_rd_rec    (place_rd_rec),
      .place_sge_valid (place_sge_valid),
      .place_sge_ready (place_sge_ready),
      .place_sge       (place_sge),
      .place_rd_from   (place_rd_from),
      .place_rd_sge    (place_rd_sge),
      .place_sge_next  (place_sge_next),
      .place_sge_left  (place_sge_left),
      .sge_wr_valid    (sge_wr_valid),
      .sge_wr_ready    (sge_wr_ready),
      .sge_wr          (sge_wr),
      .rec_rd_valid    (rec_rd_valid),
      .rec_rd_ready    (rec_rd_ready),
      .rec_rd          (rec_rd),
      .rec_rd_rsp_valid(rec_rd_rsp_valid),
      .rec_rd_rsp_ready(rec_rd_rsp_ready),
      .rec_rd_rsp      (rec_rd_rsp),
      .rec_sge_valid   (rec_sge_valid),
      .rec_sge_ready   (rec_sge_ready),
      .rec_sge         (rec_sge),
      .walk_end        (walk_end)
  );

  // SGEs promised to accepted records and not yet written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sges_promised <= '0;
    end else begin
      sges_promised <= sges_promised + ((plan_push && plan_store) ? $bits(sges_promised)
                                        '(hdr.num_sge) : '0) - $bits(sges_promised)'(sge_stored);
    end
  end

  // ---------------------------------------------------------------------------
  // Placement
  // ---------------------------------------------------------------------------

  nr_rtx_place #(
      .Cfg(Cfg)
  ) u_place (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_valid       (job_valid),
      .job_room        (job_room),
      .job_slot        (job_slot),
      .job_rec         (job_rec),
      .job_pd          (job_pd),
      .job_offset      (job_offset),
      .job_span        (job_span),
      .job_read_done   (job_read_done),
      .job_inline      (job_inline),
      .job_value       (job_value),
      .sge_rd_valid    (place_rd_valid),
      .sge_rd_ready    (place_rd_ready),
      .sge_rd_rec      (place_rd_rec),
      .sge_valid       (place_sge_valid),
      .sge_ready       (place_sge_ready),
      .sge_beat        (place_sge),
      .sge_rd_from     (place_rd_from),
      .sge_rd_sge      (place_rd_sge),
      .sge_next        (place_sge_next),
      .sge_left        (place_sge_left),
      .xlat_req_valid  (xlat_req_valid),
      .xlat_req_ready  (xlat_req_ready),
      .xlat_req        (xlat_req),
      .xlat_rsp_valid  (xlat_rsp_valid),
      .xlat_rsp_ready  (xlat_rsp_ready),
      .xlat_rsp        (xlat_rsp),
      .wr_req_valid    (wr_req_valid),
      .wr_req_ready    (wr_req_ready),
      .wr_req          (wr_req),
      .wr_data_valid   (wr_data_valid),
      .wr_data_ready   (wr_data_ready),
      .wr_data         (wr_data),
      .wr_done_valid   (wr_done_valid),
      .wr_done         (wr_done),
      .wr_read_valid   (wr_read_valid),
      .free_valid      (free_valid),
      .free_ready      (free_ready),
      .free_span       (free_span),
      .done_valid      (placed_valid),
      .done_ready      (placed_ready),
      .done_slot       (placed_slot),
      .done_rec        (placed_rec),
      .done_read_done  (placed_read_done),
      .done_error      (placed_error),
      .done_write_error(placed_write_error)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  plan_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) plan_push |-> plan_ready)
  else $error("nr_rtx_records SGE plan queue overflow");

  release_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) store_release_valid |-> release_ready)
  else $error("nr_rtx_records SGE release queue overflow");

  pool_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(rec_available) <= NumRecords)
  else $error("nr_rtx_records more free records than the pool holds");

  pool_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rec_pool_take |-> rec_pool_valid)
  else $error("nr_rtx_records record taken from an empty pool");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
