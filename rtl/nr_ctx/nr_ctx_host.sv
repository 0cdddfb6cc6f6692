// =============================================================================
// nr_ctx_host.sv
// Context fetch, writer, doorbell map and command engine
// =============================================================================

module nr_ctx_host
  import nr_pkg::*;
#(
    parameter type         ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type         ctx_cmd_rsp_t = nr_ctx_cmd_rsp_t,
    parameter type         slice_req_t   = nr_slice_req_t,
    parameter type         slice_rsp_t   = nr_slice_rsp_t,
    parameter int unsigned NumSlots      = 2048,
    parameter int unsigned Ways          = 8,
    parameter int unsigned Misses        = 16,
    parameter int unsigned Tracks        = 20
) (
    input logic clk,
    input logic rst_n,

    input nr_addr_t ctx_base,

    // Fetch and writer jobs from the decision
    input  logic                          fetch_push,
    output logic                          fetch_ready,
    input  logic     [$clog2(Misses)-1:0] new_miss,
    input  nr_lqpn_t                      op_qpn,
    input  logic                          job_valid,
    output logic                          job_space,
    input  logic     [               1:0] job_kind,
    input  nr_slot_t                      job_slot,
    input  nr_lqpn_t                      job_qpn,
    input  nr_idx_t                       job_pi,
    input  logic                          job_keep_pi,
    input  logic                          unpoison_valid,
    input  logic     [$clog2(Misses)-1:0] unpoison_miss,

    // Host writes in flight
    output logic                  track_free,
    output logic     [Tracks-1:0] track_valid,
    output logic     [Tracks-1:0] track_poison,
    output nr_lqpn_t [Tracks-1:0] track_qpn,

    // Progress of the miss entries
    output logic                          image_take,
    output logic     [$clog2(Misses)-1:0] image_miss,
    output logic                          image_error,
    output logic                          image_quiet,
    output logic                          victim_done_valid,
    output logic     [$clog2(Misses)-1:0] victim_done_miss,
    output logic                          victim_done_error,
    output logic                          victim_read_valid,
    output logic     [$clog2(Misses)-1:0] victim_read_miss,
    output logic                          fill_grant,
    output logic     [$clog2(Misses)-1:0] fill_miss,
    output logic                          writeback_done,
    input  logic     [        Misses-1:0] miss_filled,
    input  logic     [        Misses-1:0] miss_victim,
    input  logic     [        Misses-1:0] miss_write,
    input  logic     [        Misses-1:0] miss_failed,
    input  logic     [        Misses-1:0] miss_deferred,
    input  nr_slot_t [        Misses-1:0] miss_slot,

    // Pending-doorbell map
    input  logic                                     map_valid,
    output logic                                     map_space,
    input  logic                                     map_mark,
    output logic                                     map_pending,
    input  logic     [NUM_HOLDERS-1:0][NumSlots-1:0] hold,
    output logic     [   NumSlots-1:0]               hold_any,
    output logic                                     load_valid,
    input  logic                                     load_ready,
    output nr_lqpn_t                                 load_qpn,
    output logic                                     load_stale,

    // Command engine
    input  logic                                   ctx_cmd_valid,
    output logic                                   ctx_cmd_ready,
    input  ctx_cmd_req_t                           ctx_cmd,
    output logic                                   ctx_cmd_rsp_valid,
    output ctx_cmd_rsp_t                           ctx_cmd_rsp,
    output logic                                   cmd_issue_valid,
    output logic                                   cmd_issue_replay,
    output logic              [$clog2(Misses)-1:0] cmd_issue_miss,
    input  logic                                   cmd_issue_take,
    output ctx_cmd_req_t                           command,
    input  logic                                   cmd_decide_valid,
    input  logic                                   cmd_respond,
    input  nr_lookup_status_e                      cmd_status,
    input  logic                                   cmd_error,
    input  logic                                   cmd_retry,
    input  nr_slot_t                               cmd_rsp_slot,
    input  logic                                   cmd_park,
    input  logic              [$clog2(Misses)-1:0] cmd_park_miss,
    input  logic                                   cmd_create,
    input  logic                                   cmd_query,
    input  logic                                   cmd_slice,
    input  nr_slice_op_e                           cmd_slice_op,
    input  nr_slot_t                               cmd_slot,
    output logic                                   cmd_pin_valid,
    output nr_slot_t                               cmd_pin_slot,

    // Slice bus
    output logic                             slice_req_valid,
    input  logic       [NUM_SLICE_UNITS-1:0] slice_req_ready,
    output slice_req_t                       slice_req,
    input  logic       [NUM_SLICE_UNITS-1:0] slice_rsp_valid,
    input  slice_rsp_t [NUM_SLICE_UNITS-1:0] slice_rsp,

    // Host memory
    output logic            dma_rd_req_valid,
    input  logic            dma_rd_req_ready,
    output nr_dma_rd_req_t  dma_rd_req,
    input  logic            dma_rd_data_valid,
    output logic            dma_rd_data_ready,
    input  nr_dma_rd_data_t dma_rd_data,
    output logic            dma_wr_req_valid,
    input  logic            dma_wr_req_ready,
    output nr_dma_wr_req_t  dma_wr_req,
    output logic            dma_wr_data_valid,
    input  logic            dma_wr_data_ready,
    output nr_dma_wr_data_t dma_wr_data,
    input  logic            dma_wr_done_valid,
    input  nr_dma_wr_done_t dma_wr_done
);

  logic                    image_valid;
  nr_qpc_t                 image;
  logic                    read_valid;
  nr_slot_t                read_slot;
  logic                    read_grant;
  logic                    query_valid;
  nr_qpc_t                 query_image;
  logic     [NumSlots-1:0] hold_requester;

  // ---------------------------------------------------------------------------
  // Fetch and writer
  // ---------------------------------------------------------------------------

  nr_ctx_fetch #(
      .Misses(Misses),
      .Tracks(Tracks)
  ) u_fetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (ctx_base),
      .push_valid       (fetch_push),
      .push_ready       (fetch_ready),
      .push_miss        (new_miss),
      .push_qpn         (op_qpn),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .image_valid      (image_valid),
      .image_ready      (image_take),
      .image_miss       (image_miss),
      .image            (image),
      .image_error      (image_error),
      .image_quiet      (image_quiet),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data_ready(dma_rd_data_ready),
      .dma_rd_data      (dma_rd_data)
  );

  nr_ctx_wb #(
      .Misses(Misses),
      .Tracks(Tracks)
  ) u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (ctx_base),
      .job_valid        (job_valid),
      .job_space        (job_space),
      .job_kind         (job_kind),
      .job_slot         (job_slot),
      .job_qpn          (job_qpn),
      .job_pi           (job_pi),
      .job_keep_pi      (job_keep_pi),
      .job_miss         (new_miss),
      .track_free       (track_free),
      .track_valid      (track_valid),
      .track_poison     (track_poison),
      .track_qpn        (track_qpn),
      .unpoison_valid   (unpoison_valid),
      .unpoison_miss    (unpoison_miss),
      .victim_done_valid(victim_done_valid),
      .victim_done_miss (victim_done_miss),
      .victim_done_error(victim_done_error),
      .read_valid       (read_valid),
      .read_slot        (read_slot),
      .read_grant       (read_grant),
      .victim_read_valid(victim_read_valid),
      .victim_read_miss (victim_read_miss),
      .slice_rsp_valid  (slice_rsp_valid),
      .slice_rsp        (slice_rsp),
      .query_valid      (query_valid),
      .query_image      (query_image),
      .dma_wr_req_valid (dma_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       (dma_wr_req),
      .dma_wr_data_valid(dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      (dma_wr_data),
      .dma_wr_done_valid(dma_wr_done_valid),
      .dma_wr_done      (dma_wr_done),
      .writeback_done   (writeback_done)
  );

  // ---------------------------------------------------------------------------
  // Pending-doorbell map
  // ---------------------------------------------------------------------------

  always_comb begin
    hold_any = '0;
    for (int unit = 0; unit < NUM_HOLDERS; unit++) begin
      hold_any = hold_any | hold[unit];
    end
    hold_requester = hold[HOLD_SCHED] | hold[HOLD_REQ] | hold[HOLD_RTX] | hold[HOLD_TMR];
  end

  nr_ctx_map #(
      .NumSlots(NumSlots),
      .Ways    (Ways)
  ) u_map (
      .clk           (clk),
      .rst_n         (rst_n),
      .op_valid      (map_valid),
      .op_space      (map_space),
      .op_mark       (map_mark),
      .op_qpn        (op_qpn),
      .probe_qpn     (op_qpn),
      .probe_pending (map_pending),
      .hold_any      (hold_any),
      .hold_requester(hold_requester),
      .load_valid    (load_valid),
      .load_ready    (load_ready),
      .load_qpn      (load_qpn),
      .load_stale    (load_stale)
  );

  // ---------------------------------------------------------------------------
  // Commands and the slice bus
  // ---------------------------------------------------------------------------

  nr_ctx_cmd #(
      .ctx_cmd_req_t(ctx_cmd_req_t),
      .ctx_cmd_rsp_t(ctx_cmd_rsp_t),
      .slice_req_t  (slice_req_t),
      .Misses       (Misses)
  ) u_cmd (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_cmd_valid      (ctx_cmd_valid),
      .ctx_cmd_ready      (ctx_cmd_ready),
      .ctx_cmd            (ctx_cmd),
      .ctx_cmd_rsp_valid  (ctx_cmd_rsp_valid),
      .ctx_cmd_rsp        (ctx_cmd_rsp),
      .issue_valid        (cmd_issue_valid),
      .issue_replay       (cmd_issue_replay),
      .issue_miss         (cmd_issue_miss),
      .issue_take         (cmd_issue_take),
      .command            (command),
      .decide_valid       (cmd_decide_valid),
      .decide_respond     (cmd_respond),
      .decide_status      (cmd_status),
      .decide_error       (cmd_error),
      .decide_retry       (cmd_retry),
      .decide_rsp_slot    (cmd_rsp_slot),
      .decide_park        (cmd_park),
      .decide_park_miss   (cmd_park_miss),
      .decide_create      (cmd_create),
      .decide_query       (cmd_query),
      .decide_slice       (cmd_slice),
      .decide_slice_op    (cmd_slice_op),
      .decide_slot        (cmd_slot),
      .pin_valid          (cmd_pin_valid),
      .pin_slot           (cmd_pin_slot),
      .query_valid        (query_valid),
      .query_image        (query_image),
      .miss_filled        (miss_filled),
      .miss_victim_pending(miss_victim),
      .miss_write_pending (miss_write),
      .miss_failed        (miss_failed),
      .miss_deferred      (miss_deferred),
      .miss_slot          (miss_slot),
      .read_valid         (read_valid),
      .read_slot          (read_slot),
      .read_grant         (read_grant),
      .image_valid        (image_valid),
      .image_miss         (image_miss),
      .image              (image),
      .image_error        (image_error),
      .image_take         (image_take),
      .fill_valid         (fill_grant),
      .fill_miss          (fill_miss),
      .slice_req_valid    (slice_req_valid),
      .slice_req_ready    (slice_req_ready),
      .slice_req          (slice_req)
  );

endmodule
