// =============================================================================
// nr_rtx_pipe.sv
// Tracker issue, RAM reads and stage 1
// =============================================================================

module nr_rtx_pipe
  import nr_pkg::*;
  import nr_rtx_pkg::*;
#(
    parameter nr_cfg_t Cfg     = NR_CFG_DEFAULT,
    parameter type     slice_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Sources: a loop pass goes first, then the highest numbered source
    input  logic         [NumSources-1:0] src_room,
    input  logic                          loop_room,
    input  logic         [NumSources-1:0] src_want,
    input  nr_slot_t     [NumSources-1:0] src_slot,
    input  logic         [NumSources-1:0] src_pop,
    input  logic         [NumSources-1:0] src_retry,
    input  logic                          loop_head_valid,
    input  nr_rtx_loop_t                  loop_head,
    output logic                          loop_pop,
    input  nr_psn_t                       rx_psn,
    input  logic                          rx_next_bound,

    // Whether the loop pass in stage 2 goes on, its next pass and its slice
    input logic         loop_continue,
    input nr_rtx_loop_t loop_next,

    // Operation in stage 2 and what stages 0 and 1 read for it
    output logic                                          s2_valid_q,
    output nr_rtx_op_t                                    s2_q,
    output slice_t                                        s2_slice_q,
    output nr_rtx_meta_t                                  meta_rdata,
    output nr_rtx_rd_meta_t                               rd_meta_rdata,
    output logic            [$clog2(Cfg.num_records)-1:0] next_rdata,
    output logic            [$clog2(Cfg.num_records)-1:0] rd_next_rdata,
    output logic                                          rx_current_q,
    output logic                                          rx_stale_q,

    // Writes from stage 2
    input logic                                       slice_we,
    input slice_t                                     slice_wdata,
    input logic                                       meta_we,
    input logic         [$clog2(Cfg.num_records)-1:0] new_rec,
    input nr_rtx_meta_t                               meta_wdata,
    input logic                                       next_we,
    input logic         [$clog2(Cfg.num_records)-1:0] next_waddr,
    input logic                                       rd_next_we,
    input logic         [$clog2(Cfg.num_records)-1:0] rd_next_waddr
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned NumRecords = Cfg.num_records;
  localparam int unsigned RecW = $clog2(NumRecords);

  typedef nr_rtx_op_t op_t;
  typedef nr_rtx_src_e src_e;
  typedef nr_rtx_meta_t meta_t;
  typedef nr_rtx_rd_meta_t rd_meta_t;

  function automatic logic [SlotIdxW-1:0] slot_idx(nr_slot_t slot);
    return slot[SlotIdxW-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  logic                          s1_valid_q;
  op_t                           s1_q;
  logic                          s1_cont_q;
  logic                          s2_cont_q;
  op_t                           s2_op_q;
  slice_t                        s2_ram_q;
  logic         [NumSources-1:0] src_busy_q;
  logic                          issue_valid;
  logic                          issue_cont;
  op_t                           issue_op;
  logic                          cont_active_q;
  nr_slot_t                      cont_slot_q;
  slice_t                        fwd_slice_q;
  nr_rtx_loop_t                  fwd_loop_q;
  logic                          loop_end;
  logic                          sent_free;

  function automatic logic slot_busy(nr_slot_t slot, logic v1, nr_slot_t slot1, logic v2,
                                     nr_slot_t slot2);
    return (v1 && slot1 == slot) || (v2 && slot2 == slot);
  endfunction

  // Loop passes go first, so a slot's loop is never overtaken by a later
  // operation of the same slot. Once a loop has issued its first pass, one
  // pass issues every cycle on the guess that the pass ahead pops its record.
  // The passes behind a pass that ends the loop are dropped.
  always_comb begin
    issue_valid = 1'b0;
    issue_cont  = 1'b0;
    issue_op    = '0;
    loop_pop    = 1'b0;
    if (cont_active_q) begin
      if (loop_room) begin
        issue_valid   = 1'b1;
        issue_cont    = 1'b1;
        issue_op.src  = SRC_LOOP;
        issue_op.slot = cont_slot_q;
      end
    end else if (loop_head_valid) begin
      if (loop_room && !slot_busy(
              loop_head.slot, s1_valid_q, s1_q.slot, s2_valid_q, s2_q.slot
          )) begin
        issue_valid   = 1'b1;
        issue_op.src  = SRC_LOOP;
        issue_op.slot = loop_head.slot;
        issue_op.loop = loop_head;
        loop_pop      = 1'b1;
      end
    end else begin
      for (int source = NumSources - 1; source >= 0; source--) begin
        if (src_want[source] && src_room[source] && !src_busy_q[source] && !slot_busy(
                src_slot[source], s1_valid_q, s1_q.slot, s2_valid_q, s2_q.slot
            )) begin
          issue_valid   = 1'b1;
          issue_op      = '0;
          issue_op.src  = src_e'(source);
          issue_op.slot = src_slot[source];
        end
      end
    end

    // Sent reports of other slots fill the cycles a waiting loop leaves.
    // nr_req finishes a restart and takes allocation responses only once its
    // packets have been reported, so a loop waiting on its queues must not
    // hold the reports back.
    if (!issue_valid && sent_free) begin
      issue_valid   = 1'b1;
      issue_op      = '0;
      issue_op.src  = SRC_SENT;
      issue_op.slot = src_slot[SRC_SENT];
    end
  end

  // A sent report reads and writes only its own slice and arms its timer, so
  // it is independent of a loop of another slot.
  assign sent_free = src_want[SRC_SENT] && src_room[SRC_SENT] && !src_busy_q[SRC_SENT] &&
      !(cont_active_q && cont_slot_q == src_slot[SRC_SENT]) &&
      !(loop_head_valid && loop_head.slot == src_slot[SRC_SENT]) &&
      !slot_busy(
      src_slot[SRC_SENT], s1_valid_q, s1_q.slot, s2_valid_q, s2_q.slot
  );

  // ---------------------------------------------------------------------------
  // Slice and record RAMs
  // ---------------------------------------------------------------------------

  slice_t                               slice_rdata;
  slice_t                               s2_slice;
  logic   [$clog2(Cfg.num_records)-1:0] head_raddr;
  logic   [$clog2(Cfg.num_records)-1:0] rd_raddr;
  logic                                 s2_pops;

  // A pass that goes on either popped its head record or moved between the
  // flush steps, which pop nothing.
  assign s2_pops = s2_q.loop.mode != LOOP_FLUSH_ACK && s2_q.loop.mode != LOOP_FLUSH_RNR;

  // Record addresses of stage 1. A pass right behind a pass of its loop
  // follows the next pointers that pass has just read.
  always_comb begin
    head_raddr = slice_rdata.head;
    rd_raddr   = slice_rdata.rd_rec;
    if (s1_cont_q) begin
      if (s2_valid_q && s2_q.src == SRC_LOOP) begin
        head_raddr = s2_pops ? next_rdata : s2_slice.head;
        rd_raddr   = (s2_pops && s2_slice.rd_valid && s2_slice.rd_rec == s2_slice.head) ?
            rd_next_rdata : s2_slice.rd_rec;
      end else begin
        head_raddr = fwd_slice_q.head;
        rd_raddr   = fwd_slice_q.rd_rec;
      end
    end
  end

  nr_ram_1r1w #(
      .Depth(NumSlots),
      .Width($bits(slice_t))
  ) u_slice_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (slice_we),
      .waddr(slot_idx(s2_q.slot)),
      .wdata(slice_wdata),
      .re   (issue_valid),
      .raddr(slot_idx(issue_op.slot)),
      .rdata(slice_rdata)
  );

  // Stage 1 reads the head record and the oldest outstanding Read
  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width($bits(meta_t))
  ) u_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (meta_we),
      .waddr(new_rec),
      .wdata(meta_wdata),
      .re   (s1_valid_q),
      .raddr(head_raddr),
      .rdata(meta_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width($bits(rd_meta_t))
  ) u_rd_meta_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (meta_we),
      .waddr(new_rec),
      .wdata({meta_wdata.first, meta_wdata.last}),
      .re   (s1_valid_q),
      .raddr(rd_raddr),
      .rdata(rd_meta_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width(RecW)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(new_rec),
      .re   (s1_valid_q),
      .raddr(head_raddr),
      .rdata(next_rdata)
  );

  nr_ram_1r1w #(
      .Depth(NumRecords),
      .Width(RecW)
  ) u_rd_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (rd_next_we),
      .waddr(rd_next_waddr),
      .wdata(new_rec),
      .re   (s1_valid_q),
      .raddr(rd_raddr),
      .rdata(rd_next_rdata)
  );

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  logic rx_past_una;
  logic rx_within_sent;
  logic rx_before_next;

  // Response class against the oldest unacknowledged and newest sent PSNs.
  // Two half-space compares in parallel give the same class as the distance
  // compare of the model, because no more than half the PSN space is ever
  // outstanding, and they keep the RAM output to one adder.
  assign rx_past_una    = psn_ge(rx_psn, slice_rdata.una);
  assign rx_within_sent = psn_ge(slice_rdata.sent_psn, rx_psn);
  assign rx_before_next = psn_diff(rx_psn, slice_rdata.next_psn) [PSN_W-1];

  // A continuing pass takes the slice and loop state its predecessor left
  assign s2_slice = s2_cont_q ? fwd_slice_q : s2_ram_q;

  always_comb begin
    s2_q = s2_op_q;
    if (s2_cont_q) begin
      s2_q.loop = fwd_loop_q;
    end
  end

  assign s2_slice_q = s2_slice;
  assign loop_end   = s2_valid_q && s2_q.src == SRC_LOOP && !loop_continue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q    <= 1'b0;
      s1_q          <= '0;
      s1_cont_q     <= 1'b0;
      s2_valid_q    <= 1'b0;
      s2_op_q       <= '0;
      s2_cont_q     <= 1'b0;
      s2_ram_q      <= '0;
      src_busy_q    <= '0;
      rx_current_q  <= 1'b0;
      rx_stale_q    <= 1'b0;
      cont_active_q <= 1'b0;
      cont_slot_q   <= '0;
      fwd_slice_q   <= '0;
      fwd_loop_q    <= '0;
    end else begin
      // Passes issued behind the end of their loop are dropped
      s1_valid_q <= issue_valid && !(loop_end && issue_cont);
      s1_cont_q  <= issue_cont;
      if (issue_valid) begin
        s1_q <= issue_op;
      end
      s2_valid_q <= s1_valid_q && !(loop_end && s1_cont_q);
      s2_cont_q  <= s1_cont_q;
      if (loop_end) begin
        cont_active_q <= 1'b0;
      end else if (issue_valid && issue_op.src == SRC_LOOP) begin
        cont_active_q <= 1'b1;
        cont_slot_q   <= issue_op.slot;
      end
      if (s2_valid_q && s2_q.src == SRC_LOOP) begin
        fwd_slice_q <= slice_wdata;
        fwd_loop_q  <= loop_next;
      end
      if (s1_valid_q) begin
        s2_op_q      <= s1_q;
        s2_ram_q     <= slice_rdata;
        // A Read request is one packet, so the newest sent PSN falls short of
        // its later responses. Read responses and NAKs are bounded by the
        // next new PSN.
        rx_current_q <= rx_past_una && (rx_next_bound ? rx_before_next : rx_within_sent);
        rx_stale_q   <= !rx_past_una;
      end
      for (int source = 0; source < NumSources; source++) begin
        if (issue_valid && issue_op.src == src_e'(source)) begin
          src_busy_q[source] <= 1'b1;
        end else if (src_pop[source] || src_retry[source]) begin
          src_busy_q[source] <= 1'b0;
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
  one_op_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && s2_valid_q && !s1_cont_q |-> s1_q.slot != s2_q.slot)
  else $error("nr_rtx_pipe two operations of one slot in flight");

  // An operation of another slot issued the cycle before a loop's first pass
  // may still be in stage 2, so the rule is checked where operations issue
  loop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cont_active_q && issue_valid |-> (issue_cont && issue_op.slot == cont_slot_q) ||
      (issue_op.src == SRC_SENT && issue_op.slot != cont_slot_q))
  else $error("nr_rtx_pipe operation issued inside a running loop");

  loop_not_overtaken :
  assert property (@(posedge clk) disable iff (!rst_n)
      cont_active_q && s2_valid_q && s2_q.src != SRC_LOOP |-> s2_q.slot != cont_slot_q)
  else $error("nr_rtx_pipe operation of a looping slot behind its loop");

  source_busy_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op.src != SRC_LOOP |-> !src_busy_q[issue_op.src])
  else $error("nr_rtx_pipe second operation of one source issued");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
