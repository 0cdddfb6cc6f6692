// =============================================================================
// nr_tb_tests_select.svh
// Selection of the directed tests by name
// =============================================================================

  // Each test runs in a fork of its own, as in the selection of nr_tb_test
  task automatic run_directed_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "read_sweep":                 fork test_read_sweep(); join
      "read_depths":                fork test_read_depths(); join
      "read_duplicates":            fork test_read_duplicates(); join
      "read_dup_held":              fork test_read_dup_held(); join
      "dr24_read_reservation":      fork test_dr24_read_reservation(); join
      "ctx_fetch_error":            fork test_ctx_fetch_error(); join
      "ctx_writeback_error":        fork test_ctx_writeback_error(); join
      "wqe_read_error":             fork test_wqe_read_error(); join
      "gather_read_error":          fork test_gather_read_error(); join
      "page_table_error":           fork test_page_table_error(); join
      "lkey_error":                 fork test_lkey_error(); join
      "rsp_write_error":            fork test_rsp_write_error(); join
      "dr25_write_error_after_ack": fork test_dr25_write_error_after_ack(); join
      "read_response_error":        fork test_read_response_error(); join
      "cqe_write_error":            fork test_cqe_write_error(); join
      "rnr_flush_in_flight":        fork test_rnr_flush_in_flight(); join
      "rnr_exhausted_in_flight":    fork test_rnr_exhausted_in_flight(); join
      "dr23_rnr_duplicate_nak":     fork test_dr23_rnr_duplicate_nak(); join
      "dr23_rnr_sequence_nak":      fork test_dr23_rnr_sequence_nak(); join
      "dr28_rnr_park":              fork test_dr28_rnr_park(); join
      "rnr_psn_wrap":               fork test_rnr_psn_wrap(); join
      "rnr_record_starvation":      fork test_rnr_record_starvation(); join
      "sqd_drain":                  fork test_sqd_drain(); join
      "modify_checks":              fork test_modify_checks(); join
      "cq_overrun":                 fork test_cq_overrun(); join
      "cq_arm_msix":                fork test_cq_arm_msix(); join
      "signaling_mixed":            fork test_signaling_mixed(); join
      "key_checks":                 fork test_key_checks(); join
      "recv_sges":                  fork test_recv_sges(); join
      "recv_too_small":             fork test_recv_too_small(); join
      "destroy_reuse":              fork test_destroy_reuse(); join
      "evict_timer_read":           fork test_evict_timer_read(); join
      "packet_filters":             fork test_packet_filters(); join
      "path_migration":             fork test_path_migration(); join
      "static_rate_pacing":         fork test_static_rate_pacing(); join
      "dr27_paced_message":         fork test_dr27_paced_message(); join
      "drr_sl_shares":              fork test_drr_sl_shares(); join
      "dr18_pinned_set":            fork test_dr18_pinned_set(); join
      "dereg_in_flight":            fork test_dereg_in_flight(); join
      "cache_churn":                fork test_cache_churn(); join
      "xlat_thrash":                fork test_xlat_thrash(); join
      "dereg_during_walk":          fork test_dereg_during_walk(); join
      "dereg_queued_writes":        fork test_dereg_queued_writes(); join
      "dereg_reuse_va":             fork test_dereg_reuse_va(); join
      "qp_transitions":             fork test_qp_transitions(); join
      "tx_gapless_lanes":           fork test_tx_gapless_lanes(); join
      "fence_after_read":           fork test_fence_after_read(); join
      "ack_timer_long_read":        fork test_ack_timer_long_read(); join
      "ack_timer_read_cut":         fork test_ack_timer_read_cut(); join
      "flush_done_order":           fork test_flush_done_order(); join
      "modify_near_internal_error": fork test_modify_near_internal_error(); join
      "mig_request":                fork test_mig_request(); join
      "read_cut_timeout":           fork test_read_cut_timeout(); join
      "command_limits":             fork test_command_limits(); join
      "paced_sl_mix":               fork test_paced_sl_mix(); join
      "atomic_host_error":          fork test_atomic_host_error(); join
      "fence_read_restart":         fork test_fence_read_restart(); join
      "fence_rnr_rewind":           fork test_fence_rnr_rewind(); join
      "fence_flush_error":          fork test_fence_flush_error(); join
      "fence_after_atomics":        fork test_fence_after_atomics(); join
      "atomic_ack_lost_nak":        fork test_atomic_ack_lost_nak(); join
      "read_rsp_lost_nak":          fork test_read_rsp_lost_nak(); join
      "read_cut_by_error":          fork test_read_cut_by_error(); join
      "read_cut_by_reset":          fork test_read_cut_by_reset(); join
      "read_dup_order":             fork test_read_dup_order(); join
      "place_write_error":          fork test_place_write_error(); join
      "fatal_nak_order":            fork test_fatal_nak_order(); join
      "resend_gather_error":        fork test_resend_gather_error(); join
      "ack_behind_read_place":      fork test_ack_behind_read_place(); join
      "ack_past_dropped_read":      fork test_ack_past_dropped_read(); join
      "request_loss_replay":        fork test_request_loss_replay(); join
      "unkind_host_timing":         fork test_unkind_host_timing(); join
      "ack_past_room_drop":         fork test_ack_past_room_drop(); join
      "atomic_replay_room_drop":    fork test_atomic_replay_room_drop(); join
      "read_replay_room_drop":      fork test_read_replay_room_drop(); join
      "rx_room_host_timing":        fork test_rx_room_host_timing(); join
      "rx_room_lost_answers":       fork test_rx_room_lost_answers(); join
      "rx_room_read_resend":        fork test_rx_room_read_resend(); join
      "atomic_answer_lost":         fork test_atomic_answer_lost(); join
      "atomic_answer_always_lost":  fork test_atomic_answer_always_lost(); join
      "imm_wire_order":             fork test_imm_wire_order(); join
      "reset_reuse_qp":             fork test_reset_reuse_qp(); join
      "flush_done_fetched":         fork test_flush_done_fetched(); join
      "recv_flush_cut_send":        fork test_recv_flush_cut_send(); join
      "post_after_reset":           fork test_post_after_reset(); join
      "window_wait_flush":          fork test_window_wait_flush(); join
      "window_hold_flush":          fork test_window_hold_flush(); join
      "credit_wait_flush":          fork test_credit_wait_flush(); join
      "held_flush_debt":            fork test_held_flush_debt(); join
      "held_flush_window":          fork test_held_flush_window(); join
      "held_flush_read_limit":      fork test_held_flush_read_limit(); join
      "held_flush_fence":           fork test_held_flush_fence(); join
      "held_flush_paced":           fork test_held_flush_paced(); join
      "held_flush_rnr":             fork test_held_flush_rnr(); join
      "held_flush_records":         fork test_held_flush_records(); join
      "held_flush_sqd":             fork test_held_flush_sqd(); join
      "error_after_refused_record": fork test_error_after_refused_record(); join
      "dereg_during_read_place":    fork test_dereg_during_read_place(); join
      "dup_read_patch_atomic":      fork test_dup_read_patch_atomic(); join
      "perf_nak_window":            fork test_perf_nak_window(); join
      default:                      found = 1'b0;
    endcase
  endtask
