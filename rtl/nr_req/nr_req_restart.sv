// =============================================================================
// nr_req_restart.sv
// Go-back-N restart: record walk and resend setup
// =============================================================================

module nr_req_restart
  import nr_pkg::*;
#(
    parameter type         msg_t        = logic,
    parameter type         rec_rd_req_t = nr_rec_rd_req_t,
    parameter type         rec_rd_rsp_t = nr_rec_rd_rsp_t,
    parameter int unsigned EpochW       = 4,
    parameter int unsigned Walks        = 8
) (
    input logic clk,
    input logic rst_n,

    // Restart accepted by the slice pipeline, with the slot's fields
    input  logic                  start_valid,
    input  nr_slot_t              start_slot,
    input  nr_rec_t               start_rec,
    input  nr_psn_t               start_psn,
    input  logic     [       2:0] start_pmtu,
    input  logic     [  PD_W-1:0] start_pd,
    input  logic     [EpochW-1:0] start_epoch,
    output logic                  busy,
    output logic                  finish_valid,
    input  logic                  finish_ready,
    output nr_slot_t              finish_slot,

    // Record reads in nr_rtx
    output logic         rec_rd_valid,
    input  logic         rec_rd_ready,
    output rec_rd_req_t  rec_rd,
    input  logic         rec_rd_rsp_valid,
    output logic         rec_rd_rsp_ready,
    // One record read is outstanding, so its slot and index are known
    // verilator lint_off UNUSEDSIGNAL
    input  rec_rd_rsp_t  rec_rd_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic         rec_sge_valid,
    output logic         rec_sge_ready,
    input  nr_sge_beat_t rec_sge,

    // Messages for the retransmission lane
    output logic          msg_valid,
    input  logic          msg_ready,
    output msg_t          msg,
    output logic          sge_valid,
    input  logic          sge_ready,
    output nr_sge_t       sge,
    output logic          commit_valid,
    input  logic          commit_ready,
    output logic    [4:0] commit_count,

    // Messages retired by the lane, with their slot
    input logic     lane_done,
    input nr_slot_t lane_done_slot
);

  typedef enum logic [3:0] {
    RS_IDLE,
    RS_READ,
    RS_HEADER,
    RS_SGES,
    RS_FIND,
    RS_ADJUST,
    RS_MESSAGE,
    RS_SEND_SGES,
    RS_COMMIT
  } rs_state_e;

  rs_state_e                             state_q;
  nr_slot_t                              slot_q;
  nr_rec_t                               rec_q;
  nr_psn_t                               psn_q;
  logic                                  first_q;
  logic        [        2:0]             pmtu_q;
  logic        [   PD_W-1:0]             pd_q;
  logic        [ EpochW-1:0]             epoch_q;
  // Completion fields of the record are for nr_rtx only
  // verilator lint_off UNUSEDSIGNAL
  nr_rec_hdr_t                           hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  nr_rec_t                               next_q;
  logic                                  next_valid_q;
  nr_sge_t     [MAX_SGE-1:0]             sges_q;
  logic        [MAX_SGE-1:0][MLEN_W-1:0] ends_q;
  logic        [ MLEN_W-1:0]             sum_q;
  logic        [        4:0]             sge_count_q;
  logic        [ MLEN_W-1:0]             offset_q;
  logic        [        4:0]             first_sge_q;
  logic        [ MLEN_W-1:0]             inner_q;
  logic        [       32:0]             low_q;
  logic        [        4:0]             emit_q;
  logic                                  has_payload;
  logic                                  rsp_payload;
  logic                                  forward_q;
  logic                                  forward_drop_q;
  logic                                  skip_q;
  logic                                  rsp_skip;
  logic        [ MLEN_W-1:0]             psn_offset;
  logic        [MAX_SGE-1:0]             past;

  localparam int unsigned WalkW = $clog2(Walks);

  // Walks whose messages are still in the lane
  logic     [Walks-1:0]      walk_valid_q;
  logic     [Walks-1:0]      walk_complete_q;
  nr_slot_t [Walks-1:0]      walk_slot_q;
  logic     [Walks-1:0][7:0] walk_pushed_q;
  logic     [Walks-1:0][7:0] walk_retired_q;
  logic     [WalkW-1:0]      walk_q;
  logic     [WalkW-1:0]      walk_free;
  logic                      walk_free_valid;
  logic     [WalkW-1:0]      walk_done;
  logic                      walk_done_valid;
  logic                      pushed;

  assign busy   = state_q != RS_IDLE || !walk_free_valid;
  assign pushed = state_q == RS_MESSAGE && msg_ready;

  always_comb begin
    walk_free       = '0;
    walk_free_valid = 1'b0;
    walk_done       = '0;
    walk_done_valid = 1'b0;
    for (int w = Walks - 1; w >= 0; w--) begin
      if (!walk_valid_q[w]) begin
        walk_free       = WalkW'(w);
        walk_free_valid = 1'b1;
      end
      if (walk_valid_q[w] && walk_complete_q[w] && walk_retired_q[w] == walk_pushed_q[w]) begin
        walk_done       = WalkW'(w);
        walk_done_valid = 1'b1;
      end
    end
  end

  // Opcodes that gather payload
  function automatic logic sends_payload(input logic [7:0] opcode);
    return (opcode != WQE_READ) && (opcode != WQE_CMP_SWAP) && (opcode != WQE_FETCH_ADD);
  endfunction

  assign has_payload = sends_payload(hdr_q.opcode);
  assign rsp_payload = sends_payload(rec_rd_rsp.hdr.opcode);
  assign rsp_skip = rec_rd_rsp.hdr.flush || rec_rd_rsp.retired;

  // Byte offset of the restart PSN in the first record; later records start
  // from their beginning
  assign psn_offset = first_q ?
      (MLEN_W'(nr_psn_t'(psn_q - rec_rd_rsp.hdr.first_psn)) << (7 + pmtu_q)) : '0;

  // ---------------------------------------------------------------------------
  // Record read
  // ---------------------------------------------------------------------------

  assign rec_rd_valid = state_q == RS_READ;
  assign rec_rd.slot = slot_q;
  assign rec_rd.rec = rec_q;
  assign rec_rd_rsp_ready = state_q == RS_HEADER;

  // SGEs of a later record go straight to the lane, so the next record read
  // can start while they are still arriving. Only the first record of a walk
  // is held here for the offset search. A flushed record sends no message,
  // and neither does a record that an acknowledge retired after the restart
  // was decided, so their SGEs are dropped like those of a Read or an atomic.
  assign rec_sge_ready = forward_q ? (forward_drop_q || sge_ready) : (state_q == RS_SGES);

  // SGE search: every SGE whose end lies at or before the offset is passed
  always_comb begin
    for (int i = 0; i < MAX_SGE; i++) begin
      past[i] = (i < 32'(sge_count_q)) && (ends_q[i] <= offset_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Lane pushes
  // ---------------------------------------------------------------------------

  assign msg_valid = state_q == RS_MESSAGE;
  assign sge_valid = (state_q == RS_SEND_SGES) || (forward_q && !forward_drop_q && rec_sge_valid);
  assign commit_valid = (state_q == RS_COMMIT) && !skip_q;
  assign commit_count = has_payload ? 5'(sge_count_q - first_sge_q) : '0;

  always_comb begin
    msg           = '0;
    msg.slot      = slot_q;
    msg.epoch     = epoch_q;
    msg.op        = hdr_q.opcode;
    msg.pmtu      = pmtu_q;
    msg.psn       = first_q ? psn_q : hdr_q.first_psn;
    msg.offset    = offset_q;
    msg.length    = hdr_q.length;
    msg.raddr     = hdr_q.raddr;
    msg.rkey      = hdr_q.rkey;
    msg.imm       = hdr_q.imm;
    msg.swap_add  = hdr_q.swap_add;
    msg.compare   = hdr_q.compare;
    msg.solicited = hdr_q.solicited;
    msg.pd        = pd_q;
    msg.wr_id     = hdr_q.wr_id;
    msg.wqe_index = hdr_q.wqe_index;
    // A reissued Read starts past the responses already received
    if (hdr_q.opcode == WQE_READ && first_q) begin
      msg.raddr = {hdr_q.raddr[63:32] + 32'(low_q[32]), low_q[31:0]};
    end
  end

  // The first SGE sent starts inside the SGE that holds the offset
  always_comb begin
    sge = sges_q[emit_q];
    if (forward_q) begin
      sge = rec_sge.sge;
    end else if (emit_q == first_sge_q) begin
      sge.addr   = {sges_q[emit_q].addr[63:32] + 32'(low_q[32]), low_q[31:0]};
      sge.length = sges_q[emit_q].length - inner_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= RS_IDLE;
      slot_q         <= '0;
      rec_q          <= '0;
      psn_q          <= '0;
      first_q        <= 1'b0;
      pmtu_q         <= '0;
      pd_q           <= '0;
      epoch_q        <= '0;
      next_q         <= '0;
      next_valid_q   <= 1'b0;
      sum_q          <= '0;
      sge_count_q    <= '0;
      offset_q       <= '0;
      first_sge_q    <= '0;
      inner_q        <= '0;
      low_q          <= '0;
      emit_q         <= '0;
      forward_q      <= 1'b0;
      forward_drop_q <= 1'b0;
      skip_q         <= 1'b0;
    end else begin
      unique case (state_q)
        RS_IDLE: begin
          if (start_valid) begin
            state_q <= RS_READ;
            slot_q  <= start_slot;
            rec_q   <= start_rec;
            psn_q   <= start_psn;
            pmtu_q  <= start_pmtu;
            pd_q    <= start_pd;
            epoch_q <= start_epoch;
            first_q <= 1'b1;
          end
        end
        RS_READ: begin
          if (rec_rd_ready) begin
            state_q <= RS_HEADER;
          end
        end
        RS_HEADER: begin
          if (rec_rd_rsp_valid) begin
            next_q       <= rec_rd_rsp.next;
            next_valid_q <= rec_rd_rsp.next_valid;
            sum_q        <= '0;
            sge_count_q  <= '0;
            offset_q     <= psn_offset;
            forward_q    <= !first_q;
            skip_q       <= rsp_skip;
            state_q      <= (rec_rd_rsp.hdr.num_sge == '0) ? RS_FIND : RS_SGES;
            // A later record is sent from its start, so it needs no search
            if (!first_q) begin
              forward_drop_q <= !rsp_payload || rsp_skip;
              sge_count_q    <= rec_rd_rsp.hdr.num_sge;
              first_sge_q    <= '0;
              emit_q         <= '0;
              state_q        <= rsp_skip ? RS_COMMIT : RS_MESSAGE;
            end
          end
        end
        RS_SGES: begin
          if (rec_sge_valid) begin
            sum_q       <= sum_q + rec_sge.sge.length;
            sge_count_q <= sge_count_q + 1'b1;
            if (rec_sge.last) begin
              state_q <= RS_FIND;
            end
          end
        end
        RS_FIND: begin
          // Count of SGEs wholly before the offset picks the first one sent
          first_sge_q <= 5'($countones(past));
          state_q     <= RS_ADJUST;
        end
        RS_ADJUST: begin
          if (first_sge_q != '0) begin
            inner_q <= offset_q - ends_q[first_sge_q-1];
            low_q   <= {1'b0, sges_q[first_sge_q].addr[31:0]} +
                {1'b0, offset_q - ends_q[first_sge_q-1]};
          end else begin
            inner_q <= offset_q;
            low_q   <= {1'b0, sges_q[0].addr[31:0]} + {1'b0, offset_q};
          end
          if (hdr_q.opcode == WQE_READ) begin
            low_q <= {1'b0, hdr_q.raddr[31:0]} + {1'b0, offset_q};
          end
          emit_q  <= first_sge_q;
          state_q <= skip_q ? RS_COMMIT : RS_MESSAGE;
        end
        RS_MESSAGE: begin
          if (msg_ready) begin
            state_q <= (!forward_q && has_payload && emit_q < sge_count_q) ?
                RS_SEND_SGES : RS_COMMIT;
          end
        end
        RS_SEND_SGES: begin
          if (sge_ready) begin
            emit_q <= emit_q + 1'b1;
            if (emit_q + 1'b1 == sge_count_q) begin
              state_q <= RS_COMMIT;
            end
          end
        end
        default: begin
          if (commit_ready || skip_q) begin
            first_q <= 1'b0;
            rec_q   <= next_q;
            state_q <= next_valid_q ? RS_READ : RS_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Walks in the lane
  // ---------------------------------------------------------------------------

  // The engine takes the next restart as soon as a walk has pushed its last
  // message, and the walk's slot is resumed once the lane has retired all of
  // them. A slot has at most one walk here, because the slice pipeline holds
  // its next restart until the resume, so retirements are matched by slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_q    <= '0;
      walk_complete_q <= '0;
      walk_q          <= '0;
      for (int w = 0; w < Walks; w++) begin
        walk_slot_q[w]    <= '0;
        walk_pushed_q[w]  <= '0;
        walk_retired_q[w] <= '0;
      end
    end else begin
      if (state_q == RS_IDLE && start_valid) begin
        walk_q                     <= walk_free;
        walk_valid_q[walk_free]    <= 1'b1;
        walk_complete_q[walk_free] <= 1'b0;
        walk_slot_q[walk_free]     <= start_slot;
        walk_pushed_q[walk_free]   <= '0;
        walk_retired_q[walk_free]  <= '0;
      end
      if (pushed) begin
        walk_pushed_q[walk_q] <= walk_pushed_q[walk_q] + 1'b1;
      end
      if (state_q == RS_COMMIT && (commit_ready || skip_q) && !next_valid_q) begin
        walk_complete_q[walk_q] <= 1'b1;
      end
      for (int w = 0; w < Walks; w++) begin
        if (lane_done && walk_valid_q[w] && walk_slot_q[w] == lane_done_slot) begin
          walk_retired_q[w] <= walk_retired_q[w] + 1'b1;
        end
      end
      if (finish_valid && finish_ready) begin
        walk_valid_q[walk_done] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == RS_HEADER && rec_rd_rsp_valid) begin
      hdr_q <= rec_rd_rsp.hdr;
    end
    if (state_q == RS_SGES && rec_sge_valid) begin
      sges_q[sge_count_q] <= rec_sge.sge;
      ends_q[sge_count_q] <= sum_q + rec_sge.sge.length;
    end
  end

  assign finish_valid = walk_done_valid;
  assign finish_slot  = walk_slot_q[walk_done];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> state_q == RS_IDLE)
  else $error("nr_req_restart started while busy");

  sges_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RS_SGES && rec_sge_valid |-> 32'(sge_count_q) < MAX_SGE)
  else $error("nr_req_restart record with more than %0d SGEs", MAX_SGE);

  function automatic logic [Walks-1:0] walks_of(nr_slot_t slot);
    logic [Walks-1:0] found;
    for (int w = 0; w < Walks; w++) begin
      found[w] = walk_valid_q[w] && walk_slot_q[w] == slot;
    end
    return found;
  endfunction

  logic [Walks-1:0] unretired;
  for (genvar w = 0; w < Walks; w++) begin : g_unretired
    assign unretired[w] = walk_retired_q[w] != walk_pushed_q[w];
  end

  retired_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) lane_done |-> (walks_of(
      lane_done_slot
  ) & unretired) != '0)
  else $error("nr_req_restart lane retired a message it was not given");

  // SGEs are forwarded only outside the first record of a walk, and nr_rtx
  // finishes the SGEs of one record before it answers the next read
  logic forward_open_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_open_q <= 1'b0;
    end else if (state_q == RS_HEADER && rec_rd_rsp_valid) begin
      forward_open_q <= !first_q && rec_rd_rsp.hdr.num_sge != '0;
    end else if (forward_q && rec_sge_valid && rec_sge_ready && rec_sge.last) begin
      forward_open_q <= 1'b0;
    end
  end

  forward_outside_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      forward_q |-> state_q != RS_SGES && state_q != RS_SEND_SGES)
  else $error("nr_req_restart forwarded SGEs inside the first record");

  header_after_sges :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RS_HEADER && rec_rd_rsp_valid |-> !forward_open_q)
  else $error("nr_req_restart record header before the SGEs of the last one");

  one_walk_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> walks_of(start_slot) == '0)
  else $error("nr_req_restart second walk for slot %0d", start_slot);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
