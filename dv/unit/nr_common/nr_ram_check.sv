// =============================================================================
// nr_ram_check.sv
// Random access check of a RAM wrapper
// =============================================================================

module nr_ram_check #(
    parameter bit          DualPort = 1'b0,
    parameter int unsigned Depth    = 64,
    parameter int unsigned Width    = 32,
    parameter int unsigned Seed     = 1,
    parameter int unsigned Cycles   = 20000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned AddrWidth = $clog2(Depth);
  localparam int unsigned Recent = 16;

  logic                 rst_n;
  logic                 en;
  logic                 we;
  logic                 re;
  logic [AddrWidth-1:0] addr;
  logic [AddrWidth-1:0] waddr;
  logic [AddrWidth-1:0] raddr;
  logic [    Width-1:0] wdata;
  logic [    Width-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  if (DualPort) begin : g_1r1w
    nr_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );
  end else begin : g_sp
    nr_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Stimulus and reference array
  // ---------------------------------------------------------------------------

  longint unsigned rng;
  int unsigned     recent_written[Recent];

  function automatic int unsigned random32();
    return nr_unit_pkg::xorshift64(rng);
  endfunction

  function automatic logic [AddrWidth-1:0] pick_addr();
    if (random32() % 2 == 0) begin
      return AddrWidth'(recent_written[random32()%Recent]);
    end
    return AddrWidth'(random32() % Depth);
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index += 32) begin
      logic [31:0] chunk;
      chunk = random32();
      for (int unsigned offset = 0; offset < 32 && bit_index + offset < Width; offset++) begin
        word[bit_index+offset] = chunk[offset];
      end
    end
    return word;
  endfunction

  int unsigned                 cycle;
  logic        [    Width-1:0] model              [int unsigned];
  bit                          expect_valid;
  logic        [    Width-1:0] expected;
  int unsigned                 checked_reads;
  int unsigned                 held_checks;
  int unsigned                 held_after_write;
  int unsigned                 collisions;
  int unsigned                 reads_after_write;
  bit                          read_now;
  bit                          write_now;
  logic        [AddrWidth-1:0] read_addr;
  logic        [AddrWidth-1:0] write_addr;
  bit                          fresh_read;
  bit                          written_since_read;
  bit                          wrote_last;
  logic        [AddrWidth-1:0] last_write_addr;

  task automatic fail(string what);
    nr_unit_pkg::count_error(errors, 10, $sformatf("%m"), cycle, what);
  endtask

  initial begin
    rng                = 64'hd1b5_4a32_d192_ed03 ^ 64'(Seed);
    rng                = rng ^ (64'(nr_unit_pkg::plusarg_seed()) << 32);
    done               = 1'b0;
    errors             = 0;
    rst_n              = 1'b0;
    en                 = 1'b0;
    we                 = 1'b0;
    addr               = '0;
    re                 = 1'b0;
    raddr              = '0;
    waddr              = '0;
    wdata              = '0;
    expect_valid       = 1'b0;
    fresh_read         = 1'b0;
    written_since_read = 1'b0;
    wrote_last         = 1'b0;
    last_write_addr    = '0;
    for (int unsigned i = 0; i < Recent; i++) begin
      recent_written[i] = random32() % Depth;
    end

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = cycle >= 2;

      // Read data, held until the next read
      if (expect_valid && rdata != expected) begin
        fail($sformatf("rdata %h, expected %h (%s)", rdata, expected, fresh_read ? "read" : "held"
             ));
      end
      if (expect_valid) begin
        if (fresh_read) begin
          checked_reads++;
        end else begin
          held_checks++;
          if (written_since_read) begin
            held_after_write++;
          end
        end
      end
      fresh_read = 1'b0;

      // Next access
      read_now   = rst_n && random32() % 3 != 0;
      write_now  = rst_n && random32() % 2 == 0;
      read_addr  = pick_addr();
      write_addr = pick_addr();
      wdata      = random_word();
      if (DualPort) begin
        re    = read_now;
        we    = write_now;
        raddr = read_addr;
        waddr = write_addr;
      end else begin
        read_now = read_now && !write_now;
        en       = read_now || write_now;
        we       = write_now;
        addr     = write_now ? write_addr : read_addr;
      end

      // Expected data at the coming edge. Read data holds until the next
      // read, across writes, and a read of the word written in the same
      // cycle returns the old word.
      if (read_now) begin
        fresh_read         = 1'b1;
        written_since_read = 1'b0;
        expect_valid       = model.exists(int'(read_addr));
        if (expect_valid) begin
          expected = model[int'(read_addr)];
        end
        if (expect_valid && write_now && write_addr == read_addr) begin
          collisions++;
        end
        if (wrote_last && last_write_addr == read_addr) begin
          reads_after_write++;
        end
      end
      wrote_last      = write_now;
      last_write_addr = write_addr;
      if (write_now) begin
        written_since_read = 1'b1;
        model[int'(write_addr)] = wdata;
        recent_written[random32()%Recent] = int'(write_addr);
      end
    end

    if (checked_reads < Cycles / 10 || held_checks < Cycles / 50 ||
        held_after_write < Cycles / 100 ||
        (DualPort && (collisions < Cycles / 1000 || reads_after_write < Cycles / 1000))) begin
      fail($sformatf(
           "weak run: %0d reads, %0d held (%0d after a write), %0d and %0d reads at a write",
           checked_reads,
           held_checks,
           held_after_write,
           collisions,
           reads_after_write
           ));
    end
    $display("%m: %0d reads and %0d held cycles checked (%0d after a write), %0d errors",
             checked_reads, held_checks, held_after_write, errors);
    if (DualPort) begin
      $display("%m: %0d reads of the word written in the same cycle, %0d in the cycle before",
               collisions, reads_after_write);
    end
    done = 1'b1;
  end

endmodule
