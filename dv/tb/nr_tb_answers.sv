// =============================================================================
// nr_tb_answers.sv
// Answers taken by the requester of each engine
// =============================================================================

// Bound into nr_rtx, so every input takes the nr_rtx signal of its own name.
// Reports each packet from nr_ctx when it first reaches the decision stage of
// the tracker, which is every answer the engine kept after its drops for room
// and at lookup, at the cycle the tracker acts on it. A response held behind
// a placing Read is reported at its first hold only.
module nr_tb_answers
  import nr_pkg::*;
  import nr_rtx_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             s2_valid_q,
    input nr_rtx_op_t       s2_q,
    input logic             rx_held_q,
    input nr_rx_slot_desc_t rx_head
);

  import nr_tb_pkg::*;

  int engine;

  initial begin
    string path;
    path   = $sformatf("%m");
    engine = 0;
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 7) == "u_node_b") engine = 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && s2_valid_q && s2_q.src == SRC_RX && !rx_held_q && rx_head.kind == RX_PKT) begin
      report_answer(engine, int'(rx_head.desc.opcode), int'(rx_head.desc.dest_qp),
                    int'(rx_head.desc.psn), int'(rx_head.desc.syndrome));
    end
  end

endmodule

bind nr_rtx nr_tb_answers u_tb_answers (.*);
