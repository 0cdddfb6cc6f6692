// =============================================================================
// nr_tb_answers.sv
// Answers taken by the requester of each engine
// =============================================================================

// Bound into nr_top, so every input takes the nr_top signal of its own name.
// Reports each packet that nr_ctx hands to nr_rtx, which is every answer
// the engine kept after its drops for room and at lookup.
module nr_tb_answers
  import nr_pkg::*;
(
    input logic             clk,
    input logic             core_rst_n,
    input logic             rx_rsp_valid,
    input logic             rx_rsp_ready,
    input nr_rx_slot_desc_t rx_rsp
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
    if (core_rst_n && rx_rsp_valid && rx_rsp_ready && rx_rsp.kind == RX_PKT) begin
      report_answer(engine, int'(rx_rsp.desc.opcode), int'(rx_rsp.desc.dest_qp),
                    int'(rx_rsp.desc.psn), int'(rx_rsp.desc.syndrome));
    end
  end

endmodule

bind nr_top nr_tb_answers u_tb_answers (.*);
