// =============================================================================
// nr_gls_reset_tb.sv
// Reset from unknown state on the gate-level nr_top
// =============================================================================

`timescale 1ps / 1ps

module nr_gls_reset_tb;

  localparam int ClockPeriodPs = 2500;
  localparam int ResetCycles = 16;
  localparam int SettleCycles = 8;

  logic         clk;
  logic         rst_n;

  // Inputs are idle and every valid and ready is low
  logic [ 19:0] s_axil_awaddr = '0;
  logic [  2:0] s_axil_awprot = '0;
  logic         s_axil_awvalid = 1'b0;
  logic [ 31:0] s_axil_wdata = '0;
  logic [  3:0] s_axil_wstrb = '0;
  logic         s_axil_wvalid = 1'b0;
  logic         s_axil_bready = 1'b0;
  logic [ 19:0] s_axil_araddr = '0;
  logic [  2:0] s_axil_arprot = '0;
  logic         s_axil_arvalid = 1'b0;
  logic         s_axil_rready = 1'b0;
  logic         m_axi_awready = 1'b0;
  logic         m_axi_wready = 1'b0;
  logic [  5:0] m_axi_bid = '0;
  logic [  1:0] m_axi_bresp = '0;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_arready = 1'b0;
  logic [  5:0] m_axi_rid = '0;
  logic [511:0] m_axi_rdata = '0;
  logic [  1:0] m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axis_tx_tready = 1'b0;
  logic [511:0] s_axis_rx_tdata = '0;
  logic [ 63:0] s_axis_rx_tkeep = '0;
  logic         s_axis_rx_tlast = 1'b0;
  logic         s_axis_rx_tuser = 1'b0;
  logic         s_axis_rx_tvalid = 1'b0;
  logic         msix_ready = 1'b0;

  logic         s_axil_awready;
  logic         s_axil_wready;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_arready;
  logic [ 31:0] s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic [  5:0] m_axi_awid;
  logic [ 63:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic [  5:0] m_axi_awatop;
  logic         m_axi_awvalid;
  logic [511:0] m_axi_wdata;
  logic [ 63:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_bready;
  logic [  5:0] m_axi_arid;
  logic [ 63:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_rready;
  logic [511:0] m_axis_tx_tdata;
  logic [ 63:0] m_axis_tx_tkeep;
  logic         m_axis_tx_tlast;
  logic         m_axis_tx_tvalid;
  logic         s_axis_rx_tready;
  logic         msix_valid;
  logic [ 10:0] msix_vector;

  nr_top u_dut (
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
  // Control outputs
  // ---------------------------------------------------------------------------

  // Every handshake, last and response code of the block. Data, addresses
  // and IDs are qualified by a valid and may stay unknown.
  logic [18:0] control;
  assign control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_bresp,
    s_axil_arready,
    s_axil_rvalid,
    s_axil_rresp,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_wlast,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    m_axis_tx_tvalid,
    m_axis_tx_tlast,
    s_axis_rx_tready,
    msix_valid
  };

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int errors = 0;

  // Every ready low and no valid high
  function automatic bit transfer_possible();
    return s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready || m_axi_rready ||
        s_axis_rx_tready || s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid ||
        m_axi_arvalid || m_axis_tx_tvalid || msix_valid;
  endfunction

  task automatic check_in_reset(string when);
    if ($isunknown(control)) begin
      $display("RESULT: FAIL control outputs unknown %s: %b", when, control);
      errors++;
    end else if (transfer_possible()) begin
      $display("RESULT: FAIL a port offers or accepts a transfer %s: %b", when, control);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial clk = 1'b0;
  always #(ClockPeriodPs / 2) clk = ~clk;

  // rst_n starts unknown like every flop, then falls between clock edges and
  // is held. The first check comes before any clock edge sees it low.
  initial begin
    rst_n = 1'bx;
    #(ClockPeriodPs / 4);
    rst_n = 1'b0;
    #(ClockPeriodPs / 8);
    check_in_reset("just after rst_n fell");

    repeat (ResetCycles) @(posedge clk);
    #(ClockPeriodPs / 4);
    check_in_reset($sformatf("%0d edges into reset", ResetCycles));

    rst_n = 1'b1;
    repeat (SettleCycles) begin
      @(posedge clk);
      #(ClockPeriodPs / 4);
      if ($isunknown(control)) begin
        $display("RESULT: FAIL control outputs unknown after reset: %b", control);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("RESULT: PASS every control output known, and no transfer possible in reset");
    end
    $finish;
  end

endmodule
