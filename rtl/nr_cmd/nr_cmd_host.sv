// =============================================================================
// nr_cmd_host.sv
// Host image reads and writes of the command executor
// =============================================================================

module nr_cmd_host
  import nr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Executor steps
    input  logic                  rd_issue,
    input  logic                  rd_wait,
    input  logic                  wr_issue,
    input  logic                  ring_write,
    input  logic     [ADDR_W-1:0] addr,
    input  nr_path_t              alt_path,
    output logic                  wr_all_sent,

    // Read tags and write tags are not used, one access is in flight
    output logic            dma_rd_req_valid,
    input  logic            dma_rd_req_ready,
    output nr_dma_rd_req_t  dma_rd_req,
    input  logic            dma_rd_data_valid,
    output logic            dma_rd_data_ready,
    input  logic            dma_rd_data_last,
    output logic            dma_wr_req_valid,
    input  logic            dma_wr_req_ready,
    output nr_dma_wr_req_t  dma_wr_req,
    output logic            dma_wr_data_valid,
    input  logic            dma_wr_data_ready,
    output nr_dma_wr_data_t dma_wr_data,
    input  logic            dma_wr_done_valid
);

  localparam int unsigned RingBeats = CTX_BYTES / 64;
  localparam int unsigned BeatW = $clog2(RingBeats + 1);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // One read of the alternate path line, and one write of either the ring
  // (four beats of zeros) or the alternate path line. Both writes go out
  // before the context command, so a write that fails leaves the QP as it
  // was.
  logic             wr_req_sent_q;
  logic [BeatW-1:0] beats_sent_q;
  logic [BeatW-1:0] beats;

  assign dma_rd_req_valid = rd_issue;
  assign dma_rd_req.addr = addr;
  assign dma_rd_req.len = PLEN_W'(64);
  assign dma_rd_req.epoch = 1'b0;
  assign dma_rd_req.tag = '0;
  assign dma_rd_data_ready = rd_wait;

  assign beats = ring_write ? BeatW'(RingBeats) : BeatW'(1);

  assign dma_wr_req_valid = wr_issue && !wr_req_sent_q;
  assign dma_wr_req.addr = addr;
  assign dma_wr_req.len = ring_write ? PLEN_W'(CTX_BYTES) : PLEN_W'(64);
  assign dma_wr_req.from_rxb = 1'b0;
  assign dma_wr_req.rxb_addr = '0;
  assign dma_wr_req.epoch = 1'b0;
  assign dma_wr_req.tag = '0;

  assign dma_wr_data_valid = wr_issue && (beats_sent_q != beats);
  assign dma_wr_data.data = ring_write ? '0 : nr_data_t'(alt_path);
  assign dma_wr_data.keep = '1;
  assign dma_wr_data.last = (beats_sent_q == beats - 1'b1);

  assign wr_all_sent = (wr_req_sent_q || dma_wr_req_ready)
      && (beats_sent_q + BeatW'(dma_wr_data_valid && dma_wr_data_ready)) == beats;

  // The counts start from zero at every write, because the executor leaves
  // the write step between two writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_req_sent_q <= 1'b0;
      beats_sent_q  <= '0;
    end else if (!wr_issue) begin
      wr_req_sent_q <= 1'b0;
      beats_sent_q  <= '0;
    end else begin
      if (dma_wr_req_valid && dma_wr_req_ready) wr_req_sent_q <= 1'b1;
      if (dma_wr_data_valid && dma_wr_data_ready) beats_sent_q <= beats_sent_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  dma_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_req_valid && !dma_rd_req_ready |=> dma_rd_req_valid && $stable(
      dma_rd_req
  ))
  else $error("nr_cmd_host DMA read changed under stall");

  dma_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_req_valid && !dma_wr_req_ready |=> dma_wr_req_valid && $stable(
      dma_wr_req
  ))
  else $error("nr_cmd_host DMA write changed under stall");

  dma_wr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_wr_data_valid && !dma_wr_data_ready |=> dma_wr_data_valid && $stable(
      dma_wr_data
  ))
  else $error("nr_cmd_host DMA write data changed under stall");

  // Each answer arrives only while its request is outstanding
  rd_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_rd_data_valid |-> rd_wait && dma_rd_data_last)
  else $error("nr_cmd_host unexpected read data");

  wr_done_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) dma_wr_done_valid |-> !wr_issue)
  else $error("nr_cmd_host write response before the write was sent");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
