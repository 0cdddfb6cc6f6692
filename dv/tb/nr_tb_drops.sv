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
    int unsigned     qpn_answers [int unsigned];
    int unsigned     psn_answers [longint unsigned];

    function void clear();
      foreach (space[k]) begin
        space[k] = 0;
        share[k] = 0;
      end
      first_answer = 0;
      qpn_answers.delete();
      psn_answers.delete();
    endfunction

    function longint unsigned space_total();
      return space[0] + space[1] + space[2] + space[3];
    endfunction

    function longint unsigned share_total();
      return share[0] + share[1] + share[2] + share[3];
    endfunction

    // Answers are kept per QPN and per PSN, so a PSN dropped on every
    // resend stands out
    function void note_answer(int unsigned qpn, int unsigned psn);
      longint unsigned key;
      key = {8'd0, qpn[23:0], 8'd0, psn[23:0]};
      if (qpn_answers.exists(qpn)) qpn_answers[qpn]++;
      else qpn_answers[qpn] = 1;
      if (psn_answers.exists(key)) psn_answers[key]++;
      else psn_answers[key] = 1;
    endfunction

    // One line per QPN with its most dropped PSN
    function void report_answers();
      int unsigned psns;
      int unsigned most;
      int unsigned most_psn;
      foreach (qpn_answers[qpn]) begin
        psns = 0;
        most = 0;
        most_psn = 0;
        foreach (psn_answers[key]) begin
          if (key[55:32] != qpn[23:0]) continue;
          psns++;
          if (psn_answers[key] > most) begin
            most = psn_answers[key];
            most_psn = 32'(key[23:0]);
          end
        end
        $display("[drops] engine %s QPN %06h: %0d answers dropped at %0d PSNs, PSN %06h %0d times",
                 engine, qpn, qpn_answers[qpn], psns, most_psn, most);
      end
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
      report_answers();
    endfunction
  endclass

  // Tallies of both engines, for tests that compare them with COUNTERS
  nr_tb_drop_tally drop_tallies[$];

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
      drop_tallies.push_back(tally);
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
      if (kind != KindRequest) begin
        if (tally.first_answer == 0) tally.first_answer = now_cycle();
        tally.note_answer(32'(desc.dest_qp), 32'(desc.psn));
      end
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
