-- =============================================================================
-- hwd_pipe.m  One lookup pipeline bank, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

-- Both lines map to the one modelled set, which has a single way, so every
-- miss to one line evicts the other.
const
  LINE_COUNT    : 2;
  TRACKER_COUNT : 2;
  REQUEST_COUNT : 2;
  WRITE_BUDGET  : 2;
  SLOT_PERIOD   : 4;

-- =============================================================================
-- Types
-- =============================================================================

type
  Line     : 0 .. LINE_COUNT - 1;
  Tracker  : 0 .. TRACKER_COUNT - 1;
  Request  : 0 .. REQUEST_COUNT - 1;
  Version  : 0 .. WRITE_BUDGET;
  SlotTurn : 0 .. SLOT_PERIOD - 1;

  Mesi         : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  Directory    : enum { DIR_I, DIR_S, DIR_E };
  OpKind       : enum { OP_DEVICE, OP_SNOOP, OP_COMPLETION, OP_REPLAY };
  RequestState : enum { REQ_FREE, REQ_QUEUED, REQ_RETRY, REQ_PIPE, REQ_TRACKED };
  TrackerState : enum { TRK_FREE, TRK_CHAINED, TRK_WOKEN, TRK_VB_WAIT,
                        TRK_ISSUED, TRK_INPUTS_IN, TRK_COMPLETING };
  SlotState    : enum { SLOT_FREE, SLOT_WAITING, SLOT_IN_PIPE, SLOT_PARKED };

  -- Tag (valid, line) and state row (state, busy, tracker pointer) of the
  -- set. Only a miss that installs a line writes the tag.
  Row : record
    valid : boolean;
    line  : Line;
    state : Mesi;
    busy  : boolean;
    head  : Tracker;
  end;

  Op : record
    valid   : boolean;
    kind    : OpKind;
    line    : Line;
    request : Request;
    tracker : Tracker;
    view    : Row;
    vb_hit  : boolean;
  end;

  -- Older is set while the entry is the older of the two live requests
  RequestEntry : record
    state    : RequestState;
    line     : Line;
    is_write : boolean;
    older    : boolean;
  end;

  TrackerEntry : record
    state         : TrackerState;
    line          : Line;
    request       : Request;
    is_write      : boolean;
    successor     : Tracker;
    has_successor : boolean;
    go_hit        : boolean;
    fill          : Version;
  end;

  VictimEntry : record
    valid : boolean;
    line  : Line;
    dirty : boolean;
    data  : Version;
    taken : boolean;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  row_array       : Row;
  row_write_prev  : Row;
  row_write_now   : Row;
  victim          : VictimEntry;
  victim_new      : VictimEntry;
  stage_a         : Op;
  stage_t1        : Op;
  stage_t2        : Op;
  way_data        : Version;
  merge_pending   : boolean;
  merge_now       : boolean;
  merge_data      : Version;
  merge_bubble    : boolean;
  tag_bubble      : boolean;
  requests        : array [Request] of RequestEntry;
  trackers        : array [Tracker] of TrackerEntry;
  slot_state      : SlotState;
  slot_line       : Line;
  slot_parked     : Tracker;
  completion_turn : SlotTurn;
  dir             : array [Line] of Directory;
  memory          : array [Line] of Version;
  latest          : array [Line] of Version;
  writes_left     : 0 .. WRITE_BUDGET;

-- =============================================================================
-- Helpers
-- =============================================================================

-- Forwards of rows written at T2 now and in the cycle before
function row_view() : Row;
begin
  if row_write_now.valid then
    return row_write_now;
  elsif row_write_prev.valid then
    return row_write_prev;
  else
    return row_array;
  endif;
end;

-- Victim search at T1, with the victim allocated at T2 now forwarded
function victim_search(x : Line) : boolean;
begin
  return (victim.valid & victim.line = x)
         | (victim_new.valid & victim_new.line = x);
end;

-- The checks read the last row written, independent of the T1 forwards
function row_truth() : Row;
begin
  if row_write_now.valid then
    return row_write_now;
  elsif row_write_prev.valid then
    return row_write_prev;
  else
    return row_array;
  endif;
end;

function device_owns(x : Line) : boolean;
var r : Row;
begin
  r := row_truth();
  return r.valid & r.line = x & (r.state = MESI_E | r.state = MESI_M);
end;

-- The value the way holds once a pending merge write-back has landed
function data_truth() : Version;
begin
  if merge_pending then
    return merge_data;
  else
    return way_data;
  endif;
end;

function device_holds_latest(x : Line) : boolean;
var r : Row;
begin
  r := row_truth();
  return r.valid & r.line = x & r.state = MESI_M & data_truth() = latest[x];
end;

function readable_copy_current() : boolean;
var r : Row;
begin
  r := row_truth();
  return !(r.valid & r.state != MESI_I & !r.busy) | data_truth() = latest[r.line];
end;

function free_tracker_count() : 0 .. TRACKER_COUNT;
var count : 0 .. TRACKER_COUNT;
begin
  count := 0;
  for t : Tracker do
    if trackers[t].state = TRK_FREE then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- A port write can hit E or M and merge, and a write replayed on an owned
-- line always merges. Both are known only at T2, so the bubble is taken for
-- every such op when it leaves A.
function may_merge(op : Op) : boolean;
begin
  return op.valid
         & ((op.kind = OP_DEVICE & requests[op.request].is_write)
            | (op.kind = OP_COMPLETION & trackers[op.tracker].is_write
               & trackers[op.tracker].go_hit));
end;

-- A tracker owns its line from GO (or an owned replay) until its completion
-- reaches T2. It has no op in flight while it waits for its completion grant.
function owner_without_op(x : Line) : boolean;
begin
  return exists t : Tracker do
           trackers[t].state = TRK_INPUTS_IN & trackers[t].line = x
         endexists;
end;

function owner_of(x : Line) : Tracker;
var t : Tracker;
begin
  for u : Tracker do
    if trackers[u].state = TRK_INPUTS_IN & trackers[u].line = x then
      t := u;
    endif;
  endfor;
  return t;
end;

-- An older request from the port to the same line that has not retired
function older_pending(r : Request) : boolean;
begin
  return exists s : Request do
           s != r & requests[s].state != REQ_FREE
           & requests[s].line = requests[r].line & requests[s].older
         endexists;
end;

-- A younger same-line request waits while an older one is still queued
function older_pending_waiting(r : Request) : boolean;
begin
  return exists s : Request do
           s != r
           & (requests[s].state = REQ_QUEUED | requests[s].state = REQ_RETRY)
           & requests[s].line = requests[r].line & requests[s].older
         endexists;
end;

function request_in_early_stage(r : Request) : boolean;
begin
  return (stage_a.valid & stage_a.kind = OP_DEVICE & stage_a.request = r)
         | (stage_t1.valid & stage_t1.kind = OP_DEVICE & stage_t1.request = r);
end;

-- =============================================================================
-- Retire and refuse
-- =============================================================================

procedure retire_request(r : Request);
begin
  assert !older_pending(r) "same-line request retired ahead of an older one";
  for s : Request do
    if s != r & requests[s].state != REQ_FREE then
      requests[s].older := true;
    endif;
  endfor;
  undefine requests[r];
  requests[r].state := REQ_FREE;
end;

-- A refusal also refuses younger same-line requests of the port that are
-- already in A or T1, so that none of them passes the refused one.
procedure refuse(r : Request);
begin
  requests[r].state := REQ_RETRY;
  for s : Request do
    if s != r & requests[s].state = REQ_PIPE
       & requests[s].line = requests[r].line & requests[r].older then
      if request_in_early_stage(s) then
        requests[s].state := REQ_RETRY;
        if stage_a.valid & stage_a.kind = OP_DEVICE & stage_a.request = s then
          undefine stage_a;
          stage_a.valid := false;
        endif;
        if stage_t1.valid & stage_t1.kind = OP_DEVICE & stage_t1.request = s then
          undefine stage_t1;
          stage_t1.valid := false;
        endif;
      endif;
    endif;
  endfor;
end;

procedure write_row(r : Row);
begin
  row_write_now := r;
  row_write_now.valid := true;
end;

-- Data ops reach the macros at T2 in grant order. Only the cycle after a
-- merge is taken by its write-back.
function read_way() : Version;
begin
  assert !merge_now "data op at T2 meets a merge write-back";
  return way_data;
end;

procedure write_way(value : Version);
begin
  assert !merge_now "data op at T2 meets a merge write-back";
  way_data := value;
end;

procedure merge_way(value : Version);
begin
  assert !merge_now "data op at T2 meets a merge write-back";
  merge_pending := true;
  merge_data := value;
end;

procedure free_tracker(t : Tracker);
begin
  undefine trackers[t];
  trackers[t].state := TRK_FREE;
end;

-- =============================================================================
-- T2 decisions
-- =============================================================================

-- SnpInv answered from a row, the one snoop the model's host sends
procedure invalidate(var r : Row);
begin
  if r.state = MESI_M then
    memory[r.line] := read_way();
  endif;
  r.state := MESI_I;
  dir[r.line] := DIR_I;
  undefine slot_line;
  slot_state := SLOT_FREE;
end;

-- A snoop whose owner had an op between A and T2 at presentation parks here
procedure decide_snoop(op : Op);
var r : Row;
begin
  r := op.view;
  if r.valid & r.line = op.line & r.busy
     & (trackers[r.head].state = TRK_INPUTS_IN
        | trackers[r.head].state = TRK_COMPLETING) then
    slot_state := SLOT_PARKED;
    slot_parked := r.head;
    return;
  endif;

  if r.valid & r.line = op.line & r.state != MESI_I then
    invalidate(r);
    write_row(r);
    return;
  endif;
  if op.vb_hit then
    assert victim.valid | victim_new.valid "victim forward lost";
    if victim.valid & victim.line = op.line & !victim.taken then
      if victim.dirty then
        memory[op.line] := victim.data;
      endif;
      victim.taken := true;
    elsif victim_new.valid & victim_new.line = op.line & !victim_new.taken then
      if victim_new.dirty then
        memory[op.line] := victim_new.data;
      endif;
      victim_new.taken := true;
    endif;
  endif;
  dir[op.line] := DIR_I;
  undefine slot_line;
  slot_state := SLOT_FREE;
end;

function first_free_tracker() : Tracker;
var t : Tracker;
    found : boolean;
begin
  found := false;
  for u : Tracker do
    if !found & trackers[u].state = TRK_FREE then
      t := u;
      found := true;
    endif;
  endfor;
  return t;
end;

procedure allocate_tracker(op : Op; chained : boolean; vb_wait : boolean);
var t : Tracker;
begin
  t := first_free_tracker();
  trackers[t].line := op.line;
  trackers[t].request := op.request;
  trackers[t].is_write := requests[op.request].is_write;
  trackers[t].has_successor := false;
  trackers[t].go_hit := false;
  if chained then
    trackers[t].state := TRK_CHAINED;
    for u : Tracker do
      if u != t & trackers[u].state != TRK_FREE & trackers[u].line = op.line
         & !trackers[u].has_successor then
        trackers[u].has_successor := true;
        trackers[u].successor := t;
      endif;
    endfor;
  elsif vb_wait then
    trackers[t].state := TRK_VB_WAIT;
  else
    trackers[t].state := TRK_ISSUED;
  endif;
  requests[op.request].state := REQ_TRACKED;
end;

procedure decide_device(op : Op);
var r : Row;
    x : Line;
    t : Tracker;
begin
  r := op.view;
  x := op.line;

  -- Busy line joins the chain
  if r.valid & r.line = x & r.busy then
    if free_tracker_count() = 0 then
      refuse(op.request);
    else
      allocate_tracker(op, true, false);
    endif;
    return;
  endif;

  -- Hits
  if r.valid & r.line = x & r.state != MESI_I & !requests[op.request].is_write then
    assert read_way() = latest[x] "read hit returned a stale value";
    retire_request(op.request);
    return;
  endif;
  if r.valid & r.line = x & (r.state = MESI_E | r.state = MESI_M) then
    assert read_way() = latest[x] "write hit merged into a stale line";
    latest[x] := latest[x] + 1;
    merge_way(latest[x]);
    r.state := MESI_M;
    write_row(r);
    retire_request(op.request);
    return;
  endif;

  -- Misses and upgrades
  if free_tracker_count() = 0
     | (r.valid & r.line != x & r.busy)
     | (r.valid & r.line != x & (r.state = MESI_E | r.state = MESI_M)
        & (victim.valid | victim_new.valid)) then
    refuse(op.request);
    return;
  endif;

  if r.valid & r.line != x & (r.state = MESI_E | r.state = MESI_M) then
    victim_new.valid := true;
    victim_new.line := r.line;
    victim_new.dirty := r.state = MESI_M;
    victim_new.data := read_way();
    victim_new.taken := false;
  endif;

  -- The entry can be pulled between T1 and T2, so the wait is decided on
  -- the live victim buffer
  t := first_free_tracker();
  allocate_tracker(op, false, op.vb_hit & victim_search(x));
  if !(r.valid & r.line = x) then
    r.valid := true;
    r.line := x;
    r.state := MESI_I;
    tag_bubble := true;
  endif;
  r.busy := true;
  r.head := t;
  write_row(r);
end;

procedure decide_completion(op : Op);
var r : Row;
    t : Tracker;
    x : Line;
begin
  r := op.view;
  t := op.tracker;
  x := op.line;
  assert r.valid & r.line = x & r.busy & r.head = t "completion for a line it does not hold";

  -- Host halves and resent line make a whole line write. Only a write
  -- replayed on an owned line merges over the way.
  if trackers[t].is_write then
    if !trackers[t].go_hit then
      assert trackers[t].fill = latest[x] "write merged into a stale fill";
    else
      assert r.state = MESI_E | r.state = MESI_M "replay hit lost its line";
      assert read_way() = latest[x] "replay hit merged into a stale line";
    endif;
    latest[x] := latest[x] + 1;
    if trackers[t].go_hit then
      merge_way(latest[x]);
    else
      write_way(latest[x]);
    endif;
    r.state := MESI_M;
  else
    assert trackers[t].fill = latest[x] "read fill is stale";
    write_way(trackers[t].fill);
    r.state := MESI_S;
  endif;

  -- The pointer in the state row is handed over with the row, no tag write
  if trackers[t].has_successor then
    r.head := trackers[t].successor;
    trackers[trackers[t].successor].state := TRK_WOKEN;
  else
    r.busy := false;
    undefine r.head;
  endif;

  -- Parked snoop answered from the installed state
  if slot_state = SLOT_PARKED then
    if slot_parked = t then
      undefine slot_parked;
      if r.state = MESI_M then
        memory[x] := latest[x];
      endif;
      r.state := MESI_I;
      dir[x] := DIR_I;
      undefine slot_line;
      slot_state := SLOT_FREE;
    endif;
  endif;
  write_row(r);

  retire_request(trackers[t].request);
  free_tracker(t);
end;

-- A write replay that hits E or M counts as holding its GO
procedure decide_replay(op : Op);
var r : Row;
    t : Tracker;
begin
  r := op.view;
  t := op.tracker;
  if op.vb_hit & victim_search(op.line) then
    trackers[t].state := TRK_VB_WAIT;
  elsif r.state != MESI_I & !trackers[t].is_write then
    assert read_way() = latest[op.line] "replayed read hit a stale line";
    if trackers[t].has_successor then
      r.head := trackers[t].successor;
      trackers[trackers[t].successor].state := TRK_WOKEN;
    else
      r.busy := false;
      undefine r.head;
    endif;
    write_row(r);
    retire_request(trackers[t].request);
    free_tracker(t);
  elsif r.state = MESI_E | r.state = MESI_M then
    trackers[t].go_hit := true;
    trackers[t].state := TRK_INPUTS_IN;
  else
    trackers[t].state := TRK_ISSUED;
  endif;
end;

-- =============================================================================
-- Arbiter
-- =============================================================================

function completion_wanted(t : Tracker) : boolean;
begin
  return trackers[t].state = TRK_INPUTS_IN;
end;

procedure arbitrate();
var chosen : boolean;
begin
  chosen := false;
  undefine stage_a;
  stage_a.valid := false;

  -- Park at presentation, with the slot granted to another op
  if slot_state = SLOT_WAITING then
    if owner_without_op(slot_line) then
      slot_state := SLOT_PARKED;
      slot_parked := owner_of(slot_line);
    endif;
  endif;

  -- Completion a parked snoop waits on
  if slot_state = SLOT_PARKED then
    if completion_wanted(slot_parked) then
      stage_a.valid := true;
      stage_a.kind := OP_COMPLETION;
      stage_a.tracker := slot_parked;
      stage_a.line := trackers[slot_parked].line;
      trackers[slot_parked].state := TRK_COMPLETING;
      chosen := true;
    endif;
  endif;

  -- Snoop, except on the completion turn
  if !chosen & slot_state = SLOT_WAITING
     & !(completion_turn = 0
         & exists t : Tracker do completion_wanted(t) endexists) then
    stage_a.valid := true;
    stage_a.kind := OP_SNOOP;
    stage_a.line := slot_line;
    slot_state := SLOT_IN_PIPE;
    chosen := true;
  endif;

  -- Other completions
  for t : Tracker do
    if !chosen & completion_wanted(t) then
      stage_a.valid := true;
      stage_a.kind := OP_COMPLETION;
      stage_a.tracker := t;
      stage_a.line := trackers[t].line;
      trackers[t].state := TRK_COMPLETING;
      chosen := true;
    endif;
  endfor;

  -- Chain replays
  for t : Tracker do
    if !chosen & trackers[t].state = TRK_WOKEN then
      stage_a.valid := true;
      stage_a.kind := OP_REPLAY;
      stage_a.tracker := t;
      stage_a.line := trackers[t].line;
      trackers[t].state := TRK_CHAINED;
      chosen := true;
    endif;
  endfor;

  -- Port requests, retries first
  for r : Request do
    if !chosen & requests[r].state = REQ_RETRY & !older_pending_waiting(r) then
      stage_a.valid := true;
      stage_a.kind := OP_DEVICE;
      stage_a.request := r;
      stage_a.line := requests[r].line;
      requests[r].state := REQ_PIPE;
      chosen := true;
    endif;
  endfor;
  for r : Request do
    if !chosen & requests[r].state = REQ_QUEUED & !older_pending_waiting(r) then
      stage_a.valid := true;
      stage_a.kind := OP_DEVICE;
      stage_a.request := r;
      stage_a.line := requests[r].line;
      requests[r].state := REQ_PIPE;
      chosen := true;
    endif;
  endfor;

  if slot_state = SLOT_WAITING | slot_state = SLOT_IN_PIPE then
    completion_turn := (completion_turn + 1) % SLOT_PERIOD;
  endif;
end;

-- =============================================================================
-- Clock
-- =============================================================================

rule "clock"
  true
==>
var op      : Op;
    a_holds : boolean;
    landing : Version;
begin
  -- Merge write-back of the previous T2
  merge_now := merge_pending;
  if merge_pending then
    landing := merge_data;
  endif;
  merge_pending := false;
  undefine merge_data;

  -- T2 decides
  tag_bubble := false;
  if stage_t2.valid then
    op := stage_t2;
    switch op.kind
    case OP_SNOOP:
      decide_snoop(op);
    case OP_DEVICE:
      decide_device(op);
    case OP_COMPLETION:
      decide_completion(op);
    case OP_REPLAY:
      decide_replay(op);
    endswitch;
  endif;

  -- T1 reads the rows and searches the victim buffer
  if stage_t1.valid then
    stage_t1.view := row_view();
    stage_t1.vb_hit := victim_search(stage_t1.line);
  endif;

  if merge_now then
    way_data := landing;
    merge_now := false;
  endif;

  -- Advance, with A held by tag write and merge bubbles
  a_holds := tag_bubble | merge_bubble;
  stage_t2 := stage_t1;
  if a_holds then
    undefine stage_t1;
    stage_t1.valid := false;
    merge_bubble := false;
  else
    stage_t1 := stage_a;
    merge_bubble := may_merge(stage_a);
    arbitrate();
  endif;

  -- Row and victim writes become readable
  if row_write_prev.valid then
    row_array := row_write_prev;
  endif;
  row_write_prev := row_write_now;
  undefine row_write_now;
  row_write_now.valid := false;
  if victim_new.valid then
    victim := victim_new;
    undefine victim_new;
    victim_new.valid := false;
  endif;
end;

-- =============================================================================
-- Port and host
-- =============================================================================

ruleset r : Request; x : Line; is_write : boolean do
  rule "port issues a line request"
    requests[r].state = REQ_FREE & (!is_write | writes_left > 0)
  ==>
  begin
    requests[r].older := forall s : Request do
                           s = r | requests[s].state = REQ_FREE
                         endforall;
    requests[r].state := REQ_QUEUED;
    requests[r].line := x;
    requests[r].is_write := is_write;
    if is_write then
      writes_left := writes_left - 1;
    endif;
  end;
endruleset;

ruleset t : Tracker do
  rule "host sends GO and data"
    trackers[t].state = TRK_ISSUED
    & !(slot_state != SLOT_FREE & slot_line = trackers[t].line)
  ==>
  var x : Line;
  begin
    x := trackers[t].line;
    assert dir[x] != DIR_E "ownership request from the owner";
    trackers[t].fill := memory[x];
    if trackers[t].is_write then
      dir[x] := DIR_E;
    else
      dir[x] := DIR_S;
    endif;
    trackers[t].state := TRK_INPUTS_IN;
  end;
endruleset;

ruleset x : Line do
  rule "host sends SnpInv"
    dir[x] != DIR_I & slot_state = SLOT_FREE
  ==>
  begin
    slot_state := SLOT_WAITING;
    slot_line := x;
  end;

  rule "host CPU writes an unowned line"
    dir[x] = DIR_I & writes_left > 0
    & !(slot_state != SLOT_FREE & slot_line = x)
  ==>
  begin
    assert memory[x] = latest[x] "host memory stale while unowned";
    writes_left := writes_left - 1;
    latest[x] := latest[x] + 1;
    memory[x] := latest[x];
  end;
endruleset;

-- WritePull, data and Cmp in one step
rule "host pulls the victim"
  victim.valid & !(slot_state != SLOT_FREE & slot_line = victim.line)
==>
var x : Line;
begin
  x := victim.line;
  if !victim.taken then
    memory[x] := victim.data;
  endif;
  dir[x] := DIR_I;
  undefine victim;
  victim.valid := false;
  for t : Tracker do
    if trackers[t].state = TRK_VB_WAIT & trackers[t].line = x then
      trackers[t].state := TRK_ISSUED;
    endif;
  endfor;
end;

-- =============================================================================
-- Initial state
-- =============================================================================

startstate "reset"
begin
  undefine row_array;
  row_array.valid := false;
  undefine row_write_prev;
  row_write_prev.valid := false;
  undefine row_write_now;
  row_write_now.valid := false;
  undefine victim;
  victim.valid := false;
  undefine victim_new;
  victim_new.valid := false;
  undefine stage_a;
  stage_a.valid := false;
  undefine stage_t1;
  stage_t1.valid := false;
  undefine stage_t2;
  stage_t2.valid := false;
  undefine way_data;
  merge_pending := false;
  merge_now := false;
  undefine merge_data;
  merge_bubble := false;
  tag_bubble := false;
  for r : Request do
    undefine requests[r];
    requests[r].state := REQ_FREE;
  endfor;
  for t : Tracker do
    undefine trackers[t];
    trackers[t].state := TRK_FREE;
  endfor;
  slot_state := SLOT_FREE;
  undefine slot_line;
  undefine slot_parked;
  completion_turn := 0;
  for x : Line do
    dir[x] := DIR_I;
    memory[x] := 0;
    latest[x] := 0;
  endfor;
  writes_left := WRITE_BUDGET;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

-- Single ownership
invariant "device E or M only while the directory shows the device as owner"
  forall x : Line do
    device_owns(x) -> dir[x] = DIR_E
  endforall;

-- Data
invariant "every readable device copy is current"
  readable_copy_current();

invariant "latest value is never lost"
  forall x : Line do
    memory[x] = latest[x] | device_holds_latest(x)
    | (victim.valid & victim.line = x & !victim.taken & victim.data = latest[x])
    | (victim_new.valid & victim_new.line = x & !victim_new.taken
       & victim_new.data = latest[x])
  endforall;

-- Snoop progress
invariant "a parked snoop waits on the owner of its line"
  slot_state = SLOT_PARKED
  -> (trackers[slot_parked].line = slot_line
      & (trackers[slot_parked].state = TRK_INPUTS_IN
         | trackers[slot_parked].state = TRK_COMPLETING));

-- Progress
liveness "every snoop is answered and every request retires"
  slot_state = SLOT_FREE
  & (forall r : Request do requests[r].state = REQ_FREE endforall);
