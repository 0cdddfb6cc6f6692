-- =============================================================================
-- nr_rsp_pipe.m
-- Responder slice pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  PSN_SPACE       : 4;
  HALF_SPACE      : 2;
  MSN_SPACE       : 2;
  RQ_INDEX_SPACE  : 2;
  RQ_DEPTH        : 1;
  READ_RESPONSES  : 2;
  FIFO_DEPTH      : 2;
  PLACE_DEPTH     : 2;
  WRITE_ERRORS    : 1;

  -- Pipeline variants, shipped values
  ISSUE_WAITS_FOR_S2  : true;
  FORWARD_FROM_S2     : true;
  FORWARD_FROM_S3     : true;
  ACK_WAITS_FOR_WRITE : true;

type
  slot_t     : scalarset(2);
  psn_t      : 0..PSN_SPACE - 1;
  msn_t      : 0..MSN_SPACE - 1;
  rq_index_t : 0..RQ_INDEX_SPACE - 1;
  value_t    : 0..3;
  kind_t     : enum { SEND, READ, DOORBELL };
  outcome_t  : enum { EXECUTED, DUPLICATE_ACK, SEQUENCE_NAK, NAK_SUPPRESSED, RNR_NAK, PRODUCER_SET,
                     DROPPED };
  place_index_t : 0..PLACE_DEPTH - 1;

  slice_t : record
    epsn        : psn_t;
    msn         : msn_t;
    nak_sent    : boolean;
    rq_consumer : rq_index_t;
    rq_producer : rq_index_t;
  end;

  -- value is the PSN of a request or the producer index of a doorbell
  op_t : record
    slot  : slot_t;
    kind  : kind_t;
    value : value_t;
  end;

  stage_t : record
    valid   : boolean;
    op      : op_t;
    data    : slice_t;
    outcome : outcome_t;
    dropped : boolean;
  end;

  -- Placement queue entry. An executed Send has one payload write, and
  -- every packet with a response obligation asks for it to be sent.
  entry_t : record
    slot       : slot_t;
    responds   : boolean;
    write_open : boolean;
    failed     : boolean;
    acked      : boolean;
    poisoned   : boolean;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  fifo_count      : 0..FIFO_DEPTH;
  s0              : stage_t;
  s1              : stage_t;
  s2              : stage_t;
  s3              : stage_t;
  ram             : array [slot_t] of slice_t;
  place_count     : 0..PLACE_DEPTH;
  place           : array [place_index_t] of entry_t;
  latched         : array [slot_t] of boolean;
  errors_left     : 0..WRITE_ERRORS;

  -- checker only
  reference       : array [slot_t] of slice_t;
  driver_producer : array [slot_t] of rq_index_t;

-- -----------------------------------------------------------------------------
-- Request checks, shared by S2 and the sequential responder
-- -----------------------------------------------------------------------------

procedure Check(s : slice_t; op : op_t; dropped : boolean; var next : slice_t;
                var outcome : outcome_t);
var
  distance : psn_t;
begin
  next := s;
  if dropped & op.kind != DOORBELL then
    outcome := DROPPED;
    return;
  end;
  if op.kind = DOORBELL then
    next.rq_producer := op.value;
    outcome := PRODUCER_SET;
    return;
  end;

  distance := (op.value + PSN_SPACE - s.epsn) % PSN_SPACE;
  if distance = 0 then
    next.nak_sent := false;
    if op.kind = SEND & s.rq_producer = s.rq_consumer then
      next.nak_sent := true;
      outcome := RNR_NAK;
    else
      if op.kind = READ then
        next.epsn := (s.epsn + READ_RESPONSES) % PSN_SPACE;
      else
        next.epsn := (s.epsn + 1) % PSN_SPACE;
      end;
      next.msn := (s.msn + 1) % MSN_SPACE;
      if op.kind = SEND then
        next.rq_consumer := (s.rq_consumer + 1) % RQ_INDEX_SPACE;
      end;
      outcome := EXECUTED;
    end;
  elsif distance < HALF_SPACE then
    if s.nak_sent then
      outcome := NAK_SUPPRESSED;
    else
      next.nak_sent := true;
      outcome := SEQUENCE_NAK;
    end;
  else
    outcome := DUPLICATE_ACK;
  end;
end;

-- -----------------------------------------------------------------------------
-- Stimulus
-- -----------------------------------------------------------------------------

function Op(slot : slot_t; kind : kind_t; value : value_t) : op_t;
var
  op : op_t;
begin
  op.slot := slot;
  op.kind := kind;
  op.value := value;
  return op;
end;

-- Packets in S1 to S3, each of which will take a placement entry
function InFlight() : 0..3;
var
  count : 0..3;
begin
  count := 0;
  if s1.valid & s1.op.kind != DOORBELL then count := count + 1; end;
  if s2.valid & s2.op.kind != DOORBELL then count := count + 1; end;
  if s3.valid & s3.op.kind != DOORBELL then count := count + 1; end;
  return count;
end;

-- The placement queue has room for every packet that can still hand off,
-- and for one more.
function PlaceRoom() : boolean;
begin
  return PLACE_DEPTH - place_count > InFlight();
end;

-- A descriptor enters S0 only while S2 is empty, so its read never meets
-- the write of the one ahead of it.
function IssueNow() : boolean;
begin
  return !s0.valid & fifo_count > 0 & (!ISSUE_WAITS_FOR_S2 | !s2.valid) & PlaceRoom();
end;

-- The FIFO never looks at a descriptor, so its contents are chosen as it
-- leaves for S0. This covers every order and spacing with far fewer states.
-- The driver rings the RQ doorbell with its next producer index and never
-- posts more than RQ_DEPTH WQEs ahead of what the responder consumed.
function IssueAllowed(op : op_t) : boolean;
var
  posted : rq_index_t;
begin
  if !IssueNow() then
    return false;
  end;
  -- Every packet of a latched slot is dropped alike, so one stands for all
  if latched[op.slot] then
    return op.kind = SEND & op.value = 0;
  end;
  if op.kind != DOORBELL then
    return true;
  end;
  posted := (driver_producer[op.slot] + RQ_INDEX_SPACE - reference[op.slot].rq_consumer) % RQ_INDEX_SPACE;
  return op.value = (driver_producer[op.slot] + 1) % RQ_INDEX_SPACE & posted < RQ_DEPTH;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------

procedure Cycle(arrival : boolean; issue : boolean; op : op_t);
var
  next_s0  : stage_t;
  next_s1  : stage_t;
  next_s2  : stage_t;
  next_s3  : stage_t;
  forward  : slice_t;
  expected : slice_t;
  outcome  : outcome_t;
begin
  undefine next_s0;
  undefine next_s1;
  undefine next_s2;
  undefine next_s3;
  next_s0.valid := false;
  next_s1.valid := false;
  next_s2.valid := false;
  next_s3.valid := false;

  -- one-port slice RAM
  if s0.valid & s3.valid then
    error "slice RAM read and written in the same cycle";
  end;

  -- S0 read
  if s0.valid then
    next_s1.valid := true;
    next_s1.op := s0.op;
    next_s1.data := ram[s0.op.slot];
  end;

  -- S1 forwarding mux, newest wins
  if s1.valid then
    forward := s1.data;
    if FORWARD_FROM_S3 & s3.valid then
      cover s3.op.slot != s1.op.slot "S3 writes the other QP while S1 has data";
      if s3.op.slot = s1.op.slot then
        cover s3.op.kind = DOORBELL & s1.op.kind = SEND "doorbell forwarded to a Send";
        cover s3.outcome = RNR_NAK "RNR NAK state forwarded";
        forward := s3.data;
      end;
    end;
    if FORWARD_FROM_S2 & s2.valid then
      if s2.op.slot = s1.op.slot then
        Check(s2.data, s2.op, latched[s2.op.slot], forward, outcome);
      end;
    end;
    next_s2.valid := true;
    next_s2.op := s1.op;
    next_s2.data := forward;
  end;

  -- S2 checks. The error latch drops every later packet of the slot.
  if s2.valid then
    next_s3.valid := true;
    next_s3.op := s2.op;
    next_s3.dropped := latched[s2.op.slot];
    Check(s2.data, s2.op, next_s3.dropped, next_s3.data, next_s3.outcome);
    cover next_s3.outcome = DROPPED "packet dropped by the error latch";
    cover next_s3.outcome = SEQUENCE_NAK "sequence-error NAK";
    cover next_s3.outcome = NAK_SUPPRESSED "NAK suppressed by the NAK-sent flag";
    cover next_s3.outcome = DUPLICATE_ACK "duplicate";
    cover next_s3.outcome = RNR_NAK "RNR NAK";
    cover next_s3.outcome = EXECUTED & s2.op.kind = READ "Read executed";
  end;

  -- S3 write, compared with the sequential responder
  if s3.valid then
    ram[s3.op.slot] := s3.data;
    Check(reference[s3.op.slot], s3.op, s3.dropped, expected, outcome);
    assert s3.outcome = outcome "pipeline response differs from the sequential responder";
    assert s3.data.epsn = expected.epsn "ePSN differs from the sequential responder";
    assert s3.data.msn = expected.msn "MSN differs from the sequential responder";
    assert s3.data.nak_sent = expected.nak_sent "NAK-sent flag differs from the sequential responder";
    assert s3.data.rq_consumer = expected.rq_consumer "RQ consumer index differs from the sequential responder";
    assert s3.data.rq_producer = expected.rq_producer "RQ producer index differs from the sequential responder";
    reference[s3.op.slot] := expected;

    -- hand-off, poisoned when the latch was set after the S2 check
    if s3.op.kind != DOORBELL then
      if place_count = PLACE_DEPTH then
        error "placement queue overflow";
      end;
      place[place_count].slot := s3.op.slot;
      place[place_count].responds := s3.outcome = EXECUTED | s3.outcome = DUPLICATE_ACK |
                                     s3.outcome = SEQUENCE_NAK | s3.outcome = RNR_NAK;
      place[place_count].write_open := s3.outcome = EXECUTED & s3.op.kind = SEND;
      place[place_count].failed := false;
      place[place_count].acked := false;
      place[place_count].poisoned := latched[s3.op.slot];
      cover latched[s3.op.slot] & !s3.dropped "packet poisoned on its way in";
      place_count := place_count + 1;
    end;
  end;

  -- issue, at most one descriptor every two cycles
  cover !s0.valid & fifo_count > 0 & s2.valid "issue held while S2 is busy";
  cover !s0.valid & fifo_count > 0 & !s2.valid & !PlaceRoom() "issue held for placement room";
  cover fifo_count = FIFO_DEPTH "input FIFO full";
  if issue then
    next_s0.valid := true;
    next_s0.op := op;
    fifo_count := fifo_count - 1;
    if op.kind = DOORBELL then
      driver_producer[op.slot] := op.value;
    end;
  end;

  -- input FIFO, one descriptor per cycle
  if arrival then
    fifo_count := fifo_count + 1;
  end;

  s0 := next_s0;
  s1 := next_s1;
  s2 := next_s2;
  s3 := next_s3;
end;

-- -----------------------------------------------------------------------------
-- Placement queue
-- -----------------------------------------------------------------------------

-- A write response, good or an error, for any entry with its write open
procedure WriteResponse(index : place_index_t; failed : boolean);
begin
  place[index].write_open := false;
  if failed then
    errors_left := errors_left - 1;
    place[index].failed := true;
    for later : place_index_t do
      if later >= index & later < place_count then
        if place[later].slot = place[index].slot & place[later].acked then
          error "an ACK covers a payload write that failed";
        end;
      end;
    end;
  end;
end;

-- The acknowledgement stage takes the oldest entry not yet acknowledged.
-- A failed write turns its response into a NAK, latches the error and
-- poisons every later entry of the slot.
function AckIndex() : 0..PLACE_DEPTH;
begin
  for index : place_index_t do
    if index < place_count & !place[index].acked then
      return index;
    end;
  end;
  return PLACE_DEPTH;
end;

procedure Acknowledge(index : place_index_t);
var
  slot : slot_t;
begin
  slot := place[index].slot;
  place[index].acked := true;
  if place[index].poisoned then
    return;
  end;
  if place[index].failed then
    cover true "NAK for a payload write error";
    latched[slot] := true;
    for later : place_index_t do
      if later > index & later < place_count & place[later].slot = slot then
        place[later].poisoned := true;
      end;
    end;
  elsif place[index].responds then
    if latched[slot] then
      error "response sent after the QP's write error";
    end;
    cover place_count = PLACE_DEPTH "response sent from a full placement queue";
  end;
end;

-- The oldest entries retire as soon as they are acknowledged and their
-- writes answered. Retiring at once gives the pipeline room at the earliest
-- point, and the stall rule is then checked at its tightest.
procedure Retire();
begin
  while place_count > 0 & place[0].acked & !place[0].write_open do
    for index : place_index_t do
      if index + 1 < place_count then
        place[index] := place[index + 1];
      end;
    end;
    place_count := place_count - 1;
    undefine place[place_count];
  end;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

startstate "start"
begin
  fifo_count := 0;
  undefine s0;
  undefine s1;
  undefine s2;
  undefine s3;
  s0.valid := false;
  s1.valid := false;
  s2.valid := false;
  s3.valid := false;
  place_count := 0;
  undefine place;
  errors_left := WRITE_ERRORS;
  for slot : slot_t do
    latched[slot] := false;
    ram[slot].epsn := 0;
    ram[slot].msn := 0;
    ram[slot].nak_sent := false;
    ram[slot].rq_consumer := 0;
    ram[slot].rq_producer := 0;
    reference[slot] := ram[slot];
    driver_producer[slot] := 0;
  end;
end;

-- -----------------------------------------------------------------------------
-- Clock
-- -----------------------------------------------------------------------------

ruleset arrival : boolean do
  ruleset slot : slot_t; kind : kind_t; value : value_t do
    rule "cycle with an issue"
      IssueAllowed(Op(slot, kind, value)) & (!arrival | fifo_count < FIFO_DEPTH)
    ==>
    begin
      Cycle(arrival, true, Op(slot, kind, value));
    end;
  end;

  rule "cycle without an issue"
    !IssueNow() & (!arrival | fifo_count < FIFO_DEPTH)
  ==>
  var
    none : op_t;
  begin
    undefine none;
    Cycle(arrival, false, none);
  end;
end;

-- The placement queue works between clock rules, which covers every
-- spacing of write responses, acknowledgements and retirements.
ruleset index : place_index_t; failed : boolean do
  rule "write response"
    index < place_count & place[index].write_open & (!failed | errors_left > 0)
  ==>
  begin
    cover failed & index > 0 "write error behind an older entry";
    WriteResponse(index, failed);
    Retire();
  end;
end;

rule "acknowledge"
  AckIndex() < PLACE_DEPTH &
  (!ACK_WAITS_FOR_WRITE | !place[AckIndex()].write_open)
==>
begin
  Acknowledge(AckIndex());
  Retire();
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------

invariant "S1 and S2 never both hold a descriptor"
  !(s1.valid & s2.valid);

invariant "a waiting descriptor issues two cycles after the one ahead"
  (fifo_count > 0 & s1.valid & PlaceRoom()) -> IssueNow();

invariant "drained RAM matches the sequential responder"
  (fifo_count = 0 & !s0.valid & !s1.valid & !s2.valid & !s3.valid)
  -> forall slot : slot_t do
       ram[slot].epsn = reference[slot].epsn
       & ram[slot].msn = reference[slot].msn
       & ram[slot].nak_sent = reference[slot].nak_sent
       & ram[slot].rq_consumer = reference[slot].rq_consumer
       & ram[slot].rq_producer = reference[slot].rq_producer
     end;
