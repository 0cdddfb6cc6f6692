// =============================================================================
// nr_cmd_flush.sv
// Flush done held for the last flushed WR
// =============================================================================

module nr_cmd_flush
  import nr_pkg::*;
#(
    parameter int unsigned Entries    = 16,
    // At least the depth of the nr_rtx completion queue
    parameter int unsigned RtxCqDepth = 8
) (
    input logic clk,
    input logic rst_n,

    // Move to SQ Error or Error issued, with the last WR below the producer
    // index seen by its query, and whether that WR was still to be fetched
    output logic     arm_ready,
    input  logic     arm_valid,
    input  nr_lqpn_t arm_qpn,
    input  nr_idx_t  arm_last,
    input  logic     arm_unfetched,

    // Move to Reset or destroy, which ends any wait of the QP
    input logic     drop_valid,
    input nr_lqpn_t drop_qpn,

    // Flush done from nr_rtx, held here when the QP is watched
    input  logic     held_valid,
    input  nr_lqpn_t held_qpn,
    output logic     held_watched,

    // Send completions done in nr_cq, and its write progress
    input logic            [1:0] cqe_valid,
    input nr_lqpn_t        [1:0] cqe_qpn,
    input nr_idx_t         [1:0] cqe_index,
    input nr_cq_progress_t       cq_progress,

    // Flush done events released
    output logic     done_valid,
    input  logic     done_ready,
    output nr_lqpn_t done_qpn
);

  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned TakenW = $clog2(RtxCqDepth + 1);

  // After the flush done of nr_rtx, an entry waits until every completion
  // that nr_rtx queued before it has left the nr_rtx queue (DRAIN), takes
  // the next CQE write tag one cycle later (SNAP), and waits for the write
  // responses up to that tag (WRITE).
  typedef enum logic [2:0] {
    FENCE_IDLE,
    FENCE_DRAIN,
    FENCE_SNAP,
    FENCE_WRITE,
    FENCE_DONE
  } fence_e;

  logic     [Entries-1:0]             valid_q;
  logic     [Entries-1:0]             unfetched_q;
  logic     [Entries-1:0]             last_seen_q;
  nr_lqpn_t [Entries-1:0]             qpn_q;
  nr_idx_t  [Entries-1:0]             last_q;
  fence_e   [Entries-1:0]             fence_q;
  logic     [Entries-1:0][TakenW-1:0] taken_q;
  nr_tag_t  [Entries-1:0]             snap_q;

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  logic     [Entries-1:0]             arm_hit;
  logic     [Entries-1:0]             drop_hit;
  logic     [Entries-1:0]             held_hit;
  logic     [Entries-1:0]             cqe_hit;
  logic     [Entries-1:0]             ready_entries;
  logic     [ EntryW-1:0]             free_entry;
  logic                               free_valid;
  logic     [ EntryW-1:0]             done_entry;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      arm_hit[e]  = valid_q[e] && qpn_q[e] == arm_qpn;
      drop_hit[e] = valid_q[e] && qpn_q[e] == drop_qpn;
      held_hit[e] = valid_q[e] && qpn_q[e] == held_qpn;
      cqe_hit[e]  = 1'b0;
      for (int p = 0; p < 2; p++) begin
        if (cqe_valid[p] && valid_q[e] && qpn_q[e] == cqe_qpn[p] && last_q[e] == cqe_index[p]) begin
          cqe_hit[e] = 1'b1;
        end
      end
      ready_entries[e] = valid_q[e] && fence_q[e] == FENCE_DONE &&
          (!unfetched_q[e] || last_seen_q[e]);
    end
  end

  always_comb begin
    free_entry = '0;
    free_valid = 1'b0;
    done_entry = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!valid_q[e]) begin
        free_entry = EntryW'(e);
        free_valid = 1'b1;
      end
      if (ready_entries[e]) begin
        done_entry = EntryW'(e);
      end
    end
    // A second move of a watched QP starts its entry again
    for (int e = 0; e < Entries; e++) begin
      if (arm_hit[e]) begin
        free_entry = EntryW'(e);
        free_valid = 1'b1;
      end
    end
  end

  // A full table holds the next move back, so no move goes unwatched
  assign arm_ready    = !(&valid_q);
  assign held_watched = held_hit != '0;
  assign done_valid   = ready_entries != '0;
  assign done_qpn     = qpn_q[done_entry];

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // Released and dropped entries
  logic [Entries-1:0] release_entries;

  always_comb begin
    release_entries = drop_valid ? drop_hit : '0;
    if (done_valid && done_ready) begin
      release_entries[done_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q     <= '0;
      last_seen_q <= '0;
    end else begin
      last_seen_q <= last_seen_q | cqe_hit;
      valid_q     <= valid_q & ~release_entries;
      if (arm_valid && free_valid) begin
        valid_q[free_entry]     <= 1'b1;
        last_seen_q[free_entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arm_valid && free_valid) begin
      qpn_q[free_entry]       <= arm_qpn;
      last_q[free_entry]      <= arm_last;
      unfetched_q[free_entry] <= arm_unfetched;
    end
  end

  // ---------------------------------------------------------------------------
  // Completion fence
  // ---------------------------------------------------------------------------

  // nr_rtx queues its last flush completion no later than its flush done,
  // but in a separate queue. The completion has left that queue once the
  // port was seen idle, or once RtxCqDepth completions were taken, after the
  // flush done arrived here. The idle and taken flags lag the port by one
  // cycle and the entry starts one cycle after the flush done, so both look
  // at cycles from the arrival on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_q <= '{default: FENCE_IDLE};
      taken_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        unique case (fence_q[e])
          FENCE_IDLE: begin
            if (held_valid && held_hit[e]) begin
              fence_q[e] <= FENCE_DRAIN;
              taken_q[e] <= '0;
            end
          end
          FENCE_DRAIN: begin
            if (cq_progress.rtx_idle || 32'(taken_q[e]) + 32'(cq_progress.rtx_taken) >= RtxCqDepth) begin
              fence_q[e] <= FENCE_SNAP;
            end else if (cq_progress.rtx_taken) begin
              taken_q[e] <= taken_q[e] + 1'b1;
            end
          end
          FENCE_SNAP: begin
            fence_q[e] <= (cq_progress.answered == cq_progress.issued) ? FENCE_DONE : FENCE_WRITE;
          end
          FENCE_WRITE: begin
            if (cq_progress.answered == snap_q[e]) fence_q[e] <= FENCE_DONE;
          end
          default: ;
        endcase
        // A new move or an end of the watch starts the fence again
        if ((arm_valid && free_valid && free_entry == EntryW'(e)) || release_entries[e]) begin
          fence_q[e] <= FENCE_IDLE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (fence_q[e] == FENCE_SNAP) snap_q[e] <= cq_progress.issued;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  one_entry_per_qp :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arm_hit) && $onehot0(held_hit))
  else $error("nr_cmd_flush QP %0h watched twice", arm_qpn);

  // The executor holds a move back while the table is full
  arm_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) arm_valid |-> free_valid)
  else $error("nr_cmd_flush QP %0h moved without a watch", arm_qpn);

  // A released entry is freed or armed again, so it cannot raise a second done
  one_done_per_arm :
  assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && done_ready |=> !ready_entries[$past(
      done_entry
  )])
  else $error("nr_cmd_flush QP %0h flush done raised twice", done_qpn);

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
