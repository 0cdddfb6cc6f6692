// =============================================================================
// nr_dma_rob_space.sv
// Reorder-buffer blocks and per-client rings
// =============================================================================

module nr_dma_rob_space
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg          = NR_CFG_DEFAULT,
    parameter int unsigned CountWidth   = 11,
    parameter int unsigned ClientWidth  = 4,
    parameter int unsigned SlotWidth    = 10,
    parameter int unsigned VirtualWidth = 10
) (
    input logic clk,
    input logic rst_n,

    // Room for the next read of each client, and the beats of its head read
    output logic [NUM_DMA_RD-1:0][CountWidth-1:0] room,
    input  logic [NUM_DMA_RD-1:0]                 need_valid,
    input  logic [NUM_DMA_RD-1:0][           6:0] need_beats,

    // Allocation of one read
    input  logic                    alloc_valid,
    input  logic [ ClientWidth-1:0] alloc_client,
    input  logic [             6:0] alloc_host_beats,
    output logic [VirtualWidth-1:0] alloc_start,

    // Reader lookups
    input  logic [NUM_DMA_RD-1:0][VirtualWidth-1:0] read_virtual,
    output logic [NUM_DMA_RD-1:0][   SlotWidth-1:0] read_slot,

    // Bus writer lookup
    input  logic [ ClientWidth-1:0] write_client,
    input  logic [VirtualWidth-1:0] write_virtual,
    output logic [   SlotWidth-1:0] write_slot,

    // Release of delivered beats
    output logic [NUM_DMA_RD-1:0][SlotWidth-1:0] tail_slot,
    input  logic [NUM_DMA_RD-1:0]                tail_done,
    output logic [NUM_DMA_RD-1:0]                tail_free
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RobBeats = Cfg.rob_bytes / (DATA_W / 8);

  // Largest read of each client in bus beats, one more than its aligned
  // size where the client may start off a 64-byte boundary
  function automatic int unsigned max_beats(int unsigned client);
    case (client)
      DMA_RD_CTX:     return 5;
      DMA_RD_CMD:     return 2;
      DMA_RD_MPT:     return 2;
      DMA_RD_WQE:     return 9;
      DMA_RD_GATHER:  return 65;
      DMA_RD_RESTART: return 65;
      DMA_RD_RWQE:    return 9;
      DMA_RD_RDAT:    return 65;
      default:        return 5;
    endcase
  endfunction

  // Beats each client may hold at most
  function automatic int unsigned want_beats(int unsigned client);
    case (client)
      DMA_RD_CTX:     return 64;
      DMA_RD_CMD:     return 8;
      DMA_RD_MPT:     return 16;
      DMA_RD_WQE:     return 256;
      DMA_RD_RESTART: return 136;
      DMA_RD_RWQE:    return 64;
      DMA_RD_GATHER:  return RobBeats;
      DMA_RD_RDAT:    return RobBeats;
      default:        return 8;
    endcase
  endfunction

  // GATHER and RDAT share one reserve. Both reserve their own buffer space
  // downstream before they issue a read, so the room they hold always comes
  // back.
  function automatic bit shares_reserve(int unsigned client);
    return client == DMA_RD_GATHER || client == DMA_RD_RDAT;
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned step);
    return (value + step - 1) / step;
  endfunction

  // A ring that empties goes back to a block boundary, so a reserve only
  // needs to cover the client's largest read
  function automatic int unsigned reserve_for(int unsigned client, int unsigned block);
    return ceil_div(max_beats(client), block);
  endfunction

  function automatic int unsigned shared_reserve_for(int unsigned block);
    int unsigned blocks = 0;
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      if (shares_reserve(client) && reserve_for(client, block) > blocks) begin
        blocks = reserve_for(client, block);
      end
    end
    return blocks;
  endfunction

  function automatic int unsigned reserve_total(int unsigned block);
    int unsigned total = shared_reserve_for(block);
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      if (!shares_reserve(client)) total += reserve_for(client, block);
    end
    return total;
  endfunction

  // Four-beat blocks where every reserve fits, two-beat blocks otherwise
  function automatic int unsigned pick_block();
    if (reserve_total(4) <= RobBeats / 4) return 4;
    return 2;
  endfunction

  localparam int unsigned BlockBeats = pick_block();
  localparam int unsigned BlockShift = $clog2(BlockBeats);
  localparam int unsigned Blocks = RobBeats / BlockBeats;
  localparam int unsigned BlockWidth = $clog2(Blocks);
  localparam int unsigned SharedReserve = shared_reserve_for(BlockBeats);

  function automatic int unsigned reserve(int unsigned client);
    return reserve_for(client, BlockBeats);
  endfunction

  function automatic int unsigned ring_blocks(int unsigned client);
    int unsigned blocks;
    blocks = ceil_div(want_beats(client), BlockBeats);
    if (blocks < reserve(client)) blocks = reserve(client);
    if (blocks > Blocks) blocks = Blocks;
    return 1 << $clog2(blocks);
  endfunction

  if (reserve_total(BlockBeats) > Blocks || RobBeats % BlockBeats != 0) begin : g_bad_size
    $error("nr_dma_rob_space reserves do not fit the reorder buffer");
  end

  if (BlockWidth + BlockShift != SlotWidth) begin : g_bad_slot
    $error("nr_dma_rob_space slot width does not match the block layout");
  end

  typedef logic [BlockWidth-1:0] block_t;

  // ---------------------------------------------------------------------------
  // Free blocks
  // ---------------------------------------------------------------------------

  logic   [     Blocks-1:0]                 free_q;
  logic   [ CountWidth-1:0]                 free_count_q;
  logic   [ NUM_DMA_RD-1:0]                 wants;
  logic   [ NUM_DMA_RD-1:0]                 grow;
  logic   [ NUM_DMA_RD-1:0]                 release_block;
  block_t [ NUM_DMA_RD-1:0]                 released;
  logic   [ NUM_DMA_RD-1:0][CountWidth-1:0] held;
  logic   [ NUM_DMA_RD-1:0][CountWidth-1:0] deficit;
  logic   [ CountWidth-1:0]                 deficit_total;
  logic                                     shared_ok;
  logic                                     pick_valid;
  block_t                                   pick_block_index;
  // The arbiter index is used, its one-hot grant is not
  // verilator lint_off UNUSEDSIGNAL
  logic   [ NUM_DMA_RD-1:0]                 rr_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic   [ClientWidth-1:0]                 rr_index;
  logic                                     grow_valid;
  logic   [ClientWidth-1:0]                 grow_client;

  // Lowest free block
  always_comb begin
    pick_valid       = 1'b0;
    pick_block_index = '0;
    for (int unsigned block = Blocks; block > 0; block--) begin
      if (free_q[block-1]) begin
        pick_valid       = 1'b1;
        pick_block_index = block_t'(block - 1);
      end
    end
  end

  // Blocks still owed to reserves. The shared reserve is owed to one sharer,
  // the leader, and only the leader draws on it, so the two sharers never
  // each hold part of a read while the pool is down to the reserves.
  logic [ NUM_DMA_RD-1:0] demand;
  logic [ NUM_DMA_RD-1:0] own_ok;
  logic [ NUM_DMA_RD-1:0] spare_ok;
  logic                   rdat_leads_q;
  logic                   turn_done_q;
  logic [ClientWidth-1:0] leader;
  logic [ClientWidth-1:0] follower;
  logic [ CountWidth-1:0] shared_deficit;
  logic                   hand_over;

  assign leader = rdat_leads_q ? ClientWidth'(DMA_RD_RDAT) : ClientWidth'(DMA_RD_GATHER);
  assign follower = rdat_leads_q ? ClientWidth'(DMA_RD_GATHER) : ClientWidth'(DMA_RD_RDAT);

  // The reserve passes to a waiting follower once the leader is idle or has
  // had a read admitted while the follower waited. The leader then takes no
  // block until it holds no more than the follower, so the pass never owes
  // more than the pool holds, and the follower cannot starve.
  assign hand_over = demand[follower] && (turn_done_q || !demand[leader]) &&
      (held[leader] <= held[follower]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_leads_q <= 1'b0;
      turn_done_q  <= 1'b0;
    end else if (hand_over) begin
      rdat_leads_q <= !rdat_leads_q;
      turn_done_q  <= 1'b0;
    end else if (!demand[follower]) begin
      turn_done_q <= 1'b0;
    end else if (alloc_valid && (alloc_client == leader)) begin
      turn_done_q <= 1'b1;
    end
  end

  always_comb begin
    shared_deficit = (32'(held[leader]) < SharedReserve) ?
        CountWidth'(SharedReserve) - held[leader] : '0;

    deficit_total = shared_deficit;
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      deficit[client] = '0;
      if (!shares_reserve(client) && 32'(held[client]) < reserve(client)) begin
        deficit[client] = CountWidth'(reserve(client)) - held[client];
      end
      deficit_total = deficit_total + deficit[client];
    end
  end

  assign shared_ok = free_count_q > deficit_total;

  always_comb begin
    for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
      if (!shares_reserve(client)) begin
        own_ok[client]   = deficit[client] != '0;
        spare_ok[client] = shared_ok;
      end else if (leader == ClientWidth'(client)) begin
        own_ok[client]   = (shared_deficit != '0) && !turn_done_q;
        spare_ok[client] = shared_ok && !turn_done_q;
      end else begin
        own_ok[client]   = 1'b0;
        spare_ok[client] = shared_ok;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Growth
  // ---------------------------------------------------------------------------

  // Restart reads take blocks first, like their reads take AR first
  logic [NUM_DMA_RD-1:0] rr_request;

  always_comb begin
    rr_request                 = wants;
    rr_request[DMA_RD_RESTART] = 1'b0;
  end

  nr_rr_arb #(
      .Width(NUM_DMA_RD)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (rr_request),
      .advance    (grow_valid && !wants[DMA_RD_RESTART]),
      .grant      (rr_grant),
      .grant_index(rr_index)
  );

  assign grow_valid  = pick_valid && (wants != '0);
  assign grow_client = wants[DMA_RD_RESTART] ? ClientWidth'(DMA_RD_RESTART) : rr_index;

  always_comb begin
    grow = '0;
    if (grow_valid) begin
      grow[grow_client] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q       <= '1;
      free_count_q <= CountWidth'(Blocks);
    end else begin
      logic [Blocks-1:0] next_free;
      logic [CountWidth-1:0] returned;
      next_free = free_q;
      returned  = '0;
      if (grow_valid) begin
        next_free[pick_block_index] = 1'b0;
      end
      for (int unsigned client = 0; client < NUM_DMA_RD; client++) begin
        if (release_block[client]) begin
          next_free[released[client]] = 1'b1;
          returned = returned + 1'b1;
        end
      end
      free_q       <= next_free;
      free_count_q <= free_count_q + returned - CountWidth'(grow_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Client rings
  // ---------------------------------------------------------------------------

  logic [NUM_DMA_RD-1:0][VirtualWidth-1:0] alloc_pointer;
  logic [NUM_DMA_RD-1:0][   SlotWidth-1:0] write_lookup;

  for (genvar client = 0; client < NUM_DMA_RD; client++) begin : g_ring
    localparam int unsigned RingBlocks = ring_blocks(client);
    localparam int unsigned IndexWidth = (RingBlocks > 1) ? $clog2(RingBlocks) : 1;

    block_t                    table_q    [RingBlocks];
    logic   [  CountWidth-1:0] held_q;
    logic   [  CountWidth-1:0] used_q;
    logic   [VirtualWidth-1:0] alloc_q;
    logic   [VirtualWidth-1:0] tail_q;
    logic   [  IndexWidth-1:0] tail_index;
    logic   [  IndexWidth-1:0] map_index;
    logic                      taken;

    function automatic logic [SlotWidth-1:0] lookup(logic [VirtualWidth-1:0] beat);
      logic [IndexWidth-1:0] index;
      index = IndexWidth'(beat >> BlockShift);
      return {table_q[index], BlockShift'(beat)};
    endfunction

    logic                    block_end;
    logic                    empties;
    logic [VirtualWidth-1:0] next_block;

    assign taken = alloc_valid && (alloc_client == ClientWidth'(client));
    assign tail_index = IndexWidth'(tail_q >> BlockShift);
    assign map_index = tail_index + IndexWidth'(held_q);
    assign held[client] = held_q;

    // Beats of the held blocks are freed at the tail, used or mapped ahead
    assign room[client] = CountWidth'(held_q << BlockShift) - used_q -
        CountWidth'(tail_q[BlockShift-1:0]);

    // Blocks are taken for the waiting read only. The restart ring is also
    // kept at its reserve, so a restart read waits for no block.
    assign demand[client] = need_valid[client] && (CountWidth'(need_beats[client]) > room[client]);
    assign wants[client] = (demand[client] || ((client == DMA_RD_RESTART) && (32'(held_q) < reserve(
        client
    )))) && (32'(held_q) < RingBlocks) && (own_ok[client] || spare_ok[client]);

    // A ring whose last beat is freed moves on to the next block boundary
    // and gives back its part-used block.
    assign block_end = &tail_q[BlockShift-1:0];
    assign empties = tail_free[client] && (used_q == CountWidth'(1)) && !taken;
    assign next_block = {tail_q[VirtualWidth-1:BlockShift] + 1'b1, {BlockShift{1'b0}}};

    assign tail_slot[client] = lookup(tail_q);
    assign tail_free[client] = (used_q != '0) && tail_done[client];
    assign release_block[client] = tail_free[client] && (block_end || empties);
    assign released[client] = table_q[tail_index];
    assign read_slot[client] = lookup(read_virtual[client]);
    assign write_lookup[client] = lookup(write_virtual);
    assign alloc_pointer[client] = alloc_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q  <= '0;
        used_q  <= '0;
        alloc_q <= '0;
        tail_q  <= '0;
        for (int unsigned index = 0; index < RingBlocks; index++) begin
          table_q[index] <= '0;
        end
      end else begin
        held_q <= held_q + CountWidth'(grow[client]) - CountWidth'(release_block[client]);
        used_q <= used_q + (taken ? CountWidth'(alloc_host_beats) : '0) -
            CountWidth'(tail_free[client]);
        if (taken) begin
          alloc_q <= alloc_q + VirtualWidth'(alloc_host_beats);
        end else if (empties) begin
          alloc_q <= next_block;
        end
        if (tail_free[client]) begin
          tail_q <= release_block[client] ? next_block : tail_q + 1'b1;
        end
        if (grow[client]) begin
          table_q[map_index] <= pick_block_index;
        end
      end
    end

`ifndef SYNTHESIS
    // Reset sampled by the assertions only, not by the logic.
    // verilator lint_off SYNCASYNCNET
    alloc_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken |-> CountWidth'(alloc_host_beats) <= room[client])
    else $error("nr_dma_rob_space client %0d allocation without room", client);

    read_size :
    assert property (@(posedge clk) disable iff (!rst_n)
        taken |-> 32'(alloc_host_beats) <= max_beats(
        client
    ))
    else $error("nr_dma_rob_space client %0d read above its reserve", client);

    release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_block[client] |-> !free_q[released[client]])
    else $error("nr_dma_rob_space client %0d released a free block", client);

    ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(held_q) <= RingBlocks && 32'(used_q) + 32'(tail_q[BlockShift-1:0]) <=
        32'(held_q) * BlockBeats)
    else $error("nr_dma_rob_space client %0d ring overfilled", client);

    empty_on_boundary :
    assert property (@(posedge clk) disable iff (!rst_n)
        used_q == '0 |-> tail_q[BlockShift-1:0] == '0 && alloc_q == tail_q)
    else $error("nr_dma_rob_space client %0d empty ring inside a block", client);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  assign alloc_start = alloc_pointer[alloc_client];
  assign write_slot  = write_lookup[write_client];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  reserves_kept :
  assert property (@(posedge clk) disable iff (!rst_n) free_count_q >= deficit_total)
  else $error("nr_dma_rob_space free blocks below the reserves owed");

  free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count_q) == $countones(free_q))
  else $error("nr_dma_rob_space free count differs from the free map");

  grow_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) grow_valid |-> free_q[pick_block_index])
  else $error("nr_dma_rob_space block granted twice");

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
