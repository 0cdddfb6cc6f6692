// =============================================================================
// nr_rsp_xlat.sv
// Responder receive WQE capture and translation requests
// =============================================================================

module nr_rsp_xlat
  import nr_pkg::*;
#(
    parameter int unsigned Entries = 64,
    parameter type work_t = logic
) (
    input logic clk,
    input logic rst_n,

    input  logic  head_valid,
    input  work_t head,
    output logic  pop,

    input logic [Entries-1:0] poison,

    input  logic            rwqe_rd_data_valid,
    output logic            rwqe_rd_data_ready,
    // The read tag is unused because WQE reads return in request order
    // verilator lint_off UNUSEDSIGNAL
    input  nr_dma_rd_data_t rwqe_rd_data,
    // verilator lint_on UNUSEDSIGNAL

    output logic         xlat_req_valid,
    input  logic         xlat_req_ready,
    output nr_xlat_req_t xlat_req,

    // A request taken, and an entry whose requests are all issued
    output logic                       issue,
    output logic [$clog2(Entries)-1:0] issue_index,
    output logic                       finish,
    output logic [$clog2(Entries)-1:0] finish_index,
    output logic                       finish_error,
    output logic [                1:0] finish_error_kind,

    // Receive WQE identifier for the completion
    output logic                       wr_id_we,
    output logic [$clog2(Entries)-1:0] wr_id_index,
    output logic [               63:0] wr_id_wdata
);

  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned Segments = 20;
  localparam int unsigned MaxSge = MAX_SGE;
  localparam logic [1:0] ErrNone = 2'd0;
  localparam logic [1:0] ErrAccess = 2'd1;
  localparam logic [1:0] ErrLength = 2'd2;


  typedef enum logic [3:0] {
    X_IDLE,
    X_CAPTURE,
    X_AFTER_CAPTURE,
    X_WALK_SUM,
    X_WALK_CUT,
    X_WALK_ADDR,
    X_WALK_HIGH,
    X_WRITE,
    X_REQUEST,
    X_FINISH
  } nr_rsp_xlat_state_e;

  nr_rsp_xlat_state_e                       x_state_q;
  // The message offset is copied into the walk cursor when the entry is taken
  // verilator lint_off UNUSEDSIGNAL
  work_t                                    x_work_q;
  // verilator lint_on UNUSEDSIGNAL
  logic               [Segments-1:0][127:0] segment_q;
  logic               [         2:0]        beat_q;
  logic               [         4:0]        sge_index_q;
  logic               [        31:0]        prefix_q;
  logic               [        31:0]        segment_end_q;
  logic               [        31:0]        cursor_q;
  logic               [        31:0]        stop_q;
  logic               [        31:0]        piece_end_q;
  logic               [        31:0]        piece_offset_q;
  logic               [        32:0]        va_low_q;
  logic                                     walk_more_q;
  logic                                     x_error_q;
  logic               [         1:0]        x_error_kind_q;
  logic                                     x_request_valid_q;
  nr_xlat_req_t                             x_request_q;
  logic                                     x_issue;
  logic                                     x_finish;
  logic               [         7:0]        num_sge;
  nr_sge_t                                  sge;

  assign num_sge = segment_q[0][71:64];
  assign sge = nr_sge_t'(segment_q[5'(sge_index_q)+5'd1]);
  assign pop = (x_state_q == X_IDLE) && head_valid;
  assign x_issue = x_request_valid_q && xlat_req_ready;
  assign x_finish = (x_state_q == X_FINISH) || (x_state_q == X_REQUEST && x_issue && !walk_more_q);

  assign rwqe_rd_data_ready = (x_state_q == X_CAPTURE);
  assign wr_id_we = rwqe_rd_data_valid && rwqe_rd_data_ready && (beat_q == '0);
  assign wr_id_wdata = rwqe_rd_data.data[63:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_state_q         <= X_IDLE;
      x_request_valid_q <= 1'b0;
      beat_q            <= '0;
      x_error_q         <= 1'b0;
      x_error_kind_q    <= ErrNone;
    end else begin
      unique case (x_state_q)
        X_IDLE: begin
          x_error_q <= 1'b0;
          beat_q    <= '0;
          // A Write without a receive WQE asks for its translation at once,
          // so plain Writes take two cycles each.
          if (head_valid) begin
            if (head.need_rwqe) begin
              x_state_q <= X_CAPTURE;
            end else if (head.place_write && !poison[head.index]) begin
              x_request_valid_q <= 1'b1;
              x_state_q         <= X_REQUEST;
            end else begin
              x_state_q <= X_FINISH;
            end
          end
        end
        X_CAPTURE: begin
          if (rwqe_rd_data_valid) begin
            beat_q <= beat_q + 1'b1;
            if (rwqe_rd_data.error) begin
              x_error_q      <= 1'b1;
              x_error_kind_q <= ErrAccess;
            end
            if (rwqe_rd_data.last) begin
              x_state_q <= X_AFTER_CAPTURE;
            end
          end
        end
        X_AFTER_CAPTURE: begin
          if (poison[x_work_q.index] || x_error_q) begin
            x_state_q <= X_FINISH;
          end else if (x_work_q.place_send) begin
            if (num_sge > 8'(MaxSge)) begin
              x_error_q      <= 1'b1;
              x_error_kind_q <= ErrLength;
              x_state_q      <= X_FINISH;
            end else begin
              x_state_q <= X_WALK_SUM;
            end
          end else if (x_work_q.place_write) begin
            x_state_q <= X_WRITE;
          end else begin
            x_state_q <= X_FINISH;
          end
        end
        X_WALK_SUM: begin
          if (8'(sge_index_q) == num_sge) begin
            x_error_q      <= 1'b1;
            x_error_kind_q <= ErrLength;
            x_state_q      <= X_FINISH;
          end else begin
            x_state_q <= X_WALK_CUT;
          end
        end
        X_WALK_CUT:  x_state_q <= (segment_end_q > cursor_q) ? X_WALK_ADDR : X_WALK_SUM;
        X_WALK_ADDR: x_state_q <= X_WALK_HIGH;
        X_WALK_HIGH: begin
          x_request_valid_q <= 1'b1;
          x_state_q         <= X_REQUEST;
        end
        X_WRITE: begin
          x_state_q         <= poison[x_work_q.index] ? X_FINISH : X_REQUEST;
          x_request_valid_q <= !poison[x_work_q.index];
        end
        X_REQUEST: begin
          if (x_issue) begin
            x_request_valid_q <= 1'b0;
            x_state_q         <= walk_more_q ? X_WALK_SUM : X_IDLE;
          end
        end
        X_FINISH:    x_state_q <= X_IDLE;
        default:     x_state_q <= X_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    unique case (x_state_q)
      X_IDLE: begin
        if (head_valid) begin
          x_work_q           <= head;
          sge_index_q        <= '0;
          prefix_q           <= '0;
          cursor_q           <= head.position;
          stop_q             <= head.position + 32'(head.pay_len);
          walk_more_q        <= 1'b0;
          x_request_q.slot   <= head.slot;
          x_request_q.key    <= head.rkey;
          x_request_q.pd     <= head.pd;
          x_request_q.access <= 4'(1 << ACC_REMOTE_WRITE);
          x_request_q.va     <= head.va;
          x_request_q.len    <= 32'(head.pay_len);
          x_request_q.tag    <= TAG_W'(head.index);
        end
      end
      X_CAPTURE: begin
        if (rwqe_rd_data_valid) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (4 * int'(beat_q) + lane < Segments) begin
              segment_q[4*beat_q+3'(lane)] <= rwqe_rd_data.data[128*lane+:128];
            end
          end
        end
      end
      X_WALK_SUM: segment_end_q <= prefix_q + sge.length;
      X_WALK_CUT: begin
        if (segment_end_q > cursor_q) begin
          piece_end_q    <= (segment_end_q < stop_q) ? segment_end_q : stop_q;
          piece_offset_q <= cursor_q - prefix_q;
        end else begin
          prefix_q    <= segment_end_q;
          sge_index_q <= sge_index_q + 1'b1;
        end
      end
      X_WALK_ADDR: begin
        va_low_q           <= {1'b0, sge.addr[31:0]} + {1'b0, piece_offset_q};
        x_request_q.len    <= piece_end_q - cursor_q;
        x_request_q.key    <= sge.lkey;
        x_request_q.access <= 4'(1 << ACC_LOCAL_WRITE);
      end
      X_WALK_HIGH: begin
        x_request_q.slot <= x_work_q.slot;
        x_request_q.pd   <= x_work_q.pd;
        x_request_q.tag  <= TAG_W'(x_work_q.index);
        x_request_q.va   <= {sge.addr[63:32] + 32'(va_low_q[32]), va_low_q[31:0]};
        walk_more_q      <= (piece_end_q != stop_q);
        cursor_q         <= piece_end_q;
        prefix_q         <= segment_end_q;
        sge_index_q      <= sge_index_q + 1'b1;
      end
      X_WRITE: begin
        x_request_q.slot   <= x_work_q.slot;
        x_request_q.key    <= x_work_q.rkey;
        x_request_q.pd     <= x_work_q.pd;
        x_request_q.access <= 4'(1 << ACC_REMOTE_WRITE);
        x_request_q.va     <= x_work_q.va;
        x_request_q.len    <= 32'(x_work_q.pay_len);
        x_request_q.tag    <= TAG_W'(x_work_q.index);
        walk_more_q        <= 1'b0;
      end
      default:    ;
    endcase
  end

  assign xlat_req_valid    = x_request_valid_q;
  assign xlat_req          = x_request_q;


  assign issue             = x_issue;
  assign issue_index       = IndexW'(x_request_q.tag);
  assign finish            = x_finish;
  assign finish_index      = x_work_q.index;
  assign finish_error      = x_error_q;
  assign finish_error_kind = x_error_kind_q;
  assign wr_id_index       = x_work_q.index;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  request_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xlat_req_valid && !xlat_req_ready |=> xlat_req_valid && $stable(
      xlat_req
  ))
  else $error("nr_rsp_xlat translation request changed under stall");

  data_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rwqe_rd_data_valid && rwqe_rd_data_ready |-> x_work_q.need_rwqe)
  else $error("nr_rsp_xlat WQE data for an entry that did not read one");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
