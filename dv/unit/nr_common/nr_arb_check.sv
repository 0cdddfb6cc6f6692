// =============================================================================
// nr_arb_check.sv
// Random request check of both arbiters
// =============================================================================

module nr_arb_check #(
    parameter int unsigned Width  = 5,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Cycles = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1;

  logic                  rst_n;
  logic [     Width-1:0] request;
  logic                  advance;
  logic [     Width-1:0] rr_grant;
  logic [IndexWidth-1:0] rr_index;
  logic [     Width-1:0] prio_grant;
  logic [IndexWidth-1:0] prio_index;

  // ---------------------------------------------------------------------------
  // Devices under test
  // ---------------------------------------------------------------------------

  nr_rr_arb #(
      .Width(Width)
  ) u_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (rr_grant),
      .grant_index(rr_index)
  );

  nr_prio_arb #(
      .Width(Width)
  ) u_prio (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .grant      (prio_grant),
      .grant_index(prio_index)
  );

  // ---------------------------------------------------------------------------
  // Stimulus and reference pointer
  // ---------------------------------------------------------------------------

  longint unsigned             rng;
  int unsigned                 cycle;
  int unsigned                 last_served;
  int unsigned                 expected_rr;
  int unsigned                 expected_prio;
  int unsigned                 density;
  int unsigned                 taken;
  int unsigned                 candidate;
  logic            [Width-1:0] rr_expected;
  logic            [Width-1:0] prio_expected;

  function automatic int unsigned random32();
    return nr_unit_pkg::xorshift64(rng);
  endfunction

  task automatic fail(string what);
    nr_unit_pkg::count_error(errors, 10, $sformatf("%m"), cycle, what);
  endtask

  initial begin
    rng         = 64'h2545_f491_4f6c_dd1d ^ 64'(Seed);
    rng         = rng ^ (64'(nr_unit_pkg::plusarg_seed()) << 32);
    done        = 1'b0;
    errors      = 0;
    rst_n       = 1'b0;
    request     = '0;
    advance     = 1'b0;
    last_served = Width - 1;
    density     = 50;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle >= 2;
      if (cycle % 300 == 0) begin
        density = 5 + random32() % 96;
      end
      for (int i = 0; i < Width; i++) begin
        request[i] = random32() % 100 < density;
      end
      advance = rst_n && request != '0 && random32() % 4 != 0;
      #1;

      // Round robin serves the first request after the last one served
      expected_rr   = Width;
      expected_prio = Width;
      for (int step = 1; step <= Width; step++) begin
        candidate = (last_served + step) % Width;
        if (request[candidate] && expected_rr == Width) begin
          expected_rr = candidate;
        end
      end
      for (int i = Width - 1; i >= 0; i--) begin
        if (request[i]) begin
          expected_prio = i;
        end
      end

      rr_expected   = (expected_rr == Width) ? '0 : Width'(1) << expected_rr;
      prio_expected = (expected_prio == Width) ? '0 : Width'(1) << expected_prio;
      if (rr_grant != rr_expected || (rr_grant != '0 && rr_index != IndexWidth'(expected_rr))) begin
        fail($sformatf(
             "round robin granted %b (%0d) for %b, expected %0d",
             rr_grant,
             rr_index,
             request,
             expected_rr
             ));
      end
      if (prio_grant != prio_expected ||
          (prio_grant != '0 && prio_index != IndexWidth'(expected_prio))) begin
        fail($sformatf(
             "priority granted %b (%0d) for %b, expected %0d",
             prio_grant,
             prio_index,
             request,
             expected_prio
             ));
      end
      if (advance && expected_rr != Width) begin
        last_served = expected_rr;
        taken++;
      end
    end

    if (taken < Cycles / 10) begin
      fail($sformatf("weak run: %0d grants taken", taken));
    end
    $display("%m: %0d grants taken, %0d errors", taken, errors);
    done = 1'b1;
  end

endmodule
