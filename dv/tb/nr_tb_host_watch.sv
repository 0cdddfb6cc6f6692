// =============================================================================
// nr_tb_host_watch.sv
// Host access and payload checks at the AXI4 master
// =============================================================================

module nr_tb_host_watch #(
    parameter int unsigned Index = 0,
    parameter string       Name  = "host"
) (
    input logic clk,
    input logic rst_n,

    input logic [  5:0] m_axi_awid,
    input logic [ 63:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  5:0] m_axi_awatop,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [511:0] m_axi_wdata,
    input logic [ 63:0] m_axi_wstrb,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  5:0] m_axi_bid,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  5:0] m_axi_arid,
    input logic [ 63:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  5:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready
);

  import nr_tb_pkg::*;

  // Queues are updated with blocking assignments inside the clocked process.
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // Write bursts waiting for their data
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */
  class burst;
    longint unsigned addr;
    int unsigned     beats;
    bit              atomic;
    nr_tb_region     region;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  nr_tb_host_check check;
  burst            writes     [$];
  int unsigned     write_beat;

  initial check = host_check(int'(Index));

  // W beats follow their AW requests in order. A beat may arrive before its
  // AW, so beats wait here until their burst is known.
  logic [511:0] data_queue  [$];
  logic [ 63:0] strobe_queue[$];

  // First R beat of the open burst of each ID, for the read observers
  longint unsigned read_first[64];
  bit              read_open [64];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (read_open[i]) read_open[i] = 1'b0;
    end else if (read_observers.size() != 0) begin
      if (m_axi_rvalid && m_axi_rready) begin
        if (!read_open[m_axi_rid]) read_first[m_axi_rid] = now_cycle();
        read_open[m_axi_rid] = !m_axi_rlast;
        if (m_axi_rlast) begin
          foreach (read_observers[i]) begin
            read_observers[i].read_returned(int'(Index), int'(m_axi_rid), read_first[m_axi_rid],
                                            now_cycle());
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        foreach (read_observers[i]) begin
          read_observers[i].read_issued(int'(Index), int'(m_axi_arid), m_axi_araddr,
                                        int'(m_axi_arlen) + 1, now_cycle());
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    burst current;
    if (!rst_n) begin
      if (check != null) check.clear_open();
      writes.delete();
      data_queue.delete();
      strobe_queue.delete();
      write_beat = 0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) check.read_done(int'(m_axi_rid));
      if (m_axi_bvalid && m_axi_bready) check.write_done(int'(m_axi_bid));
      if (m_axi_arvalid && m_axi_arready) begin
        check.read_issued(int'(m_axi_arid), check.check_access(1'b0, m_axi_araddr,
                                                                int'(m_axi_arlen),
                                                                int'(m_axi_arsize), 1'b0));
      end
      if (m_axi_awvalid && m_axi_awready) begin
        current = new;
        current.addr = m_axi_awaddr;
        current.beats = int'(m_axi_awlen) + 1;
        current.atomic = m_axi_awatop != 6'd0;
        current.region = check.check_access(1'b1, m_axi_awaddr, int'(m_axi_awlen),
                                            int'(m_axi_awsize), current.atomic);
        check.write_issued(int'(m_axi_awid), current.region, current.atomic);
        writes.push_back(current);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        data_queue.push_back(m_axi_wdata);
        strobe_queue.push_back(m_axi_wstrb);
      end
      while (writes.size() != 0 && data_queue.size() != 0) begin
        current = writes[0];
        if (!current.atomic) begin
          check.write_beat(((current.addr & ~64'd63) + 64'(64 * write_beat)), data_queue[0],
                           strobe_queue[0], current.region);
        end
        void'(data_queue.pop_front());
        void'(strobe_queue.pop_front());
        write_beat++;
        if (write_beat == current.beats) begin
          void'(writes.pop_front());
          write_beat = 0;
        end
      end
    end
  end

endmodule
