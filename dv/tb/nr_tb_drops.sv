// =============================================================================
// nr_tb_drops.sv
// Receive drops for room, split by frame kind
// =============================================================================

// Bound into nr_pkt_rx_commit. Counts the frames that the commit stage drops
// for buffer room (check 10) and for the share without payload (check 11),
// and how many of them answer a request of this engine. Off unless
// +drop_probe is given.
module nr_tb_drops (
    input logic       clk,
    input logic       rst_n,
    input logic       commit,
    input logic       failed,
    input logic [3:0] drop_reason,
    input logic [7:0] opcode
);

  import nr_tb_pkg::*;

  // Counts are updated with blocking assignments
  /* verilator lint_off BLKSEQ */

  localparam logic [3:0] DropSpace = 4'd9;
  localparam logic [3:0] DropDescFull = 4'd10;

  typedef enum int unsigned {
    KindRequest,
    KindReadResponse,
    KindAck,
    KindAtomicAck
  } kind_e;

  bit              enabled;
  longint unsigned space        [4];
  longint unsigned share        [4];
  longint unsigned first_answer;
  string           engine;

  function automatic kind_e kind_of(logic [7:0] op);
    if (op >= 8'h0d && op <= 8'h10) return KindReadResponse;
    if (op == 8'h11) return KindAck;
    if (op == 8'h12) return KindAtomicAck;
    return KindRequest;
  endfunction

  initial begin
    string path;
    enabled = $test$plusargs("drop_probe");
    path    = $sformatf("%m");
    engine  = path;
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_node_") engine = path.substr(i + 7, i + 7);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (space[k]) begin
        space[k] = 0;
        share[k] = 0;
      end
      first_answer = 0;
    end else if (enabled && commit && failed) begin
      kind_e kind;
      kind = kind_of(opcode);
      if (drop_reason == DropSpace) space[kind]++;
      if (drop_reason == DropDescFull) share[kind]++;
      if (kind != KindRequest && (drop_reason == DropSpace || drop_reason == DropDescFull) &&
          first_answer == 0) begin
        first_answer = now_cycle();
      end
    end
  end

  final begin
    if (enabled) begin
      $write("[drops] engine %s space %0d (answers %0d: read responses %0d, ACKs %0d, ", engine,
             space[0] + space[1] + space[2] + space[3], space[1] + space[2] + space[3], space[1],
             space[2]);
      $write("atomic acks %0d) share %0d (answers %0d: ACKs %0d, atomic acks %0d) ", space[3],
             share[0] + share[1] + share[2] + share[3], share[1] + share[2] + share[3], share[2],
             share[3]);
      $display("first answer dropped at cycle %0d", first_answer);
    end
  end

endmodule

bind nr_pkt_rx_commit nr_tb_drops u_tb_drops (
    .clk        (clk),
    .rst_n      (rst_n),
    .commit     (commit),
    .failed     (failed),
    .drop_reason(drop_reason),
    .opcode     (desc.opcode)
);
