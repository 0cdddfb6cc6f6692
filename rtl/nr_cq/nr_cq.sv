// =============================================================================
// nr_cq.sv
// Completion queues, arming and MSI-X requests
// =============================================================================

module nr_cq
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type cq_req_t = nr_cq_req_t,
    parameter type cq_cmd_t = nr_cq_cmd_t,
    parameter type cq_cmd_rsp_t = nr_cq_cmd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // CQ commands and doorbells from nr_cmd
    input  logic        cq_cmd_valid,
    output logic        cq_cmd_ready,
    input  cq_cmd_t     cq_cmd,
    output logic        cq_cmd_rsp_valid,
    output cq_cmd_rsp_t cq_cmd_rsp,

    // Completions from nr_rtx and nr_rsp
    input  logic    [NUM_CQ_SRC-1:0] cq_req_valid,
    output logic    [NUM_CQ_SRC-1:0] cq_req_ready,
    input  cq_req_t [NUM_CQ_SRC-1:0] cq_req,

    // CQE writes
    output logic            cqe_wr_req_valid,
    input  logic            cqe_wr_req_ready,
    output nr_dma_wr_req_t  cqe_wr_req,
    output logic            cqe_wr_data_valid,
    input  logic            cqe_wr_data_ready,
    output nr_dma_wr_data_t cqe_wr_data,
    input  logic            cqe_wr_done_valid,
    input  nr_dma_wr_done_t cqe_wr_done,

    // CQ overrun and CQE write errors to nr_cmd
    output logic       uevent_valid,
    input  logic       uevent_ready,
    output nr_uevent_t uevent,

    // Async event vector from nr_cmd
    input  logic     ev_msix_valid,
    output logic     ev_msix_ready,
    input  nr_msix_t ev_msix,

    // MSI-X port
    output logic             msix_valid,
    input  logic             msix_ready,
    output logic [VEC_W-1:0] msix_vector,

    // Send completions written, failed or dropped, for the flush done event
    output logic            [1:0] sq_done_valid,
    output nr_lqpn_t        [1:0] sq_done_qpn,
    output nr_idx_t         [1:0] sq_done_index,
    output nr_cq_progress_t       cq_progress,

    output logic [CNT_CQ_NUM-1:0][STAT_W-1:0] counters
);

  // ---------------------------------------------------------------------------
  // Types and sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned CqnW = $clog2(Cfg.num_cqs);
  localparam int unsigned MaxLogSize = 15;
  localparam int unsigned OutstandingMax = 1 << TAG_W;
  localparam int unsigned CqeBytes = 64;
  localparam int unsigned WriteQueueDepth = 4;
  localparam int unsigned VectorQueueDepth = 4;

  typedef struct packed {
    logic             valid;
    logic             error;
    logic             armed;
    logic [4:0]       log_size;
    logic [VEC_W-1:0] vector;
    nr_idx_t          pi;
    nr_idx_t          ci;
    nr_addr_t         base;
  } cq_ctx_t;

  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_CMD  = 2'd1,
    OP_CQE  = 2'd2
  } op_e;

  typedef struct packed {
    nr_dma_wr_req_t  req;
    nr_dma_wr_data_t data;
  } cqe_write_t;

  // Counter indexes
  localparam int unsigned CntWritten = 0;
  localparam int unsigned CntOverrun = 1;
  localparam int unsigned CntEvents = 2;
  localparam int unsigned CntDropped = 3;

  // Ports open one cycle after reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------

  // The context RAM has one port, so each operation takes a read cycle and a
  // write cycle. A new operation starts only when no operation is in its
  // write cycle, which also removes any need to forward between two CQEs of
  // one CQ.
  op_e                              stage_op;
  logic                             stage_busy;
  logic                             write_queue_ready;
  logic    [        NUM_CQ_SRC-1:0] source_grant;
  logic    [$clog2(NUM_CQ_SRC)-1:0] source_index;
  logic                             start_cmd;
  logic                             start_cqe;
  cq_cmd_t                          stage_cmd;
  cq_req_t                          stage_req;
  logic                             overrun_pending;
  logic                             event_room;
  logic                             error_hold;
  logic                             error_taken;

  nr_rr_arb #(
      .Width(NUM_CQ_SRC)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (cq_req_valid),
      .advance    (start_cqe),
      .grant      (source_grant),
      .grant_index(source_index)
  );

  assign start_cmd = live_q && cq_cmd_valid && !stage_busy;
  assign start_cqe = live_q && !cq_cmd_valid && !stage_busy && (|cq_req_valid) && write_queue_ready
      && !overrun_pending && event_room && !error_hold;
  assign cq_cmd_ready = live_q && !stage_busy;
  assign cq_req_ready = start_cqe ? source_grant : '0;

  logic stage_sq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_op  <= OP_NONE;
      stage_cmd <= '0;
      stage_req <= '0;
      stage_sq  <= 1'b0;
    end else begin
      if (start_cmd) begin
        stage_op  <= OP_CMD;
        stage_cmd <= cq_cmd;
      end else if (start_cqe) begin
        stage_op  <= OP_CQE;
        stage_req <= cq_req[source_index];
        stage_sq  <= 32'(source_index) == CQ_SRC_RTX;
      end else begin
        stage_op <= OP_NONE;
      end
    end
  end

  assign stage_busy = (stage_op != OP_NONE);

  // ---------------------------------------------------------------------------
  // Context RAM
  // ---------------------------------------------------------------------------

  logic               ram_en;
  logic               ram_we;
  logic    [CqnW-1:0] ram_addr;
  cq_ctx_t            ram_wdata;
  cq_ctx_t            ram_rdata;
  logic    [CqnW-1:0] start_cqn;
  logic    [CqnW-1:0] stage_cqn;
  logic               stage_cqn_ok;

  assign start_cqn = start_cmd ? cq_cmd.cqn[CqnW-1:0] : cq_req[source_index].cqn[CqnW-1:0];
  assign stage_cqn = (stage_op == OP_CMD) ? stage_cmd.cqn[CqnW-1:0] : stage_req.cqn[CqnW-1:0];
  assign stage_cqn_ok = (stage_op == OP_CMD) ? (stage_cmd.cqn < 16'(Cfg.num_cqs))
      : (stage_req.cqn < 16'(Cfg.num_cqs));

  nr_ram_sp #(
      .Depth(Cfg.num_cqs),
      .Width($bits(cq_ctx_t))
  ) u_ctx_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Valid bits live in flops so that a context never read since reset is
  // recognised without relying on RAM contents.
  logic [Cfg.num_cqs-1:0] cq_valid;
  logic                   stage_valid;

  assign stage_valid = stage_cqn_ok && cq_valid[stage_cqn];

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------

  cq_ctx_t        current;
  cq_ctx_t        updated;
  logic           write_back;
  nr_idx_t        size;
  nr_idx_t        fill;
  logic           cq_full;
  logic           cqe_accept;
  logic           cqe_event;
  logic           cmd_rsp_fire;
  nr_cmd_status_e cmd_status;
  nr_cqe_t        cqe_out;
  logic           raise_overrun;

  // A ring is aligned to its own size, so a CQE address is a bitwise OR and
  // the RAM read leaves no room for a 64-bit add in the same cycle.
  logic           base_aligned;
  nr_addr_t       ring_mask;

  assign ring_mask    = (nr_addr_t'(CqeBytes) << stage_cmd.log_size) - 1'b1;
  assign base_aligned = (stage_cmd.base & ring_mask) == '0;

  assign current = ram_rdata;
  assign size = nr_idx_t'(1) << current.log_size;
  assign fill = current.pi - current.ci;
  assign cq_full = (fill == size);

  always_comb begin
    updated       = current;
    write_back    = 1'b0;
    cqe_accept    = 1'b0;
    cqe_event     = 1'b0;
    cmd_rsp_fire  = 1'b0;
    cmd_status    = CMD_OK;
    raise_overrun = 1'b0;

    unique case (stage_op)
      OP_CMD: begin
        unique case (stage_cmd.op)
          CQCMD_CREATE: begin
            cmd_rsp_fire = 1'b1;
            if (!stage_cqn_ok || stage_cmd.log_size > 5'(MaxLogSize) || !base_aligned) begin
              cmd_status = CMD_BAD_PARAM;
            end else if (stage_valid) begin
              cmd_status = CMD_BAD_RESOURCE;
            end else begin
              updated.valid    = 1'b1;
              updated.error    = 1'b0;
              updated.armed    = 1'b0;
              updated.log_size = stage_cmd.log_size;
              updated.vector   = stage_cmd.vector;
              updated.pi       = '0;
              updated.ci       = '0;
              updated.base     = stage_cmd.base;
              write_back       = 1'b1;
            end
          end
          CQCMD_DESTROY: begin
            cmd_rsp_fire = 1'b1;
            if (!stage_cqn_ok) begin
              cmd_status = CMD_BAD_PARAM;
            end else if (!stage_valid) begin
              cmd_status = CMD_BAD_RESOURCE;
            end else begin
              updated.valid = 1'b0;
              write_back    = 1'b1;
            end
          end
          CQCMD_DOORBELL: begin
            if (stage_valid) begin
              updated.ci    = stage_cmd.ci;
              updated.armed = current.armed || stage_cmd.arm;
              write_back    = 1'b1;
            end
          end
          CQCMD_QUERY: begin
            cmd_rsp_fire = 1'b1;
            if (!stage_cqn_ok) begin
              cmd_status = CMD_BAD_PARAM;
            end else if (!stage_valid) begin
              cmd_status = CMD_BAD_RESOURCE;
            end
          end
          default: begin
            cmd_rsp_fire = 1'b1;
            cmd_status   = CMD_BAD_OPCODE;
          end
        endcase
      end
      OP_CQE: begin
        if (stage_valid && !current.error) begin
          if (cq_full) begin
            updated.error = 1'b1;
            raise_overrun = 1'b1;
            write_back    = 1'b1;
          end else begin
            cqe_accept    = 1'b1;
            updated.pi    = current.pi + 1'b1;
            updated.armed = 1'b0;
            cqe_event     = current.armed;
            write_back    = 1'b1;
          end
        end
      end
      default: ;
    endcase
  end

  // The owner bit is 1 on the first pass through the ring
  always_comb begin
    cqe_out = stage_req.cqe;
    cqe_out.flags[CQE_FLAG_OWNER] = !current.pi[current.log_size[3:0]];
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = start_cqn;
    ram_wdata = updated;
    if (stage_op != OP_NONE) begin
      ram_en   = write_back;
      ram_we   = 1'b1;
      ram_addr = stage_cqn;
    end else if (start_cmd || start_cqe) begin
      ram_en = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_valid <= '0;
    end else if (stage_op == OP_CMD && write_back) begin
      unique case (stage_cmd.op)
        CQCMD_CREATE:  cq_valid[stage_cqn] <= 1'b1;
        CQCMD_DESTROY: cq_valid[stage_cqn] <= 1'b0;
        default:       ;
      endcase
    end
  end

  assign cq_cmd_rsp_valid  = cmd_rsp_fire;
  assign cq_cmd_rsp.cqn    = stage_cmd.cqn;
  assign cq_cmd_rsp.status = cmd_status;

  // ---------------------------------------------------------------------------
  // Overrun event
  // ---------------------------------------------------------------------------

  nr_uevent_t overrun_event;
  logic       error_shown_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overrun_pending <= 1'b0;
      overrun_event   <= '0;
    end else if (raise_overrun) begin
      overrun_pending    <= 1'b1;
      overrun_event      <= '0;
      overrun_event.kind <= UEV_CQ_OVERRUN;
      overrun_event.cqn  <= stage_req.cqn;
    end else if (uevent_ready && !error_shown_q) begin
      overrun_pending <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // CQE writes
  // ---------------------------------------------------------------------------

  logic                                       write_push;
  logic                                       write_push_ready;
  cqe_write_t                                 write_in;
  logic                                       write_out_valid;
  cqe_write_t                                 write_out;
  logic                                       write_pop;
  logic                                       data_sent;
  logic                                       req_sent;
  nr_tag_t                                    next_tag;
  logic       [ $clog2(OutstandingMax+1)-1:0] outstanding;
  logic       [$clog2(WriteQueueDepth+1)-1:0] write_count;

  assign write_queue_ready = (write_count < ($bits(
      write_count
  ))'(WriteQueueDepth - 1)) && (outstanding < ($bits(
      outstanding
  ))'(OutstandingMax - WriteQueueDepth));

  nr_idx_t ring_index;

  assign ring_index = current.pi & (size - 1'b1);

  always_comb begin
    write_in              = '0;
    write_in.req.addr     = current.base | (ADDR_W'(ring_index) << 6);
    write_in.req.len      = PLEN_W'(CqeBytes);
    write_in.req.from_rxb = 1'b0;
    write_in.req.tag      = next_tag;
    write_in.data.data    = nr_data_t'(cqe_out);
    write_in.data.keep    = '1;
    write_in.data.last    = 1'b1;
  end

  assign write_push = cqe_accept;

  nr_fifo #(
      .T    (cqe_write_t),
      .Depth(WriteQueueDepth)
  ) u_write_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write_push),
      .push_ready(write_push_ready),
      .push_data (write_in),
      .pop_valid (write_out_valid),
      .pop_ready (write_pop),
      .pop_data  (write_out),
      .count     (write_count)
  );

  // Request and data leave independently; the entry retires when both went
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_sent  <= 1'b0;
      data_sent <= 1'b0;
    end else if (write_pop) begin
      req_sent  <= 1'b0;
      data_sent <= 1'b0;
    end else begin
      if (cqe_wr_req_valid && cqe_wr_req_ready) req_sent <= 1'b1;
      if (cqe_wr_data_valid && cqe_wr_data_ready) data_sent <= 1'b1;
    end
  end

  assign cqe_wr_req_valid = write_out_valid && !req_sent;
  assign cqe_wr_req = write_out.req;
  assign cqe_wr_data_valid = write_out_valid && !data_sent;
  assign cqe_wr_data = write_out.data;
  assign write_pop = write_out_valid
      && (req_sent || cqe_wr_req_ready)
      && (data_sent || cqe_wr_data_ready);

  // ---------------------------------------------------------------------------
  // Events after the write response
  // ---------------------------------------------------------------------------

  // Each outstanding CQE write has a tag. An armed CQ's vector is parked on
  // the tag and requested when that write's response returns.
  logic [            OutstandingMax-1:0]            event_pending;
  logic [            OutstandingMax-1:0][VEC_W-1:0] event_vector;
  logic                                             vector_push;
  logic [                     VEC_W-1:0]            vector_in;
  logic                                             vector_out_valid;
  logic [                     VEC_W-1:0]            vector_out;
  logic                                             vector_pop;
  logic                                             vector_ready;
  logic [$clog2(VectorQueueDepth+1)-1:0]            vector_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tag      <= '0;
      outstanding   <= '0;
      event_pending <= '0;
      event_vector  <= '0;
    end else begin
      if (cqe_accept) begin
        next_tag <= next_tag + 1'b1;
        event_pending[next_tag] <= cqe_event;
        event_vector[next_tag] <= current.vector;
      end
      if (cqe_wr_done_valid) begin
        event_pending[cqe_wr_done.tag] <= 1'b0;
      end
      outstanding <= outstanding + ($bits(
          outstanding
      ))'(cqe_accept) - ($bits(
          outstanding
      ))'(cqe_wr_done_valid && !cqe_wr_done.error) - ($bits(
          outstanding
      ))'(error_taken);
    end
  end

  // Events still owed (parked, queued or at the port) never exceed the
  // vector queue, so a write response always finds room.
  logic                                  msix_busy;
  logic [                     VEC_W-1:0] msix_held;
  logic                                  msix_from_cq;
  logic [$clog2(VectorQueueDepth+1)-1:0] events_owed;
  logic                                  event_sent;

  assign event_sent = msix_valid && msix_ready && msix_from_cq;
  assign event_room = events_owed < ($bits(events_owed))'(VectorQueueDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_owed <= '0;
    end else begin
      events_owed <= events_owed + ($bits(events_owed))'(cqe_accept && cqe_event) -
          ($bits(events_owed))'(event_sent);
    end
  end

  assign vector_push = cqe_wr_done_valid && event_pending[cqe_wr_done.tag];
  assign vector_in   = event_vector[cqe_wr_done.tag];

  // ---------------------------------------------------------------------------
  // Send completions done
  // ---------------------------------------------------------------------------

  // A send CQE is reported one cycle after its write response returns, or at
  // once when it is dropped, so that a flush done event can follow it
  logic [OutstandingMax-1:0] tag_sq_q;
  logic                      done_sq_q;
  logic [  LQPN_W+IDX_W-1:0] done_key;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_sq_q  <= '0;
      done_sq_q <= 1'b0;
    end else begin
      if (cqe_accept) begin
        tag_sq_q[next_tag] <= stage_sq;
      end
      done_sq_q <= cqe_wr_done_valid && tag_sq_q[cqe_wr_done.tag];
    end
  end

  nr_ram_1r1w #(
      .Depth(OutstandingMax),
      .Width(LQPN_W + IDX_W)
  ) u_tag_wqe (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (cqe_accept),
      .waddr(next_tag),
      .wdata({stage_req.cqe.qpn[LQPN_W-1:0], stage_req.cqe.wqe_index}),
      .re   (cqe_wr_done_valid),
      .raddr(cqe_wr_done.tag),
      .rdata(done_key)
  );

  assign sq_done_valid[0] = done_sq_q;
  assign sq_done_qpn[0]   = done_key[IDX_W+:LQPN_W];
  assign sq_done_index[0] = done_key[IDX_W-1:0];
  assign sq_done_valid[1] = stage_op == OP_CQE && stage_sq && !cqe_accept;
  assign sq_done_qpn[1]   = stage_req.cqe.qpn[LQPN_W-1:0];
  assign sq_done_index[1] = stage_req.cqe.wqe_index;

  // Write progress for the flush done hold. A completion taken from nr_rtx
  // in cycle t has its tag, or has been dropped, by cycle t + 2, and write
  // responses return in tag order.
  logic    rtx_idle_q;
  logic    rtx_taken_q;
  nr_tag_t answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtx_idle_q  <= 1'b1;
      rtx_taken_q <= 1'b0;
      answered_q  <= '0;
    end else begin
      rtx_idle_q  <= !cq_req_valid[CQ_SRC_RTX];
      rtx_taken_q <= cq_req_valid[CQ_SRC_RTX] && cq_req_ready[CQ_SRC_RTX];
      if (cqe_wr_done_valid) answered_q <= answered_q + 1'b1;
    end
  end

  assign cq_progress.rtx_idle  = rtx_idle_q;
  assign cq_progress.rtx_taken = rtx_taken_q;
  assign cq_progress.issued    = next_tag;
  assign cq_progress.answered  = answered_q;

  nr_fifo #(
      .T    (logic [VEC_W-1:0]),
      .Depth(VectorQueueDepth)
  ) u_vector_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(vector_push),
      .push_ready(vector_ready),
      .push_data (vector_in),
      .pop_valid (vector_out_valid),
      .pop_ready (vector_pop),
      .pop_data  (vector_out),
      .count     (vector_count)
  );

  // ---------------------------------------------------------------------------
  // CQE write errors
  // ---------------------------------------------------------------------------

  // A failed CQE write keeps its tag, and stays counted as outstanding, until
  // its CQ error event has been taken, so a bit per tag never overflows. The
  // CQN of each tag sits in a small RAM read when the event is formed.
  logic       [OutstandingMax-1:0] error_tags_q;
  logic       [         TAG_W-1:0] error_tag;
  logic                            error_pick;
  logic                            error_read_q;
  logic       [         TAG_W-1:0] error_tag_q;
  logic       [          CqnW-1:0] error_cqn;
  logic                            error_ready_q;
  nr_uevent_t                      error_event_q;
  logic                            write_failed;

  assign write_failed = cqe_wr_done_valid && cqe_wr_done.error;

  always_comb begin
    error_tag = '0;
    for (int tag = OutstandingMax - 1; tag >= 0; tag--) begin
      if (error_tags_q[tag]) error_tag = TAG_W'(tag);
    end
  end

  nr_ram_1r1w #(
      .Depth(OutstandingMax),
      .Width(CqnW)
  ) u_tag_cqn (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (cqe_accept),
      .waddr(next_tag),
      .wdata(stage_cqn),
      .re   (error_pick),
      .raddr(error_tag),
      .rdata(error_cqn)
  );

  // One error is formed at a time. Its event is shown only once no overrun
  // is pending or on its way, and CQEs stop starting while it is formed, so
  // the event at the port never changes before it is taken.
  assign error_pick  = (error_tags_q != '0) && !error_read_q && !error_ready_q;
  assign error_hold  = error_pick || error_read_q || error_ready_q;
  assign error_taken = error_shown_q && uevent_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_tags_q  <= '0;
      error_read_q  <= 1'b0;
      error_tag_q   <= '0;
      error_ready_q <= 1'b0;
      error_shown_q <= 1'b0;
      error_event_q <= '0;
    end else begin
      if (write_failed) error_tags_q[cqe_wr_done.tag] <= 1'b1;
      if (error_taken) error_tags_q[error_tag_q] <= 1'b0;
      error_read_q <= error_pick;
      if (error_pick) error_tag_q <= error_tag;
      if (error_read_q) begin
        error_ready_q      <= 1'b1;
        error_event_q      <= '0;
        error_event_q.kind <= UEV_CQE_WR_ERR;
        error_event_q.cqn  <= 16'(error_cqn);
      end else if (error_taken) begin
        error_ready_q <= 1'b0;
      end
      if (error_taken) begin
        error_shown_q <= 1'b0;
      end else if (error_ready_q && !overrun_pending && !raise_overrun && stage_op != OP_CQE) begin
        error_shown_q <= 1'b1;
      end
    end
  end

  assign uevent_valid  = overrun_pending || error_shown_q;
  assign uevent        = error_shown_q ? error_event_q : overrun_event;

  // ---------------------------------------------------------------------------
  // MSI-X arbitration
  // ---------------------------------------------------------------------------

  // Async events first, then CQ vectors. The request is held in a register
  // until the fabric takes it.

  assign ev_msix_ready = live_q && !msix_busy;
  assign vector_pop    = !msix_busy && !ev_msix_valid && vector_out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_busy    <= 1'b0;
      msix_held    <= '0;
      msix_from_cq <= 1'b0;
    end else if (msix_busy) begin
      if (msix_ready) msix_busy <= 1'b0;
    end else if (ev_msix_valid) begin
      msix_busy    <= 1'b1;
      msix_held    <= ev_msix.vector;
      msix_from_cq <= 1'b0;
    end else if (vector_out_valid) begin
      msix_busy    <= 1'b1;
      msix_held    <= vector_out;
      msix_from_cq <= 1'b1;
    end
  end

  // The request is gated by the reset level so that it is low in reset even
  // before the first clock edge
  assign msix_valid  = rst_n && msix_busy;
  assign msix_vector = msix_held;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      if (cqe_accept) counters[CntWritten] <= counters[CntWritten] + 1'b1;
      if (raise_overrun) counters[CntOverrun] <= counters[CntOverrun] + 1'b1;
      if (msix_valid && msix_ready) counters[CntEvents] <= counters[CntEvents] + 1'b1;
      if (stage_op == OP_CQE && !cqe_accept) begin
        counters[CntDropped] <= counters[CntDropped] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset is asynchronous; the properties below are sampled on clk only.
  // verilator lint_off SYNCASYNCNET

  a_wr_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cqe_wr_req_valid && !cqe_wr_req_ready |=> cqe_wr_req_valid && $stable(
      cqe_wr_req
  ));

  a_wr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cqe_wr_data_valid && !cqe_wr_data_ready |=> cqe_wr_data_valid && $stable(
      cqe_wr_data
  ));

  // The flush done hold counts responses, so they must follow the tags
  a_answer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    cqe_wr_done_valid |-> cqe_wr_done.tag == answered_q);

  a_msix_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    msix_valid && !msix_ready |=> msix_valid && $stable(
      msix_vector
  ));

  a_uevent_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    uevent_valid && !uevent_ready |=> uevent_valid && $stable(
      uevent
  ));

  // Space for a CQE write is checked before the operation starts
  a_write_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_push_ready);

  a_vector_count :
  assert property (@(posedge clk) disable iff (!rst_n) vector_count <= ($bits(
      vector_count
  ))'(events_owed));

  // A vector is lost only if four events wait on the MSI-X port at once
  a_vector_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) vector_push |-> vector_ready);

  a_done_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_wr_done_valid |-> outstanding != 0);

  // A tag is not reused while its write error is waiting for its event
  a_error_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) cqe_accept |-> !error_tags_q[next_tag]);

  a_error_event_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    error_shown_q && !uevent_ready |=> error_shown_q && !overrun_pending);

  // A reset already low when simulation starts gives the flops no edge, so
  // the internal handshakes are checked from the second edge of reset
  // This flag watches the reset itself, so it starts from a declared value
  /* verilator lint_off PROCASSINIT */
  bit reset_seen_q = 1'b0;

  always @(posedge clk) reset_seen_q <= !rst_n;
  /* verilator lint_on PROCASSINIT */

  no_msix_in_reset :
  assert property (@(posedge clk) !rst_n |-> !msix_valid)
  else $error("nr_cq MSI-X request in reset");

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !cq_cmd_ready && !ev_msix_ready
    && (cq_req_ready == '0) && !uevent_valid && !cqe_wr_req_valid)
  else $error("nr_cq port active in reset");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(start_cmd && start_cqe));

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
