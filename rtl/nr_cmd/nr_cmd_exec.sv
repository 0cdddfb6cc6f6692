// =============================================================================
// nr_cmd_exec.sv
// Command execution and QP state machine
// =============================================================================

module nr_cmd_exec
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type ctx_cmd_rsp_t = nr_ctx_cmd_rsp_t,
    parameter type cq_cmd_t = nr_cq_cmd_t,
    parameter type cq_cmd_rsp_t = nr_cq_cmd_rsp_t,
    parameter type mr_cmd_t = nr_mr_cmd_t,
    parameter type mr_done_t = nr_mr_done_t,
    parameter int unsigned JobWords = 25
) (
    input logic clk,
    input logic rst_n,

    input logic [ADDR_W-1:0] ctx_base,

    // Software commands, entry valid the cycle after sw_take
    input  logic                      sw_valid,
    output logic                      sw_take,
    input  logic [         7:0]       sw_opcode,
    input  logic [         7:0]       sw_token,
    input  logic [JobWords-1:0][31:0] sw_words,

    // Unit events, and the way back for one that met a busy set
    input  logic       uev_valid,
    output logic       uev_take,
    input  nr_uevent_t uev,
    output logic       uev_requeue,
    output nr_uevent_t uev_requeue_data,

    // Results and async events
    output logic             result_valid,
    output logic      [23:0] result,
    output logic             event_valid,
    output nr_event_e        event_type,
    output logic      [23:0] event_id,

    output nr_qpc_t query_data,

    // Moves that flush the SQ, and moves that end a flush
    input  logic     flush_arm_ready,
    output logic     flush_arm_valid,
    output nr_lqpn_t flush_arm_qpn,
    output nr_idx_t  flush_arm_last,
    output logic     flush_arm_unfetched,
    output logic     flush_drop_valid,
    output nr_lqpn_t flush_drop_qpn,

    // Answers carry more than the executor needs (slot, CQN, key, tags)
    /* verilator lint_off UNUSEDSIGNAL */

    // Context commands
    output logic         ctx_cmd_valid,
    input  logic         ctx_cmd_ready,
    output ctx_cmd_req_t ctx_cmd,
    input  logic         ctx_cmd_rsp_valid,
    input  ctx_cmd_rsp_t ctx_cmd_rsp,

    // CQ commands
    output logic        cq_cmd_valid,
    input  logic        cq_cmd_ready,
    output cq_cmd_t     cq_cmd,
    input  logic        cq_cmd_rsp_valid,
    input  cq_cmd_rsp_t cq_cmd_rsp,

    // Key table commands
    output logic     mr_cmd_valid,
    input  logic     mr_cmd_ready,
    output mr_cmd_t  mr_cmd,
    input  logic     mr_done_valid,
    input  mr_done_t mr_done,

    // Host image access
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
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ---------------------------------------------------------------------------
  // Types and constants
  // ---------------------------------------------------------------------------

  localparam int unsigned RetryDelay = 64;
  localparam int unsigned RetryW = $clog2(RetryDelay);
  localparam logic [8:0] AltPathOffset = 9'd128;
  localparam logic [8:0] RingOffset = 9'(CTX_RING_OFFSET);

  // Mailbox words that the executor rewrites for a migration or an error
  localparam int unsigned WordQpn = 0;
  localparam int unsigned WordMask = 1;
  localparam int unsigned WordLimits = 6;
  localparam int unsigned WordPath = 7;
  localparam int unsigned PathWords = 9;
  localparam int unsigned MigStateLsb = 24;

  localparam nr_attr_mask_t MaskState = nr_attr_mask_t'(1) << ATTR_STATE;
  localparam nr_attr_mask_t MaskPkey = nr_attr_mask_t'(1) << ATTR_PKEY_INDEX;
  localparam nr_attr_mask_t MaskAv = nr_attr_mask_t'(1) << ATTR_AV;
  localparam nr_attr_mask_t MaskTimeout = nr_attr_mask_t'(1) << ATTR_TIMEOUT;
  localparam nr_attr_mask_t MaskMig = nr_attr_mask_t'(1) << ATTR_PATH_MIG_STATE;
  localparam nr_attr_mask_t MaskMigrate = MaskAv | MaskPkey | MaskTimeout | MaskMig;

  typedef enum logic [4:0] {
    ST_SWEEP,
    ST_IDLE,
    ST_LOAD,
    ST_DECODE,
    ST_VALIDATE,
    ST_CTX_REQ,
    ST_CTX_WAIT,
    ST_CHECK,
    ST_CHECK_DONE,
    ST_RD_REQ,
    ST_RD_WAIT,
    ST_MAP_WR,
    ST_WR_REQ,
    ST_WR_WAIT,
    ST_CQ_REQ,
    ST_CQ_WAIT,
    ST_MR_REQ,
    ST_MR_WAIT,
    ST_REQUEUE,
    ST_FINISH
  } state_e;

  // Events owed by the job, one bit per event code, pushed one per cycle in
  // code order. Events that one job can owe together come out in the order
  // the job raised them.
  localparam int unsigned PendKinds = 1 << $bits(nr_event_e);

  // ---------------------------------------------------------------------------
  // Job registers
  // ---------------------------------------------------------------------------

  state_e                               state_q;
  logic                                 internal_q;
  logic           [          7:0]       opcode_q;
  logic           [          7:0]       token_q;
  logic           [ JobWords-1:0][31:0] words_q;
  nr_uevent_t                           uev_q;
  nr_ctx_cmd_op_e                       ctx_op_q;
  logic                                 modify_phase_q;
  logic                                 migrate_q;
  nr_qp_state_e                         cur_state_q;
  nr_qp_state_e                         new_state_q;
  nr_cmd_status_e                       status_q;
  logic                                 result_owed_q;
  logic           [PendKinds-1:0]       pend_q;
  logic                                 sw_turn_q;
  logic           [   ADDR_W-1:0]       addr_q;
  logic           [         32:0]       addr_low_q;
  logic                                 param_bad_q;
  logic                                 map_alt_q;
  logic                                 map_error_q;
  logic                                 unit_stop_q;
  logic                                 new_exists_q;
  logic                                 new_alt_q;
  logic                                 new_error_q;
  logic                                 cq_phase_q;
  logic                                 rd_for_query_q;
  logic                                 chk_state_bad_q;
  logic                                 chk_mask_bad_q;
  logic                                 chk_cur_bad_q;
  logic                                 chk_param_bad_q;
  nr_qpc_t                              query_q;

  nr_lqpn_t                             qpn;
  nr_attr_mask_t                        mask;

  assign qpn  = words_q[WordQpn][LQPN_W-1:0];
  assign mask = words_q[WordMask];

  // ---------------------------------------------------------------------------
  // QP map
  // ---------------------------------------------------------------------------

  logic map_swept;
  logic map_exists;
  logic map_alt;
  logic map_error;

  nr_cmd_map #(
      .Cfg(Cfg)
  ) u_map (
      .clk         (clk),
      .rst_n       (rst_n),
      .sweep       (state_q == ST_SWEEP),
      .swept       (map_swept),
      .lookup      (state_q == ST_DECODE),
      .update      (state_q == ST_MAP_WR),
      .qpn         (qpn),
      .found_exists(map_exists),
      .found_alt   (map_alt),
      .found_error (map_error),
      .new_exists  (new_exists_q),
      .new_alt     (new_alt_q),
      .new_error   (new_error_q)
  );

  // ---------------------------------------------------------------------------
  // Checks and command images
  // ---------------------------------------------------------------------------

  logic         args_bad;
  nr_qp_state_e target_state;
  logic         state_bad;
  logic         mask_bad;
  logic         cur_bad;
  logic         attr_bad;
  nr_path_t     alt_path;

  // Keep the P_Key index and timeout of a path load
  localparam int unsigned PathPad = $bits(nr_path_t) - 32 * PathWords;

  // The reserved bits above the path words are never read
  // verilator lint_off UNUSEDSIGNAL
  nr_path_t kept_path;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    kept_path = nr_path_t'({PathPad'(0), words_q[WordPath+:PathWords]});
    if (!mask[ATTR_PKEY_INDEX]) kept_path.pkey_index = ctx_cmd_rsp.qpc.path.pkey_index;
    if (!mask[ATTR_TIMEOUT]) kept_path.timeout = ctx_cmd_rsp.qpc.path.timeout;
  end

  nr_cmd_decode #(
      .Cfg          (Cfg),
      .ctx_cmd_req_t(ctx_cmd_req_t),
      .cq_cmd_t     (cq_cmd_t),
      .mr_cmd_t     (mr_cmd_t),
      .JobWords     (JobWords)
  ) u_decode (
      .internal    (internal_q),
      .opcode      (opcode_q),
      .words       (words_q),
      .uev_qpn     (uev_q.qpn),
      .cur_state   (cur_state_q),
      .new_state   (new_state_q),
      .map_alt     (map_alt_q),
      .ctx_op      (ctx_op_q),
      .cq_phase    (cq_phase_q),
      .args_bad    (args_bad),
      .target_state(target_state),
      .state_bad   (state_bad),
      .mask_bad    (mask_bad),
      .cur_bad     (cur_bad),
      .attr_bad    (attr_bad),
      .ctx_cmd     (ctx_cmd),
      .cq_cmd      (cq_cmd),
      .mr_cmd      (mr_cmd),
      .alt_path    (alt_path)
  );

  assign cq_cmd_valid = (state_q == ST_CQ_REQ);
  assign mr_cmd_valid = (state_q == ST_MR_REQ);

  // ---------------------------------------------------------------------------
  // Flush watch
  // ---------------------------------------------------------------------------

  // Every move that starts a flush in nr_rtx is watched, so that its flush
  // done follows the write responses of the flush completions. A QP already
  // in SQ Error or Error is flushing and raises no second flush done, unless
  // nr_req stopped it alone. The watch is armed as the modify leaves, ahead
  // of any flush done that the move can cause, and the modify waits while
  // the watch table is full.
  logic    state_move;
  logic    flush_move;
  logic    flush_wait;
  nr_idx_t sq_pi_q;
  nr_idx_t sq_ci_q;

  assign flush_move = ctx_op_q == CTXCMD_MODIFY && modify_phase_q && mask[ATTR_STATE] &&
      (new_state_q == QPS_ERR || new_state_q == QPS_SQE) &&
      ((cur_state_q != QPS_ERR && cur_state_q != QPS_SQE) || unit_stop_q);
  assign flush_wait = flush_move && !flush_arm_ready;
  assign ctx_cmd_valid = (state_q == ST_CTX_REQ) && !flush_wait;

  assign state_move = ctx_cmd_valid && ctx_cmd_ready && ctx_op_q == CTXCMD_MODIFY &&
      modify_phase_q && mask[ATTR_STATE];
  assign flush_arm_valid = ctx_cmd_valid && ctx_cmd_ready && flush_move;
  assign flush_arm_qpn = qpn;
  assign flush_arm_last = sq_pi_q - 1'b1;
  assign flush_arm_unfetched = sq_pi_q != sq_ci_q;
  assign flush_drop_valid = (state_move && new_state_q == QPS_RESET) ||
      (ctx_cmd_valid && ctx_cmd_ready && ctx_op_q == CTXCMD_DESTROY);
  assign flush_drop_qpn = qpn;

  // ---------------------------------------------------------------------------
  // Host image reads and writes
  // ---------------------------------------------------------------------------

  logic ring_write;
  logic wr_all_sent;

  assign ring_write = !internal_q && opcode_q == CMD_CREATE_QP;

  nr_cmd_host u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .rd_issue         (state_q == ST_RD_REQ),
      .rd_wait          (state_q == ST_RD_WAIT),
      .wr_issue         (state_q == ST_WR_REQ),
      .ring_write       (ring_write),
      .addr             (addr_q),
      .alt_path         (alt_path),
      .wr_all_sent      (wr_all_sent),
      .dma_rd_req_valid (dma_rd_req_valid),
      .dma_rd_req_ready (dma_rd_req_ready),
      .dma_rd_req       (dma_rd_req),
      .dma_rd_data_valid(dma_rd_data_valid),
      .dma_rd_data_ready(dma_rd_data_ready),
      .dma_rd_data_last (dma_rd_data.last),
      .dma_wr_req_valid (dma_wr_req_valid),
      .dma_wr_req_ready (dma_wr_req_ready),
      .dma_wr_req       (dma_wr_req),
      .dma_wr_data_valid(dma_wr_data_valid),
      .dma_wr_data_ready(dma_wr_data_ready),
      .dma_wr_data      (dma_wr_data),
      .dma_wr_done_valid(dma_wr_done_valid)
  );

  // ---------------------------------------------------------------------------
  // Job selection
  // ---------------------------------------------------------------------------

  // An event put back after a busy set waits RetryDelay cycles, so that it
  // does not take every command slot of the lookup pipeline while the set
  // stays pinned.
  logic [RetryW-1:0] backoff_q;
  logic              uev_ready;
  logic              pick_sw;
  logic              pick_uev;

  assign uev_ready = uev_valid && (backoff_q == '0);
  assign pick_sw   = (state_q == ST_IDLE) && sw_valid && (sw_turn_q || !uev_ready);
  assign pick_uev  = (state_q == ST_IDLE) && uev_ready && !pick_sw;
  assign sw_take   = pick_sw;
  assign uev_take  = pick_uev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) backoff_q <= '0;
    else if (state_q == ST_REQUEUE) backoff_q <= RetryW'(RetryDelay - 1);
    else if (backoff_q != '0) backoff_q <= backoff_q - 1'b1;
  end

  assign uev_requeue      = (state_q == ST_REQUEUE);
  assign uev_requeue_data = uev_q;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  nr_event_e pend_next;

  always_comb begin
    pend_next = EV_QP_ERROR;
    for (int i = PendKinds - 1; i > 0; i--) begin
      if (pend_q[i]) pend_next = nr_event_e'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= ST_SWEEP;
      internal_q      <= 1'b0;
      opcode_q        <= '0;
      token_q         <= '0;
      words_q         <= '0;
      uev_q           <= '0;
      ctx_op_q        <= CTXCMD_QUERY;
      modify_phase_q  <= 1'b0;
      migrate_q       <= 1'b0;
      cur_state_q     <= QPS_RESET;
      sq_pi_q         <= '0;
      sq_ci_q         <= '0;
      new_state_q     <= QPS_RESET;
      status_q        <= CMD_OK;
      result_owed_q   <= 1'b0;
      pend_q          <= '0;
      sw_turn_q       <= 1'b0;
      addr_q          <= '0;
      addr_low_q      <= '0;
      param_bad_q     <= 1'b0;
      map_alt_q       <= 1'b0;
      map_error_q     <= 1'b0;
      unit_stop_q     <= 1'b0;
      new_exists_q    <= 1'b0;
      new_alt_q       <= 1'b0;
      new_error_q     <= 1'b0;
      cq_phase_q      <= 1'b0;
      rd_for_query_q  <= 1'b0;
      chk_state_bad_q <= 1'b0;
      chk_mask_bad_q  <= 1'b0;
      chk_cur_bad_q   <= 1'b0;
      chk_param_bad_q <= 1'b0;
      query_q         <= '0;
    end else begin
      unique case (state_q)

        // Map clear
        ST_SWEEP: begin
          if (map_swept) state_q <= ST_IDLE;
        end

        // Pick a job
        ST_IDLE: begin
          migrate_q      <= 1'b0;
          modify_phase_q <= 1'b0;
          cq_phase_q     <= 1'b0;
          status_q       <= CMD_OK;
          unit_stop_q    <= 1'b0;
          if (pick_sw) begin
            internal_q          <= 1'b0;
            result_owed_q       <= 1'b1;
            pend_q              <= '0;
            pend_q[EV_CMD_DONE] <= 1'b1;
            sw_turn_q           <= 1'b0;
            state_q             <= ST_LOAD;
          end else if (pick_uev) begin
            internal_q       <= 1'b1;
            result_owed_q    <= 1'b0;
            pend_q           <= '0;
            uev_q            <= uev;
            opcode_q         <= CMD_MODIFY_QP;
            words_q          <= '0;
            words_q[WordQpn] <= 32'(uev.qpn[LQPN_W-1:0]);
            state_q          <= ST_DECODE;
          end
          if (!sw_valid) sw_turn_q <= 1'b0;
        end

        ST_LOAD: begin
          opcode_q <= sw_opcode;
          token_q  <= sw_token;
          words_q  <= sw_words;
          state_q  <= ST_DECODE;
        end

        // Argument checks, map read and the low half of the image address
        ST_DECODE: begin
          param_bad_q <= args_bad;
          addr_low_q  <= {1'b0, ctx_base[31:0]}
              + 33'({qpn, (opcode_q == CMD_CREATE_QP) ? RingOffset : AltPathOffset});
          state_q <= ST_VALIDATE;
        end

        ST_VALIDATE: begin
          map_alt_q    <= map_alt;
          map_error_q  <= map_error;
          new_exists_q <= map_exists;
          new_alt_q    <= map_alt;
          new_error_q  <= map_error;
          addr_q       <= {ctx_base[63:32] + 32'(addr_low_q[32]), addr_low_q[31:0]};
          if (internal_q) begin
            ctx_op_q <= CTXCMD_QUERY;
            state_q  <= (param_bad_q || !map_exists) ? ST_FINISH : ST_CTX_REQ;
          end else if (param_bad_q) begin
            status_q <= CMD_BAD_PARAM;
            state_q  <= ST_FINISH;
          end else begin
            unique case (opcode_q)
              CMD_NOP: state_q <= ST_FINISH;
              CMD_CREATE_QP: begin
                ctx_op_q <= CTXCMD_CREATE;
                if (map_exists) begin
                  status_q <= CMD_BAD_RESOURCE;
                  state_q  <= ST_FINISH;
                end else begin
                  state_q <= ST_CQ_REQ;
                end
              end
              CMD_MODIFY_QP, CMD_QUERY_QP, CMD_DESTROY_QP: begin
                ctx_op_q <= (opcode_q == CMD_DESTROY_QP) ? CTXCMD_DESTROY : CTXCMD_QUERY;
                if (!map_exists) begin
                  status_q <= CMD_BAD_RESOURCE;
                  state_q  <= ST_FINISH;
                end else begin
                  state_q <= ST_CTX_REQ;
                end
              end
              CMD_CREATE_CQ, CMD_DESTROY_CQ: state_q <= ST_CQ_REQ;
              CMD_REG_MR, CMD_DEREG_MR: state_q <= ST_MR_REQ;
              default: begin
                status_q <= CMD_BAD_OPCODE;
                state_q  <= ST_FINISH;
              end
            endcase
          end
        end

        ST_CTX_REQ: begin
          if (ctx_cmd_valid && ctx_cmd_ready) state_q <= ST_CTX_WAIT;
        end

        // A context image that cannot be read fails the command. An internal
        // job ends there, because nr_ctx raises the QP error event itself.
        ST_CTX_WAIT: begin
          if (ctx_cmd_rsp_valid) begin
            if (ctx_cmd_rsp.host_error) begin
              status_q <= internal_q ? CMD_OK : CMD_HOST_ERROR;
              state_q  <= ST_FINISH;
            end else if (ctx_cmd_rsp.status != LOOKUP_HIT) begin
              if (internal_q) begin
                // A busy set is retried after the next software command. An
                // invalid QPN cannot be fixed by retrying.
                if (ctx_cmd_rsp.status == LOOKUP_INVALID) begin
                  state_q <= ST_FINISH;
                end else begin
                  sw_turn_q <= 1'b1;
                  state_q   <= ST_REQUEUE;
                end
              end else begin
                status_q <= (ctx_cmd_rsp.status == LOOKUP_INVALID) ? CMD_BAD_PARAM : CMD_BUSY;
                state_q  <= ST_FINISH;
              end
            end else if (modify_phase_q) begin
              // Modify done
              new_exists_q <= 1'b1;
              if (new_state_q == QPS_RESET || migrate_q) begin
                new_alt_q <= 1'b0;
              end else if (mask[ATTR_ALT_PATH]) begin
                new_alt_q <= 1'b1;
              end
              // A modify without STATE keeps the state and Error bit it found
              if (mask[ATTR_STATE]) begin
                new_error_q <= (new_state_q == QPS_ERR);
              end
              if (mask[ATTR_STATE] && new_state_q == QPS_ERR && !map_error_q) begin
                pend_q[EV_QP_ERROR] <= 1'b1;
              end
              if (migrate_q) pend_q[EV_PATH_MIG] <= 1'b1;
              state_q <= ST_MAP_WR;
            end else begin
              unique case (ctx_op_q)
                CTXCMD_CREATE: begin
                  new_exists_q <= 1'b1;
                  new_alt_q    <= 1'b0;
                  new_error_q  <= 1'b0;
                  state_q      <= ST_MAP_WR;
                end
                CTXCMD_DESTROY: begin
                  new_exists_q <= 1'b0;
                  new_alt_q    <= 1'b0;
                  new_error_q  <= 1'b0;
                  state_q      <= ST_MAP_WR;
                end
                default: begin
                  sq_pi_q     <= ctx_cmd_rsp.qpc.dyn.sq_pi;
                  sq_ci_q     <= ctx_cmd_rsp.qpc.dyn.sq_ci;
                  cur_state_q <= nr_qp_state_e'(ctx_cmd_rsp.qpc.attr.state[2:0]);
                  unit_stop_q <= (ctx_cmd_rsp.qpc.attr.state[2:0] == 3'(QPS_ERR)) && !map_error_q;
                  if (!internal_q && opcode_q == CMD_QUERY_QP) begin
                    query_q          <= ctx_cmd_rsp.qpc;
                    query_q.alt_path <= '0;
                    rd_for_query_q   <= 1'b1;
                    state_q          <= map_alt_q ? ST_RD_REQ : ST_FINISH;
                  end else if (!internal_q) begin
                    // The slices load the whole path line on AV, so the
                    // current P_Key index and timeout go back into the
                    // words unless the mask names them.
                    words_q[WordPath+:PathWords] <= kept_path[32*PathWords-1:0];
                    state_q                      <= ST_CHECK;
                  end else if (ctx_cmd_rsp.qpc.attr.state[2:0] == 3'(QPS_RESET)
                      || map_error_q) begin
                    state_q <= ST_FINISH;
                  end else if (ctx_cmd_rsp.qpc.attr.state[2:0] == 3'(QPS_ERR)) begin
                    // nr_req stops a QP on its own errors by writing Error into
                    // its slice only. The move is finished for every other unit.
                    words_q[WordMask] <= 32'(MaskState);
                    new_state_q       <= QPS_ERR;
                    ctx_op_q          <= CTXCMD_MODIFY;
                    modify_phase_q    <= 1'b1;
                    state_q           <= ST_CTX_REQ;
                  end else if (uev_q.kind != UEV_QP_ERROR
                      && ctx_cmd_rsp.qpc.attr.path_mig_state == 8'(MIG_ARMED)) begin
                    rd_for_query_q <= 1'b0;
                    state_q        <= ST_RD_REQ;
                  end else if (uev_q.kind == UEV_MIG_REQ) begin
                    // The peer asked for a migration that this QP is not armed for
                    state_q <= ST_FINISH;
                  end else begin
                    words_q[WordMask] <= 32'(MaskState);
                    new_state_q       <= QPS_ERR;
                    ctx_op_q          <= CTXCMD_MODIFY;
                    modify_phase_q    <= 1'b1;
                    state_q           <= ST_CTX_REQ;
                  end
                end
              endcase
            end
          end
        end

        // Transition, mask and range checks
        ST_CHECK: begin
          chk_state_bad_q <= state_bad;
          chk_mask_bad_q <= mask_bad;
          chk_cur_bad_q <= cur_bad;
          chk_param_bad_q <= attr_bad;
          new_state_q <= target_state;
          state_q <= ST_CHECK_DONE;
        end

        ST_CHECK_DONE: begin
          if (chk_state_bad_q) begin
            status_q <= CMD_BAD_STATE;
            state_q  <= ST_FINISH;
          end else if (chk_mask_bad_q) begin
            status_q <= CMD_BAD_MASK;
            state_q  <= ST_FINISH;
          end else if (chk_cur_bad_q) begin
            status_q <= CMD_BAD_STATE;
            state_q  <= ST_FINISH;
          end else if (chk_param_bad_q) begin
            status_q <= CMD_BAD_PARAM;
            state_q  <= ST_FINISH;
          end else if (mask[ATTR_ALT_PATH]) begin
            state_q <= ST_WR_REQ;
          end else begin
            ctx_op_q       <= CTXCMD_MODIFY;
            modify_phase_q <= 1'b1;
            state_q        <= ST_CTX_REQ;
          end
          // nr_req writes Error into its own slice when it stops a QP, and the
          // rest of the move waits for the internal job. A command that finds
          // such a QP was checked against Error, so it finishes the move in
          // every slice and raises the QP error event itself.
          if (!chk_state_bad_q && !chk_mask_bad_q && !chk_cur_bad_q && !chk_param_bad_q &&
              unit_stop_q) begin
            words_q[WordMask]   <= words_q[WordMask] | 32'(MaskState);
            pend_q[EV_QP_ERROR] <= 1'b1;
          end
        end

        // Alternate path read for QUERY_QP or a migration
        ST_RD_REQ: begin
          if (dma_rd_req_ready) state_q <= ST_RD_WAIT;
        end

        ST_RD_WAIT: begin
          if (dma_rd_data_valid) begin
            if (rd_for_query_q) begin
              if (!dma_rd_data.error) query_q.alt_path <= nr_path_t'(dma_rd_data.data);
              state_q <= ST_FINISH;
            end else begin
              ctx_op_q       <= CTXCMD_MODIFY;
              modify_phase_q <= 1'b1;
              state_q        <= ST_CTX_REQ;
              if (dma_rd_data.error) begin
                // Without a readable alternate path the QP cannot migrate
                words_q[WordMask]       <= 32'(MaskState);
                new_state_q             <= QPS_ERR;
                pend_q[EV_PATH_MIG_ERR] <= 1'b1;
              end else begin
                words_q[WordMask] <= 32'(MaskMigrate);
                words_q[WordLimits] <= 32'(MIG_MIGRATED) << MigStateLsb;
                words_q[WordPath+:PathWords] <= dma_rd_data.data[32*PathWords-1:0];
                new_state_q <= cur_state_q;
                migrate_q <= 1'b1;
              end
            end
          end
        end

        ST_MAP_WR: state_q <= ST_FINISH;

        // Ring clear of CREATE_QP, alternate path of MODIFY_QP
        ST_WR_REQ: begin
          if (wr_all_sent) state_q <= ST_WR_WAIT;
        end

        // A failed alternate path write leaves the host line untrusted, so
        // the map stops counting the path as loaded.
        ST_WR_WAIT: begin
          if (dma_wr_done_valid) begin
            if (dma_wr_done.error) begin
              status_q  <= CMD_HOST_ERROR;
              new_alt_q <= 1'b0;
              state_q   <= ring_write ? ST_FINISH : ST_MAP_WR;
            end else begin
              ctx_op_q       <= ring_write ? CTXCMD_CREATE : CTXCMD_MODIFY;
              modify_phase_q <= !ring_write;
              state_q        <= ST_CTX_REQ;
            end
          end
        end

        ST_CQ_REQ: begin
          if (cq_cmd_ready) state_q <= ST_CQ_WAIT;
        end

        ST_CQ_WAIT: begin
          if (cq_cmd_rsp_valid) begin
            if (opcode_q != CMD_CREATE_QP) begin
              status_q <= cq_cmd_rsp.status;
              state_q  <= ST_FINISH;
            end else if (cq_cmd_rsp.status != CMD_OK) begin
              status_q <= CMD_BAD_RESOURCE;
              state_q  <= ST_FINISH;
            end else if (!cq_phase_q) begin
              cq_phase_q <= 1'b1;
              state_q    <= ST_CQ_REQ;
            end else begin
              state_q <= ST_WR_REQ;
            end
          end
        end

        ST_MR_REQ: begin
          if (mr_cmd_ready) state_q <= ST_MR_WAIT;
        end

        ST_MR_WAIT: begin
          if (mr_done_valid) begin
            status_q <= mr_done.error ? CMD_BAD_RESOURCE : CMD_OK;
            state_q  <= ST_FINISH;
          end
        end

        ST_REQUEUE: state_q <= ST_IDLE;

        // Result, then the events, one per cycle
        ST_FINISH: begin
          result_owed_q <= 1'b0;
          if (pend_q != '0) begin
            pend_q[pend_next] <= 1'b0;
          end
          if ((pend_q & ~(PendKinds'(1) << pend_next)) == '0) begin
            state_q <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Results and events
  // ---------------------------------------------------------------------------

  assign result_valid = (state_q == ST_FINISH) && result_owed_q;
  assign result       = {status_q, token_q, opcode_q};

  assign event_valid  = (state_q == ST_FINISH) && (pend_q != '0);
  assign query_data   = query_q;

  assign event_type   = pend_next;

  assign event_id     = (pend_next == EV_CMD_DONE) ? {status_q, token_q, opcode_q} : 24'(qpn);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  ctx_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cmd_valid && !ctx_cmd_ready |=> ctx_cmd_valid && $stable(
      ctx_cmd
  ))
  else $error("nr_cmd_exec context command changed under stall");

  cq_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_cmd_valid && !cq_cmd_ready |=> cq_cmd_valid && $stable(
      cq_cmd
  ))
  else $error("nr_cmd_exec CQ command changed under stall");

  mr_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mr_cmd_valid && !mr_cmd_ready |=> mr_cmd_valid && $stable(
      mr_cmd
  ))
  else $error("nr_cmd_exec key command changed under stall");

  // Each answer arrives only while its request is outstanding
  ctx_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_cmd_rsp_valid |-> state_q == ST_CTX_WAIT)
  else $error("nr_cmd_exec unexpected context answer");

  cq_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cq_cmd_rsp_valid |-> state_q == ST_CQ_WAIT)
  else $error("nr_cmd_exec unexpected CQ answer");

  mr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mr_done_valid |-> state_q == ST_MR_WAIT)
  else $error("nr_cmd_exec unexpected key answer");

  wr_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_done_valid |-> state_q == ST_WR_WAIT)
  else $error("nr_cmd_exec unexpected write response");

  one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) !(sw_take && uev_take))
  else $error("nr_cmd_exec took two jobs at once");

  // A QP moved to Error once raises no second QP error event
  qp_error_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == ST_MAP_WR && pend_q[EV_QP_ERROR] |-> !map_error_q && (new_error_q || unit_stop_q))
  else $error("nr_cmd_exec second QP error event for QP %0h", qpn);

  // A command result is owed only by a software command
  result_owner :
  assert property (@(posedge clk) disable iff (!rst_n) result_owed_q |-> !internal_q)
  else $error("nr_cmd_exec result owed by an internal job");

  // A CQ is looked up only after its number has passed the range check
  cq_query_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_cmd_valid && cq_cmd.op == CQCMD_QUERY |-> cq_cmd.cqn < 16'(Cfg.num_cqs))
  else $error("nr_cmd_exec CQ lookup out of range");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
