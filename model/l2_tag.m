-- ============================================================================
-- l2_tag.m
-- L2 slice tag pipeline, one set, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

const
  SOURCE_COUNT        : 2;
  REQUESTS_PER_SOURCE : 2;
  REQUEST_COUNT       : 4;
  WAY_COUNT           : 2;
  LINE_COUNT          : 4;
  UNCACHED_LINE       : 3;
  TRACKER_COUNT       : 3;
  WAIT_COUNT          : 3;
  WBB_COUNT           : 2;
  STAGE_COUNT         : 3;

  READ_STAGE          : 0;
  COMPARE_STAGE       : 1;
  DECIDE_STAGE        : 2;

type
  source_t       : 0 .. SOURCE_COUNT - 1;
  issued_t       : 0 .. REQUESTS_PER_SOURCE;
  request_t      : 0 .. REQUEST_COUNT - 1;
  value_t        : 0 .. REQUEST_COUNT;
  line_t         : 0 .. LINE_COUNT - 1;
  way_t          : 0 .. WAY_COUNT - 1;
  victim_t       : 0 .. WAY_COUNT;
  tracker_t      : 0 .. TRACKER_COUNT - 1;
  tracker_size_t : 0 .. TRACKER_COUNT;
  wait_slot_t    : 0 .. WAIT_COUNT - 1;
  wait_size_t    : 0 .. WAIT_COUNT;
  wbb_slot_t     : 0 .. WBB_COUNT - 1;
  wbb_size_t     : 0 .. WBB_COUNT;
  stage_t        : 0 .. STAGE_COUNT - 1;

  operation_t : enum { READ, WRITE };

  -- expect is the value a read must return, fixed where the read is ordered
  request_info : record
    id        : request_t;
    operation : operation_t;
    line      : line_t;
    expect    : value_t;
  end;

  wait_list : record
    count : wait_size_t;
    entry : array [wait_slot_t] of request_info;
  end;

  op_kind_t : enum { NEW_REQUEST, FILL, LINE_REPLAY, PARK_REPLAY };

  pipe_op : record
    valid   : boolean;
    kind    : op_kind_t;
    request : request_info;
    tracker : tracker_t;
  end;

  tag_entry : record
    present : boolean;
    line    : line_t;
    filled  : boolean;
    dirty   : boolean;
    pending : boolean;
    tracker : tracker_t;
    data    : value_t;
  end;

  tracker_state_t : enum { FREE, READING, FILLED, FILLING, REPLAYING, REISSUE, PARKING };

  tracker_entry : record
    state        : tracker_state_t;
    line         : line_t;
    way          : way_t;
    own          : request_info;
    wbb_wait     : wbb_size_t;
    data         : value_t;
    waiters      : wait_list;
    parked       : wait_list;
    park_blocked : boolean;
  end;

  wbb_entry : record
    line  : line_t;
    value : value_t;
  end;

  tracker_ref : record
    valid   : boolean;
    tracker : tracker_t;
  end;

-- ============================================================================
-- State
-- ============================================================================

var
  tags           : array [way_t] of tag_entry;
  lru_victim     : way_t;
  trackers       : array [tracker_t] of tracker_entry;
  free_trackers  : tracker_size_t;
  free_waits     : wait_size_t;
  wbb            : array [wbb_slot_t] of wbb_entry;
  wbb_used       : wbb_size_t;
  pipe           : array [stage_t] of pipe_op;
  memory         : array [line_t] of value_t;
  uncached_owner : tracker_ref;
  park_holder    : tracker_ref;

  -- ghost state
  issued         : array [source_t] of issued_t;
  responded      : array [request_t] of boolean;
  latest         : array [line_t] of value_t;

-- ============================================================================
-- Helpers
-- ============================================================================

function write_value(id : request_t) : value_t;
begin
  return id + 1;
end;

function other_way(w : way_t) : way_t;
begin
  return (w + 1) % WAY_COUNT;
end;

function is_issued(id : request_t) : boolean;
begin
  return (id % REQUESTS_PER_SOURCE) < issued[id / REQUESTS_PER_SOURCE];
end;

function pipe_busy() : boolean;
begin
  return exists s : stage_t do pipe[s].valid endexists;
end;

function in_flight(t : tracker_t; kind : op_kind_t; granted : pipe_op) : boolean;
begin
  if granted.valid & granted.kind = kind & granted.tracker = t then
    return true;
  endif;
  for s : stage_t do
    if s != DECIDE_STAGE & pipe[s].valid & pipe[s].kind = kind & pipe[s].tracker = t then
      return true;
    endif;
  endfor;
  return false;
end;

function line_replays_in_pipe() : wait_size_t;
var count : wait_size_t;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid & pipe[s].kind = LINE_REPLAY then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function idle_trackers() : tracker_size_t;
var count : tracker_size_t;
begin
  count := 0;
  for t : tracker_t do
    if trackers[t].state = FREE then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function listed_waits() : 0 .. 2 * TRACKER_COUNT * WAIT_COUNT;
var count : 0 .. 2 * TRACKER_COUNT * WAIT_COUNT;
begin
  count := 0;
  for t : tracker_t do
    count := count + trackers[t].waiters.count + trackers[t].parked.count;
  endfor;
  return count;
end;

function wbb_matches(line : line_t) : wbb_size_t;
var count : wbb_size_t;
begin
  count := 0;
  for e : wbb_slot_t do
    if e < wbb_used & wbb[e].line = line then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- ============================================================================
-- Resource reservations
-- ============================================================================

-- Every operation in flight holds what its decide stage may take, so a
-- decide never runs out of trackers, wait entries or WBB room.

function reserved_trackers() : tracker_size_t;
var count : tracker_size_t;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid then
      if pipe[s].kind = NEW_REQUEST
         | (pipe[s].kind = PARK_REPLAY & pipe[s].request.operation = READ) then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function reserved_waits() : wait_size_t;
var count : wait_size_t;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid & pipe[s].kind = NEW_REQUEST then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function reserved_wbb() : 0 .. STAGE_COUNT;
var count : 0 .. STAGE_COUNT;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid then
      if pipe[s].kind = NEW_REQUEST | pipe[s].kind = PARK_REPLAY
         | (pipe[s].kind = LINE_REPLAY & pipe[s].request.line = UNCACHED_LINE
            & pipe[s].request.operation = WRITE) then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function tracker_room() : boolean;
begin
  return free_trackers > reserved_trackers();
end;

function wbb_room() : boolean;
begin
  return WBB_COUNT - wbb_used > reserved_wbb();
end;

-- ============================================================================
-- Arbitration readiness
-- ============================================================================

function fill_ready() : boolean;
begin
  return exists t : tracker_t do trackers[t].state = FILLED endexists;
end;

function line_replay_ready(t : tracker_t) : boolean;
begin
  if trackers[t].state != REPLAYING | trackers[t].waiters.count = 0 then
    return false;
  endif;
  if trackers[t].line = UNCACHED_LINE & trackers[t].waiters.entry[0].operation = WRITE then
    return wbb_room();
  endif;
  return true;
end;

function park_replay_ready(t : tracker_t) : boolean;
var granted : pipe_op;
begin
  granted.valid := false;
  if trackers[t].state != PARKING | trackers[t].parked.count = 0
     | trackers[t].park_blocked | in_flight(t, PARK_REPLAY, granted) then
    return false;
  endif;
  if pipe[DECIDE_STAGE].valid & pipe[DECIDE_STAGE].kind = PARK_REPLAY
     & pipe[DECIDE_STAGE].tracker = t then
    return false;
  endif;
  if trackers[t].parked.entry[0].operation = READ & !tracker_room() then
    return false;
  endif;
  return wbb_room();
end;

function priority_ready() : boolean;
begin
  return fill_ready()
         | (exists t : tracker_t do line_replay_ready(t) endexists)
         | (exists t : tracker_t do park_replay_ready(t) endexists);
end;

function new_ready(s : source_t) : boolean;
begin
  return issued[s] < REQUESTS_PER_SOURCE
         & tracker_room()
         & free_waits > reserved_waits()
         & wbb_room();
end;

-- ============================================================================
-- Table updates
-- ============================================================================

procedure respond(r : request_info; value : value_t);
begin
  assert !responded[r.id] "request answered twice";
  responded[r.id] := true;
  if r.operation = READ then
    assert value = r.expect "read returned a value out of order";
  endif;
end;

-- Reads take their expected value and writes are acknowledged where the
-- request is ordered at the slice.
procedure order_request(var r : request_info);
begin
  if r.operation = READ then
    r.expect := latest[r.line];
  else
    latest[r.line] := write_value(r.id);
    respond(r, 0);
  endif;
end;

procedure push(var list : wait_list; r : request_info);
begin
  assert list.count < WAIT_COUNT "wait list overflow";
  list.entry[list.count] := r;
  list.count := list.count + 1;
end;

procedure pop(var list : wait_list);
begin
  assert list.count > 0 "pop from empty wait list";
  for i : wait_slot_t do
    if i + 1 < list.count then
      list.entry[i] := list.entry[i + 1];
    endif;
  endfor;
  list.count := list.count - 1;
  undefine list.entry[list.count];
end;

procedure wbb_push(line : line_t; value : value_t);
begin
  assert wbb_used < WBB_COUNT "write-back buffer overflow";
  wbb[wbb_used].line := line;
  wbb[wbb_used].value := value;
  wbb_used := wbb_used + 1;
end;

procedure clear_tracker(t : tracker_t);
begin
  undefine trackers[t];
  trackers[t].state := FREE;
  trackers[t].waiters.count := 0;
  trackers[t].parked.count := 0;
  trackers[t].park_blocked := false;
end;

procedure retire(t : tracker_t);
begin
  assert trackers[t].waiters.count = 0 & trackers[t].parked.count = 0 "tracker retired with waiters";
  clear_tracker(t);
  free_trackers := free_trackers + 1;
  if uncached_owner.valid & uncached_owner.tracker = t then
    uncached_owner.valid := false;
    undefine uncached_owner.tracker;
  endif;
  if park_holder.valid & park_holder.tracker = t then
    park_holder.valid := false;
    undefine park_holder.tracker;
  endif;
end;

procedure allocate_tracker(var t : tracker_t);
var found : boolean;
begin
  found := false;
  for i : tracker_t do
    if !found & trackers[i].state = FREE then
      t := i;
      found := true;
    endif;
  endfor;
  assert found "no free tracker at decide";
  free_trackers := free_trackers - 1;
end;

procedure start_read(t : tracker_t; r : request_info);
begin
  trackers[t].own := r;
  trackers[t].line := r.line;
  trackers[t].wbb_wait := wbb_matches(r.line);
  trackers[t].state := READING;
  undefine trackers[t].data;
end;

function find_victim() : victim_t;
begin
  for w : way_t do
    if !tags[w].present then
      return w;
    endif;
  endfor;
  if !tags[lru_victim].pending then
    return lru_victim;
  endif;
  for w : way_t do
    if !tags[w].pending then
      return w;
    endif;
  endfor;
  return WAY_COUNT;
end;

procedure evict(w : way_t);
begin
  if tags[w].present & tags[w].dirty then
    wbb_push(tags[w].line, tags[w].data);
  endif;
  undefine tags[w];
  tags[w].present := false;
end;

-- The tracker's line list is empty and nothing of it is in the pipeline.
-- Clearing pending frees a way, so every blocked parked list may retry.
procedure line_done(t : tracker_t);
var w : way_t;
begin
  w := trackers[t].way;
  tags[w].pending := false;
  undefine tags[w].tracker;
  for i : tracker_t do
    trackers[i].park_blocked := false;
  endfor;
  if trackers[t].parked.count = 0 then
    retire(t);
  else
    trackers[t].state := PARKING;
    undefine trackers[t].own;
    undefine trackers[t].data;
  endif;
end;

-- ============================================================================
-- Decide and tag write
-- ============================================================================

-- Lookup of a cacheable request. A new request is ordered here and takes a
-- wait entry when it joins or parks. A parked replay is already ordered,
-- keeps its wait entry when it joins, and returns it otherwise.
procedure cached_access(r_in : request_info; is_new : boolean; var done : boolean);
var r : request_info;
    found : boolean;
    hit_way : way_t;
    victim : victim_t;
    t : tracker_t;
begin
  r := r_in;
  done := true;
  found := false;
  for w : way_t do
    if tags[w].present & tags[w].line = r.line then
      found := true;
      hit_way := w;
    endif;
  endfor;

  -- pending line joins its tracker
  if found & tags[hit_way].pending then
    if is_new then
      order_request(r);
      free_waits := free_waits - 1;
    endif;
    push(trackers[tags[hit_way].tracker].waiters, r);
    return;
  endif;

  -- hit
  if found then
    if is_new then
      order_request(r);
    else
      free_waits := free_waits + 1;
    endif;
    if r.operation = READ then
      respond(r, tags[hit_way].data);
    else
      tags[hit_way].data := write_value(r.id);
      tags[hit_way].dirty := true;
    endif;
    lru_victim := other_way(hit_way);
    return;
  endif;

  -- no replaceable way parks on the victim's tracker
  victim := find_victim();
  if victim = WAY_COUNT then
    if !is_new then
      done := false;
      return;
    endif;
    order_request(r);
    free_waits := free_waits - 1;
    if park_holder.valid then
      t := park_holder.tracker;
    else
      t := tags[lru_victim].tracker;
    endif;
    push(trackers[t].parked, r);
    park_holder.valid := true;
    park_holder.tracker := t;
    return;
  endif;

  -- miss with a victim
  evict(victim);
  if is_new then
    order_request(r);
  else
    free_waits := free_waits + 1;
  endif;
  tags[victim].present := true;
  tags[victim].line := r.line;
  if r.operation = WRITE then
    tags[victim].filled := true;
    tags[victim].dirty := true;
    tags[victim].pending := false;
    tags[victim].data := write_value(r.id);
  else
    allocate_tracker(t);
    start_read(t, r);
    trackers[t].way := victim;
    tags[victim].filled := false;
    tags[victim].dirty := false;
    tags[victim].pending := true;
    tags[victim].tracker := t;
  endif;
  lru_victim := other_way(victim);
end;

-- Lookup of an uncached request. Only a read that goes to memory keeps its
-- line visible, and every later request to that line joins it.
procedure uncached_access(r_in : request_info);
var r : request_info;
    t : tracker_t;
begin
  r := r_in;
  order_request(r);
  if uncached_owner.valid then
    free_waits := free_waits - 1;
    push(trackers[uncached_owner.tracker].waiters, r);
  elsif r.operation = READ then
    allocate_tracker(t);
    start_read(t, r);
    uncached_owner.valid := true;
    uncached_owner.tracker := t;
  else
    wbb_push(r.line, write_value(r.id));
  endif;
end;

procedure decide_new(r : request_info);
var done : boolean;
    parked_request : request_info;
begin
  if r.line = UNCACHED_LINE then
    uncached_access(r);
  elsif park_holder.valid then
    -- every later request of the set parks behind a parked miss
    parked_request := r;
    order_request(parked_request);
    free_waits := free_waits - 1;
    push(trackers[park_holder.tracker].parked, parked_request);
  else
    cached_access(r, true, done);
  endif;
end;

procedure decide_fill(t : tracker_t);
var w : way_t;
    data : value_t;
    head : request_info;
    merging : boolean;
begin
  data := trackers[t].data;
  respond(trackers[t].own, data);
  if trackers[t].line = UNCACHED_LINE then
    if trackers[t].waiters.count = 0 then
      retire(t);
    else
      trackers[t].state := REPLAYING;
      undefine trackers[t].own;
      undefine trackers[t].data;
    endif;
    return;
  endif;

  -- merge writes ahead of the next waiting read
  w := trackers[t].way;
  tags[w].filled := true;
  tags[w].data := data;
  merging := true;
  while merging do
    if trackers[t].waiters.count > 0 then
      head := trackers[t].waiters.entry[0];
      if head.operation = WRITE then
        tags[w].data := write_value(head.id);
        tags[w].dirty := true;
        pop(trackers[t].waiters);
        free_waits := free_waits + 1;
      else
        merging := false;
      endif;
    else
      merging := false;
    endif;
  endwhile;

  if trackers[t].waiters.count = 0 then
    line_done(t);
  else
    trackers[t].state := REPLAYING;
    undefine trackers[t].own;
    undefine trackers[t].data;
  endif;
end;

procedure decide_line_replay(t : tracker_t; r : request_info; granted : pipe_op);
var w : way_t;
begin
  free_waits := free_waits + 1;

  -- uncached list
  if r.line = UNCACHED_LINE then
    if r.operation = READ then
      start_read(t, r);
    else
      wbb_push(r.line, write_value(r.id));
      if trackers[t].waiters.count = 0 & !in_flight(t, LINE_REPLAY, granted) then
        retire(t);
      endif;
    endif;
    return;
  endif;

  -- cached list hits the line its tracker filled
  w := trackers[t].way;
  if r.operation = READ then
    respond(r, tags[w].data);
  else
    tags[w].data := write_value(r.id);
    tags[w].dirty := true;
  endif;
  if trackers[t].waiters.count = 0 & !in_flight(t, LINE_REPLAY, granted) then
    line_done(t);
  endif;
end;

procedure decide_park_replay(t : tracker_t; r : request_info);
var done : boolean;
begin
  assert trackers[t].parked.count > 0 & trackers[t].parked.entry[0].id = r.id "parked replay out of order";
  cached_access(r, false, done);
  if done then
    pop(trackers[t].parked);
    if trackers[t].parked.count = 0 then
      retire(t);
    endif;
  else
    trackers[t].park_blocked := true;
  endif;
end;

-- ============================================================================
-- Pipeline cycle
-- ============================================================================

-- Arbitration sees the state at the start of the cycle. The decide stage
-- then runs with the write of the op ahead of it already visible, and the
-- stages shift by one.
procedure cycle(grant_new : boolean; s : source_t; operation : operation_t; line : line_t);
var granted : pipe_op;
    decided : pipe_op;
    chosen : boolean;
    head : request_info;
begin
  -- arbitrate
  granted.valid := false;
  undefine granted.kind;
  undefine granted.request;
  undefine granted.tracker;
  chosen := false;

  for t : tracker_t do
    if !chosen & trackers[t].state = FILLED then
      trackers[t].state := FILLING;
      granted.valid := true;
      granted.kind := FILL;
      granted.tracker := t;
      chosen := true;
    endif;
  endfor;

  for t : tracker_t do
    if !chosen & line_replay_ready(t) then
      head := trackers[t].waiters.entry[0];
      pop(trackers[t].waiters);
      if head.line = UNCACHED_LINE & head.operation = READ then
        trackers[t].state := REISSUE;
      endif;
      granted.valid := true;
      granted.kind := LINE_REPLAY;
      granted.tracker := t;
      granted.request := head;
      chosen := true;
    endif;
  endfor;

  for t : tracker_t do
    if !chosen & park_replay_ready(t) then
      granted.valid := true;
      granted.kind := PARK_REPLAY;
      granted.tracker := t;
      granted.request := trackers[t].parked.entry[0];
      chosen := true;
    endif;
  endfor;

  if !chosen & grant_new then
    granted.valid := true;
    granted.kind := NEW_REQUEST;
    granted.request.id := s * REQUESTS_PER_SOURCE + issued[s];
    granted.request.operation := operation;
    granted.request.line := line;
    undefine granted.request.expect;
    issued[s] := issued[s] + 1;
  endif;

  -- decide and tag write
  decided := pipe[DECIDE_STAGE];
  pipe[DECIDE_STAGE].valid := false;
  undefine pipe[DECIDE_STAGE].kind;
  undefine pipe[DECIDE_STAGE].request;
  undefine pipe[DECIDE_STAGE].tracker;
  if decided.valid then
    switch decided.kind
    case NEW_REQUEST:
      decide_new(decided.request);
    case FILL:
      decide_fill(decided.tracker);
    case LINE_REPLAY:
      decide_line_replay(decided.tracker, decided.request, granted);
    case PARK_REPLAY:
      decide_park_replay(decided.tracker, decided.request);
    endswitch;
  endif;

  -- shift
  pipe[DECIDE_STAGE] := pipe[COMPARE_STAGE];
  pipe[COMPARE_STAGE] := pipe[READ_STAGE];
  pipe[READ_STAGE] := granted;
end;

function all_complete() : boolean;
begin
  return (forall s : source_t do issued[s] = REQUESTS_PER_SOURCE endforall)
         & !pipe_busy()
         & (forall t : tracker_t do trackers[t].state = FREE endforall)
         & wbb_used = 0;
end;

procedure reset_model();
begin
  for w : way_t do
    undefine tags[w];
    tags[w].present := false;
  endfor;
  lru_victim := 0;
  for t : tracker_t do
    clear_tracker(t);
  endfor;
  free_trackers := TRACKER_COUNT;
  free_waits := WAIT_COUNT;
  undefine wbb;
  wbb_used := 0;
  for s : stage_t do
    undefine pipe[s];
    pipe[s].valid := false;
  endfor;
  for l : line_t do
    memory[l] := 0;
    latest[l] := 0;
  endfor;
  uncached_owner.valid := false;
  undefine uncached_owner.tracker;
  park_holder.valid := false;
  undefine park_holder.tracker;
  for s : source_t do
    issued[s] := 0;
  endfor;
  for r : request_t do
    responded[r] := false;
  endfor;
end;

-- ============================================================================
-- Rules
-- ============================================================================

startstate "reset"
  reset_model();
endstartstate;

ruleset s : source_t; operation : operation_t; line : line_t do
  rule "cycle with a new request"
    !priority_ready() & new_ready(s)
  ==>
  begin
    cycle(true, s, operation, line);
  endrule;
endruleset;

rule "cycle"
  priority_ready() | pipe_busy()
==>
begin
  cycle(false, 0, READ, 0);
endrule;

ruleset t : tracker_t do
  rule "memory answers a read"
    trackers[t].state = READING & trackers[t].wbb_wait = 0
  ==>
  begin
    trackers[t].data := memory[trackers[t].line];
    trackers[t].state := FILLED;
  endrule;
endruleset;

-- Writes to one line leave the WBB in age order, any other order is free.
ruleset e : wbb_slot_t do
  rule "memory answers a write"
    e < wbb_used
    & !(exists f : wbb_slot_t do f < e & wbb[f].line = wbb[e].line endexists)
  ==>
  var line : line_t;
  begin
    line := wbb[e].line;
    memory[line] := wbb[e].value;
    for f : wbb_slot_t do
      if f >= e & f + 1 < wbb_used then
        wbb[f] := wbb[f + 1];
      endif;
    endfor;
    wbb_used := wbb_used - 1;
    undefine wbb[wbb_used];
    for t : tracker_t do
      if trackers[t].state = READING & trackers[t].line = line & trackers[t].wbb_wait > 0 then
        trackers[t].wbb_wait := trackers[t].wbb_wait - 1;
      endif;
    endfor;
  endrule;
endruleset;

-- The final image is cache over memory. The run then starts again, so a
-- finished run is not a deadlock.
rule "all requests complete"
  all_complete()
==>
begin
  for l : line_t do
    if exists w : way_t do tags[w].present & tags[w].line = l & tags[w].dirty endexists then
      for w : way_t do
        if tags[w].present & tags[w].line = l then
          assert tags[w].data = latest[l] "final cached line differs from the order";
        endif;
      endfor;
    else
      assert memory[l] = latest[l] "final memory differs from the order";
      for w : way_t do
        if tags[w].present & tags[w].line = l then
          assert tags[w].data = memory[l] "clean line differs from memory";
        endif;
      endfor;
    endif;
  endfor;
  for r : request_t do
    assert responded[r] "request never answered";
  endfor;
  reset_model();
endrule;

-- ============================================================================
-- Invariants
-- ============================================================================

invariant "a line sits in at most one way"
  forall w : way_t do forall v : way_t do
    (w != v & tags[w].present & tags[v].present) -> tags[w].line != tags[v].line
  endforall endforall;

invariant "a pending way names a live tracker of its line"
  forall w : way_t do
    (tags[w].present & tags[w].pending) ->
      (trackers[tags[w].tracker].state != FREE
       & trackers[tags[w].tracker].state != PARKING
       & trackers[tags[w].tracker].line = tags[w].line
       & trackers[tags[w].tracker].way = w)
  endforall;

invariant "a cached tracker owns exactly its pending way"
  forall t : tracker_t do
    (trackers[t].state != FREE & trackers[t].state != PARKING
     & trackers[t].line != UNCACHED_LINE) ->
      (tags[trackers[t].way].present & tags[trackers[t].way].pending
       & tags[trackers[t].way].tracker = t)
  endforall;

invariant "an unfilled way is pending"
  forall w : way_t do
    (tags[w].present & !tags[w].filled) -> tags[w].pending
  endforall;

invariant "trackers are conserved"
  free_trackers = idle_trackers();

invariant "wait entries are conserved"
  free_waits + line_replays_in_pipe() + listed_waits() = WAIT_COUNT;

invariant "parked requests sit on the park holder only"
  forall t : tracker_t do
    trackers[t].parked.count > 0 -> (park_holder.valid & park_holder.tracker = t)
  endforall;

invariant "the uncached owner is a live uncached tracker"
  uncached_owner.valid ->
    (trackers[uncached_owner.tracker].state != FREE
     & trackers[uncached_owner.tracker].line = UNCACHED_LINE);

invariant "an idle slice has answered every request"
  (!pipe_busy() & forall t : tracker_t do trackers[t].state = FREE endforall) ->
    forall r : request_t do is_issued(r) -> responded[r] endforall;
