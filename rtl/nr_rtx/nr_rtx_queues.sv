// =============================================================================
// nr_rtx_queues.sv
// Tracker input and output queues
// =============================================================================

module nr_rtx_queues
  import nr_pkg::*;
  import nr_rtx_pkg::*;
#(
    parameter type         rx_slot_desc_t  = nr_rx_slot_desc_t,
    parameter type         rec_hdr_t       = nr_rec_hdr_t,
    parameter type         rec_alloc_rsp_t = nr_rec_alloc_rsp_t,
    parameter type         restart_t       = nr_restart_t,
    parameter type         sent_t          = nr_sent_t,
    parameter type         wake_t          = nr_wake_t,
    parameter type         cq_req_t        = nr_cq_req_t,
    parameter type         slice_req_t     = nr_slice_req_t,
    parameter int unsigned OutDepth        = 8
) (
    input logic clk,
    input logic rst_n,

    // Input channels and their heads, popped when the operation commits
    input  logic          slice_req_valid,
    output logic          slice_req_ready,
    input  slice_req_t    slice_req,
    output logic          slice_head_valid,
    input  logic          slice_pop,
    output slice_req_t    slice_head,
    input  logic          rx_rsp_valid,
    output logic          rx_rsp_ready,
    input  rx_slot_desc_t rx_rsp,
    output logic          rx_head_valid,
    input  logic          rx_pop,
    output rx_slot_desc_t rx_head,
    input  logic          sent_valid,
    output logic          sent_ready,
    input  sent_t         sent,
    output logic          sent_head_valid,
    input  logic          sent_pop,
    output sent_t         sent_head,
    input  logic          rec_alloc_valid,
    output logic          rec_alloc_ready,
    input  rec_hdr_t      rec_alloc,
    output logic          alloc_head_valid,
    input  logic          alloc_pop,
    output rec_hdr_t      alloc_head,

    // Pushes from stage 2 and the record waiters
    input logic           cq_push,
    input cq_req_t        cq_data,
    input logic           wake_in_valid,
    input wake_t          wake_in,
    input logic           restart_push,
    input restart_t       restart_data,
    input logic           uevent_push,
    input nr_uevent_t     uevent_data,
    input logic           rsp_push,
    input rec_alloc_rsp_t rsp_data,
    input logic           rxb_push,
    input nr_rxb_span_t   rxb_data,
    input logic           loop_push,
    input nr_rtx_loop_t   loop_data,

    // Output channels, and the loop queue read by issue
    output logic           cq_valid,
    input  logic           cq_ready,
    output cq_req_t        cq,
    output logic           wake_valid,
    input  logic           wake_ready,
    output wake_t          wake,
    output logic           restart_valid,
    input  logic           restart_ready,
    output restart_t       restart,
    output logic           uevent_valid,
    input  logic           uevent_ready,
    output nr_uevent_t     uevent,
    output logic           rec_alloc_rsp_valid,
    input  logic           rec_alloc_rsp_ready,
    output rec_alloc_rsp_t rec_alloc_rsp,
    output logic           rxb_free_valid,
    input  logic           rxb_free_ready,
    output nr_rxb_span_t   rxb_free,
    output logic           loop_head_valid,
    input  logic           loop_pop,
    output nr_rtx_loop_t   loop_head,

    // Room in each output queue for the operations the pipeline may still commit
    output logic cq_space,
    output logic wake_space,
    output logic restart_space,
    output logic restart_spare,
    output logic uevent_space,
    output logic rsp_space,
    output logic rxb_space,
    output logic loop_space,
    output logic wake_room
);

  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  nr_fifo #(
      .T    (slice_req_t),
      .Depth(2)
  ) u_slice_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (slice_req),
      .pop_valid (slice_head_valid),
      .pop_ready (slice_pop),
      .pop_data  (slice_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nr_fifo #(
      .T    (rx_slot_desc_t),
      .Depth(2)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rx_rsp_valid),
      .push_ready(rx_rsp_ready),
      .push_data (rx_rsp),
      .pop_valid (rx_head_valid),
      .pop_ready (rx_pop),
      .pop_data  (rx_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nr_fifo #(
      .T    (sent_t),
      .Depth(2)
  ) u_sent_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sent_valid),
      .push_ready(sent_ready),
      .push_data (sent),
      .pop_valid (sent_head_valid),
      .pop_ready (sent_pop),
      .pop_data  (sent_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  nr_fifo #(
      .T    (rec_hdr_t),
      .Depth(1)
  ) u_alloc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rec_alloc_valid),
      .push_ready(rec_alloc_ready),
      .push_data (rec_alloc),
      .pop_valid (alloc_head_valid),
      .pop_ready (alloc_pop),
      .pop_data  (alloc_head),
      // The occupancy of this queue is not needed.
      // verilator lint_off PINCONNECTEMPTY
      .count     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ---------------------------------------------------------------------------
  // Output queues
  // ---------------------------------------------------------------------------

  logic [OutCountW-1:0] cq_count;
  logic [OutCountW-1:0] wake_count;
  logic [OutCountW-1:0] restart_count;
  logic [OutCountW-1:0] uevent_count;
  logic [OutCountW-1:0] rsp_count;
  logic [OutCountW-1:0] rxb_count;
  logic [OutCountW-1:0] loop_count;
  logic [          6:0] out_ready;

  nr_fifo #(
      .T    (cq_req_t),
      .Depth(OutDepth)
  ) u_cq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cq_push),
      .push_ready(out_ready[0]),
      .push_data (cq_data),
      .pop_valid (cq_valid),
      .pop_ready (cq_ready),
      .pop_data  (cq),
      .count     (cq_count)
  );

  nr_fifo #(
      .T    (wake_t),
      .Depth(OutDepth)
  ) u_wake_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wake_in_valid),
      .push_ready(out_ready[1]),
      .push_data (wake_in),
      .pop_valid (wake_valid),
      .pop_ready (wake_ready),
      .pop_data  (wake),
      .count     (wake_count)
  );

  nr_fifo #(
      .T    (restart_t),
      .Depth(OutDepth)
  ) u_restart_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(restart_push),
      .push_ready(out_ready[2]),
      .push_data (restart_data),
      .pop_valid (restart_valid),
      .pop_ready (restart_ready),
      .pop_data  (restart),
      .count     (restart_count)
  );

  nr_fifo #(
      .T    (nr_uevent_t),
      .Depth(OutDepth)
  ) u_uevent_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(uevent_push),
      .push_ready(out_ready[3]),
      .push_data (uevent_data),
      .pop_valid (uevent_valid),
      .pop_ready (uevent_ready),
      .pop_data  (uevent),
      .count     (uevent_count)
  );

  nr_fifo #(
      .T    (rec_alloc_rsp_t),
      .Depth(OutDepth)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rsp_push),
      .push_ready(out_ready[4]),
      .push_data (rsp_data),
      .pop_valid (rec_alloc_rsp_valid),
      .pop_ready (rec_alloc_rsp_ready),
      .pop_data  (rec_alloc_rsp),
      .count     (rsp_count)
  );

  nr_fifo #(
      .T    (nr_rxb_span_t),
      .Depth(OutDepth)
  ) u_rxb_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rxb_push),
      .push_ready(out_ready[5]),
      .push_data (rxb_data),
      .pop_valid (rxb_free_valid),
      .pop_ready (rxb_free_ready),
      .pop_data  (rxb_free),
      .count     (rxb_count)
  );

  nr_fifo #(
      .T    (nr_rtx_loop_t),
      .Depth(OutDepth)
  ) u_loop_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(loop_push),
      .push_ready(out_ready[6]),
      .push_data (loop_data),
      .pop_valid (loop_head_valid),
      .pop_ready (loop_pop),
      .pop_data  (loop_head),
      .count     (loop_count)
  );

  // Room for the issuing operation and the two ahead of it. The wake queue
  // also takes the waiter wakes.
  assign cq_space      = 32'(cq_count) + 3 <= OutDepth;
  assign wake_space    = 32'(wake_count) + 4 <= OutDepth;
  assign restart_space = 32'(restart_count) + 3 <= OutDepth;

  // An owed restart is moved in only while the room of three stays free
  assign restart_spare = 32'(restart_count) + 4 <= OutDepth;
  assign uevent_space  = 32'(uevent_count) + 3 <= OutDepth;
  assign rsp_space     = 32'(rsp_count) + 3 <= OutDepth;
  assign rxb_space     = 32'(rxb_count) + 3 <= OutDepth;
  assign loop_space    = 32'(loop_count) + 3 <= OutDepth;
  assign wake_room     = wake_space;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  cq_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_push |-> out_ready[0])
  else $error("nr_rtx completion queue overflow");

  wake_room_held :
  assert property (@(posedge clk) disable iff (!rst_n) wake_in_valid |-> out_ready[1])
  else $error("nr_rtx wake queue overflow");

  restart_room :
  assert property (@(posedge clk) disable iff (!rst_n) restart_push |-> out_ready[2])
  else $error("nr_rtx restart queue overflow");

  uevent_room :
  assert property (@(posedge clk) disable iff (!rst_n) uevent_push |-> out_ready[3])
  else $error("nr_rtx unit event queue overflow");

  rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_push |-> out_ready[4])
  else $error("nr_rtx allocation response queue overflow");

  rxb_room :
  assert property (@(posedge clk) disable iff (!rst_n) rxb_push |-> out_ready[5])
  else $error("nr_rtx RX buffer release queue overflow");

  loop_room :
  assert property (@(posedge clk) disable iff (!rst_n) loop_push |-> out_ready[6])
  else $error("nr_rtx loop queue overflow");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
