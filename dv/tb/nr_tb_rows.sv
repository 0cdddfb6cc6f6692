// =============================================================================
// nr_tb_rows.sv
// RX buffer row use and hold times per owner
// =============================================================================

// Bound into nr_top, so every input takes the nr_top signal of its own name.
// Off unless +row_probe_period is given.
module nr_tb_rows
  import nr_pkg::*;
(
    input logic clk,
    input logic core_rst_n,

    input logic                                    rx_request_valid,
    input logic                                    rx_request_ready,
    input nr_rx_desc_t                             rx_request,
    input logic                                    rx_answer_valid,
    input logic                                    rx_answer_ready,
    input nr_rx_desc_t                             rx_answer,
    input logic                                    rx_req_valid,
    input logic                                    rx_req_ready,
    input nr_rx_slot_desc_t                        rx_req,
    input logic                                    rx_rsp_valid,
    input logic                                    rx_rsp_ready,
    input nr_rx_slot_desc_t                        rx_rsp,
    input logic             [    NUM_RXB_FREE-1:0] rxb_free_valid,
    input logic             [    NUM_RXB_FREE-1:0] rxb_free_ready,
    input nr_rxb_span_t     [    NUM_RXB_FREE-1:0] rxb_free,
    input logic                                    rxb_rd_req_valid,
    input logic                                    rxb_rd_req_ready,
    input nr_rxb_span_t                            rxb_rd_req,
    input logic             [NUM_COUNTERS-1:0][STAT_W-1:0] counters
);

  import nr_tb_pkg::*;

  // Counters are updated with blocking assignments
  /* verilator lint_off BLKSEQ */

  localparam int unsigned RowBytes = 128;
  localparam int unsigned Rows = (1 << RXB_ADDR_W) / RowBytes;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned DropSpace = 14;
  localparam int unsigned DropQueue = 15;

  typedef logic [RowW-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Per-row times
  // ---------------------------------------------------------------------------

  longint unsigned arrived  [Rows];
  longint unsigned accepted [Rows];
  longint unsigned read_seen[Rows];

  function automatic row_t first_row(logic [RXB_ADDR_W-1:0] addr);
    return row_t'(addr >> $clog2(RowBytes));
  endfunction

  function automatic int unsigned row_count(logic [RXB_ADDR_W-1:0] addr, logic [PLEN_W-1:0] len);
    return (int'(addr % RowBytes) + int'(len) + RowBytes - 1) / RowBytes;
  endfunction

  function automatic string owner_name(int unsigned port);
    case (port)
      RXB_FREE_CTX: return "ctx drop";
      RXB_FREE_RSP: return "rsp";
      default:      return "rtx";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Window sums
  // ---------------------------------------------------------------------------

  int unsigned     period;
  longint unsigned cycles;
  longint          rows_used;
  longint          rows_peak;
  longint unsigned rows_sum;
  longint unsigned freed    [NUM_RXB_FREE];
  longint unsigned freed_rows[NUM_RXB_FREE];
  longint unsigned held     [NUM_RXB_FREE];
  longint unsigned held_max [NUM_RXB_FREE];
  longint unsigned waited   [NUM_RXB_FREE];
  longint unsigned to_read  [NUM_RXB_FREE];
  longint unsigned after_read[NUM_RXB_FREE];
  longint unsigned read_count[NUM_RXB_FREE];
  longint unsigned total_freed[NUM_RXB_FREE];
  longint unsigned total_held[NUM_RXB_FREE];
  longint unsigned total_after[NUM_RXB_FREE];
  longint unsigned total_reads[NUM_RXB_FREE];
  longint unsigned total_rows_sum;
  longint unsigned total_cycles;
  longint          total_peak;
  string           engine;

  initial begin
    string path;
    period = int'(plusarg_int("row_probe_period", 0));
    path   = $sformatf("%m");
    engine = path;
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_node_") engine = path.substr(i + 7, i + 7);
    end
  end

  function automatic void clear_window();
    cycles    = 0;
    rows_sum  = 0;
    rows_peak = rows_used;
    foreach (freed[p]) begin
      freed[p]      = 0;
      freed_rows[p] = 0;
      held[p]       = 0;
      held_max[p]   = 0;
      waited[p]     = 0;
      to_read[p]    = 0;
      after_read[p] = 0;
      read_count[p] = 0;
    end
  endfunction

  function automatic real mean(longint unsigned sum, longint unsigned count);
    return (count == 0) ? 0.0 : real'(sum) / real'(count);
  endfunction

  function automatic void report_window();
    string line;
    line = $sformatf("[rows] engine %s cycle %0d rows avg %0.1f peak %0d drops space %0d queue %0d",
                     engine, now_cycle(), mean(rows_sum, cycles), rows_peak,
                     counters[DropSpace], counters[DropQueue]);
    for (int p = 0; p < NUM_RXB_FREE; p++) begin
      line = {
        line,
        $sformatf(
            " | %s n %0d rows %0d hold %0.0f max %0d wait %0.0f to_read %0.0f after_read %0.0f",
            owner_name(p), freed[p], freed_rows[p], mean(held[p], freed[p]), held_max[p],
            mean(waited[p], freed[p]), mean(to_read[p], read_count[p]),
            mean(after_read[p], read_count[p]))
      };
    end
    $display("%s", line);
  endfunction

  // ---------------------------------------------------------------------------
  // Sampling
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      rows_used      = 0;
      total_rows_sum = 0;
      total_cycles   = 0;
      total_peak     = 0;
      foreach (total_freed[p]) begin
        total_freed[p] = 0;
        total_held[p]  = 0;
        total_after[p] = 0;
        total_reads[p] = 0;
      end
      clear_window();
    end else if (period != 0) begin
      longint unsigned now;
      now = now_cycle();

      // Stored frames handed to lookup
      if (rx_request_valid && rx_request_ready && rx_request.pay_len != '0) begin
        arrived[first_row(rx_request.rxb_addr)]  = now;
        accepted[first_row(rx_request.rxb_addr)] = now;
        rows_used += longint'(row_count(rx_request.rxb_addr, rx_request.pay_len));
      end
      if (rx_answer_valid && rx_answer_ready && rx_answer.pay_len != '0) begin
        arrived[first_row(rx_answer.rxb_addr)]  = now;
        accepted[first_row(rx_answer.rxb_addr)] = now;
        rows_used += longint'(row_count(rx_answer.rxb_addr, rx_answer.pay_len));
      end
      if (rx_req_valid && rx_req_ready && rx_req.desc.pay_len != '0) begin
        accepted[first_row(rx_req.desc.rxb_addr)] = now;
      end
      if (rx_rsp_valid && rx_rsp_ready && rx_rsp.desc.pay_len != '0) begin
        accepted[first_row(rx_rsp.desc.rxb_addr)] = now;
      end

      // Placement reads, kept at the row where each piece starts
      if (rxb_rd_req_valid && rxb_rd_req_ready) begin
        read_seen[first_row(rxb_rd_req.addr)] = now;
      end

      // Releases, with the last piece read found among the span's rows
      for (int p = 0; p < NUM_RXB_FREE; p++) begin
        if (rxb_free_valid[p] && rxb_free_ready[p] && rxb_free[p].len != '0) begin
          row_t first;
          int unsigned count;
          longint unsigned last_read;
          longint unsigned age;
          first = first_row(rxb_free[p].addr);
          count = row_count(rxb_free[p].addr, rxb_free[p].len);
          last_read = 0;
          for (int r = 0; r < count; r++) begin
            row_t row;
            row = first + row_t'(r);
            if (read_seen[row] >= arrived[first] && read_seen[row] > last_read) begin
              last_read = read_seen[row];
            end
          end
          age = now - arrived[first];
          rows_used -= longint'(count);
          freed[p]++;
          freed_rows[p] += longint'(count);
          held[p] += age;
          if (age > held_max[p]) held_max[p] = age;
          waited[p] += accepted[first] - arrived[first];
          total_freed[p]++;
          total_held[p] += age;
          if (last_read != 0) begin
            read_count[p]++;
            to_read[p] += last_read - arrived[first];
            after_read[p] += now - last_read;
            total_reads[p]++;
            total_after[p] += now - last_read;
          end
        end
      end

      cycles++;
      total_cycles++;
      rows_sum += longint'(rows_used);
      total_rows_sum += longint'(rows_used);
      if (rows_used > rows_peak) rows_peak = rows_used;
      if (rows_used > total_peak) total_peak = rows_used;
      if (cycles == longint'(period)) begin
        report_window();
        clear_window();
      end
    end
  end

  final begin
    if (period != 0) begin
      string line;
      line = $sformatf("[rows] engine %s total %0d cycles rows avg %0.1f peak %0d drops space %0d",
                       engine, total_cycles, mean(total_rows_sum, total_cycles), total_peak,
                       counters[DropSpace]);
      for (int p = 0; p < NUM_RXB_FREE; p++) begin
        line = {
          line,
          $sformatf(" | %s n %0d hold %0.0f after_read %0.0f", owner_name(p), total_freed[p],
                    mean(total_held[p], total_freed[p]), mean(total_after[p], total_reads[p]))
        };
      end
      $display("%s", line);
    end
  end

endmodule

bind nr_top nr_tb_rows u_rows (.*);
