// =============================================================================
// nr_rdat_ring.sv
// Read/Atomic ring writes and duplicate Atomic lookups
// =============================================================================

module nr_rdat_ring
  import nr_pkg::*;
#(
    parameter int unsigned Depth   = 4,
    parameter int unsigned Writes  = 4,
    parameter int unsigned Entries = 256
) (
    input logic clk,
    input logic rst_n,

    input logic [ADDR_W-1:0] ctx_base,

    // Entry of a retired Read or Atomic
    input  logic                                 push_valid,
    output logic                                 push_ready,
    input  nr_qpn_t                              push_qpn,
    input  logic           [                3:0] push_index,
    input  nr_ring_entry_t                       push_entry,
    input  logic           [$clog2(Entries)-1:0] push_pool,

    // Ring search for a duplicate Atomic
    input  logic           lookup_valid,
    input  nr_qpn_t        lookup_qpn,
    input  nr_psn_t        lookup_psn,
    input  logic    [ 3:0] lookup_head,
    input  logic    [ 4:0] lookup_count,
    output logic           lookup_done,
    output logic           lookup_found,
    output logic    [63:0] lookup_value,

    output logic            ring_rd_req_valid,
    input  logic            ring_rd_req_ready,
    output nr_dma_rd_req_t  ring_rd_req,
    input  logic            ring_rd_data_valid,
    output logic            ring_rd_data_ready,
    // The ring read returns in order, and a failed read finds no entry
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t ring_rd_data,
    // verilator lint_on UNUSEDSIGNAL
    output logic            ring_wr_req_valid,
    input  logic            ring_wr_req_ready,
    output nr_dma_wr_req_t  ring_wr_req,
    output logic            ring_wr_data_valid,
    input  logic            ring_wr_data_ready,
    output nr_dma_wr_data_t ring_wr_data,
    input  logic            ring_wr_done_valid,
    // A failed ring write is not retried
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_wr_done_t ring_wr_done,
    // verilator lint_on UNUSEDSIGNAL

    // Pool entry whose ring write has its response
    output logic                       retire_valid,
    output logic [$clog2(Entries)-1:0] retire_pool
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned TagW = $clog2(Writes);
  localparam int unsigned PoolIndexW = $clog2(Entries);
  localparam int unsigned RingBytes = RING_ENTRIES * 16;

  typedef struct packed {
    logic [PoolIndexW-1:0] pool;
    logic [31:0]           addr_low;
    logic [1:0]            addr_carry;
    nr_ring_entry_t        entry;
  } nr_rdat_ring_write_t;

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------

  // The entry offset qpn * 512 + 256 + index * 16 is a concatenation. The
  // 64-bit add of the context base is split: the low word at push, the high
  // word when the request is formed.
  nr_rdat_ring_write_t            queue_q   [Depth];
  logic                [PtrW-1:0] write_q;
  logic                [PtrW-1:0] read_q;
  logic                [  PtrW:0] count_q;
  logic                           pop;
  logic                [    32:0] offset;
  logic                [    32:0] low_sum;
  nr_rdat_ring_write_t            push_item;

  assign push_ready = (count_q != (PtrW + 1)'(Depth));
  assign offset     = {push_qpn, 1'b1, push_index, 4'b0000};
  assign low_sum    = {1'b0, ctx_base[31:0]} + {1'b0, offset[31:0]};

  always_comb begin
    push_item            = '0;
    push_item.pool       = push_pool;
    push_item.addr_low   = low_sum[31:0];
    push_item.addr_carry = 2'(offset[32]) + 2'(low_sum[32]);
    push_item.entry      = push_entry;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_valid && push_ready) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
      if ((push_valid && push_ready) && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !(push_valid && push_ready)) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid && push_ready) begin
      queue_q[write_q] <= push_item;
    end
  end

  // ---------------------------------------------------------------------------
  // Write issue
  // ---------------------------------------------------------------------------

  logic            [    Writes-1:0]                 open_q;
  logic            [    Writes-1:0][PoolIndexW-1:0] open_pool_q;
  logic            [      TagW-1:0]                 free_tag;
  logic                                             tag_free;
  logic                                             req_valid_q;
  nr_dma_wr_req_t                                   req_q;
  logic                                             data_valid_q;
  nr_dma_wr_data_t                                  data_q;
  logic            [PoolIndexW-1:0]                 stage_pool_q;
  logic            [      TagW-1:0]                 stage_tag_q;
  logic                                             stage_busy;
  logic                                             done_fire;
  logic            [      TagW-1:0]                 done_tag;

  always_comb begin
    tag_free = 1'b0;
    free_tag = '0;
    for (int i = Writes - 1; i >= 0; i--) begin
      if (!open_q[i]) begin
        tag_free = 1'b1;
        free_tag = TagW'(i);
      end
    end
  end

  assign stage_busy = req_valid_q || data_valid_q;
  assign pop        = (count_q != '0) && !stage_busy && tag_free;
  assign done_fire  = ring_wr_done_valid;
  assign done_tag   = TagW'(ring_wr_done.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      data_valid_q <= 1'b0;
      open_q       <= '0;
      open_pool_q  <= '0;
      stage_pool_q <= '0;
      stage_tag_q  <= '0;
    end else begin
      if (pop) begin
        req_valid_q  <= 1'b1;
        stage_pool_q <= queue_q[read_q].pool;
        stage_tag_q  <= free_tag;
      end else if (req_valid_q && ring_wr_req_ready) begin
        req_valid_q  <= 1'b0;
        data_valid_q <= 1'b1;
      end else if (data_valid_q && ring_wr_data_ready) begin
        data_valid_q             <= 1'b0;
        open_q[stage_tag_q]      <= 1'b1;
        open_pool_q[stage_tag_q] <= stage_pool_q;
      end
      if (done_fire) begin
        open_q[done_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      req_q.addr <= {ctx_base[63:32] + 32'(queue_q[read_q].addr_carry), queue_q[read_q].addr_low};
      req_q.len <= PLEN_W'(16);
      req_q.from_rxb <= 1'b0;
      req_q.rxb_addr <= '0;
      req_q.epoch <= 1'b0;
      req_q.tag <= TAG_W'(free_tag);
      data_q.data <= DATA_W'(queue_q[read_q].entry);
      data_q.keep <= BYTES_W'(16'hffff);
      data_q.last <= 1'b1;
    end
  end

  assign ring_wr_req_valid  = req_valid_q;
  assign ring_wr_req        = req_q;
  assign ring_wr_data_valid = data_valid_q;
  assign ring_wr_data       = data_q;

  // ---------------------------------------------------------------------------
  // Duplicate Atomic lookup
  // ---------------------------------------------------------------------------

  // The whole ring is read (four beats) and every entry compared with the
  // duplicate's PSN as the beats arrive. Only the ring_count entries written
  // before ring_head count, so entries left by an earlier QP with the same
  // QPN, or from before a reset of this one, never match.
  typedef enum logic [1:0] {
    L_IDLE,
    L_ADDR,
    L_REQUEST,
    L_DATA
  } nr_rdat_lookup_state_e;

  nr_rdat_lookup_state_e        lookup_state_q;
  logic                  [32:0] lookup_low_q;
  logic                  [ 1:0] lookup_carry_q;
  logic                         rd_valid_q;
  nr_dma_rd_req_t               rd_q;
  logic                         found_q;
  logic                  [63:0] value_q;
  logic                         done_q;
  logic                         beat_found;
  logic                  [63:0] beat_value;
  logic                  [ 1:0] beat_q;

  always_comb begin
    beat_found = 1'b0;
    beat_value = '0;
    for (int lane = 0; lane < 4; lane++) begin
      // The search needs the first PSN only, because Atomics take one PSN
      // verilator lint_off UNUSEDSIGNAL
      nr_ring_entry_t       entry;
      // verilator lint_on UNUSEDSIGNAL
      logic           [3:0] age;
      logic                 current;
      entry   = nr_ring_entry_t'(ring_rd_data.data[128*lane+:128]);
      age     = lookup_head - 4'd1 - {beat_q, 2'(lane)};
      current = {1'b0, age} < lookup_count;
      if (current && entry.valid && entry.atomic != '0 && entry.first_psn == lookup_psn) begin
        beat_found = 1'b1;
        beat_value = entry.orig_value;
      end
    end
  end

  assign ring_rd_data_ready = (lookup_state_q == L_DATA);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state_q <= L_IDLE;
      rd_valid_q     <= 1'b0;
      found_q        <= 1'b0;
      done_q         <= 1'b0;
      beat_q         <= '0;
    end else begin
      done_q <= 1'b0;
      unique case (lookup_state_q)
        L_IDLE: begin
          found_q <= 1'b0;
          if (lookup_valid && !done_q) begin
            lookup_state_q <= L_ADDR;
          end
        end
        L_ADDR: begin
          rd_valid_q     <= 1'b1;
          beat_q         <= '0;
          lookup_state_q <= L_REQUEST;
        end
        L_REQUEST: begin
          if (ring_rd_req_ready) begin
            rd_valid_q     <= 1'b0;
            lookup_state_q <= L_DATA;
          end
        end
        L_DATA: begin
          if (ring_rd_data_valid) begin
            beat_q <= beat_q + 1'b1;
            if (beat_found && !ring_rd_data.error) begin
              found_q <= 1'b1;
            end
            if (ring_rd_data.last) begin
              done_q         <= 1'b1;
              lookup_state_q <= L_IDLE;
            end
          end
        end
        default: lookup_state_q <= L_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_state_q == L_IDLE) begin
      lookup_low_q   <= {1'b0, ctx_base[31:0]} + {1'b0, lookup_qpn[22:0], 9'h100};
      lookup_carry_q <= 2'(lookup_qpn[23]);
    end
    if (lookup_state_q == L_ADDR) begin
      rd_q.addr <= {
        ctx_base[63:32] + 32'(lookup_carry_q) + 32'(lookup_low_q[32]), lookup_low_q[31:0]
      };
      rd_q.len <= PLEN_W'(RingBytes);
      rd_q.epoch <= 1'b0;
      rd_q.tag <= '0;
    end
    if (lookup_state_q == L_DATA && ring_rd_data_valid && beat_found) begin
      value_q <= beat_value;
    end
  end

  assign ring_rd_req_valid = rd_valid_q;
  assign ring_rd_req       = rd_q;
  assign lookup_done       = done_q;
  assign lookup_found      = found_q;
  assign lookup_value      = value_q;

  assign retire_valid      = done_fire;
  assign retire_pool       = open_pool_q[done_tag];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  done_is_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_wr_done_valid |-> open_q[done_tag] && 32'(ring_wr_done.tag) < Writes)
  else $error("nr_rdat_ring write response for a write not issued");

  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_wr_req_valid && !ring_wr_req_ready |=> ring_wr_req_valid && $stable(
      ring_wr_req
  ))
  else $error("nr_rdat_ring write request changed under stall");

  read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_rd_req_valid && !ring_rd_req_ready |=> ring_rd_req_valid && $stable(
      ring_rd_req
  ))
  else $error("nr_rdat_ring read request changed under stall");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
