// =============================================================================
// nr_dma_done.sv
// Write completions and atomic results
// =============================================================================

module nr_dma_done
  import nr_pkg::*;
#(
    parameter nr_cfg_t     Cfg          = NR_CFG_DEFAULT,
    parameter type         wr_done_t    = nr_dma_wr_done_t,
    parameter type         atomic_rsp_t = nr_dma_atomic_rsp_t,
    parameter int unsigned PortWidth    = 3
) (
    input logic clk,
    input logic rst_n,

    // Granted writes and atomics, in issue order
    input  logic                     issue_valid,
    input  logic    [ PortWidth-1:0] issue_port,
    input  nr_tag_t                  issue_tag,
    input  logic                     issue_split,
    input  logic                     issue_atomic,
    input  logic    [           2:0] issue_lane,
    output logic    [NUM_DMA_WR-1:0] completion_ready,
    output logic                     atomic_ready,

    // AXI4 write response
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    // BRESP[0] only tells EXOKAY from OKAY, which no transaction here uses
    // verilator lint_off UNUSEDSIGNAL
    input  logic [         1:0] m_axi_bresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // Read data of atomics
    input logic     atomic_r_valid,
    input nr_data_t atomic_r_data,
    input logic     atomic_r_error,

    output logic        [NUM_DMA_WR-1:0] wr_done_valid,
    output wr_done_t    [NUM_DMA_WR-1:0] wr_done,
    output logic                         atomic_rsp_valid,
    input  logic                         atomic_rsp_ready,
    output atomic_rsp_t                  atomic_rsp,
    output logic                         write_error
);

  // FIFO levels are left open where the tag queue bounds the others.
  // verilator lint_off PINCONNECTEMPTY

  localparam logic [AXI_ID_W-1:0] AtomicId = AXI_ID_W'(Cfg.axi_ids - 1);
  localparam int unsigned CompletionDepth = 32;
  localparam int unsigned AtomicDepth = 8;

  typedef struct packed {
    nr_tag_t tag;
    logic    split;
  } completion_t;

  // ---------------------------------------------------------------------------
  // Write completions
  // ---------------------------------------------------------------------------

  // Each client writes on its own ID, so its B responses return in issue
  // order and a split write completes on the second one.
  logic                      b_fire;
  logic                      b_error;
  logic                      b_atomic;
  logic     [NUM_DMA_WR-1:0] first_seen_q;
  logic     [NUM_DMA_WR-1:0] error_seen_q;
  logic     [NUM_DMA_WR-1:0] done_valid_q;
  wr_done_t [NUM_DMA_WR-1:0] done_q;

  logic                      bready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign m_axi_bready = bready_q;
  assign b_fire       = m_axi_bvalid && bready_q;
  assign b_error      = m_axi_bresp[1];
  assign b_atomic     = (m_axi_bid == AtomicId);
  assign write_error  = b_fire && b_error;

  for (genvar client = 0; client < NUM_DMA_WR; client++) begin : g_completion
    completion_t pending;
    logic        pending_valid;
    logic        here;
    logic        final_part;

    assign here       = b_fire && !b_atomic && (m_axi_bid == AXI_ID_W'(client));
    assign final_part = !pending.split || first_seen_q[client];

    nr_fifo #(
        .T    (completion_t),
        .Depth(CompletionDepth)
    ) u_pending (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(issue_valid && !issue_atomic && issue_port == PortWidth'(client)),
        .push_ready(completion_ready[client]),
        .push_data ({issue_tag, issue_split}),
        .pop_valid (pending_valid),
        .pop_ready (here && final_part),
        .pop_data  (pending),
        .count     ()
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_seen_q[client] <= 1'b0;
        error_seen_q[client] <= 1'b0;
        done_valid_q[client] <= 1'b0;
      end else begin
        done_valid_q[client] <= here && final_part;
        if (here) begin
          first_seen_q[client] <= !final_part;
          error_seen_q[client] <= final_part ? 1'b0 : (error_seen_q[client] || b_error);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (here && final_part) begin
        done_q[client]       <= '0;
        done_q[client].tag   <= pending.tag;
        done_q[client].error <= b_error || error_seen_q[client];
      end
    end

`ifndef SYNTHESIS
    // Reset sampled by the assertions only, not by the logic.
    // verilator lint_off SYNCASYNCNET
    b_has_owner :
    assert property (@(posedge clk) disable iff (!rst_n) here |-> pending_valid)
    else $error("nr_dma_done write response on ID %0d with no write in flight", client);
    // verilator lint_on SYNCASYNCNET
`endif
  end

  assign wr_done_valid = done_valid_q;
  assign wr_done       = done_q;

  // ---------------------------------------------------------------------------
  // Atomic results
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [63:0] value;
    logic        error;
  } atomic_value_t;

  logic          [2:0] lane_head;
  logic                lane_valid;
  nr_tag_t             tag_head;
  logic                tag_valid;
  atomic_value_t       value_head;
  logic                value_valid;
  logic                bresp_head;
  logic                bresp_valid;
  logic                atomic_pop;
  atomic_value_t       value_in;
  logic                tag_room;
  logic                r_owed_q;
  logic                b_owed_q;

  // Every atomic shares one AXI ID, and AXI forbids a second transaction on
  // the ID of an atomic in flight, so the next atomic waits for both the read
  // data and the write response of the last one.
  assign atomic_ready = tag_room && !r_owed_q && !b_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_owed_q <= 1'b0;
      b_owed_q <= 1'b0;
    end else if (issue_valid && issue_atomic) begin
      r_owed_q <= 1'b1;
      b_owed_q <= 1'b1;
    end else begin
      if (atomic_r_valid) r_owed_q <= 1'b0;
      if (b_fire && b_atomic) b_owed_q <= 1'b0;
    end
  end

  nr_fifo #(
      .T    (logic [2:0]),
      .Depth(AtomicDepth)
  ) u_lane_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_valid && issue_atomic),
      .push_ready(),
      .push_data (issue_lane),
      .pop_valid (lane_valid),
      .pop_ready (atomic_r_valid),
      .pop_data  (lane_head),
      .count     ()
  );

  nr_fifo #(
      .T    (nr_tag_t),
      .Depth(AtomicDepth)
  ) u_tag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue_valid && issue_atomic),
      .push_ready(tag_room),
      .push_data (issue_tag),
      .pop_valid (tag_valid),
      .pop_ready (atomic_pop),
      .pop_data  (tag_head),
      .count     ()
  );

  assign value_in.value = atomic_r_data[64*lane_head+:64];
  assign value_in.error = atomic_r_error;

  nr_fifo #(
      .T    (atomic_value_t),
      .Depth(AtomicDepth)
  ) u_value_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(atomic_r_valid),
      .push_ready(),
      .push_data (value_in),
      .pop_valid (value_valid),
      .pop_ready (atomic_pop),
      .pop_data  (value_head),
      .count     ()
  );

  nr_fifo #(
      .T    (logic),
      .Depth(AtomicDepth)
  ) u_bresp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(b_fire && b_atomic),
      .push_ready(),
      .push_data (b_error),
      .pop_valid (bresp_valid),
      .pop_ready (atomic_pop),
      .pop_data  (bresp_head),
      .count     ()
  );

  assign atomic_rsp_valid = tag_valid && value_valid && bresp_valid;
  assign atomic_pop       = atomic_rsp_valid && atomic_rsp_ready;

  always_comb begin
    atomic_rsp            = '0;
    atomic_rsp.orig_value = value_head.value;
    atomic_rsp.tag        = tag_head;
    atomic_rsp.error      = value_head.error || bresp_head;
  end

  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only, not by the logic.
  // verilator lint_off SYNCASYNCNET
  atomic_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_r_valid |-> lane_valid)
  else $error("nr_dma_done atomic read data with no atomic in flight");

  atomic_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire && b_atomic |-> tag_valid)
  else $error("nr_dma_done atomic write response with no atomic in flight");

  one_atomic_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_atomic |-> !r_owed_q && !b_owed_q)
  else $error("nr_dma_done atomic issued on the ID of an atomic in flight");

  atomic_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_r_valid |-> r_owed_q)
  else $error("nr_dma_done atomic read data not owed");

  atomic_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire && b_atomic |-> b_owed_q)
  else $error("nr_dma_done atomic write response not owed");

  atomics_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) atomic_rsp_valid |-> !$isunknown(atomic_rsp))
  else $error("nr_dma_done unknown atomic response");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
