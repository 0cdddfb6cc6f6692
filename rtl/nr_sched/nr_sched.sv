// =============================================================================
// nr_sched.sv
// Doorbells, SL deficit round robin and pacing
// =============================================================================

module nr_sched
  import nr_pkg::*;
#(
    parameter nr_cfg_t Cfg = NR_CFG_DEFAULT,
    parameter type grant_t = nr_grant_t,
    parameter type grant_ret_t = nr_grant_ret_t,
    parameter type wake_t = nr_wake_t,
    parameter type slice_req_t = nr_slice_req_t,
    parameter type slice_rsp_t = nr_slice_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Only the pacing tick applies here
    // verilator lint_off UNUSEDSIGNAL
    input nr_csr_t    csr,
    // verilator lint_on UNUSEDSIGNAL
    input logic       tbl_wr_valid,
    input nr_tbl_wr_t tbl_wr,

    // SQ doorbells from nr_cmd
    input  logic      sq_db_valid,
    output logic      sq_db_ready,
    input  nr_sq_db_t sq_db,

    // Doorbell lookups in nr_ctx
    output logic              db_lookup_valid,
    input  logic              db_lookup_ready,
    output nr_db_lookup_req_t db_lookup,
    input  logic              db_lookup_rsp_valid,
    output logic              db_lookup_rsp_ready,
    input  nr_db_lookup_rsp_t db_lookup_rsp,

    // Slice port
    input  logic       slice_req_valid,
    output logic       slice_req_ready,
    input  slice_req_t slice_req,
    output logic       slice_rsp_valid,
    output slice_rsp_t slice_rsp,

    // Grants to nr_req and their returns
    output logic       grant_valid,
    input  logic       grant_ready,
    output grant_t     grant,
    input  logic       grant_ret_valid,
    output logic       grant_ret_ready,
    input  grant_ret_t grant_ret,

    // Wakes and restarts from nr_rtx
    input  logic  wake_valid,
    output logic  wake_ready,
    input  wake_t wake,

    output logic [Cfg.num_slots-1:0] hold
);

  localparam int unsigned NumSlots = Cfg.num_slots;
  localparam int unsigned SlotIdxW = $clog2(NumSlots);
  localparam int unsigned FifoDepth = 4;

  typedef struct packed {
    nr_slice_op_e op;
    nr_slot_t     slot;
    logic         set_state;
    logic         set_path;
    logic [2:0]   state;
    logic [3:0]   sl;
    logic [5:0]   rate;
    nr_idx_t      pi;
    nr_idx_t      ci;
    logic         deferred;
  } op_t;

  // ---------------------------------------------------------------------------
  // Doorbells
  // ---------------------------------------------------------------------------

  nr_sched_db #(
      .Depth(8)
  ) u_db (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_db_valid    (sq_db_valid),
      .sq_db_ready    (sq_db_ready),
      .sq_db          (sq_db),
      .db_lookup_valid(db_lookup_valid),
      .db_lookup_ready(db_lookup_ready),
      .db_lookup      (db_lookup)
  );

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  op_t                                         op_in;
  logic                                        op_valid;
  logic                                        op_pop;
  op_t                                         op_head;
  logic                                        lookup_valid;
  logic                                        lookup_pop;
  nr_db_lookup_rsp_t                           lookup_head;
  logic                                        ret_valid;
  logic                                        ret_pop;
  grant_ret_t                                  ret_head;
  logic                                        wake_in_valid;
  logic                                        wake_pop;
  wake_t                                       wake_head;

  // Occupancy not needed
  // verilator lint_off UNUSEDSIGNAL
  logic              [$clog2(FifoDepth+1)-1:0] ops_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] lookups_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] rets_count_unused;
  logic              [$clog2(FifoDepth+1)-1:0] wakes_count_unused;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    op_in           = '0;
    op_in.op        = slice_req.op;
    op_in.slot      = slice_req.slot;
    op_in.set_state = slice_req.mask[ATTR_STATE];
    op_in.set_path  = slice_req.mask[ATTR_AV];
    op_in.state     = slice_req.qpc.attr.state[2:0];
    op_in.sl        = slice_req.qpc.path.sl;
    op_in.rate      = slice_req.qpc.path.static_rate[5:0];
    op_in.pi        = slice_req.qpc.dyn.sq_pi;
    op_in.ci        = slice_req.qpc.dyn.sq_ci;
    op_in.deferred  = slice_req.sq_deferred;
  end

  nr_fifo #(
      .T    (op_t),
      .Depth(FifoDepth)
  ) u_ops (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(slice_req_valid),
      .push_ready(slice_req_ready),
      .push_data (op_in),
      .pop_valid (op_valid),
      .pop_ready (op_pop),
      .pop_data  (op_head),
      .count     (ops_count_unused)
  );

  nr_fifo #(
      .T    (nr_db_lookup_rsp_t),
      .Depth(FifoDepth)
  ) u_lookups (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(db_lookup_rsp_valid),
      .push_ready(db_lookup_rsp_ready),
      .push_data (db_lookup_rsp),
      .pop_valid (lookup_valid),
      .pop_ready (lookup_pop),
      .pop_data  (lookup_head),
      .count     (lookups_count_unused)
  );

  nr_fifo #(
      .T    (grant_ret_t),
      .Depth(FifoDepth)
  ) u_rets (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(grant_ret_valid),
      .push_ready(grant_ret_ready),
      .push_data (grant_ret),
      .pop_valid (ret_valid),
      .pop_ready (ret_pop),
      .pop_data  (ret_head),
      .count     (rets_count_unused)
  );

  nr_fifo #(
      .T    (wake_t),
      .Depth(FifoDepth)
  ) u_wakes (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wake_valid),
      .push_ready(wake_ready),
      .push_data (wake),
      .pop_valid (wake_in_valid),
      .pop_ready (wake_pop),
      .pop_data  (wake_head),
      .count     (wakes_count_unused)
  );

  // ---------------------------------------------------------------------------
  // Update pipeline
  // ---------------------------------------------------------------------------

  logic                   recwake_valid;
  logic                   recwake_pop;
  nr_slot_t               recwake_slot;
  logic                   due_valid;
  logic                   due_pop;
  nr_slot_t               due_slot;
  logic                   u1_valid;
  nr_slot_t               u1_slot;
  logic                   u1_tracked;
  nr_sched_phase_e        phase;
  logic                   phase_we;
  nr_sched_phase_e        phase_new;
  logic                   append_valid;
  logic            [ 4:0] append_list;
  logic                   exempt_valid;
  logic            [ 3:0] exempt_sl;
  logic                   row_wr_valid;
  nr_idx_t                row_wr_pi;
  nr_sched_mode_e         row_wr_mode;
  logic            [ 5:0] row_wr_rate;
  logic            [ 3:0] row_wr_sl;
  logic                   mode_wr_valid;
  nr_sched_mode_e         mode_wr;
  logic                   return_valid;
  logic                   return_clear;
  logic                   return_run;
  logic            [ 3:0] return_sl;
  logic            [ 5:0] return_rate;
  logic            [31:0] return_left;
  logic                   record_wake;

  nr_sched_update #(
      .NumSlots   (NumSlots),
      .op_t       (op_t),
      .grant_ret_t(grant_ret_t),
      .wake_t     (wake_t),
      .slice_rsp_t(slice_rsp_t)
  ) u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .op_valid       (op_valid),
      .op_pop         (op_pop),
      .op_head        (op_head),
      .ret_valid      (ret_valid),
      .ret_pop        (ret_pop),
      .ret_head       (ret_head),
      .wake_valid     (wake_in_valid),
      .wake_pop       (wake_pop),
      .wake_head      (wake_head),
      .lookup_valid   (lookup_valid),
      .lookup_pop     (lookup_pop),
      .lookup_head    (lookup_head),
      .recwake_valid  (recwake_valid),
      .recwake_pop    (recwake_pop),
      .recwake_slot   (recwake_slot),
      .due_valid      (due_valid),
      .due_pop        (due_pop),
      .due_slot       (due_slot),
      .slice_rsp_valid(slice_rsp_valid),
      .slice_rsp      (slice_rsp),
      .u1_valid       (u1_valid),
      .u1_slot        (u1_slot),
      .u1_tracked     (u1_tracked),
      .phase          (phase),
      .phase_we       (phase_we),
      .phase_new      (phase_new),
      .append_valid   (append_valid),
      .append_list    (append_list),
      .exempt_valid   (exempt_valid),
      .exempt_sl      (exempt_sl),
      .row_wr_valid   (row_wr_valid),
      .row_wr_pi      (row_wr_pi),
      .row_wr_mode    (row_wr_mode),
      .row_wr_rate    (row_wr_rate),
      .row_wr_sl      (row_wr_sl),
      .mode_wr_valid  (mode_wr_valid),
      .mode_wr        (mode_wr),
      .return_valid   (return_valid),
      .return_clear   (return_clear),
      .return_run     (return_run),
      .return_sl      (return_sl),
      .return_rate    (return_rate),
      .return_left    (return_left),
      .record_wake    (record_wake)
  );

  // ---------------------------------------------------------------------------
  // Phases and holds
  // ---------------------------------------------------------------------------

  logic     popped_valid;
  nr_slot_t popped_slot;
  logic     settled_valid;
  nr_slot_t settled_slot;
  logic     settled_queued;

  nr_sched_hold #(
      .NumSlots (NumSlots),
      .FifoDepth(FifoDepth)
  ) u_hold (
      .clk            (clk),
      .rst_n          (rst_n),
      .update_valid   (u1_valid),
      .update_slot    (u1_slot),
      .update_phase   (phase),
      .update_we      (phase_we),
      .update_new     (phase_new),
      .update_tracked (u1_tracked),
      .popped_valid   (popped_valid),
      .popped_slot    (popped_slot),
      .settled_valid  (settled_valid),
      .settled_slot   (settled_slot),
      .settled_queued (settled_queued),
      .lookup_in_valid(db_lookup_rsp_valid && db_lookup_rsp_ready),
      .lookup_in_slot (db_lookup_rsp.slot),
      .lookup_in_hit  (db_lookup_rsp.status == LOOKUP_HIT),
      .lookup_out     (lookup_pop),
      .op_in_valid    (slice_req_valid && slice_req_ready),
      .op_in_slot     (slice_req.slot),
      .op_in_fill     (slice_req.op == SLICE_FILL),
      .op_out         (op_pop),
      .hold           (hold)
  );

  // ---------------------------------------------------------------------------
  // Charges
  // ---------------------------------------------------------------------------

  logic     [15:0][31:0] quantum;
  logic     [63:0]       paced_code;
  logic                  charge_we;
  nr_slot_t              charge_slot;
  logic     [31:0]       charge_cycles;
  logic                  debt_valid;
  logic     [ 3:0]       debt_sl;
  logic     [31:0]       debt_bytes;
  logic                  list_append_valid;
  logic     [ 4:0]       list_append_list;
  nr_slot_t              list_append_slot;

  nr_sched_charge #(
      .NumSls  (16),
      .NumRates(64)
  ) u_charge (
      .clk             (clk),
      .rst_n           (rst_n),
      .tbl_wr_valid    (tbl_wr_valid),
      .tbl_wr          (tbl_wr),
      .quantum         (quantum),
      .paced_code      (paced_code),
      .return_valid    (return_valid),
      .return_clear    (return_clear),
      .return_run      (return_run),
      .return_slot     (u1_slot),
      .return_sl       (return_sl),
      .return_rate     (return_rate),
      .return_left     (return_left),
      .append_valid    (append_valid),
      .append_list     (append_list),
      .append_slot     (u1_slot),
      .charge_we       (charge_we),
      .charge_slot     (charge_slot),
      .charge_cycles   (charge_cycles),
      .debt_valid      (debt_valid),
      .debt_sl         (debt_sl),
      .debt_bytes      (debt_bytes),
      .append_out_valid(list_append_valid),
      .append_out_list (list_append_list),
      .append_out_slot (list_append_slot)
  );

  // ---------------------------------------------------------------------------
  // Lists, round robin, pacing and grants
  // ---------------------------------------------------------------------------

  nr_sched_grant #(
      .NumSlots  (NumSlots),
      .NumBuckets(Cfg.pace_buckets),
      .grant_t   (grant_t)
  ) u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .pace_tick     (csr.pace_tick),
      .quantum       (quantum),
      .paced_code    (paced_code),
      .append_valid  (list_append_valid),
      .append_list   (list_append_list),
      .append_slot   (list_append_slot),
      .exempt_valid  (exempt_valid),
      .exempt_slot   (u1_slot),
      .exempt_sl     (exempt_sl),
      .row_wr_valid  (row_wr_valid),
      .row_wr_slot   (u1_slot),
      .row_wr_pi     (row_wr_pi),
      .row_wr_mode   (row_wr_mode),
      .row_wr_rate   (row_wr_rate),
      .row_wr_sl     (row_wr_sl),
      .mode_wr_valid (mode_wr_valid),
      .mode_wr       (mode_wr),
      .charge_we     (charge_we),
      .charge_slot   (charge_slot),
      .charge_cycles (charge_cycles),
      .debt_valid    (debt_valid),
      .debt_sl       (debt_sl),
      .debt_bytes    (debt_bytes),
      .return_valid  (return_valid && !return_clear),
      .return_slot   (u1_slot),
      .record_wake   (record_wake),
      .recwake_valid (recwake_valid),
      .recwake_ready (recwake_pop),
      .recwake_slot  (recwake_slot),
      .due_valid     (due_valid),
      .due_ready     (due_pop),
      .due_slot      (due_slot),
      .grant_valid   (grant_valid),
      .grant_ready   (grant_ready),
      .grant         (grant),
      .popped_valid  (popped_valid),
      .popped_slot   (popped_slot),
      .settled_valid (settled_valid),
      .settled_slot  (settled_slot),
      .settled_queued(settled_queued)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  grant_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ))
  else $error("nr_sched grant changed under stall");

  granted_slot_held :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> hold[SlotIdxW'(grant.slot)])
  else $error("nr_sched grant of slot %0d that holds no pin", grant.slot);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
