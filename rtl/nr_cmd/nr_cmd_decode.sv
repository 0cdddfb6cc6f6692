// =============================================================================
// nr_cmd_decode.sv
// Command argument checks and unit command images
// =============================================================================

module nr_cmd_decode
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type cq_cmd_t = nr_cq_cmd_t,
    parameter type mr_cmd_t = nr_mr_cmd_t,
    parameter int unsigned JobWords = 25
) (
    // Job held by the executor
    input logic                                internal,
    input logic           [         7:0]       opcode,
    // Reserved bits of the mailbox words are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic           [JobWords-1:0][31:0] words,
    /* verilator lint_on UNUSEDSIGNAL */
    input nr_qpn_t                             uev_qpn,
    input nr_qp_state_e                        cur_state,
    input nr_qp_state_e                        new_state,
    input logic                                map_alt,
    input nr_ctx_cmd_op_e                      ctx_op,
    input logic                                cq_phase,

    // Checks
    output logic         args_bad,
    output nr_qp_state_e target_state,
    output logic         state_bad,
    output logic         mask_bad,
    output logic         cur_bad,
    output logic         attr_bad,

    // Images for nr_ctx, nr_cq, nr_mpt and the alternate path write
    output ctx_cmd_req_t ctx_cmd,
    output cq_cmd_t      cq_cmd,
    output mr_cmd_t      mr_cmd,
    output nr_path_t     alt_path
);

  // ---------------------------------------------------------------------------
  // Mailbox layout
  // ---------------------------------------------------------------------------

  localparam int unsigned PortBit = 5;
  localparam int unsigned MaxRdAtomic = 16;
  localparam int unsigned RateCodes = 64;
  localparam int unsigned TimeoutCodes = 32;
  localparam int unsigned MaxCqLogSize = 15;
  localparam int unsigned MaxLogStride = 3;
  localparam int unsigned MaxRetry = 7;

  // CREATE_QP
  localparam int unsigned WordPd = 1;
  localparam int unsigned WordCqs = 2;
  localparam int unsigned WordSizes = 3;
  localparam int unsigned WordSqBase = 4;
  localparam int unsigned WordRqBase = 6;

  // CREATE_CQ and the key commands
  localparam int unsigned WordCqn = 0;
  localparam int unsigned WordCqLogSize = 1;
  localparam int unsigned WordCqVector = 2;
  localparam int unsigned WordCqBase = 3;
  localparam int unsigned WordKey = 0;
  localparam int unsigned WordMrPd = 1;
  localparam int unsigned WordMrFlags = 2;
  localparam int unsigned WordBaseVa = 3;
  localparam int unsigned WordLength = 5;
  localparam int unsigned WordPtBase = 7;

  // MODIFY_QP
  localparam int unsigned WordQpn = 0;
  localparam int unsigned WordMask = 1;
  localparam int unsigned WordScalars = 2;
  localparam int unsigned WordDestQpn = 3;
  localparam int unsigned WordSqPsn = 4;
  localparam int unsigned WordRqPsn = 5;
  localparam int unsigned WordLimits = 6;
  localparam int unsigned WordPath = 7;
  localparam int unsigned WordAltPath = 16;
  localparam int unsigned PathWords = 9;
  localparam int unsigned PathPad = $bits(nr_path_t) - 32 * PathWords;

  localparam nr_attr_mask_t MaskState = nr_attr_mask_t'(1) << ATTR_STATE;
  localparam nr_attr_mask_t MaskCur = nr_attr_mask_t'(1) << ATTR_CUR_STATE;
  localparam nr_attr_mask_t MaskAccess = nr_attr_mask_t'(1) << ATTR_ACCESS_FLAGS;
  localparam nr_attr_mask_t MaskPkey = nr_attr_mask_t'(1) << ATTR_PKEY_INDEX;
  localparam nr_attr_mask_t MaskPort = nr_attr_mask_t'(1) << PortBit;
  localparam nr_attr_mask_t MaskAv = nr_attr_mask_t'(1) << ATTR_AV;
  localparam nr_attr_mask_t MaskMtu = nr_attr_mask_t'(1) << ATTR_PATH_MTU;
  localparam nr_attr_mask_t MaskTimeout = nr_attr_mask_t'(1) << ATTR_TIMEOUT;
  localparam nr_attr_mask_t MaskRetry = nr_attr_mask_t'(1) << ATTR_RETRY_CNT;
  localparam nr_attr_mask_t MaskRnrRetry = nr_attr_mask_t'(1) << ATTR_RNR_RETRY;
  localparam nr_attr_mask_t MaskRqPsn = nr_attr_mask_t'(1) << ATTR_RQ_PSN;
  localparam nr_attr_mask_t MaskMaxRd = nr_attr_mask_t'(1) << ATTR_MAX_QP_RD_ATOMIC;
  localparam nr_attr_mask_t MaskAlt = nr_attr_mask_t'(1) << ATTR_ALT_PATH;
  localparam nr_attr_mask_t MaskMinRnr = nr_attr_mask_t'(1) << ATTR_MIN_RNR_TIMER;
  localparam nr_attr_mask_t MaskSqPsn = nr_attr_mask_t'(1) << ATTR_SQ_PSN;
  localparam nr_attr_mask_t MaskMaxDest = nr_attr_mask_t'(1) << ATTR_MAX_DEST_RD_ATOMIC;
  localparam nr_attr_mask_t MaskMig = nr_attr_mask_t'(1) << ATTR_PATH_MIG_STATE;
  localparam nr_attr_mask_t MaskDestQpn = nr_attr_mask_t'(1) << ATTR_DEST_QPN;

  typedef struct packed {
    logic       sig_all;
    logic [3:0] rq_log_stride;
    logic [3:0] rq_log_depth;
    logic [3:0] sq_log_stride;
    logic [3:0] sq_log_depth;
  } sizes_word_t;

  typedef struct packed {
    logic [15:0] rcq;
    logic [15:0] scq;
  } cqs_word_t;

  typedef struct packed {
    logic [2:0] cur_state;
    logic [4:0] min_rnr_timer;
    logic [3:0] rnr_retry;
    logic [3:0] retry_cnt;
    logic [7:0] pmtu;
    logic [7:0] state;
  } scalars_word_t;

  typedef struct packed {
    logic [1:0] mig_state;
    logic [7:0] access;
    logic [7:0] max_dest_rd_atomic;
    logic [7:0] max_rd_atomic;
  } limits_word_t;

  nr_lqpn_t            qpn;
  nr_attr_mask_t       mask;
  sizes_word_t         sizes;
  cqs_word_t           cqs;
  scalars_word_t       scalars;
  limits_word_t        limits;
  logic          [3:0] mr_access;
  logic          [1:0] mr_page_size;

  assign qpn          = words[WordQpn][LQPN_W-1:0];
  assign mask         = words[WordMask];
  assign sizes        = sizes_word_t'(words[WordSizes][$bits(sizes_word_t)-1:0]);
  assign cqs          = cqs_word_t'(words[WordCqs]);
  assign scalars      = scalars_word_t'(words[WordScalars]);
  assign limits       = limits_word_t'(words[WordLimits][$bits(limits_word_t)-1:0]);
  assign mr_access    = words[WordMrFlags][3:0];
  assign mr_page_size = words[WordMrFlags][9:8];

  // ---------------------------------------------------------------------------
  // Static argument checks
  // ---------------------------------------------------------------------------

  logic qpn_bad;

  assign qpn_bad = (words[WordQpn] >= 32'(Cfg.num_qps)) || (words[WordQpn] < 32'd2);

  always_comb begin
    args_bad = 1'b0;
    if (!internal) begin
      unique case (opcode)
        CMD_CREATE_QP: begin
          args_bad = qpn_bad || (sizes.sq_log_stride > 4'(MaxLogStride))
              || (sizes.rq_log_stride > 4'(MaxLogStride)) || (cqs.scq >= 16'(Cfg.num_cqs))
              || (cqs.rcq >= 16'(Cfg.num_cqs));
        end
        CMD_MODIFY_QP, CMD_QUERY_QP, CMD_DESTROY_QP: args_bad = qpn_bad;
        CMD_CREATE_CQ: begin
          args_bad = (words[WordCqn] >= 32'(Cfg.num_cqs))
              || (words[WordCqLogSize] > 32'(MaxCqLogSize))
              || (words[WordCqVector] >= 32'(1 << VEC_W));
        end
        CMD_DESTROY_CQ: args_bad = (words[WordCqn] >= 32'(Cfg.num_cqs));
        CMD_REG_MR: args_bad = (mr_page_size > 2'(PAGE_1G));
        default: ;
      endcase
    end else begin
      args_bad = (uev_qpn >= QPN_W'(Cfg.num_qps));
    end
  end

  // ---------------------------------------------------------------------------
  // Transition table
  // ---------------------------------------------------------------------------

  logic          row_found;
  nr_attr_mask_t row_required;
  nr_attr_mask_t row_optional;

  assign target_state = mask[ATTR_STATE] ? nr_qp_state_e'(scalars.state[2:0]) : cur_state;

  always_comb begin
    row_found    = 1'b1;
    row_required = '0;
    row_optional = '0;
    if (target_state == QPS_RESET || target_state == QPS_ERR) begin
      row_found = 1'b1;
    end else begin
      unique case ({
        cur_state, target_state
      })
        {QPS_RESET, QPS_INIT} : row_required = MaskPkey | MaskAccess;
        {QPS_INIT, QPS_INIT} : row_optional = MaskPkey | MaskAccess;
        {
          QPS_INIT, QPS_RTR
        } : begin
          row_required = MaskAv | MaskMtu | MaskDestQpn | MaskRqPsn | MaskMaxDest | MaskMinRnr;
          row_optional = MaskAlt | MaskAccess | MaskPkey;
        end
        {
          QPS_RTR, QPS_RTS
        } : begin
          row_required = MaskSqPsn | MaskMaxRd | MaskRetry | MaskRnrRetry | MaskTimeout;
          row_optional = MaskCur | MaskAlt | MaskAccess | MaskMinRnr | MaskMig;
        end
        {QPS_RTS, QPS_RTS} : row_optional = MaskCur | MaskAccess | MaskAlt | MaskMig | MaskMinRnr;
        {QPS_RTS, QPS_SQD} : ;
        {
          QPS_SQD, QPS_SQD
        } : begin
          row_optional = MaskAv | MaskAlt | MaskAccess | MaskPkey | MaskMinRnr | MaskMig
              | MaskTimeout | MaskRetry | MaskRnrRetry | MaskMaxRd | MaskMaxDest;
        end
        {QPS_SQD, QPS_RTS} : row_optional = MaskCur | MaskAccess | MaskAlt | MaskMinRnr | MaskMig;
        {QPS_SQE, QPS_RTS} : row_optional = MaskCur | MaskAccess;
        default: row_found = 1'b0;
      endcase
    end
  end

  assign state_bad = !row_found || (mask[ATTR_STATE] && scalars.state > 8'(QPS_ERR));
  assign mask_bad  = ((mask & ~(row_required | row_optional | MaskState | MaskPort)) != '0)
      || ((mask & row_required) != row_required);
  assign cur_bad = mask[ATTR_CUR_STATE] && (scalars.cur_state != 3'(cur_state));

  // ---------------------------------------------------------------------------
  // Attribute range checks
  // ---------------------------------------------------------------------------

  nr_path_t path_in;

  assign path_in  = nr_path_t'({PathPad'(0), words[WordPath+:PathWords]});
  assign alt_path = nr_path_t'({PathPad'(0), words[WordAltPath+:PathWords]});

  // Only the index and code fields of a path are range checked
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic path_bad(nr_path_t path, logic check_av, logic check_pkey,
                                    logic check_timeout);
    return (check_av && (path.sgid_index >= 8'(Cfg.num_gids) || path.static_rate >= 8'(RateCodes)))
        || (check_pkey && path.pkey_index >= 16'(Cfg.num_pkeys))
        || (check_timeout && path.timeout >= 8'(TimeoutCodes));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [7:0] pmtu;
    logic [7:0] max_rd;
    logic [7:0] max_dest;
    logic [1:0] mig;
    pmtu = scalars.pmtu;
    max_rd = limits.max_rd_atomic;
    max_dest = limits.max_dest_rd_atomic;
    mig = limits.mig_state;
    attr_bad = (mask[ATTR_PATH_MTU] && (pmtu < 8'(MTU_256) || pmtu > 8'(MTU_4096)))
        || (mask[ATTR_RETRY_CNT] && scalars.retry_cnt > 4'(MaxRetry))
        || (mask[ATTR_RNR_RETRY] && scalars.rnr_retry > 4'(MaxRetry))
        || (mask[ATTR_MAX_QP_RD_ATOMIC] && (max_rd == 8'd0 || max_rd > 8'(MaxRdAtomic)))
        || (mask[ATTR_MAX_DEST_RD_ATOMIC] && (max_dest == 8'd0 || max_dest > 8'(MaxRdAtomic)))
        || (mask[ATTR_PATH_MIG_STATE] && (mig > 2'(MIG_ARMED)))
        || (mask[ATTR_PATH_MIG_STATE] && mig != 2'(MIG_MIGRATED) && !map_alt
            && !mask[ATTR_ALT_PATH])
        || path_bad(path_in, mask[ATTR_AV], mask[ATTR_PKEY_INDEX], mask[ATTR_TIMEOUT]) ||
        (mask[ATTR_ALT_PATH] && path_bad(alt_path, 1'b1, 1'b1, 1'b1));
  end

  // ---------------------------------------------------------------------------
  // Images sent to nr_ctx
  // ---------------------------------------------------------------------------

  nr_qpc_t create_image;
  nr_qpc_t modify_image;

  always_comb begin
    create_image                             = '0;
    create_image.attr.qpn                    = QPN_W'(qpn);
    create_image.attr.state                  = 8'(QPS_RESET);
    create_image.attr.pd                     = words[WordPd];
    create_image.attr.scq                    = cqs.scq;
    create_image.attr.rcq                    = cqs.rcq;
    create_image.attr.sq_log_depth           = sizes.sq_log_depth;
    create_image.attr.sq_log_stride          = sizes.sq_log_stride;
    create_image.attr.rq_log_depth           = sizes.rq_log_depth;
    create_image.attr.rq_log_stride          = sizes.rq_log_stride;
    create_image.attr.flags[QP_FLAG_SIG_ALL] = sizes.sig_all;
    create_image.attr.sq_base                = {words[WordSqBase+1], words[WordSqBase]};
    create_image.attr.rq_base                = {words[WordRqBase+1], words[WordRqBase]};
  end

  // Only the fields under the mask matter to the slice owners
  always_comb begin
    modify_image                         = '0;
    modify_image.attr.qpn                = QPN_W'(qpn);
    modify_image.attr.state              = 8'(new_state);
    modify_image.attr.pmtu               = scalars.pmtu;
    modify_image.attr.retry_cnt          = scalars.retry_cnt;
    modify_image.attr.rnr_retry          = scalars.rnr_retry;
    modify_image.attr.min_rnr_timer      = 8'(scalars.min_rnr_timer);
    modify_image.attr.dest_qpn           = words[WordDestQpn][QPN_W-1:0];
    modify_image.attr.sq_psn             = words[WordSqPsn][PSN_W-1:0];
    modify_image.attr.rq_psn             = words[WordRqPsn][PSN_W-1:0];
    modify_image.attr.max_rd_atomic      = limits.max_rd_atomic;
    modify_image.attr.max_dest_rd_atomic = limits.max_dest_rd_atomic;
    modify_image.attr.access             = limits.access;
    modify_image.attr.path_mig_state     = 8'(limits.mig_state);
    modify_image.path                    = path_in;
    modify_image.path.reserved_fl        = '0;
    modify_image.path.reserved_sl        = '0;
    modify_image.alt_path                = alt_path;
  end

  always_comb begin
    ctx_cmd       = '0;
    ctx_cmd.op    = ctx_op;
    ctx_cmd.qpn   = qpn;
    ctx_cmd.rq_pi = '0;
    if (ctx_op == CTXCMD_CREATE) begin
      ctx_cmd.qpc = create_image;
    end else if (ctx_op == CTXCMD_MODIFY) begin
      ctx_cmd.qpc  = modify_image;
      ctx_cmd.mask = mask & ~(MaskCur | MaskPort);
    end
  end

  // ---------------------------------------------------------------------------
  // CQ and key commands
  // ---------------------------------------------------------------------------

  // CREATE_QP asks nr_cq whether its send CQ and then its receive CQ exist
  always_comb begin
    cq_cmd          = '0;
    cq_cmd.op       = (opcode == CMD_CREATE_CQ) ? CQCMD_CREATE : CQCMD_DESTROY;
    cq_cmd.cqn      = words[WordCqn][15:0];
    cq_cmd.log_size = words[WordCqLogSize][4:0];
    cq_cmd.vector   = words[WordCqVector][VEC_W-1:0];
    cq_cmd.base     = {words[WordCqBase+1], words[WordCqBase]};
    if (opcode == CMD_CREATE_QP) begin
      cq_cmd.op  = CQCMD_QUERY;
      cq_cmd.cqn = cq_phase ? cqs.rcq : cqs.scq;
    end
  end

  always_comb begin
    mr_cmd                 = '0;
    mr_cmd.op              = (opcode == CMD_REG_MR) ? MR_REG : MR_DEREG;
    mr_cmd.key             = words[WordKey];
    mr_cmd.entry.valid     = (opcode == CMD_REG_MR);
    mr_cmd.entry.variant   = words[WordKey][7:0];
    mr_cmd.entry.pd        = words[WordMrPd];
    mr_cmd.entry.access    = mr_access;
    mr_cmd.entry.page_size = nr_page_size_e'(mr_page_size);
    mr_cmd.entry.base_va   = {words[WordBaseVa+1], words[WordBaseVa]};
    mr_cmd.entry.length    = {words[WordLength+1], words[WordLength]};
    mr_cmd.entry.pt_base   = {words[WordPtBase+1], words[WordPtBase]};
  end

endmodule
