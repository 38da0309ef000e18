-- Context slice read-modify-write pipeline

const
  NUM_QP : 6;
  NUM_BANK : 2;
  MAX_DEPTH : 2;
  VALUE_MOD : 4;
  STALL_LIMIT : 3;

type
  qp_t : 0..NUM_QP - 1;
  bank_t : 0..NUM_BANK - 1;
  value_t : 0..VALUE_MOD - 1;
  entry_t : 0..MAX_DEPTH - 1;
  choice_t : 0..NUM_QP;

  stage_t : record
    valid : boolean;
    qp : qp_t;
    read_ram : boolean;
    value : value_t;
    expected : value_t;
  end;

  buffer_t : record
    count : 0..MAX_DEPTH;
    qp : array [entry_t] of qp_t;
    value : array [entry_t] of value_t;
  end;

var
  depth : 1..MAX_DEPTH;
  source_valid : boolean;
  source_qp : qp_t;
  read_stage : stage_t;
  forward_stage : stage_t;
  modify_stage : stage_t;
  write_stage : stage_t;
  buffer : array [bank_t] of buffer_t;
  ram : array [qp_t] of value_t;
  shadow : array [qp_t] of value_t;
  stall : 0..STALL_LIMIT;

function bank_of(q : qp_t) : bank_t;
begin
  return q % NUM_BANK;
end;

function stage_holds(s : stage_t; q : qp_t) : boolean;
begin
  return s.valid & s.qp = q;
end;

function in_pipeline(q : qp_t) : boolean;
begin
  return stage_holds(read_stage, q) | stage_holds(forward_stage, q) |
         stage_holds(modify_stage, q) | stage_holds(write_stage, q);
end;

function in_buffer(q : qp_t) : boolean;
var
  b : bank_t;
begin
  b := bank_of(q);
  for i : entry_t do
    if i < buffer[b].count & buffer[b].qp[i] = q then
      return true;
    endif;
  endfor;
  return false;
end;

function needs_ram(q : qp_t) : boolean;
begin
  return !in_pipeline(q) & !in_buffer(q);
end;

function writes_bank(s : stage_t; b : bank_t) : boolean;
begin
  return s.valid & bank_of(s.qp) = b;
end;

function reads_bank(s : stage_t; b : bank_t) : boolean;
begin
  return s.valid & s.read_ram & bank_of(s.qp) = b;
end;

-- Buffer fill in the next cycle
function next_count(b : bank_t) : 0..MAX_DEPTH;
var
  n : 0..MAX_DEPTH + 1;
begin
  n := buffer[b].count;
  if writes_bank(write_stage, b) & (reads_bank(read_stage, b) | buffer[b].count > 0) then
    n := n + 1;
  endif;
  if !reads_bank(read_stage, b) & buffer[b].count > 0 then
    n := n - 1;
  endif;
  return n;
end;

-- Hold an op whose RAM read would displace the modify stage's write into a
-- full buffer in the next cycle
function op_ready() : boolean;
var
  b : bank_t;
begin
  b := bank_of(source_qp);
  return !(needs_ram(source_qp) & writes_bank(modify_stage, b) & next_count(b) = depth);
end;

procedure buffer_push(b : bank_t; q : qp_t; v : value_t);
begin
  assert buffer[b].count < depth "write-back buffer overflow";
  buffer[b].qp[buffer[b].count] := q;
  buffer[b].value[buffer[b].count] := v;
  buffer[b].count := buffer[b].count + 1;
end;

procedure buffer_drain(b : bank_t);
begin
  ram[buffer[b].qp[0]] := buffer[b].value[0];
  for i : entry_t do
    if i + 1 < buffer[b].count then
      buffer[b].qp[i] := buffer[b].qp[i + 1];
      buffer[b].value[i] := buffer[b].value[i + 1];
    endif;
  endfor;
  buffer[b].count := buffer[b].count - 1;
  undefine buffer[b].qp[buffer[b].count];
  undefine buffer[b].value[buffer[b].count];
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.valid := false;
end;

procedure shift_stage(var s : stage_t; q : qp_t; d : value_t);
begin
  if s.valid & s.qp = q then
    s.expected := (s.expected + VALUE_MOD - d) % VALUE_MOD;
    if !isundefined(s.value) then
      s.value := (s.value + VALUE_MOD - d) % VALUE_MOD;
    endif;
  endif;
end;

procedure normalize(q : qp_t; d : value_t);
var
  b : bank_t;
begin
  b := bank_of(q);
  ram[q] := (ram[q] + VALUE_MOD - d) % VALUE_MOD;
  for i : entry_t do
    if i < buffer[b].count & buffer[b].qp[i] = q then
      buffer[b].value[i] := (buffer[b].value[i] + VALUE_MOD - d) % VALUE_MOD;
    endif;
  endfor;
  shift_stage(read_stage, q, d);
  shift_stage(forward_stage, q, d);
  shift_stage(modify_stage, q, d);
  shift_stage(write_stage, q, d);
  shadow[q] := 0;
end;

-- Run one clock cycle. Every op increments a 2-bit counter of its QP.
procedure clock(next : choice_t);
var
  fire : boolean;
  issued : stage_t;
  read_next : stage_t;
  forward_next : stage_t;
  modify_next : stage_t;
  reading : boolean;
  writing : boolean;
  input : value_t;
begin
  -- Issue with forwarding from the write stage and the buffer
  fire := source_valid & op_ready();
  clear_stage(issued);
  if fire then
    issued.valid := true;
    issued.qp := source_qp;
    issued.read_ram := needs_ram(source_qp);
    issued.expected := shadow[source_qp];
    cover "ops on one QP issue in consecutive cycles" stage_holds(read_stage, source_qp);
    cover "an op takes its value from the buffer at issue"
      in_buffer(source_qp) & !in_pipeline(source_qp);
    if stage_holds(write_stage, source_qp) then
      issued.value := write_stage.value;
    else
      for i : entry_t do
        if i < buffer[bank_of(source_qp)].count & buffer[bank_of(source_qp)].qp[i] = source_qp then
          issued.value := buffer[bank_of(source_qp)].value[i];
        endif;
      endfor;
    endif;
    shadow[source_qp] := (shadow[source_qp] + 1) % VALUE_MOD;
  endif;

  -- Read stage takes the RAM or the write stage
  read_next := read_stage;
  if read_stage.valid & read_stage.read_ram then
    read_next.value := ram[read_stage.qp];
  endif;
  undefine read_next.read_ram;
  if read_stage.valid & stage_holds(write_stage, read_stage.qp) then
    read_next.value := write_stage.value;
  endif;

  -- Forward stage takes the write stage
  forward_next := forward_stage;
  if forward_stage.valid & stage_holds(write_stage, forward_stage.qp) then
    forward_next.value := write_stage.value;
  endif;

  -- Modify stage takes the write stage, checks and increments
  modify_next := modify_stage;
  if modify_stage.valid then
    if stage_holds(write_stage, modify_stage.qp) then
      input := write_stage.value;
    else
      assert !isundefined(modify_stage.value) "no value reached the modify stage";
      input := modify_stage.value;
    endif;
    assert input = modify_stage.expected "op saw a value a serial read-modify-write would not";
    modify_next.value := (input + 1) % VALUE_MOD;
  endif;

  -- Share each bank port between the read, the buffer and the write stage.
  -- While the buffer holds a write, a new write joins its tail, so no older
  -- value can land on top of a newer one.
  for b : bank_t do
    reading := reads_bank(read_stage, b);
    writing := writes_bank(write_stage, b);
    if reading then
      if writing then
        cover "a write loses the port to a read" true;
        buffer_push(b, write_stage.qp, write_stage.value);
      endif;
    elsif buffer[b].count > 0 then
      cover "the buffer drains while a matching read skips the RAM"
        read_stage.valid & bank_of(read_stage.qp) = b;
      buffer_drain(b);
      if writing then
        buffer_push(b, write_stage.qp, write_stage.value);
      endif;
    elsif writing then
      ram[write_stage.qp] := write_stage.value;
    endif;
  endfor;

  -- Advance the pipeline
  write_stage := modify_next;
  modify_stage := forward_next;
  forward_stage := read_next;
  read_stage := issued;

  -- Subtract each QP's serial count from all of its values. Every step of
  -- the pipeline is unchanged by this shift, and it keeps the state space small.
  if fire then
    normalize(issued.qp, shadow[issued.qp]);
  endif;

  -- Present the next op, holding a stalled one
  if source_valid & !fire then
    cover "an op stalls for the longest time" stall + 1 = STALL_LIMIT;
    assert stall < STALL_LIMIT "op stalled too long";
    stall := stall + 1;
  else
    stall := 0;
    if next < NUM_QP then
      source_valid := true;
      source_qp := next;
    else
      source_valid := false;
      undefine source_qp;
    endif;
  endif;
end;

ruleset d : 1..MAX_DEPTH do
  startstate "start"
  begin
    depth := d;
    source_valid := false;
    undefine source_qp;
    clear_stage(read_stage);
    clear_stage(forward_stage);
    clear_stage(modify_stage);
    clear_stage(write_stage);
    undefine buffer;
    for b : bank_t do
      buffer[b].count := 0;
    endfor;
    for q : qp_t do
      ram[q] := 0;
      shadow[q] := 0;
    endfor;
    stall := 0;
  end;
endruleset;

ruleset next : choice_t do
  rule "clock"
    next = NUM_QP | !(source_valid & !op_ready())
  ==>
  begin
    clock(next);
  end;
endruleset;

invariant "an idle slice holds the serial value of every QP"
  (!read_stage.valid & !forward_stage.valid & !modify_stage.valid & !write_stage.valid &
   forall b : bank_t do buffer[b].count = 0 endforall) ->
  forall q : qp_t do ram[q] = shadow[q] endforall;

cover "the buffer holds two writes of one QP"
  exists b : bank_t do
    buffer[b].count = 2 & buffer[b].qp[0] = buffer[b].qp[1]
  endexists;

liveness "a presented op issues"
  !source_valid;
