// =============================================================================
// nr_rdat_pool.sv
// Read/Atomic entry pool in allocation order
// =============================================================================

module nr_rdat_pool
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 256,
    parameter type job_t = logic
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input  logic                           push_valid,
    output logic                           push_ready,
    input  job_t                           push_job,
    input  nr_slot_t                       push_slot,
    input  logic                           push_fetch,
    output logic     [$clog2(Entries)-1:0] push_index,

    // Entry allocated for the fetch stage
    input  logic [$clog2(Entries)-1:0] probe_index,
    output logic                       probe_fetch,

    // Rewrite of an entry not yet sent
    input logic                       patch_valid,
    input logic [$clog2(Entries)-1:0] patch_index,
    input job_t                       patch_job,

    // Oldest entry not yet sent, read ahead from the RAM
    output logic                       head_valid,
    output job_t                       head,
    output logic [$clog2(Entries)-1:0] head_index,
    input  logic                       pop,
    input  logic                       pop_done,

    // Entry whose ring write has its response
    input logic                       done_valid,
    input logic [$clog2(Entries)-1:0] done_index,

    // Entry freed, in allocation order
    output logic                           free_valid,
    output logic     [$clog2(Entries)-1:0] free_index,
    output nr_slot_t                       free_slot
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned JobW = $bits(job_t);

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  // Entries from free_q to lane_q have been sent and wait for their ring
  // write. Entries from lane_q to write_q wait for the response lane.
  logic     [ IndexW-1:0] write_q;
  logic     [ IndexW-1:0] lane_q;
  logic     [ IndexW-1:0] free_q;
  logic     [   IndexW:0] count_q;
  logic     [   IndexW:0] unsent_q;
  logic     [Entries-1:0] done_q;
  logic     [Entries-1:0] fetched_q;
  nr_slot_t [Entries-1:0] slot_q;
  logic                   push;
  logic                   free;

  assign push_ready = (count_q != (IndexW + 1)'(Entries));
  assign push       = push_valid && push_ready;
  assign push_index = write_q;
  assign free       = (count_q != unsent_q) && done_q[free_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q   <= '0;
      lane_q    <= '0;
      free_q    <= '0;
      count_q   <= '0;
      unsent_q  <= '0;
      done_q    <= '0;
      fetched_q <= '0;
    end else begin
      if (push) begin
        write_q            <= write_q + 1'b1;
        done_q[write_q]    <= 1'b0;
        fetched_q[write_q] <= push_fetch;
      end
      if (pop) begin
        lane_q <= lane_q + 1'b1;
        if (pop_done) begin
          done_q[lane_q] <= 1'b1;
        end
      end
      if (done_valid) begin
        done_q[done_index] <= 1'b1;
      end
      if (free) begin
        free_q <= free_q + 1'b1;
      end
      count_q  <= count_q + (IndexW + 1)'(push) - (IndexW + 1)'(free);
      unsent_q <= unsent_q + (IndexW + 1)'(push) - (IndexW + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_q[write_q] <= push_slot;
    end
  end

  // An entry reused by an ACK, NAK, replay or drop leaves the fetch fields
  // of the Read it held before, so a restart lookup must see the flag clear.
  assign probe_fetch = fetched_q[probe_index];

  assign free_valid = free;
  assign free_index = free_q;
  assign free_slot  = slot_q[free_q];

  // ---------------------------------------------------------------------------
  // Entry RAM and head read-ahead
  // ---------------------------------------------------------------------------

  // The head is read one cycle ahead. An entry is read no earlier than the
  // cycle after its write, because unsent_q counts it from then on.
  logic              head_valid_q;
  logic              read;
  logic [IndexW-1:0] read_index;
  logic [  JobW-1:0] read_data;
  logic              patch_head_q;
  job_t              patch_q;

  assign read       = head_valid_q ? (pop && unsent_q[IndexW:1] != '0) : (unsent_q != '0);
  assign read_index = head_valid_q ? lane_q + 1'b1 : lane_q;

  nr_ram_1r1w #(
      .Depth(Entries),
      .Width(JobW)
  ) u_entries (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (push || patch_valid),
      .waddr(patch_valid ? patch_index : write_q),
      .wdata(patch_valid ? JobW'(patch_job) : JobW'(push_job)),
      .re   (read),
      .raddr(read_index),
      .rdata(read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= read || (head_valid_q && !pop);
    end
  end

  // A rewrite of the entry being read, or of the head already read, is
  // kept beside the RAM output, because the RAM returns the old word.
  logic patch_head;

  assign patch_head = patch_valid && (read ? patch_index == read_index :
      head_valid_q && !pop && patch_index == lane_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      patch_head_q <= 1'b0;
    end else if (patch_head) begin
      patch_head_q <= 1'b1;
    end else if (read || pop) begin
      patch_head_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (patch_head) begin
      patch_q <= patch_job;
    end
  end

  assign head_valid = head_valid_q;
  assign head       = patch_head_q ? patch_q : job_t'(read_data);
  assign head_index = lane_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid_q)
  else $error("nr_rdat_pool pop without a head");

  done_was_sent :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> (IndexW + 1)'(IndexW'(done_index - free_q)) < count_q - unsent_q && !done_q[done_index])
  else $error("nr_rdat_pool ring response for an entry not waiting on one");

  patch_unsent :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_valid |-> !push_valid && (IndexW + 1)'(IndexW'(patch_index - lane_q)) < unsent_q &&
      !(pop && patch_index == lane_q))
  else $error("nr_rdat_pool rewrite of an entry already sent");

  counts_ordered :
  assert property (@(posedge clk) disable iff (!rst_n) unsent_q <= count_q)
  else $error("nr_rdat_pool more entries unsent than allocated");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
