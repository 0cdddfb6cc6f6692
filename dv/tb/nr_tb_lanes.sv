// =============================================================================
// nr_tb_lanes.sv
// Response lane offers and duplicate Read intake times
// =============================================================================

// Bound into nr_top, so every input takes the nr_top signal of its own name.
// Idle unless a check sets lane_probe_on.
module nr_tb_lanes
  import nr_pkg::*;
(
    input logic        clk,
    input logic        core_rst_n,
    input logic        tx_rsp_desc_valid,
    input logic        tx_rsp_desc_ready,
    input nr_tx_desc_t tx_rsp_desc,
    input logic        rsp_op_valid,
    input logic        rsp_op_ready,
    input nr_rsp_op_t  rsp_op
);

  import nr_tb_pkg::*;

  int engine;
  bit waiting;

  initial begin
    string path;
    path   = $sformatf("%m");
    engine = 0;
    for (int i = 0; i + 7 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_node_") engine = path.substr(i + 7, i + 7) == "b" ? 1 : 0;
    end
  end

  // First offer of each read response
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= tx_rsp_desc_valid && !tx_rsp_desc_ready;
      if (lane_probe_on && tx_rsp_desc_valid && !waiting &&
          tx_rsp_desc.opcode >= 8'h0d && tx_rsp_desc.opcode <= 8'h10) begin
        nr_tb_lane_event offer;
        offer = new;
        offer.opcode = 32'(tx_rsp_desc.opcode);
        offer.psn = 32'(tx_rsp_desc.psn);
        offer.cycle = now_cycle();
        lane_offers[engine].push_back(offer);
      end
    end
  end

  // Duplicate Reads taken from the responder
  always_ff @(posedge clk) begin
    if (lane_probe_on && core_rst_n && rsp_op_valid && rsp_op_ready &&
        rsp_op.op == RSPOP_DUP_READ) begin
      nr_tb_lane_event intake;
      intake = new;
      intake.opcode = 8'h0c;
      intake.psn = 32'(rsp_op.psn);
      intake.cycle = now_cycle();
      dup_intakes[engine].push_back(intake);
    end
  end

endmodule

bind nr_top nr_tb_lanes u_tb_lanes (.*);
