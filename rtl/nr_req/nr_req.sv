// =============================================================================
// nr_req.sv
// WQE fetch, gather, segmentation and request build
// =============================================================================

module nr_req
  import nr_pkg::*;
  import nr_req_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type grant_t = nr_grant_t,
    parameter type grant_ret_t = nr_grant_ret_t,
    parameter type rec_hdr_t = nr_rec_hdr_t,
    parameter type rec_alloc_rsp_t = nr_rec_alloc_rsp_t,
    parameter type rec_rd_req_t = nr_rec_rd_req_t,
    parameter type rec_rd_rsp_t = nr_rec_rd_rsp_t,
    parameter type restart_t = nr_restart_t,
    parameter type sent_t = nr_sent_t,
    parameter type tx_desc_t = nr_tx_desc_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Only the AckReq period applies here
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t csr,
    // verilator lint_on UNUSEDSIGNAL

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Grants from nr_sched
    input  logic       grant_valid,
    output logic       grant_ready,
    input  grant_t     grant,
    output logic       grant_ret_valid,
    input  logic       grant_ret_ready,
    output grant_ret_t grant_ret,

    // WQE reads
    output logic            wqe_rd_req_valid,
    input  logic            wqe_rd_req_ready,
    output nr_dma_rd_req_t  wqe_rd_req,
    input  logic            wqe_rd_data_valid,
    output logic            wqe_rd_data_ready,
    input  nr_dma_rd_data_t wqe_rd_data,

    // Gather translation and reads
    output logic            gather_xlat_req_valid,
    input  logic            gather_xlat_req_ready,
    output nr_xlat_req_t    gather_xlat_req,
    input  logic            gather_xlat_rsp_valid,
    output logic            gather_xlat_rsp_ready,
    input  nr_xlat_rsp_t    gather_xlat_rsp,
    output nr_xlat_release_t gather_xlat_release,
    output logic            gather_rd_req_valid,
    input  logic            gather_rd_req_ready,
    output nr_dma_rd_req_t  gather_rd_req,
    input  logic            gather_rd_data_valid,
    output logic            gather_rd_data_ready,
    input  nr_dma_rd_data_t gather_rd_data,

    // Restart gather translation and reads
    output logic            restart_xlat_req_valid,
    input  logic            restart_xlat_req_ready,
    output nr_xlat_req_t    restart_xlat_req,
    input  logic            restart_xlat_rsp_valid,
    output logic            restart_xlat_rsp_ready,
    input  nr_xlat_rsp_t    restart_xlat_rsp,
    output nr_xlat_release_t restart_xlat_release,
    output logic            restart_rd_req_valid,
    input  logic            restart_rd_req_ready,
    output nr_dma_rd_req_t  restart_rd_req,
    input  logic            restart_rd_data_valid,
    output logic            restart_rd_data_ready,
    input  nr_dma_rd_data_t restart_rd_data,

    // A restart waits for its first payload read
    output logic restart_read_wait,

    // Tracker records in nr_rtx
    output logic           rec_alloc_valid,
    input  logic           rec_alloc_ready,
    output rec_hdr_t       rec_alloc,
    output logic           sge_wr_valid,
    input  logic           sge_wr_ready,
    output nr_sge_beat_t   sge_wr,
    input  logic           rec_alloc_rsp_valid,
    output logic           rec_alloc_rsp_ready,
    // The record index stays with nr_rtx, which finds records by PSN
    // verilator lint_off UNUSEDSIGNAL
    input  rec_alloc_rsp_t rec_alloc_rsp,
    // verilator lint_on UNUSEDSIGNAL
    output logic           rec_rd_valid,
    input  logic           rec_rd_ready,
    output rec_rd_req_t    rec_rd,
    input  logic           rec_rd_rsp_valid,
    output logic           rec_rd_rsp_ready,
    input  rec_rd_rsp_t    rec_rd_rsp,
    input  logic           rec_sge_valid,
    output logic           rec_sge_ready,
    input  nr_sge_beat_t   rec_sge,

    // Restarts from nr_rtx, sent packets back to it, and the oldest
    // unacknowledged PSN of each slot
    input  logic     restart_valid,
    output logic     restart_ready,
    input  restart_t restart,
    output logic     sent_valid,
    input  logic     sent_ready,
    output sent_t    sent,
    input  logic     una_valid,
    input  nr_una_t  una,

    // Request lane to nr_pkt
    output logic     tx_req_desc_valid,
    input  logic     tx_req_desc_ready,
    output tx_desc_t tx_req_desc,
    output logic     tx_req_data_valid,
    input  logic     tx_req_data_ready,
    output nr_beat_t tx_req_data,
    output logic     tx_req_data_whole,

    // Retransmission lane to nr_pkt
    output logic     tx_rtx_desc_valid,
    input  logic     tx_rtx_desc_ready,
    output tx_desc_t tx_rtx_desc,
    output logic     tx_rtx_data_valid,
    input  logic     tx_rtx_data_ready,
    output nr_beat_t tx_rtx_data,
    output logic     tx_rtx_data_whole,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned EpochW = ReqEpochW;
  localparam int unsigned PendDepth = 16;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned BatchDepth = 256;
  localparam int unsigned WaitLimit = 64;

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  typedef struct packed {
    nr_slot_t          slot;
    logic [EpochW-1:0] epoch;
    logic [3:0]        gseq;
    logic              flush;
    logic              tail;
    logic [4:0]        num_sge;
    nr_idx_t           index;
    logic [3:0]        count;
    logic [2:0]        more;
    nr_idx_t           gpi;
    logic [31:0]       quantum;
    nr_addr_t          base;
    logic [3:0]        log_stride;
    logic [3:0]        log_depth;
    logic [2:0]        pmtu;
    logic              paced;
  } batch_t;

  typedef struct packed {
    batch_t         batch;
    nr_wqe_ctrl_t   ctrl;
    nr_wqe_remote_t remote;
    nr_wqe_atomic_t atomic;
    nr_sge_t        sge0;
    logic [31:0]    length;
    nr_psn_t        num_psn;
    logic           multi;
    logic           refetch;
    logic           batch_last;
    logic           rd_error;
  } wqe_t;

  typedef struct packed {
    nr_slot_t          slot;
    logic [EpochW-1:0] epoch;
    logic [7:0]        op;
    logic [2:0]        pmtu;
    nr_psn_t           psn;
    logic [31:0]       offset;
    logic [31:0]       length;
    logic [63:0]       raddr;
    logic [31:0]       rkey;
    nr_immdt_t         imm;
    logic [63:0]       swap_add;
    logic [63:0]       compare;
    logic              solicited;
    logic [PD_W-1:0]   pd;
    logic [63:0]       wr_id;
    nr_idx_t           wqe_index;
    logic              single;
  } msg_t;

  typedef struct packed {
    nr_req_pend_e kind;
    msg_t         msg;
    batch_t       batch;
    logic [4:0]   num_sge;
    logic         to_gather;
    logic         batch_last;
    logic         end_grant;
    logic         keep;
    logic         run;
  } pend_t;

  typedef struct packed {
    nr_sge_t    sge0;
    logic       multi;
    logic       to_gather;
    logic       to_rtx;
    logic [4:0] count;
  } sge_job_t;

  // Slice fields this unit keeps, taken from a slice request
  typedef struct packed {
    nr_slice_op_e    op;
    nr_slot_t        slot;
    logic            set_state;
    logic            set_sq_psn;
    logic            set_pmtu;
    logic [2:0]      state;
    nr_psn_t         sq_psn;
    logic [2:0]      pmtu;
    logic [PD_W-1:0] pd;
    logic [15:0]     scq;
    nr_addr_t        sq_base;
    logic [3:0]      log_depth;
    logic [3:0]      log_stride;
    logic [7:0]      flags;
    nr_qpn_t         qpn;
    nr_idx_t         sq_ci;
  } op_t;

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  op_t      op_in;
  logic     op_valid;
  logic     op_pop;
  op_t      op_head;
  logic     grant_in_valid;
  logic     grant_pop;
  grant_t   grant_head;
  logic     restart_in_valid;
  logic     restart_pop;
  restart_t restart_head;

  // The deferred-doorbell flag of a FILL is for nr_sched only
  logic unused_sq_deferred;
  assign unused_sq_deferred = slice_req.sq_deferred;

  always_comb begin
    op_in            = '0;
    op_in.op         = slice_req.op;
    op_in.slot       = slice_req.slot;
    op_in.set_state  = slice_req.mask[ATTR_STATE];
    op_in.set_sq_psn = slice_req.mask[ATTR_SQ_PSN];
    op_in.set_pmtu   = slice_req.mask[ATTR_PATH_MTU];
    op_in.state      = slice_req.qpc.attr.state[2:0];
    op_in.sq_psn     = slice_req.qpc.attr.sq_psn;
    op_in.pmtu       = slice_req.qpc.attr.pmtu[2:0];
    op_in.pd         = slice_req.qpc.attr.pd;
    op_in.scq        = slice_req.qpc.attr.scq;
    op_in.sq_base    = slice_req.qpc.attr.sq_base;
    op_in.log_depth  = slice_req.qpc.attr.sq_log_depth;
    op_in.log_stride = slice_req.qpc.attr.sq_log_stride;
    op_in.flags      = slice_req.qpc.attr.flags;
    op_in.qpn        = slice_req.qpc.attr.qpn;
    op_in.sq_ci      = slice_req.qpc.dyn.sq_ci;
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FifoDepth+1)-1:0] ops_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (op_t),
      .Depth(FifoDepth)
  ) u_ops (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (op_in),
      .pop_valid (op_valid),
      .pop_ready (op_pop),
      .pop_data  (op_head),
      .count     (ops_count_unused)
  );

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FifoDepth+1)-1:0] grants_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (grant_t),
      .Depth(FifoDepth)
  ) u_grants (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_valid),
      .push_ready(grant_ready),
      .push_data (grant),
      .pop_valid (grant_in_valid),
      .pop_ready (grant_pop),
      .pop_data  (grant_head),
      .count     (grants_count_unused)
  );

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(2+1)-1:0] restarts_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (restart_t),
      .Depth(2)
  ) u_restarts (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(restart_valid),
      .push_ready(restart_ready),
      .push_data (restart),
      .pop_valid (restart_in_valid),
      .pop_ready (restart_pop),
      .pop_data  (restart_head),
      .count     (restarts_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Slice pipeline
  // ---------------------------------------------------------------------------

  logic                                     wqe_valid;
  logic                                     wqe_pop;
  wqe_t                                     wqe;
  logic                                     error_in_valid;
  logic                                     error_pop;
  nr_req_fail_t                             error_head;
  logic                                     refuse_valid;
  logic                                     refuse_take;
  nr_slot_t                                 refuse_slot;
  nr_idx_t                                  refuse_index;
  nr_psn_t                                  refuse_psn;
  nr_rec_status_e                           refuse_status;
  logic                                     restart_busy;
  logic                                     restart_finish;
  logic                                     restart_finish_ready;
  nr_slot_t                                 restart_finish_slot;
  logic                                     start_valid;
  nr_slot_t                                 start_slot;
  nr_rec_t                                  start_rec;
  nr_psn_t                                  start_psn;
  logic           [                    2:0] start_pmtu;
  logic           [               PD_W-1:0] start_pd;
  logic           [             EpochW-1:0] start_epoch;
  logic                                     epoch_wr_valid;
  nr_slot_t                                 epoch_wr_slot;
  logic           [             EpochW-1:0] epoch_wr_value;
  logic                                     batch_p1_push;
  batch_t                                   batch_p1;
  logic           [$clog2(BatchDepth+1)-1:0] batch_p1_count;
  logic                                     hdr_push;
  rec_hdr_t                                 hdr;
  logic           [$clog2(FifoDepth+1)-1:0] hdr_count;
  logic                                     job_push;
  sge_job_t                                 job;
  logic           [$clog2(FifoDepth+1)-1:0] job_count;
  logic                                     pend_push;
  pend_t                                    pend;
  logic                                     pend_pop;
  logic                                     ret_p1_push;
  grant_ret_t                               ret_p1;
  logic           [$clog2(FifoDepth+1)-1:0] ret_p1_count;
  logic                                     park_drop;
  logic                                     clear_granted_h;
  logic                                     taken_h;
  logic                                     refuse_first_h;
  nr_slot_t                                 rsp_slot;
  logic                                     rsp_run;
  nr_slot_t                                 slot_h;
  logic                                     msg_inc;
  logic                                     msg_dec;
  nr_slot_t                                 msg_dec_slot;

  logic                                     normal_msg_valid;
  logic                                     normal_msg_ready;
  logic                                     normal_commit_valid;
  logic                                     normal_commit_ready;
  logic                                     normal_commit_drop;
  logic                                     normal_sge_valid;
  logic                                     stage_ready;
  nr_sge_t                                  normal_sge;
  msg_t                                     normal_msg;
  logic           [                    4:0] normal_commit_count;

  nr_req_pipe #(
      .Cfg        (Cfg),
      .grant_t    (grant_t),
      .grant_ret_t(grant_ret_t),
      .rec_hdr_t  (rec_hdr_t),
      .restart_t  (restart_t),
      .slice_rsp_t(slice_rsp_t),
      .batch_t    (batch_t),
      .wqe_t      (wqe_t),
      .pend_t     (pend_t),
      .sge_job_t  (sge_job_t),
      .op_t       (op_t),
      .EpochW     (EpochW),
      .FifoDepth  (FifoDepth),
      .BatchDepth (BatchDepth),
      .PendDepth  (PendDepth)
  ) u_pipe (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_valid           (op_valid),
      .op_pop             (op_pop),
      .op_head            (op_head),
      .slice_rsp_valid    (slice_rsp_valid),
      .slice_rsp          (slice_rsp),
      .grant_in_valid     (grant_in_valid),
      .grant_pop          (grant_pop),
      .grant_head         (grant_head),
      .grant_accept       (grant_valid && grant_ready),
      .grant_slot         (grant.slot),
      .restart_in_valid   (restart_in_valid),
      .restart_pop        (restart_pop),
      .restart_head       (restart_head),
      .wqe_valid          (wqe_valid),
      .wqe_pop            (wqe_pop),
      .wqe                (wqe),
      .error_in_valid     (error_in_valid),
      .error_pop          (error_pop),
      .error_head         (error_head),
      .refuse_valid       (refuse_valid),
      .refuse_take        (refuse_take),
      .refuse_slot        (refuse_slot),
      .refuse_index       (refuse_index),
      .refuse_psn         (refuse_psn),
      .refuse_status      (refuse_status),
      .restart_busy       (restart_busy),
      .restart_finish     (restart_finish),
      .restart_finish_ready(restart_finish_ready),
      .restart_finish_slot(restart_finish_slot),
      .start_valid        (start_valid),
      .start_slot         (start_slot),
      .start_rec          (start_rec),
      .start_psn          (start_psn),
      .start_pmtu         (start_pmtu),
      .start_pd           (start_pd),
      .start_epoch        (start_epoch),
      .epoch_wr_valid     (epoch_wr_valid),
      .epoch_wr_slot      (epoch_wr_slot),
      .epoch_wr_value     (epoch_wr_value),
      .batch_p1_push      (batch_p1_push),
      .batch_p1           (batch_p1),
      .batch_p1_count     (batch_p1_count),
      .hdr_push           (hdr_push),
      .hdr                (hdr),
      .hdr_count          (hdr_count),
      .job_push           (job_push),
      .job                (job),
      .job_count          (job_count),
      .pend_push          (pend_push),
      .pend               (pend),
      .pend_pop           (pend_pop),
      .ret_p1_push        (ret_p1_push),
      .ret_p1             (ret_p1),
      .ret_p1_count       (ret_p1_count),
      .park_drop          (park_drop),
      .clear_granted_h    (clear_granted_h),
      .taken_h            (taken_h),
      .refuse_first_h     (refuse_first_h),
      .slot_h             (slot_h),
      .msg_inc            (msg_inc),
      .msg_inc_slot       (normal_msg.slot),
      .msg_dec            (msg_dec),
      .msg_dec_slot       (msg_dec_slot),
      .rsp_slot           (rsp_slot),
      .rsp_run            (rsp_run),
      .hold               (hold)
  );

  // ---------------------------------------------------------------------------
  // WQE fetch
  // ---------------------------------------------------------------------------

  logic                  batch_p1_valid;
  logic                  batch_p1_pop;
  batch_t                batch_p1_head;
  logic                  batch_h_push;
  logic                  batch_h_ready;
  batch_t                batch_h;
  logic                  batch_h_valid;
  logic                  batch_h_pop;
  batch_t                batch_h_head;
  logic                  fetch_batch_valid;
  logic                  fetch_batch_ready;
  batch_t                fetch_batch;
  nr_sge_t [MAX_SGE-1:0] park_sges;
  logic                  park_release;

  // Room is tracked by occupancy or credit, not by this output
  // verilator lint_off UNUSEDSIGNAL
  logic                  batch_p1_ready_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_req_ram_fifo #(
      .T    (batch_t),
      .Depth(BatchDepth)
  ) u_batch_p1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(batch_p1_push),
      .push_ready(batch_p1_ready_unused),
      .push_data (batch_p1),
      .pop_valid (batch_p1_valid),
      .pop_ready (batch_p1_pop),
      .pop_data  (batch_p1_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      batch_p1_count <= '0;
    end else begin
      batch_p1_count <= batch_p1_count + $bits(batch_p1_count)'(batch_p1_push) -
          $bits(batch_p1_count)'(batch_p1_valid && batch_p1_pop);
    end
  end

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FifoDepth+1)-1:0] batch_h_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  nr_fifo #(
      .T    (batch_t),
      .Depth(FifoDepth)
  ) u_batch_h (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(batch_h_push),
      .push_ready(batch_h_ready),
      .push_data (batch_h),
      .pop_valid (batch_h_valid),
      .pop_ready (batch_h_pop),
      .pop_data  (batch_h_head),
      .count     (batch_h_count_unused)
  );

  // Continuations go first, since their grants are already under way
  assign fetch_batch_valid = batch_h_valid || batch_p1_valid;
  assign fetch_batch       = batch_h_valid ? batch_h_head : batch_p1_head;
  assign batch_h_pop       = fetch_batch_ready && batch_h_valid;
  assign batch_p1_pop      = fetch_batch_ready && !batch_h_valid && batch_p1_valid;

  nr_req_fetch #(
      .batch_t(batch_t),
      .wqe_t  (wqe_t)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .batch_valid  (fetch_batch_valid),
      .batch_ready  (fetch_batch_ready),
      .batch        (fetch_batch),
      .rd_req_valid (wqe_rd_req_valid),
      .rd_req_ready (wqe_rd_req_ready),
      .rd_req       (wqe_rd_req),
      .rd_data_valid(wqe_rd_data_valid),
      .rd_data_ready(wqe_rd_data_ready),
      .rd_data      (wqe_rd_data),
      .wqe_valid    (wqe_valid),
      .wqe_ready    (wqe_pop),
      .wqe          (wqe),
      .park_sges    (park_sges),
      .park_release (park_release)
  );

  // ---------------------------------------------------------------------------
  // Record requests and responses
  // ---------------------------------------------------------------------------

  nr_req_rec #(
      .rec_hdr_t      (rec_hdr_t),
      .rec_alloc_rsp_t(rec_alloc_rsp_t),
      .grant_ret_t    (grant_ret_t),
      .batch_t        (batch_t),
      .pend_t         (pend_t),
      .msg_t          (msg_t),
      .sge_job_t      (sge_job_t),
      .FifoDepth      (FifoDepth),
      .PendDepth      (PendDepth)
  ) u_rec (
      .clk                (clk),
      .rst_n              (rst_n),
      .hdr_push           (hdr_push),
      .hdr                (hdr),
      .hdr_count          (hdr_count),
      .job_push           (job_push),
      .job                (job),
      .job_count          (job_count),
      .pend_push          (pend_push),
      .pend               (pend),
      .pend_pop           (pend_pop),
      .ret_p1_push        (ret_p1_push),
      .ret_p1             (ret_p1),
      .ret_p1_count       (ret_p1_count),
      .park_sges          (park_sges),
      .park_drop          (park_drop),
      .park_release       (park_release),
      .rec_alloc_valid    (rec_alloc_valid),
      .rec_alloc_ready    (rec_alloc_ready),
      .rec_alloc          (rec_alloc),
      .sge_wr_valid       (sge_wr_valid),
      .sge_wr_ready       (sge_wr_ready),
      .sge_wr             (sge_wr),
      .rec_alloc_rsp_valid(rec_alloc_rsp_valid),
      .rec_alloc_rsp_ready(rec_alloc_rsp_ready),
      .rec_alloc_rsp      (rec_alloc_rsp),
      .normal_sge_valid   (normal_sge_valid),
      .stage_ready        (stage_ready),
      .normal_sge         (normal_sge),
      .normal_msg_valid   (normal_msg_valid),
      .normal_msg_ready   (normal_msg_ready),
      .normal_commit_valid(normal_commit_valid),
      .normal_commit_ready(normal_commit_ready),
      .normal_commit_drop (normal_commit_drop),
      .normal_msg         (normal_msg),
      .normal_commit_count(normal_commit_count),
      .batch_h_push       (batch_h_push),
      .batch_h_ready      (batch_h_ready),
      .batch_h            (batch_h),
      .clear_granted_h    (clear_granted_h),
      .taken_h            (taken_h),
      .refuse_first_h     (refuse_first_h),
      .slot_h             (slot_h),
      .rsp_slot           (rsp_slot),
      .rsp_run            (rsp_run),
      .refuse_valid       (refuse_valid),
      .refuse_take        (refuse_take),
      .refuse_slot        (refuse_slot),
      .refuse_index       (refuse_index),
      .refuse_psn         (refuse_psn),
      .refuse_status      (refuse_status),
      .grant_ret_valid    (grant_ret_valid),
      .grant_ret_ready    (grant_ret_ready),
      .grant_ret          (grant_ret)
  );

  assign msg_inc = normal_msg_valid;

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  nr_req_lanes #(
      .Cfg         (Cfg),
      .msg_t       (msg_t),
      .rec_rd_req_t(rec_rd_req_t),
      .rec_rd_rsp_t(rec_rd_rsp_t),
      .sent_t      (sent_t),
      .tx_desc_t   (tx_desc_t),
      .EpochW      (EpochW)
  ) u_lanes (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ackreq_period         (csr.ackreq_period),
      .epoch_wr_valid        (epoch_wr_valid),
      .epoch_wr_slot         (epoch_wr_slot),
      .epoch_wr_value        (epoch_wr_value),
      .normal_msg_valid      (normal_msg_valid),
      .normal_msg_ready      (normal_msg_ready),
      .normal_msg            (normal_msg),
      .normal_sge_valid      (normal_sge_valid),
      .stage_ready           (stage_ready),
      .normal_sge            (normal_sge),
      .normal_commit_valid   (normal_commit_valid),
      .normal_commit_ready   (normal_commit_ready),
      .normal_commit_drop    (normal_commit_drop),
      .normal_commit_count   (normal_commit_count),
      .msg_dec               (msg_dec),
      .msg_dec_slot          (msg_dec_slot),
      .error_in_valid        (error_in_valid),
      .error_pop             (error_pop),
      .error_head            (error_head),
      .start_valid           (start_valid),
      .start_slot            (start_slot),
      .start_rec             (start_rec),
      .start_psn             (start_psn),
      .start_pmtu            (start_pmtu),
      .start_pd              (start_pd),
      .start_epoch           (start_epoch),
      .restart_busy          (restart_busy),
      .restart_finish        (restart_finish),
      .restart_finish_ready  (restart_finish_ready),
      .restart_finish_slot   (restart_finish_slot),
      .rec_rd_valid          (rec_rd_valid),
      .rec_rd_ready          (rec_rd_ready),
      .rec_rd                (rec_rd),
      .rec_rd_rsp_valid      (rec_rd_rsp_valid),
      .rec_rd_rsp_ready      (rec_rd_rsp_ready),
      .rec_rd_rsp            (rec_rd_rsp),
      .rec_sge_valid         (rec_sge_valid),
      .rec_sge_ready         (rec_sge_ready),
      .rec_sge               (rec_sge),
      .gather_xlat_req_valid (gather_xlat_req_valid),
      .gather_xlat_req_ready (gather_xlat_req_ready),
      .gather_xlat_req       (gather_xlat_req),
      .gather_xlat_rsp_valid (gather_xlat_rsp_valid),
      .gather_xlat_rsp_ready (gather_xlat_rsp_ready),
      .gather_xlat_rsp       (gather_xlat_rsp),
      .gather_xlat_release   (gather_xlat_release),
      .gather_rd_req_valid   (gather_rd_req_valid),
      .gather_rd_req_ready   (gather_rd_req_ready),
      .gather_rd_req         (gather_rd_req),
      .gather_rd_data_valid  (gather_rd_data_valid),
      .gather_rd_data_ready  (gather_rd_data_ready),
      .gather_rd_data        (gather_rd_data),
      .restart_xlat_req_valid(restart_xlat_req_valid),
      .restart_xlat_req_ready(restart_xlat_req_ready),
      .restart_xlat_req      (restart_xlat_req),
      .restart_xlat_rsp_valid(restart_xlat_rsp_valid),
      .restart_xlat_rsp_ready(restart_xlat_rsp_ready),
      .restart_xlat_rsp      (restart_xlat_rsp),
      .restart_xlat_release  (restart_xlat_release),
      .restart_rd_req_valid  (restart_rd_req_valid),
      .restart_rd_req_ready  (restart_rd_req_ready),
      .restart_rd_req        (restart_rd_req),
      .restart_rd_data_valid (restart_rd_data_valid),
      .restart_rd_data_ready (restart_rd_data_ready),
      .restart_rd_data       (restart_rd_data),
      .sent_valid            (sent_valid),
      .sent_ready            (sent_ready),
      .sent                  (sent),
      .una_valid             (una_valid),
      .una                   (una),
      .tx_req_desc_valid     (tx_req_desc_valid),
      .tx_req_desc_ready     (tx_req_desc_ready),
      .tx_req_desc           (tx_req_desc),
      .tx_req_data_valid     (tx_req_data_valid),
      .tx_req_data_ready     (tx_req_data_ready),
      .tx_req_data           (tx_req_data),
      .tx_req_data_whole     (tx_req_data_whole),
      .tx_rtx_desc_valid     (tx_rtx_desc_valid),
      .tx_rtx_desc_ready     (tx_rtx_desc_ready),
      .tx_rtx_desc           (tx_rtx_desc),
      .tx_rtx_data_valid     (tx_rtx_data_valid),
      .tx_rtx_data_ready     (tx_rtx_data_ready),
      .tx_rtx_data           (tx_rtx_data),
      .tx_rtx_data_whole     (tx_rtx_data_whole)
  );

  // ---------------------------------------------------------------------------
  // Restart read wait
  // ---------------------------------------------------------------------------

  // From a restart taken from nr_rtx to the first read of a walk, nr_dma
  // holds payload reads so that the restart read finds R nearly free. A
  // restart that never reads (a Read request, a dropped walk) would hold them
  // for good, so the wait ends after WaitLimit cycles.
  localparam int unsigned WaitCountW = $clog2(WaitLimit + 1);

  logic                  wait_q;
  logic [WaitCountW-1:0] wait_count_q;
  logic                  restart_read_taken;

  assign restart_read_taken = restart_rd_req_valid && restart_rd_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q       <= 1'b0;
      wait_count_q <= '0;
    end else begin
      if (restart_valid && restart_ready) begin
        wait_q       <= 1'b1;
        wait_count_q <= '0;
      end else if (restart_read_taken || (restart_finish && restart_finish_ready) ||
                   wait_count_q == WaitCountW'(WaitLimit)) begin
        wait_q <= 1'b0;
      end else if (wait_q) begin
        wait_count_q <= wait_count_q + 1'b1;
      end
    end
  end

  assign restart_read_wait = wait_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  restart_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count_q <= WaitCountW'(WaitLimit))
  else $error("nr_req restart read wait past its limit");

  restart_wait_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_valid && restart_ready |=> restart_read_wait)
  else $error("nr_req restart taken without a read wait");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
