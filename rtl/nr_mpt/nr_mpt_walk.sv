// =============================================================================
// nr_mpt_walk.sv
// Page-table line reads and fill sequencing
// =============================================================================

module nr_mpt_walk
  import nr_pkg::*;
#(
    parameter int unsigned Entries   = 32,
    parameter int unsigned Misses    = 16,
    parameter int unsigned LinePages = 8
) (
    input logic clk,
    input logic rst_n,

    // Walks of parked entries
    input  logic                       walk_push,
    input  logic [$clog2(Entries)-1:0] walk_entry,
    input  logic [               63:0] walk_addr,
    input  logic [                2:0] walk_last,
    output logic                       walk_push_ready,

    // Entry whose line returns next, and whether it was dropped
    output logic [$clog2(Entries)-1:0] return_entry,
    input  logic                       return_dropped,

    // Page-table reads
    output logic            pt_rd_req_valid,
    input  logic            pt_rd_req_ready,
    output nr_dma_rd_req_t  pt_rd_req,
    input  logic            pt_rd_data_valid,
    output logic            pt_rd_data_ready,
    // The walk's own order identifies it, so the DMA tag is not read back
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t pt_rd_data,
    // verilator lint_on UNUSEDSIGNAL

    // One page entry per cycle into the cache
    output logic                       fill_active,
    output logic [                2:0] fill_index,
    output logic [$clog2(Entries)-1:0] fill_entry,
    output logic [               51:0] fill_frame,

    // Walk finished, installed or not
    output logic                       walk_done,
    output logic [$clog2(Entries)-1:0] walk_done_entry,
    output logic                       walk_failed
);

  // FIFO levels are left open where the return queue bounds the walks.
  // verilator lint_off PINCONNECTEMPTY

  typedef logic [$clog2(Entries)-1:0] entry_t;

  typedef struct packed {
    entry_t      entry;
    logic [63:0] addr;
    logic [2:0]  last;
  } walk_t;

  walk_t walk_in;

  assign walk_in.entry = walk_entry;
  assign walk_in.addr  = walk_addr;
  assign walk_in.last  = walk_last;

  // ---------------------------------------------------------------------------
  // Walk queue and returns
  // ---------------------------------------------------------------------------

  walk_t walk_head;
  logic walk_head_valid;
  logic return_room;
  logic return_valid;
  logic fill_start;
  logic fill_active_q;
  logic [2:0] fill_index_q;
  logic [2:0] fill_last_q;
  entry_t fill_entry_q;
  logic [2:0] return_last;
  logic [DATA_W-1:0] fill_line_q;

  nr_fifo #(
      .T    (walk_t),
      .Depth(Entries)
  ) u_walks (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(walk_push),
      .push_ready(walk_push_ready),
      .push_data (walk_in),
      .pop_valid (walk_head_valid),
      .pop_ready (pt_rd_req_valid && pt_rd_req_ready),
      .pop_data  (walk_head),
      .count     ()
  );

  // The return queue bounds the walks in flight
  nr_fifo #(
      .T    (logic [$bits(entry_t)+2:0]),
      .Depth(Misses)
  ) u_returns (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pt_rd_req_valid && pt_rd_req_ready),
      .push_ready(return_room),
      .push_data ({walk_head.entry, walk_head.last}),
      .pop_valid (return_valid),
      .pop_ready (pt_rd_data_valid && pt_rd_data_ready),
      .pop_data  ({return_entry, return_last}),
      .count     ()
  );

  always_comb begin
    pt_rd_req_valid = walk_head_valid && return_room;
    pt_rd_req       = '0;
    pt_rd_req.addr  = walk_head.addr;
    pt_rd_req.len   = PLEN_W'({walk_head.last, 3'b000}) + PLEN_W'(8);
    pt_rd_req.tag   = nr_tag_t'(walk_head.entry);
  end

  // Only the entries of the region's own pages are read and installed, so
  // the entries past its end in the line never displace other keys.
  // A dropped or failed walk installs nothing
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  assign pt_rd_data_ready = open_q && !fill_active_q;
  assign fill_start = pt_rd_data_valid && pt_rd_data_ready && !pt_rd_data.error && !return_dropped;
  assign walk_failed = pt_rd_data_valid && pt_rd_data_ready && pt_rd_data.error && !return_dropped;
  assign walk_done = (pt_rd_data_valid && pt_rd_data_ready && !fill_start) ||
      (fill_active_q && fill_index_q == fill_last_q);
  assign walk_done_entry = fill_active_q ? fill_entry_q : return_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active_q <= 1'b0;
      fill_index_q  <= '0;
      fill_last_q   <= '0;
      fill_entry_q  <= '0;
    end else if (fill_start) begin
      fill_active_q <= 1'b1;
      fill_index_q  <= '0;
      fill_last_q   <= return_last;
      fill_entry_q  <= return_entry;
    end else if (fill_active_q) begin
      fill_index_q <= fill_index_q + 1'b1;
      if (fill_index_q == fill_last_q) begin
        fill_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_start) begin
      fill_line_q <= pt_rd_data.data;
    end
  end

  assign fill_active = fill_active_q;
  assign fill_index  = fill_index_q;
  assign fill_entry  = fill_entry_q;
  assign fill_frame  = fill_line_q[64*fill_index_q+12+:52];
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  walk_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> walk_push_ready)
  else $error("nr_mpt_walk walk queue overflow");

  walk_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) walk_push |-> 32'(walk_last) < LinePages)
  else $error("nr_mpt_walk walk past the end of its line");

  walk_return_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pt_rd_data_valid |-> return_valid)
  else $error("nr_mpt_walk page-table data with no walk in flight");

  walk_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pt_rd_data_valid |-> pt_rd_data.last)
  else $error("nr_mpt_walk page-table read longer than one beat");

  pt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pt_rd_req_valid && !pt_rd_req_ready |=> pt_rd_req_valid && $stable(
      pt_rd_req
  ))
  else $error("nr_mpt_walk page-table request changed before acceptance");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
