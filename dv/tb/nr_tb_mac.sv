// =============================================================================
// nr_tb_mac.sv
// Ethernet MAC model paced at the port rate
// =============================================================================

module nr_tb_mac #(
    parameter int unsigned Index = 0,
    parameter string       Name  = "mac"
) (
    input logic clk,
    input logic rst_n,

    input  logic [511:0] tx_tdata,
    input  logic [ 63:0] tx_tkeep,
    input  logic         tx_tlast,
    input  logic         tx_tvalid,
    output logic         tx_tready,

    output logic [511:0] rx_tdata,
    output logic [ 63:0] rx_tkeep,
    output logic         rx_tlast,
    output logic         rx_tuser,
    output logic         rx_tvalid,
    input  logic         rx_tready
);

  import nr_tb_pkg::*;

  // Model state (queues, counters, backlogs) is updated with blocking
  // assignments inside the clocked processes. Only port outputs use <=.
  /* verilator lint_off BLKSEQ */

  localparam int unsigned GapBytes = 20;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned MinFrameBytes = 60;

  // ---------------------------------------------------------------------------
  // Settings and statistics
  // ---------------------------------------------------------------------------

  // 200 Gb/s at 400 MHz is 500 bits of wire time per cycle.
  int unsigned     bits_per_cycle;
  int unsigned     tx_stall_per_mille;
  bit              pace;
  int unsigned     tx_hold_cycles;
  int unsigned     tx_hold_period;
  int unsigned     rx_idle_per_mille;

  longint unsigned cycle;
  int unsigned     tx_frame_count;
  longint unsigned tx_byte_count;
  longint unsigned tx_beat_count;
  longint unsigned tx_wire_bits;
  longint unsigned tx_first_cycle;
  longint unsigned tx_last_cycle;
  int unsigned     rx_frame_count;
  int unsigned     rx_abort_count;

  nr_tb_random     rng;

  initial begin
    rng                = new(Name);
    bits_per_cycle     = int'(plusarg_int("mac_bits_per_cycle", 500));
    tx_stall_per_mille = int'(plusarg_int("mac_tx_stall_per_mille", 0));
    pace               = plusarg_int("mac_pace", 1) != 0;
    tx_hold_cycles     = int'(plusarg_int("mac_tx_hold_cycles", 0));
    tx_hold_period     = int'(plusarg_int("mac_tx_hold_period", 0));
    rx_idle_per_mille  = int'(plusarg_int("mac_rx_idle_per_mille", 0));
  end

  // TX ready stays low for the first cycles of every period
  function automatic void set_tx_hold(int unsigned cycles, int unsigned period);
    tx_hold_cycles = cycles;
    tx_hold_period = period;
  endfunction

  function automatic void set_tx_stall_per_mille(int unsigned per_mille);
    tx_stall_per_mille = per_mille;
  endfunction

  // RX tvalid stays low in this share of the cycles, inside frames too
  function automatic void set_rx_idle_per_mille(int unsigned per_mille);
    rx_idle_per_mille = per_mille;
  endfunction

  // Starts a new measurement window for the TX counters
  function automatic void clear_tx_stats();
    tx_frame_count = 0;
    tx_byte_count  = 0;
    tx_beat_count  = 0;
    tx_wire_bits   = 0;
  endfunction

  // Wire bits per cycle from the first TX beat to the last tlast
  function automatic real tx_bits_per_cycle();
    if (tx_frame_count == 0) return 0.0;
    return real'(tx_wire_bits) / real'(tx_last_cycle - tx_first_cycle + 1);
  endfunction

  function automatic longint unsigned wire_bits(int unsigned frame_bytes);
    int unsigned bytes;
    bytes = (frame_bytes < MinFrameBytes ? MinFrameBytes : frame_bytes) + FcsBytes + GapBytes;
    return 64'(bytes) * 8;
  endfunction

  // Wire time added when a frame ends: padding, FCS, preamble and gap
  function automatic longint unsigned frame_overhead_bits(int unsigned frame_bytes);
    return wire_bits(frame_bytes) - 64'(frame_bytes) * 8;
  endfunction

  // ---------------------------------------------------------------------------
  // Transmit sink
  // ---------------------------------------------------------------------------

  nr_tb_frame      tx_frame;
  nr_tb_frame      tx_done      [$];
  longint unsigned tx_backlog;
  bit              tx_in_frame;
  bit              tx_stall_enabled;
  int unsigned     beat_bytes;

  function automatic bit tx_pop(output nr_tb_frame frame);
    if (tx_done.size() == 0) return 1'b0;
    frame = tx_done.pop_front();
    return 1'b1;
  endfunction

  // The backlog holds the wire time, in bits, of bytes accepted but not yet
  // sent. Beats are accepted while it is under one beat, so the sink
  // drains at exactly the port rate and never banks idle time. Beats are
  // stored whole, and tkeep is contiguous, so a beat costs one count.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_tready <= 1'b0;
      tx_backlog  = 0;
      tx_in_frame = 1'b0;
      tx_frame    = null;
    end else begin
      cycle = now_cycle();
      if (tx_in_frame && !tx_tvalid) begin
        fail($sformatf("%s: TX tvalid dropped after %0d bytes of a frame", Name, tx_frame.length));
      end

      if (tx_tvalid && tx_tready) begin
        if (tx_beat_count == 0) tx_first_cycle = cycle;
        if (!tx_in_frame) begin
          tx_frame = new;
          tx_frame.first_cycle = cycle;
        end
        beat_bytes = tx_tlast ? $countones(tx_tkeep) : BeatBytes;
        tx_frame.beats.push_back(tx_tdata);
        tx_frame.length += beat_bytes;
        tx_backlog += 64'(8 * beat_bytes);
        tx_beat_count++;
        tx_in_frame = !tx_tlast;
        if (tx_tlast) begin
          tx_frame.last_cycle = cycle;
          tx_backlog += frame_overhead_bits(tx_frame.length);
          tx_wire_bits += wire_bits(tx_frame.length);
          tx_byte_count += longint'(tx_frame.length);
          tx_frame_count++;
          tx_last_cycle = cycle;
          report_port_frame(int'(Index), 1'b1, tx_frame);
          tx_done.push_back(tx_frame);
          tx_frame = null;
        end
      end

      if (!pace) tx_backlog = 0;
      else if (tx_backlog > 64'(bits_per_cycle)) tx_backlog -= 64'(bits_per_cycle);
      else tx_backlog = 0;
      note_tx_held(int'(Index), !tx_tready, cycle);
      tx_stall_enabled = tx_stall_per_mille != 0;
      tx_tready <= tx_backlog < BeatBytes * 8 && !(tx_stall_enabled && rng.chance(tx_stall_per_mille))
          && !(tx_hold_period != 0 && cycle % 64'(tx_hold_period) < 64'(tx_hold_cycles));
    end
  end

  // ---------------------------------------------------------------------------
  // Receive source
  // ---------------------------------------------------------------------------

  nr_tb_frame      rx_queue      [$];
  nr_tb_frame      rx_frame;
  bit              rx_active;
  int unsigned     rx_beat;
  longint unsigned rx_backlog;
  bit              rx_ready_seen;
  bit              rx_idle;

  function automatic void rx_push(nr_tb_frame frame);
    rx_queue.push_back(frame);
  endfunction

  function automatic int unsigned rx_pending();
    return rx_queue.size() + (rx_active ? 1 : 0);
  endfunction

  // Bytes of the frame from byte 64 * beat on, at most one beat
  function automatic int unsigned rx_beat_bytes();
    int unsigned left;
    left = rx_frame.length - BeatBytes * rx_beat;
    return left < BeatBytes ? left : BeatBytes;
  endfunction

  // A MAC cannot stall a frame that is arriving, so a frame starts only when
  // the wire time of the one before has passed and is then sent beat after
  // beat. A frame cut by reset is lost.
  always @(posedge clk or negedge rst_n) begin
    logic        [511:0] data;
    int unsigned         bytes;

    if (!rst_n) begin
      if (rx_active) rx_abort_count++;
      rx_active     = 1'b0;
      rx_backlog    = 0;
      rx_ready_seen = 1'b0;
      rx_tvalid <= 1'b0;
      rx_tdata  <= '0;
      rx_tkeep  <= '0;
      rx_tlast  <= 1'b0;
      rx_tuser  <= 1'b0;
    end else begin
      if (rx_ready_seen && !rx_tready) begin
        fail($sformatf("%s: RX tready went low after reset", Name));
      end
      if (rx_tready) rx_ready_seen = 1'b1;

      if (!(rx_tvalid && !rx_tready)) begin
        if (rx_tvalid) begin
          rx_beat++;
          if (BeatBytes * rx_beat >= rx_frame.length) begin
            rx_active = 1'b0;
            rx_frame_count++;
            rx_frame.last_cycle = now_cycle();
            if (!rx_frame.corrupted && !rx_frame.bad) report_port_frame(int'(Index), 1'b0, rx_frame);
          end
        end
        if (!rx_active && rx_queue.size() != 0 && rx_ready_seen && rx_backlog == 0) begin
          rx_frame   = rx_queue.pop_front();
          rx_beat    = 0;
          rx_active  = rx_frame.length != 0;
          rx_backlog = pace ? wire_bits(rx_frame.length) : 0;
        end
        rx_idle = rx_idle_per_mille != 0 && rng.chance(rx_idle_per_mille);
        if (rx_active && !rx_idle) begin
          bytes = rx_beat_bytes();
          data  = rx_frame.beats[rx_beat];
          if (bytes < BeatBytes) data &= {512{1'b1}} >> (8 * (BeatBytes - bytes));
          rx_tvalid <= 1'b1;
          rx_tdata  <= data;
          rx_tkeep  <= bytes < BeatBytes ? (64'd1 << bytes) - 64'd1 : '1;
          rx_tlast  <= BeatBytes * (rx_beat + 1) >= rx_frame.length;
          rx_tuser  <= rx_frame.bad && BeatBytes * (rx_beat + 1) >= rx_frame.length;
        end else begin
          rx_tvalid <= 1'b0;
          rx_tlast  <= 1'b0;
          rx_tuser  <= 1'b0;
        end
      end

      if (rx_backlog > 64'(bits_per_cycle)) rx_backlog -= 64'(bits_per_cycle);
      else rx_backlog = 0;
    end
  end

  // Reset rule
  // An asynchronous reset that is already low when simulation starts gives
  // the design no edge, so its flops take their reset values at the first
  // clock edge. The rule is therefore checked from the second edge of reset.
  bit reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && reset_held && (tx_tvalid || rx_tready)) begin
      fail($sformatf("%s: TX tvalid or RX tready high during reset", Name));
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      {tx_tdata, tx_tkeep, tx_tlast}
  ))
  else fail($sformatf("%s: TX beat changed or dropped before tready", Name));

  a_tx_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid |-> tx_tkeep != '0 && ((tx_tkeep + 64'd1) & tx_tkeep) == '0)
  else fail($sformatf("%s: TX tkeep %h is not contiguous from bit 0", Name, tx_tkeep));

  a_tx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> tx_tkeep == '1)
  else fail($sformatf("%s: TX tkeep %h not full on a beat before tlast", Name, tx_tkeep));
`endif

endmodule
