// =============================================================================
// nr_common_tb.sv
// Testbench for the common blocks
// =============================================================================

module nr_common_tb;

  localparam int unsigned Checks = 21;

  logic                     clk;
  logic        [Checks-1:0] done;
  int unsigned              errors[Checks];
  int unsigned              total;

  nr_unit_clock #(
      .Bench  ("nr_common_tb"),
      .Timeout(10_000_000)
  ) u_clock (
      .clk(clk)
  );

  // ---------------------------------------------------------------------------
  // FIFO and skid buffer
  // ---------------------------------------------------------------------------

  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(1),
      .Seed(11)
  ) u_fifo_1 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(2),
      .Seed(12)
  ) u_fifo_2 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(3),
      .Seed(13)
  ) u_fifo_3 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(4),
      .Seed(14)
  ) u_fifo_4 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(5),
      .Seed(15)
  ) u_fifo_5 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(16),
      .Seed(16)
  ) u_fifo_16 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  nr_buffer_check #(
      .UseSkid(1'b0),
      .Depth(64),
      .Seed(17)
  ) u_fifo_64 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  nr_buffer_check #(
      .UseSkid(1'b1),
      .Depth(2),
      .Seed(18)
  ) u_skid_a (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );
  nr_buffer_check #(
      .UseSkid(1'b1),
      .Depth(2),
      .Seed(19)
  ) u_skid_b (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8])
  );

  // ---------------------------------------------------------------------------
  // RAM wrappers
  // ---------------------------------------------------------------------------

  nr_ram_check #(
      .DualPort(1'b0),
      .Depth(64),
      .Width(32),
      .Seed(21)
  ) u_sp_64x32 (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9])
  );
  nr_ram_check #(
      .DualPort(1'b0),
      .Depth(100),
      .Width(41),
      .Seed(22)
  ) u_sp_100x41 (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10])
  );
  nr_ram_check #(
      .DualPort(1'b0),
      .Depth(300),
      .Width(70),
      .Seed(23)
  ) u_sp_300x70 (
      .clk(clk),
      .done(done[11]),
      .errors(errors[11])
  );
  nr_ram_check #(
      .DualPort(1'b0),
      .Depth(4096),
      .Width(200),
      .Seed(24)
  ) u_sp_4096x200 (
      .clk(clk),
      .done(done[12]),
      .errors(errors[12])
  );
  nr_ram_check #(
      .DualPort(1'b0),
      .Depth(512),
      .Width(1024),
      .Seed(25)
  ) u_sp_512x1024 (
      .clk(clk),
      .done(done[13]),
      .errors(errors[13])
  );
  nr_ram_check #(
      .DualPort(1'b1),
      .Depth(64),
      .Width(32),
      .Seed(26)
  ) u_1r1w_64x32 (
      .clk(clk),
      .done(done[14]),
      .errors(errors[14])
  );
  nr_ram_check #(
      .DualPort(1'b1),
      .Depth(100),
      .Width(41),
      .Seed(27)
  ) u_1r1w_100x41 (
      .clk(clk),
      .done(done[15]),
      .errors(errors[15])
  );
  nr_ram_check #(
      .DualPort(1'b1),
      .Depth(300),
      .Width(70),
      .Seed(28)
  ) u_1r1w_300x70 (
      .clk(clk),
      .done(done[16]),
      .errors(errors[16])
  );

  // ---------------------------------------------------------------------------
  // Arbiters
  // ---------------------------------------------------------------------------

  nr_arb_check #(
      .Width(1),
      .Seed (31)
  ) u_arb_1 (
      .clk(clk),
      .done(done[17]),
      .errors(errors[17])
  );
  nr_arb_check #(
      .Width(5),
      .Seed (32)
  ) u_arb_5 (
      .clk(clk),
      .done(done[18]),
      .errors(errors[18])
  );
  nr_arb_check #(
      .Width(16),
      .Seed (33)
  ) u_arb_16 (
      .clk(clk),
      .done(done[19]),
      .errors(errors[19])
  );

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------

  logic        sync_in;
  logic        sync_out;
  int unsigned sync_releases;

  nr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (sync_in),
      .rst_n_out(sync_out)
  );

  // Release between edges, then expect the output high after the second edge
  initial begin
    errors[20]    = 0;
    done[20]      = 1'b0;
    sync_in       = 1'b0;
    sync_releases = 0;
    for (int round = 0; round < 50; round++) begin
      repeat (1 + round % 4) @(posedge clk);
      #1;
      if (sync_out !== 1'b0) errors[20]++;
      if (round % 2 == 0) #2;
      else #6;
      sync_in = 1'b1;
      @(posedge clk);
      #1;
      if (sync_out !== 1'b0) errors[20]++;
      @(posedge clk);
      #1;
      if (sync_out !== 1'b1) errors[20]++;
      repeat (round % 5) @(posedge clk);
      if (round % 3 == 0) #1;
      else #7;
      sync_in = 1'b0;
      #0.5;
      if (sync_out !== 1'b0) errors[20]++;
      sync_releases++;
    end
    $display("%m: %0d reset releases checked, %0d errors", sync_releases, errors[20]);
    done[20] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------

  initial begin
    wait (done == '1);
    total = 0;
    for (int i = 0; i < Checks; i++) begin
      total += errors[i];
    end
`ifdef NR_ASAP7
    $display("RAM build: ASAP7 macro models");
`else
    $display("RAM build: behavioural arrays");
`endif
    nr_unit_pkg::finish("nr_common_tb", total);
  end

endmodule
