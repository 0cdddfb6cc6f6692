// =============================================================================
// nr_pkt_slice.sv
// Path slice RAM with slice-bus operations
// =============================================================================

module nr_pkt_slice
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Transmit lookup, data the next cycle
    input  logic     lookup_valid,
    output logic     lookup_ready,
    // A reduced build indexes fewer slots than the slot number can name
    // verilator lint_off UNUSEDSIGNAL
    input  nr_slot_t lookup_slot,
    // verilator lint_on UNUSEDSIGNAL
    output nr_path_t lookup_path,
    output nr_qpn_t  lookup_dest_qpn,
    output nr_lqpn_t lookup_local_qpn,
    output logic     lookup_migrated
);

  localparam int unsigned SlotWidth = $clog2(Cfg.num_slots);

  typedef struct packed {
    logic             migrated;
    nr_lqpn_t         local_qpn;
    nr_qpn_t          dest_qpn;
    logic [15:0]      pkey_index;
    logic [7:0]       timeout;
    logic [7:0]       static_rate;
    logic [3:0]       sl;
    logic [7:0]       sgid_index;
    logic [7:0]       hop_limit;
    logic [7:0]       tclass;
    logic [19:0]      flow_label;
    logic [15:0][7:0] dgid;
    logic             vlan_valid;
    logic [2:0]       vlan_pcp;
    logic [11:0]      vlan_id;
    logic [5:0][7:0]  dmac;
  } entry_t;

  typedef struct packed {
    nr_slice_op_e op;
    nr_slot_t     slot;
    logic         clear;
    logic         set_path;
    logic         set_pkey;
    logic         set_timeout;
    logic         set_dest;
    logic         set_mig;
    entry_t       value;
  } op_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // FILL and MODIFY carry the whole image, and the slice keeps the path
  // line and three attributes of it.
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t entry_from(nr_qpc_t qpc);
    entry_t entry;
    entry.migrated    = qpc.attr.path_mig_state == 8'(MIG_MIGRATED);
    entry.local_qpn   = qpc.attr.qpn[LQPN_W-1:0];
    entry.dest_qpn    = qpc.attr.dest_qpn;
    entry.pkey_index  = qpc.path.pkey_index;
    entry.timeout     = qpc.path.timeout;
    entry.static_rate = qpc.path.static_rate;
    entry.sl          = qpc.path.sl;
    entry.sgid_index  = qpc.path.sgid_index;
    entry.hop_limit   = qpc.path.hop_limit;
    entry.tclass      = qpc.path.tclass;
    entry.flow_label  = qpc.path.flow_label;
    entry.dgid        = qpc.path.dgid;
    entry.vlan_valid  = qpc.path.vlan_valid;
    entry.vlan_pcp    = qpc.path.vlan_pcp;
    entry.vlan_id     = qpc.path.vlan_id;
    entry.dmac        = qpc.path.dmac;
    return entry;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // The QPNs and migration flag of an entry are not part of the path line
  // verilator lint_off UNUSEDSIGNAL
  function automatic nr_path_t path_from(entry_t entry);
    nr_path_t path;
    path             = '0;
    path.pkey_index  = entry.pkey_index;
    path.timeout     = entry.timeout;
    path.static_rate = entry.static_rate;
    path.sl          = entry.sl;
    path.sgid_index  = entry.sgid_index;
    path.hop_limit   = entry.hop_limit;
    path.tclass      = entry.tclass;
    path.flow_label  = entry.flow_label;
    path.dgid        = entry.dgid;
    path.vlan_valid  = entry.vlan_valid;
    path.vlan_pcp    = entry.vlan_pcp;
    path.vlan_id     = entry.vlan_id;
    path.dmac        = entry.dmac;
    return path;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Reset keeps the QPN that CREATE_QP set and the Migrated state it starts in
  function automatic entry_t reset_entry(nr_lqpn_t local_qpn);
    entry_t entry;
    entry           = '0;
    entry.local_qpn = local_qpn;
    entry.migrated  = 1'b1;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Operation queue
  // ---------------------------------------------------------------------------

  op_t  incoming;
  op_t  op;
  logic op_valid;
  logic op_pop;
  logic op_needs_ram;

  // The deferred-doorbell flag of a FILL is for nr_sched only
  logic unused_sq_deferred;
  assign unused_sq_deferred = slice_req.sq_deferred;

  always_comb begin
    incoming = '0;
    incoming.op = slice_req.op;
    incoming.slot = slice_req.slot;
    incoming.value = entry_from(slice_req.qpc);
    incoming.clear       = slice_req.op == SLICE_MODIFY && slice_req.mask[ATTR_STATE] &&
        slice_req.qpc.attr.state == 8'(QPS_RESET);
    incoming.set_path = slice_req.op == SLICE_FILL || slice_req.mask[ATTR_AV];
    incoming.set_pkey = slice_req.op == SLICE_FILL || slice_req.mask[ATTR_PKEY_INDEX];
    incoming.set_timeout = slice_req.op == SLICE_FILL || slice_req.mask[ATTR_TIMEOUT];
    incoming.set_dest = slice_req.op == SLICE_FILL || slice_req.mask[ATTR_DEST_QPN];
    incoming.set_mig = slice_req.op == SLICE_FILL || slice_req.mask[ATTR_PATH_MIG_STATE];
  end

  // Unused queue counts, ready flags and table outputs are left open.
  // verilator lint_off PINCONNECTEMPTY
  nr_fifo #(
      .T    (op_t),
      .Depth(2)
  ) u_op_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (incoming),
      .pop_valid (op_valid),
      .pop_ready (op_pop),
      .pop_data  (op),
      .count     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  // A MODIFY of individual fields reads the entry and writes the merge in
  // the next cycle, since the macro has no write mask. A move to Reset
  // writes the reset entry without the read. After each RAM access the
  // engine leaves one cycle to transmit lookups, so a run of operations
  // cannot hold transmission off.
  logic                   write_back_q;
  logic                   yield_q;
  logic                   op_takes_ram;
  // The held operation is read for its merge fields and slot only
  // verilator lint_off UNUSEDSIGNAL
  op_t                    pending_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                   read_rsp_q;
  logic                   ram_en;
  logic                   ram_we;
  logic   [SlotWidth-1:0] ram_addr;
  entry_t                 ram_wdata;
  entry_t                 ram_rdata;
  entry_t                 merged;
  logic                   op_writes_now;

  assign op_needs_ram = op.op == SLICE_FILL || op.op == SLICE_READ ||
      (op.op == SLICE_MODIFY && (op.clear || op.set_path || op.set_pkey || op.set_timeout ||
      op.set_dest || op.set_mig));
  assign op_writes_now = op.op == SLICE_FILL || (op.op == SLICE_MODIFY && op.clear);
  assign op_takes_ram = op_valid && op_needs_ram && !yield_q;
  assign op_pop = op_valid && !write_back_q && (!op_needs_ram || !yield_q);
  assign lookup_ready = !write_back_q && !op_takes_ram;

  always_comb begin
    merged = ram_rdata;
    if (pending_q.set_path) begin
      merged            = pending_q.value;
      merged.pkey_index = ram_rdata.pkey_index;
      merged.timeout    = ram_rdata.timeout;
      merged.dest_qpn   = ram_rdata.dest_qpn;
      merged.local_qpn  = ram_rdata.local_qpn;
      merged.migrated   = ram_rdata.migrated;
    end
    if (pending_q.set_path || pending_q.set_pkey) begin
      merged.pkey_index = pending_q.value.pkey_index;
    end
    if (pending_q.set_path || pending_q.set_timeout) begin
      merged.timeout = pending_q.value.timeout;
    end
    if (pending_q.set_dest) begin
      merged.dest_qpn = pending_q.value.dest_qpn;
    end
    if (pending_q.set_mig) begin
      merged.migrated = pending_q.value.migrated;
    end
  end

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = lookup_slot[SlotWidth-1:0];
    ram_wdata = merged;
    if (write_back_q) begin
      ram_en   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = pending_q.slot[SlotWidth-1:0];
    end else if (op_takes_ram) begin
      ram_en    = 1'b1;
      ram_we    = op_writes_now;
      ram_addr  = op.slot[SlotWidth-1:0];
      ram_wdata = op.clear ? reset_entry(op.value.local_qpn) : op.value;
    end else if (lookup_valid) begin
      ram_en = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_back_q <= 1'b0;
      yield_q      <= 1'b0;
      read_rsp_q   <= 1'b0;
      pending_q    <= '0;
    end else begin
      yield_q      <= write_back_q || (op_pop && op_needs_ram);
      write_back_q <= op_pop && op.op == SLICE_MODIFY && !op.clear && op_needs_ram;
      read_rsp_q   <= op_pop && op.op == SLICE_READ;
      if (op_pop) begin
        pending_q <= op;
      end
    end
  end

  nr_ram_sp #(
      .Depth(Cfg.num_slots),
      .Width(EntryWidth)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign lookup_path      = path_from(ram_rdata);
  assign lookup_dest_qpn  = ram_rdata.dest_qpn;
  assign lookup_local_qpn = ram_rdata.local_qpn;
  assign lookup_migrated  = ram_rdata.migrated;

  // ---------------------------------------------------------------------------
  // Read response
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_rsp_valid <= 1'b0;
      slice_rsp       <= '0;
    end else begin
      slice_rsp_valid <= read_rsp_q;
      if (read_rsp_q) begin
        slice_rsp                   <= '0;
        slice_rsp.slot              <= pending_q.slot;
        slice_rsp.qpc.path          <= path_from(ram_rdata);
        slice_rsp.qpc.attr.dest_qpn <= ram_rdata.dest_qpn;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  lookup_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_ready)
  else $error("nr_pkt_slice lookup while the RAM is taken");

  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      slice_req_valid |-> 32'(slice_req.slot) < Cfg.num_slots)
  else $error("nr_pkt_slice slot beyond the cache");

  one_response_per_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_rsp_q |=> slice_rsp_valid)
  else $error("nr_pkt_slice READ without a response");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
