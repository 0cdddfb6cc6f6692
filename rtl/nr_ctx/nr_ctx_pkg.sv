// =============================================================================
// nr_ctx_pkg.sv
// Helper functions shared by the context cache modules
// =============================================================================

package nr_ctx_pkg;

  // Widest vector that ctx_lowest searches (miss entries or ways)
  localparam int unsigned CTX_LOWEST_W = 32;

  // Bit of the pair (low, high) in the LRU age matrix of a set with the
  // given number of ways. The bit is set when way low is the older of the two.
  function automatic int unsigned ctx_age_index(int unsigned ways, int unsigned low,
                                                int unsigned high);
    return low * ways - ((low * (low + 1)) >> 1) + (high - low - 1);
  endfunction

  // Index of the lowest set bit, or 0 when none is set
  function automatic int unsigned ctx_lowest(logic [CTX_LOWEST_W-1:0] bits);
    int unsigned result;
    result = 0;
    for (int index = CTX_LOWEST_W - 1; index >= 0; index--) begin
      if (bits[index]) begin
        result = index;
      end
    end
    return result;
  endfunction

  // Lookup kinds in the pipeline
  typedef enum logic [2:0] {
    KIND_RX,
    KIND_RQ_DB,
    KIND_DB,
    KIND_CMD,
    KIND_LOAD,
    KIND_ABORT
  } kind_e;

  // Output queue on which a lookup holds a reserved place
  typedef enum logic [1:0] {
    LANE_NONE,
    LANE_REQ,
    LANE_RSP,
    LANE_DB
  } lane_e;

  // RC request opcodes go to nr_rsp, RC response opcodes to nr_rtx
  function automatic logic ctx_is_request(logic [7:0] opcode);
    return (opcode <= 8'h0c) || (opcode == 8'h13) || (opcode == 8'h14) ||
        (opcode == 8'h16) || (opcode == 8'h17);
  endfunction

  function automatic logic ctx_is_response(logic [7:0] opcode);
    return (opcode >= 8'h0d) && (opcode <= 8'h12);
  endfunction

endpackage
