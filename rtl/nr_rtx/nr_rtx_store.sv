// =============================================================================
// nr_rtx_store.sv
// Record headers, SGE chains and retransmission reads
// =============================================================================

module nr_rtx_store
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type rec_hdr_t = nr_rec_hdr_t,
    parameter type rec_rd_req_t = nr_rec_rd_req_t,
    parameter type rec_rd_rsp_t = nr_rec_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Header write for an accepted record, linked behind prev
    input logic                                   hdr_we,
    input logic     [$clog2(Cfg.num_records)-1:0] hdr_rec,
    input rec_hdr_t                               hdr,
    input logic                                   link_valid,
    input logic     [$clog2(Cfg.num_records)-1:0] link_prev,
    input logic                                   retire_valid,
    input logic     [$clog2(Cfg.num_records)-1:0] retire_rec,

    // One plan per header with SGEs: store them for rec, or drop them
    input  logic                               plan_valid,
    output logic                               plan_ready,
    input  logic                               plan_store,
    input  logic [$clog2(Cfg.num_records)-1:0] plan_rec,
    output logic                               plan_room,
    output logic [ $clog2(Cfg.num_sges+1)-1:0] sge_available,

    // Retired records and their SGE chains, and records back to the pool
    input  logic                               release_valid,
    output logic                               release_ready,
    input  logic [$clog2(Cfg.num_records)-1:0] release_rec,
    input  logic [                        4:0] release_count,
    output logic                               release_room,
    output logic                               release_spare,
    output logic                               rec_free_valid,
    output logic [$clog2(Cfg.num_records)-1:0] rec_free_index,
    output logic                               sge_stored,

    // SGE beats from nr_req
    input  logic         sge_wr_valid,
    output logic         sge_wr_ready,
    input  nr_sge_beat_t sge_wr,

    // Retransmission reads from nr_req
    input  logic         rec_rd_valid,
    output logic         rec_rd_ready,
    input  rec_rd_req_t  rec_rd,
    output logic         rec_rd_rsp_valid,
    input  logic         rec_rd_rsp_ready,
    output rec_rd_rsp_t  rec_rd_rsp,
    output logic         rec_sge_valid,
    input  logic         rec_sge_ready,
    output nr_sge_beat_t rec_sge,
    output logic         walk_end,

    // SGE reads for placement, served behind those of nr_req
    input  logic                                       place_rd_valid,
    output logic                                       place_rd_ready,
    input  logic         [$clog2(Cfg.num_records)-1:0] place_rd_rec,
    input  logic                                       place_rd_from,
    input  logic         [   $clog2(Cfg.num_sges)-1:0] place_rd_sge,
    output logic                                       place_sge_valid,
    input  logic                                       place_sge_ready,
    output nr_sge_beat_t                               place_sge,
    output logic         [   $clog2(Cfg.num_sges)-1:0] place_sge_next,
    output logic         [                        4:0] place_sge_left
);

  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned NumSges = Cfg.num_sges;
  localparam int unsigned RecW = $clog2(NumRecords);
  localparam int unsigned SgeW = $clog2(NumSges);
  localparam int unsigned PlanDepth = 8;
  localparam int unsigned ReleaseDepth = 16;

  typedef logic [RecW-1:0] rec_t;
  typedef logic [SgeW-1:0] sge_t;

  typedef struct packed {
    logic store;
    rec_t rec;
  } plan_t;

  // ---------------------------------------------------------------------------
  // Header, link and chain RAMs
  // ---------------------------------------------------------------------------

  logic                      hdr_re;
  rec_t                      hdr_raddr;
  rec_hdr_t                  hdr_rdata;
  logic                      next_re;
  rec_t                      next_rdata;
  logic     [NumRecords-1:0] has_next_q;
  logic     [NumRecords-1:0] retired_q;
  logic                      first_we;
  rec_t                      first_waddr;
  sge_t                      first_wdata;
  logic                      first_re;
  rec_t                      first_raddr;
  sge_t                      first_rdata;
  logic                      sge_we;
  sge_t                      sge_waddr;
  logic                      sge_re;
  sge_t                      sge_raddr;
  nr_sge_t                   sge_rdata;
  logic                      chain_we;
  sge_t                      chain_waddr;
  sge_t                      chain_wdata;
  logic                      chain_re;
  sge_t                      chain_raddr;
  sge_t                      chain_rdata;

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width($bits(rec_hdr_t))
  ) u_hdr_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (hdr_we),
      .waddr(hdr_rec),
      .wdata(hdr),
      .re   (hdr_re),
      .raddr(hdr_raddr),
      .rdata(hdr_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width(RecW)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (hdr_we && link_valid),
      .waddr(link_prev),
      .wdata(hdr_rec),
      .re   (next_re),
      .raddr(hdr_raddr),
      .rdata(next_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width(SgeW)
  ) u_first_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (first_we),
      .waddr(first_waddr),
      .wdata(first_wdata),
      .re   (first_re),
      .raddr(first_raddr),
      .rdata(first_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumSges),
      .Width($bits(nr_sge_t))
  ) u_sge_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (sge_we),
      .waddr(sge_waddr),
      .wdata(sge_wr.sge),
      .re   (sge_re),
      .raddr(sge_raddr),
      .rdata(sge_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumSges),
      .Width(SgeW)
  ) u_chain_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (chain_we),
      .waddr(chain_waddr),
      .wdata(chain_wdata),
      .re   (chain_re),
      .raddr(chain_raddr),
      .rdata(chain_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      has_next_q <= '0;
    end else if (hdr_we) begin
      has_next_q[hdr_rec] <= 1'b0;
      if (link_valid) begin
        has_next_q[link_prev] <= 1'b1;
      end
    end
  end

  // A record stays marked from its pop until it is taken again, so a restart
  // walk that reads it after an acknowledge resends none of its PSNs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else begin
      if (hdr_we) begin
        retired_q[hdr_rec] <= 1'b0;
      end
      if (retire_valid) begin
        retired_q[retire_rec] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SGE pool
  // ---------------------------------------------------------------------------

  logic free_push;
  sge_t free_index;
  logic pool_valid;
  logic pool_ready;
  sge_t pool_index;

  nr_rtx_freelist #(
      .Depth(NumSges)
  ) u_sge_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .free_valid (free_push),
      .free_index (free_index),
      .alloc_valid(pool_valid),
      .alloc_ready(pool_ready),
      .alloc_index(pool_index),
      .available  (sge_available)
  );

  // ---------------------------------------------------------------------------
  // SGE writer
  // ---------------------------------------------------------------------------

  logic plan_head_valid;
  plan_t plan_head;
  logic plan_pop;
  logic beat_fire;
  logic beat_first_q;
  sge_t beat_prev_q;
  logic [$clog2(PlanDepth+1)-1:0] plan_count;

  nr_fifo #(
      .T    (plan_t),
      .Depth(PlanDepth)
  ) u_plan_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(plan_valid),
      .push_ready(plan_ready),
      .push_data ({plan_store, plan_rec}),
      .pop_valid (plan_head_valid),
      .pop_ready (plan_pop),
      .pop_data  (plan_head),
      .count     (plan_count)
  );

  // A record whose SGE plan is still queued has no chain yet. Its release
  // and its reads wait for the plan, which after reset waits for the pool
  // to fill.
  logic [NumRecords-1:0] unstored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unstored_q <= '0;
    end else begin
      if (plan_pop && plan_head.store) begin
        unstored_q[plan_head.rec] <= 1'b0;
      end
      if (plan_valid && plan_store) begin
        unstored_q[plan_rec] <= 1'b1;
      end
    end
  end

  assign sge_wr_ready = plan_head_valid && (!plan_head.store || pool_valid);
  assign beat_fire    = sge_wr_valid && sge_wr_ready;
  assign plan_pop     = beat_fire && sge_wr.last;
  assign pool_ready   = beat_fire && plan_head.store;
  assign sge_stored   = pool_ready;

  assign sge_we       = pool_ready;
  assign sge_waddr    = pool_index;
  assign first_we     = pool_ready && beat_first_q;
  assign first_waddr  = plan_head.rec;
  assign first_wdata  = pool_index;
  assign chain_we     = pool_ready && !beat_first_q;
  assign chain_waddr  = beat_prev_q;
  assign chain_wdata  = pool_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_first_q <= 1'b1;
      beat_prev_q  <= '0;
    end else if (beat_fire) begin
      beat_first_q <= sge_wr.last;
      beat_prev_q  <= pool_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Retransmission reads
  // ---------------------------------------------------------------------------

  // A read returns the header, then walks the SGE chain at one link per three
  // cycles. The first-SGE and chain RAMs are shared with the release walk,
  // which takes the cycles this walk leaves free.
  typedef enum logic [2:0] {
    RD_IDLE   = 3'd0,
    RD_HEADER = 3'd1,
    RD_RSP    = 3'd2,
    RD_SGE    = 3'd3,
    RD_BEAT   = 3'd4
  } rd_state_e;

  rd_state_e         rd_state_q;
  rec_rd_req_t       rd_req_q;
  logic        [4:0] rd_left_q;
  sge_t              rd_cur_q;
  logic              rd_first_q;

  logic              rd_place_q;
  logic              rd_last_q;
  logic              ready_en_q;

  // Record reads are refused until the cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en_q <= 1'b0;
    end else begin
      ready_en_q <= 1'b1;
    end
  end
  logic        rd_start;
  logic        beat_valid_q;
  logic        beat_ready;
  rec_rd_req_t place_req;

  always_comb begin
    place_req     = '0;
    place_req.rec = nr_rec_t'(place_rd_rec);
  end

  logic rd_waits;

  assign rd_waits = rec_rd_valid ? unstored_q[rec_t'(rec_rd.rec)] : unstored_q[place_rd_rec];
  assign rec_rd_ready = ready_en_q && (rd_state_q == RD_IDLE) && !rd_waits;
  assign place_rd_ready = ready_en_q && (rd_state_q == RD_IDLE) && !rec_rd_valid && !rd_waits;
  assign rd_start = ready_en_q && (rec_rd_valid || place_rd_valid) && (rd_state_q == RD_IDLE) &&
      !rd_waits;
  assign hdr_re = rd_start;
  assign next_re = rd_start;
  assign hdr_raddr = rec_rd_valid ? rec_t'(rec_rd.rec) : place_rd_rec;
  assign rec_sge_valid = beat_valid_q && !rd_place_q;
  assign place_sge_valid = beat_valid_q && rd_place_q;
  assign place_sge = rec_sge;
  assign place_sge_next = rd_cur_q;
  assign place_sge_left = rd_left_q - 1'b1;
  assign beat_ready = rd_place_q ? place_sge_ready : rec_sge_ready;

  // A walk of nr_req ends with the last beat of a record that has no successor
  assign walk_end = !rd_place_q && rd_last_q &&
      ((rd_state_q == RD_RSP && rec_rd_rsp_valid && rec_rd_rsp_ready && rd_left_q == '0) ||
       (rd_state_q == RD_BEAT && beat_valid_q && beat_ready && rd_left_q == 5'd1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state_q       <= RD_IDLE;
      rd_req_q         <= '0;
      rd_left_q        <= '0;
      rd_cur_q         <= '0;
      rd_first_q       <= 1'b0;
      rec_rd_rsp_valid <= 1'b0;
      rec_rd_rsp       <= '0;
      beat_valid_q     <= 1'b0;
      rd_place_q       <= 1'b0;
      rd_last_q        <= 1'b0;
      rec_sge          <= '0;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (rd_start) begin
            rd_req_q   <= rec_rd_valid ? rec_rd : place_req;
            rd_place_q <= !rec_rd_valid;
            rd_state_q <= RD_HEADER;
            // A placement read of one SGE from a chain link skips the header
            if (!rec_rd_valid && place_rd_from) begin
              rd_cur_q   <= place_rd_sge;
              rd_left_q  <= 5'd1;
              rd_first_q <= 1'b0;
              rd_last_q  <= 1'b0;
              rd_state_q <= RD_SGE;
            end
          end
        end
        RD_HEADER: begin
          rec_rd_rsp_valid      <= !rd_place_q;
          rec_rd_rsp            <= '0;
          rec_rd_rsp.slot       <= rd_req_q.slot;
          rec_rd_rsp.rec        <= rd_req_q.rec;
          rec_rd_rsp.hdr        <= hdr_rdata;
          rec_rd_rsp.next       <= nr_rec_t'(next_rdata);
          rec_rd_rsp.next_valid <= has_next_q[rec_t'(rd_req_q.rec)];
          rec_rd_rsp.retired    <= retired_q[rec_t'(rd_req_q.rec)];
          rd_left_q             <= hdr_rdata.num_sge;
          rd_last_q             <= !has_next_q[rec_t'(rd_req_q.rec)];
          rd_first_q            <= 1'b1;
          rd_state_q            <= RD_RSP;
        end
        RD_RSP: begin
          if (rd_first_q) begin
            rd_cur_q   <= first_rdata;
            rd_first_q <= 1'b0;
          end
          if (rec_rd_rsp_ready || rd_place_q) begin
            rec_rd_rsp_valid <= 1'b0;
            rd_state_q       <= (rd_left_q == '0) ? RD_IDLE : RD_SGE;
          end
        end
        RD_SGE: begin
          // Index read issued this cycle; data and next link arrive next cycle
          rd_state_q <= RD_BEAT;
        end
        RD_BEAT: begin
          if (!beat_valid_q) begin
            beat_valid_q <= 1'b1;
            rec_sge.sge  <= sge_rdata;
            rec_sge.last <= (rd_left_q == 5'd1);
            rd_cur_q     <= chain_rdata;
          end else if (beat_ready) begin
            beat_valid_q <= 1'b0;
            rd_left_q    <= rd_left_q - 1'b1;
            rd_state_q   <= (rd_left_q == 5'd1) ? RD_IDLE : RD_SGE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Release walk
  // ---------------------------------------------------------------------------

  typedef struct packed {
    rec_t       rec;
    logic [4:0] count;
  } release_t;

  logic                                  rel_head_valid;
  release_t                              rel_head;
  logic                                  rel_pop;
  logic     [$clog2(ReleaseDepth+1)-1:0] release_fill;
  logic                                  chain_valid_q;
  logic                                  chain_first_q;
  logic                                  chain_link_q;
  sge_t                                  chain_cur_q;
  logic     [                       4:0] chain_left_q;
  sge_t                                  chain_cur;
  logic                                  chain_step;
  logic                                  chain_last;
  logic                                  chain_done;
  logic                                  rel_start;
  logic                                  rd_reads_first;
  logic                                  rd_reads_chain;

  nr_fifo #(
      .T    (release_t),
      .Depth(ReleaseDepth)
  ) u_release_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_valid),
      .push_ready(release_ready),
      .push_data ({release_rec, release_count}),
      .pop_valid (rel_head_valid),
      .pop_ready (rel_pop),
      .pop_data  (rel_head),
      .count     (release_fill)
  );

  // Room for every operation the tracker pipeline may still commit
  assign release_room = 32'(release_fill) + 3 <= ReleaseDepth;
  assign release_spare = 32'(release_fill) + 4 <= ReleaseDepth;
  assign plan_room = 32'(plan_count) + 3 <= PlanDepth;

  // Port use: the retransmission walk first, the release walk otherwise
  assign rd_reads_first = (rd_state_q == RD_HEADER);
  assign rd_reads_chain = (rd_state_q == RD_SGE);

  // The current SGE of a chain comes from the RAM read of the cycle before,
  // or from a register after a stall.
  assign chain_cur = chain_first_q ? first_rdata : chain_link_q ? chain_rdata : chain_cur_q;
  assign chain_last = (chain_left_q == 5'd1);

  // One SGE per cycle. An SGE with a successor is freed in the cycle its
  // link is read, and the last one without a read. The freed index cannot
  // be written again before the writer takes it from the pool, which is
  // after this read.
  assign chain_step = chain_valid_q && (chain_last || !rd_reads_chain);
  assign chain_done = chain_step && chain_last;

  // A record is freed in the cycle its first-SGE pointer is read, and a
  // record without SGEs at once, so a new owner never sees its old chain.
  assign rel_start = rel_head_valid && (!chain_valid_q || chain_done) &&
      (rel_head.count == '0 || (!rd_reads_first && !unstored_q[rel_head.rec]));
  assign rel_pop = rel_start;

  assign rec_free_valid = rel_start;
  assign rec_free_index = rel_head.rec;
  assign free_push = chain_step;
  assign free_index = chain_cur;

  always_comb begin
    first_re    = rd_reads_first || (rel_start && rel_head.count != '0);
    first_raddr = rd_reads_first ? rec_t'(rd_req_q.rec) : rel_head.rec;
    chain_re    = rd_reads_chain || (chain_step && !chain_last);
    chain_raddr = rd_reads_chain ? rd_cur_q : chain_cur;
    sge_re      = rd_reads_chain;
    sge_raddr   = rd_cur_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q <= 1'b0;
      chain_first_q <= 1'b0;
      chain_link_q  <= 1'b0;
      chain_cur_q   <= '0;
      chain_left_q  <= '0;
    end else begin
      chain_cur_q <= chain_cur;
      if (rel_start && rel_head.count != '0) begin
        chain_valid_q <= 1'b1;
        chain_first_q <= 1'b1;
        chain_link_q  <= 1'b0;
        chain_left_q  <= rel_head.count;
      end else if (chain_done) begin
        chain_valid_q <= 1'b0;
        chain_first_q <= 1'b0;
        chain_link_q  <= 1'b0;
      end else if (chain_valid_q) begin
        chain_first_q <= 1'b0;
        chain_link_q  <= chain_step;
        if (chain_step) begin
          chain_left_q <= chain_left_q - 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_rd_rsp_valid && !rec_rd_rsp_ready |=> rec_rd_rsp_valid && $stable(
      rec_rd_rsp
  ))
  else $error("nr_rtx_store record read response changed under stall");

  sge_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_q && !beat_ready |=> beat_valid_q && $stable(
      rec_sge
  ))
  else $error("nr_rtx_store SGE beat changed under stall");

  plan_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) plan_valid |-> plan_ready)
  else $error("nr_rtx_store SGE plan overflow");

  plan_for_free_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_valid && plan_store |-> !unstored_q[plan_rec])
  else $error("nr_rtx_store SGE plan for a record that already has one queued");

  release_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_ready)
  else $error("nr_rtx_store release queue overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
