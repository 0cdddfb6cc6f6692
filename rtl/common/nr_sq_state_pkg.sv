// =============================================================================
// nr_sq_state_pkg.sv
// Send-queue meaning of QP states in slice ops
// =============================================================================

package nr_sq_state_pkg;
  import nr_pkg::*;

  // A slice op that moves the QP to a new state
  function automatic logic sets_state(nr_slice_op_e op, logic set_state);
    return op == SLICE_MODIFY && set_state;
  endfunction

  // Grants start new messages only in RTS
  function automatic logic sq_runs(logic [2:0] state);
    return state == QPS_RTS;
  endfunction

  // SQ Error and Error read the rest of the queue in flush mode
  function automatic logic sq_flushes(logic [2:0] state);
    return state == QPS_SQE || state == QPS_ERR;
  endfunction

  // A move to any state but RTS or SQD drops the work in flight and ends
  // the grant
  function automatic logic sq_drops_work(logic [2:0] state);
    return state != QPS_RTS && state != QPS_SQD;
  endfunction

  // Reset clears the fetch and producer indices
  function automatic logic sq_resets(logic [2:0] state);
    return state == QPS_RESET;
  endfunction

endpackage
