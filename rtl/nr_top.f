rtl/nr_pkg.sv
rtl/common/nr_sq_state_pkg.sv
rtl/common/nr_fifo.sv
rtl/common/nr_skid.sv
rtl/common/nr_prio_arb.sv
rtl/common/nr_rr_arb.sv
rtl/common/nr_rst_sync.sv
rtl/common/nr_ram_macro.sv
rtl/common/nr_ram_sp.sv
rtl/common/nr_ram_1r1w.sv
rtl/nr_cmd/nr_cmd_decode.sv
rtl/nr_cmd/nr_cmd_host.sv
rtl/nr_cmd/nr_cmd_map.sv
rtl/nr_cmd/nr_cmd_exec.sv
rtl/nr_cmd/nr_cmd_flush.sv
rtl/nr_cmd/nr_cmd_uevent.sv
rtl/nr_cmd/nr_cmd_doorbell.sv
rtl/nr_cmd/nr_cmd.sv
rtl/nr_ctx/nr_ctx_pkg.sv
rtl/nr_ctx/nr_ctx_cmd.sv
rtl/nr_ctx/nr_ctx_decide.sv
rtl/nr_ctx/nr_ctx_issue.sv
rtl/nr_ctx/nr_ctx_view.sv
rtl/nr_ctx/nr_ctx_decision.sv
rtl/nr_ctx/nr_ctx_fetch.sv
rtl/nr_ctx/nr_ctx_map.sv
rtl/nr_ctx/nr_ctx_miss.sv
rtl/nr_ctx/nr_ctx_outq.sv
rtl/nr_ctx/nr_ctx_out.sv
rtl/nr_ctx/nr_ctx_park.sv
rtl/nr_ctx/nr_ctx_wb.sv
rtl/nr_ctx/nr_ctx_host.sv
rtl/nr_ctx/nr_ctx.sv
rtl/nr_sched/nr_sq_slice.sv
rtl/nr_sched/nr_sched_grant.sv
rtl/nr_sched/nr_sched_list.sv
rtl/nr_sched/nr_sched_pace.sv
rtl/nr_sched/nr_sched_db.sv
rtl/nr_sched/nr_sched_hold.sv
rtl/nr_sched/nr_sched_charge.sv
rtl/nr_sched/nr_sched_update.sv
rtl/nr_sched/nr_sched.sv
rtl/nr_req/nr_req_pkg.sv
rtl/nr_req/nr_req_fetch.sv
rtl/nr_req/nr_req_flags.sv
rtl/nr_req/nr_req_gather.sv
rtl/nr_req/nr_req_lanes.sv
rtl/nr_req/nr_req_ram_fifo.sv
rtl/nr_req/nr_req_decide.sv
rtl/nr_req/nr_req_pipe.sv
rtl/nr_req/nr_req_rec.sv
rtl/nr_req/nr_req_restart.sv
rtl/nr_req/nr_req_seg.sv
rtl/nr_req/nr_req_txbuf.sv
rtl/nr_req/nr_req.sv
rtl/nr_rtx/nr_rtx_pkg.sv
rtl/nr_rtx/nr_rtx_freelist.sv
rtl/nr_rtx/nr_rtx_place.sv
rtl/nr_rtx/nr_rtx_store.sv
rtl/nr_rtx/nr_rtx_queues.sv
rtl/nr_rtx/nr_rtx_timer.sv
rtl/nr_rtx/nr_rtx_defer.sv
rtl/nr_rtx/nr_rtx_owed.sv
rtl/nr_rtx/nr_rtx_records.sv
rtl/nr_rtx/nr_rtx_slots.sv
rtl/nr_rtx/nr_rtx_pipe.sv
rtl/nr_rtx/nr_rtx_loop.sv
rtl/nr_rtx/nr_rtx_decide.sv
rtl/nr_rtx/nr_rtx.sv
rtl/nr_tmr/nr_tmr_clock.sv
rtl/nr_tmr/nr_tmr_hold.sv
rtl/nr_tmr/nr_tmr_heads.sv
rtl/nr_tmr/nr_tmr_place.sv
rtl/nr_tmr/nr_tmr_expiry.sv
rtl/nr_tmr/nr_tmr_ram.sv
rtl/nr_tmr/nr_tmr_store.sv
rtl/nr_tmr/nr_tmr.sv
rtl/nr_rsp/nr_rsp_check.sv
rtl/nr_rsp/nr_rsp_pipe.sv
rtl/nr_rsp/nr_rsp_done.sv
rtl/nr_rsp/nr_rsp_queues.sv
rtl/nr_rsp/nr_rsp_place.sv
rtl/nr_rsp/nr_rsp_xlat.sv
rtl/nr_rsp/nr_rsp.sv
rtl/nr_rdat/nr_rdat_intake.sv
rtl/nr_rdat/nr_rdat_fetch.sv
rtl/nr_rdat/nr_rdat_read.sv
rtl/nr_rdat/nr_rdat_respq.sv
rtl/nr_rdat/nr_rdat_limit.sv
rtl/nr_rdat/nr_rdat_exec.sv
rtl/nr_rdat/nr_rdat_lane.sv
rtl/nr_rdat/nr_rdat_pack.sv
rtl/nr_rdat/nr_rdat_pool.sv
rtl/nr_rdat/nr_rdat_ring.sv
rtl/nr_rdat/nr_rdat_replay.sv
rtl/nr_rdat/nr_rdat.sv
rtl/nr_mpt/nr_mpt_walk.sv
rtl/nr_mpt/nr_mpt_xlat.sv
rtl/nr_mpt/nr_mpt.sv
rtl/nr_dma/nr_dma_align.sv
rtl/nr_dma/nr_dma_done.sv
rtl/nr_dma/nr_dma_ram_fifo.sv
rtl/nr_dma/nr_dma_rd.sv
rtl/nr_dma/nr_dma_epoch.sv
rtl/nr_dma/nr_dma_rob_space.sv
rtl/nr_dma/nr_dma_rob.sv
rtl/nr_dma/nr_dma_wr.sv
rtl/nr_dma/nr_dma.sv
rtl/nr_cq/nr_cq.sv
rtl/nr_pkt/nr_pkt_crc.sv
rtl/nr_pkt/nr_pkt_ext.sv
rtl/nr_pkt/nr_pkt_icrc_view.sv
rtl/nr_pkt/nr_pkt_rx_desc_fifo.sv
rtl/nr_pkt/nr_pkt_rx_commit.sv
rtl/nr_pkt/nr_pkt_rx_icrc.sv
rtl/nr_pkt/nr_pkt_rx_parse.sv
rtl/nr_pkt/nr_pkt_rxbuf.sv
rtl/nr_pkt/nr_pkt_rxbuf_release.sv
rtl/nr_pkt/nr_pkt_shift.sv
rtl/nr_pkt/nr_pkt_slice.sv
rtl/nr_pkt/nr_pkt_tables.sv
rtl/nr_pkt/nr_pkt_tx_asm.sv
rtl/nr_pkt/nr_pkt_tx_hdr.sv
rtl/nr_pkt/nr_pkt.sv
rtl/nr_top.sv
