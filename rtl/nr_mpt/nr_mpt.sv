// =============================================================================
// nr_mpt.sv
// Memory key table and address translation
// =============================================================================

module nr_mpt
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type xlat_req_t = nr_xlat_req_t,
    parameter type xlat_rsp_t = nr_xlat_rsp_t,
    parameter type mr_cmd_t = nr_mr_cmd_t,
    parameter type mr_done_t = nr_mr_done_t
) (
    input logic clk,
    input logic rst_n,

    // REG_MR and DEREG_MR from nr_cmd
    input  logic     mr_cmd_valid,
    output logic     mr_cmd_ready,
    input  mr_cmd_t  mr_cmd,
    output logic     mr_done_valid,
    output mr_done_t mr_done,

    // Translation clients
    input  logic      [NUM_XLAT-1:0] xlat_req_valid,
    output logic      [NUM_XLAT-1:0] xlat_req_ready,
    input  xlat_req_t [NUM_XLAT-1:0] xlat_req,
    output logic      [NUM_XLAT-1:0] xlat_rsp_valid,
    input  logic      [NUM_XLAT-1:0] xlat_rsp_ready,
    output xlat_rsp_t [NUM_XLAT-1:0] xlat_rsp,

    // Page-table reads
    output logic            pt_rd_req_valid,
    input  logic            pt_rd_req_ready,
    output nr_dma_rd_req_t  pt_rd_req,
    input  logic            pt_rd_data_valid,
    output logic            pt_rd_data_ready,
    input  nr_dma_rd_data_t pt_rd_data,

    // Translation epoch, answers given under it and host accesses
    // outstanding under each value
    output logic                dma_epoch,
    output logic [NUM_XLAT-1:0] dma_answer,
    output logic [  PLEN_W-1:0] dma_answer_len,
    input  logic [         1:0] dma_epoch_busy,

    output logic [CNT_MPT_NUM-1:0][STAT_W-1:0] counters
);

  // FIFO levels are left open where credits already bound a queue.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned Entries = 2 * Cfg.mpt_misses;
  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned KeyIndexWidth = $clog2(Cfg.num_keys);
  localparam int unsigned ClientWidth = $clog2(NUM_XLAT);
  localparam int unsigned GenWidth = 8;
  localparam int unsigned QueueDepth = 4;

  if (Cfg.num_keys != 2 ** KeyIndexWidth) begin : g_bad_keys
    $error("nr_mpt needs a power-of-two key table");
  end

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------

  // A parked request is stored in this form and replays through the key
  // check with its remaining span.
  typedef struct packed {
    logic [ClientWidth-1:0] client;
    nr_slot_t               slot;
    nr_tag_t                tag;
    logic [31:0]            key;
    logic [PD_W-1:0]        pd;
    logic [3:0] access;
    logic [63:0]            va;
    logic [MLEN_W-1:0]      len;
  } context_t;

  typedef struct packed {
    context_t              request;
    logic [EntryWidth-1:0] entry;
    logic                  replay;
    nr_xlat_status_e       status;
    nr_page_size_e         page_size;
    logic [GenWidth-1:0]   gen;
    logic [63:0]           pt_base;
    logic [63:0]           offset;
    logic [51:0]           last_page;
  } item_t;

  typedef struct packed {
    logic [GenWidth-1:0] gen;
    nr_mr_entry_t        entry;
  } key_row_t;

  function automatic logic [63:0] page_mask(nr_page_size_e size);
    case (size)
      PAGE_2M: return 64'h1f_ffff;
      PAGE_1G: return 64'h3fff_ffff;
      default: return 64'hfff;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Client inputs
  // ---------------------------------------------------------------------------

  context_t [NUM_XLAT-1:0] request_in;
  context_t [NUM_XLAT-1:0] request;
  logic     [NUM_XLAT-1:0] request_valid;
  logic     [NUM_XLAT-1:0] request_take;

  for (genvar client = 0; client < NUM_XLAT; client++) begin : g_client
    always_comb begin
      request_in[client]        = '0;
      request_in[client].client = ClientWidth'(client);
      request_in[client].slot   = xlat_req[client].slot;
      request_in[client].tag    = xlat_req[client].tag;
      request_in[client].key    = xlat_req[client].key;
      request_in[client].pd     = xlat_req[client].pd;
      request_in[client].access = xlat_req[client].access;
      request_in[client].va     = xlat_req[client].va;
      request_in[client].len    = xlat_req[client].len;
    end

    nr_skid #(
        .T(context_t)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (xlat_req_valid[client]),
        .in_ready (xlat_req_ready[client]),
        .in_data  (request_in[client]),
        .out_valid(request_valid[client]),
        .out_ready(request_take[client]),
        .out_data (request[client])
    );
  end

  // ---------------------------------------------------------------------------
  // Key table commands
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_READ,
    CMD_CHECK,
    CMD_DRAIN,
    CMD_FENCE,
    CMD_DONE
  } cmd_state_e;

  cmd_state_e                     cmd_state_q;
  mr_cmd_t                        cmd_q;
  logic                           cmd_error_q;
  logic                           cmd_uses_port;
  logic                           cmd_write;
  key_row_t                       cmd_row;
  key_row_t                       key_rdata;
  logic                           dereg_active;
  logic       [KeyIndexWidth-1:0] cmd_index;
  logic                           key_in_flight;
  logic                           mr_done_valid_q;
  logic       [ Cfg.num_keys-1:0] key_valid_q;
  logic                           open_q;
  logic                           epoch_q;

  assign cmd_index     = KeyIndexWidth'(cmd_q.key[31:8]);
  assign cmd_uses_port = (cmd_state_q == CMD_READ) || cmd_write;
  assign dereg_active  = (cmd_state_q == CMD_DRAIN);
  assign mr_cmd_ready  = (cmd_state_q == CMD_IDLE) && open_q;

  // A new key keeps the row's generation count and bumps it, so no cached
  // translation of an earlier registration can match it.
  always_comb begin
    logic present;
    present   = key_valid_q[cmd_index];
    cmd_write = 1'b0;
    cmd_row   = key_rdata;
    if (cmd_state_q == CMD_CHECK) begin
      if (cmd_q.op == MR_REG && !present) begin
        cmd_write             = 1'b1;
        cmd_row.entry         = cmd_q.entry;
        cmd_row.entry.valid   = 1'b1;
        cmd_row.entry.variant = cmd_q.key[7:0];
        cmd_row.gen           = key_rdata.gen + 1'b1;
      end else if (cmd_q.op == MR_DEREG && present && key_rdata.entry.variant == cmd_q.key[7:0]) begin
        cmd_write           = 1'b1;
        cmd_row.entry.valid = 1'b0;
        cmd_row.gen         = key_rdata.gen + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_state_q     <= CMD_IDLE;
      cmd_error_q     <= 1'b0;
      mr_done_valid_q <= 1'b0;
    end else begin
      mr_done_valid_q <= 1'b0;
      case (cmd_state_q)
        CMD_IDLE: begin
          if (mr_cmd_valid && mr_cmd_ready) begin
            cmd_state_q <= CMD_READ;
          end
        end
        CMD_READ: cmd_state_q <= CMD_CHECK;
        CMD_CHECK: begin
          cmd_error_q <= !cmd_write;
          cmd_state_q <= (cmd_write && cmd_q.op == MR_DEREG) ? CMD_DRAIN : CMD_DONE;
        end
        CMD_DRAIN: begin
          if (!key_in_flight && !dma_epoch_busy[!epoch_q]) begin
            cmd_state_q <= CMD_FENCE;
          end
        end
        CMD_FENCE: begin
          if (!dma_epoch_busy[!epoch_q]) begin
            cmd_state_q <= CMD_DONE;
          end
        end
        default: begin
          mr_done_valid_q <= 1'b1;
          cmd_state_q     <= CMD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (mr_cmd_valid && mr_cmd_ready) begin
      cmd_q <= mr_cmd;
    end
  end

  // The epoch flips after the last answer under the key has entered its
  // answer queue. Every answer carries the epoch it was pushed under, and
  // nr_dma counts its bytes from that push until the client's host access
  // under it ends or the client releases the piece, so the command then waits
  // for every piece translated before the flip.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
    end else if (cmd_state_q == CMD_DRAIN && !key_in_flight && !dma_epoch_busy[!epoch_q]) begin
      epoch_q <= !epoch_q;
    end
  end

  assign dma_epoch = epoch_q;

  // Valid bits live in flops so that reset clears the table without a sweep
  // of the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= '0;
      open_q      <= 1'b0;
    end else begin
      open_q <= 1'b1;
      if (cmd_write) begin
        key_valid_q[cmd_index] <= (cmd_q.op == MR_REG);
      end
    end
  end

  always_comb begin
    mr_done       = '0;
    mr_done.key   = cmd_q.key;
    mr_done.error = cmd_error_q;
  end

  assign mr_done_valid = mr_done_valid_q;

  // ---------------------------------------------------------------------------
  // Request selection
  // ---------------------------------------------------------------------------

  logic                       replay_valid;
  logic                       replay_take;
  context_t                   replay_request;
  logic     [ EntryWidth-1:0] replay_entry;
  logic                       replay_walk_error;
  logic                       entry_free;
  logic     [ EntryWidth-1:0] free_entry;
  logic     [   NUM_XLAT-1:0] client_full;
  logic                       alloc_valid;
  logic     [   NUM_XLAT-1:0] rr_request;
  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic     [   NUM_XLAT-1:0] rr_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic     [ClientWidth-1:0] rr_index;
  logic                       new_pick;
  logic     [ClientWidth-1:0] new_client;
  logic                       front_room;
  logic                       select_valid;
  context_t                   select_request;
  logic     [            2:0] queue_count;
  logic                       stage1_valid_q;
  logic                       stage2_valid_q;

  assign front_room = (32'(queue_count) + 32'(stage1_valid_q) + 32'(stage2_valid_q) < QueueDepth) &&
      !cmd_uses_port;

  // Restart requests go first so a retransmission never waits behind
  // gathers. Replays come next, because their entries hold back requests of
  // the same client and slot.
  always_comb begin
    rr_request = request_valid & ~client_full;
    rr_request[XLAT_RESTART] = 1'b0;
  end

  nr_rr_arb #(
      .Width(NUM_XLAT)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rr_request),
      .advance    (alloc_valid && new_client != ClientWidth'(XLAT_RESTART)),
      .grant      (rr_grant),
      .grant_index(rr_index)
  );

  always_comb begin
    logic restart_ready;
    restart_ready = request_valid[XLAT_RESTART] && !client_full[XLAT_RESTART] && entry_free;
    new_client = restart_ready ? ClientWidth'(XLAT_RESTART) : rr_index;
    new_pick      = front_room && entry_free && (restart_ready || !replay_valid) &&
        (restart_ready || rr_request != '0);
    replay_take = front_room && replay_valid && !restart_ready;
    alloc_valid = new_pick;
    select_valid = new_pick || replay_take;
    select_request = replay_take ? replay_request : request[new_client];
    request_take = '0;
    if (new_pick) begin
      request_take[new_client] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Key table
  // ---------------------------------------------------------------------------

  nr_ram_sp #(
      .Depth(Cfg.num_keys),
      .Width($bits(key_row_t))
  ) u_keys (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (select_valid || cmd_uses_port),
      .we   (cmd_write),
      .addr (cmd_uses_port ? cmd_index : KeyIndexWidth'(select_request.key[31:8])),
      .wdata(cmd_row),
      .rdata(key_rdata)
  );

  // ---------------------------------------------------------------------------
  // Key checks
  // ---------------------------------------------------------------------------

  context_t                  stage1_request_q;
  logic     [EntryWidth-1:0] stage1_entry_q;
  logic                      stage1_replay_q;
  logic                      stage1_walk_error_q;
  logic                      stage1_key_valid_q;
  context_t                  stage2_request_q;
  logic     [EntryWidth-1:0] stage2_entry_q;
  logic                      stage2_replay_q;
  logic                      stage2_walk_error_q;
  key_row_t                  stage2_row_q;
  logic                      stage2_key_ok_q;
  logic     [          64:0] stage2_end_q;
  logic     [          64:0] stage2_limit_q;
  logic     [          64:0] stage2_span_q;
  item_t                     item;
  logic                      key_error;

  // Stage 1 checks the key, PD and rights and forms both ends of the range
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= select_valid;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      stage1_request_q    <= select_request;
      stage1_entry_q      <= replay_take ? replay_entry : free_entry;
      stage1_replay_q     <= replay_take;
      stage1_walk_error_q <= replay_take && replay_walk_error;
      stage1_key_valid_q  <= key_valid_q[KeyIndexWidth'(select_request.key[31:8])];
    end
    if (stage1_valid_q) begin
      stage2_request_q <= stage1_request_q;
      stage2_entry_q <= stage1_entry_q;
      stage2_replay_q <= stage1_replay_q;
      stage2_walk_error_q <= stage1_walk_error_q;
      stage2_row_q <= key_rdata;
      stage2_key_ok_q     <= stage1_key_valid_q &&
          (key_rdata.entry.variant == stage1_request_q.key[7:0]);
      stage2_end_q <= 65'(stage1_request_q.va) + 65'(stage1_request_q.len);
      stage2_limit_q <= 65'(key_rdata.entry.base_va) + 65'(key_rdata.entry.length);
      stage2_span_q <= 65'(key_rdata.entry.base_va & page_mask(
          key_rdata.entry.page_size
      )) + 65'(key_rdata.entry.length);
    end
  end

  // Stage 2 compares the range and finds the offset from the region's first
  // page boundary and the region's last page
  always_comb begin
    // Valid, variant and length were used in stage 1
    // verilator lint_off UNUSEDSIGNAL
    nr_mr_entry_t entry;
    logic [64:0] span_end;
    // verilator lint_on UNUSEDSIGNAL
    entry          = stage2_row_q.entry;
    span_end       = stage2_span_q - 65'd1;
    item           = '0;
    item.request   = stage2_request_q;
    item.entry     = stage2_entry_q;
    item.replay    = stage2_replay_q;
    item.page_size = entry.page_size;
    item.gen       = stage2_row_q.gen;
    item.pt_base   = entry.pt_base;
    item.offset    = stage2_request_q.va - (entry.base_va & ~page_mask(entry.page_size));
    case (entry.page_size)
      PAGE_2M: item.last_page = 52'(span_end >> 21);
      PAGE_1G: item.last_page = 52'(span_end >> 30);
      default: item.last_page = 52'(span_end >> 12);
    endcase
    if (!stage2_key_ok_q) begin
      item.status = XLAT_BAD_KEY;
    end else if (entry.pd != stage2_request_q.pd) begin
      item.status = XLAT_BAD_PD;
    end else if (stage2_request_q.va < entry.base_va || stage2_end_q > stage2_limit_q) begin
      item.status = XLAT_BAD_BOUNDS;
    end else if ((stage2_request_q.access & ~entry.access) != '0) begin
      item.status = XLAT_BAD_ACCESS;
    end else if (stage2_walk_error_q) begin
      item.status = XLAT_BAD_PTE;
    end else begin
      item.status = XLAT_OK;
    end
  end

  assign key_error = stage2_valid_q && (item.status != XLAT_OK) && (item.status != XLAT_BAD_PTE);

  // ---------------------------------------------------------------------------
  // Translation
  // ---------------------------------------------------------------------------

  logic [1:0] xlat_events;

  nr_mpt_xlat #(
      .Cfg       (Cfg),
      .item_t    (item_t),
      .context_t (context_t),
      .xlat_rsp_t(xlat_rsp_t),
      .Entries   (Entries),
      .GenWidth  (GenWidth)
  ) u_xlat (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (alloc_valid),
      .alloc_client     (new_client),
      .alloc_slot       (request[new_client].slot),
      .alloc_key_index  (KeyIndexWidth'(request[new_client].key[31:8])),
      .entry_free       (entry_free),
      .free_entry       (free_entry),
      .client_full      (client_full),
      .item_valid       (stage2_valid_q),
      .item             (item),
      .queue_count      (queue_count),
      .replay_valid     (replay_valid),
      .replay_take      (replay_take),
      .replay_request   (replay_request),
      .replay_entry     (replay_entry),
      .replay_walk_error(replay_walk_error),
      .dereg_active     (dereg_active),
      .dereg_key_index  (cmd_index),
      .key_in_flight    (key_in_flight),
      .epoch            (epoch_q),
      .answer_push      (dma_answer),
      .answer_len       (dma_answer_len),
      .xlat_rsp_valid   (xlat_rsp_valid),
      .xlat_rsp_ready   (xlat_rsp_ready),
      .xlat_rsp         (xlat_rsp),
      .pt_rd_req_valid  (pt_rd_req_valid),
      .pt_rd_req_ready  (pt_rd_req_ready),
      .pt_rd_req        (pt_rd_req),
      .pt_rd_data_valid (pt_rd_data_valid),
      .pt_rd_data_ready (pt_rd_data_ready),
      .pt_rd_data       (pt_rd_data),
      .events           (xlat_events)
  );

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------

  // Page walks, key errors, pieces returned, page-table read errors
  logic [CNT_MPT_NUM-1:0][STAT_W-1:0] counters_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_q <= '0;
    end else begin
      if (pt_rd_req_valid && pt_rd_req_ready) begin
        counters_q[0] <= counters_q[0] + 1'b1;
      end
      if (key_error) begin
        counters_q[1] <= counters_q[1] + 1'b1;
      end
      if (xlat_events[0]) begin
        counters_q[2] <= counters_q[2] + 1'b1;
      end
      if (xlat_events[1]) begin
        counters_q[3] <= counters_q[3] + 1'b1;
      end
    end
  end

  assign counters = counters_q;
  // verilator lint_on PINCONNECTEMPTY


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  for (genvar client = 0; client < NUM_XLAT; client++) begin : g_check
    request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        xlat_req_valid[client] && !xlat_req_ready[client] |=> xlat_req_valid[client] && $stable(
        xlat_req[client]
    ))
    else $error("nr_mpt client %0d request changed before acceptance", client);
  end

  queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q |-> 32'(queue_count) < QueueDepth)
  else $error("nr_mpt translation queue overflow");

  command_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mr_cmd_valid && !mr_cmd_ready |=> mr_cmd_valid && $stable(
      mr_cmd
  ))
  else $error("nr_mpt command changed before acceptance");

  command_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_state_q == CMD_IDLE && !(mr_cmd_valid && mr_cmd_ready) |=> cmd_state_q == CMD_IDLE)
  else $error("nr_mpt command started without a handshake");

  port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_uses_port && select_valid))
  else $error("nr_mpt key table used twice in one cycle");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
