// =============================================================================
// nr_dma_rob.sv
// DMA read reorder buffer and per-client delivery
// =============================================================================

module nr_dma_rob
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg         = NR_CFG_DEFAULT,
    parameter type         rd_data_t   = nr_dma_rd_data_t,
    parameter int unsigned ReadIds     = Cfg.axi_ids - 1,
    parameter int unsigned CountWidth  = 11,
    parameter int unsigned ClientWidth = 4
) (
    input logic clk,
    input logic rst_n,

    // Room for new reads, and the beats of each client's waiting read
    output logic [NUM_DMA_RD-1:0][CountWidth-1:0] room,
    input  logic [NUM_DMA_RD-1:0]                 need_valid,
    input  logic [NUM_DMA_RD-1:0][           6:0] need_beats,
    output logic [NUM_DMA_RD-1:0]                 desc_room,
    output logic [   ReadIds-1:0]                 id_room,

    // Allocation of one read
    input logic                      alloc_valid,
    input logic    [ClientWidth-1:0] alloc_client,
    input logic    [   AXI_ID_W-1:0] alloc_id,
    input logic    [            6:0] alloc_host_beats,
    input logic                      alloc_split,
    input logic    [            5:0] alloc_offset,
    input logic    [            6:0] alloc_out_beats,
    input logic    [            5:0] alloc_last_bytes,
    input nr_tag_t                   alloc_tag,

    // Read data from the bus
    input  logic                    r_valid,
    output logic                    r_ready,
    input  logic     [AXI_ID_W-1:0] r_id,
    input  nr_data_t                r_data,
    input  logic                    r_error,
    input  logic                    r_last,

    // Read clients
    output logic     [NUM_DMA_RD-1:0] rd_data_valid,
    input  logic     [NUM_DMA_RD-1:0] rd_data_ready,
    output rd_data_t [NUM_DMA_RD-1:0] rd_data
);

  // FIFO levels and unused shifter outputs are left open on purpose.
  // verilator lint_off PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RobBeats = Cfg.rob_bytes / (DATA_W / 8);
  localparam int unsigned SlotWidth = $clog2(RobBeats);
  localparam int unsigned VirtualWidth = SlotWidth + 1;
  localparam int unsigned RowWidth = $clog2(RobBeats / 2);
  localparam int unsigned IdDepth = 12;
  localparam int unsigned OpWidth = 7;

  if (RobBeats % 2 != 0) begin : g_bad_size
    $error("nr_dma_rob needs an even number of beats");
  end

  function automatic int unsigned desc_depth(int unsigned client);
    case (client)
      DMA_RD_CTX:     return 16;
      DMA_RD_CMD:     return 4;
      DMA_RD_MPT:     return 16;
      DMA_RD_WQE:     return 256;
      DMA_RD_GATHER:  return 256;
      DMA_RD_RESTART: return 32;
      DMA_RD_RWQE:    return 32;
      DMA_RD_RDAT:    return 64;
      default:        return 8;
    endcase
  endfunction

  // The output queue covers the five-cycle credit loop for the clients that
  // stream at bus rate. The others take at most three beats in five cycles.
  function automatic int unsigned out_depth(int unsigned client);
    case (client)
      DMA_RD_GATHER, DMA_RD_RESTART, DMA_RD_RDAT: return 5;
      default:                                    return 3;
    endcase
  endfunction

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [VirtualWidth-1:0] virtual_t;

  typedef struct packed {
    virtual_t   start;
    logic [6:0] host_beats;
    logic [5:0] offset;
    logic [6:0] out_beats;
    logic [5:0] last_bytes;
    nr_tag_t    tag;
  } desc_t;

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    virtual_t               start;
    logic                   split;
  } id_entry_t;

  // ---------------------------------------------------------------------------
  // Space
  // ---------------------------------------------------------------------------

  // Each client fills and frees its own ring of blocks, so a client that
  // stops taking data never holds back the space of another one.
  logic     [   RobBeats-1:0] arrived_q;
  logic     [   RobBeats-1:0] done_q;
  logic     [   RobBeats-1:0] error_q;
  virtual_t                   alloc_start;
  virtual_t [ NUM_DMA_RD-1:0] op_virtual;
  slot_t    [ NUM_DMA_RD-1:0] op_slot;
  slot_t    [ NUM_DMA_RD-1:0] tail_slot;
  logic     [ NUM_DMA_RD-1:0] tail_done;
  logic     [ NUM_DMA_RD-1:0] tail_free;
  logic     [ClientWidth-1:0] write_client;
  virtual_t                   write_virtual;
  slot_t                      r_slot;

  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      tail_done[client] = done_q[tail_slot[client]];
    end
  end

  nr_dma_rob_space #(
      .Cfg         (Cfg),
      .CountWidth  (CountWidth),
      .ClientWidth (ClientWidth),
      .SlotWidth   (SlotWidth),
      .VirtualWidth(VirtualWidth)
  ) u_space (
      .clk             (clk),
      .rst_n           (rst_n),
      .room            (room),
      .need_valid      (need_valid),
      .need_beats      (need_beats),
      .alloc_valid     (alloc_valid),
      .alloc_client    (alloc_client),
      .alloc_host_beats(alloc_host_beats),
      .alloc_start     (alloc_start),
      .read_virtual    (op_virtual),
      .read_slot       (op_slot),
      .write_client    (write_client),
      .write_virtual   (write_virtual),
      .write_slot      (r_slot),
      .tail_slot       (tail_slot),
      .tail_done       (tail_done),
      .tail_free       (tail_free)
  );

  // ---------------------------------------------------------------------------
  // Per-client read order
  // ---------------------------------------------------------------------------

  desc_t [NUM_DMA_RD-1:0] desc_head;
  logic  [NUM_DMA_RD-1:0] desc_valid;
  logic  [NUM_DMA_RD-1:0] desc_pop;
  desc_t                  alloc_desc;

  always_comb begin
    alloc_desc.start      = alloc_start;
    alloc_desc.host_beats = alloc_host_beats;
    alloc_desc.offset     = alloc_offset;
    alloc_desc.out_beats  = alloc_out_beats;
    alloc_desc.last_bytes = alloc_last_bytes;
    alloc_desc.tag        = alloc_tag;
  end

  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_desc
    logic push;
    assign push = alloc_valid && (alloc_client == ClientWidth'(client));

    if (desc_depth(client) > 32) begin : g_ram
      nr_dma_ram_fifo #(
          .T    (desc_t),
          .Depth(desc_depth(client))
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push),
          .push_ready(desc_room[client]),
          .push_data (alloc_desc),
          .pop_valid (desc_valid[client]),
          .pop_ready (desc_pop[client]),
          .pop_data  (desc_head[client])
      );
    end else begin : g_flops
      nr_fifo #(
          .T    (desc_t),
          .Depth(desc_depth(client))
      ) u_fifo (
          .clk       (clk),
          .rst_n     (rst_n),
          .push_valid(push),
          .push_ready(desc_room[client]),
          .push_data (alloc_desc),
          .pop_valid (desc_valid[client]),
          .pop_ready (desc_pop[client]),
          .pop_data  (desc_head[client]),
          .count     ()
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Per-ID burst order
  // ---------------------------------------------------------------------------

  id_entry_t [ReadIds-1:0]              id_head;
  logic      [ReadIds-1:0]              id_valid;
  logic      [ReadIds-1:0]              id_pop;
  logic      [ReadIds-1:0][OpWidth-1:0] beat_count_q;
  logic      [ReadIds-1:0]              second_part_q;
  id_entry_t                            alloc_entry;

  assign alloc_entry.client = alloc_client;
  assign alloc_entry.start  = alloc_start;
  assign alloc_entry.split  = alloc_split;

  for (genvar id = 0; id < ReadIds; id++) begin : g_id
    nr_fifo #(
        .T    (id_entry_t),
        .Depth(IdDepth)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(alloc_valid && (alloc_id == AXI_ID_W'(id))),
        .push_ready(id_room[id]),
        .push_data (alloc_entry),
        .pop_valid (id_valid[id]),
        .pop_ready (id_pop[id]),
        .pop_data  (id_head[id]),
        .count     ()
    );
  end

  // ---------------------------------------------------------------------------
  // Bus writer
  // ---------------------------------------------------------------------------

  logic     r_fire;
  logic     write_valid_q;
  slot_t    write_slot_q;
  nr_data_t write_data_q;
  logic     write_error_q;
  logic     write_go;
  logic     read_final;

  assign r_ready = !write_valid_q || write_go;
  assign r_fire = r_valid && r_ready;
  assign write_client = id_head[r_id].client;
  assign write_virtual = id_head[r_id].start + virtual_t'(beat_count_q[r_id]);
  assign read_final = r_last && (!id_head[r_id].split || second_part_q[r_id]);

  always_comb begin
    id_pop = '0;
    if (r_fire && read_final) begin
      id_pop[r_id] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q  <= '0;
      second_part_q <= '0;
      write_valid_q <= 1'b0;
    end else begin
      if (r_fire) begin
        beat_count_q[r_id] <= read_final ? '0 : beat_count_q[r_id] + 1'b1;
        if (r_last) begin
          second_part_q[r_id] <= !read_final;
        end
      end
      if (r_fire) begin
        write_valid_q <= 1'b1;
      end else if (write_go) begin
        write_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      write_slot_q  <= r_slot;
      write_data_q  <= r_data;
      write_error_q <= r_error;
    end
  end

  // ---------------------------------------------------------------------------
  // Reader selection
  // ---------------------------------------------------------------------------

  logic     [ NUM_DMA_RD-1:0][OpWidth-1:0] op_q;
  virtual_t [ NUM_DMA_RD-1:0]              slot_q;
  logic     [ NUM_DMA_RD-1:0][        2:0] credit_q;
  logic     [ NUM_DMA_RD-1:0]              out_pop;
  logic     [ NUM_DMA_RD-1:0]              op_reads;
  logic     [ NUM_DMA_RD-1:0]              op_emits;
  logic     [ NUM_DMA_RD-1:0]              op_last;
  logic     [ NUM_DMA_RD-1:0]              unblocked;
  logic     [ NUM_DMA_RD-1:0]              eligible;
  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic     [ NUM_DMA_RD-1:0]              select;
  // verilator lint_on UNUSEDSIGNAL
  logic     [ClientWidth-1:0]              select_index;
  logic                                    select_valid;
  logic                                    reader_first_q;
  logic                                    bank_blocked;

  // Kept apart from the block below, which reads the slot looked up from it
  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      op_virtual[client] = (op_q[client] == '0) ? desc_head[client].start : slot_q[client];
    end
  end

  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      // Only the position fields decide eligibility, the tag and last bytes
      // are taken when the read is staged
      // verilator lint_off UNUSEDSIGNAL
      desc_t head;
      // verilator lint_on UNUSEDSIGNAL
      logic  aligned;
      logic  ready;
      logic  credit_ok;
      head = desc_head[client];
      aligned = (head.offset == '0);
      op_reads[client] = op_q[client] < head.host_beats;
      op_emits[client] = aligned || (op_q[client] != '0);
      op_last[client] = aligned ? (op_q[client] == head.host_beats - 1'b1) :
          (op_q[client] == head.out_beats);
      ready = !op_reads[client] || arrived_q[op_slot[client]];
      credit_ok = !op_emits[client] || (credit_q[client] != '0);
      unblocked[client] = desc_valid[client] && ready && credit_ok;
      // The bus writer keeps the bank unless the reader lost to it last cycle
      eligible[client] = unblocked[client] && !(op_reads[client] && write_valid_q &&
          !reader_first_q && (op_slot[client][0] == write_slot_q[0]));
    end
  end

  assign bank_blocked = (unblocked != '0) && (eligible == '0);

  nr_rr_arb #(
      .Width(NUM_DMA_RD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (eligible),
      .advance    (select_valid),
      .grant      (select),
      .grant_index(select_index)
  );

  assign select_valid = (eligible != '0);
  assign write_go = write_valid_q &&
      !(select_valid && op_reads[select_index] && (op_slot[select_index][0] == write_slot_q[0]));

  always_comb begin
    desc_pop = '0;
    if (select_valid && op_last[select_index]) begin
      desc_pop[select_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q           <= '0;
      slot_q         <= '0;
      reader_first_q <= 1'b0;
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        credit_q[client] <= 3'(out_depth(client));
      end
    end else begin
      reader_first_q <= bank_blocked;
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        logic taken;
        taken = select_valid && (select_index == ClientWidth'(client));
        if (taken) begin
          op_q[client]   <= op_last[client] ? '0 : op_q[client] + 1'b1;
          slot_q[client] <= op_virtual[client] + 1'b1;
        end
        credit_q[client] <= credit_q[client] - 3'(taken && op_emits[client]) + 3'(out_pop[client]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot flags
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q <= '0;
      done_q    <= '0;
      error_q   <= '0;
    end else begin
      logic [RobBeats-1:0] written;
      logic [RobBeats-1:0] consumed;
      logic [RobBeats-1:0] released;
      written  = '0;
      consumed = '0;
      released = '0;
      if (write_go) begin
        written[write_slot_q] = 1'b1;
      end
      if (select_valid && op_reads[select_index]) begin
        consumed[op_slot[select_index]] = 1'b1;
      end
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        if (tail_free[client]) begin
          released[tail_slot[client]] = 1'b1;
        end
      end
      arrived_q <= (arrived_q | written) & ~consumed;
      done_q    <= (done_q | consumed) & ~released;
      error_q   <= (error_q & ~written) | (write_error_q ? written : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  // Even slots live in bank 0 and odd slots in bank 1. A burst alternates
  // banks, so the bus writer and the reader rarely meet on one bank.
  nr_data_t [1:0] bank_rdata;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic                read_here;
    logic                write_here;
    logic [RowWidth-1:0] row;

    assign write_here = write_go && (write_slot_q[0] == bank[0]);
    assign read_here  = select_valid && op_reads[select_index] &&
        (op_slot[select_index][0] == bank[0]);
    assign row = write_here ? RowWidth'(write_slot_q >> 1) : RowWidth'(op_slot[select_index] >> 1);

    nr_ram_sp #(
        .Depth(RobBeats / 2),
        .Width(DATA_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (row),
        .wdata(write_data_q),
        .rdata(bank_rdata[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Realignment
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic                   last;
    logic [5:0]             last_bytes;
    nr_tag_t                tag;
    logic                   error;
  } side_t;

  logic                       stage_valid_q;
  logic     [ClientWidth-1:0] stage_client_q;
  logic                       stage_reads_q;
  logic                       stage_emits_q;
  logic                       stage_aligned_q;
  logic                       stage_first_q;
  logic                       stage_last_q;
  logic     [            5:0] stage_offset_q;
  logic     [            5:0] stage_last_bytes_q;
  nr_tag_t                    stage_tag_q;
  slot_t                      stage_slot_q;
  nr_data_t [ NUM_DMA_RD-1:0] previous_q;
  logic     [ NUM_DMA_RD-1:0] error_sum_q;
  nr_data_t                   host_beat;
  logic                       beat_error;
  nr_data_t                   align_high;
  nr_data_t                   align_low;
  side_t                      align_side;
  logic                       aligned_valid;
  nr_data_t                   aligned_data;
  side_t                      aligned_side;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      error_sum_q   <= '0;
    end else begin
      stage_valid_q <= select_valid;
      if (stage_valid_q) begin
        error_sum_q[stage_client_q] <= beat_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      // Start and beat counts were used when the client was chosen
      // verilator lint_off UNUSEDSIGNAL
      desc_t head;
      // verilator lint_on UNUSEDSIGNAL
      head = desc_head[select_index];
      stage_client_q     <= select_index;
      stage_reads_q      <= op_reads[select_index];
      stage_emits_q      <= op_emits[select_index];
      stage_aligned_q    <= (head.offset == '0);
      stage_first_q      <= (op_q[select_index] == '0);
      stage_last_q       <= op_last[select_index];
      stage_offset_q     <= head.offset;
      stage_last_bytes_q <= head.last_bytes;
      stage_tag_q        <= head.tag;
      stage_slot_q       <= op_slot[select_index];
    end
    if (stage_valid_q && stage_reads_q) begin
      previous_q[stage_client_q] <= host_beat;
    end
  end

  // Error responses stick for the rest of the read
  assign host_beat = bank_rdata[stage_slot_q[0]];
  assign beat_error = (stage_reads_q && error_q[stage_slot_q]) ||
      (!stage_first_q && error_sum_q[stage_client_q]);

  always_comb begin
    align_high = '0;
    align_low  = previous_q[stage_client_q];
    if (stage_aligned_q) begin
      align_low = host_beat;
    end else if (stage_reads_q) begin
      align_high = host_beat;
    end
    align_side.client     = stage_client_q;
    align_side.last       = stage_last_q;
    align_side.last_bytes = stage_last_bytes_q;
    align_side.tag        = stage_tag_q;
    align_side.error      = beat_error;
  end

  nr_dma_align #(
      .side_t(side_t)
  ) u_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (stage_valid_q && stage_emits_q),
      .in_high     (align_high),
      .in_low      (align_low),
      .in_high_keep('0),
      .in_low_keep ('0),
      .in_shift    (stage_aligned_q ? 6'd0 : stage_offset_q),
      .in_side     (align_side),
      .out_valid   (aligned_valid),
      .out_data    (aligned_data),
      .out_keep    (),
      .out_side    (aligned_side)
  );

  // ---------------------------------------------------------------------------
  // Client outputs
  // ---------------------------------------------------------------------------

  rd_data_t out_beat;

  always_comb begin
    nr_data_t mask;
    mask = '1;
    if (aligned_side.last && aligned_side.last_bytes != '0) begin
      mask = ~('1 << (8 * aligned_side.last_bytes));
    end
    out_beat       = '0;
    out_beat.data  = aligned_data & mask;
    out_beat.last  = aligned_side.last;
    out_beat.tag   = aligned_side.tag;
    out_beat.error = aligned_side.error;
  end

  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_out
    logic push_ready;

    nr_fifo #(
        .T    (rd_data_t),
        .Depth(out_depth(client))
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(aligned_valid && (aligned_side.client == ClientWidth'(client))),
        .push_ready(push_ready),
        .push_data (out_beat),
        .pop_valid (rd_data_valid[client]),
        .pop_ready (rd_data_ready[client]),
        .pop_data  (rd_data[client]),
        .count     ()
    );

    assign out_pop[client] = rd_data_valid[client] && rd_data_ready[client];

`ifndef SYNTHESIS
    // Reset sampled by the assertions only, not by the logic.
    // verilator lint_off SYNCASYNCNET
    credit_covers_push :
    assert property (@(posedge clk) disable iff (!rst_n)
        aligned_valid && aligned_side.client == ClientWidth'(client) |-> push_ready)
    else $error("nr_dma_rob output queue %0d overflow", client);

    credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q[client]) <= out_depth(client))
    else $error("nr_dma_rob credit count %0d above queue depth", client);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  r_has_owner :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> 32'(r_id) < ReadIds && id_valid[r_id])
  else $error("nr_dma_rob read data on an ID with no read in flight");

  write_to_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go |-> !arrived_q[write_slot_q] && !done_q[write_slot_q])
  else $error("nr_dma_rob bus beat overwrites a live slot");

  one_access_per_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go && select_valid && op_reads[select_index] |->
      op_slot[select_index][0] != write_slot_q[0])
  else $error("nr_dma_rob two accesses to one bank");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
