// =============================================================================
// nr_pkt_rx_commit.sv
// Receive verdict, descriptor queue and drop release
// =============================================================================

module nr_pkt_rx_commit
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg       = NR_CFG_DEFAULT,
    parameter type     rx_hdr_t  = logic,
    parameter type     rx_desc_t = nr_rx_desc_t
) (
    input logic clk,
    input logic rst_n,

    input  logic    hdr_valid,
    output logic    hdr_pop,
    input  rx_hdr_t hdr,

    input  logic end_valid,
    output logic end_pop,
    input  logic end_bad,
    input  logic end_truncated,
    input  logic end_icrc_ok,

    input  logic                  place_valid,
    output logic                  place_pop,
    input  logic [RXB_ADDR_W-1:0] place_addr,
    input  logic [           5:0] place_rows,
    input  logic                  place_space_fail,

    output logic                  drop_valid,
    input  logic                  drop_ready,
    output logic [RXB_ADDR_W-1:0] drop_addr,
    output logic [           5:0] drop_rows,

    output logic     rx_valid,
    input  logic     rx_ready,
    output rx_desc_t rx_desc,

    // One pulse per frame: good, or dropped with the first failing check
    output logic       count_good,
    output logic       count_drop,
    output logic [3:0] drop_reason
);

  // A frame with payload holds at least one buffer row until its consumer
  // frees it, so one entry per row means such a frame is dropped only for
  // buffer room. Frames without payload have their own share on top.
  localparam int unsigned RowBytes = 2 * DATA_W / 8;
  localparam int unsigned Rows = Cfg.rxbuf_bytes / RowBytes;
  localparam int unsigned HeaderOnlyDepth = Rows / 4;
  localparam int unsigned DescDepth = Rows + HeaderOnlyDepth;
  localparam int unsigned HeaderOnlyWidth = $clog2(HeaderOnlyDepth + 1);

  // Drop reasons in the order they are checked
  localparam logic [3:0] DropBadFrame = 4'd0;
  localparam logic [3:0] DropMac = 4'd1;
  localparam logic [3:0] DropNotRoce = 4'd2;
  localparam logic [3:0] DropLength = 4'd3;
  localparam logic [3:0] DropChecksum = 4'd4;
  localparam logic [3:0] DropGid = 4'd5;
  localparam logic [3:0] DropUdpPort = 4'd6;
  localparam logic [3:0] DropBth = 4'd7;
  localparam logic [3:0] DropIcrc = 4'd8;
  localparam logic [3:0] DropSpace = 4'd9;
  localparam logic [3:0] DropDescFull = 4'd10;

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  logic     commit;
  logic     failed;
  logic     good;
  logic     desc_ready;
  logic     header_only;
  logic     header_only_room_q;
  rx_desc_t desc;

  assign header_only = place_rows == '0;

  always_comb begin
    failed      = 1'b1;
    drop_reason = DropDescFull;
    if (end_bad) begin
      drop_reason = DropBadFrame;
    end else if (!hdr.mac_ok) begin
      drop_reason = DropMac;
    end else if (!hdr.ip_ok) begin
      drop_reason = DropNotRoce;
    end else if (end_truncated || !hdr.len_ok) begin
      drop_reason = DropLength;
    end else if (!hdr.csum_ok) begin
      drop_reason = DropChecksum;
    end else if (!hdr.gid_ok) begin
      drop_reason = DropGid;
    end else if (!hdr.udp_ok) begin
      drop_reason = DropUdpPort;
    end else if (!hdr.bth_ok) begin
      drop_reason = DropBth;
    end else if (!end_icrc_ok) begin
      drop_reason = DropIcrc;
    end else if (place_space_fail) begin
      drop_reason = DropSpace;
    end else begin
      failed = !desc_ready || (header_only && !header_only_room_q);
    end
  end

  // A drop waits for room to release its rows, which the buffer gives at
  // once unless two drops are already queued.
  assign commit     = hdr_valid && end_valid && place_valid && drop_ready;
  assign good       = commit && !failed;
  assign hdr_pop    = commit;
  assign end_pop    = commit;
  assign place_pop  = commit;
  assign drop_valid = commit && failed && place_rows != '0;
  assign drop_addr  = place_addr;
  assign drop_rows  = place_rows;
  assign count_good = good;
  assign count_drop = commit && failed;

  // ---------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------

  logic                  ext_reth;
  logic                  ext_imm;
  logic                  ext_aeth;
  logic                  ext_atomic;
  logic                  ext_atomic_ack;
  nr_reth_t              reth;
  nr_aeth_t              aeth;
  nr_atomic_eth_t        atomic_eth;
  logic           [63:0] orig_value;
  nr_immdt_t             imm;

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_pkt_ext u_ext (
      .clk           (clk),
      .rst_n         (rst_n),
      .opcode        (hdr.bth.opcode),
      .known         (),
      .has_reth      (ext_reth),
      .has_imm       (ext_imm),
      .has_aeth      (ext_aeth),
      .has_atomic    (ext_atomic),
      .has_atomic_ack(ext_atomic_ack),
      .ext_len       ()
  );

  assign reth       = {<<8{hdr.ext[15:0]}};
  assign aeth       = {<<8{hdr.ext[3:0]}};
  assign atomic_eth = {<<8{hdr.ext}};
  assign orig_value = {<<8{hdr.ext[11:4]}};
  assign imm        = ext_reth ? hdr.ext[19:16] : hdr.ext[3:0];

  always_comb begin
    desc           = '0;
    desc.opcode    = hdr.bth.opcode;
    desc.se        = hdr.bth.se;
    desc.mig       = hdr.bth.mig;
    desc.pad_count = hdr.bth.pad_count;
    desc.pkey      = hdr.bth.pkey;
    desc.fecn      = hdr.bth.fecn;
    desc.becn      = hdr.bth.becn;
    desc.dest_qp   = hdr.bth.dest_qp;
    desc.ack_req   = hdr.bth.ack_req;
    desc.psn       = hdr.bth.psn;
    if (ext_reth) begin
      desc.va      = reth.va;
      desc.rkey    = reth.rkey;
      desc.dma_len = reth.dma_len;
    end
    if (ext_atomic) begin
      desc.va       = atomic_eth.va;
      desc.rkey     = atomic_eth.rkey;
      desc.swap_add = atomic_eth.swap_add;
      desc.compare  = atomic_eth.compare;
    end
    if (ext_aeth) begin
      desc.syndrome = aeth.syndrome;
      desc.msn      = aeth.msn;
    end
    if (ext_atomic_ack) begin
      desc.swap_add = orig_value;
    end
    if (ext_imm) begin
      desc.imm = imm;
    end
    desc.ipv6      = hdr.ipv6;
    desc.src_ip    = hdr.src_ip;
    desc.gid_index = hdr.gid_index;
    desc.rxb_addr  = place_addr;
    desc.pay_len   = hdr.pay_len;
  end

  nr_pkt_rx_desc_fifo #(
      .T    (rx_desc_t),
      .Depth(DescDepth)
  ) u_desc_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(good),
      .push_ready(desc_ready),
      .push_data (desc),
      .pop_valid (rx_valid),
      .pop_ready (rx_ready),
      .pop_data  (rx_desc),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Share of frames without payload
  // ---------------------------------------------------------------------------

  logic [HeaderOnlyWidth-1:0] header_only_count_q;
  logic [HeaderOnlyWidth-1:0] header_only_next;
  logic                       header_only_push;
  logic                       header_only_pop;

  assign header_only_push = good && header_only;
  assign header_only_pop = rx_valid && rx_ready && rx_desc.pay_len == '0;
  assign header_only_next = header_only_count_q + HeaderOnlyWidth'(header_only_push) -
      HeaderOnlyWidth'(header_only_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_only_count_q <= '0;
      header_only_room_q  <= 1'b0;
    end else begin
      header_only_count_q <= header_only_next;
      header_only_room_q  <= header_only_next < HeaderOnlyWidth'(HeaderOnlyDepth);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid && $stable(
      rx_desc
  ))
  else $error("nr_pkt_rx_commit descriptor changed before acceptance");

  // Every frame with payload that got its rows also gets an entry
  payload_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit && !header_only && drop_reason == DropDescFull |-> !failed)
  else $error("nr_pkt_rx_commit frame with payload refused by the descriptor queue");

  header_only_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(header_only_count_q) <= HeaderOnlyDepth)
  else $error("nr_pkt_rx_commit %0d descriptors without payload queued", header_only_count_q);

  good_has_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      good |-> 32'(place_rows) == (32'(hdr.pay_len) + 127) >> 7)
  else $error("nr_pkt_rx_commit %0d rows stored for %0d bytes", place_rows, hdr.pay_len);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
