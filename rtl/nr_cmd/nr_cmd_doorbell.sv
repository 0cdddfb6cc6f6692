// =============================================================================
// nr_cmd_doorbell.sv
// Doorbell queues and the CQ command port
// =============================================================================

module nr_cmd_doorbell
  import nr_pkg::*;
#(
    parameter type cq_cmd_t = nr_cq_cmd_t
) (
    input logic clk,
    input logic rst_n,

    // Register writes, performed only while write_ready
    input  logic        write,
    input  logic        write_sq,
    input  logic        write_rq,
    input  logic        write_cq,
    input  logic [31:0] write_data,
    output logic        write_ready,

    // SQ doorbells to nr_sched and RQ doorbells to nr_ctx
    output logic      sq_db_valid,
    input  logic      sq_db_ready,
    output nr_sq_db_t sq_db,
    output logic      rq_db_valid,
    input  logic      rq_db_ready,
    output nr_sq_db_t rq_db,

    // CQ commands of the executor, and the shared port to nr_cq
    input  logic    exec_cq_valid,
    output logic    exec_cq_ready,
    input  cq_cmd_t exec_cq,
    output logic    cq_cmd_valid,
    input  logic    cq_cmd_ready,
    output cq_cmd_t cq_cmd
);

  localparam int unsigned DoorbellDepth = 4;

  typedef struct packed {
    logic [CQN_W-1:0] cqn;
    nr_idx_t          ci;
    logic             arm;
  } cq_db_t;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------

  logic                                    sq_db_push_ready;
  logic                                    rq_db_push_ready;
  logic                                    cq_db_push_ready;
  nr_sq_db_t                               db_word;
  cq_db_t                                  cq_db_in;
  logic                                    cq_db_valid;
  logic                                    cq_db_pop;
  cq_db_t                                  cq_db_out;
  // Doorbell queue occupancy is not needed beyond push_ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(DoorbellDepth+1)-1:0] sq_db_count;
  logic      [$clog2(DoorbellDepth+1)-1:0] rq_db_count;
  logic      [$clog2(DoorbellDepth+1)-1:0] cq_db_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // A doorbell write waits only for room in its own queue
  assign write_ready = !(write_sq && !sq_db_push_ready) && !(write_rq && !rq_db_push_ready)
      && !(write_cq && !cq_db_push_ready);

  assign db_word.qpn = write_data[15:0];
  assign db_word.pi = write_data[31:16];
  assign cq_db_in.cqn = write_data[16+:CQN_W];
  assign cq_db_in.ci = write_data[15:0];
  assign cq_db_in.arm = write_data[31];

  nr_fifo #(
      .T    (nr_sq_db_t),
      .Depth(DoorbellDepth)
  ) u_sq_db (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write && write_sq),
      .push_ready(sq_db_push_ready),
      .push_data (db_word),
      .pop_valid (sq_db_valid),
      .pop_ready (sq_db_ready),
      .pop_data  (sq_db),
      .count     (sq_db_count)
  );

  nr_fifo #(
      .T    (nr_sq_db_t),
      .Depth(DoorbellDepth)
  ) u_rq_db (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write && write_rq),
      .push_ready(rq_db_push_ready),
      .push_data (db_word),
      .pop_valid (rq_db_valid),
      .pop_ready (rq_db_ready),
      .pop_data  (rq_db),
      .count     (rq_db_count)
  );

  nr_fifo #(
      .T    (cq_db_t),
      .Depth(DoorbellDepth)
  ) u_cq_db (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(write && write_cq),
      .push_ready(cq_db_push_ready),
      .push_data (cq_db_in),
      .pop_valid (cq_db_valid),
      .pop_ready (cq_db_pop),
      .pop_data  (cq_db_out),
      .count     (cq_db_count)
  );

  // ---------------------------------------------------------------------------
  // CQ command port
  // ---------------------------------------------------------------------------

  // Commands go ahead of doorbells, except that a doorbell already on the
  // port stays there until nr_cq takes it.
  logic hold_db_q;
  logic select_exec;

  assign select_exec   = exec_cq_valid && !hold_db_q;
  assign cq_cmd_valid  = select_exec || cq_db_valid;
  assign exec_cq_ready = select_exec && cq_cmd_ready;
  assign cq_db_pop     = cq_db_valid && !select_exec && cq_cmd_ready;

  always_comb begin
    if (select_exec) begin
      cq_cmd = exec_cq;
    end else begin
      cq_cmd     = '0;
      cq_cmd.op  = CQCMD_DOORBELL;
      cq_cmd.cqn = 16'(cq_db_out.cqn);
      cq_cmd.ci  = cq_db_out.ci;
      cq_cmd.arm = cq_db_out.arm;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_db_q <= 1'b0;
    else hold_db_q <= cq_db_valid && !select_exec && !cq_cmd_ready;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  cq_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cq_cmd_valid && !cq_cmd_ready |=> cq_cmd_valid && $stable(
      cq_cmd
  ))
  else $error("nr_cmd_doorbell CQ command changed under stall");

  doorbell_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      write |-> !(write_sq && !sq_db_push_ready) && !(write_rq && !rq_db_push_ready)
      && !(write_cq && !cq_db_push_ready))
  else $error("nr_cmd_doorbell doorbell written into a full queue");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
