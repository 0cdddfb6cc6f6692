// =============================================================================
// nr_tb_node.sv
// One engine with its host memory, MAC and MSI-X models
// =============================================================================

module nr_tb_node #(
    parameter int unsigned Index = 0,
    parameter string       Name  = "a"
) (
    input logic clk
);

  import nr_tb_pkg::*;

  // The models sample rst_n in their reset-rule checks as well as using it
  // as an asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  logic         rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic [ 19:0] s_axil_awaddr;
  logic [  2:0] s_axil_awprot;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  logic [ 31:0] s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic [ 19:0] s_axil_araddr;
  logic [  2:0] s_axil_arprot;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;

  logic [  5:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  5:0] m_axi_awatop;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  5:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;
  logic [  5:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  5:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;

  logic [511:0] m_axis_tx_tdata;
  logic [ 63:0] m_axis_tx_tkeep;
  logic         m_axis_tx_tlast;
  logic         m_axis_tx_tvalid;
  logic         m_axis_tx_tready;
  logic [511:0] s_axis_rx_tdata;
  logic [ 63:0] s_axis_rx_tkeep;
  logic         s_axis_rx_tlast;
  logic         s_axis_rx_tuser;
  logic         s_axis_rx_tvalid;
  logic         s_axis_rx_tready;

  logic         msix_valid;
  logic [ 10:0] msix_vector;
  logic         msix_ready;

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  nr_top #(
      .Cfg(EngineCfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_axil_awaddr   (s_axil_awaddr),
      .s_axil_awprot   (s_axil_awprot),
      .s_axil_awvalid  (s_axil_awvalid),
      .s_axil_awready  (s_axil_awready),
      .s_axil_wdata    (s_axil_wdata),
      .s_axil_wstrb    (s_axil_wstrb),
      .s_axil_wvalid   (s_axil_wvalid),
      .s_axil_wready   (s_axil_wready),
      .s_axil_bresp    (s_axil_bresp),
      .s_axil_bvalid   (s_axil_bvalid),
      .s_axil_bready   (s_axil_bready),
      .s_axil_araddr   (s_axil_araddr),
      .s_axil_arprot   (s_axil_arprot),
      .s_axil_arvalid  (s_axil_arvalid),
      .s_axil_arready  (s_axil_arready),
      .s_axil_rdata    (s_axil_rdata),
      .s_axil_rresp    (s_axil_rresp),
      .s_axil_rvalid   (s_axil_rvalid),
      .s_axil_rready   (s_axil_rready),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awatop    (m_axi_awatop),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rid       (m_axi_rid),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tkeep (m_axis_tx_tkeep),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .s_axis_rx_tdata (s_axis_rx_tdata),
      .s_axis_rx_tkeep (s_axis_rx_tkeep),
      .s_axis_rx_tlast (s_axis_rx_tlast),
      .s_axis_rx_tuser (s_axis_rx_tuser),
      .s_axis_rx_tvalid(s_axis_rx_tvalid),
      .s_axis_rx_tready(s_axis_rx_tready),
      .msix_valid      (msix_valid),
      .msix_vector     (msix_vector),
      .msix_ready      (msix_ready)
  );

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------

  nr_tb_axil_master #(
      .Name({"axil_", Name})
  ) u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_axil_awaddr (s_axil_awaddr),
      .m_axil_awprot (s_axil_awprot),
      .m_axil_awvalid(s_axil_awvalid),
      .m_axil_awready(s_axil_awready),
      .m_axil_wdata  (s_axil_wdata),
      .m_axil_wstrb  (s_axil_wstrb),
      .m_axil_wvalid (s_axil_wvalid),
      .m_axil_wready (s_axil_wready),
      .m_axil_bresp  (s_axil_bresp),
      .m_axil_bvalid (s_axil_bvalid),
      .m_axil_bready (s_axil_bready),
      .m_axil_araddr (s_axil_araddr),
      .m_axil_arprot (s_axil_arprot),
      .m_axil_arvalid(s_axil_arvalid),
      .m_axil_arready(s_axil_arready),
      .m_axil_rdata  (s_axil_rdata),
      .m_axil_rresp  (s_axil_rresp),
      .m_axil_rvalid (s_axil_rvalid),
      .m_axil_rready (s_axil_rready)
  );

  nr_tb_axi_mem #(
      .Name({"mem_", Name})
  ) u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (m_axi_awid),
      .s_axi_awaddr (m_axi_awaddr),
      .s_axi_awlen  (m_axi_awlen),
      .s_axi_awsize (m_axi_awsize),
      .s_axi_awburst(m_axi_awburst),
      .s_axi_awatop (m_axi_awatop),
      .s_axi_awvalid(m_axi_awvalid),
      .s_axi_awready(m_axi_awready),
      .s_axi_wdata  (m_axi_wdata),
      .s_axi_wstrb  (m_axi_wstrb),
      .s_axi_wlast  (m_axi_wlast),
      .s_axi_wvalid (m_axi_wvalid),
      .s_axi_wready (m_axi_wready),
      .s_axi_bid    (m_axi_bid),
      .s_axi_bresp  (m_axi_bresp),
      .s_axi_bvalid (m_axi_bvalid),
      .s_axi_bready (m_axi_bready),
      .s_axi_arid   (m_axi_arid),
      .s_axi_araddr (m_axi_araddr),
      .s_axi_arlen  (m_axi_arlen),
      .s_axi_arsize (m_axi_arsize),
      .s_axi_arburst(m_axi_arburst),
      .s_axi_arvalid(m_axi_arvalid),
      .s_axi_arready(m_axi_arready),
      .s_axi_rid    (m_axi_rid),
      .s_axi_rdata  (m_axi_rdata),
      .s_axi_rresp  (m_axi_rresp),
      .s_axi_rlast  (m_axi_rlast),
      .s_axi_rvalid (m_axi_rvalid),
      .s_axi_rready (m_axi_rready)
  );

  nr_tb_mac #(
      .Index(Index),
      .Name ({"mac_", Name})
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .tx_tdata (m_axis_tx_tdata),
      .tx_tkeep (m_axis_tx_tkeep),
      .tx_tlast (m_axis_tx_tlast),
      .tx_tvalid(m_axis_tx_tvalid),
      .tx_tready(m_axis_tx_tready),
      .rx_tdata (s_axis_rx_tdata),
      .rx_tkeep (s_axis_rx_tkeep),
      .rx_tlast (s_axis_rx_tlast),
      .rx_tuser (s_axis_rx_tuser),
      .rx_tvalid(s_axis_rx_tvalid),
      .rx_tready(s_axis_rx_tready)
  );

  nr_tb_host_watch #(
      .Index(Index),
      .Name ({"host_", Name})
  ) u_host_watch (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awatop (m_axi_awatop),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  nr_tb_msix #(
      .Name({"msix_", Name})
  ) u_msix (
      .clk        (clk),
      .rst_n      (rst_n),
      .msix_valid (msix_valid),
      .msix_vector(msix_vector),
      .msix_ready (msix_ready)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Reset is asserted and released a quarter period after a rising edge, so
  // neither edge of rst_n meets a clock edge. nr_top synchronizes the release.
  localparam int unsigned ResetOffsetPs = ClockPeriodPs / 4;

  int unsigned reset_count;
  bit          reset_busy;

  task automatic reset(int unsigned cycles);
    while (reset_busy) @(posedge clk);
    reset_busy = 1'b1;
    @(posedge clk);
    #(ResetOffsetPs);
    rst_n = 1'b0;
    reset_count++;
    repeat (cycles) @(posedge clk);
    #(ResetOffsetPs);
    rst_n = 1'b1;
    reset_busy = 1'b0;
  endtask

  // rst_n starts high and falls at 1 ps so that every asynchronous reset
  // sees an edge, whatever initial values the simulator chose.
  initial begin
    int unsigned cycles;
    int unsigned stagger;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    cycles = int'(plusarg_int("reset_cycles", 16));
    stagger = int'(plusarg_int({"reset_delay_", Name}, 0));
    reset_busy = 1'b1;
    repeat (cycles + stagger) @(posedge clk);
    #(ResetOffsetPs);
    rst_n = 1'b1;
    reset_busy = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Engine handle
  // ---------------------------------------------------------------------------

  /* verilator lint_off DECLFILENAME */
  class node_engine extends nr_tb_engine;
    virtual task write32(input logic [19:0] addr, input logic [31:0] data, output logic [1:0] resp);
      u_axil.write32(addr, data, resp);
    endtask

    virtual task read32(input logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp);
      u_axil.read32(addr, data, resp);
    endtask

    virtual function int unsigned axil_aborts();
      return u_axil.abort_count;
    endfunction

    virtual function void mem_write(longint unsigned addr, nr_tb_bytes_t data);
      u_mem.write_bytes(addr, data);
    endfunction

    virtual function nr_tb_bytes_t mem_read(longint unsigned addr, int unsigned length);
      return u_mem.read_bytes(addr, length);
    endfunction

    virtual function void mem_write64(longint unsigned addr, longint unsigned value);
      u_mem.write64(addr, value);
    endfunction

    virtual function longint unsigned mem_read64(longint unsigned addr);
      return u_mem.read64(addr);
    endfunction

    virtual function void mem_dump(longint unsigned addr, int unsigned length, string path);
      u_mem.dump(addr, length, path);
    endfunction

    virtual function void mem_dump_image(string path);
      u_mem.dump_image(path);
    endfunction

    virtual function void mem_set_latency(int unsigned read_cycles, int unsigned write_cycles);
      u_mem.set_latency(read_cycles, write_cycles);
    endfunction

    virtual function void mem_set_pass_per_mille(int unsigned per_mille);
      u_mem.set_pass_per_mille(per_mille);
    endfunction

    virtual function void mem_set_stall_per_mille(int unsigned per_mille);
      u_mem.set_stall_per_mille(per_mille);
    endfunction

    virtual function int unsigned msix_count();
      return u_msix.count();
    endfunction

    virtual function bit msix_pop(output int unsigned vector, output longint unsigned cycle);
      return u_msix.pop(vector, cycle);
    endfunction

    virtual function void mac_set_tx_stall_per_mille(int unsigned per_mille);
      u_mac.set_tx_stall_per_mille(per_mille);
    endfunction

    virtual function int unsigned mac_tx_frames();
      return u_mac.tx_frame_count;
    endfunction

    virtual function int unsigned mac_rx_frames();
      return u_mac.rx_frame_count;
    endfunction

    virtual function real mac_tx_bits_per_cycle();
      return u_mac.tx_bits_per_cycle();
    endfunction

    virtual function void mac_clear_tx_stats();
      u_mac.clear_tx_stats();
    endfunction

    virtual function bit mac_rx_ready_seen();
      return u_mac.rx_ready_seen;
    endfunction

    virtual task wait_cycles(int unsigned count);
      repeat (count) @(posedge clk);
    endtask

    virtual task wait_ready();
      while (!rst_n) @(posedge clk);
      @(posedge clk);
    endtask

    virtual task reset(int unsigned cycles);
      nr_tb_node.reset(cycles);
    endtask

    virtual function longint unsigned cycle();
      return now_cycle();
    endfunction
  endclass
  /* verilator lint_on DECLFILENAME */

  initial begin
    node_engine engine;
    engine = new;
    engine.name = Name;
    engines[Index] = engine;
  end

endmodule
