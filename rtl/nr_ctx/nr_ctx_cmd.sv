// =============================================================================
// nr_ctx_cmd.sv
// Context commands, fills and slice bus arbitration
// =============================================================================

module nr_ctx_cmd
  import nr_pkg::*;
#(
    parameter type         ctx_cmd_req_t = nr_ctx_cmd_req_t,
    parameter type         ctx_cmd_rsp_t = nr_ctx_cmd_rsp_t,
    parameter type         slice_req_t   = nr_slice_req_t,
    parameter int unsigned Misses        = 16
) (
    input logic clk,
    input logic rst_n,

    input  logic         ctx_cmd_valid,
    output logic         ctx_cmd_ready,
    input  ctx_cmd_req_t ctx_cmd,
    output logic         ctx_cmd_rsp_valid,
    output ctx_cmd_rsp_t ctx_cmd_rsp,

    // Lookup issue, new or replayed once its entry is filled
    output logic                              issue_valid,
    output logic                              issue_replay,
    output logic         [$clog2(Misses)-1:0] issue_miss,
    input  logic                              issue_take,
    output ctx_cmd_req_t                      command,

    // Decision for the command
    input logic                                   decide_valid,
    input logic                                   decide_respond,
    input nr_lookup_status_e                      decide_status,
    input logic                                   decide_error,
    input logic                                   decide_retry,
    input nr_slot_t                               decide_rsp_slot,
    input logic                                   decide_park,
    input logic              [$clog2(Misses)-1:0] decide_park_miss,
    input logic                                   decide_create,
    input logic                                   decide_query,
    input logic                                   decide_slice,
    input nr_slice_op_e                           decide_slice_op,
    input nr_slot_t                               decide_slot,

    // Slot held by the command in progress
    output logic     pin_valid,
    output nr_slot_t pin_slot,

    input logic    query_valid,
    input nr_qpc_t query_image,

    // Miss entries
    input logic     [Misses-1:0] miss_filled,
    input logic     [Misses-1:0] miss_victim_pending,
    input logic     [Misses-1:0] miss_write_pending,
    input logic     [Misses-1:0] miss_failed,
    input logic     [Misses-1:0] miss_deferred,
    input nr_slot_t [Misses-1:0] miss_slot,

    // Slice bus sources
    input  logic                          read_valid,
    input  nr_slot_t                      read_slot,
    output logic                          read_grant,
    input  logic                          image_valid,
    input  logic     [$clog2(Misses)-1:0] image_miss,
    input  nr_qpc_t                       image,
    input  logic                          image_error,
    output logic                          image_take,
    output logic                          fill_valid,
    output logic     [$clog2(Misses)-1:0] fill_miss,

    output logic                             slice_req_valid,
    input  logic       [NUM_SLICE_UNITS-1:0] slice_req_ready,
    output slice_req_t                       slice_req
);

  localparam int unsigned MissW = $clog2(Misses);

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_ISSUE,
    CMD_PIPE,
    CMD_PARKED,
    CMD_SLICE,
    CMD_QUERY
  } cmd_state_e;

  cmd_state_e               state_q;
  ctx_cmd_req_t             command_q;
  nr_slot_t                 slot_q;
  logic         [MissW-1:0] miss_q;
  nr_slice_op_e             slice_op_q;
  logic                     rsp_valid_q;
  ctx_cmd_rsp_t             rsp_q;
  logic                     create_pending_q;
  logic         [MissW-1:0] create_miss_q;
  logic                     bus_open;
  logic                     fill_fetch;
  logic                     fill_create;
  logic                     image_drop;
  logic                     command_op;
  logic                     live_q;

  // ---------------------------------------------------------------------------
  // Slice bus
  // ---------------------------------------------------------------------------

  // A victim READ goes first, then fills, then the command's own operation.
  // A fill waits until its victim has been read out on the bus and written
  // back, because a failed writeback gives the slot back to the victim. A
  // failed image is dropped without a bus cycle.
  assign bus_open    = (slice_req_ready == '1);
  assign image_drop  = image_valid && (image_error || miss_failed[image_miss]);
  assign fill_fetch  = image_valid && !image_drop && !miss_victim_pending[image_miss] &&
      !miss_write_pending[image_miss];
  assign fill_create = create_pending_q && !miss_failed[create_miss_q] &&
      !miss_victim_pending[create_miss_q] && !miss_write_pending[create_miss_q];
  assign command_op  = (state_q == CMD_SLICE);
  assign read_grant  = bus_open && read_valid;
  assign fill_valid  = bus_open && !read_valid && (fill_fetch || fill_create);
  assign fill_miss   = fill_fetch ? image_miss : create_miss_q;
  assign image_take  = image_drop || (bus_open && !read_valid && fill_fetch);

  always_comb begin
    slice_req_valid = bus_open && (read_valid || fill_fetch || fill_create || command_op);
    slice_req       = '0;
    if (read_valid) begin
      slice_req.op   = SLICE_READ;
      slice_req.slot = read_slot;
    end else if (fill_fetch) begin
      slice_req.op          = SLICE_FILL;
      slice_req.slot        = miss_slot[image_miss];
      slice_req.sq_deferred = miss_deferred[image_miss];
      slice_req.qpc         = image;
    end else if (fill_create) begin
      slice_req.op   = SLICE_FILL;
      slice_req.slot = miss_slot[create_miss_q];
      slice_req.qpc  = command_q.qpc;
    end else begin
      slice_req.op   = slice_op_q;
      slice_req.slot = slot_q;
      slice_req.mask = command_q.mask;
      slice_req.qpc  = command_q.qpc;
    end
  end

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------

  assign ctx_cmd_ready = live_q && (state_q == CMD_IDLE);
  assign issue_valid   = (state_q == CMD_ISSUE) || (state_q == CMD_PARKED && miss_filled[miss_q]);
  assign issue_replay  = (state_q == CMD_PARKED);
  assign issue_miss    = miss_q;
  assign command       = command_q;
  assign pin_valid     = (state_q == CMD_SLICE) || (state_q == CMD_QUERY);
  assign pin_slot      = slot_q;

  // No command is taken until a cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= CMD_IDLE;
      slot_q           <= '0;
      miss_q           <= '0;
      slice_op_q       <= SLICE_MODIFY;
      rsp_valid_q      <= 1'b0;
      create_pending_q <= 1'b0;
      create_miss_q    <= '0;
    end else begin
      rsp_valid_q <= 1'b0;

      if ((fill_valid && !fill_fetch) || (create_pending_q && miss_failed[create_miss_q])) begin
        create_pending_q <= 1'b0;
      end

      unique case (state_q)
        CMD_IDLE: begin
          if (ctx_cmd_valid && live_q) begin
            state_q <= CMD_ISSUE;
          end
        end
        CMD_ISSUE, CMD_PARKED: begin
          if (issue_take) begin
            state_q <= CMD_PIPE;
          end
        end
        CMD_PIPE: begin
          if (decide_valid) begin
            slot_q     <= decide_slot;
            slice_op_q <= decide_slice_op;
            if (decide_respond) begin
              state_q     <= CMD_IDLE;
              rsp_valid_q <= 1'b1;
            end else if (decide_retry) begin
              state_q <= CMD_ISSUE;
            end else if (decide_park) begin
              state_q <= CMD_PARKED;
              miss_q  <= decide_park_miss;
              if (decide_create) begin
                create_pending_q <= 1'b1;
                create_miss_q    <= decide_park_miss;
              end
            end else if (decide_query) begin
              state_q <= CMD_QUERY;
            end else if (decide_slice) begin
              state_q <= CMD_SLICE;
            end
          end
        end
        CMD_SLICE: begin
          if (bus_open && !read_valid && !fill_fetch && !fill_create) begin
            state_q     <= CMD_IDLE;
            rsp_valid_q <= 1'b1;
          end
        end
        CMD_QUERY: begin
          if (query_valid) begin
            state_q     <= CMD_IDLE;
            rsp_valid_q <= 1'b1;
          end
        end
        default: state_q <= CMD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (ctx_cmd_valid && ctx_cmd_ready) begin
      command_q <= ctx_cmd;
    end
    if (state_q == CMD_PIPE && decide_valid && decide_respond) begin
      rsp_q            <= '0;
      rsp_q.status     <= decide_status;
      rsp_q.host_error <= decide_error;
      rsp_q.slot       <= decide_rsp_slot;
    end else if (state_q == CMD_SLICE) begin
      rsp_q        <= '0;
      rsp_q.status <= LOOKUP_HIT;
      rsp_q.slot   <= slot_q;
    end else if (state_q == CMD_QUERY) begin
      rsp_q        <= '0;
      rsp_q.status <= LOOKUP_HIT;
      rsp_q.slot   <= slot_q;
      rsp_q.qpc    <= query_image;
    end
  end

  assign ctx_cmd_rsp_valid = rsp_valid_q;
  assign ctx_cmd_rsp       = rsp_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Reset sampled by the assertions only
  // verilator lint_off SYNCASYNCNET
  slice_only_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) slice_req_valid |-> slice_req_ready == '1)
  else $error("nr_ctx_cmd slice request while an owner is not ready");

  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_cmd_valid && !ctx_cmd_ready |=> ctx_cmd_valid)
  else $error("nr_ctx_cmd command withdrawn before it was taken");

  decision_expected :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> state_q == CMD_PIPE)
  else $error("nr_ctx_cmd decision for a command not in the pipeline");

  decision_complete :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> $onehot(
      {decide_respond, decide_retry, decide_park, decide_query, decide_slice}
  ))
  else $error("nr_ctx_cmd decision without exactly one outcome");

  fill_after_victim_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid |-> !miss_victim_pending[fill_miss])
  else $error("nr_ctx_cmd fill before the victim was read out");

  query_expected :
  assert property (@(posedge clk) disable iff (!rst_n) query_valid |-> state_q == CMD_QUERY)
  else $error("nr_ctx_cmd query image without a query");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
