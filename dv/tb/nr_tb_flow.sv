// =============================================================================
// nr_tb_flow.sv
// Handshake and queue occupancy counts inside nr_top
// =============================================================================

// Bound into nr_top, so every input takes the nr_top signal of its own name.
module nr_tb_flow
  import nr_pkg::*;
#(
    parameter int unsigned Slots = nr_tb_pkg::EngineCfg.num_slots
) (
    input logic clk,
    input logic core_rst_n,

    // Commands and doorbells
    input logic sq_db_valid,
    input logic sq_db_ready,
    input logic rq_db_valid,
    input logic rq_db_ready,
    input logic ctx_cmd_valid,
    input logic ctx_cmd_ready,
    input logic ctx_cmd_rsp_valid,
    input logic cq_cmd_valid,
    input logic cq_cmd_ready,
    input logic mr_cmd_valid,
    input logic mr_cmd_ready,
    input logic mr_done_valid,
    input logic ev_msix_valid,
    input logic ev_msix_ready,
    input logic db_lookup_valid,
    input logic db_lookup_ready,
    input logic db_lookup_rsp_valid,
    input logic db_lookup_rsp_ready,
    input logic [NUM_UEV_SRC-1:0] uevent_valid,
    input logic [NUM_UEV_SRC-1:0] uevent_ready,

    // Receive path
    input logic                    rx_request_valid,
    input logic                    rx_request_ready,
    input logic                    rx_answer_valid,
    input logic                    rx_answer_ready,
    input logic                    rx_req_valid,
    input logic                    rx_req_ready,
    input logic                    rx_rsp_valid,
    input logic                    rx_rsp_ready,
    input logic [NUM_RXB_FREE-1:0] rxb_free_valid,
    input logic [NUM_RXB_FREE-1:0] rxb_free_ready,
    input logic                    rxb_rd_req_valid,
    input logic                    rxb_rd_req_ready,
    input logic                    rxb_rd_data_valid,
    input logic                    rxb_rd_data_ready,

    // Slice bus and holds
    input logic                                  slice_req_valid,
    input logic [NUM_SLICE_UNITS-1:0]            slice_req_ready,
    input logic [    NUM_HOLDERS-1:0][Slots-1:0] hold,

    // Scheduler, requester, tracker and timers
    input logic grant_valid,
    input logic grant_ready,
    input logic grant_ret_valid,
    input logic grant_ret_ready,
    input logic wake_valid,
    input logic wake_ready,
    input logic rec_alloc_valid,
    input logic rec_alloc_ready,
    input logic sge_wr_valid,
    input logic sge_wr_ready,
    input logic rec_alloc_rsp_valid,
    input logic rec_alloc_rsp_ready,
    input logic rec_rd_valid,
    input logic rec_rd_ready,
    input logic rec_rd_rsp_valid,
    input logic rec_rd_rsp_ready,
    input logic rec_sge_valid,
    input logic rec_sge_ready,
    input logic restart_valid,
    input logic restart_ready,
    input logic sent_valid,
    input logic sent_ready,
    input logic tmr_req_valid,
    input logic tmr_req_ready,
    input logic tmr_expiry_valid,
    input logic tmr_expiry_ready,
    input logic rsp_op_valid,
    input logic rsp_op_ready,
    input logic rdat_error_valid,
    input logic rdat_error_ready,

    // Transmit lanes
    input logic tx_ack_desc_valid,
    input logic tx_ack_desc_ready,
    input logic tx_rtx_desc_valid,
    input logic tx_rtx_desc_ready,
    input logic tx_rtx_data_valid,
    input logic tx_rtx_data_ready,
    input logic tx_rsp_desc_valid,
    input logic tx_rsp_desc_ready,
    input logic tx_rsp_data_valid,
    input logic tx_rsp_data_ready,
    input logic tx_req_desc_valid,
    input logic tx_req_desc_ready,
    input logic tx_req_data_valid,
    input logic tx_req_data_ready,

    // Completions, DMA clients and translation
    input logic [NUM_CQ_SRC-1:0] cq_req_valid,
    input logic [NUM_CQ_SRC-1:0] cq_req_ready,
    input logic [NUM_DMA_RD-1:0] dma_rd_req_valid,
    input logic [NUM_DMA_RD-1:0] dma_rd_req_ready,
    input logic [NUM_DMA_RD-1:0] dma_rd_data_valid,
    input logic [NUM_DMA_RD-1:0] dma_rd_data_ready,
    input logic [NUM_DMA_WR-1:0] dma_wr_req_valid,
    input logic [NUM_DMA_WR-1:0] dma_wr_req_ready,
    input logic [NUM_DMA_WR-1:0] dma_wr_data_valid,
    input logic [NUM_DMA_WR-1:0] dma_wr_data_ready,
    input logic [NUM_DMA_WR-1:0] dma_wr_done_valid,
    input logic                  atomic_req_valid,
    input logic                  atomic_req_ready,
    input logic                  atomic_rsp_valid,
    input logic                  atomic_rsp_ready,
    input logic [  NUM_XLAT-1:0] xlat_req_valid,
    input logic [  NUM_XLAT-1:0] xlat_req_ready,
    input logic [  NUM_XLAT-1:0] xlat_rsp_valid,
    input logic [  NUM_XLAT-1:0] xlat_rsp_ready,

    // Top-level ports
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic [5:0] m_axi_awatop,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic [7:0] m_axi_arlen,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready,
    input logic       m_axis_tx_tvalid,
    input logic       m_axis_tx_tready,
    input logic       s_axis_rx_tvalid,
    input logic       s_axis_rx_tready,
    input logic       msix_valid,
    input logic       msix_ready,
    input logic       s_axil_awvalid,
    input logic       s_axil_awready,
    input logic       s_axil_arvalid,
    input logic       s_axil_arready
);

  import nr_tb_pkg::*;

  // Counters and history are updated with blocking assignments
  /* verilator lint_off BLKSEQ */

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------

  localparam int unsigned Fixed = 51;
  localparam int unsigned Channels = Fixed + NUM_UEV_SRC + NUM_RXB_FREE + NUM_CQ_SRC +
      2 * NUM_DMA_RD + 3 * NUM_DMA_WR + 2 * NUM_XLAT;

  logic [Channels-1:0] valid;
  logic [Channels-1:0] ready;

  // Channels without a ready input are taken as always ready
  always_comb begin
    valid = {
      sq_db_valid, rq_db_valid, ctx_cmd_valid, ctx_cmd_rsp_valid, cq_cmd_valid, mr_cmd_valid,
      mr_done_valid, ev_msix_valid, db_lookup_valid, db_lookup_rsp_valid,
      rx_request_valid, rx_answer_valid, rx_req_valid, rx_rsp_valid, rxb_rd_req_valid, rxb_rd_data_valid,
      slice_req_valid,
      grant_valid, grant_ret_valid, wake_valid, rec_alloc_valid, sge_wr_valid,
      rec_alloc_rsp_valid, rec_rd_valid, rec_rd_rsp_valid, rec_sge_valid, restart_valid,
      sent_valid, tmr_req_valid, tmr_expiry_valid, rsp_op_valid, rdat_error_valid,
      tx_ack_desc_valid, tx_rtx_desc_valid, tx_rtx_data_valid, tx_rsp_desc_valid,
      tx_rsp_data_valid, tx_req_desc_valid, tx_req_data_valid,
      atomic_req_valid, atomic_rsp_valid,
      m_axi_awvalid, m_axi_wvalid, m_axi_bvalid, m_axi_arvalid, m_axi_rvalid,
      m_axis_tx_tvalid, s_axis_rx_tvalid, msix_valid, s_axil_awvalid, s_axil_arvalid,
      uevent_valid, rxb_free_valid, cq_req_valid, dma_rd_req_valid, dma_rd_data_valid,
      dma_wr_req_valid, dma_wr_data_valid, dma_wr_done_valid, xlat_req_valid, xlat_rsp_valid
    };
    ready = {
      sq_db_ready, rq_db_ready, ctx_cmd_ready, 1'b1, cq_cmd_ready, mr_cmd_ready,
      1'b1, ev_msix_ready, db_lookup_ready, db_lookup_rsp_ready,
      rx_request_ready, rx_answer_ready, rx_req_ready, rx_rsp_ready, rxb_rd_req_ready, rxb_rd_data_ready,
      &slice_req_ready,
      grant_ready, grant_ret_ready, wake_ready, rec_alloc_ready, sge_wr_ready,
      rec_alloc_rsp_ready, rec_rd_ready, rec_rd_rsp_ready, rec_sge_ready, restart_ready,
      sent_ready, tmr_req_ready, tmr_expiry_ready, rsp_op_ready, rdat_error_ready,
      tx_ack_desc_ready, tx_rtx_desc_ready, tx_rtx_data_ready, tx_rsp_desc_ready,
      tx_rsp_data_ready, tx_req_desc_ready, tx_req_data_ready,
      atomic_req_ready, atomic_rsp_ready,
      m_axi_awready, m_axi_wready, m_axi_bready, m_axi_arready, m_axi_rready,
      m_axis_tx_tready, s_axis_rx_tready, msix_ready, s_axil_awready, s_axil_arready,
      uevent_ready, rxb_free_ready, cq_req_ready, dma_rd_req_ready, dma_rd_data_ready,
      dma_wr_req_ready, dma_wr_data_ready, {NUM_DMA_WR{1'b1}}, xlat_req_ready, xlat_rsp_ready
    };
  end

  function automatic string dma_rd_name(int unsigned client);
    case (client)
      DMA_RD_CTX:     return "ctx";
      DMA_RD_CMD:     return "cmd";
      DMA_RD_MPT:     return "mpt";
      DMA_RD_WQE:     return "wqe";
      DMA_RD_GATHER:  return "gather";
      DMA_RD_RESTART: return "restart";
      DMA_RD_RWQE:    return "rwqe";
      DMA_RD_RDAT:    return "rdat";
      default:        return "ring";
    endcase
  endfunction

  function automatic string dma_wr_name(int unsigned client);
    case (client)
      DMA_WR_CTX:    return "ctx";
      DMA_WR_CMD:    return "cmd";
      DMA_WR_PLACE:  return "place";
      DMA_WR_RPLACE: return "rplace";
      DMA_WR_CQE:    return "cqe";
      default:       return "ring";
    endcase
  endfunction

  function automatic string xlat_name(int unsigned client);
    case (client)
      XLAT_GATHER:  return "gather";
      XLAT_RESTART: return "restart";
      XLAT_PLACE:   return "place";
      XLAT_RPLACE:  return "rplace";
      default:      return "rdat";
    endcase
  endfunction

  // Channel i is bit i of valid, so the fixed list is named from its end
  function automatic string channel_name(int unsigned channel);
    string fixed[Fixed];
    int unsigned base;
    fixed = '{
        "sq_db cmd>sched", "rq_db cmd>ctx", "ctx_cmd cmd>ctx", "ctx_cmd_rsp ctx>cmd",
        "cq_cmd cmd>cq", "mr_cmd cmd>mpt", "mr_done mpt>cmd", "ev_msix cmd>cq",
        "db_lookup sched>ctx", "db_lookup_rsp ctx>sched",
        "rx_request pkt>ctx", "rx_answer pkt>ctx", "rx_req ctx>rsp", "rx_rsp ctx>rtx", "rxb_rd_req dma>pkt",
        "rxb_rd_data pkt>dma",
        "slice_req ctx>all",
        "grant sched>req", "grant_ret req>sched", "wake rtx>sched", "rec_alloc req>rtx",
        "sge_wr req>rtx", "rec_alloc_rsp rtx>req", "rec_rd req>rtx", "rec_rd_rsp rtx>req",
        "rec_sge rtx>req", "restart rtx>req", "sent req>rtx", "tmr_req rtx>tmr",
        "tmr_expiry tmr>rtx", "rsp_op rsp>rdat", "rdat_error rdat>rsp",
        "tx_ack_desc rdat>pkt", "tx_rtx_desc req>pkt", "tx_rtx_data req>pkt",
        "tx_rsp_desc rdat>pkt", "tx_rsp_data rdat>pkt", "tx_req_desc req>pkt",
        "tx_req_data req>pkt",
        "atomic_req rdat>dma", "atomic_rsp dma>rdat",
        "m_axi_aw", "m_axi_w", "m_axi_b", "m_axi_ar", "m_axi_r",
        "m_axis_tx", "s_axis_rx", "msix", "s_axil_aw", "s_axil_ar"
    };
    base = Channels - Fixed;
    if (channel >= base) return fixed[Channels-1-channel];
    base -= NUM_UEV_SRC;
    if (channel >= base) return $sformatf("uevent[%0d] >cmd", channel - base);
    base -= NUM_RXB_FREE;
    if (channel >= base) return $sformatf("rxb_free[%0d] >pkt", channel - base);
    base -= NUM_CQ_SRC;
    if (channel >= base) return $sformatf("cq_req[%0d] >cq", channel - base);
    base -= NUM_DMA_RD;
    if (channel >= base) return {"dma_rd_req ", dma_rd_name(channel - base)};
    base -= NUM_DMA_RD;
    if (channel >= base) return {"dma_rd_data ", dma_rd_name(channel - base)};
    base -= NUM_DMA_WR;
    if (channel >= base) return {"dma_wr_req ", dma_wr_name(channel - base)};
    base -= NUM_DMA_WR;
    if (channel >= base) return {"dma_wr_data ", dma_wr_name(channel - base)};
    base -= NUM_DMA_WR;
    if (channel >= base) return {"dma_wr_done ", dma_wr_name(channel - base)};
    base -= NUM_XLAT;
    if (channel >= base) return {"xlat_req ", xlat_name(channel - base)};
    return {"xlat_rsp ", xlat_name(channel)};
  endfunction

  // ---------------------------------------------------------------------------
  // Occupancy derived at the unit ports
  // ---------------------------------------------------------------------------

  localparam int unsigned Restart = 6 + NUM_XLAT;
  localparam int unsigned Gauges = Restart + 6;
  localparam int unsigned Holders = NUM_HOLDERS;

  longint gauge[Gauges];

  function automatic string gauge_name(int unsigned index);
    case (index)
      0: return "host read beats in flight (m_axi AR-R)";
      1: return "host write bursts awaiting B (m_axi AW-B)";
      2: return "nr_dma reorder beats (R in, client data out)";
      3: return "nr_req payload beats (gather in, req/rtx data out)";
      4: return "nr_rdat payload beats (rdat data in, rsp data out)";
      5: return "page-table reads in flight (mpt req-data)";
      Restart:     return "restart reads admitted, not delivered";
      Restart + 1: return "restart read waits for order entry (share)";
      Restart + 2: return "restart read waits for its ID (share)";
      Restart + 3: return "restart read waits for ROB room (share)";
      Restart + 4: return "retransmission lane rows free";
      Restart + 5: return "host read beats ahead of R at one beat a cycle";
      default: return {"translation requests less answers ", xlat_name(index - 6)};
    endcase
  endfunction

  function automatic string holder_name(int unsigned index);
    case (index)
      HOLD_SCHED: return "slots held by nr_sched";
      HOLD_REQ:   return "slots held by nr_req";
      HOLD_RTX:   return "slots held by nr_rtx";
      HOLD_TMR:   return "slots held by nr_tmr";
      HOLD_RSP:   return "slots held by nr_rsp";
      default:    return "slots held by nr_rdat";
    endcase
  endfunction

  function automatic longint beats_taken(logic [NUM_DMA_RD-1:0] mask);
    return longint'($countones(dma_rd_data_valid & dma_rd_data_ready & mask));
  endfunction

  // ---------------------------------------------------------------------------
  // Counting
  // ---------------------------------------------------------------------------

  longint unsigned cycles;
  longint unsigned transfers    [Channels];
  longint unsigned blocked      [Channels];
  longint unsigned gauge_sum    [  Gauges];
  longint          gauge_peak   [  Gauges];

  // History of snapshots, one every period cycles from history_start on
  int unsigned     period;
  bit              recording;
  longint unsigned snap_cycle   [$];
  longint unsigned snap_count   [$];
  longint unsigned snap_transfer[$];
  longint unsigned snap_blocked [$];
  longint unsigned snap_sum     [$];
  longint          snap_peak    [$];
  int unsigned     snap_hold    [$];

  initial period = int'(plusarg_int("flow_period", 256));

  logic [NUM_DMA_RD-1:0] payload_clients;

  assign payload_clients = NUM_DMA_RD'((1 << DMA_RD_GATHER) | (1 << DMA_RD_RESTART));

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cycles = 0;
      foreach (transfers[i]) transfers[i] = 0;
      foreach (blocked[i]) blocked[i] = 0;
      foreach (gauge[i]) gauge[i] = 0;
      foreach (gauge_sum[i]) gauge_sum[i] = 0;
      foreach (gauge_peak[i]) gauge_peak[i] = 0;
    end else begin
      cycles++;
      for (int i = 0; i < Channels; i++) begin
        if (valid[i] && ready[i]) transfers[i]++;
        else if (valid[i]) blocked[i]++;
      end

      if (m_axi_arvalid && m_axi_arready) gauge[0] += longint'(m_axi_arlen) + 1;
      if (m_axi_awvalid && m_axi_awready && m_axi_awatop != '0) gauge[0] += 1;
      if (m_axi_rvalid && m_axi_rready) gauge[0] -= 1;
      if (m_axi_awvalid && m_axi_awready) gauge[1] += 1;
      if (m_axi_bvalid && m_axi_bready) gauge[1] -= 1;
      if (m_axi_rvalid && m_axi_rready) gauge[2] += 1;
      gauge[2] -= beats_taken('1);
      if (atomic_rsp_valid && atomic_rsp_ready) gauge[2] -= 1;
      gauge[3] += beats_taken(payload_clients);
      if (tx_req_data_valid && tx_req_data_ready) gauge[3] -= 1;
      if (tx_rtx_data_valid && tx_rtx_data_ready) gauge[3] -= 1;
      gauge[4] += beats_taken(NUM_DMA_RD'(1 << DMA_RD_RDAT));
      if (tx_rsp_data_valid && tx_rsp_data_ready) gauge[4] -= 1;
      if (dma_rd_req_valid[DMA_RD_MPT] && dma_rd_req_ready[DMA_RD_MPT]) gauge[5] += 1;
      gauge[5] -= beats_taken(NUM_DMA_RD'(1 << DMA_RD_MPT));
      for (int c = 0; c < NUM_XLAT; c++) begin
        if (xlat_req_valid[c] && xlat_req_ready[c]) gauge[6+c] += 1;
        if (xlat_rsp_valid[c] && xlat_rsp_ready[c]) gauge[6+c] -= 1;
      end
      restart_probe();

      // Beats issued on AR and not yet due on a schedule of one R beat a
      // cycle from issue, the queue that a new read meets at the host
      if (gauge[Restart+5] > 0) gauge[Restart+5] -= 1;
      if (m_axi_arvalid && m_axi_arready) gauge[Restart+5] += longint'(m_axi_arlen) + 1;
      for (int g = 0; g < Gauges; g++) begin
        gauge_sum[g] += longint'(gauge[g]);
        if (gauge[g] > gauge_peak[g]) gauge_peak[g] = gauge[g];
      end

      if (recording && cycles % 64'(period) == 0) snapshot();
    end
  end

  // Restart reads at the nr_dma arbiter and the rows of the retransmission
  // lane, reached by name below nr_top because no unit port carries them
  function automatic void restart_probe();
    logic waiting;
    if (u_dma.u_rd.job_take[DMA_RD_RESTART]) gauge[Restart] += 1;
    if (u_dma.rd_data_valid[DMA_RD_RESTART] && u_dma.rd_data_ready[DMA_RD_RESTART] &&
        u_dma.rd_data[DMA_RD_RESTART].last)
      gauge[Restart] -= 1;
    waiting = u_dma.u_rd.job_valid[DMA_RD_RESTART] && !u_dma.u_rd.eligible[DMA_RD_RESTART];
    gauge[Restart+1] = longint'(waiting && !u_dma.u_rd.desc_room[DMA_RD_RESTART]);
    gauge[Restart+2] = longint'(waiting &&
                                !u_dma.u_rd.id_room[u_dma.u_rd.client_id[DMA_RD_RESTART]]);
    gauge[Restart+3] = longint'(waiting && (32'(u_dma.u_rd.job[DMA_RD_RESTART].host_beats) >
                                            32'(u_dma.u_rd.room[DMA_RD_RESTART])));
    gauge[Restart+4] = longint'(u_req.u_lanes.u_rtx.rows_free_q);
  endfunction

  // The hold vectors are counted only at a snapshot, not every cycle
  function automatic void snapshot();
    snap_cycle.push_back(now_cycle());
    snap_count.push_back(cycles);
    for (int i = 0; i < Channels; i++) begin
      snap_transfer.push_back(transfers[i]);
      snap_blocked.push_back(blocked[i]);
    end
    for (int g = 0; g < Gauges; g++) begin
      snap_sum.push_back(gauge_sum[g]);
      snap_peak.push_back(gauge_peak[g]);
      gauge_peak[g] = gauge[g];
    end
    for (int h = 0; h < NUM_HOLDERS; h++) snap_hold.push_back($countones(hold[h]));
  endfunction

  // ---------------------------------------------------------------------------
  // Test interface
  // ---------------------------------------------------------------------------

  function automatic string engine_name();
    string path;
    path = $sformatf("%m");
    for (int i = 0; i + 6 < path.len(); i++) begin
      if (path.substr(i, i + 6) == "u_node_") return path.substr(i + 7, i + 7);
    end
    return path;
  endfunction

  // Drops the history and records from the next period boundary on
  function automatic void history_start();
    snap_cycle.delete();
    snap_count.delete();
    snap_transfer.delete();
    snap_blocked.delete();
    snap_sum.delete();
    snap_peak.delete();
    snap_hold.delete();
    recording = 1'b1;
    snapshot();
  endfunction

  // Prints one line per interface for the snapshots inside [start, stop].
  // Returns 0 when the history holds no such window.
  function automatic bit report(string title, longint unsigned start, longint unsigned stop);
    int first;
    int last;
    longint unsigned span;
    longint unsigned moved;
    longint unsigned held;
    longint peak;
    real average;
    string name;
    first = -1;
    last  = -1;
    foreach (snap_cycle[s]) begin
      if (first < 0 && snap_cycle[s] >= start) first = s;
      if (snap_cycle[s] <= stop) last = s;
    end
    name = engine_name();
    if (first < 0 || last <= first) begin
      $display("[flow] %s engine %s: no snapshots inside cycles %0d to %0d", title, name, start,
               stop);
      return 1'b0;
    end
    span = snap_count[last] - snap_count[first];
    $display("[flow] %s engine %s: cycles %0d to %0d (%0d cycles)", title, name, snap_cycle[first],
             snap_cycle[last], span);
    $display("[flow] %s %-30s %10s %10s %10s %7s %7s", name, "interface", "transfers", "blocked",
             "idle", "xfer%", "block%");
    for (int i = Channels - 1; i >= 0; i--) begin
      moved = snap_transfer[last*Channels+i] - snap_transfer[first*Channels+i];
      held  = snap_blocked[last*Channels+i] - snap_blocked[first*Channels+i];
      $display("[flow] %s %-30s %10d %10d %10d %7.2f %7.2f", name, channel_name(i), moved, held,
               span - moved - held, 100.0 * real'(moved) / real'(span),
               100.0 * real'(held) / real'(span));
    end
    $display("[flow] %s %-52s %10s %10s", name, "occupancy", "average", "peak");
    for (int g = 0; g < Gauges; g++) begin
      peak = snap_peak[(first+1)*Gauges+g];
      for (int s = first + 2; s <= last; s++) begin
        if (snap_peak[s*Gauges+g] > peak) peak = snap_peak[s*Gauges+g];
      end
      average = real'(longint'(snap_sum[last*Gauges+g] - snap_sum[first*Gauges+g])) / real'(span);
      $display("[flow] %s %-52s %10.2f %10d", name, gauge_name(g), average, peak);
    end
    for (int h = 0; h < Holders; h++) begin
      average = 0.0;
      peak = 0;
      for (int s = first; s <= last; s++) begin
        average += real'(snap_hold[s*Holders+h]);
        if (longint'(snap_hold[s*Holders+h]) > peak) peak = longint'(snap_hold[s*Holders+h]);
      end
      $display("[flow] %s %-52s %10.2f %10d", name, holder_name(h),
               average / real'(last - first + 1), peak);
    end
    return 1'b1;
  endfunction

endmodule

bind nr_top nr_tb_flow u_flow (.*);
