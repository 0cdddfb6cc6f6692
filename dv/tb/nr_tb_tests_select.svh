// =============================================================================
// nr_tb_tests_select.svh
// Selection of the directed tests by name
// =============================================================================

  task automatic run_directed_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "read_sweep":                 test_read_sweep();
      "read_depths":                test_read_depths();
      "read_duplicates":            test_read_duplicates();
      "dr24_read_reservation":      test_dr24_read_reservation();
      "ctx_fetch_error":            test_ctx_fetch_error();
      "ctx_writeback_error":        test_ctx_writeback_error();
      "wqe_read_error":             test_wqe_read_error();
      "gather_read_error":          test_gather_read_error();
      "page_table_error":           test_page_table_error();
      "lkey_error":                 test_lkey_error();
      "rsp_write_error":            test_rsp_write_error();
      "dr25_write_error_after_ack": test_dr25_write_error_after_ack();
      "read_response_error":        test_read_response_error();
      "cqe_write_error":            test_cqe_write_error();
      "rnr_flush_in_flight":        test_rnr_flush_in_flight();
      "rnr_exhausted_in_flight":    test_rnr_exhausted_in_flight();
      "dr23_rnr_duplicate_nak":     test_dr23_rnr_duplicate_nak();
      "dr23_rnr_sequence_nak":      test_dr23_rnr_sequence_nak();
      "dr28_rnr_park":              test_dr28_rnr_park();
      "rnr_psn_wrap":               test_rnr_psn_wrap();
      "rnr_record_starvation":      test_rnr_record_starvation();
      "sqd_drain":                  test_sqd_drain();
      "modify_checks":              test_modify_checks();
      "cq_overrun":                 test_cq_overrun();
      "cq_arm_msix":                test_cq_arm_msix();
      "signaling_mixed":            test_signaling_mixed();
      "key_checks":                 test_key_checks();
      "recv_sges":                  test_recv_sges();
      "recv_too_small":             test_recv_too_small();
      "destroy_reuse":              test_destroy_reuse();
      "evict_timer_read":           test_evict_timer_read();
      "packet_filters":             test_packet_filters();
      "path_migration":             test_path_migration();
      "static_rate_pacing":         test_static_rate_pacing();
      "dr27_paced_message":         test_dr27_paced_message();
      "drr_sl_shares":              test_drr_sl_shares();
      "dr18_pinned_set":            test_dr18_pinned_set();
      "dereg_in_flight":            test_dereg_in_flight();
      "cache_churn":                test_cache_churn();
      "xlat_thrash":                test_xlat_thrash();
      "dereg_during_walk":          test_dereg_during_walk();
      "dereg_queued_writes":        test_dereg_queued_writes();
      "dereg_reuse_va":             test_dereg_reuse_va();
      "qp_transitions":             test_qp_transitions();
      "tx_gapless_lanes":           test_tx_gapless_lanes();
      "fence_after_read":           test_fence_after_read();
      "ack_timer_long_read":        test_ack_timer_long_read();
      "flush_done_order":           test_flush_done_order();
      "modify_near_internal_error": test_modify_near_internal_error();
      "mig_request":                test_mig_request();
      "read_cut_timeout":           test_read_cut_timeout();
      "command_limits":             test_command_limits();
      "paced_sl_mix":               test_paced_sl_mix();
      "atomic_host_error":          test_atomic_host_error();
      "fence_read_restart":         test_fence_read_restart();
      "fence_rnr_rewind":           test_fence_rnr_rewind();
      "fence_flush_error":          test_fence_flush_error();
      "fence_after_atomics":        test_fence_after_atomics();
      "atomic_ack_lost_nak":        test_atomic_ack_lost_nak();
      "read_rsp_lost_nak":          test_read_rsp_lost_nak();
      "imm_wire_order":             test_imm_wire_order();
      "reset_reuse_qp":             test_reset_reuse_qp();
      "flush_done_fetched":         test_flush_done_fetched();
      "recv_flush_cut_send":        test_recv_flush_cut_send();
      "post_after_reset":           test_post_after_reset();
      "window_wait_flush":          test_window_wait_flush();
      default:                      found = 1'b0;
    endcase
  endtask
