-- =============================================================================
-- hwd_msg.m  Device cache and home agent message model
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  LINE_COUNT     : 2;
  TRACKER_COUNT  : 2;
  VICTIM_COUNT   : 1;
  COMMIT_COUNT   : 2;
  COMMIT_SHARE   : 1;
  WRITE_BUDGET   : 2;

  -- With all of them enabled the check runs past its time limit, so the
  -- runner clears some of them in each of its runs
  SCOPE_RD_CURR  : true;
  SCOPE_FLUSH    : true;
  SCOPE_OWN_READ : true;
  SCOPE_BAD_GO   : true;

-- =============================================================================
-- Types
-- =============================================================================

type
  Line    : scalarset(LINE_COUNT);
  Tracker : scalarset(TRACKER_COUNT);
  Victim  : scalarset(VICTIM_COUNT);
  Commit  : scalarset(COMMIT_COUNT);
  Version : 0 .. WRITE_BUDGET;
  Halves  : 0 .. 2;

  Mesi         : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  Directory    : enum { DIR_I, DIR_S, DIR_E };
  TrackerState : enum { TRK_FREE, TRK_CHAINED, TRK_VB_WAIT, TRK_RD_CURR_WAIT,
                        TRK_ISSUED, TRK_COMPLETING };
  RequestKind  : enum { KIND_RD_CURR, KIND_RD_SHARED, KIND_RD_OWNED,
                        KIND_WR_PARTIAL, KIND_WR_FULL };
  ReqOpcode    : enum { OP_RD_CURR, OP_RD_SHARED, OP_RD_OWN, OP_RD_OWN_NO_DATA };
  GoState      : enum { GO_NONE, GO_I, GO_S, GO_E, GO_M };
  SnoopOpcode  : enum { SNP_DATA, SNP_INV, SNP_CUR };
  RspOpcode    : enum { RSP_I_HIT_I, RSP_V_HIT_V, RSP_I_HIT_SE, RSP_S_HIT_SE,
                        RSP_S_FWD_M, RSP_I_FWD_M, RSP_V_FWD_V };
  VictimState  : enum { VB_FREE, VB_REQ_SENT, VB_PULL_SENT,
                        VB_DATA_SENT, VB_CMP_SENT };
  SlotState    : enum { SLOT_FREE, SLOT_PARKED };
  FlushState   : enum { FLUSH_IDLE, FLUSH_ACTIVE };

  -- Message fields sit on the entry that owns the message. Every channel is
  -- unordered except the GO to snoop order, which the snoop delivery rule keeps.
  TrackerEntry : record
    state            : TrackerState;
    line             : Line;
    kind             : RequestKind;
    member           : boolean;
    successor        : Tracker;
    has_successor    : boolean;
    replay_hit       : boolean;
    go               : GoState;
    halves_seen      : Halves;
    fill_value       : Version;
    commit_held      : boolean;
    commit_line      : Commit;
    park_valid       : boolean;
    park_opcode      : SnoopOpcode;

    -- Messages in flight
    req_in_flight    : boolean;
    go_in_flight     : GoState;
    halves_in_flight : Halves;

    -- Checks only
    floor_version    : Version;
    ceiling_version  : Version;
    older            : array [Tracker] of boolean;
  end;

  LineEntry : record
    state : Mesi;
    data  : Version;
    busy  : boolean;
    head  : Tracker;
  end;

  VictimEntry : record
    state     : VictimState;
    line      : Line;
    dirty     : boolean;
    data      : Version;
    taken     : boolean;
    data_full : boolean;
  end;

  -- The owner is kept for the checks only
  CommitLine : record
    busy  : boolean;
    owner : Tracker;
  end;

  SnoopSlot : record
    state  : SlotState;
    opcode : SnoopOpcode;
    line   : Line;
  end;

  HostLine : record
    dir             : Directory;
    memory          : Version;
    snoop_pending   : boolean;
    snoop_in_flight : boolean;
    snoop_opcode    : SnoopOpcode;
    rsp_in_flight   : boolean;
    rsp_opcode      : RspOpcode;
    data_in_flight  : boolean;
    data_value      : Version;
  end;

-- =============================================================================
-- State
-- =============================================================================

var
  trackers      : array [Tracker] of TrackerEntry;
  lines         : array [Line] of LineEntry;
  victims       : array [Victim] of VictimEntry;
  slot          : SnoopSlot;
  host          : array [Line] of HostLine;
  latest        : array [Line] of Version;
  commit        : array [Commit] of CommitLine;
  writes_left   : 0 .. WRITE_BUDGET;
  flush         : FlushState;
  flush_line    : Line;

-- =============================================================================
-- Helpers
-- =============================================================================

function opcode_of(kind : RequestKind) : ReqOpcode;
begin
  switch kind
  case KIND_RD_CURR:
    return OP_RD_CURR;
  case KIND_RD_SHARED:
    return OP_RD_SHARED;
  case KIND_WR_FULL:
    return OP_RD_OWN_NO_DATA;
  else
    return OP_RD_OWN;
  endswitch;
end;

function is_write(kind : RequestKind) : boolean;
begin
  return kind = KIND_WR_PARTIAL | kind = KIND_WR_FULL;
end;

function is_read(kind : RequestKind) : boolean;
begin
  return kind = KIND_RD_SHARED | kind = KIND_RD_CURR | kind = KIND_RD_OWNED;
end;

function in_scope(kind : RequestKind) : boolean;
begin
  return (SCOPE_RD_CURR | kind != KIND_RD_CURR)
         & (SCOPE_OWN_READ | kind != KIND_RD_OWNED);
end;

function go_allowed(opcode : ReqOpcode; go : GoState) : boolean;
begin
  switch opcode
  case OP_RD_CURR:
    return go = GO_NONE;
  case OP_RD_SHARED:
    return go = GO_S | go = GO_I;
  case OP_RD_OWN:
    return go = GO_E | go = GO_M | go = GO_I;
  case OP_RD_OWN_NO_DATA:
    return go = GO_E | go = GO_I;
  endswitch;
end;

-- An illegal GO state is logged and completes as GO-I. A replay that hit E
-- or M received no GO message, so its state is never illegal.
function go_effective(t : Tracker) : GoState;
begin
  if trackers[t].replay_hit
     | go_allowed(opcode_of(trackers[t].kind), trackers[t].go) then
    return trackers[t].go;
  else
    return GO_I;
  endif;
end;

function expects_go(t : Tracker) : boolean;
begin
  return trackers[t].kind != KIND_RD_CURR;
end;

function expects_halves(t : Tracker) : boolean;
begin
  return trackers[t].kind != KIND_WR_FULL & !trackers[t].replay_hit;
end;

function halves_in(t : Tracker) : boolean;
begin
  return !expects_halves(t)
         | trackers[t].halves_seen = 2;
end;

function host_inputs_in(t : Tracker) : boolean;
begin
  return (!expects_go(t) | trackers[t].go != GO_NONE) & halves_in(t);
end;

-- Only a write that is granted ownership commits, so only it asks for a resend
function needs_resend(t : Tracker) : boolean;
begin
  return is_write(trackers[t].kind)
         & (go_effective(t) = GO_E | go_effective(t) = GO_M);
end;

function commit_held_unparked() : 0 .. COMMIT_COUNT;
var count : 0 .. COMMIT_COUNT;
begin
  count := 0;
  for c : Commit do
    if commit[c].busy then
      if !trackers[commit[c].owner].park_valid then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function commit_line_free() : boolean;
begin
  return exists c : Commit do !commit[c].busy endexists;
end;

function in_chain(t : Tracker; x : Line) : boolean;
begin
  return trackers[t].state != TRK_FREE
         & trackers[t].line = x
         & trackers[t].member;
end;

function rd_curr_live(x : Line) : boolean;
begin
  return exists t : Tracker do
           trackers[t].state != TRK_FREE
           & trackers[t].line = x
           & trackers[t].kind = KIND_RD_CURR
           & !trackers[t].member
         endexists;
end;

function victim_holds(x : Line) : boolean;
begin
  return exists v : Victim do
           victims[v].state != VB_FREE & victims[v].line = x
         endexists;
end;

function victim_before_pull(v : Victim) : boolean;
begin
  return victims[v].state = VB_REQ_SENT
         | victims[v].state = VB_PULL_SENT;
end;

function go_in_flight_for(x : Line) : boolean;
begin
  return exists t : Tracker do
           trackers[t].state != TRK_FREE
           & trackers[t].line = x
           & trackers[t].go_in_flight != GO_NONE
         endexists;
end;

function snoops_outstanding() : 0 .. LINE_COUNT;
var count : 0 .. LINE_COUNT;
begin
  count := 0;
  for x : Line do
    if host[x].snoop_in_flight then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- The host keeps its own CPU off a line from WritePull until the pull data
-- lands, because the pull data would overwrite the CPU write.
function host_pull_pending(x : Line) : boolean;
begin
  return exists v : Victim do
           (victims[v].state = VB_PULL_SENT | victims[v].state = VB_DATA_SENT)
           & victims[v].line = x
         endexists;
end;

-- A tracker that holds GO (or a write replay that hit E or M) and has not
-- retired is the one a snoop must park on.
function holds_go(t : Tracker) : boolean;
begin
  return (trackers[t].state = TRK_ISSUED | trackers[t].state = TRK_COMPLETING)
         & trackers[t].go != GO_NONE;
end;

-- =============================================================================
-- Entry release
-- =============================================================================

procedure free_tracker(t : Tracker);
begin
  for u : Tracker do
    if trackers[u].state != TRK_FREE then
      trackers[u].older[t] := false;
    endif;
  endfor;
  undefine trackers[t];
  trackers[t].state := TRK_FREE;
end;

-- The D2H Request channel is unordered with unbounded delay, so a tracker
-- that becomes ready puts its request on the channel in the same step
procedure make_ready(t : Tracker);
begin
  trackers[t].state := TRK_ISSUED;
  trackers[t].req_in_flight := true;
end;

procedure free_victim(v : Victim);
begin
  undefine victims[v];
  victims[v].state := VB_FREE;
end;

-- Hand the line to the next tracker in its chain, or release it
procedure pass_line(t : Tracker);
var x : Line;
begin
  x := trackers[t].line;
  if trackers[t].has_successor then
    lines[x].head := trackers[t].successor;
  else
    lines[x].busy := false;
    undefine lines[x].head;
  endif;
end;

-- Every request comes from one port in allocation order. A request must not
-- be served data older than an older request of its line was served, nor
-- newer than a younger one, and a younger write caps the older requests at
-- the value it replaced. Only a RdCurr keeps a floor, because a read that
-- installs its line is held to the latest value instead.
procedure cap_older(u : Tracker; value : Version; wrote : boolean);
var cap : Version;
begin
  cap := value;
  if wrote then
    cap := value - 1;
  endif;
  if cap < trackers[u].ceiling_version then
    trackers[u].ceiling_version := cap;
  endif;
end;

procedure note_hit(x : Line; value : Version; wrote : boolean);
begin
  for u : Tracker do
    if trackers[u].state != TRK_FREE & trackers[u].line = x then
      cap_older(u, value, wrote);
    endif;
  endfor;
end;

procedure note_served(t : Tracker; value : Version; wrote : boolean);
begin
  assert value <= trackers[t].ceiling_version
    "request served data newer than a younger request of its line";
  for u : Tracker do
    if u != t & trackers[u].state != TRK_FREE then
      if trackers[t].older[u] then
        cap_older(u, value, wrote);
      elsif trackers[u].older[t] & trackers[u].kind = KIND_RD_CURR
            & trackers[u].floor_version < value then
        trackers[u].floor_version := value;
      endif;
    endif;
  endfor;
end;

procedure check_order(t : Tracker);
begin
  for u : Tracker do
    if u != t & trackers[u].state != TRK_FREE then
      assert !(trackers[t].older[u] & in_chain(u, trackers[t].line))
        "same-line request retired ahead of an older one";
    endif;
  endfor;
end;

-- =============================================================================
-- Snoop answers
-- =============================================================================

procedure send_response(x : Line; rsp : RspOpcode; with_data : boolean;
                        value : Version);
begin
  assert !host[x].rsp_in_flight "second response for one snoop";
  host[x].rsp_in_flight := true;
  host[x].rsp_opcode := rsp;
  if with_data then
    host[x].data_in_flight := true;
    host[x].data_value := value;
  endif;
end;

procedure answer_from_line(x : Line; opcode : SnoopOpcode);
begin
  switch lines[x].state
  case MESI_I:
    send_response(x, RSP_I_HIT_I, false, 0);
  case MESI_S, MESI_E:
    switch opcode
    case SNP_DATA:
      send_response(x, RSP_S_HIT_SE, false, 0);
      lines[x].state := MESI_S;
    case SNP_INV:
      send_response(x, RSP_I_HIT_SE, false, 0);
      lines[x].state := MESI_I;
      undefine lines[x].data;
    case SNP_CUR:
      send_response(x, RSP_V_HIT_V, false, 0);
    endswitch;
  case MESI_M:
    switch opcode
    case SNP_DATA:
      send_response(x, RSP_S_FWD_M, true, lines[x].data);
      lines[x].state := MESI_S;
    case SNP_INV:
      send_response(x, RSP_I_FWD_M, true, lines[x].data);
      lines[x].state := MESI_I;
      undefine lines[x].data;
    case SNP_CUR:
      send_response(x, RSP_V_FWD_V, true, lines[x].data);
    endswitch;
  endswitch;
end;

procedure answer_from_victim(v : Victim; opcode : SnoopOpcode);
var x : Line;
begin
  x := victims[v].line;
  if opcode = SNP_CUR then
    if victims[v].dirty & !victims[v].taken then
      send_response(x, RSP_V_FWD_V, true, victims[v].data);
    else
      send_response(x, RSP_V_HIT_V, false, 0);
    endif;
  elsif victims[v].taken then
    send_response(x, RSP_I_HIT_I, false, 0);
  elsif victims[v].dirty then
    send_response(x, RSP_I_FWD_M, true, victims[v].data);
    victims[v].taken := true;
  else
    send_response(x, RSP_I_HIT_SE, false, 0);
    victims[v].taken := true;
  endif;
end;

-- =============================================================================
-- Device requests
-- =============================================================================

ruleset x : Line; kind : RequestKind do

  rule "device read hit"
    in_scope(kind) & is_read(kind)
    & !lines[x].busy & lines[x].state != MESI_I
    & !(flush = FLUSH_ACTIVE & x = flush_line)
  ==>
  begin
    assert lines[x].data = latest[x] "read hit returned a stale value";
    note_hit(x, lines[x].data, false);
  end;

  rule "device write hit"
    is_write(kind)
    & !lines[x].busy
    & (lines[x].state = MESI_E | lines[x].state = MESI_M)
    & writes_left > 0
    & !(flush = FLUSH_ACTIVE & x = flush_line)
  ==>
  begin
    assert lines[x].data = latest[x] "write hit merged into a stale line";
    writes_left := writes_left - 1;
    latest[x] := latest[x] + 1;
    lines[x].data := latest[x];
    lines[x].state := MESI_M;
    note_hit(x, latest[x], true);
  end;

  ruleset t : Tracker do
    rule "device request allocates a tracker"
      trackers[t].state = TRK_FREE
      & in_scope(kind)
      & !(flush = FLUSH_ACTIVE & x = flush_line)
      & (!is_write(kind) | writes_left > 0)
      & (lines[x].busy
         | (is_read(kind) & lines[x].state = MESI_I)
         | (is_write(kind)
            & (lines[x].state = MESI_I | lines[x].state = MESI_S)))
    ==>
    begin
      for u : Tracker do
        trackers[t].older[u] := u != t & trackers[u].state != TRK_FREE
                                & trackers[u].line = x;
      endfor;
      trackers[t].line := x;
      trackers[t].kind := kind;
      trackers[t].has_successor := false;
      trackers[t].replay_hit := false;
      trackers[t].go := GO_NONE;
      trackers[t].halves_seen := 0;
      trackers[t].commit_held := false;
      trackers[t].park_valid := false;
      if kind = KIND_RD_CURR then
        trackers[t].floor_version := latest[x];
      endif;
      trackers[t].ceiling_version := WRITE_BUDGET;
      trackers[t].req_in_flight := false;
      trackers[t].go_in_flight := GO_NONE;
      trackers[t].halves_in_flight := 0;
      if is_write(kind) then
        writes_left := writes_left - 1;
      endif;

      -- A RdCurr that misses an idle line takes no way and marks nothing. One
      -- that finds the line busy joins the chain, because the line can hold
      -- dirty data that memory does not have yet. A miss beside a RdCurr
      -- without a way heads the chain in state I and is held until the
      -- RdCurr retires, so the host never sees another request or an
      -- eviction of the line while the RdCurr is outstanding. It does not
      -- wait for a victim entry, because the RdCurr waits for it.
      trackers[t].member := kind != KIND_RD_CURR | lines[x].busy
                            | rd_curr_live(x);
      if !trackers[t].member then
        if victim_holds(x) then
          trackers[t].state := TRK_VB_WAIT;
        else
          make_ready(t);
        endif;

      elsif !lines[x].busy & rd_curr_live(x) then
        lines[x].busy := true;
        lines[x].head := t;
        trackers[t].state := TRK_RD_CURR_WAIT;

      elsif lines[x].busy then
        trackers[t].state := TRK_CHAINED;
        for u : Tracker do
          if u != t & in_chain(u, x) then
            if !trackers[u].has_successor then
              trackers[u].has_successor := true;
              trackers[u].successor := t;
            endif;
          endif;
        endfor;

      else
        lines[x].busy := true;
        lines[x].head := t;
        if victim_holds(x) then
          trackers[t].state := TRK_VB_WAIT;
        else
          make_ready(t);
        endif;
      endif;
    end;
  endruleset;

endruleset;

-- =============================================================================
-- Completion
-- =============================================================================

-- The completion installs the state, answers a parked snoop from that state,
-- hands the line on and frees the commit line, all in one step
procedure complete(t : Tracker);
var x     : Line;
    value : Version;
    go    : GoState;
    c     : Commit;
begin
  x := trackers[t].line;
  go := go_effective(t);
  assert trackers[t].halves_in_flight = 0 & trackers[t].go_in_flight = GO_NONE
    "tracker retired with host messages still owed to it";
  if expects_halves(t) then
    value := trackers[t].fill_value;
  endif;

  switch trackers[t].kind
  case KIND_RD_CURR:
    assert value <= latest[x] "RdCurr returned a value the line never had";
    assert value >= trackers[t].floor_version
      "RdCurr returned data older than at issue or than an older request";

  case KIND_RD_SHARED:
    if go = GO_S then
      assert value = latest[x] "read fill is stale";
      lines[x].state := MESI_S;
      lines[x].data := value;
    else
      lines[x].state := MESI_I;
      undefine lines[x].data;
    endif;

  case KIND_RD_OWNED:
    if go = GO_E | go = GO_M then
      assert value = latest[x] "ownership read fill is stale";
      if go = GO_E then
        lines[x].state := MESI_E;
      else
        lines[x].state := MESI_M;
      endif;
      lines[x].data := value;
    else
      lines[x].state := MESI_I;
      undefine lines[x].data;
    endif;

  case KIND_WR_PARTIAL, KIND_WR_FULL:
    if go = GO_E | go = GO_M then
      assert trackers[t].commit_held "write committed without its resent line";
      c := trackers[t].commit_line;
      assert commit[c].busy & commit[c].owner = t
        "write committed another write's line";
      if trackers[t].kind = KIND_WR_PARTIAL then
        if trackers[t].replay_hit then
          value := lines[x].data;
        endif;
        assert value = latest[x] "partial write merged into a stale line";
      endif;
      latest[x] := latest[x] + 1;
      lines[x].state := MESI_M;
      lines[x].data := latest[x];
      note_served(t, latest[x], true);
      undefine commit[c];
      commit[c].busy := false;
    else
      -- GO-I drops the line even when the write started from S
      assert !trackers[t].commit_held "write without ownership took a commit line";
      lines[x].state := MESI_I;
      undefine lines[x].data;
    endif;
  endswitch;

  if is_read(trackers[t].kind) then
    note_served(t, value, false);
  endif;

  if trackers[t].park_valid then
    assert slot.state = SLOT_PARKED & slot.line = x
           & slot.opcode = trackers[t].park_opcode
      "park record does not match the snoop slot";
    answer_from_line(x, trackers[t].park_opcode);
    undefine slot;
    slot.state := SLOT_FREE;
  endif;

  if trackers[t].member then
    check_order(t);
    pass_line(t);
  else
    for u : Tracker do
      if trackers[u].state = TRK_RD_CURR_WAIT & trackers[u].line = x then
        make_ready(u);
      endif;
    endfor;
  endif;
  free_tracker(t);
end;

-- =============================================================================
-- Tracker progress
-- =============================================================================

ruleset t : Tracker do

  -- Chain replay
  rule "woken tracker replays"
    trackers[t].state = TRK_CHAINED & lines[trackers[t].line].head = t
  ==>
  var x : Line;
  begin
    x := trackers[t].line;
    if victim_holds(x) then
      trackers[t].state := TRK_VB_WAIT;

    elsif is_read(trackers[t].kind) & lines[x].state != MESI_I then
      assert lines[x].data = latest[x] "replayed read hit a stale line";
      note_served(t, lines[x].data, false);
      check_order(t);
      pass_line(t);
      free_tracker(t);

    -- A write replay that hits E or M has no GO message to wait for, but it
    -- must hold the line like one that has, so snoops park until it commits.
    elsif is_write(trackers[t].kind)
          & (lines[x].state = MESI_E | lines[x].state = MESI_M) then
      trackers[t].replay_hit := true;
      if lines[x].state = MESI_E then
        trackers[t].go := GO_E;
      else
        trackers[t].go := GO_M;
      endif;
      trackers[t].state := TRK_ISSUED;

    else
      make_ready(t);
    endif;
  end;


  -- GO receipt
  rule "H2D GO received"
    trackers[t].state != TRK_FREE & trackers[t].go_in_flight != GO_NONE
  ==>
  begin
    assert trackers[t].state = TRK_ISSUED "GO for a tracker not issued";
    assert trackers[t].go = GO_NONE "duplicate GO";
    assert expects_go(t) "GO for RdCurr";
    trackers[t].go := trackers[t].go_in_flight;
    trackers[t].go_in_flight := GO_NONE;
  end;

  -- Both halves carry the same host snapshot, so only their count is kept
  rule "H2D data half received"
    trackers[t].state != TRK_FREE & trackers[t].halves_in_flight > 0
  ==>
  begin
    assert trackers[t].state = TRK_ISSUED "data for a tracker not issued";
    assert expects_halves(t) "data for a request that carries none";
    assert trackers[t].halves_seen < 2 "duplicate data half";
    trackers[t].halves_seen := trackers[t].halves_seen + 1;
    trackers[t].halves_in_flight := trackers[t].halves_in_flight - 1;
  end;

  -- Completion without commit
  rule "completion op retires"
    trackers[t].state = TRK_ISSUED
    & host_inputs_in(t)
    & !needs_resend(t)
  ==>
  begin
    complete(t);
  end;

  -- Completion with commit
  rule "write completion commits and retires"
    trackers[t].state = TRK_COMPLETING
  ==>
  begin
    complete(t);
  end;

endruleset;

-- A write asks for its line only once it holds GO and every half, and a
-- tracker without a parked snoop takes a commit line only while fewer than
-- COMMIT_SHARE lines are held by such trackers, so that a tracker with a
-- parked snoop always finds one
ruleset t : Tracker; c : Commit do
  rule "port resends write line"
    trackers[t].state = TRK_ISSUED
    & needs_resend(t)
    & host_inputs_in(t)
    & !commit[c].busy
    & (trackers[t].park_valid | commit_held_unparked() < COMMIT_SHARE)
  ==>
  begin
    commit[c].busy := true;
    commit[c].owner := t;
    trackers[t].commit_held := true;
    trackers[t].commit_line := c;
    trackers[t].state := TRK_COMPLETING;
  end;
endruleset;

-- =============================================================================
-- Evictions and victim buffer
-- =============================================================================

ruleset x : Line do
  rule "silent drop of a shared line"
    lines[x].state = MESI_S & !lines[x].busy
  ==>
  begin
    lines[x].state := MESI_I;
    undefine lines[x].data;
  end;

  ruleset v : Victim do
    rule "eviction into victim buffer"
      (lines[x].state = MESI_E | lines[x].state = MESI_M)
      & !lines[x].busy
      & victims[v].state = VB_FREE
    ==>
    begin
      victims[v].state := VB_REQ_SENT;
      victims[v].line := x;
      victims[v].dirty := lines[x].state = MESI_M;
      victims[v].data := lines[x].data;
      victims[v].taken := false;
      lines[x].state := MESI_I;
      undefine lines[x].data;
    end;
  endruleset;
endruleset;

ruleset v : Victim do

  rule "H2D WritePull received"
    victims[v].state = VB_PULL_SENT
  ==>
  begin
    victims[v].data_full := !victims[v].taken;
    victims[v].state := VB_DATA_SENT;
  end;

  rule "H2D Cmp received"
    victims[v].state = VB_CMP_SENT
  ==>
  var x : Line;
  begin
    x := victims[v].line;
    free_victim(v);
    for t : Tracker do
      if trackers[t].state = TRK_VB_WAIT & trackers[t].line = x then
        make_ready(t);
      endif;
    endfor;
  end;
endruleset;

-- =============================================================================
-- Snoop lookup
-- =============================================================================

-- The park is recorded in the head tracker, whose completion answers it
procedure look_up_snoop();
var x : Line;
    h : Tracker;
begin
  x := slot.line;
  if lines[x].busy & holds_go(lines[x].head) then
    h := lines[x].head;
    assert !trackers[h].park_valid "second snoop parked on one tracker";
    trackers[h].park_valid := true;
    trackers[h].park_opcode := slot.opcode;
    slot.state := SLOT_PARKED;

  else
    if lines[x].state = MESI_I & victim_holds(x) then
      for v : Victim do
        if victims[v].state != VB_FREE & victims[v].line = x then
          if victim_before_pull(v) then
            answer_from_victim(v, slot.opcode);
          else
            send_response(x, RSP_I_HIT_I, false, 0);
          endif;
        endif;
      endfor;
    else
      answer_from_line(x, slot.opcode);
    endif;
    undefine slot;
    slot.state := SLOT_FREE;
  endif;
end;


-- =============================================================================
-- Snoop slot
-- =============================================================================

ruleset x : Line do
  rule "H2D snoop accepted"
    host[x].snoop_in_flight & slot.state = SLOT_FREE & !go_in_flight_for(x)
  ==>
  begin
    slot.opcode := host[x].snoop_opcode;
    slot.line := x;
    host[x].snoop_in_flight := false;
    undefine host[x].snoop_opcode;
    look_up_snoop();
  end;
endruleset;

-- =============================================================================
-- Host home agent
-- =============================================================================

-- The home agent snoops lines that its directory shows as cached, and lines
-- whose victim it has already pulled, so that snoops can meet a victim entry
-- after its WritePull
ruleset x : Line; opcode : SnoopOpcode do
  rule "host sends snoop"
    (host[x].dir != DIR_I | host_pull_pending(x))
    & !host[x].snoop_pending & snoops_outstanding() = 0 & slot.state = SLOT_FREE
  ==>
  begin
    host[x].snoop_pending := true;
    host[x].snoop_in_flight := true;
    host[x].snoop_opcode := opcode;
  end;
endruleset;

ruleset x : Line do
  -- Response and forwarded data travel on separate channels and are taken
  -- together once both have arrived
  rule "host receives snoop response"
    host[x].rsp_in_flight
    & (host[x].data_in_flight
       | !(host[x].rsp_opcode = RSP_S_FWD_M
           | host[x].rsp_opcode = RSP_I_FWD_M
           | host[x].rsp_opcode = RSP_V_FWD_V))
  ==>
  begin
    assert host[x].snoop_pending "snoop response with no snoop outstanding";
    switch host[x].rsp_opcode
    case RSP_I_HIT_I, RSP_I_HIT_SE, RSP_I_FWD_M:
      host[x].dir := DIR_I;
    case RSP_S_HIT_SE, RSP_S_FWD_M:
      host[x].dir := DIR_S;
    endswitch;
    if host[x].data_in_flight then
      host[x].memory := host[x].data_value;
      host[x].data_in_flight := false;
      undefine host[x].data_value;
    endif;
    host[x].snoop_pending := false;
    host[x].rsp_in_flight := false;
    undefine host[x].rsp_opcode;
  end;

  rule "host CPU writes an unowned line"
    host[x].dir = DIR_I
    & !host[x].snoop_pending
    & writes_left > 0
    & !host_pull_pending(x)
  ==>
  begin
    assert host[x].memory = latest[x] "host memory stale while unowned";
    writes_left := writes_left - 1;
    latest[x] := latest[x] + 1;
    host[x].memory := latest[x];
  end;
endruleset;

-- Read and ownership requests. The host records an illegal GO state as GO-I,
-- the outcome the block must give it, so that any copy the block keeps after
-- one is caught as a second owner.
ruleset t : Tracker; go : GoState do
  rule "host answers D2H request"
    trackers[t].state != TRK_FREE
    & trackers[t].req_in_flight
    & !host[trackers[t].line].snoop_pending
    & (go_allowed(opcode_of(trackers[t].kind), go)
       | (SCOPE_BAD_GO & trackers[t].kind != KIND_RD_CURR & go != GO_NONE))
  ==>
  var x      : Line;
      opcode : ReqOpcode;
  begin
    x := trackers[t].line;
    opcode := opcode_of(trackers[t].kind);
    trackers[t].req_in_flight := false;

    switch opcode
    case OP_RD_SHARED:
      assert host[x].dir != DIR_E "RdShared from the owner";
    case OP_RD_OWN, OP_RD_OWN_NO_DATA:
      assert host[x].dir != DIR_E "ownership request from the owner";
    endswitch;

    if go != GO_NONE then
      trackers[t].go_in_flight := go;
      if !go_allowed(opcode, go) then
        host[x].dir := DIR_I;
      else
        switch go
        case GO_S:
          host[x].dir := DIR_S;
        case GO_E, GO_M:
          host[x].dir := DIR_E;
        case GO_I:
          host[x].dir := DIR_I;
        endswitch;
      endif;
    endif;

    if opcode != OP_RD_OWN_NO_DATA then
      trackers[t].halves_in_flight := 2;
      trackers[t].fill_value := host[x].memory;
    endif;
  end;
endruleset;

-- Write flow
ruleset v : Victim do
  rule "host sends WritePull"
    victims[v].state = VB_REQ_SENT & !host[victims[v].line].snoop_pending
  ==>
  begin
    host[victims[v].line].dir := DIR_I;
    victims[v].state := VB_PULL_SENT;
  end;

  rule "host receives pull data and sends Cmp"
    victims[v].state = VB_DATA_SENT
  ==>
  begin
    if victims[v].data_full then
      host[victims[v].line].memory := victims[v].data;
    endif;
    victims[v].state := VB_CMP_SENT;
  end;
endruleset;

-- =============================================================================
-- Flush by range
-- =============================================================================

ruleset x : Line do
  rule "flush starts"
    SCOPE_FLUSH & flush = FLUSH_IDLE
  ==>
  begin
    flush := FLUSH_ACTIVE;
    flush_line := x;
  end;
endruleset;

-- The walk evicts through the ordinary eviction rules. It is done only when
-- no tracker installs the line and no victim entry for it is live, because a
-- dirty line still in the victim buffer has not reached memory.
rule "flush done"
  flush = FLUSH_ACTIVE
  & lines[flush_line].state = MESI_I
  & !lines[flush_line].busy
  & !(exists t : Tracker do in_chain(t, flush_line) endexists)
  & !victim_holds(flush_line)
==>
begin
  assert host[flush_line].memory = latest[flush_line]
         | (host[flush_line].data_in_flight
            & host[flush_line].data_value = latest[flush_line])
    "flush done with a dirty value not yet in memory";
  assert host[flush_line].dir != DIR_E
         | host[flush_line].snoop_pending
    "flush done with the line still owned";
  flush := FLUSH_IDLE;
  undefine flush_line;
end;

-- =============================================================================
-- Initial state
-- =============================================================================

startstate "reset"
begin
  for t : Tracker do
    undefine trackers[t];
    trackers[t].state := TRK_FREE;
  endfor;
  for x : Line do
    lines[x].state := MESI_I;
    undefine lines[x].data;
    lines[x].busy := false;
    undefine lines[x].head;
    undefine host[x];
    host[x].dir := DIR_I;
    host[x].memory := 0;
    host[x].snoop_pending := false;
    host[x].snoop_in_flight := false;
    host[x].rsp_in_flight := false;
    host[x].data_in_flight := false;
    latest[x] := 0;
  endfor;
  for v : Victim do
    undefine victims[v];
    victims[v].state := VB_FREE;
  endfor;
  undefine slot;
  slot.state := SLOT_FREE;
  for c : Commit do
    undefine commit[c];
    commit[c].busy := false;
  endfor;
  writes_left := WRITE_BUDGET;
  flush := FLUSH_IDLE;
  undefine flush_line;
end;

-- =============================================================================
-- Invariants
-- =============================================================================

-- Host ordering
invariant "no device request and eviction of one line at the host together"
  forall x : Line do
    (exists t : Tracker do
       trackers[t].state != TRK_FREE & trackers[t].line = x
       & trackers[t].req_in_flight
     endexists)
    -> !(exists v : Victim do
           (victim_before_pull(v) | victims[v].state = VB_DATA_SENT)
           & victims[v].line = x
         endexists)
  endforall;

-- Single ownership
invariant "device E or M only while the directory shows the device as owner"
  forall x : Line do
    (lines[x].state = MESI_E | lines[x].state = MESI_M)
    -> (host[x].dir = DIR_E | host[x].snoop_pending)
  endforall;

invariant "no host CPU write while the device holds a copy"
  forall x : Line do
    host[x].dir = DIR_I & !host[x].snoop_pending & !host_pull_pending(x)
    -> ((lines[x].state = MESI_I | lines[x].busy)
        & !(exists v : Victim do
              victim_before_pull(v) & victims[v].line = x & !victims[v].taken
            endexists))
  endforall;

-- Data
invariant "every readable device copy is current"
  forall x : Line do
    (lines[x].state != MESI_I & !lines[x].busy) -> lines[x].data = latest[x]
  endforall;

invariant "owned lines are current"
  forall x : Line do
    (lines[x].state = MESI_E | lines[x].state = MESI_M)
    -> lines[x].data = latest[x]
  endforall;

invariant "clean exclusive line matches memory"
  forall x : Line do
    lines[x].state = MESI_E & !host[x].snoop_pending
    -> lines[x].data = host[x].memory
  endforall;

invariant "latest value is never lost"
  forall x : Line do
    host[x].memory = latest[x]
    | ((lines[x].state = MESI_E | lines[x].state = MESI_M)
       & lines[x].data = latest[x])
    | (host[x].data_in_flight & host[x].data_value = latest[x])
    | (exists v : Victim do
         victims[v].state != VB_FREE & victims[v].line = x
         & victims[v].data = latest[x]
         & (victim_before_pull(v) & !victims[v].taken
            | victims[v].state = VB_DATA_SENT & victims[v].data_full)
       endexists)
  endforall;

-- Snoop progress
invariant "a parked snoop is recorded in exactly the head that owns its line"
  slot.state = SLOT_PARKED
  -> (lines[slot.line].busy
      & holds_go(lines[slot.line].head)
      & trackers[lines[slot.line].head].park_valid
      & (forall t : Tracker do
           trackers[t].state != TRK_FREE & trackers[t].park_valid
           -> t = lines[slot.line].head
         endforall));

invariant "no park record without a parked snoop"
  forall t : Tracker do
    trackers[t].state != TRK_FREE & trackers[t].park_valid
    -> slot.state = SLOT_PARKED
  endforall;

invariant "a write with a parked snoop always finds a commit line"
  forall t : Tracker do
    trackers[t].state = TRK_ISSUED & trackers[t].park_valid
    & needs_resend(t) & host_inputs_in(t)
    -> commit_line_free()
  endforall;

invariant "commit lines are held only by committing writes"
  forall c : Commit do
    commit[c].busy
    -> (trackers[commit[c].owner].state = TRK_COMPLETING
        & trackers[commit[c].owner].commit_held
        & trackers[commit[c].owner].commit_line = c)
  endforall;

-- One quiet state covers both snoop answers and tracker retirement
liveness "every snoop is answered and every tracker retires"
  slot.state = SLOT_FREE
  & (forall x : Line do !host[x].snoop_pending endforall)
  & (forall t : Tracker do trackers[t].state = TRK_FREE endforall);
