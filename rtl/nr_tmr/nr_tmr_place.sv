// =============================================================================
// nr_tmr_place.sv
// Timer wheel level and bucket placement
// =============================================================================

module nr_tmr_place #(
    parameter  int unsigned TimeW   = 34,
    parameter  int unsigned SpanW   = 24,
    parameter  int unsigned Levels  = 4,
    parameter  int unsigned BucketW = 6,
    localparam int unsigned LevelW  = (Levels > 1) ? $clog2(Levels) : 1
) (
    // Deadline less the cursor, the deadline, and the cursor plus one step
    // and plus the span
    input logic [TimeW-1:0] delta,
    input logic [TimeW-1:0] deadline,
    input logic [TimeW-1:0] next_step,
    input logic [TimeW-1:0] span_step,

    output logic               delta_positive,
    output logic [ LevelW-1:0] level,
    output logic [BucketW-1:0] bucket,
    output logic [  TimeW-1:0] drain
);

  logic             delta_beyond;
  logic [SpanW-1:0] target_delta;
  logic [TimeW-1:0] target;

  // A deadline already reached goes to the next step's bucket, and one past
  // the span is parked at the top level's furthest bucket
  assign delta_positive = !delta[TimeW-1] && (delta != '0);
  assign delta_beyond   = delta_positive && (|delta[TimeW-2:SpanW]);

  always_comb begin
    if (!delta_positive) begin
      target_delta = SpanW'(1);
      target       = next_step;
    end else if (delta_beyond) begin
      target_delta = '1;
      target       = span_step;
    end else begin
      target_delta = delta[SpanW-1:0];
      target       = deadline;
    end

    level = '0;
    for (int unsigned index = 1; index < Levels; index++) begin
      if ((target_delta >> (BucketW * index)) != '0) begin
        level = LevelW'(index);
      end
    end

    bucket = target[BucketW-1:0];
    drain  = target;
    for (int unsigned index = 1; index < Levels; index++) begin
      if (level == LevelW'(index)) begin
        bucket = target[BucketW*index+:BucketW];
        drain  = target & ~TimeW'((64'd1 << (BucketW * index)) - 1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  always_comb begin
    if (delta_positive && !delta_beyond) begin
      drain_not_after_deadline : assert (drain <= deadline);
    end
  end
`endif

endmodule
