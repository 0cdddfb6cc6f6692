// =============================================================================
// nr_tb_axi_mem.sv
// Host memory model, AXI4 slave with AXI5 atomics
// =============================================================================

module nr_tb_axi_mem #(
    parameter string Name = "mem"
) (
    input logic clk,
    input logic rst_n,

    input  logic [  5:0] s_axi_awid,
    input  logic [ 63:0] s_axi_awaddr,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic [  5:0] s_axi_awatop,
    input  logic         s_axi_awvalid,
    output logic         s_axi_awready,
    input  logic [511:0] s_axi_wdata,
    input  logic [ 63:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    output logic [  5:0] s_axi_bid,
    output logic [  1:0] s_axi_bresp,
    output logic         s_axi_bvalid,
    input  logic         s_axi_bready,
    input  logic [  5:0] s_axi_arid,
    input  logic [ 63:0] s_axi_araddr,
    input  logic [  7:0] s_axi_arlen,
    input  logic [  2:0] s_axi_arsize,
    input  logic [  1:0] s_axi_arburst,
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    output logic [  5:0] s_axi_rid,
    output logic [511:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready
);

  import nr_tb_pkg::*;

  // Model state (queues, counters, backlogs) is updated with blocking
  // assignments inside the clocked processes. Only port outputs use <=.
  /* verilator lint_off BLKSEQ */

  localparam longint unsigned LineBytes = 64;
  localparam int unsigned Lanes = 64;
  localparam int unsigned WriteQueueBeats = 1024;
  localparam logic [5:0] AtopNone = 6'b000000;
  localparam logic [5:0] AtopCompare = 6'b110001;
  localparam logic [5:0] AtopLoadAdd = 6'b100000;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // ---------------------------------------------------------------------------
  // Settings and statistics
  // ---------------------------------------------------------------------------

  int unsigned     read_latency;
  int unsigned     read_jitter;
  int unsigned     write_latency;
  int unsigned     write_jitter;
  int unsigned     pass_per_mille;
  bit              reorder;
  bit              poison;
  int unsigned     aw_stall_per_mille;
  int unsigned     w_stall_per_mille;
  int unsigned     ar_stall_per_mille;
  int unsigned     b_gap_per_mille;
  int unsigned     r_gap_per_mille;
  int unsigned     max_reads;
  int unsigned     max_writes;
  bit              hold_aw;
  bit              interleave;
  int unsigned     r_hold_cycles;
  int unsigned     b_hold_cycles;
  int unsigned     hold_period;

  longint unsigned cycle;
  longint unsigned read_count;
  longint unsigned write_count;
  longint unsigned atomic_count;
  longint unsigned passed_count;
  longint unsigned reordered_count;
  longint unsigned read_beat_count;
  longint unsigned write_beat_count;

  nr_tb_random     rng;

  initial begin
    rng = new(Name);
    set_latency(int'(plusarg_int("mem_read_latency", 480)), int'(plusarg_int(
                "mem_write_latency", 100)));
    set_jitter(int'(plusarg_int("mem_read_jitter", 0)), int'(plusarg_int("mem_write_jitter", 0)));
    pass_per_mille = int'(plusarg_int("mem_pass_per_mille", 250));
    reorder        = plusarg_int("mem_reorder", 1) != 0;
    poison         = plusarg_int("mem_poison", 1) != 0;
    max_reads      = int'(plusarg_int("mem_max_reads", 1024));
    max_writes     = int'(plusarg_int("mem_max_writes", 256));
    hold_aw        = 1'b0;
    set_stall_per_mille(int'(plusarg_int("mem_stall_per_mille", 0)));
    if (plusarg_int("mem_request_stall_per_mille", 0) != 0) begin
      set_request_stall_per_mille(int'(plusarg_int("mem_request_stall_per_mille", 0)));
    end
    interleave = plusarg_int("mem_interleave", 0) != 0;
    set_holds(int'(plusarg_int("mem_r_hold_cycles", 0)), int'(plusarg_int("mem_b_hold_cycles", 0)),
              int'(plusarg_int("mem_hold_period", 0)));
  end

  function automatic void set_latency(int unsigned read_cycles, int unsigned write_cycles);
    read_latency  = read_cycles < 1 ? 1 : read_cycles;
    write_latency = write_cycles < 1 ? 1 : write_cycles;
  endfunction

  function automatic void set_jitter(int unsigned read_cycles, int unsigned write_cycles);
    read_jitter  = read_cycles;
    write_jitter = write_cycles;
  endfunction

  function automatic void set_pass_per_mille(int unsigned per_mille);
    pass_per_mille = per_mille;
  endfunction

  function automatic void set_reorder(bit enable);
    reorder = enable;
  endfunction

  // A test can keep the write address channel closed
  function automatic void hold_write_address(bit hold);
    hold_aw = hold;
  endfunction

  function automatic void set_stall_per_mille(int unsigned per_mille);
    aw_stall_per_mille = per_mille;
    w_stall_per_mille  = per_mille;
    ar_stall_per_mille = per_mille;
    b_gap_per_mille    = per_mille;
    r_gap_per_mille    = per_mille;
  endfunction

  // AR, AW and W only, with the response channels left as they are
  function automatic void set_request_stall_per_mille(int unsigned per_mille);
    aw_stall_per_mille = per_mille;
    w_stall_per_mille  = per_mille;
    ar_stall_per_mille = per_mille;
  endfunction

  // Read data between bursts of different IDs may interleave beat by beat
  function automatic void set_interleave(bit enable);
    interleave = enable;
  endfunction

  // R and B stay idle for the first r_cycles and b_cycles of every period
  function automatic void set_holds(int unsigned r_cycles, int unsigned b_cycles,
                                    int unsigned period);
    r_hold_cycles = r_cycles;
    b_hold_cycles = b_cycles;
    hold_period   = period;
  endfunction

  function automatic bit held(int unsigned cycles);
    return hold_period != 0 && cycle % 64'(hold_period) < 64'(cycles);
  endfunction

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------

  // A fault answers every read beat or write beat that touches bytes of
  // [first, last] with SLVERR or DECERR, up to a number of times (0 for no
  // limit). A write beat that meets a fault leaves memory as it was, and its
  // burst gets the error response.
  class fault_range;
    longint unsigned first;
    longint unsigned last;
    bit              reads;
    bit              writes;
    logic      [1:0] resp;
    int unsigned     limit;
    int unsigned     hits;
  endclass

  fault_range      faults          [$];
  longint unsigned read_error_count;
  longint unsigned write_error_count;

  function automatic int add_fault(longint unsigned addr, longint unsigned length, bit reads,
                                   bit writes, bit decerr = 1'b0, int unsigned limit = 0);
    fault_range fault;
    fault        = new;
    fault.first  = addr;
    fault.last   = addr + length - 1;
    fault.reads  = reads;
    fault.writes = writes;
    fault.resp   = decerr ? RespDecerr : RespSlverr;
    fault.limit  = limit;
    fault.hits   = 0;
    faults.push_back(fault);
    return faults.size() - 1;
  endfunction

  function automatic int unsigned fault_hits(int index);
    if (index < 0 || index >= faults.size()) return 0;
    return faults[index].hits;
  endfunction

  function automatic void clear_faults();
    faults.delete();
  endfunction

  // Response for an access to [first, last], counting the hit
  function automatic logic [1:0] fault_resp(longint unsigned first, longint unsigned last,
                                            bit write);
    foreach (faults[i]) begin
      if (write ? !faults[i].writes : !faults[i].reads) continue;
      if (faults[i].limit != 0 && faults[i].hits >= faults[i].limit) continue;
      if (first > faults[i].last || last < faults[i].first) continue;
      faults[i].hits++;
      if (write) write_error_count++;
      else read_error_count++;
      return faults[i].resp;
    end
    return RespOkay;
  endfunction

  // ---------------------------------------------------------------------------
  // Storage and backdoor
  // ---------------------------------------------------------------------------

  logic [511:0] lines[longint unsigned];

  function automatic byte unsigned peek(longint unsigned addr);
    if (!lines.exists(addr / LineBytes)) return 8'h00;
    return lines[addr/LineBytes][9'(addr%LineBytes)*8+:8];
  endfunction

  function automatic void poke(longint unsigned addr, byte unsigned value);
    if (!lines.exists(addr / LineBytes)) lines[addr/LineBytes] = '0;
    lines[addr/LineBytes][9'(addr%LineBytes)*8+:8] = value;
  endfunction

  // Backdoor accesses touch each line once
  function automatic void write_bytes(longint unsigned addr, nr_tb_bytes_t data);
    longint unsigned line;
    logic    [511:0] value;
    int unsigned     lane;
    int unsigned     index;
    index = 0;
    while (index < data.size()) begin
      line  = (addr + 64'(index)) / LineBytes;
      lane  = int'((addr + 64'(index)) % LineBytes);
      value = lines.exists(line) ? lines[line] : '0;
      while (lane < LineBytes && index < data.size()) begin
        value[lane*8+:8] = data[index];
        lane++;
        index++;
      end
      lines[line] = value;
    end
  endfunction

  function automatic nr_tb_bytes_t read_bytes(longint unsigned addr, int unsigned length);
    nr_tb_bytes_t    data;
    longint unsigned line;
    logic    [511:0] value;
    int unsigned     lane;
    while (data.size() < length) begin
      line  = (addr + 64'(data.size())) / LineBytes;
      lane  = int'((addr + 64'(data.size())) % LineBytes);
      value = lines.exists(line) ? lines[line] : '0;
      while (lane < LineBytes && data.size() < length) begin
        data.push_back(value[lane*8+:8]);
        lane++;
      end
    end
    return data;
  endfunction

  function automatic void write64(longint unsigned addr, longint unsigned value);
    longint unsigned line;
    logic    [511:0] current;
    int unsigned     lane;
    if (addr % 8 != 0) begin
      for (int i = 0; i < 8; i++) poke(addr + longint'(i), value[i*8+:8]);
      return;
    end
    line = addr / LineBytes;
    lane = int'(addr % LineBytes);
    current = lines.exists(line) ? lines[line] : '0;
    current[lane*8+:64] = value;
    lines[line] = current;
  endfunction

  function automatic longint unsigned read64(longint unsigned addr);
    longint unsigned value;
    longint unsigned line;
    logic    [511:0] current;
    if (addr % 8 != 0) begin
      for (int i = 0; i < 8; i++) value[i*8+:8] = peek(addr + longint'(i));
      return value;
    end
    line = addr / LineBytes;
    if (!lines.exists(line)) return 64'h0;
    current = lines[line];
    return current[int'(addr%LineBytes)*8+:64];
  endfunction

  function automatic void clear();
    lines.delete();
  endfunction

  // Sixteen bytes a row, address first, bytes in address order.
  function automatic void dump(longint unsigned addr, int unsigned length, string path);
    int    fd;
    string row;
    fd = path == "" ? 1 : $fopen(path, "w");
    if (fd == 0) fail($sformatf("%s: cannot open %s", Name, path));
    for (longint unsigned base = addr; base < addr + 64'(length); base += 16) begin
      row = $sformatf("%016x ", base);
      for (longint unsigned i = base; i < base + 16 && i < addr + 64'(length); i++) begin
        row = {row, $sformatf(" %02x", peek(i))};
      end
      $fdisplay(fd, "%s", row);
    end
    if (path != "") $fclose(fd);
  endfunction

  // One row per line ever written: line address, then 64 bytes in address order.
  function automatic void dump_image(string path);
    int    fd;
    string row;
    fd = $fopen(path, "w");
    if (fd == 0) fail($sformatf("%s: cannot open %s", Name, path));
    foreach (lines[index]) begin
      row = $sformatf("%016x ", index * LineBytes);
      for (int i = 0; i < Lanes; i++) row = {row, $sformatf("%02x", lines[index][i*8+:8])};
      $fdisplay(fd, "%s", row);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction records
  // ---------------------------------------------------------------------------

  // Class members are used through handles, which lint does not follow.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */
  class write_request;
    logic [ 5:0] id;
    logic [63:0] addr;
    logic [ 7:0] len;
    logic [ 2:0] size;
    logic [ 5:0] atop;
  endclass

  class read_response;
    logic            [  5:0] id;
    logic            [511:0] beats[$];
    logic            [  1:0] resps[$];
    longint unsigned         due;
    int unsigned             sent;
  endclass

  // A write stays here from the moment its data is applied until its B
  // response is accepted. It keeps the line contents it replaced, with a
  // mask of the bytes it wrote, for reads that pass it.
  class write_record;
    logic            [  5:0] id;
    logic            [  1:0] resp;
    longint unsigned         due;
    longint unsigned         first_line;
    longint unsigned         last_line;
    logic            [511:0] old_data[longint unsigned];
    logic            [ 63:0] old_mask[longint unsigned];
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */

  write_request         aw_queue      [$];
  logic         [511:0] w_data_queue  [$];
  logic         [ 63:0] w_strb_queue  [$];
  bit                   w_last_queue  [$];
  read_response         read_queue    [$];
  write_record          write_queue   [$];
  read_response         read_current;
  int unsigned          read_beat;
  write_record          write_current;

  // ---------------------------------------------------------------------------
  // Burst arithmetic
  // ---------------------------------------------------------------------------

  function automatic longint unsigned beat_address(logic [63:0] addr, logic [2:0] size, int beat);
    longint unsigned bytes;
    bytes = longint'(1) << size;
    if (beat == 0) return addr;
    return (addr & ~(bytes - 1)) + longint'(beat) * bytes;
  endfunction

  // Lanes [first, last] of the 64-byte bus that carry bytes in this beat
  function automatic void beat_lanes(longint unsigned addr, logic [2:0] size, output int first,
                                     output int last);
    longint unsigned bytes;
    bytes = longint'(1) << size;
    first = int'(addr % LineBytes);
    last  = int'(((addr & ~(bytes - 1)) + bytes - 1) % LineBytes);
  endfunction

  function automatic bit crosses_4k(logic [63:0] addr, logic [7:0] len, logic [2:0] size);
    longint unsigned bytes;
    longint unsigned last_byte;
    bytes     = longint'(1) << size;
    last_byte = (addr & ~(bytes - 1)) + (longint'(len) + 1) * bytes - 1;
    return (last_byte >> 12) != (addr >> 12);
  endfunction

  function automatic logic [63:0] lane_range(int first, int last);
    logic [63:0] mask;
    mask = '0;
    for (int lane = first; lane <= last; lane++) mask[lane] = 1'b1;
    return mask;
  endfunction

  function automatic logic [511:0] byte_bits(logic [63:0] mask);
    logic [511:0] bits;
    for (int lane = 0; lane < Lanes; lane++) bits[lane*8+:8] = {8{mask[lane]}};
    return bits;
  endfunction

  function automatic int lowest_lane(logic [63:0] mask);
    for (int lane = 0; lane < Lanes; lane++) if (mask[lane]) return lane;
    return 0;
  endfunction

  function automatic int highest_lane(logic [63:0] mask);
    for (int lane = Lanes - 1; lane >= 0; lane--) if (mask[lane]) return lane;
    return 0;
  endfunction

  function automatic logic [511:0] poison_fill();
    logic [511:0] data;
    for (int i = 0; i < 8; i++) data[i*64+:64] = poison ? rng.next() : 64'h0;
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  // Reads see memory as it is when the AR is accepted. A write whose B has
  // not been accepted yet may be passed. With probability pass_per_mille the
  // read takes the bytes from before the newest k overlapping writes, with k
  // chosen at random.
  function automatic void accept_read(logic [5:0] id, logic [63:0] addr, logic [7:0] len,
                                      logic [2:0] size);
    read_response            response;
    write_record             overlapping[$];
    write_record             record;
    longint unsigned         first_line;
    longint unsigned         last_line;
    longint unsigned         beat_addr;
    longint unsigned         line;
    int                      first;
    int                      last;
    int                      passed;
    logic            [511:0] current;
    logic            [511:0] data;
    logic            [511:0] bits;

    first_line = addr / LineBytes;
    last_line  = beat_address(addr, size, int'(len)) / LineBytes;
    foreach (write_queue[i]) begin
      if (write_queue[i].first_line <= last_line && write_queue[i].last_line >= first_line) begin
        overlapping.push_back(write_queue[i]);
      end
    end
    passed = 0;
    if (overlapping.size() != 0 && rng.chance(pass_per_mille)) begin
      passed = int'(rng.range(1, overlapping.size()));
      passed_count++;
    end

    response     = new;
    response.id  = id;
    response.due = cycle + 64'(read_latency) - 1 + 64'(rng.below(read_jitter + 1));
    for (int beat = 0; beat <= int'(len); beat++) begin
      beat_addr = beat_address(addr, size, beat);
      line      = beat_addr / LineBytes;
      current   = lines.exists(line) ? lines[line] : '0;
      for (int k = overlapping.size() - 1; k >= overlapping.size() - passed; k--) begin
        record = overlapping[k];
        if (record.old_mask.exists(line)) begin
          bits    = byte_bits(record.old_mask[line]);
          current = (current & ~bits) | (record.old_data[line] & bits);
        end
      end
      beat_lanes(beat_addr, size, first, last);
      bits = byte_bits(lane_range(first, last));
      data = (poison_fill() & ~bits) | (current & bits);
      response.beats.push_back(data);
      response.resps.push_back(fault_resp(line * LineBytes + 64'(first),
                                          line * LineBytes + 64'(last), 1'b0));
    end
    read_queue.push_back(response);
    read_count++;
  endfunction

  // Oldest due response of each ID is eligible, and one of them is taken at
  // random, so bursts of different IDs overtake each other but never mix.
  function automatic read_response pick_read();
    int                  eligible [$];
    logic         [63:0] seen;
    int                  choice;
    read_response        response;
    seen = '0;
    foreach (read_queue[i]) begin
      if (!seen[read_queue[i].id] && read_queue[i].due <= cycle) eligible.push_back(i);
      seen[read_queue[i].id] = 1'b1;
    end
    if (eligible.size() == 0) return null;
    choice = reorder ? eligible[rng.below(eligible.size())] : eligible[0];
    if (choice != 0) reordered_count++;
    response = read_queue[choice];
    read_queue.delete(choice);
    return response;
  endfunction

  // ---------------------------------------------------------------------------
  // Writes and atomics
  // ---------------------------------------------------------------------------

  function automatic void record_write(write_record record, longint unsigned line,
                                       logic [511:0] data, logic [63:0] mask);
    logic [511:0] current;
    logic [511:0] bits;
    current = lines.exists(line) ? lines[line] : '0;
    if (!record.old_mask.exists(line)) begin
      record.old_mask[line] = '0;
      record.old_data[line] = '0;
    end
    bits = byte_bits(mask & ~record.old_mask[line]);
    record.old_data[line] = (record.old_data[line] & ~bits) | (current & bits);
    record.old_mask[line] |= mask;
    if (line < record.first_line) record.first_line = line;
    if (line > record.last_line) record.last_line = line;
    bits = byte_bits(mask);
    lines[line] = (current & ~bits) | (data & bits);
  endfunction

  function automatic write_record new_record(logic [5:0] id);
    write_record record;
    record            = new;
    record.id         = id;
    record.due        = cycle + 64'(write_latency) - 1 + 64'(rng.below(write_jitter + 1));
    record.first_line = '1;
    record.last_line  = '0;
    record.resp       = RespOkay;
    return record;
  endfunction

  function automatic void check_id_unused(logic [5:0] id);
    foreach (read_queue[i]) begin
      if (read_queue[i].id == id)
        fail($sformatf("%s: atomic uses ID %0d of a read in flight", Name, id));
    end
    if (read_current != null && read_current.id == id) begin
      fail($sformatf("%s: atomic uses ID %0d of a read in flight", Name, id));
    end
    foreach (write_queue[i]) begin
      if (write_queue[i].id == id)
        fail($sformatf("%s: atomic uses ID %0d of a write in flight", Name, id));
    end
    foreach (aw_queue[i]) begin
      if (aw_queue[i].id == id)
        fail($sformatf("%s: atomic uses ID %0d of a write in flight", Name, id));
    end
  endfunction

  function automatic void apply_write(write_request request);
    write_record             record;
    longint unsigned         beat_addr;
    logic            [511:0] data;
    logic            [ 63:0] strb;
    logic            [ 63:0] allowed;
    logic            [  1:0] resp;
    int                      first;
    int                      last;

    record = new_record(request.id);
    for (int beat = 0; beat <= int'(request.len); beat++) begin
      data = w_data_queue.pop_front();
      strb = w_strb_queue.pop_front();
      void'(w_last_queue.pop_front());
      beat_addr = beat_address(request.addr, request.size, beat);
      beat_lanes(beat_addr, request.size, first, last);
      allowed = lane_range(first, last);
      if ((strb & ~allowed) != 0) begin
        fail($sformatf(
             "%s: WSTRB %h outside lanes %0d to %0d on beat %0d of the write to %h",
             Name,
             strb,
             first,
             last,
             beat,
             request.addr
             ));
      end
      // A beat that meets a fault is not applied
      resp = strb == 0 ? RespOkay : fault_resp(
          beat_addr - 64'(beat_addr % LineBytes) + 64'(lowest_lane(strb)),
          beat_addr - 64'(beat_addr % LineBytes) + 64'(highest_lane(strb)),
          1'b1
      );
      if (resp == RespOkay) record_write(record, beat_addr / LineBytes, data, strb);
      else record.resp = resp;
      write_beat_count++;
    end
    write_queue.push_back(record);
    write_count++;
  endfunction

  function automatic void apply_atomic(write_request request);
    write_record          record;
    read_response         response;
    logic         [511:0] data;
    logic         [ 63:0] strb;
    logic         [ 63:0] expected_strb;
    logic         [ 63:0] original;
    logic         [ 63:0] operand;
    logic         [ 63:0] swap;
    logic         [ 63:0] result;
    int                   lane;
    bit                   compare;

    compare = request.atop == AtopCompare;
    if (request.addr[2:0] != 0)
      fail($sformatf("%s: atomic to %h not 8-byte aligned", Name, request.addr));
    if (request.atop != AtopCompare && request.atop != AtopLoadAdd) begin
      fail($sformatf("%s: AWATOP %b is not supported (ID %0d)", Name, request.atop, request.id));
    end
    if (request.len != 0 || request.size != (compare ? 3'd4 : 3'd3)) begin
      fail($sformatf(
           "%s: atomic %b to %h with len %0d size %0d, expected one %0d-byte beat",
           Name,
           request.atop,
           request.addr,
           request.len,
           request.size,
           compare ? 16 : 8
           ));
    end

    data = w_data_queue.pop_front();
    strb = w_strb_queue.pop_front();
    void'(w_last_queue.pop_front());
    lane = int'(request.addr % LineBytes);
    // AtomicCompare carries 16 bytes. The compare value sits on the lanes of
    // the address and the swap value on the other half of the aligned window.
    expected_strb = compare ? (64'hffff << (lane & ~15)) : (64'hff << lane);
    if (strb != expected_strb) begin
      fail($sformatf(
           "%s: atomic to %h has WSTRB %h, expected %h", Name, request.addr, strb, expected_strb));
    end

    operand          = data[lane*8+:64];
    swap             = data[(lane^8)*8+:64];
    original         = read64(request.addr);
    result           = compare ? (original == operand ? swap : original) : original + operand;

    record           = new_record(request.id);
    data[lane*8+:64] = result;
    record.resp      = fault_resp(request.addr, request.addr + 7, 1'b1);
    if (record.resp == RespOkay) record_write(record, request.addr / LineBytes, data, 64'hff << lane);
    write_queue.push_back(record);

    response         = new;
    response.id      = request.id;
    response.due     = cycle + 64'(read_latency) - 1 + 64'(rng.below(read_jitter + 1));
    data             = poison_fill();
    data[lane*8+:64] = original;
    response.beats.push_back(data);
    response.resps.push_back(fault_resp(request.addr, request.addr + 7, 1'b0));
    read_queue.push_back(response);
    atomic_count++;
  endfunction

  // W beats are matched to AW requests in order, burst by burst, as soon as
  // a WLAST or len+1 beats have arrived, so a misplaced WLAST is reported
  // even when the beats after it never come.
  function automatic void process_writes();
    int last_beat;
    while (aw_queue.size() != 0 && w_data_queue.size() != 0) begin
      last_beat = -1;
      foreach (w_last_queue[i]) begin
        if (w_last_queue[i]) begin
          last_beat = i;
          break;
        end
      end
      if (last_beat < 0 && w_data_queue.size() <= int'(aw_queue[0].len)) break;
      if (last_beat < 0) begin
        fail($sformatf(
             "%s: WLAST missing on beat %0d of the write to %h (ID %0d)",
             Name,
             aw_queue[0].len,
             aw_queue[0].addr,
             aw_queue[0].id
             ));
      end else if (last_beat != int'(aw_queue[0].len)) begin
        fail($sformatf(
             "%s: WLAST on beat %0d of the %0d-beat write to %h (ID %0d)",
             Name,
             last_beat,
             int'(aw_queue[0].len) + 1,
             aw_queue[0].addr,
             aw_queue[0].id
             ));
      end
      if (aw_queue[0].atop == AtopNone) apply_write(aw_queue[0]);
      else apply_atomic(aw_queue[0]);
      void'(aw_queue.pop_front());
    end
  endfunction

  function automatic write_record pick_write();
    int          eligible[$];
    logic [63:0] seen;
    int          choice;
    seen = '0;
    foreach (write_queue[i]) begin
      if (!seen[write_queue[i].id] && write_queue[i].due <= cycle) eligible.push_back(i);
      seen[write_queue[i].id] = 1'b1;
    end
    if (eligible.size() == 0) return null;
    choice = reorder ? eligible[rng.below(eligible.size())] : eligible[0];
    return write_queue[choice];
  endfunction

  function automatic void retire_write(write_record record);
    foreach (write_queue[i]) begin
      if (write_queue[i] == record) begin
        write_queue.delete(i);
        return;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Channel state
  // ---------------------------------------------------------------------------

  function automatic void clear_traffic();
    aw_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    w_last_queue.delete();
    read_queue.delete();
    write_queue.delete();
    read_current  = null;
    write_current = null;
    read_beat     = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    write_request request;
    bit           write_room;

    if (!rst_n) begin
      clear_traffic();
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bid     <= '0;
      s_axi_bresp   <= RespOkay;
      s_axi_rvalid  <= 1'b0;
      s_axi_rid     <= '0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= RespOkay;
      s_axi_rlast   <= 1'b0;
    end else begin
      cycle = now_cycle();

      // Requests
      if (s_axi_awvalid && s_axi_awready) begin
        request      = new;
        request.id   = s_axi_awid;
        request.addr = s_axi_awaddr;
        request.len  = s_axi_awlen;
        request.size = s_axi_awsize;
        request.atop = s_axi_awatop;
        if (s_axi_awatop != AtopNone) check_id_unused(s_axi_awid);
        aw_queue.push_back(request);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_data_queue.push_back(s_axi_wdata);
        w_strb_queue.push_back(s_axi_wstrb);
        w_last_queue.push_back(s_axi_wlast);
      end
      if (s_axi_arvalid && s_axi_arready) begin
        accept_read(s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize);
      end
      process_writes();

      // Write responses. A record is picked only while the channel is idle,
      // so it cannot be picked twice before its handshake.
      if (!(s_axi_bvalid && !s_axi_bready)) begin
        if (s_axi_bvalid) begin
          retire_write(write_current);
          write_current = null;
        end
        if (!rng.chance(b_gap_per_mille) && !held(b_hold_cycles)) write_current = pick_write();
        s_axi_bvalid <= write_current != null;
        if (write_current != null) begin
          s_axi_bid   <= write_current.id;
          s_axi_bresp <= write_current.resp;
        end
      end

      // Read data
      if (!(s_axi_rvalid && !s_axi_rready)) begin
        if (s_axi_rvalid) begin
          read_beat++;
          read_beat_count++;
          if (read_beat == read_current.beats.size()) begin
            read_current = null;
            read_beat    = 0;
          end else if (interleave) begin
            // Back to the head of its ID, so that another ID may go next
            read_current.sent = read_beat;
            read_queue.push_front(read_current);
            read_current = null;
            read_beat    = 0;
          end
        end
        if (read_current == null) begin
          read_current = pick_read();
          if (read_current != null) read_beat = read_current.sent;
        end
        if (read_current != null && !rng.chance(r_gap_per_mille) && !held(r_hold_cycles)) begin
          s_axi_rvalid <= 1'b1;
          s_axi_rid    <= read_current.id;
          s_axi_rdata  <= read_current.beats[read_beat];
          s_axi_rresp  <= read_current.resps[read_beat];
          s_axi_rlast  <= read_beat == read_current.beats.size() - 1;
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // Request readiness
      write_room = aw_queue.size() + write_queue.size() < max_writes;
      s_axi_awready <= write_room && !rng.chance(aw_stall_per_mille) && !hold_aw;
      s_axi_wready  <= w_data_queue.size() < WriteQueueBeats && !rng.chance(w_stall_per_mille);
      s_axi_arready <= read_queue.size() < max_reads && !rng.chance(ar_stall_per_mille);
    end
  end

  // Reset rule
  logic master_active;
  assign master_active = s_axi_awvalid || s_axi_wvalid || s_axi_arvalid || s_axi_bready
                         || s_axi_rready;

  // An asynchronous reset that is already low when simulation starts gives
  // the design no edge, so its flops take their reset values at the first
  // clock edge. The rule is therefore checked from the second edge of reset.
  bit reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && reset_held && master_active) begin
      fail($sformatf("%s: master valid or ready high during reset", Name));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid
      && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, s_axi_awatop}
  ))
  else fail($sformatf("%s: AW request changed or dropped before AWREADY", Name));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid
      && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ))
  else fail($sformatf("%s: W beat changed or dropped before WREADY", Name));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid
      && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ))
  else fail($sformatf("%s: AR request changed or dropped before ARREADY", Name));

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid |-> !crosses_4k(
      s_axi_awaddr, s_axi_awlen, s_axi_awsize
  ))
  else
    fail($sformatf(
         "%s: write to %h of %0d beats of size %0d crosses a 4 KB boundary",
         Name,
         s_axi_awaddr,
         int'(s_axi_awlen) + 1,
         s_axi_awsize
         ));

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> !crosses_4k(
      s_axi_araddr, s_axi_arlen, s_axi_arsize
  ))
  else
    fail($sformatf(
         "%s: read of %h of %0d beats of size %0d crosses a 4 KB boundary",
         Name,
         s_axi_araddr,
         int'(s_axi_arlen) + 1,
         s_axi_arsize
         ));

  a_aw_incr :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_awvalid |-> s_axi_awburst == BurstIncr)
  else fail($sformatf("%s: write to %h is not an INCR burst", Name, s_axi_awaddr));

  a_ar_incr :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> s_axi_arburst == BurstIncr)
  else fail($sformatf("%s: read of %h is not an INCR burst", Name, s_axi_araddr));

  a_aw_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && s_axi_awatop == AtopNone |-> s_axi_awsize == 3'd6)
  else
    fail($sformatf("%s: write to %h has AWSIZE %0d, expected 6", Name, s_axi_awaddr, s_axi_awsize));

  a_ar_size :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid |-> s_axi_arsize <= 3'd6)
  else
    fail($sformatf(
         "%s: read of %h has ARSIZE %0d, wider than the bus", Name, s_axi_araddr, s_axi_arsize));
`endif

endmodule
