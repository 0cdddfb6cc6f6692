// =============================================================================
// nr_cmd.sv
// Register file, command queue and QP state machine
// =============================================================================

module nr_cmd
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type ctx_cmd_rsp_t = nr_ctx_cmd_rsp_t,
    parameter type cq_cmd_t = nr_cq_cmd_t,
    parameter type cq_cmd_rsp_t = nr_cq_cmd_rsp_t,
    parameter type mr_cmd_t = nr_mr_cmd_t,
    parameter type mr_done_t = nr_mr_done_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave. Protection bits are ignored, the low address bits
    // select no byte and writes are always whole words.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [           2:0] s_axil_awprot,
    input  logic                  s_axil_awvalid,
    output logic                  s_axil_awready,
    input  logic [          31:0] s_axil_wdata,
    input  logic [           3:0] s_axil_wstrb,
    input  logic                  s_axil_wvalid,
    output logic                  s_axil_wready,
    output logic [           1:0] s_axil_bresp,
    output logic                  s_axil_bvalid,
    input  logic                  s_axil_bready,
    input  logic [REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [           2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  s_axil_arvalid,
    output logic                  s_axil_arready,
    output logic [          31:0] s_axil_rdata,
    output logic [           1:0] s_axil_rresp,
    output logic                  s_axil_rvalid,
    input  logic                  s_axil_rready,

    // Registers and tables seen by the units
    output nr_csr_t                                   csr,
    output logic                                      tbl_wr_valid,
    output nr_tbl_wr_t                                tbl_wr,
    input  logic       [NUM_COUNTERS-1:0][STAT_W-1:0] counters,

    // SQ doorbells to nr_sched
    output logic      sq_db_valid,
    input  logic      sq_db_ready,
    output nr_sq_db_t sq_db,

    // RQ doorbells to nr_ctx
    output logic      rq_db_valid,
    input  logic      rq_db_ready,
    output nr_sq_db_t rq_db,

    // Context commands to nr_ctx
    output logic         ctx_cmd_valid,
    input  logic         ctx_cmd_ready,
    output ctx_cmd_req_t ctx_cmd,
    input  logic         ctx_cmd_rsp_valid,
    input  ctx_cmd_rsp_t ctx_cmd_rsp,

    // CQ commands and doorbells to nr_cq
    output logic        cq_cmd_valid,
    input  logic        cq_cmd_ready,
    output cq_cmd_t     cq_cmd,
    input  logic        cq_cmd_rsp_valid,
    input  cq_cmd_rsp_t cq_cmd_rsp,

    // Key table commands to nr_mpt
    output logic     mr_cmd_valid,
    input  logic     mr_cmd_ready,
    output mr_cmd_t  mr_cmd,
    input  logic     mr_done_valid,
    input  mr_done_t mr_done,

    // Host image reads (alternate path) and writes (Read/Atomic ring reset)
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
    input  nr_dma_wr_done_t dma_wr_done,

    // Unit events
    input  logic       [NUM_UEV_SRC-1:0] uevent_valid,
    output logic       [NUM_UEV_SRC-1:0] uevent_ready,
    input  nr_uevent_t [NUM_UEV_SRC-1:0] uevent,

    // Send completions done in nr_cq, and its write progress
    input logic            [1:0] sq_done_valid,
    input nr_lqpn_t        [1:0] sq_done_qpn,
    input nr_idx_t         [1:0] sq_done_index,
    input nr_cq_progress_t       cq_progress,

    // Async event vector to nr_cq
    output logic     ev_msix_valid,
    input  logic     ev_msix_ready,
    output nr_msix_t ev_msix
);

  // ---------------------------------------------------------------------------
  // Types and sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned JobWords = 25;
  localparam int unsigned CmdDepth = Cfg.cmd_depth;
  localparam int unsigned CmdPtrW = $clog2(CmdDepth);
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam logic [31:0] IdValue = 32'h4e52_0001;
  localparam int unsigned CntEventDrop = 52;

  typedef struct packed {
    logic [JobWords-1:0][31:0] words;
    logic [7:0]                token;
    logic [7:0]                opcode;
  } cmd_entry_t;

  typedef struct packed {
    nr_event_e   kind;
    logic [23:0] id;
  } event_t;

  // Ports open one cycle after reset. The port handshakes are also gated
  // by the reset level, so they are quiet in reset even before the first
  // clock edge.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Register write channel
  // ---------------------------------------------------------------------------

  // Address and data are taken independently and the write is performed
  // once both are held and the previous response has been taken.
  logic                  aw_held_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic                  w_held_q;
  logic [          31:0] w_data_q;
  logic                  bvalid_q;
  logic                  write_ready;
  logic                  write_go;

  assign s_axil_awready = rst_n && live_q && !aw_held_q;
  assign s_axil_wready  = rst_n && live_q && !w_held_q;
  assign s_axil_bvalid  = rst_n && bvalid_q;
  assign s_axil_bresp   = 2'b00;
  assign write_go       = aw_held_q && w_held_q && !bvalid_q && write_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q  <= 1'b0;
      w_data_q  <= '0;
      bvalid_q  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
      end else if (write_go) begin
        aw_held_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
      end else if (write_go) begin
        w_held_q <= 1'b0;
      end
      if (write_go) begin
        bvalid_q <= 1'b1;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------

  logic wr_mailbox;
  logic wr_submit;
  logic wr_sq_db;
  logic wr_rq_db;
  logic wr_cq_db;
  logic wr_table;

  assign wr_mailbox = (aw_addr_q[REG_ADDR_W-1:7] == REG_MAILBOX[REG_ADDR_W-1:7]);
  assign wr_submit = (aw_addr_q == REG_CMD_SUBMIT);
  assign wr_sq_db = (aw_addr_q == REG_SQ_DOORBELL);
  assign wr_rq_db = (aw_addr_q == REG_RQ_DOORBELL);
  assign wr_cq_db = (aw_addr_q == REG_CQ_DOORBELL);
  assign wr_table   = (aw_addr_q[REG_ADDR_W-1:9] == REG_GID_TABLE[REG_ADDR_W-1:9])
      || (aw_addr_q[REG_ADDR_W-1:6] == REG_PKEY_TABLE[REG_ADDR_W-1:6])
      || (aw_addr_q[REG_ADDR_W-1:7] == REG_ACK_TIMER_TABLE[REG_ADDR_W-1:7])
      || (aw_addr_q[REG_ADDR_W-1:7] == REG_RNR_TIMER_TABLE[REG_ADDR_W-1:7])
      || (aw_addr_q[REG_ADDR_W-1:6] == REG_SL_QUANTUM[REG_ADDR_W-1:6])
      || (aw_addr_q[REG_ADDR_W-1:8] == REG_RATE_TABLE[REG_ADDR_W-1:8]);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic [             31:0]       ctrl_q;
  logic                           overflow_q;
  logic [             31:0]       ctx_base_lo_q;
  logic [             31:0]       ctx_base_hi_q;
  logic [             15:0]       ackreq_period_q;
  logic [             31:0]       ack_tick_q;
  logic [             31:0]       rnr_tick_q;
  logic [             31:0]       pace_tick_q;
  logic [             31:0]       mac_lo_q;
  logic [             15:0]       mac_hi_q;
  logic [        VEC_W-1:0]       event_vector_q;
  logic [MAILBOX_WORDS-1:0][31:0] mailbox_q;
  logic                           cmd_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q          <= '0;
      overflow_q      <= 1'b0;
      ctx_base_lo_q   <= '0;
      ctx_base_hi_q   <= '0;
      ackreq_period_q <= '0;
      ack_tick_q      <= '0;
      rnr_tick_q      <= '0;
      pace_tick_q     <= '0;
      mac_lo_q        <= '0;
      mac_hi_q        <= '0;
      event_vector_q  <= '0;
      mailbox_q       <= '0;
    end else if (write_go) begin
      unique case (aw_addr_q)
        REG_CTRL:          ctrl_q <= w_data_q;
        REG_STATUS:        if (w_data_q[0]) overflow_q <= 1'b0;
        REG_CTX_BASE_LO:   ctx_base_lo_q <= w_data_q;
        REG_CTX_BASE_HI:   ctx_base_hi_q <= w_data_q;
        REG_ACKREQ_PERIOD: ackreq_period_q <= w_data_q[15:0];
        REG_ACK_TICK:      ack_tick_q <= w_data_q;
        REG_RNR_TICK:      rnr_tick_q <= w_data_q;
        REG_PACE_TICK:     pace_tick_q <= w_data_q;
        REG_LOCAL_MAC_LO:  mac_lo_q <= w_data_q;
        REG_LOCAL_MAC_HI:  mac_hi_q <= w_data_q[15:0];
        REG_EVENT_VECTOR:  event_vector_q <= w_data_q[VEC_W-1:0];
        REG_CMD_SUBMIT:    if (cmd_full) overflow_q <= 1'b1;
        default: begin
          if (wr_mailbox) mailbox_q[aw_addr_q[6:2]] <= w_data_q;
        end
      endcase
    end
  end

  always_comb begin
    csr               = '0;
    csr.ctx_base      = {ctx_base_hi_q, ctx_base_lo_q};
    csr.ackreq_period = ackreq_period_q;
    csr.ack_tick      = ack_tick_q;
    csr.rnr_tick      = rnr_tick_q;
    csr.pace_tick     = pace_tick_q;
    csr.local_mac     = {mac_hi_q, mac_lo_q};
  end

  // Table broadcast, one cycle per write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wr_valid <= 1'b0;
      tbl_wr       <= '0;
    end else begin
      tbl_wr_valid <= write_go && wr_table;
      if (write_go && wr_table) begin
        tbl_wr.addr <= aw_addr_q;
        tbl_wr.data <= w_data_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command queue
  // ---------------------------------------------------------------------------

  logic       [  CmdPtrW-1:0] cmd_wr_ptr_q;
  logic       [  CmdPtrW-1:0] cmd_rd_ptr_q;
  logic       [CmdCountW-1:0] cmd_count_q;
  logic                       cmd_push;
  logic                       cmd_take;
  cmd_entry_t                 cmd_in;
  cmd_entry_t                 cmd_out;
  logic                       result_room;

  assign cmd_full = (cmd_count_q == CmdCountW'(CmdDepth));
  assign cmd_push = write_go && wr_submit && !cmd_full;

  always_comb begin
    cmd_in        = '0;
    cmd_in.words  = mailbox_q[JobWords-1:0];
    cmd_in.token  = w_data_q[15:8];
    cmd_in.opcode = w_data_q[7:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_wr_ptr_q <= '0;
      cmd_rd_ptr_q <= '0;
      cmd_count_q  <= '0;
    end else begin
      if (cmd_push) begin
        cmd_wr_ptr_q <= (cmd_wr_ptr_q == CmdPtrW'(CmdDepth - 1)) ? '0 : cmd_wr_ptr_q + 1'b1;
      end
      if (cmd_take) begin
        cmd_rd_ptr_q <= (cmd_rd_ptr_q == CmdPtrW'(CmdDepth - 1)) ? '0 : cmd_rd_ptr_q + 1'b1;
      end
      cmd_count_q <= cmd_count_q + CmdCountW'(cmd_push) - CmdCountW'(cmd_take);
    end
  end

  nr_ram_1r1w #(
      .Depth(CmdDepth),
      .Width($bits(cmd_entry_t))
  ) u_cmd_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (cmd_push),
      .waddr(cmd_wr_ptr_q),
      .wdata(cmd_in),
      .re   (cmd_take),
      .raddr(cmd_rd_ptr_q),
      .rdata(cmd_out)
  );

  // ---------------------------------------------------------------------------
  // Doorbells and the CQ command port
  // ---------------------------------------------------------------------------

  logic    exec_cq_valid;
  logic    exec_cq_ready;
  cq_cmd_t exec_cq;

  nr_cmd_doorbell #(
      .cq_cmd_t(cq_cmd_t)
  ) u_doorbell (
      .clk          (clk),
      .rst_n        (rst_n),
      .write        (write_go),
      .write_sq     (wr_sq_db),
      .write_rq     (wr_rq_db),
      .write_cq     (wr_cq_db),
      .write_data   (w_data_q),
      .write_ready  (write_ready),
      .sq_db_valid  (sq_db_valid),
      .sq_db_ready  (sq_db_ready),
      .sq_db        (sq_db),
      .rq_db_valid  (rq_db_valid),
      .rq_db_ready  (rq_db_ready),
      .rq_db        (rq_db),
      .exec_cq_valid(exec_cq_valid),
      .exec_cq_ready(exec_cq_ready),
      .exec_cq      (exec_cq),
      .cq_cmd_valid (cq_cmd_valid),
      .cq_cmd_ready (cq_cmd_ready),
      .cq_cmd       (cq_cmd)
  );

  // ---------------------------------------------------------------------------
  // Unit events
  // ---------------------------------------------------------------------------

  logic        uev_requeue;
  nr_uevent_t  uev_requeue_data;
  logic        uev_valid;
  logic        uev_take;
  nr_uevent_t  uev_head;
  logic        direct_valid;
  logic        direct_ready;
  nr_event_e   direct_type;
  logic [23:0] direct_id;
  logic        flush_arm_ready;
  logic        flush_arm_valid;
  nr_lqpn_t    flush_arm_qpn;
  nr_idx_t     flush_arm_last;
  logic        flush_arm_unfetched;
  logic        flush_drop_valid;
  nr_lqpn_t    flush_drop_qpn;

  nr_cmd_uevent #(
      .Cfg(Cfg)
  ) u_uevent (
      .clk         (clk),
      .rst_n       (rst_n),
      .uevent_valid(uevent_valid),
      .uevent_ready(uevent_ready),
      .uevent      (uevent),
      .job_valid   (uev_valid),
      .job_take    (uev_take),
      .job         (uev_head),
      .requeue     (uev_requeue),
      .requeue_data(uev_requeue_data),
      .flush_arm_ready (flush_arm_ready),
      .flush_arm_valid (flush_arm_valid),
      .flush_arm_qpn   (flush_arm_qpn),
      .flush_arm_last  (flush_arm_last),
      .flush_arm_unfetched(flush_arm_unfetched),
      .flush_drop_valid(flush_drop_valid),
      .flush_drop_qpn  (flush_drop_qpn),
      .sq_done_valid   (sq_done_valid),
      .sq_done_qpn     (sq_done_qpn),
      .sq_done_index   (sq_done_index),
      .cq_progress     (cq_progress),
      .direct_valid(direct_valid),
      .direct_ready(direct_ready),
      .direct_type (direct_type),
      .direct_id   (direct_id)
  );

  // ---------------------------------------------------------------------------
  // Executor
  // ---------------------------------------------------------------------------

  logic             result_valid;
  logic      [23:0] result;
  logic             exec_event_valid;
  nr_event_e        exec_event_type;
  logic      [23:0] exec_event_id;
  nr_qpc_t          query_data;

  nr_cmd_exec #(
      .Cfg          (Cfg),
      .ctx_cmd_req_t(ctx_cmd_req_t),
      .ctx_cmd_rsp_t(ctx_cmd_rsp_t),
      .cq_cmd_t     (cq_cmd_t),
      .cq_cmd_rsp_t (cq_cmd_rsp_t),
      .mr_cmd_t     (mr_cmd_t),
      .mr_done_t    (mr_done_t),
      .JobWords     (JobWords)
  ) u_exec (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_base         (csr.ctx_base),
      .sw_valid         ((cmd_count_q != '0) && result_room),
      .sw_take          (cmd_take),
      .sw_opcode        (cmd_out.opcode),
      .sw_token         (cmd_out.token),
      .sw_words         (cmd_out.words),
      .uev_valid        (uev_valid),
      .uev_take         (uev_take),
      .uev              (uev_head),
      .uev_requeue      (uev_requeue),
      .uev_requeue_data (uev_requeue_data),
      .result_valid     (result_valid),
      .result           (result),
      .event_valid      (exec_event_valid),
      .event_type       (exec_event_type),
      .event_id         (exec_event_id),
      .query_data       (query_data),
      .flush_arm_ready  (flush_arm_ready),
      .flush_arm_valid  (flush_arm_valid),
      .flush_arm_qpn    (flush_arm_qpn),
      .flush_arm_last   (flush_arm_last),
      .flush_arm_unfetched(flush_arm_unfetched),
      .flush_drop_valid (flush_drop_valid),
      .flush_drop_qpn   (flush_drop_qpn),
      .ctx_cmd_valid    (ctx_cmd_valid),
      .ctx_cmd_ready    (ctx_cmd_ready),
      .ctx_cmd          (ctx_cmd),
      .ctx_cmd_rsp_valid(ctx_cmd_rsp_valid),
      .ctx_cmd_rsp      (ctx_cmd_rsp),
      .cq_cmd_valid     (exec_cq_valid),
      .cq_cmd_ready     (exec_cq_ready),
      .cq_cmd           (exec_cq),
      .cq_cmd_rsp_valid (cq_cmd_rsp_valid),
      .cq_cmd_rsp       (cq_cmd_rsp),
      .mr_cmd_valid     (mr_cmd_valid),
      .mr_cmd_ready     (mr_cmd_ready),
      .mr_cmd           (mr_cmd),
      .mr_done_valid    (mr_done_valid),
      .mr_done          (mr_done),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data_ready(dma_rd_data_ready),
      .dma_rd_data      (dma_rd_data),
      .dma_wr_req_valid (dma_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       (dma_wr_req),
      .dma_wr_data_valid(dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      (dma_wr_data),
      .dma_wr_done_valid(dma_wr_done_valid),
      .dma_wr_done      (dma_wr_done)
  );

  // ---------------------------------------------------------------------------
  // Results and async events
  // ---------------------------------------------------------------------------

  logic                                   result_push_ready;
  logic                                   result_out_valid;
  logic                                   result_pop;
  logic   [                         23:0] result_out;
  logic   [                CmdCountW-1:0] result_count;
  logic                                   event_push_ready;
  logic                                   event_out_valid;
  logic                                   event_pop;
  event_t                                 event_in;
  event_t                                 event_out;
  logic   [$clog2(Cfg.event_depth+1)-1:0] event_count;
  logic                                   event_enter;
  logic   [                   STAT_W-1:0] event_drops_q;
  logic                                   msix_pending_q;
  logic   [                    VEC_W-1:0] msix_vector_q;

  // A command starts only while its result has a place to go
  assign result_room = (result_count < CmdCountW'(CmdDepth));

  nr_fifo #(
      .T    (logic [23:0]),
      .Depth(CmdDepth)
  ) u_results (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(result_valid),
      .push_ready(result_push_ready),
      .push_data (result),
      .pop_valid (result_out_valid),
      .pop_ready (result_pop),
      .pop_data  (result_out),
      .count     (result_count)
  );

  // The executor goes first. Events straight from the units take the
  // cycles it leaves, and either kind is dropped at a full FIFO.
  logic event_push;

  assign direct_ready  = !exec_event_valid;
  assign event_push    = exec_event_valid || direct_valid;
  assign event_in.kind = exec_event_valid ? exec_event_type : direct_type;
  assign event_in.id   = exec_event_valid ? exec_event_id : direct_id;
  assign event_enter   = event_push && event_push_ready;

  nr_fifo #(
      .T    (event_t),
      .Depth(Cfg.event_depth)
  ) u_events (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(event_push),
      .push_ready(event_push_ready),
      .push_data (event_in),
      .pop_valid (event_out_valid),
      .pop_ready (event_pop),
      .pop_data  (event_out),
      .count     (event_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_drops_q  <= '0;
      msix_pending_q <= 1'b0;
      msix_vector_q  <= '0;
    end else begin
      if (event_push && !event_push_ready) event_drops_q <= event_drops_q + 1'b1;
      if (event_enter && event_count == '0 && !msix_pending_q) begin
        msix_pending_q <= 1'b1;
        msix_vector_q  <= event_vector_q;
      end else if (ev_msix_ready) begin
        msix_pending_q <= 1'b0;
      end
    end
  end

  assign ev_msix_valid  = msix_pending_q;
  assign ev_msix.vector = msix_vector_q;

  // ---------------------------------------------------------------------------
  // Register read channel
  // ---------------------------------------------------------------------------

  logic                  ar_held_q;
  logic [REG_ADDR_W-1:0] ar_addr_q;
  logic                  rvalid_q;
  logic [          31:0] rdata_q;
  logic [          31:0] read_word;
  logic                  rd_event;
  logic                  rd_result;

  assign s_axil_arready = rst_n && live_q && !ar_held_q && !rvalid_q;
  assign s_axil_rvalid = rst_n && rvalid_q;
  assign s_axil_rdata = rdata_q;
  assign s_axil_rresp = 2'b00;

  assign rd_event = ar_held_q && (ar_addr_q == REG_EVENT);
  assign rd_result = ar_held_q && (ar_addr_q == REG_CMD_RESULT);
  assign event_pop = rd_event && event_out_valid;
  assign result_pop = rd_result && result_out_valid;

  always_comb begin
    read_word = '0;
    unique case (ar_addr_q)
      REG_ID:            read_word = IdValue;
      REG_CAPS:          read_word = {16'(Cfg.num_slots / 16), 16'($clog2(Cfg.num_qps))};
      REG_CTRL:          read_word = ctrl_q;
      REG_STATUS:        read_word = 32'(overflow_q);
      REG_CTX_BASE_LO:   read_word = ctx_base_lo_q;
      REG_CTX_BASE_HI:   read_word = ctx_base_hi_q;
      REG_ACKREQ_PERIOD: read_word = 32'(ackreq_period_q);
      REG_ACK_TICK:      read_word = ack_tick_q;
      REG_RNR_TICK:      read_word = rnr_tick_q;
      REG_PACE_TICK:     read_word = pace_tick_q;
      REG_LOCAL_MAC_LO:  read_word = mac_lo_q;
      REG_LOCAL_MAC_HI:  read_word = 32'(mac_hi_q);
      REG_EVENT_VECTOR:  read_word = 32'(event_vector_q);
      REG_EVENT: begin
        if (event_out_valid) read_word = {1'b1, 3'b000, event_out.kind, event_out.id};
      end
      REG_EVENT_COUNT:   read_word = 32'(event_count);
      REG_CMD_RESULT: begin
        if (result_out_valid) read_word = {1'b1, 7'b0, result_out};
      end
      REG_CMD_FREE:      read_word = 32'(CmdDepth) - 32'(cmd_count_q);
      default: begin
        if (ar_addr_q[REG_ADDR_W-1:7] == REG_MAILBOX[REG_ADDR_W-1:7]) begin
          read_word = mailbox_q[ar_addr_q[6:2]];
        end else if (ar_addr_q[REG_ADDR_W-1:8] == REG_QUERY_DATA[REG_ADDR_W-1:8]) begin
          read_word = query_data[32*ar_addr_q[7:2]+:32];
        end else if (ar_addr_q[REG_ADDR_W-1:8] == REG_COUNTERS[REG_ADDR_W-1:8]) begin
          read_word = (ar_addr_q[7:2] == 6'(CntEventDrop)) ? event_drops_q
              : counters[ar_addr_q[7:2]];
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      ar_addr_q <= '0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_held_q <= 1'b1;
        ar_addr_q <= {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};
      end else if (ar_held_q) begin
        ar_held_q <= 1'b0;
        rvalid_q  <= 1'b1;
        rdata_q   <= read_word;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  bvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid)
  else $error("nr_cmd write response withdrawn");

  rvalid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("nr_cmd read data changed under stall");

  msix_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ev_msix_valid && !ev_msix_ready |=> ev_msix_valid && $stable(
      ev_msix
  ))
  else $error("nr_cmd event vector changed under stall");

  // The executor only starts a command whose result can be queued
  result_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> result_push_ready)
  else $error("nr_cmd result queue overflow");

  cmd_take_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> cmd_count_q != '0)
  else $error("nr_cmd command taken from an empty queue");

  cmd_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_count_q <= CmdCountW'(CmdDepth))
  else $error("nr_cmd command count above depth");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
