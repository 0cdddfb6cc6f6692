// =============================================================================
// nr_rdat_read.sv
// Read and Atomic fetch, payload buffer and response lane
// =============================================================================

module nr_rdat_read
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type fetch_t = logic,
    parameter type job_t = logic,
    parameter type tx_desc_t = nr_tx_desc_t
) (
    input logic clk,
    input logic rst_n,

    // Reads and Atomics to fetch in pool order, and the saved value of a
    // replay at the head of the pool
    input  logic          entry_valid,
    output logic          entry_ready,
    input  fetch_t        entry,
    input  logic          replay_valid,
    input  logic          replay_found,
    input  logic   [63:0] replay_value,

    // Oldest pool entry not yet sent
    input  logic                                   job_valid,
    input  job_t                                   job,
    input  logic    [$clog2(Cfg.rdat_entries)-1:0] job_index,
    input  logic                                   job_read,
    input  logic                                   job_atomic,
    input  logic                                   job_replay,
    input  logic                                   job_drop,
    output logic                                   job_pop,
    output logic                                   job_pop_done,
    input  logic                                   cut_valid,
    input  logic                                   cut_rewind,
    input  logic                                   cut_epoch,
    input  logic    [$clog2(Cfg.rdat_entries)-1:0] cut_index,
    input  nr_psn_t                                cut_psn,
    output nr_psn_t                                next_offset,
    output logic                                   sent_valid,
    output nr_psn_t                                sent_psn,

    // Return of the fetch stage to a restarted Read
    input  logic                              rewind_valid,
    input  logic [$clog2(Cfg.rdat_entries):0] rewind_position,
    output logic                              rewind_busy,
    output logic                              rewind_done,
    output logic                              current_epoch,
    output logic [$clog2(Cfg.rdat_entries):0] taken,
    output logic [$clog2(Cfg.rdat_entries):0] since_atomic,

    input logic [Cfg.num_slots-1:0] ack_held,
    input logic [Cfg.num_slots-1:0] failed,
    input logic                     tail_load_valid,

    output logic            read_xlat_req_valid,
    input  logic            read_xlat_req_ready,
    output nr_xlat_req_t    read_xlat_req,
    input  logic            read_xlat_rsp_valid,
    output logic            read_xlat_rsp_ready,
    input  nr_xlat_rsp_t    read_xlat_rsp,
    output nr_xlat_release_t read_xlat_release,
    output logic            read_rd_req_valid,
    input  logic            read_rd_req_ready,
    output nr_dma_rd_req_t  read_rd_req,
    input  logic            read_rd_data_valid,
    output logic            read_rd_data_ready,
    input  nr_dma_rd_data_t read_rd_data,

    output logic               atomic_req_valid,
    input  logic               atomic_req_ready,
    output nr_dma_atomic_req_t atomic_req,
    input  logic               atomic_rsp_valid,
    output logic               atomic_rsp_ready,
    input  nr_dma_atomic_rsp_t atomic_rsp,

    output logic     stop_valid,
    input  logic     stop_ready,
    output nr_slot_t stop_slot,
    output nr_qpn_t  stop_qpn,

    output logic                                          ring_push_valid,
    input  logic                                          ring_push_ready,
    output nr_qpn_t                                       ring_push_qpn,
    output logic           [                         3:0] ring_push_index,
    output nr_ring_entry_t                                ring_push_entry,
    output logic           [$clog2(Cfg.rdat_entries)-1:0] ring_push_pool,

    output logic     tx_rsp_desc_valid,
    input  logic     tx_rsp_desc_ready,
    output tx_desc_t tx_rsp_desc,
    output logic     tx_rsp_data_valid,
    input  logic     tx_rsp_data_ready,
    output nr_beat_t tx_rsp_data,
    output logic     tx_rsp_data_whole,

    output logic                                    retire_valid,
    output nr_slot_t                                retire_slot,
    output logic     [$clog2(Cfg.rdat_entries)-1:0] retire_index,
    output logic                                    retire_indexed,
    output logic     [                         4:0] retire_ring_index
);

  localparam int unsigned BufRows = Cfg.rspbuf_bytes / (2 * BYTES_W);
  localparam int unsigned RowW = $clog2(BufRows);

  // Records and open host reads are sized for a full buffer of PMTU 256
  // packets, two rows each, plus the closing records and split pieces, so
  // the buffer and not these queues bounds the data in flight.
  localparam int unsigned InFlight = (BufRows / 2 + 16 > 64) ? BufRows / 2 + 16 : 64;

  // One response packet of a Read or Atomic, or the close of an entry
  typedef struct packed {
    logic              has_packet;
    logic              fail;
    logic [5:0]        rows;
    logic [PLEN_W-1:0] len;
    logic              last;
    logic              epoch;
  } nr_rdat_record_t;

  // One host read, and whether it ends its packet
  typedef struct packed {
    logic [PLEN_W-1:0] len;
    logic              last;
  } nr_rdat_piece_t;

  // ---------------------------------------------------------------------------
  // Fetch and payload buffer
  // ---------------------------------------------------------------------------

  logic                           record_valid;
  logic                           record_ready;
  nr_rdat_record_t                record;
  logic                           piece_push;
  logic                           piece_push_ready;
  nr_rdat_piece_t                 piece_in;
  logic                           done_valid;
  logic                           done_ready;
  logic                           done_error;
  logic                           buf_re;
  logic            [    RowW-1:0] buf_raddr;
  logic            [2*DATA_W-1:0] buf_rdata;
  logic                           rows_free_valid;
  logic            [      RowW:0] rows_free;

  nr_rdat_fetch #(
      .Cfg        (Cfg),
      .fetch_t    (fetch_t),
      .record_t   (nr_rdat_record_t),
      .piece_t    (nr_rdat_piece_t),
      .RecordDepth(InFlight)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (entry_valid),
      .entry_ready        (entry_ready),
      .entry              (entry),
      .failed             (failed),
      .cut_valid          (cut_valid),
      .cut_rewind         (cut_rewind),
      .cut_psn            (cut_psn),
      .cut_index          (cut_index),
      .rewind_valid       (rewind_valid),
      .rewind_position    (rewind_position),
      .rewind_busy        (rewind_busy),
      .rewind_done        (rewind_done),
      .current_epoch      (current_epoch),
      .taken              (taken),
      .since_atomic       (since_atomic),
      .read_xlat_req_valid(read_xlat_req_valid),
      .read_xlat_req_ready(read_xlat_req_ready),
      .read_xlat_req      (read_xlat_req),
      .read_xlat_rsp_valid(read_xlat_rsp_valid),
      .read_xlat_rsp_ready(read_xlat_rsp_ready),
      .read_xlat_rsp      (read_xlat_rsp),
      .read_xlat_release  (read_xlat_release),
      .read_rd_req_valid  (read_rd_req_valid),
      .read_rd_req_ready  (read_rd_req_ready),
      .read_rd_req        (read_rd_req),
      .piece_push         (piece_push),
      .piece_push_ready   (piece_push_ready),
      .piece_in           (piece_in),
      .atomic_req_valid   (atomic_req_valid),
      .atomic_req_ready   (atomic_req_ready),
      .atomic_req         (atomic_req),
      .record_valid       (record_valid),
      .record_ready       (record_ready),
      .record             (record),
      .free_valid         (rows_free_valid),
      .free_rows          (rows_free)
  );

  nr_rdat_pack #(
      .Cfg       (Cfg),
      .piece_t   (nr_rdat_piece_t),
      .PieceDepth(InFlight)
  ) u_pack (
      .clk               (clk),
      .rst_n             (rst_n),
      .piece_push        (piece_push),
      .piece_push_ready  (piece_push_ready),
      .piece_in          (piece_in),
      .read_rd_data_valid(read_rd_data_valid),
      .read_rd_data_ready(read_rd_data_ready),
      .read_rd_data      (read_rd_data),
      .done_valid        (done_valid),
      .done_ready        (done_ready),
      .done_error        (done_error),
      .buf_re            (buf_re),
      .buf_raddr         (buf_raddr),
      .buf_rdata         (buf_rdata)
  );

  // ---------------------------------------------------------------------------
  // Response lane
  // ---------------------------------------------------------------------------

  nr_rdat_lane #(
      .Cfg      (Cfg),
      .job_t    (job_t),
      .record_t (nr_rdat_record_t),
      .tx_desc_t(tx_desc_t)
  ) u_lane (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_valid        (job_valid),
      .job              (job),
      .job_index        (job_index),
      .job_read         (job_read),
      .job_atomic       (job_atomic),
      .job_replay       (job_replay),
      .job_drop         (job_drop),
      .job_pop          (job_pop),
      .job_pop_done     (job_pop_done),
      .cut_valid        (cut_valid),
      .cut_rewind       (cut_rewind),
      .cut_epoch        (cut_epoch),
      .cut_index        (cut_index),
      .cut_psn          (cut_psn),
      .next_offset      (next_offset),
      .sent_valid       (sent_valid),
      .sent_psn         (sent_psn),
      .ack_held         (ack_held),
      .failed           (failed),
      .tail_load_valid  (tail_load_valid),
      .record_valid     (record_valid),
      .record_ready     (record_ready),
      .record           (record),
      .atomic_rsp_valid (atomic_rsp_valid),
      .atomic_rsp_ready (atomic_rsp_ready),
      .atomic_rsp       (atomic_rsp),
      .replay_valid     (replay_valid),
      .replay_found     (replay_found),
      .replay_value     (replay_value),
      .done_valid       (done_valid),
      .done_ready       (done_ready),
      .done_error       (done_error),
      .buf_re           (buf_re),
      .buf_raddr        (buf_raddr),
      .buf_rdata        (buf_rdata),
      .free_valid       (rows_free_valid),
      .free_rows        (rows_free),
      .stop_valid       (stop_valid),
      .stop_ready       (stop_ready),
      .stop_slot        (stop_slot),
      .stop_qpn         (stop_qpn),
      .ring_push_valid  (ring_push_valid),
      .ring_push_ready  (ring_push_ready),
      .ring_push_qpn    (ring_push_qpn),
      .ring_push_index  (ring_push_index),
      .ring_push_entry  (ring_push_entry),
      .ring_push_pool   (ring_push_pool),
      .tx_rsp_desc_valid(tx_rsp_desc_valid),
      .tx_rsp_desc_ready(tx_rsp_desc_ready),
      .tx_rsp_desc      (tx_rsp_desc),
      .tx_rsp_data_valid(tx_rsp_data_valid),
      .tx_rsp_data_ready(tx_rsp_data_ready),
      .tx_rsp_data      (tx_rsp_data),
      .tx_rsp_data_whole(tx_rsp_data_whole),
      .retire_valid     (retire_valid),
      .retire_slot      (retire_slot),
      .retire_index     (retire_index),
      .retire_indexed   (retire_indexed),
      .retire_ring_index(retire_ring_index)
  );

endmodule
