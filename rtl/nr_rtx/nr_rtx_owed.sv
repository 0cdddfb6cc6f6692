// =============================================================================
// nr_rtx_owed.sv
// Go-back restarts owed to nr_req, one per slot
// =============================================================================

module nr_rtx_owed
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg       = NR_CFG_DEFAULT,
    parameter type     restart_t = nr_restart_t
) (
    input logic clk,
    input logic rst_n,

    // Restarts decided by the pipeline, and slots whose records are released
    input logic     owe_valid,
    input nr_slot_t owe_slot,
    input nr_rec_t  owe_rec,
    input nr_psn_t  owe_psn,
    input logic     cancel_valid,
    input nr_slot_t cancel_slot,

    // Whether a slot still owes its restart
    input  nr_slot_t query_slot,
    output logic     query_owed,

    // Slot in the decision stage, which a send must not overtake
    input logic     busy_valid,
    input nr_slot_t busy_slot,

    // Toward the restart queue
    output logic     send_valid,
    input  logic     send_ready,
    output restart_t send
);

  localparam int unsigned Slots = Cfg.num_slots;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned CountW = $clog2(Slots + 1);

  typedef struct packed {
    nr_rec_t rec;
    nr_psn_t psn;
  } owed_t;

  typedef enum logic [1:0] {
    OW_IDLE,
    OW_SLOT,
    OW_DATA,
    OW_HOLD
  } owed_state_e;

  logic        [ Slots-1:0] owed_q;
  logic        [ Slots-1:0] queued_q;
  logic        [ SlotW-1:0] head_q;
  logic        [ SlotW-1:0] tail_q;
  logic        [CountW-1:0] line_q;
  owed_state_e              state_q;
  nr_slot_t                 held_slot_q;
  owed_t                    held_q;
  logic                     forward_q;
  owed_t                    forward_data_q;
  owed_t                    owe_data;
  owed_t                    store_rdata;
  logic        [ SlotW-1:0] line_rdata;
  logic                     line_push;
  logic                     line_pop;
  logic                     held_owed;
  logic                     held_busy;
  logic                     send_fire;
  logic                     held_drop;
  logic        [ SlotW-1:0] owe_index;
  logic        [ SlotW-1:0] cancel_index;
  logic        [ SlotW-1:0] held_index;

  assign owe_index    = SlotW'(owe_slot);
  assign cancel_index = SlotW'(cancel_slot);
  assign held_index   = SlotW'(held_slot_q);
  assign query_owed   = owed_q[SlotW'(query_slot)];
  assign owe_data.rec = owe_rec;
  assign owe_data.psn = owe_psn;

  // ---------------------------------------------------------------------------
  // Restart of each slot
  // ---------------------------------------------------------------------------

  nr_ram_1r1w #(
      .Depth(Slots),
      .Width($bits(owed_t))
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (owe_valid),
      .waddr(owe_index),
      .wdata(owe_data),
      .re   (state_q == OW_SLOT),
      .raddr(line_rdata),
      .rdata(store_rdata)
  );

  // ---------------------------------------------------------------------------
  // Slots in line
  // ---------------------------------------------------------------------------

  // A slot enters the line once and leaves it when its restart is sent or
  // found cancelled, so the line never holds more than every slot.
  assign line_push = owe_valid && !queued_q[owe_index];
  assign line_pop  = state_q == OW_IDLE && line_q != '0;

  nr_ram_1r1w #(
      .Depth(Slots),
      .Width(SlotW)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (line_push),
      .waddr(tail_q),
      .wdata(owe_index),
      .re   (line_pop),
      .raddr(head_q),
      .rdata(line_rdata)
  );

  // ---------------------------------------------------------------------------
  // Send
  // ---------------------------------------------------------------------------

  // The decision stage may owe, cancel or release for the held slot in the
  // same cycle, so the held slot waits while that stage holds it.
  assign held_owed  = owed_q[held_index];
  assign held_busy  = busy_valid && busy_slot == held_slot_q;
  assign send_valid = state_q == OW_HOLD && held_owed && !held_busy;
  assign send_fire  = send_valid && send_ready;
  assign held_drop  = state_q == OW_HOLD && !held_owed && !held_busy;

  always_comb begin
    send           = '0;
    send.slot      = held_slot_q;
    send.kind      = RESTART_GO_BACK;
    send.rec       = held_q.rec;
    send.wqe_index = '0;
    send.psn       = held_q.psn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q         <= '0;
      queued_q       <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      line_q         <= '0;
      state_q        <= OW_IDLE;
      held_slot_q    <= '0;
      held_q         <= '0;
      forward_q      <= 1'b0;
      forward_data_q <= '0;
    end else begin
      // Line pointers
      if (line_push) begin
        tail_q <= (32'(tail_q) == Slots - 1) ? '0 : tail_q + 1'b1;
      end
      if (line_pop) begin
        head_q <= (32'(head_q) == Slots - 1) ? '0 : head_q + 1'b1;
      end
      line_q <= line_q + CountW'(line_push) - CountW'(line_pop);

      // Owed and queued bits, a later owe winning over a cancel
      if (cancel_valid) begin
        owed_q[cancel_index] <= 1'b0;
      end
      if (send_fire) begin
        owed_q[held_index] <= 1'b0;
      end
      if (owe_valid) begin
        owed_q[owe_index]   <= 1'b1;
        queued_q[owe_index] <= 1'b1;
      end
      if (send_fire || held_drop) begin
        queued_q[held_index] <= 1'b0;
      end

      // Fetch the head slot, then its restart, then hold it until sent
      unique case (state_q)
        OW_IDLE: begin
          if (line_pop) begin
            state_q <= OW_SLOT;
          end
        end
        OW_SLOT: begin
          held_slot_q    <= nr_slot_t'(line_rdata);
          forward_q      <= owe_valid && owe_index == line_rdata;
          forward_data_q <= owe_data;
          state_q        <= OW_DATA;
        end
        OW_DATA: begin
          held_q  <= (owe_valid && owe_index == held_index) ? owe_data :
              forward_q ? forward_data_q : store_rdata;
          state_q <= OW_HOLD;
        end
        default: begin
          if (owe_valid && owe_index == held_index) begin
            held_q <= owe_data;
          end
          if (send_fire || held_drop) begin
            state_q <= OW_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The assertions sample rst_n, which the flops use as an asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  owed_never_lost :
  assert property (@(posedge clk) disable iff (!rst_n) (owed_q & ~queued_q) == '0)
  else $error("nr_rtx_owed restart owed by a slot that is not in line");

  line_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_push |-> 32'(line_q) < Slots || line_pop)
  else $error("nr_rtx_owed line overflow");

  send_only_owed :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> owed_q[held_index])
  else $error("nr_rtx_owed restart sent that was not owed");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
