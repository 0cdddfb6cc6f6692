// =============================================================================
// nr_unit_pkg.sv
// Seeds, generators, error count and result of unit testbenches
// =============================================================================

package nr_unit_pkg;

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------

  function automatic int unsigned plusarg_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    return seed;
  endfunction

  // ---------------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------------

  // The state of each generator is kept by its caller, so that every check
  // draws its own sequence from its own seed
  function automatic int unsigned xorshift32(ref int unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 17);
    state = state ^ (state << 5);
    return state;
  endfunction

  function automatic int unsigned xorshift64(ref longint unsigned state);
    state = state ^ (state << 13);
    state = state ^ (state >> 7);
    state = state ^ (state << 17);
    return state[47:16];
  endfunction

  function automatic int unsigned lcg(ref int unsigned state);
    state = state * 1103515245 + 12345;
    return state >> 8;
  endfunction

  // Draw from the process generator seeded by $urandom(seed)
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Errors and result
  // ---------------------------------------------------------------------------

  // Counts an error and prints the first ones up to limit
  function automatic void count_error(ref int unsigned errors, input int unsigned limit,
                                      input string check, input longint unsigned cycle,
                                      input string message);
    errors++;
    if (errors <= limit) begin
      if (check == "") $display("ERROR at cycle %0d: %s", cycle, message);
      else $display("ERROR %s at cycle %0d: %s", check, cycle, message);
    end
  endfunction

  // The suite and mutant runners read the RESULT line
  function automatic void finish(string bench, int unsigned errors);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL %0d errors", errors);
      $fatal(1, "%s failed with %0d errors", bench, errors);
    end
  endfunction

endpackage
