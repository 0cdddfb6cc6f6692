-- =============================================================================
-- nr_retry.m
-- Go-back-N retry protocol of one RC queue pair
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------

const
  PSN_SPACE      : 8;
  HALF_SPACE     : 4;
  START_PSN      : 6;
  PSN_COUNT      : 8;
  WR_COUNT       : 5;
  ATOMIC_COUNT   : 2;
  RETRY_LIMIT    : 3;
  RNR_LIMIT      : 2;
  FAULT_BUDGET   : 4;
  CHANNEL_DEPTH  : 3;
  QUEUE_DEPTH    : 3;

  -- Rule variants, shipped values. PENDING_RULE 0 ends a restart at the
  -- recovery PSN, 1 at the first advance, 2 also at any ACK at or past P.
  HALF_SPACE_LIMIT   : true;
  PENDING_DROPS_RNR  : false;
  PENDING_RULE       : 0;
  RNR_STOPS_TIMER    : true;
  RNR_DROPS_NAKS     : true;
  RNR_SETS_NAK_SENT  : true;

  -- Fatal NAKs are left out of the shipped run to keep it within its time,
  -- and checked in a run of their own with a smaller fault budget
  FATAL_NAK          : false;
  RNR_DROPS_FATAL    : false;

type
  psn_t       : 0..PSN_COUNT;
  wire_t      : 0..PSN_SPACE - 1;
  wr_t        : 0..WR_COUNT - 1;
  wr_count_t  : 0..WR_COUNT;
  slot_t      : 0..QUEUE_DEPTH;
  value_t     : 0..ATOMIC_COUNT;
  op_t        : enum { SEND, READ, WRITE, ATOMIC };
  request_t   : enum { SEND_ONLY, WRITE_FIRST, WRITE_LAST, READ_REQUEST, ATOMIC_REQUEST };
  response_t  : enum { ACK, NAK_SEQUENCE, NAK_RNR, NAK_FATAL, READ_RESPONSE, ATOMIC_ACK };
  class_t     : enum { EXPECTED, DUPLICATE, AHEAD };

  request_message_t : record
    kind : request_t;
    psn  : psn_t;
  end;

  response_message_t : record
    kind  : response_t;
    psn   : psn_t;
    value : value_t;
  end;

  -- A Read entry streams psn up to last
  entry_t : record
    kind  : response_t;
    first : psn_t;
    psn   : psn_t;
    last  : psn_t;
    value : value_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------

var
  -- requester
  send_psn          : psn_t;
  next_psn          : psn_t;
  sent_high         : psn_t;
  unacked_psn       : psn_t;
  completed         : wr_count_t;
  restart_pending   : boolean;
  recovery_psn      : psn_t;
  rnr_wait          : boolean;
  rnr_woken         : boolean;
  rnr_infinite      : boolean;
  retry_left        : 0..RETRY_LIMIT;
  rnr_left          : 0..RNR_LIMIT;
  qp_error          : boolean;

  -- responder
  expected_psn      : psn_t;
  nak_sent          : boolean;
  in_write          : boolean;
  receive_posted    : boolean;
  receive_used      : boolean;
  atomic_memory     : value_t;
  saved_value       : array [psn_t] of value_t;
  executed          : array [psn_t] of boolean;
  queue             : array [0..QUEUE_DEPTH - 1] of entry_t;
  queue_count       : slot_t;
  responder_error   : boolean;

  -- link
  request_channel   : array [0..CHANNEL_DEPTH - 1] of request_message_t;
  request_count     : 0..CHANNEL_DEPTH;
  response_channel  : array [0..CHANNEL_DEPTH - 1] of response_message_t;
  response_count    : 0..CHANNEL_DEPTH;

  -- checker only
  faults_used       : 0..FAULT_BUDGET;
  wait_losses       : 0..FAULT_BUDGET;
  wait_lost         : boolean;
  counted_failures  : 0..2 * FAULT_BUDGET;
  retries_in_a_row  : 0..RETRY_LIMIT;
  rnr_in_a_row      : 0..RNR_LIMIT;
  fatal_delivered   : boolean;

-- -----------------------------------------------------------------------------
-- Workload: Send, Read of three responses, two-packet Write, two Atomics
-- -----------------------------------------------------------------------------

function WrOf(p : psn_t) : wr_t;
begin
  if p = 0 then return 0;
  elsif p <= 3 then return 1;
  elsif p <= 5 then return 2;
  elsif p = 6 then return 3;
  else return 4;
  end;
end;

function OpOf(w : wr_t) : op_t;
begin
  if w = 0 then return SEND;
  elsif w = 1 then return READ;
  elsif w = 2 then return WRITE;
  else return ATOMIC;
  end;
end;

function FirstOf(w : wr_t) : psn_t;
begin
  if w = 0 then return 0;
  elsif w = 1 then return 1;
  elsif w = 2 then return 4;
  elsif w = 3 then return 6;
  else return 7;
  end;
end;

function LastOf(w : wr_t) : psn_t;
begin
  if w = 0 then return 0;
  elsif w = 1 then return 3;
  elsif w = 2 then return 5;
  elsif w = 3 then return 6;
  else return 7;
  end;
end;

-- Both Atomics add one to the same word, so each returns its own position.
function AtomicIndex(p : psn_t) : value_t;
begin
  return p - FirstOf(3);
end;

-- -----------------------------------------------------------------------------
-- PSN arithmetic
-- -----------------------------------------------------------------------------

-- The protocol sees only Wire(p). The absolute PSN p is kept so that the
-- checker can tell when the wire arithmetic misreads a packet.
function Wire(p : psn_t) : wire_t;
begin
  return (START_PSN + p) % PSN_SPACE;
end;

function Distance(a : wire_t; b : wire_t) : wire_t;
begin
  return (a + PSN_SPACE - b) % PSN_SPACE;
end;

function WindowLimit() : psn_t;
begin
  if HALF_SPACE_LIMIT then
    return HALF_SPACE;
  else
    return PSN_COUNT;
  end;
end;

-- -----------------------------------------------------------------------------
-- Link
-- -----------------------------------------------------------------------------

procedure PushRequest(m : request_message_t);
begin
  assert request_count < CHANNEL_DEPTH "request channel overflow";
  request_channel[request_count] := m;
  request_count := request_count + 1;
end;

procedure PopRequest();
begin
  for i := 1 to CHANNEL_DEPTH - 1 do
    if i < request_count then
      request_channel[i - 1] := request_channel[i];
    end;
  end;
  request_count := request_count - 1;
  undefine request_channel[request_count];
end;

procedure PushResponse(m : response_message_t);
begin
  assert response_count < CHANNEL_DEPTH "response channel overflow";
  response_channel[response_count] := m;
  response_count := response_count + 1;
end;

procedure PopResponse();
begin
  for i := 1 to CHANNEL_DEPTH - 1 do
    if i < response_count then
      response_channel[i - 1] := response_channel[i];
    end;
  end;
  response_count := response_count - 1;
  undefine response_channel[response_count];
end;

-- -----------------------------------------------------------------------------
-- Requester
-- -----------------------------------------------------------------------------

function RequestKind(p : psn_t) : request_t;
var
  w : wr_t;
begin
  w := WrOf(p);
  if OpOf(w) = SEND then return SEND_ONLY;
  elsif OpOf(w) = READ then return READ_REQUEST;
  elsif OpOf(w) = ATOMIC then return ATOMIC_REQUEST;
  elsif p = FirstOf(w) then return WRITE_FIRST;
  else return WRITE_LAST;
  end;
end;

-- A new message is held back while its PSNs would take the span from the
-- oldest unacknowledged PSN past the window limit.
function CanSend() : boolean;
var
  w : wr_t;
begin
  if qp_error | (rnr_wait & !rnr_woken) | request_count = CHANNEL_DEPTH |
     send_psn = PSN_COUNT then
    return false;
  end;
  w := WrOf(send_psn);
  if send_psn = next_psn & send_psn = FirstOf(w) then
    cover LastOf(w) + 1 - unacked_psn > WindowLimit() "window holds a message back";
    return LastOf(w) + 1 - unacked_psn <= WindowLimit();
  end;
  return true;
end;

procedure CheckExecuted(w : wr_t);
begin
  if OpOf(w) != READ then
    for p := 0 to PSN_COUNT - 1 do
      if p >= FirstOf(w) & p <= LastOf(w) then
        assert executed[p] "WR completed before the responder executed it";
      end;
    end;
  end;
end;

procedure EndPending();
begin
  restart_pending := false;
  undefine recovery_psn;
end;

procedure EnterError();
begin
  qp_error := true;
  completed := WR_COUNT;
  undefine send_psn;
  undefine next_psn;
  undefine sent_high;
  undefine unacked_psn;
  undefine retry_left;
  undefine rnr_left;
  undefine retries_in_a_row;
  undefine rnr_in_a_row;
  EndPending();
  rnr_wait := false;
  rnr_woken := false;
  wait_lost := false;
end;

-- Every advance reloads both counters
procedure AdvanceUnacked();
begin
  unacked_psn := unacked_psn + 1;
  if restart_pending then
    if PENDING_RULE != 0 | Wire(unacked_psn) = Wire(recovery_psn) then
      EndPending();
    end;
  end;
  retry_left := RETRY_LIMIT;
  retries_in_a_row := 0;
  if !rnr_infinite then
    rnr_left := RNR_LIMIT;
    rnr_in_a_row := 0;
  end;
  while completed < WR_COUNT & unacked_psn > LastOf(completed) do
    CheckExecuted(completed);
    completed := completed + 1;
  end;
end;

procedure GoBack();
var
  w : wr_t;
begin
  w := WrOf(unacked_psn);
  cover OpOf(w) = WRITE & unacked_psn != FirstOf(w) "restart inside a Write";
  cover OpOf(w) = READ & unacked_psn != FirstOf(w) "restart inside a Read";
  send_psn := unacked_psn;
  restart_pending := true;
  recovery_psn := next_psn;
end;

-- Timeout, sequence-error NAK or implicit NAK
-- A responder in Error answers nothing, so the timeouts that follow its
-- fatal NAK need no fault of their own
procedure RetryFailure();
begin
  assert !fatal_delivered "retry counted after a fatal NAK arrived";
  if !responder_error then
    assert counted_failures < faults_used + wait_losses "retry counted without a fault";
    counted_failures := counted_failures + 1;
  end;
  if retry_left = 0 then
    assert retries_in_a_row = RETRY_LIMIT "Error before the programmed retries";
    cover true "Error after the last retry";
    EnterError();
  else
    retry_left := retry_left - 1;
    retries_in_a_row := retries_in_a_row + 1;
    GoBack();
  end;
end;

-- An RNR NAK releases the NAKed message and every later one. The requester
-- keeps only the message's first PSN, sends from it again after the wait,
-- and holds nothing outstanding meanwhile.
procedure Rewind();
var
  first : psn_t;
begin
  first := FirstOf(WrOf(unacked_psn));
  send_psn := first;
  next_psn := first;
  unacked_psn := first;
  rnr_wait := true;
  rnr_woken := false;
  wait_lost := false;
end;

procedure RnrFailure();
begin
  if restart_pending then
    cover true "RNR NAK ends a pending restart";
    EndPending();
  end;
  if rnr_infinite then
    cover true "RNR wait with infinite retries";
    Rewind();
  elsif rnr_left = 0 then
    assert rnr_in_a_row = RNR_LIMIT "Error before the programmed RNR retries";
    cover true "Error after the last RNR retry";
    EnterError();
  else
    rnr_left := rnr_left - 1;
    rnr_in_a_row := rnr_in_a_row + 1;
    Rewind();
  end;
end;

-- Retire Send and Write PSNs below limit. Stops on a Read or Atomic whose
-- response is missing, which is an implicit NAK.
procedure RetireBelow(limit : psn_t; var blocked : boolean);
var
  done : boolean;
begin
  blocked := false;
  done := false;
  while !done do
    if unacked_psn >= limit then
      done := true;
    elsif OpOf(WrOf(unacked_psn)) = READ | OpOf(WrOf(unacked_psn)) = ATOMIC then
      blocked := true;
      done := true;
    else
      AdvanceUnacked();
    end;
  end;
end;

procedure RequesterTake(m : response_message_t);
var
  distance    : wire_t;
  outstanding : wire_t;
  p           : psn_t;
  blocked     : boolean;
begin
  if qp_error then
    return;
  end;

  -- A fatal NAK acts in every state, the RNR wait and a pending restart
  -- included. The rule variant drops it during the RNR wait.
  cover !FATAL_NAK | (m.kind = NAK_FATAL & rnr_wait) "fatal NAK during the RNR wait";
  cover !FATAL_NAK | (m.kind = NAK_FATAL & restart_pending) "fatal NAK ends a pending restart";
  if m.kind = NAK_FATAL then
    fatal_delivered := true;
    if rnr_wait & RNR_DROPS_FATAL then
      return;
    end;
    EnterError();
    return;
  end;

  -- During the RNR wait every response is dropped. The rule variant lets a
  -- sequence-error NAK of a packet sent before the rewind restart the QP.
  -- A response to a request the responder executed is lost to the requester
  -- as if dropped, once per wait. It can only follow a fault that let a
  -- copy of the NAKed request through.
  if rnr_wait then
    cover m.kind = NAK_RNR "repeated RNR NAK during the RNR wait";
    if m.kind != NAK_RNR & m.kind != NAK_SEQUENCE & m.psn >= unacked_psn & !wait_lost then
      cover true "response of an executed request dropped in the RNR wait";
      wait_lost := true;
      if wait_losses < FAULT_BUDGET then
        wait_losses := wait_losses + 1;
      end;
    end;
    if m.kind = NAK_SEQUENCE & !RNR_DROPS_NAKS then
      RetryFailure();
    end;
    return;
  end;

  -- classify against the outstanding span. Only a packet sent before an RNR
  -- rewind draws a response past the next new PSN, and it is dropped.
  distance := Distance(Wire(m.psn), Wire(unacked_psn));
  outstanding := Distance(Wire(next_psn), Wire(unacked_psn));
  if m.psn >= next_psn then
    assert m.psn < sent_high "response beyond every PSN sent";
    assert distance >= outstanding "response to a released packet read as current";
    cover true "response to a packet sent before the RNR rewind";
    return;
  end;
  if distance < outstanding then
    p := unacked_psn + distance;
    assert p = m.psn "stale response read as current";
  elsif distance >= PSN_SPACE - HALF_SPACE then
    assert m.psn < unacked_psn "current response read as stale";
    return;
  else
    error "response beyond every PSN sent";
  end;

  -- rule as first written
  if restart_pending & PENDING_RULE = 2 then
    if m.kind = ACK then
      EndPending();
    elsif m.kind = READ_RESPONSE & p != unacked_psn then
      return;
    end;
  end;

  -- a response acknowledges every PSN below it
  if m.kind = ACK then
    RetireBelow(p + 1, blocked);
  else
    RetireBelow(p, blocked);
  end;

  -- While a restart is pending, sequence-error and implicit NAKs only
  -- acknowledge, because go-back-N resends those PSNs. One at or past the
  -- recovery PSN answers a packet first sent after the restart and acts.
  if blocked | m.kind = NAK_SEQUENCE then
    cover blocked & m.kind = ACK "implicit NAK from an ACK";
    cover blocked & m.kind = READ_RESPONSE "implicit NAK from a read-response gap";
    cover restart_pending "NAK dropped while a restart is pending";
    if !restart_pending then
      RetryFailure();
    elsif PENDING_RULE = 0 & m.psn >= recovery_psn then
      cover true "NAK past the recovery PSN during a restart";
      RetryFailure();
    end;
  elsif m.kind = NAK_RNR then
    if !(restart_pending & PENDING_DROPS_RNR) then
      RnrFailure();
    end;
  elsif m.kind = READ_RESPONSE then
    if OpOf(WrOf(p)) != READ then
      error "read response for a PSN that is not a Read";
    end;
    AdvanceUnacked();
  elsif m.kind = ATOMIC_ACK then
    if OpOf(WrOf(p)) != ATOMIC then
      error "atomic acknowledge for a PSN that is not an Atomic";
    end;
    assert m.value = AtomicIndex(p) "Atomic returned a value other than its original";
    AdvanceUnacked();
  end;
end;

-- -----------------------------------------------------------------------------
-- Responder
-- -----------------------------------------------------------------------------

function Classify(q : wire_t; e : wire_t) : class_t;
begin
  if q = e then
    return EXPECTED;
  elsif Distance(q, e) < HALF_SPACE then
    return AHEAD;
  else
    return DUPLICATE;
  end;
end;

function ReadEnd(p : psn_t) : psn_t;
begin
  return LastOf(WrOf(p));
end;

function InProgressRead(q : psn_t) : slot_t;
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < queue_count then
      if queue[i].kind = READ_RESPONSE then
        if Distance(Wire(q), Wire(queue[i].first)) <= Distance(Wire(queue[i].last), Wire(queue[i].first)) then
          return i;
        end;
      end;
    end;
  end;
  return QUEUE_DEPTH;
end;

function ReadOrAtomicQueued() : boolean;
begin
  for i := 0 to QUEUE_DEPTH - 1 do
    if i < queue_count then
      if queue[i].kind = READ_RESPONSE | queue[i].kind = ATOMIC_ACK then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Other duplicate Reads and Atomics wait until the QP has no Read or Atomic
-- entry left, so their ring read follows every ring write.
function ResponderReady() : boolean;
var
  m : request_message_t;
begin
  if request_count = 0 | queue_count = QUEUE_DEPTH then
    return false;
  end;
  m := request_channel[0];
  if Classify(Wire(m.psn), Wire(expected_psn)) = DUPLICATE then
    if m.kind = ATOMIC_REQUEST then
      return !ReadOrAtomicQueued();
    elsif m.kind = READ_REQUEST & InProgressRead(m.psn) = QUEUE_DEPTH then
      return !ReadOrAtomicQueued();
    end;
  end;
  return true;
end;

procedure Append(e : entry_t);
begin
  assert queue_count < QUEUE_DEPTH "response queue overflow";
  queue[queue_count] := e;
  queue_count := queue_count + 1;
end;

procedure QueueAck(p : psn_t);
var
  e : entry_t;
begin
  if queue_count > 0 then
    if queue[queue_count - 1].kind = ACK then
      assert queue[queue_count - 1].psn <= p "coalesced ACK moved back";
      queue[queue_count - 1].psn := p;
      return;
    end;
  end;
  undefine e;
  e.kind := ACK;
  e.psn := p;
  Append(e);
end;

procedure QueueNak(kind : response_t; p : psn_t);
var
  e : entry_t;
begin
  undefine e;
  e.kind := kind;
  e.psn := p;
  Append(e);
end;

procedure QueueRead(first : psn_t; last : psn_t);
var
  e : entry_t;
begin
  undefine e;
  e.kind := READ_RESPONSE;
  e.first := first;
  e.psn := first;
  e.last := last;
  Append(e);
end;

procedure QueueAtomic(p : psn_t; value : value_t);
var
  e : entry_t;
begin
  undefine e;
  e.kind := ATOMIC_ACK;
  e.psn := p;
  e.value := value;
  Append(e);
end;

procedure Execute(p : psn_t);
begin
  assert !executed[p] "request executed twice";
  executed[p] := true;
end;

procedure ResponderTake(m : request_message_t);
var
  class : class_t;
  slot  : slot_t;
begin
  if responder_error then
    return;
  end;
  class := Classify(Wire(m.psn), Wire(expected_psn));
  if class = EXPECTED then
    assert m.psn = expected_psn "request read as expected";
  elsif class = DUPLICATE then
    assert m.psn < expected_psn "request read as duplicate";
  elsif m.kind = READ_REQUEST then
    assert m.psn > expected_psn "reissued Read classed as out of sequence";
  else
    assert m.psn > expected_psn "duplicate request classed as out of sequence";
  end;

  if class = EXPECTED then
    nak_sent := false;
    if m.kind = WRITE_LAST then
      if !in_write then
        error "Write Last outside a Write";
      end;
    elsif in_write then
      error "new message inside a Write";
    end;

    if m.kind = SEND_ONLY then
      if receive_posted & !receive_used then
        receive_used := true;
        Execute(m.psn);
        expected_psn := expected_psn + 1;
        QueueAck(m.psn);
      else
        QueueNak(NAK_RNR, m.psn);
        nak_sent := RNR_SETS_NAK_SENT;
      end;
    elsif m.kind = WRITE_FIRST then
      Execute(m.psn);
      in_write := true;
      expected_psn := expected_psn + 1;
    elsif m.kind = WRITE_LAST then
      Execute(m.psn);
      in_write := false;
      expected_psn := expected_psn + 1;
      QueueAck(m.psn);
    elsif m.kind = READ_REQUEST then
      QueueRead(m.psn, ReadEnd(m.psn));
      expected_psn := ReadEnd(m.psn) + 1;
    else
      Execute(m.psn);
      saved_value[m.psn] := atomic_memory;
      QueueAtomic(m.psn, atomic_memory);
      atomic_memory := atomic_memory + 1;
      expected_psn := expected_psn + 1;
    end;

  elsif class = DUPLICATE then
    if m.kind = READ_REQUEST then
      slot := InProgressRead(m.psn);
      if slot < QUEUE_DEPTH then
        assert queue[slot].last = ReadEnd(m.psn) "duplicate Read ends elsewhere";
        cover queue[slot].psn != m.psn "duplicate Read restarts a Read in progress";
        queue[slot].psn := m.psn;
      else
        cover true "duplicate Read executed again";
        QueueRead(m.psn, ReadEnd(m.psn));
      end;
    elsif m.kind = ATOMIC_REQUEST then
      if isundefined(saved_value[m.psn]) then
        error "duplicate Atomic with no saved result";
      end;
      cover saved_value[m.psn] + 1 < atomic_memory "duplicate Atomic after a later Atomic";
      QueueAtomic(m.psn, saved_value[m.psn]);
    else
      QueueAck(expected_psn - 1);
    end;

  else
    cover nak_sent "NAK-sent flag suppresses a NAK";
    if !nak_sent then
      QueueNak(NAK_SEQUENCE, expected_psn);
      nak_sent := true;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Timers
-- -----------------------------------------------------------------------------

-- Both timers are longer than a round trip, so they expire on a quiet link.
-- An early expiry is a fault like a drop.
function Quiet() : boolean;
begin
  return request_count = 0 & response_count = 0 & queue_count = 0 & !CanSend();
end;

-- The rule variant keeps the ACK timer of the released messages running
-- through the RNR wait.
function AckTimerArmed() : boolean;
begin
  if qp_error then
    return false;
  elsif rnr_wait then
    return !RNR_STOPS_TIMER & !rnr_woken;
  end;
  return unacked_psn < next_psn;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------

ruleset rnr_mode : 0..1 do
  startstate "start"
  var
    infinite : boolean;
  begin
    infinite := rnr_mode = 0;
    send_psn := 0;
    next_psn := 0;
    sent_high := 0;
    unacked_psn := 0;
    completed := 0;
    restart_pending := false;
    undefine recovery_psn;
    rnr_wait := false;
    rnr_woken := false;
    rnr_infinite := infinite;
    retry_left := RETRY_LIMIT;
    rnr_left := RNR_LIMIT;
    qp_error := false;

    expected_psn := 0;
    nak_sent := false;
    in_write := false;
    receive_posted := false;
    receive_used := false;
    atomic_memory := 0;
    undefine saved_value;
    for p : psn_t do
      executed[p] := false;
    end;
    undefine queue;
    queue_count := 0;
    responder_error := false;

    undefine request_channel;
    request_count := 0;
    undefine response_channel;
    response_count := 0;

    faults_used := 0;
    wait_losses := 0;
    wait_lost := false;
    counted_failures := 0;
    retries_in_a_row := 0;
    rnr_in_a_row := 0;
    fatal_delivered := false;
    if infinite then
      undefine rnr_left;
      undefine rnr_in_a_row;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Requester rules
-- -----------------------------------------------------------------------------

rule "requester sends"
  CanSend()
==>
var
  m : request_message_t;
  w : wr_t;
begin
  w := WrOf(send_psn);
  m.kind := RequestKind(send_psn);
  m.psn := send_psn;
  PushRequest(m);
  -- The RNR wait ends when the resend starts
  if rnr_wait then
    cover true "resend after the RNR wait";
    rnr_wait := false;
    rnr_woken := false;
    wait_lost := false;
  end;
  if OpOf(w) = READ then
    send_psn := LastOf(w) + 1;
  else
    send_psn := send_psn + 1;
  end;
  if send_psn > next_psn then
    next_psn := send_psn;
  end;
  if send_psn > sent_high then
    sent_high := send_psn;
  end;
end;

rule "ACK timeout"
  AckTimerArmed() & Quiet()
==>
begin
  RetryFailure();
end;

rule "ACK timeout early"
  AckTimerArmed() & !Quiet() & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  RetryFailure();
end;

-- The expiry makes the QP ready again. Responses are still dropped until the
-- resend starts.
rule "RNR timer"
  rnr_wait & !rnr_woken & Quiet()
==>
begin
  rnr_woken := true;
end;

rule "RNR timer early"
  rnr_wait & !rnr_woken & !Quiet() & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  rnr_woken := true;
end;

-- -----------------------------------------------------------------------------
-- Responder rules
-- -----------------------------------------------------------------------------

rule "driver posts receive"
  !receive_posted
==>
begin
  receive_posted := true;
end;

rule "responder sends"
  queue_count > 0 & response_count < CHANNEL_DEPTH
==>
var
  m : response_message_t;
begin
  undefine m;
  m.kind := queue[0].kind;
  m.psn := queue[0].psn;
  if queue[0].kind = ATOMIC_ACK then
    m.value := queue[0].value;
  end;
  PushResponse(m);
  if queue[0].kind = READ_RESPONSE & queue[0].psn < queue[0].last then
    queue[0].psn := queue[0].psn + 1;
  else
    for i := 1 to QUEUE_DEPTH - 1 do
      if i < queue_count then
        queue[i - 1] := queue[i];
      end;
    end;
    queue_count := queue_count - 1;
    undefine queue[queue_count];
  end;
end;

-- -----------------------------------------------------------------------------
-- Link rules
-- -----------------------------------------------------------------------------

rule "request delivered"
  ResponderReady()
==>
var
  m : request_message_t;
begin
  m := request_channel[0];
  PopRequest();
  ResponderTake(m);
end;

-- An access check fails on an expected Write, Read or Atomic. The responder
-- answers with a fatal NAK and enters Error.
rule "responder fails a request"
  FATAL_NAK & !responder_error & ResponderReady() &
  Classify(Wire(request_channel[0].psn), Wire(expected_psn)) = EXPECTED &
  request_channel[0].kind != SEND_ONLY
==>
var
  m : request_message_t;
begin
  m := request_channel[0];
  PopRequest();
  QueueNak(NAK_FATAL, m.psn);
  responder_error := true;
end;

rule "request duplicated"
  ResponderReady() & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  ResponderTake(request_channel[0]);
end;

rule "request dropped"
  request_count > 0 & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  PopRequest();
end;

rule "response delivered"
  response_count > 0
==>
var
  m : response_message_t;
begin
  m := response_channel[0];
  PopResponse();
  RequesterTake(m);
end;

rule "response duplicated"
  response_count > 0 & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  RequesterTake(response_channel[0]);
end;

rule "response dropped"
  response_count > 0 & faults_used < FAULT_BUDGET
==>
begin
  faults_used := faults_used + 1;
  PopResponse();
end;

-- -----------------------------------------------------------------------------
-- Quiescence and properties
-- -----------------------------------------------------------------------------

rule "idle"
  completed = WR_COUNT & request_count = 0 & response_count = 0 & queue_count = 0
==>
begin
end;

cover "every WR completed without error"
  completed = WR_COUNT & !qp_error;

invariant "no WR completes ahead of its acknowledgement"
  !qp_error -> (completed = WR_COUNT | unacked_psn <= LastOf(completed));

invariant "requester never passes the responder"
  !qp_error -> unacked_psn <= expected_psn;

invariant "a QP in the RNR wait holds nothing outstanding"
  rnr_wait -> (unacked_psn = next_psn & send_psn = next_psn);

invariant "infinite RNR retry fails only on more faults than retries"
  (rnr_infinite & qp_error & !responder_error) -> faults_used > RETRY_LIMIT;
