// =============================================================================
// nr_buffer_check.sv
// Random traffic check of nr_fifo or nr_skid
// =============================================================================

module nr_buffer_check #(
    parameter bit          UseSkid = 1'b0,
    parameter int unsigned Depth   = 4,
    parameter int unsigned Seed    = 1,
    parameter int unsigned Cycles  = 100000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned Capacity = UseSkid ? 2 : Depth;

  typedef struct packed {
    logic [15:0] serial;
    logic [6:0]  tag;
  } item_t;

  logic                          rst_n;
  logic                          push_valid;
  logic                          push_ready;
  item_t                         push_data;
  logic                          pop_valid;
  logic                          pop_ready;
  item_t                         pop_data;
  logic  [$clog2(Depth + 1)-1:0] count;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  if (UseSkid) begin : g_skid
    nr_skid #(
        .T(item_t)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push_valid),
        .in_ready (push_ready),
        .in_data  (push_data),
        .out_valid(pop_valid),
        .out_ready(pop_ready),
        .out_data (pop_data)
    );
    assign count = '0;
  end else begin : g_fifo
    nr_fifo #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (pop_valid),
        .pop_ready (pop_ready),
        .pop_data  (pop_data),
        .count     (count)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus and reference queue
  // ---------------------------------------------------------------------------

  longint unsigned rng;

  function automatic int unsigned random_below(int unsigned limit);
    return nr_unit_pkg::xorshift64(rng) % limit;
  endfunction


  item_t              model              [$];
  int unsigned        cycle;
  int unsigned        push_percent;
  int unsigned        pop_percent;
  int unsigned        reset_left;
  bit                 rst_n_at_edge;
  int unsigned        pushes;
  int unsigned        pops;
  int unsigned        full_stalls;
  int unsigned        empty_stalls;
  int unsigned        resets;
  int unsigned        first_cycle_pushes;
  logic        [15:0] serial;
  bit                 offer_pending;

  task automatic fail(string what);
    nr_unit_pkg::count_error(errors, 10, $sformatf("%m"), cycle, what);
  endtask

  initial begin
    rng           = 64'h9e37_79b9_7f4a_7c15 ^ 64'(Seed);
    rng           = rng ^ (64'(nr_unit_pkg::plusarg_seed()) << 32);
    offer_pending = 1'b0;
    done          = 1'b0;
    errors        = 0;
    rst_n         = 1'b0;
    push_valid    = 1'b0;
    push_data     = '0;
    pop_ready     = 1'b0;
    serial        = '0;
    reset_left    = 3;
    rst_n_at_edge = 1'b0;
    push_percent  = 50;
    pop_percent   = 50;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // Outputs against the queue
      if (!rst_n) begin
        if (push_ready || pop_valid) begin
          fail("transfer offered while in reset");
        end
      end else if (rst_n_at_edge) begin
        if (push_ready != (model.size() < Capacity)) begin
          fail($sformatf("push_ready %0d with %0d held", push_ready, model.size()));
        end
        if (pop_valid != (model.size() != 0)) begin
          fail($sformatf("pop_valid %0d with %0d held", pop_valid, model.size()));
        end
        if (!UseSkid && 32'(count) != model.size()) begin
          fail($sformatf("count %0d with %0d held", count, model.size()));
        end
        if (pop_valid && model.size() != 0 && pop_data != model[0]) begin
          fail($sformatf("pop_data %h, expected %h", pop_data, model[0]));
        end
      end

      // Traffic mix
      if (cycle % 400 == 0) begin
        push_percent = (random_below(4) == 0) ? 100 : 10 + random_below(91);
        pop_percent  = (random_below(4) == 0) ? 100 : 10 + random_below(91);
      end

      // Reset in mid-traffic, then push in the first cycle after it ends
      if (reset_left == 0 && random_below(2500) == 0) begin
        reset_left = 2 + random_below(4);
        resets++;
      end
      if (reset_left > 1) begin
        rst_n         = 1'b0;
        push_valid    = 1'b0;
        pop_ready     = random_below(2) == 0;
        offer_pending = 1'b0;
        model.delete();
      end else if (reset_left == 1) begin
        rst_n         = 1'b1;
        push_valid    = 1'b1;
        push_data     = '{serial: serial, tag: 7'(random_below(128))};
        pop_ready     = random_below(2) == 0;
        offer_pending = 1'b1;
        serial++;
        first_cycle_pushes++;
      end
      if (reset_left != 0) begin
        reset_left--;
        rst_n_at_edge = rst_n;
        continue;
      end
      rst_n_at_edge = 1'b1;

      // Hold an offer until it is taken
      if (!offer_pending) begin
        push_valid = random_below(100) < push_percent;
        if (push_valid) begin
          push_data = '{serial: serial, tag: 7'(random_below(128))};
          serial++;
        end
      end
      pop_ready = random_below(100) < pop_percent;

      // Transfers at the coming edge
      if (push_valid && !push_ready && model.size() == Capacity) begin
        full_stalls++;
      end
      if (pop_ready && !pop_valid && model.size() == 0) begin
        empty_stalls++;
      end
      if (pop_valid && pop_ready && model.size() != 0) begin
        void'(model.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        model.push_back(push_data);
        pushes++;
      end
      offer_pending = push_valid && !push_ready;
    end

    // Coverage of the cases that matter
    if (full_stalls < 10 || empty_stalls < 10 || resets < 3 || pops < Cycles / 10) begin
      fail($sformatf(
           "weak run: %0d full stalls, %0d empty stalls, %0d resets, %0d pops",
           full_stalls,
           empty_stalls,
           resets,
           pops
           ));
    end
    $display("%m: %0d pushes, %0d pops, %0d full stalls, %0d empty stalls, %0d resets, %0d errors",
             pushes, pops, full_stalls, empty_stalls, resets, errors);
    $display("%m: %0d pushes offered in the first cycle after reset", first_cycle_pushes);
    done = 1'b1;
  end

endmodule
