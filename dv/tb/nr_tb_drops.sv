// =============================================================================
// nr_tb_drops.sv
// Receive drops for room, split by frame kind
// =============================================================================

// The tally class shares this file with the probe module.
/* verilator lint_off DECLFILENAME */

package nr_tb_drops_pkg;

  import nr_tb_pkg::*;

  typedef enum int unsigned {
    KindRequest,
    KindReadResponse,
    KindAck,
    KindAtomicAck
  } nr_tb_drop_kind_e;

  // Counts of one engine, printed at the end of the run or when it fails
  class nr_tb_drop_tally extends nr_tb_fail_report;
    string           engine;
    longint unsigned space       [4];
    longint unsigned share       [4];
    longint unsigned first_answer;
    bit              reported;

    function void clear();
      foreach (space[k]) begin
        space[k] = 0;
        share[k] = 0;
      end
      first_answer = 0;
    endfunction

    virtual function void report();
      if (reported) return;
      reported = 1'b1;
      $write("[drops] engine %s space %0d (answers %0d: read responses %0d, ACKs %0d, ", engine,
             space[0] + space[1] + space[2] + space[3], space[1] + space[2] + space[3], space[1],
             space[2]);
      $write("atomic acks %0d) share %0d (answers %0d: ACKs %0d, atomic acks %0d) ", space[3],
             share[0] + share[1] + share[2] + share[3], share[1] + share[2] + share[3], share[2],
             share[3]);
      $display("first answer dropped at cycle %0d", first_answer);
    endfunction
  endclass

endpackage

// Bound into nr_pkt_rx_commit. Counts the frames that the commit stage drops
// for buffer room (check 10) and for the share without payload (check 11),
// and how many of them answer a request of this engine. Off unless
// +drop_probe is given. +drop_probe_qpn=n (decimal) also prints every such
// drop of a frame toward QPN n, with its opcode, PSN and payload length.
module nr_tb_drops
  import nr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        commit,
    input logic        failed,
    input logic [3:0]  drop_reason,
    input nr_rx_desc_t desc
);

  import nr_tb_pkg::*;
  import nr_tb_drops_pkg::*;

  // Counts are updated with blocking assignments
  /* verilator lint_off BLKSEQ */

  localparam logic [3:0] DropSpace = 4'd9;
  localparam logic [3:0] DropDescFull = 4'd10;

  bit              enabled;
  bit              traced;
  longint unsigned traced_qpn;
  nr_tb_drop_tally tally;

  function automatic nr_tb_drop_kind_e kind_of(logic [7:0] op);
    if (op >= 8'h0d && op <= 8'h10) return KindReadResponse;
    if (op == 8'h11) return KindAck;
    if (op == 8'h12) return KindAtomicAck;
    return KindRequest;
  endfunction

  initial begin
    string path;
    enabled = $test$plusargs("drop_probe");
    traced = $value$plusargs("drop_probe_qpn=%d", traced_qpn);
    if (enabled) begin
      tally = new;
      tally.clear();
      path = $sformatf("%m");
      tally.engine = path;
      for (int i = 0; i + 6 < path.len(); i++) begin
        if (path.substr(i, i + 6) == "u_node_") tally.engine = path.substr(i + 7, i + 7);
      end
      fail_reports.push_back(tally);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      if (enabled) tally.clear();
    end else if (enabled && commit && failed &&
                 (drop_reason == DropSpace || drop_reason == DropDescFull)) begin
      nr_tb_drop_kind_e kind;
      kind = kind_of(desc.opcode);
      if (drop_reason == DropSpace) tally.space[kind]++;
      else tally.share[kind]++;
      if (kind != KindRequest && tally.first_answer == 0) tally.first_answer = now_cycle();
      if (traced && longint'(desc.dest_qp) == traced_qpn) begin
        $display("[drops] cycle %0d engine %s %s drop opcode %02h QPN %06h PSN %06h payload %0d",
                 now_cycle(), tally.engine, drop_reason == DropSpace ? "space" : "share",
                 desc.opcode, desc.dest_qp, desc.psn, desc.pay_len);
      end
    end
  end

  final begin
    if (enabled) tally.report();
  end

endmodule

bind nr_pkt_rx_commit nr_tb_drops u_tb_drops (
    .clk        (clk),
    .rst_n      (rst_n),
    .commit     (commit),
    .failed     (failed),
    .drop_reason(drop_reason),
    .desc       (desc)
);
