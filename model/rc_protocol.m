-- RC message protocol of one queue pair

const
  PSN_MOD : 8;
  PSN_HALF : 4;
  START_PSN : 7;
  WINDOW : 4;
  NUM_WQE : 3;
  TOTAL_PSN : 5;
  READ_WQE : 2;
  RETRY_LIMIT : 1;
  RNR_LIMIT : 1;
  CHANNEL_DEPTH : 2;
  JOB_DEPTH : 2;

type
  psn_t : 0..PSN_MOD - 1;
  position_t : 0..TOTAL_PSN;
  wqe_t : 0..NUM_WQE - 1;
  count_t : 0..NUM_WQE;
  limit_t : 0..NUM_WQE + 1;
  slot_t : 0..CHANNEL_DEPTH - 1;
  job_slot_t : 0..JOB_DEPTH - 1;
  kind_t : enum { WRITE, READ, SEND };
  data_t : 0..3;
  address_t : 0..1;
  length_t : 1..2;
  credit_t : 0..1;
  retry_t : 0..RETRY_LIMIT;
  rnr_retry_t : 0..RNR_LIMIT;
  status_t : enum { NOT_DONE, DONE_OK, DONE_RETRY_EXCEEDED, DONE_RNR_EXCEEDED, DONE_FLUSH };
  nak_t : enum { NAK_NONE, NAK_SEQUENCE, NAK_RNR };
  response_op_t : enum { OP_ACK, OP_NAK_SEQUENCE, OP_NAK_RNR, OP_READ_RESPONSE };
  send_start_t : enum { SEND_NOT_STARTED, SEND_ON_CREDIT, SEND_AS_PROBE };
  error_cause_t : enum { CAUSE_NONE, CAUSE_RETRY, CAUSE_RNR };

  -- Positions count PSNs from the start of the run. The protocol logic reads
  -- only the wire PSN, psn_of(position), and the position checks its choices.
  request_t : record
    position : position_t;
    kind : kind_t;
    first : boolean;
    last : boolean;
    address : address_t;
    length : length_t;
    data : data_t;
  end;

  response_t : record
    op : response_op_t;
    position : position_t;
    msn : count_t;
    credit : credit_t;
    data : data_t;
  end;

  request_channel_t : record
    count : 0..CHANNEL_DEPTH;
    slot : array [slot_t] of request_t;
  end;

  response_channel_t : record
    count : 0..CHANNEL_DEPTH;
    slot : array [slot_t] of response_t;
  end;

  job_t : record
    position : position_t;
    address : address_t;
    left : length_t;
  end;

  requester_t : record
    in_error : boolean;
    next : position_t;
    highest : position_t;
    unacked : position_t;
    started : count_t;
    completed : count_t;
    limit : limit_t;
    read_expected : position_t;
    rewind_pending : boolean;
    rewind_position : position_t;
    retry : retry_t;
    rnr_retry : rnr_retry_t;
    rnr_wait : boolean;
    rnr_position : position_t;
    read_buffer : array [address_t] of data_t;
    status : array [wqe_t] of status_t;
  end;

  responder_t : record
    expected : position_t;
    silenced : boolean;
    nak : nak_t;
    ack_pending : boolean;
    msn : count_t;
    free_receives : credit_t;
    receive_posted : boolean;
    cursor : address_t;
    memory : array [address_t] of data_t;
    receive_buffer : data_t;
    job_count : 0..JOB_DEPTH;
    job : array [job_slot_t] of job_t;
  end;

var
  unlimited : boolean;
  send_first : boolean;
  requester : requester_t;
  responder : responder_t;
  to_responder : request_channel_t;
  to_requester : response_channel_t;
  link_faulted : boolean;
  send_start : send_start_t;
  retry_rewind_seen : boolean;
  duplicate_seen : boolean;
  gap_nak_sent : boolean;
  error_cause : error_cause_t;

-- Workload of a 2-packet Write, a 1-packet Send and a 2-packet Read of the
-- written bytes, in the order Write, Send, Read or Send, Write, Read

function wqe_kind(i : wqe_t) : kind_t;
begin
  if i = READ_WQE then
    return READ;
  elsif (i = 0) = send_first then
    return SEND;
  else
    return WRITE;
  endif;
end;

function wqe_length(i : wqe_t) : length_t;
begin
  if wqe_kind(i) = SEND then
    return 1;
  else
    return 2;
  endif;
end;

function wqe_first(i : wqe_t) : position_t;
begin
  if i = 0 then
    return 0;
  elsif i = 1 then
    return wqe_length(0);
  else
    return wqe_length(0) + wqe_length(1);
  endif;
end;

function wqe_last(i : wqe_t) : position_t;
begin
  return wqe_first(i) + wqe_length(i) - 1;
end;

function wqe_of(p : position_t) : wqe_t;
begin
  if p < wqe_first(1) then
    return 0;
  elsif p < wqe_first(2) then
    return 1;
  else
    return 2;
  endif;
end;

function payload(i : wqe_t; offset : address_t) : data_t;
begin
  if wqe_kind(i) = SEND then
    return 3;
  else
    return offset + 1;
  endif;
end;

function psn_of(p : position_t) : psn_t;
begin
  return (START_PSN + p) % PSN_MOD;
end;

function psn_distance(a : psn_t; b : psn_t) : psn_t;
begin
  return (a + PSN_MOD - b) % PSN_MOD;
end;

-- Channels

procedure request_remove(k : slot_t);
begin
  for i : slot_t do
    if i >= k & i + 1 < to_responder.count then
      to_responder.slot[i] := to_responder.slot[i + 1];
    endif;
  endfor;
  to_responder.count := to_responder.count - 1;
  undefine to_responder.slot[to_responder.count];
end;

procedure request_push(r : request_t);
begin
  to_responder.slot[to_responder.count] := r;
  to_responder.count := to_responder.count + 1;
end;

procedure response_remove(k : slot_t);
begin
  for i : slot_t do
    if i >= k & i + 1 < to_requester.count then
      to_requester.slot[i] := to_requester.slot[i + 1];
    endif;
  endfor;
  to_requester.count := to_requester.count - 1;
  undefine to_requester.slot[to_requester.count];
end;

procedure response_push(r : response_t);
begin
  to_requester.slot[to_requester.count] := r;
  to_requester.count := to_requester.count + 1;
end;

-- Requester completions

function read_outstanding() : boolean;
begin
  return !isundefined(requester.read_expected);
end;

function covered(i : wqe_t) : boolean;
begin
  if wqe_kind(i) = READ then
    return requester.started > i & !read_outstanding();
  else
    return requester.unacked > wqe_last(i);
  endif;
end;

procedure complete(status : status_t);
var
  i : wqe_t;
begin
  i := requester.completed;
  assert requester.status[i] = NOT_DONE "completion delivered twice";
  if status = DONE_OK then
    if wqe_kind(i) = READ then
      for a : address_t do
        assert !isundefined(requester.read_buffer[a]) "Read completed before its last response";
        assert requester.read_buffer[a] = a + 1 "Read returned the wrong data";
      endfor;
    else
      assert responder.expected > wqe_last(i) "completion before the responder committed the last PSN";
      if wqe_kind(i) = WRITE then
        for a : address_t do
          assert responder.memory[a] = payload(i, a) "Write left the wrong data";
        endfor;
      else
        assert responder.receive_buffer = payload(i, 0) "Send left the wrong data";
      endif;
    endif;
  endif;
  requester.status[i] := status;
  requester.completed := requester.completed + 1;
end;

procedure complete_covered();
begin
  while requester.completed < requester.started & covered(requester.completed) do
    complete(DONE_OK);
  endwhile;
end;

procedure enter_error(cause : error_cause_t);
begin
  error_cause := cause;
  requester.in_error := true;
  undefine requester.next;
  undefine requester.highest;
  undefine requester.unacked;
  undefine requester.limit;
  undefine requester.read_expected;
  requester.rewind_pending := false;
  undefine requester.rewind_position;
  undefine requester.retry;
  undefine requester.rnr_retry;
  requester.rnr_wait := false;
  undefine requester.rnr_position;
end;

procedure fail(status : status_t; cause : error_cause_t);
begin
  cover "retries run out with WQEs behind the failing one" requester.completed + 1 < requester.started;
  cover "RNR retries run out" status = DONE_RNR_EXCEEDED;
  complete(status);
  enter_error(cause);
end;

-- Requester acknowledgement, rewind and retry

procedure reload_counters();
begin
  if !unlimited then
    requester.retry := RETRY_LIMIT;
    requester.rnr_retry := RNR_LIMIT;
  endif;
end;

procedure advance(u : position_t);
begin
  if u > requester.unacked then
    requester.unacked := u;
    reload_counters();
    if requester.rewind_pending & requester.rewind_position < u then
      requester.rewind_pending := false;
      undefine requester.rewind_position;
    endif;
  endif;
  complete_covered();
end;

function oldest_unacked() : position_t;
begin
  if read_outstanding() & requester.read_expected < requester.unacked then
    return requester.read_expected;
  else
    return requester.unacked;
  endif;
end;

procedure rewind(target : position_t);
begin
  requester.next := target;
  requester.rewind_pending := true;
  requester.rewind_position := target;
end;

procedure retry_or_fail(target : position_t);
begin
  if !unlimited & requester.retry = 0 then
    fail(DONE_RETRY_EXCEEDED, CAUSE_RETRY);
  else
    if !unlimited then
      requester.retry := requester.retry - 1;
    endif;
    retry_rewind_seen := true;
    rewind(target);
  endif;
end;

procedure rewind_unless_pending(target : position_t);
begin
  cover "the rewind-pending flag suppresses a rewind" requester.rewind_pending & requester.rewind_position = target;
  if !(requester.rewind_pending & requester.rewind_position = target) then
    retry_or_fail(target);
  endif;
end;

function nak_in_window(p : position_t) : boolean;
begin
  return requester.unacked < requester.highest &
         psn_distance(psn_of(p), psn_of(requester.unacked)) < requester.highest - requester.unacked;
end;

procedure on_ack(a : position_t);
var
  k : psn_t;
  before : count_t;
begin
  k := psn_distance((psn_of(a) + 1) % PSN_MOD, psn_of(requester.unacked));
  if k >= 1 & k <= requester.highest - requester.unacked then
    assert requester.unacked + k = a + 1 "ACK PSN taken for a different packet";
    before := requester.completed;
    advance(requester.unacked + k);
    cover "one ACK completes two WQEs" requester.completed >= before + 2;
    if read_outstanding() & requester.unacked > requester.read_expected then
      cover "an ACK passes a Read with missing responses" true;
      rewind_unless_pending(requester.read_expected);
    endif;
  else
    assert a + 1 <= requester.unacked "ACK for a PSN never sent";
  endif;
end;

procedure on_sequence_nak(p : position_t);
begin
  if nak_in_window(p) then
    assert p >= requester.unacked & p < requester.highest "NAK PSN taken for a different packet";
    cover "a sequence NAK arrives in RNR wait for the waiting PSN" requester.rnr_wait & p = requester.rnr_position;
    if !(requester.rnr_wait & p = requester.rnr_position) then
      advance(p);
      if read_outstanding() & requester.read_expected < p then
        rewind_unless_pending(requester.read_expected);
      else
        rewind_unless_pending(p);
      endif;
    endif;
  else
    assert p < requester.unacked "sequence NAK for a PSN never sent";
  endif;
end;

procedure on_rnr_nak(p : position_t);
begin
  if nak_in_window(p) then
    assert p >= requester.unacked & p < requester.highest "RNR NAK PSN taken for a different packet";
    assert wqe_kind(wqe_of(p)) = SEND & p = wqe_first(wqe_of(p)) "RNR NAK for a packet that takes no receive WQE";
    if !(requester.rnr_wait & p = requester.rnr_position) then
      advance(p);
      if !unlimited & requester.rnr_retry = 0 then
        fail(DONE_RNR_EXCEEDED, CAUSE_RNR);
      else
        if !unlimited then
          requester.rnr_retry := requester.rnr_retry - 1;
        endif;
        requester.rnr_wait := true;
        requester.rnr_position := p;
      endif;
    endif;
  else
    assert p < requester.unacked "RNR NAK for a PSN never sent";
  endif;
end;

procedure on_read_response(r : position_t; data : data_t);
var
  d : psn_t;
  first : position_t;
  last : position_t;
begin
  first := wqe_first(READ_WQE);
  last := wqe_last(READ_WQE);
  assert r >= first & r <= last "read response outside the Read";
  if !read_outstanding() then
    assert requester.started > READ_WQE "read response before the Read was sent";
  else
    d := psn_distance(psn_of(r), psn_of(requester.read_expected));
    if d = 0 then
      assert r = requester.read_expected "read response PSN taken for a different packet";
      assert isundefined(requester.read_buffer[r - first]) "read response written twice";
      requester.read_buffer[r - first] := data;
      if requester.rewind_pending & requester.rewind_position <= r then
        requester.rewind_pending := false;
        undefine requester.rewind_position;
      endif;
      if r = last then
        undefine requester.read_expected;
      else
        requester.read_expected := r + 1;
      endif;
      if r + 1 > requester.unacked then
        advance(r + 1);
      else
        complete_covered();
      endif;
    elsif d <= last - requester.read_expected then
      assert r > requester.read_expected "read response gap misjudged";
      cover "a read response gap rewinds" true;
      rewind_unless_pending(requester.read_expected);
    else
      assert r < requester.read_expected "duplicate read response misjudged";
    endif;
  endif;
end;

-- Requester segmenter gates

function start_allowed() : boolean;
var
  i : wqe_t;
begin
  i := wqe_of(requester.next);
  if requester.next != wqe_first(i) | i < requester.started then
    return true;
  endif;
  if wqe_kind(i) = SEND then
    return i + 1 <= requester.limit |
           (requester.unacked = requester.highest & !read_outstanding());
  endif;

  -- Keep the last response PSN within half the PSN space of the oldest
  -- unacknowledged PSN, or a retransmitted request would look new
  if wqe_kind(i) = READ then
    return requester.next + wqe_length(i) <= requester.unacked + PSN_HALF;
  endif;
  return true;
end;

function can_send() : boolean;
begin
  return !requester.in_error & !requester.rnr_wait & requester.next < TOTAL_PSN &
         to_responder.count < CHANNEL_DEPTH &
         requester.next < requester.unacked + WINDOW & start_allowed();
end;

-- Responder

procedure responder_advance(n : length_t);
begin
  cover "an accepted packet cancels a pending NAK" responder.nak != NAK_NONE;
  responder.expected := responder.expected + n;
  responder.silenced := false;
  responder.nak := NAK_NONE;
  gap_nak_sent := false;
end;

procedure job_push(p : position_t; a : address_t; n : length_t);
begin
  assert responder.job_count < JOB_DEPTH "read job queue overflow";
  responder.job[responder.job_count].position := p;
  responder.job[responder.job_count].address := a;
  responder.job[responder.job_count].left := n;
  responder.job_count := responder.job_count + 1;
end;

procedure responder_accept(r : request_t);
begin
  if r.kind = WRITE then
    if r.first then
      assert isundefined(responder.cursor) "Write first packet inside another Write";
      responder.memory[r.address] := r.data;
      if r.last then
        responder.msn := responder.msn + 1;
      else
        responder.cursor := r.address + 1;
      endif;
    else
      assert !isundefined(responder.cursor) "Write packet without a first packet";
      responder.memory[responder.cursor] := r.data;
      if r.last then
        undefine responder.cursor;
        responder.msn := responder.msn + 1;
      else
        responder.cursor := responder.cursor + 1;
      endif;
    endif;
    responder_advance(1);
    responder.ack_pending := true;
  elsif r.kind = SEND then
    assert isundefined(responder.cursor) "Send inside a Write";
    if responder.free_receives = 0 then
      assert send_start != SEND_ON_CREDIT "Send started on credit found no receive WQE";
      cover "a Send draws an RNR NAK" true;
      responder.nak := NAK_RNR;
      responder.silenced := true;
    else
      assert isundefined(responder.receive_buffer) "receive WQE filled twice";
      responder.free_receives := responder.free_receives - 1;
      responder.receive_buffer := r.data;
      responder.msn := responder.msn + 1;
      responder_advance(1);
      responder.ack_pending := true;
    endif;
  else
    assert isundefined(responder.cursor) "Read inside a Write";
    job_push(r.position, r.address, r.length);
    responder.msn := responder.msn + 1;
    responder_advance(r.length);
  endif;
end;

procedure responder_request(r : request_t);
var
  d : psn_t;
begin
  if r.position + PSN_HALF < responder.expected then
    -- Assume a packet this old has left the network. Only packets that the
    -- requester already saw acknowledged can be this old.
    assert requester.in_error | r.position < requester.unacked "packet still needed outlived half the PSN space";
    link_faulted := true;
    cover "a packet outlives half the PSN space" true;
  else
    d := psn_distance(psn_of(r.position), psn_of(responder.expected));
    if d = 0 then
      assert r.position = responder.expected "expected PSN taken for a different packet";
      responder_accept(r);
    elsif psn_distance(psn_of(responder.expected), psn_of(r.position)) <= PSN_HALF then
      assert r.position < responder.expected "duplicate PSN taken for a new packet";
      duplicate_seen := true;
      if r.kind = READ then
        cover "a duplicate Read runs again" true;
        cover "a duplicate Read runs beside the original" responder.job_count > 0;
        job_push(r.position, r.address, r.length);
      else
        responder.ack_pending := true;
      endif;
    else
      assert r.position > responder.expected "out-of-sequence PSN taken for an old packet";
      cover "an out-of-sequence packet is silenced" responder.silenced;
      if !responder.silenced then
        assert !gap_nak_sent "second sequence NAK for one gap";
        gap_nak_sent := true;
        responder.nak := NAK_SEQUENCE;
        responder.silenced := true;
      endif;
    endif;
  endif;
end;

-- Start

-- Scenario one limits both retry counters to one retry and sends the Send
-- first. Scenario two retries without limit and sends the Write first.
ruleset u : boolean do
  startstate "start"
  begin
    unlimited := u;
    send_first := !u;

    undefine requester;
    requester.in_error := false;
    requester.next := 0;
    requester.highest := 0;
    requester.unacked := 0;
    requester.started := 0;
    requester.completed := 0;
    requester.limit := 0;
    requester.rewind_pending := false;
    requester.rnr_wait := false;
    for i : wqe_t do
      requester.status[i] := NOT_DONE;
    endfor;
    if !unlimited then
      requester.retry := RETRY_LIMIT;
      requester.rnr_retry := RNR_LIMIT;
    endif;

    undefine responder;
    responder.expected := 0;
    responder.silenced := false;
    responder.nak := NAK_NONE;
    responder.ack_pending := false;
    responder.msn := 0;
    responder.free_receives := 0;
    responder.receive_posted := false;
    for a : address_t do
      responder.memory[a] := 0;
    endfor;
    responder.job_count := 0;

    undefine to_responder;
    to_responder.count := 0;
    undefine to_requester;
    to_requester.count := 0;

    link_faulted := false;
    send_start := SEND_NOT_STARTED;
    retry_rewind_seen := false;
    duplicate_seen := false;
    gap_nak_sent := false;
    error_cause := CAUSE_NONE;
  end;
endruleset;

-- Requester rules

rule "requester sends a packet"
  can_send()
==>
var
  i : wqe_t;
  offset : address_t;
  r : request_t;
begin
  i := wqe_of(requester.next);
  offset := requester.next - wqe_first(i);

  -- Start a new WQE
  if i >= requester.started then
    assert i = requester.started "WQE started out of SQ order";
    requester.started := i + 1;
    if wqe_kind(i) = SEND then
      if i + 1 <= requester.limit then
        send_start := SEND_ON_CREDIT;
        cover "a Send starts on credit" true;
      else
        send_start := SEND_AS_PROBE;
        cover "a Send starts as the credit probe" true;
      endif;
    endif;
    if wqe_kind(i) = READ then
      requester.read_expected := requester.next;
    endif;
  endif;

  cover "a Write resumes at its second packet" wqe_kind(i) = WRITE & offset = 1 & requester.next < requester.highest;
  cover "a Read resumes at its second response" wqe_kind(i) = READ & offset = 1;

  -- Build the packet
  undefine r;
  r.position := requester.next;
  r.kind := wqe_kind(i);
  if r.kind = READ then
    r.first := true;
    r.last := true;
    r.address := offset;
    r.length := wqe_length(i) - offset;
    requester.next := wqe_first(i) + wqe_length(i);
  else
    r.first := offset = 0;
    r.last := offset = wqe_length(i) - 1;
    if r.kind = WRITE & r.first then
      r.address := 0;
    endif;
    r.data := payload(i, offset);
    requester.next := requester.next + 1;
  endif;
  request_push(r);
  if requester.next > requester.highest then
    requester.highest := requester.next;
  endif;
end;

rule "local ACK timeout"
  !requester.in_error & !requester.rnr_wait &
  (requester.unacked < requester.highest | read_outstanding())
==>
begin
  link_faulted := true;
  requester.rewind_pending := false;
  undefine requester.rewind_position;
  retry_or_fail(oldest_unacked());
end;

rule "RNR timer expires"
  !requester.in_error & requester.rnr_wait
==>
begin
  requester.rnr_wait := false;
  undefine requester.rnr_position;
  if requester.unacked < requester.highest | read_outstanding() then
    rewind(oldest_unacked());
  endif;
end;

ruleset k : slot_t do
  rule "requester receives a response"
    k < to_requester.count
  ==>
  var
    r : response_t;
  begin
    r := to_requester.slot[k];
    if k > 0 then
      link_faulted := true;
    endif;
    response_remove(k);
    if !requester.in_error then
      requester.limit := r.msn + r.credit;
      if r.op = OP_ACK then
        on_ack(r.position);
      elsif r.op = OP_NAK_SEQUENCE then
        on_sequence_nak(r.position);
      elsif r.op = OP_NAK_RNR then
        on_rnr_nak(r.position);
      else
        on_read_response(r.position, r.data);
      endif;
    endif;
  end;
endruleset;

rule "requester flushes a WQE"
  requester.in_error & requester.completed < NUM_WQE
==>
begin
  complete(DONE_FLUSH);
end;

-- Responder rules

ruleset k : slot_t do
  rule "responder receives a request"
    k < to_responder.count &
    !(to_responder.slot[k].kind = READ & responder.job_count = JOB_DEPTH)
  ==>
  var
    r : request_t;
  begin
    r := to_responder.slot[k];
    if k > 0 then
      link_faulted := true;
    endif;
    request_remove(k);
    responder_request(r);
  end;
endruleset;

rule "responder posts a receive WQE"
  !responder.receive_posted
==>
begin
  responder.receive_posted := true;
  responder.free_receives := responder.free_receives + 1;
end;

rule "responder sends a read response"
  responder.job_count > 0 & to_requester.count < CHANNEL_DEPTH
==>
var
  r : response_t;
begin
  undefine r;
  r.op := OP_READ_RESPONSE;
  r.position := responder.job[0].position;
  r.msn := responder.msn;
  r.credit := responder.free_receives;
  r.data := responder.memory[responder.job[0].address];
  response_push(r);

  -- Advance or retire the oldest job
  if responder.job[0].left = 1 then
    for j : job_slot_t do
      if j + 1 < responder.job_count then
        responder.job[j] := responder.job[j + 1];
      endif;
    endfor;
    responder.job_count := responder.job_count - 1;
    undefine responder.job[responder.job_count];
  else
    responder.job[0].position := responder.job[0].position + 1;
    responder.job[0].address := responder.job[0].address + 1;
    responder.job[0].left := responder.job[0].left - 1;
  endif;
end;

rule "responder sends an ACK or NAK"
  responder.job_count = 0 & to_requester.count < CHANNEL_DEPTH &
  (responder.nak != NAK_NONE | responder.ack_pending)
==>
var
  r : response_t;
begin
  undefine r;
  if responder.nak = NAK_SEQUENCE then
    r.op := OP_NAK_SEQUENCE;
    r.position := responder.expected;
  elsif responder.nak = NAK_RNR then
    r.op := OP_NAK_RNR;
    r.position := responder.expected;
  else
    r.op := OP_ACK;
    r.position := responder.expected - 1;
  endif;
  r.msn := responder.msn;
  r.credit := responder.free_receives;
  response_push(r);
  responder.nak := NAK_NONE;
  responder.ack_pending := false;
end;

-- Link faults

ruleset k : slot_t do
  rule "link drops a request"
    k < to_responder.count
  ==>
  begin
    link_faulted := true;
    request_remove(k);
  end;

  rule "link duplicates a request"
    k < to_responder.count & to_responder.count < CHANNEL_DEPTH
  ==>
  begin
    link_faulted := true;
    request_push(to_responder.slot[k]);
  end;

  rule "link drops a response"
    k < to_requester.count
  ==>
  begin
    link_faulted := true;
    response_remove(k);
  end;

  rule "link duplicates a response"
    k < to_requester.count & to_requester.count < CHANNEL_DEPTH
  ==>
  begin
    link_faulted := true;
    response_push(to_requester.slot[k]);
  end;
endruleset;

-- Properties

invariant "a clean link needs no retry, rewind or duplicate"
  !link_faulted -> (!retry_rewind_seen & !duplicate_seen & error_cause != CAUSE_RETRY);

invariant "unlimited retries never fail a WQE"
  unlimited -> forall i : wqe_t do
    requester.status[i] = NOT_DONE | requester.status[i] = DONE_OK
  endforall;

invariant "no success after a failure"
  forall i : wqe_t do
    forall j : wqe_t do
      (i < j & requester.status[j] = DONE_OK) -> requester.status[i] = DONE_OK
    endforall
  endforall;

invariant "LSN never promises a receive WQE the responder lacks"
  !requester.in_error -> requester.limit <= responder.msn + responder.free_receives;

invariant "the unacknowledged span fits in half the PSN space"
  !requester.in_error ->
    requester.highest - requester.unacked <= PSN_HALF &
    (read_outstanding() -> requester.highest - requester.read_expected <= PSN_HALF);

invariant "completions stay inside the started WQEs"
  requester.completed <= requester.started | requester.in_error;

invariant "a clean link never waits for the ACK timer"
  (!link_faulted & requester.completed < NUM_WQE) ->
    (to_responder.count > 0 | to_requester.count > 0 | responder.job_count > 0 |
     responder.nak != NAK_NONE | responder.ack_pending | !responder.receive_posted |
     requester.rnr_wait | requester.in_error | can_send());

cover "every WQE completes after link faults"
  link_faulted & requester.completed = NUM_WQE & requester.status[NUM_WQE - 1] = DONE_OK;

cover "a QP in ERR flushes its last WQE"
  requester.status[NUM_WQE - 1] = DONE_FLUSH;

liveness "every WQE completes"
  requester.completed = NUM_WQE;
