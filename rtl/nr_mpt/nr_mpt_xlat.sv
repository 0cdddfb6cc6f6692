// =============================================================================
// nr_mpt_xlat.sv
// Translation cache, piece cutter and page walks
// =============================================================================

module nr_mpt_xlat
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg        = NR_CFG_DEFAULT,
    parameter type         item_t     = logic,
    parameter type         context_t  = logic,
    parameter type         xlat_rsp_t = nr_xlat_rsp_t,
    parameter int unsigned Entries    = 32,
    parameter int unsigned GenWidth   = 8
) (
    input logic clk,
    input logic rst_n,

    // Entry allocation for new requests
    input  logic                                alloc_valid,
    input  logic     [    $clog2(NUM_XLAT)-1:0] alloc_client,
    input  nr_slot_t                            alloc_slot,
    input  logic     [$clog2(Cfg.num_keys)-1:0] alloc_key_index,
    output logic                                entry_free,
    output logic     [     $clog2(Entries)-1:0] free_entry,
    output logic     [            NUM_XLAT-1:0] client_full,

    // Checked requests
    input  logic        item_valid,
    input  item_t       item,
    output logic  [2:0] queue_count,

    // Replays of parked requests
    output logic                           replay_valid,
    input  logic                           replay_take,
    output context_t                       replay_request,
    output logic     [$clog2(Entries)-1:0] replay_entry,
    output logic                           replay_walk_error,

    // Deregistration
    input  logic                            dereg_active,
    input  logic [$clog2(Cfg.num_keys)-1:0] dereg_key_index,
    output logic                            key_in_flight,

    // Answers stamped with the epoch and counted at the push
    input  logic                epoch,
    output logic [NUM_XLAT-1:0] answer_push,
    output logic [  PLEN_W-1:0] answer_len,

    // Translation clients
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

    output logic [1:0] events
);

  // FIFO levels are left open where credits already bound a queue.
  // verilator lint_off PINCONNECTEMPTY

  localparam int unsigned EntryWidth = $clog2(Entries);
  localparam int unsigned KeyIndexWidth = $clog2(Cfg.num_keys);
  localparam int unsigned ClientWidth = $clog2(NUM_XLAT);
  localparam int unsigned Ways = Cfg.xlat_ways;
  localparam int unsigned Sets = Cfg.xlat_entries / Cfg.xlat_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned PageWidth = 52;
  localparam int unsigned TagPageWidth = PageWidth - SetWidth;
  localparam int unsigned LinePages = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned ClientReserve = Entries / (2 * NUM_XLAT);

  // Answer order per client. The Read client matches every answer to its
  // request by tag, so its requests are independent. Placement needs order
  // only per slot. The gather lanes and the read-response placement take
  // their answers in request order, because they pack or place bytes in that
  // order.
  localparam logic [NUM_XLAT-1:0] Unordered = NUM_XLAT'(1) << XLAT_RDAT;
  localparam logic [NUM_XLAT-1:0] SlotOrdered = NUM_XLAT'(1) << XLAT_PLACE;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [PageWidth-1:0] page_t;

  typedef struct packed {
    logic [KeyIndexWidth-1:0] key_index;
    logic [GenWidth-1:0]      gen;
    logic [TagPageWidth-1:0]  page;
  } tag_t;

  typedef struct packed {
    tag_t        tag;
    logic [51:0] frame;
  } way_row_t;

  typedef struct packed {
    entry_t      entry;
    logic [63:0] addr;
  } walk_t;

  // Only the low bits of the page and key select the set
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SetWidth-1:0] set_of(page_t page, logic [KeyIndexWidth-1:0] key_index);
    return page[SetWidth-1:0] ^ SetWidth'(key_index);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [63:0] page_mask(nr_page_size_e size);
    case (size)
      PAGE_2M: return 64'h1f_ffff;
      PAGE_1G: return 64'h3fff_ffff;
      default: return 64'hfff;
    endcase
  endfunction

  function automatic page_t page_of(logic [63:0] offset, nr_page_size_e size);
    case (size)
      PAGE_2M: return page_t'(offset >> 21);
      PAGE_1G: return page_t'(offset >> 30);
      default: return page_t'(offset >> 12);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // Every request in the unit owns an entry from acceptance to its last
  // piece. A parked entry holds back later requests of its client and slot
  // through the dependency masks.
  logic     [ Entries-1:0]                    busy_q;
  logic     [ Entries-1:0]                    held_q;
  logic     [ Entries-1:0]                    parked_q;
  logic     [ Entries-1:0]                    walk_pending_q;
  logic     [ Entries-1:0]                    walk_error_q;
  logic     [ Entries-1:0]                    dropped_q;
  logic     [ Entries-1:0]                    passed_q;
  logic     [ Entries-1:0]                    replaying_q;
  logic     [ Entries-1:0][      Entries-1:0] depends_q;
  logic     [ Entries-1:0][  ClientWidth-1:0] client_q;
  nr_slot_t [ Entries-1:0]                    slot_q;
  logic     [ Entries-1:0][KeyIndexWidth-1:0] key_index_q;
  logic     [ Entries-1:0][     GenWidth-1:0] gen_q;
  page_t    [ Entries-1:0]                    line_page_q;
  logic     [ Entries-1:0]                    runnable;
  // Arbiter indexes are used, their one-hot grants are not
  // verilator lint_off UNUSEDSIGNAL
  logic     [ Entries-1:0]                    free_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic     [ Entries-1:0]                    key_match;
  logic     [ Entries-1:0]                    key_walk_match;
  logic     [ Entries-1:0]                    same_line;
  logic                                       walk_done;
  entry_t                                     walk_done_entry;
  logic                                       walk_failed;
  logic     [ Entries-1:0]                    done_line;
  logic     [NUM_XLAT-1:0]                    client_credit;
  logic     [NUM_XLAT-1:0][     EntryWidth:0] client_count_q;
  logic                                       complete;
  entry_t                                     complete_entry;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      key_match[entry] = busy_q[entry] && (key_index_q[entry] == dereg_key_index);
      key_walk_match[entry] = key_match[entry] && walk_pending_q[entry];
    end
  end

  // A deregistration also waits for requests that passed the key check before
  // it, because any of them can still miss. Each one either finishes or parks
  // and then fails the check on its replay.
  assign key_in_flight = ((key_match & (walk_pending_q | passed_q)) != '0);

  nr_prio_arb #(
      .Width(Entries)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (~busy_q),
      .grant      (free_grant),
      .grant_index(free_entry)
  );

  assign entry_free = (busy_q != '1);

  // Entries per client
  // A client that stops taking answers parks its requests and keeps their
  // entries. Each client therefore keeps a reserve of free entries that the
  // others cannot take, so stalled clients never starve the rest.
  logic [NUM_XLAT-1:0][EntryWidth:0] client_need;
  logic [EntryWidth:0]               free_count;

  for (genvar client = 0; client < NUM_XLAT; client++) begin : g_count
    logic take;
    logic leave;

    assign take  = alloc_valid && alloc_client == ClientWidth'(client);
    assign leave = complete && client_q[complete_entry] == ClientWidth'(client);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        client_count_q[client] <= '0;
      end else begin
        client_count_q[client] <= client_count_q[client] + (EntryWidth + 1)'(take) -
            (EntryWidth + 1)'(leave);
      end
    end

    assign client_need[client] = (32'(client_count_q[client]) < ClientReserve) ?
        (EntryWidth + 1)'(ClientReserve - 32'(client_count_q[client])) : '0;
  end

  always_comb begin
    logic [31:0] held;
    logic [31:0] reserved;
    held = '0;
    for (int unsigned client = 0; client < NUM_XLAT; client++) begin
      held += 32'(client_count_q[client]);
    end
    free_count = (EntryWidth + 1)'(32'(Entries) - held);
    for (int unsigned client = 0; client < NUM_XLAT; client++) begin
      reserved = '0;
      for (int unsigned other = 0; other < NUM_XLAT; other++) begin
        if (other != client) begin
          reserved += 32'(client_need[other]);
        end
      end
      client_full[client] = 32'(free_count) <= reserved;
    end
  end

  // ---------------------------------------------------------------------------
  // Cutter
  // ---------------------------------------------------------------------------

  item_t                     head;
  logic                      head_valid;
  logic                      head_pop;
  logic                      started_q;
  logic  [        63:0]      va_q;
  logic  [        63:0]      offset_q;
  logic  [  MLEN_W-1:0]      remaining_q;
  logic  [        63:0]      cut_va;
  logic  [        63:0]      cut_offset;
  logic  [  MLEN_W-1:0]      cut_remaining;
  logic  [        12:0]      to_boundary;
  logic                      cut_last;
  logic  [        12:0]      cut_len;
  logic                      cut_single;
  logic  [ Entries-1:0]      depends_on;
  logic                      cut_depends;
  logic                      suppress;
  logic                      park_dependent;
  logic                      park_credit;
  logic                      park;
  logic                      emit;
  logic                      probe;
  logic  [         2:0]      cut_line_last;
  page_t                     cut_page;
  logic  [SetWidth-1:0]      cut_set;
  logic  [NUM_XLAT-1:0][2:0] credit_q;
  logic  [NUM_XLAT-1:0]      out_pop;

  nr_fifo #(
      .T    (item_t),
      .Depth(4)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(item_valid),
      .push_ready(),
      .push_data (item),
      .pop_valid (head_valid),
      .pop_ready (head_pop),
      .pop_data  (head),
      .count     (queue_count)
  );

  always_comb begin
    cut_va        = started_q ? va_q : head.request.va;
    cut_offset    = started_q ? offset_q : head.offset;
    cut_remaining = started_q ? remaining_q : head.request.len;
    to_boundary   = 13'd4096 - 13'(cut_va[11:0]);
    cut_last      = (cut_remaining <= MLEN_W'(to_boundary));
    cut_len       = cut_last ? 13'(cut_remaining) : to_boundary;
    cut_single    = (head.status != XLAT_OK) || (head.request.len == '0);
    cut_page      = page_of(cut_offset, head.page_size);
    cut_set       = set_of(cut_page, KeyIndexWidth'(head.request.key[31:8]));
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      depends_on[entry] = busy_q[entry] && held_q[entry] && (entry != 32'(head.entry)) &&
          !Unordered[head.request.client] && (client_q[entry] == head.request.client) &&
          (!SlotOrdered[head.request.client] || (slot_q[entry] == head.request.slot));
    end
    cut_depends = !head.replay && !started_q && (depends_on != '0);
    park_dependent = head_valid && !suppress && cut_depends;
    park_credit = head_valid && !suppress && !cut_depends && (credit_q[head.request.client] == '0);
    park = park_dependent || park_credit;
    emit = head_valid && !suppress && !cut_depends && (credit_q[head.request.client] != '0);
    // A request that parks behind another still looks up its first piece,
    // so that its walk runs while the earlier entry waits on its own.
    probe = park_dependent && !cut_single;
    cut_line_last = (head.last_page[PageWidth-1:3] == cut_page[PageWidth-1:3]) ?
        head.last_page[2:0] : 3'd7;
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  logic                                  look_valid_q;
  logic                                  look_probe_q;
  logic                                  look_probe;
  logic                                  probe_miss;
  logic     [         2:0]               look_line_last_q;
  // The key check results and offsets of a looked-up item are not all used
  // verilator lint_off UNUSEDSIGNAL
  item_t                                 look_item_q;
  // verilator lint_on UNUSEDSIGNAL
  logic     [        63:0]               look_va_q;
  logic     [        63:0]               look_offset_q;
  logic     [  MLEN_W-1:0]               look_remaining_q;
  logic     [        12:0]               look_len_q;
  logic                                  look_last_q;
  logic                                  look_single_q;
  page_t                                 look_page_q;
  logic     [    Ways-1:0]               look_ways_valid_q;
  logic     [    Sets-1:0][    Ways-1:0] way_valid_q;
  logic     [    Sets-1:0][WayWidth-1:0] victim_q;
  way_row_t [    Ways-1:0]               way_rdata;
  logic     [    Ways-1:0]               way_hit;
  logic                                  hit;
  logic     [        51:0]               hit_frame;
  logic                                  miss;
  logic                                  answer;
  tag_t                                  look_tag;

  // Fill write port
  logic                                  fill_write;
  logic     [SetWidth-1:0]               fill_set;
  logic     [WayWidth-1:0]               fill_way;
  way_row_t                              fill_row;

  for (genvar way = 0; way < Ways; way++) begin : g_way
    nr_ram_1r1w #(
        .Depth(Sets),
        .Width($bits(way_row_t))
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (fill_write && fill_way == WayWidth'(way)),
        .waddr(fill_set),
        .wdata(fill_row),
        .re   ((emit || probe) && !cut_single),
        .raddr(cut_set),
        .rdata(way_rdata[way])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
      look_probe_q <= 1'b0;
    end else begin
      look_valid_q <= emit || probe;
      look_probe_q <= probe;
    end
  end

  always_ff @(posedge clk) begin
    if (emit || probe) begin
      look_item_q       <= head;
      look_line_last_q  <= cut_line_last;
      look_va_q         <= cut_va;
      look_offset_q     <= cut_offset;
      look_remaining_q  <= cut_remaining;
      look_len_q        <= cut_len;
      look_last_q       <= cut_last || cut_single;
      look_single_q     <= cut_single;
      look_page_q       <= cut_page;
      look_ways_valid_q <= way_valid_q[cut_set];
    end
  end

  always_comb begin
    look_tag.key_index = KeyIndexWidth'(look_item_q.request.key[31:8]);
    look_tag.gen       = look_item_q.gen;
    look_tag.page      = TagPageWidth'(look_page_q >> SetWidth);
    hit_frame          = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      way_hit[way] = look_ways_valid_q[way] && (way_rdata[way].tag == look_tag);
      if (way_hit[way]) begin
        hit_frame = way_rdata[way].frame;
      end
    end
    hit        = (way_hit != '0);
    look_probe = look_valid_q && look_probe_q;
    miss       = look_valid_q && !look_probe_q && !look_single_q && !hit;
    probe_miss = look_probe && !hit;
    answer     = look_valid_q && !look_probe_q && (look_single_q || hit);
    suppress   = miss;
  end

  // An entry whose probe is in the lookup stage waits for its result
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      runnable[entry] = busy_q[entry] && parked_q[entry] && !walk_pending_q[entry] &&
          !replaying_q[entry] && (depends_q[entry] == '0) && client_credit[client_q[entry]] &&
          !(look_probe && look_item_q.entry == entry_t'(entry));
    end
  end

  // A miss stops the cutter for one cycle. If the missed piece was not the
  // request's last, the request is still at the head and is dropped there,
  // because it parks from the missed piece.
  always_comb begin
    head_pop = 1'b0;
    if (miss && !look_last_q) begin
      head_pop = 1'b1;
    end else if (park) begin
      head_pop = 1'b1;
    end else if (emit && (cut_last || cut_single)) begin
      head_pop = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if ((miss && !look_last_q) || park_credit) begin
      started_q <= 1'b0;
    end else if (emit) begin
      started_q <= !(cut_last || cut_single);
    end
  end

  // After the first piece every piece starts on a 4 KB boundary
  always_ff @(posedge clk) begin
    if (emit) begin
      va_q        <= {cut_va[63:12] + 1'b1, 12'h000};
      offset_q    <= {cut_offset[63:12] + 1'b1, 12'h000};
      remaining_q <= cut_remaining - MLEN_W'(cut_len);
    end
  end

  // ---------------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------------

  xlat_rsp_t answer_rsp;

  always_comb begin
    logic [63:0] mask;
    mask              = page_mask(look_item_q.page_size);
    answer_rsp        = '0;
    answer_rsp.slot   = look_item_q.request.slot;
    answer_rsp.tag    = look_item_q.request.tag;
    answer_rsp.last   = look_last_q;
    answer_rsp.status = look_item_q.status;
    answer_rsp.epoch  = epoch;
    if (!look_single_q) begin
      answer_rsp.pa  = ({hit_frame, 12'h000} & ~mask) | (look_offset_q & mask);
      answer_rsp.len = look_len_q;
    end
  end

  assign answer_len = answer_rsp.len;

  for (genvar client = 0; client < NUM_XLAT; client++) begin : g_out
    logic push_ready;

    assign answer_push[client] = answer && look_item_q.request.client == ClientWidth'(client);

    nr_fifo #(
        .T    (xlat_rsp_t),
        .Depth(OutDepth)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(answer_push[client]),
        .push_ready(push_ready),
        .push_data (answer_rsp),
        .pop_valid (xlat_rsp_valid[client]),
        .pop_ready (xlat_rsp_ready[client]),
        .pop_data  (xlat_rsp[client]),
        .count     ()
    );

    assign out_pop[client] = xlat_rsp_valid[client] && xlat_rsp_ready[client];
    assign client_credit[client] = (credit_q[client] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[client] <= 3'(OutDepth);
      end else begin
        credit_q[client] <= credit_q[client] -
            3'(emit && head.request.client == ClientWidth'(client)) + 3'(out_pop[client]) +
            3'(miss && look_item_q.request.client == ClientWidth'(client));
      end
    end

`ifndef SYNTHESIS
    // Reset sampled by the assertions only, not by the logic.
    // verilator lint_off SYNCASYNCNET
    credit_covers_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        answer && look_item_q.request.client == ClientWidth'(client) |-> push_ready)
    else $error("nr_mpt_xlat answer queue %0d overflow", client);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // ---------------------------------------------------------------------------
  // Parking
  // ---------------------------------------------------------------------------

  logic     context_write;
  entry_t   context_entry;
  context_t context_data;
  logic     walk_push;
  walk_t    walk_in;
  page_t    miss_line;
  logic     miss_revoked;

  assign miss_line = {look_page_q[PageWidth-1:3], 3'b000};

  // A miss under the key being deregistered parks with no walk and is replayed
  // at once, so it ends with BAD_KEY instead of starting a walk that the
  // command would have to wait for.
  assign miss_revoked = dereg_active &&
      (KeyIndexWidth'(look_item_q.request.key[31:8]) == dereg_key_index);

  // A miss on a line already being walked waits for that walk instead of
  // starting another, so one line never fills several ways of a set.
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      done_line[entry] = busy_q[entry] && walk_pending_q[entry] &&
          (key_index_q[entry] == key_index_q[walk_done_entry]) &&
          (gen_q[entry] == gen_q[walk_done_entry]) &&
          (line_page_q[entry] == line_page_q[walk_done_entry]);
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      same_line[entry] = busy_q[entry] && walk_pending_q[entry] && !(walk_done && done_line[entry]) &&
          (key_index_q[entry] == KeyIndexWidth'(look_item_q.request.key[31:8])) &&
          (gen_q[entry] == look_item_q.gen) && (line_page_q[entry] == miss_line);
    end
  end

  always_comb begin
    context_write    = park || miss;
    context_entry    = miss ? look_item_q.entry : head.entry;
    context_data     = head.request;
    context_data.va  = cut_va;
    context_data.len = cut_remaining;
    if (miss) begin
      context_data     = look_item_q.request;
      context_data.va  = look_va_q;
      context_data.len = look_remaining_q;
    end
    walk_push     = (miss || probe_miss) && !miss_revoked && (same_line == '0);
    walk_in.entry = look_item_q.entry;
    walk_in.addr  = look_item_q.pt_base + 64'({miss_line[PageWidth-1:3], 6'h00});
  end

  // ---------------------------------------------------------------------------
  // Replays
  // ---------------------------------------------------------------------------

  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic     [Entries-1:0] replay_grant;
  // verilator lint_on UNUSEDSIGNAL
  entry_t                 replay_pick;
  logic                   replay_read;
  logic                   replay_pending_q;
  entry_t                 replay_pending_entry_q;
  context_t               context_rdata;
  logic     [        1:0] replay_count;

  typedef struct packed {
    entry_t   entry;
    context_t request;
  } replay_t;

  replay_t replay_in;
  replay_t replay_head;

  nr_prio_arb #(
      .Width(Entries)
  ) u_replay (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (runnable),
      .grant      (replay_grant),
      .grant_index(replay_pick)
  );

  // Two buffered replays cover the context read, so replays can leave one
  // per cycle
  assign replay_read = (runnable != '0) && (32'(replay_count) + 32'(replay_pending_q) < 2);

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(context_t))
  ) u_contexts (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (context_write),
      .waddr(context_entry),
      .wdata(context_data),
      .re   (replay_read),
      .raddr(replay_pick),
      .rdata(context_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_pending_q       <= 1'b0;
      replay_pending_entry_q <= '0;
    end else begin
      replay_pending_q <= replay_read;
      if (replay_read) begin
        replay_pending_entry_q <= replay_pick;
      end
    end
  end

  assign replay_in.entry   = replay_pending_entry_q;
  assign replay_in.request = context_rdata;

  nr_fifo #(
      .T    (replay_t),
      .Depth(2)
  ) u_replays (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(replay_pending_q),
      .push_ready(),
      .push_data (replay_in),
      .pop_valid (replay_valid),
      .pop_ready (replay_take),
      .pop_data  (replay_head),
      .count     (replay_count)
  );

  assign replay_request    = replay_head.request;
  assign replay_entry      = replay_head.entry;
  assign replay_walk_error = walk_error_q[replay_head.entry];

  // ---------------------------------------------------------------------------
  // Page walks
  // ---------------------------------------------------------------------------

  logic fill_active;
  logic [2:0] fill_index;
  entry_t fill_entry;
  logic [51:0] fill_frame;
  entry_t return_entry;

  nr_mpt_walk #(
      .Entries  (Entries),
      .Misses   (Cfg.mpt_misses),
      .LinePages(LinePages)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_push       (walk_push),
      .walk_entry      (walk_in.entry),
      .walk_addr       (walk_in.addr),
      .walk_last       (look_line_last_q),
      .walk_push_ready (),
      .return_entry    (return_entry),
      .return_dropped  (dropped_q[return_entry]),
      .pt_rd_req_valid (pt_rd_req_valid),
      .pt_rd_req_ready (pt_rd_req_ready),
      .pt_rd_req       (pt_rd_req),
      .pt_rd_data_valid(pt_rd_data_valid),
      .pt_rd_data_ready(pt_rd_data_ready),
      .pt_rd_data      (pt_rd_data),
      .fill_active     (fill_active),
      .fill_index      (fill_index),
      .fill_entry      (fill_entry),
      .fill_frame      (fill_frame),
      .walk_done       (walk_done),
      .walk_done_entry (walk_done_entry),
      .walk_failed     (walk_failed)
  );

  always_comb begin
    page_t page;
    page                   = line_page_q[fill_entry] + page_t'(fill_index);
    fill_write             = fill_active;
    fill_set               = set_of(page, key_index_q[fill_entry]);
    fill_way               = victim_q[fill_set];
    fill_row.tag.key_index = key_index_q[fill_entry];
    fill_row.tag.gen       = gen_q[fill_entry];
    fill_row.tag.page      = TagPageWidth'(page >> SetWidth);
    fill_row.frame         = fill_frame;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_valid_q <= '0;
      victim_q    <= '0;
    end else if (fill_write) begin
      way_valid_q[fill_set][fill_way] <= 1'b1;
      victim_q[fill_set] <= (32'(fill_way) == Ways - 1) ? '0 : fill_way + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  logic [Entries-1:0] pending_next;
  logic [Entries-1:0] error_next;
  logic [Entries-1:0] dropped_next;

  // Walk flags change from several sources in one cycle
  always_comb begin
    pending_next = walk_pending_q;
    error_next   = walk_error_q;
    dropped_next = dropped_q;
    if (walk_done) begin
      pending_next = pending_next & ~done_line;
      error_next   = walk_failed ? (error_next | done_line) : (error_next & ~done_line);
    end
    if (dereg_active) begin
      dropped_next = dropped_next | key_walk_match;
    end
    if (alloc_valid) begin
      error_next[free_entry] = 1'b0;
    end
    if (miss || probe_miss) begin
      pending_next[look_item_q.entry] = !miss_revoked;
      dropped_next[look_item_q.entry] = 1'b0;
    end
  end

  assign complete       = answer && look_last_q;
  assign complete_entry = look_item_q.entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= '0;
      held_q         <= '0;
      parked_q       <= '0;
      walk_pending_q <= '0;
      walk_error_q   <= '0;
      dropped_q      <= '0;
      passed_q       <= '0;
      replaying_q    <= '0;
      depends_q      <= '0;
      client_q       <= '0;
      slot_q         <= '0;
      key_index_q    <= '0;
      gen_q          <= '0;
      line_page_q    <= '0;
    end else begin
      if (alloc_valid) begin
        busy_q[free_entry]      <= 1'b1;
        held_q[free_entry]      <= 1'b0;
        client_q[free_entry]    <= alloc_client;
        slot_q[free_entry]      <= alloc_slot;
        key_index_q[free_entry] <= alloc_key_index;
      end
      if (item_valid && item.status == XLAT_OK) begin
        passed_q[item.entry] <= 1'b1;
      end
      if (park) begin
        passed_q[head.entry]  <= 1'b0;
        held_q[head.entry]    <= 1'b1;
        parked_q[head.entry]  <= 1'b1;
        depends_q[head.entry] <= cut_depends ? depends_on : '0;
      end
      if (miss) begin
        passed_q[look_item_q.entry] <= 1'b0;
        held_q[look_item_q.entry]   <= 1'b1;
        parked_q[look_item_q.entry] <= 1'b1;
      end
      if (miss || probe_miss) begin
        gen_q[look_item_q.entry]       <= look_item_q.gen;
        line_page_q[look_item_q.entry] <= miss_line;
      end
      walk_pending_q <= pending_next;
      walk_error_q   <= error_next;
      dropped_q      <= dropped_next;
      if (replay_read) begin
        replaying_q[replay_pick] <= 1'b1;
      end
      if (replay_take) begin
        replaying_q[replay_entry] <= 1'b0;
        parked_q[replay_entry]    <= 1'b0;
      end
      if (complete) begin
        passed_q[complete_entry] <= 1'b0;
        busy_q[complete_entry]   <= 1'b0;
        held_q[complete_entry]   <= 1'b0;
        for (int unsigned entry = 0; entry < Entries; entry++) begin
          depends_q[entry][complete_entry] <= 1'b0;
        end
      end
    end
  end

  assign events = {walk_failed, answer};
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  miss_on_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      miss && !look_last_q |-> head_valid && head.entry == look_item_q.entry)
  else $error("nr_mpt_xlat missed request not at the cutter head");

  alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !busy_q[free_entry])
  else $error("nr_mpt_xlat entry allocated twice");

  alloc_within_share :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !client_full[alloc_client])
  else $error("nr_mpt_xlat client took an entry reserved for another");

  count_matches_busy :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) == Entries - $countones(
      busy_q
  ))
  else $error("nr_mpt_xlat entry counts differ from the busy entries");

  // The drain looks only at entry flags, which is safe because nothing can
  // pass the key check under the key while it is being deregistered.
  no_pass_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      dereg_active && item_valid && item.status == XLAT_OK |->
      KeyIndexWidth'(item.request.key[31:8]) != dereg_key_index)
  else $error("nr_mpt_xlat request passed the check under a key being deregistered");

  piece_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && !cut_single |-> 32'(cut_va[11:0]) + 32'(cut_len) <= 4096)
  else $error("nr_mpt_xlat piece crosses 4 KB");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
