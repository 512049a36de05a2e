-- ============================================================================
-- l2_tag.m
-- L2 slice tag pipeline, one set, cycle by cycle
-- ============================================================================

-- ============================================================================
-- Sizes
-- ============================================================================

-- Lines 0 and 1 form one managed block held in the way pair, line 2 is a
-- plain agent-coherent line and line 3 is uncached. A request names a line
-- or the whole block.
const
  SOURCE_COUNT        : 2;
  REQUESTS_PER_SOURCE : 2;
  REQUEST_COUNT       : 4;
  WAY_COUNT           : 2;
  LINE_COUNT          : 4;
  PLAIN_LINE          : 2;
  UNCACHED_LINE       : 3;
  BLOCK_TARGET        : 4;
  TARGET_COUNT        : 5;
  TRACKER_COUNT       : 2;
  WAIT_COUNT          : 3;
  WBB_COUNT           : 4;
  PAIR_RESERVE        : 2;
  STAGE_COUNT         : 3;

  READ_STAGE          : 0;
  DECIDE_STAGE        : STAGE_COUNT - 1;

  -- Protocol choices, each set to the rule of the specification. The fault
  -- variants of the model datasheet change one of them.
  BYPASS_WRITES       : STAGE_COUNT;
  FILL_FETCHED_ONLY   : true;
  MERGE_PAST_UNSERVED : false;
  PAIR_PENDING_JOINS  : true;
  NEW_PARKS_FIRST     : true;
  LIST_PARKS          : false;

type
  source_t       : 0 .. SOURCE_COUNT - 1;
  issued_t       : 0 .. REQUESTS_PER_SOURCE;
  request_t      : 0 .. REQUEST_COUNT - 1;
  value_t        : 0 .. REQUEST_COUNT;
  line_t         : 0 .. LINE_COUNT - 1;
  target_t       : 0 .. TARGET_COUNT - 1;
  way_t          : 0 .. WAY_COUNT - 1;
  victim_t       : 0 .. WAY_COUNT;
  tracker_t      : 0 .. TRACKER_COUNT - 1;
  tracker_size_t : 0 .. TRACKER_COUNT;
  wait_slot_t    : 0 .. WAIT_COUNT - 1;
  wait_size_t    : 0 .. WAIT_COUNT;
  wbb_slot_t     : 0 .. WBB_COUNT - 1;
  wbb_size_t     : 0 .. WBB_COUNT;
  stage_t        : 0 .. STAGE_COUNT - 1;
  depth_t        : 0 .. STAGE_COUNT;
  choice_t       : 0 .. WAIT_COUNT;

  operation_t : enum { READ, WRITE };

  -- expect is the value a read must return, fixed where the read is ordered,
  -- and expect_hi the value of line 1 for a block read
  request_info : record
    id        : request_t;
    operation : operation_t;
    target    : target_t;
    expect    : value_t;
    expect_hi : value_t;
  end;

  wait_list : record
    count : wait_size_t;
    entry : array [wait_slot_t] of request_info;
  end;

  op_kind_t : enum { NEW_REQUEST, FILL, LINE_REPLAY, PARK_REPLAY };

  tracker_ref : record
    valid   : boolean;
    tracker : tracker_t;
  end;

  -- Tag and set-word fields as one operation sees them
  tag_view : record
    present : boolean;
    line    : line_t;
    filled  : boolean;
    dirty   : boolean;
    pending : boolean;
    tracker : tracker_t;
  end;

  set_view : record
    tags : array [way_t] of tag_view;
    lru  : way_t;
    park : tracker_ref;
  end;

  pipe_op : record
    valid   : boolean;
    kind    : op_kind_t;
    request : request_info;
    tracker : tracker_t;
    view    : set_view;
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

  tracker_kind_t : enum { PLAIN, PAIR, UNCACHED };

  -- ways are the pending ways the tracker fetches, data is indexed by way
  -- (an uncached tracker uses data[0])
  tracker_entry : record
    state        : tracker_state_t;
    kind         : tracker_kind_t;
    line         : line_t;
    ways         : array [way_t] of boolean;
    own          : request_info;
    wbb_wait     : 0 .. 2 * WBB_COUNT;
    data         : array [way_t] of value_t;
    waiters      : wait_list;
    parked       : wait_list;
    park_blocked : boolean;
  end;

  wbb_entry : record
    line  : line_t;
    value : value_t;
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
  error_used     : boolean;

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

function is_managed(target : target_t) : boolean;
begin
  return target = 0 | target = 1 | target = BLOCK_TARGET;
end;

function covers(target : target_t; line : line_t) : boolean;
begin
  if target = BLOCK_TARGET then
    return line = 0 | line = 1;
  endif;
  return target = line;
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

-- The request that allocated a tracker keeps its wait entry until its fill
function owned_waits() : tracker_size_t;
var count : tracker_size_t;
begin
  count := 0;
  for t : tracker_t do
    if trackers[t].state = READING | trackers[t].state = FILLED
       | trackers[t].state = FILLING then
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

-- Line held by way w of a tracker
function tracker_line(t : tracker_t; w : way_t) : line_t;
begin
  if trackers[t].kind = PAIR then
    return w;
  endif;
  return trackers[t].line;
end;

-- ============================================================================
-- Views and bypass
-- ============================================================================

function entry_view(w : way_t) : tag_view;
var v : tag_view;
begin
  undefine v;
  v.present := tags[w].present;
  if tags[w].present then
    v.line := tags[w].line;
    v.filled := tags[w].filled;
    v.dirty := tags[w].dirty;
    v.pending := tags[w].pending;
    if tags[w].pending then
      v.tracker := tags[w].tracker;
    endif;
  endif;
  return v;
end;

function current_view() : set_view;
var v : set_view;
begin
  for w : way_t do
    v.tags[w] := entry_view(w);
  endfor;
  v.lru := lru_victim;
  v.park := park_holder;
  return v;
end;

function same_entry(a : tag_view; b : tag_view) : boolean;
begin
  if a.present != b.present then
    return false;
  endif;
  if !a.present then
    return true;
  endif;
  if a.line != b.line | a.filled != b.filled | a.dirty != b.dirty | a.pending != b.pending then
    return false;
  endif;
  return !a.pending | a.tracker = b.tracker;
end;

function same_park(a : tracker_ref; b : tracker_ref) : boolean;
begin
  if a.valid != b.valid then
    return false;
  endif;
  return !a.valid | a.tracker = b.tracker;
end;

-- Forward the entries and set word that one decide wrote into the view of a
-- later operation that read the set before that write.
procedure bypass(var op : pipe_op; before : set_view; after : set_view; depth : depth_t);
begin
  if op.valid & (op.kind = NEW_REQUEST | op.kind = PARK_REPLAY) & depth <= BYPASS_WRITES then
    for w : way_t do
      if !same_entry(before.tags[w], after.tags[w]) then
        op.view.tags[w] := after.tags[w];
      endif;
    endfor;
    if before.lru != after.lru then
      op.view.lru := after.lru;
    endif;
    if !same_park(before.park, after.park) then
      op.view.park := after.park;
    endif;
  endif;
end;

-- ============================================================================
-- Resource reservations
-- ============================================================================

-- Every operation in flight holds what its decide stage may take, so a
-- decide never runs out of trackers, wait entries or WBB room. A cacheable
-- operation may give up a pair with two dirty lines in one pass.

function needs_tracker(r : request_info) : boolean;
begin
  return r.operation = READ | r.target = 0 | r.target = 1;
end;

function reserved_trackers() : tracker_size_t;
var count : tracker_size_t;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid then
      if pipe[s].kind = NEW_REQUEST
         | (pipe[s].kind = PARK_REPLAY & needs_tracker(pipe[s].request)) then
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

function wbb_need(kind : op_kind_t; r : request_info) : 0 .. PAIR_RESERVE;
begin
  switch kind
  case NEW_REQUEST:
    if r.target = UNCACHED_LINE then
      return 1;
    endif;
    return PAIR_RESERVE;
  case PARK_REPLAY:
    return PAIR_RESERVE;
  case LINE_REPLAY:
    if r.target = UNCACHED_LINE & r.operation = WRITE then
      return 1;
    endif;
    return 0;
  else
    return 0;
  endswitch;
end;

function reserved_wbb() : 0 .. STAGE_COUNT * PAIR_RESERVE;
var count : 0 .. STAGE_COUNT * PAIR_RESERVE;
begin
  count := 0;
  for s : stage_t do
    if pipe[s].valid then
      count := count + wbb_need(pipe[s].kind, pipe[s].request);
    endif;
  endfor;
  return count;
end;

function tracker_room() : boolean;
begin
  return free_trackers > reserved_trackers();
end;

function wbb_room(need : 0 .. PAIR_RESERVE) : boolean;
begin
  return WBB_COUNT - wbb_used >= reserved_wbb() + need;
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
  return wbb_room(wbb_need(LINE_REPLAY, trackers[t].waiters.entry[0]));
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
  if needs_tracker(trackers[t].parked.entry[0]) & !tracker_room() then
    return false;
  endif;
  return wbb_room(PAIR_RESERVE);
end;

function priority_ready() : boolean;
begin
  return fill_ready()
         | (exists t : tracker_t do line_replay_ready(t) endexists)
         | (exists t : tracker_t do park_replay_ready(t) endexists);
end;

function new_ready(s : source_t; target : target_t) : boolean;
var need : 0 .. PAIR_RESERVE;
begin
  if target = UNCACHED_LINE then
    need := 1;
  else
    need := PAIR_RESERVE;
  endif;
  return issued[s] < REQUESTS_PER_SOURCE
         & tracker_room()
         & free_waits > reserved_waits()
         & wbb_room(need);
end;

-- A choice other than the last is taken by the environment at decide: the
-- number of waiting reads a fill finds response room for, or a double-bit
-- word in the line a read hits.
function choice_allowed(c : choice_t) : boolean;
var op : pipe_op;
begin
  if c = WAIT_COUNT then
    return true;
  endif;
  op := pipe[DECIDE_STAGE];
  if !op.valid then
    return false;
  endif;
  if op.kind = FILL then
    return trackers[op.tracker].kind != UNCACHED;
  endif;
  return c = 0 & !error_used
         & (op.kind = NEW_REQUEST | op.kind = PARK_REPLAY)
         & op.request.operation = READ
         & (op.request.target = 0 | op.request.target = 1);
end;

-- ============================================================================
-- Table updates
-- ============================================================================

procedure respond(r : request_info; value : value_t; value_hi : value_t);
begin
  assert !responded[r.id] "request answered twice";
  responded[r.id] := true;
  if r.operation = READ then
    assert value = r.expect "read returned a value out of order";
    if r.target = BLOCK_TARGET then
      assert value_hi = r.expect_hi "block read returned a value out of order";
    endif;
  endif;
end;

procedure acknowledge(r : request_info);
begin
  assert r.operation = WRITE "acknowledge of a read";
  assert !responded[r.id] "request answered twice";
  responded[r.id] := true;
end;

-- Reads take their expected value and writes are acknowledged where the
-- request is ordered at the slice.
procedure order_request(var r : request_info);
begin
  if r.operation = READ then
    if r.target = BLOCK_TARGET then
      r.expect := latest[0];
      r.expect_hi := latest[1];
    else
      r.expect := latest[r.target];
    endif;
  else
    for l : line_t do
      if covers(r.target, l) then
        latest[l] := write_value(r.id);
      endif;
    endfor;
    acknowledge(r);
  endif;
end;

procedure push(var list : wait_list; r : request_info);
begin
  assert list.count < WAIT_COUNT "wait list overflow";
  list.entry[list.count] := r;
  list.count := list.count + 1;
end;

procedure push_front(var list : wait_list; r : request_info);
begin
  assert list.count < WAIT_COUNT "wait list overflow";
  for i : wait_slot_t do
    if list.count - i > 0 & list.count - i < WAIT_COUNT then
      list.entry[list.count - i] := list.entry[list.count - i - 1];
    endif;
  endfor;
  list.entry[0] := r;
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
var count : 0 .. 2 * WBB_COUNT;
begin
  trackers[t].own := r;
  count := 0;
  if trackers[t].kind = UNCACHED then
    count := wbb_matches(UNCACHED_LINE);
  else
    for w : way_t do
      if trackers[t].ways[w] then
        count := count + wbb_matches(tracker_line(t, w));
      endif;
    endfor;
  endif;
  trackers[t].wbb_wait := count;
  trackers[t].state := READING;
  undefine trackers[t].data;
end;

procedure new_tracker(var t : tracker_t; kind : tracker_kind_t; line : line_t);
begin
  allocate_tracker(t);
  trackers[t].kind := kind;
  trackers[t].line := line;
  for w : way_t do
    trackers[t].ways[w] := false;
  endfor;
end;

procedure evict(w : way_t);
begin
  if tags[w].present & tags[w].dirty then
    wbb_push(tags[w].line, tags[w].data);
  endif;
  undefine tags[w];
  tags[w].present := false;
end;

procedure install_pending(w : way_t; line : line_t; t : tracker_t);
begin
  tags[w].present := true;
  tags[w].line := line;
  tags[w].filled := false;
  tags[w].dirty := false;
  tags[w].pending := true;
  tags[w].tracker := t;
  undefine tags[w].data;
  trackers[t].ways[w] := true;
end;

procedure install_written(w : way_t; line : line_t; value : value_t);
begin
  tags[w].present := true;
  tags[w].line := line;
  tags[w].filled := true;
  tags[w].dirty := true;
  tags[w].pending := false;
  undefine tags[w].tracker;
  tags[w].data := value;
end;

-- The tracker's line list is empty and nothing of it is in the pipeline.
-- Clearing pending frees its ways, so every blocked parked list may retry.
procedure line_done(t : tracker_t);
begin
  for w : way_t do
    if trackers[t].ways[w] then
      tags[w].pending := false;
      undefine tags[w].tracker;
    endif;
  endfor;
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

-- Wait entry of a request at its decide: a new request took none yet, a
-- parked one holds its own
procedure keep_entry(is_new : boolean);
begin
  if is_new then
    free_waits := free_waits - 1;
  endif;
end;

procedure drop_entry(is_new : boolean);
begin
  if !is_new then
    free_waits := free_waits + 1;
  endif;
end;

-- Data of the ways of a target, read from the data array
procedure serve(r : request_info; w : way_t);
begin
  if r.target = BLOCK_TARGET then
    respond(r, tags[0].data, tags[1].data);
  else
    respond(r, tags[w].data, 0);
  endif;
end;

procedure write_ways(r : request_info; w : way_t);
begin
  if r.target = BLOCK_TARGET then
    for v : way_t do
      tags[v].data := write_value(r.id);
      tags[v].dirty := true;
    endfor;
  else
    tags[w].data := write_value(r.id);
    tags[w].dirty := true;
  endif;
end;

-- ============================================================================
-- Lookup on the operation's view
-- ============================================================================

function view_way(v : set_view; line : line_t) : victim_t;
begin
  for w : way_t do
    if v.tags[w].present & v.tags[w].line = line then
      return w;
    endif;
  endfor;
  return WAY_COUNT;
end;

function is_pending(v : set_view; w : way_t) : boolean;
begin
  return v.tags[w].present & v.tags[w].pending;
end;

-- A managed way goes only with its partner
function replaceable(v : set_view; w : way_t) : boolean;
begin
  if !v.tags[w].present then
    return true;
  endif;
  if v.tags[w].pending then
    return false;
  endif;
  if v.tags[w].line != PLAIN_LINE then
    return !is_pending(v, other_way(w));
  endif;
  return true;
end;

function plain_victim(v : set_view) : victim_t;
begin
  for w : way_t do
    if !v.tags[w].present then
      return w;
    endif;
  endfor;
  if replaceable(v, v.lru) then
    return v.lru;
  endif;
  for w : way_t do
    if replaceable(v, w) then
      return w;
    endif;
  endfor;
  return WAY_COUNT;
end;

function pair_free(v : set_view) : boolean;
begin
  return forall w : way_t do !is_pending(v, w) endforall;
end;

-- Tracker to park on: the pseudo-LRU way's, or its partner's
function park_tracker(v : set_view) : tracker_t;
begin
  if v.park.valid then
    return v.park.tracker;
  endif;
  if is_pending(v, v.lru) then
    return v.tags[v.lru].tracker;
  endif;
  return v.tags[other_way(v.lru)].tracker;
end;

procedure park_request(r : request_info; v : set_view);
var t : tracker_t;
begin
  t := park_tracker(v);
  push(trackers[t].parked, r);
  park_holder.valid := true;
  park_holder.tracker := t;
end;

-- ============================================================================
-- Decide and tag write
-- ============================================================================

-- Lookup of a managed line or block. The pair holds line 0 in way 0 and
-- line 1 in way 1, both or neither.
procedure managed_access(r : request_info; is_new : boolean; v : set_view; c : choice_t;
                         var done : boolean);
var t : tracker_t;
    w : way_t;
    joined : boolean;
begin
  if r.target = BLOCK_TARGET then
    w := 0;
  else
    w := r.target;
  endif;

  -- A pending line of the pair joins its tracker, also for a request to
  -- the other line, so every request to the block keeps its order while
  -- one line is refetched.
  if view_way(v, 0) = 0 then
    joined := false;
    for u : way_t do
      if !joined & is_pending(v, u) & (PAIR_PENDING_JOINS | covers(r.target, u)) then
        keep_entry(is_new);
        push(trackers[v.tags[u].tracker].waiters, r);
        joined := true;
      endif;
    endfor;
    if joined then
      return;
    endif;

    -- a double-bit word in a clean line of a dirty pair refetches that line
    if c = 0 & !error_used & r.operation = READ & r.target != BLOCK_TARGET
       & !v.tags[w].dirty & v.tags[other_way(w)].dirty then
      error_used := true;
      keep_entry(is_new);
      new_tracker(t, PAIR, 0);
      install_pending(w, w, t);
      start_read(t, r);
      return;
    endif;

    -- hit
    drop_entry(is_new);
    if r.operation = READ then
      serve(r, w);
    else
      write_ways(r, w);
    endif;
    return;
  endif;

  -- miss with a pending way parks
  if !pair_free(v) then
    if !is_new then
      done := false;
      return;
    endif;
    keep_entry(true);
    park_request(r, v);
    return;
  endif;

  -- miss gives up both ways in one pass
  evict(0);
  evict(1);
  if r.operation = WRITE & r.target = BLOCK_TARGET then
    drop_entry(is_new);
    for u : way_t do
      install_written(u, u, write_value(r.id));
    endfor;
  else
    keep_entry(is_new);
    new_tracker(t, PAIR, 0);
    for u : way_t do
      install_pending(u, u, t);
    endfor;
    start_read(t, r);
  endif;
end;

procedure plain_access(r : request_info; is_new : boolean; v : set_view; var done : boolean);
var t : tracker_t;
    hit_way : victim_t;
    victim : victim_t;
begin
  hit_way := view_way(v, PLAIN_LINE);

  -- pending line joins its tracker
  if hit_way != WAY_COUNT then
    if v.tags[hit_way].pending then
      keep_entry(is_new);
      push(trackers[v.tags[hit_way].tracker].waiters, r);
      return;
    endif;

    -- hit
    drop_entry(is_new);
    if r.operation = READ then
      serve(r, hit_way);
    else
      write_ways(r, hit_way);
    endif;
    lru_victim := other_way(hit_way);
    return;
  endif;

  -- no replaceable way parks on the victim's tracker
  victim := plain_victim(v);
  if victim = WAY_COUNT then
    if !is_new then
      done := false;
      return;
    endif;
    keep_entry(true);
    park_request(r, v);
    return;
  endif;

  -- a managed victim gives up its partner in the same pass
  if v.tags[victim].present & v.tags[victim].line != PLAIN_LINE then
    evict(0);
    evict(1);
  else
    evict(victim);
  endif;
  if r.operation = WRITE then
    drop_entry(is_new);
    install_written(victim, PLAIN_LINE, write_value(r.id));
  else
    keep_entry(is_new);
    new_tracker(t, PLAIN, PLAIN_LINE);
    install_pending(victim, PLAIN_LINE, t);
    start_read(t, r);
  endif;
  lru_victim := other_way(victim);
end;

-- A new request is ordered here. A parked replay is already ordered.
procedure cached_access(r_in : request_info; is_new : boolean; v : set_view; c : choice_t;
                        var done : boolean);
var r : request_info;
begin
  r := r_in;
  done := true;
  if is_new then
    order_request(r);
    if v.park.valid then
      -- every later request of the set parks behind a parked miss
      keep_entry(true);
      park_request(r, v);
      return;
    endif;
  endif;
  if is_managed(r.target) then
    managed_access(r, is_new, v, c, done);
  else
    plain_access(r, is_new, v, done);
  endif;
end;

-- Lookup of an uncached request. Only a read that goes to memory keeps its
-- line visible, and every later request to that line joins it. A new
-- request to a parked set parks, because older requests of its line may
-- wait in the park list.
procedure uncached_access(r_in : request_info; is_new : boolean; v : set_view);
var r : request_info;
    t : tracker_t;
begin
  r := r_in;
  if is_new then
    order_request(r);
    if v.park.valid & (NEW_PARKS_FIRST | !uncached_owner.valid) then
      keep_entry(true);
      park_request(r, v);
      return;
    endif;
  endif;
  if uncached_owner.valid then
    keep_entry(is_new);
    push(trackers[uncached_owner.tracker].waiters, r);
  elsif r.operation = READ then
    keep_entry(is_new);
    new_tracker(t, UNCACHED, UNCACHED_LINE);
    start_read(t, r);
    uncached_owner.valid := true;
    uncached_owner.tracker := t;
  else
    drop_entry(is_new);
    wbb_push(UNCACHED_LINE, write_value(r.id));
  endif;
end;

procedure decide_new(r : request_info; v : set_view; c : choice_t);
var done : boolean;
begin
  if r.target = UNCACHED_LINE then
    uncached_access(r, true, v);
  else
    cached_access(r, true, v, c, done);
  endif;
end;

-- A fill serves its own request and the waiting reads it has response room
-- for, in order, and merges the writes ahead of the first read it does not
-- serve. That read and everything after it replay in order. Only the ways
-- the tracker fetched take the fill data.
procedure fill_entry(t : tracker_t; e : request_info; room : choice_t;
                     var work : array [way_t] of value_t;
                     var merged : array [way_t] of boolean;
                     var served : choice_t; var stopped : boolean;
                     var rest : wait_list);
begin
  if e.operation = WRITE & (!stopped | MERGE_PAST_UNSERVED) then
    for w : way_t do
      if covers(e.target, tracker_line(t, w))
         & (trackers[t].ways[w] | trackers[t].kind = PAIR) then
        work[w] := write_value(e.id);
        merged[w] := true;
      endif;
    endfor;
    free_waits := free_waits + 1;
  elsif e.operation = READ & !stopped & served < room then
    if e.target = BLOCK_TARGET then
      respond(e, work[0], work[1]);
    else
      for w : way_t do
        if covers(e.target, tracker_line(t, w))
           & (trackers[t].ways[w] | trackers[t].kind = PAIR) then
          respond(e, work[w], 0);
        endif;
      endfor;
    endif;
    served := served + 1;
    free_waits := free_waits + 1;
  else
    stopped := true;
    push(rest, e);
  endif;
end;

-- A fill serves its own request and the waiting reads it has response room
-- for, in order, and merges the writes ahead of the first read it does not
-- serve. That read and everything after it replay in order. Only the ways
-- the tracker fetched take the fill data.
procedure decide_fill(t : tracker_t; room : choice_t);
var work : array [way_t] of value_t;
    merged : array [way_t] of boolean;
    served : choice_t;
    stopped : boolean;
    rest : wait_list;
begin
  if trackers[t].kind = UNCACHED then
    respond(trackers[t].own, trackers[t].data[0], 0);
    free_waits := free_waits + 1;
    if trackers[t].waiters.count = 0 then
      retire(t);
    else
      trackers[t].state := REPLAYING;
      undefine trackers[t].own;
      undefine trackers[t].data;
    endif;
    return;
  endif;

  for w : way_t do
    merged[w] := false;
    if trackers[t].ways[w] then
      work[w] := trackers[t].data[w];
    elsif trackers[t].kind = PAIR then
      work[w] := tags[w].data;
    else
      undefine work[w];
    endif;
  endfor;

  -- own request first, then the list in order
  served := 0;
  stopped := false;
  undefine rest;
  rest.count := 0;
  fill_entry(t, trackers[t].own, room, work, merged, served, stopped, rest);
  for i : wait_slot_t do
    if i < trackers[t].waiters.count then
      fill_entry(t, trackers[t].waiters.entry[i], room, work, merged, served, stopped, rest);
    endif;
  endfor;
  trackers[t].waiters := rest;

  -- tag and data write of the fetched ways and of the merged ones
  for w : way_t do
    if trackers[t].ways[w] then
      tags[w].filled := true;
      tags[w].data := work[w];
      tags[w].dirty := merged[w];
    elsif !FILL_FETCHED_ONLY & trackers[t].kind = PAIR then
      -- fault variant: the partner line takes memory's data
      tags[w].data := memory[w];
      tags[w].dirty := merged[w];
      if merged[w] then
        tags[w].data := work[w];
      endif;
    elsif merged[w] then
      tags[w].data := work[w];
      tags[w].dirty := true;
    endif;
  endfor;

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
  -- uncached list
  if trackers[t].kind = UNCACHED then
    if LIST_PARKS & park_holder.valid then
      -- fault variant: the access parks on the set's holder
      push(trackers[park_holder.tracker].parked, r);
      trackers[t].state := REPLAYING;
      if trackers[t].waiters.count = 0 & !in_flight(t, LINE_REPLAY, granted) then
        retire(t);
      endif;
    elsif r.operation = READ then
      -- the read keeps its entry as the tracker's own request
      start_read(t, r);
    else
      free_waits := free_waits + 1;
      wbb_push(UNCACHED_LINE, write_value(r.id));
      if trackers[t].waiters.count = 0 & !in_flight(t, LINE_REPLAY, granted) then
        retire(t);
      endif;
    endif;
    return;
  endif;

  -- cached list hits the line its tracker filled
  free_waits := free_waits + 1;
  if r.target = BLOCK_TARGET | r.target != PLAIN_LINE then
    if r.target = BLOCK_TARGET then
      w := 0;
    else
      w := r.target;
    endif;
  else
    w := 0;
    for u : way_t do
      if trackers[t].ways[u] then
        w := u;
      endif;
    endfor;
  endif;
  if r.operation = READ then
    serve(r, w);
  else
    write_ways(r, w);
  endif;
  if trackers[t].waiters.count = 0 & !in_flight(t, LINE_REPLAY, granted) then
    line_done(t);
  endif;
end;

procedure decide_park_replay(t : tracker_t; r : request_info; v : set_view; c : choice_t);
var done : boolean;
begin
  assert trackers[t].parked.count > 0 & trackers[t].parked.entry[0].id = r.id "parked replay out of order";
  if r.target = UNCACHED_LINE then
    uncached_access(r, false, v);
    done := true;
  else
    cached_access(r, false, v, c, done);
  endif;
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

-- Arbitration sees the state at the start of the cycle, and a granted
-- lookup reads the set then. The decide stage writes its entries, and each
-- write is forwarded into the view of every later lookup that read the set
-- before it, up to BYPASS_WRITES writes back from that lookup's decide.
procedure cycle(grant_new : boolean; s : source_t; operation : operation_t; target : target_t;
                c : choice_t);
var granted : pipe_op;
    decided : pipe_op;
    chosen : boolean;
    head : request_info;
    before : set_view;
    after : set_view;
begin
  -- arbitrate
  undefine granted;
  granted.valid := false;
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
      if trackers[t].kind = UNCACHED & head.operation = READ then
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
      granted.view := current_view();
      chosen := true;
    endif;
  endfor;

  if !chosen & grant_new then
    granted.valid := true;
    granted.kind := NEW_REQUEST;
    granted.request.id := s * REQUESTS_PER_SOURCE + issued[s];
    granted.request.operation := operation;
    granted.request.target := target;
    granted.view := current_view();
    issued[s] := issued[s] + 1;
  endif;

  -- decide and tag write
  before := current_view();
  decided := pipe[DECIDE_STAGE];
  undefine pipe[DECIDE_STAGE];
  pipe[DECIDE_STAGE].valid := false;
  if decided.valid then
    switch decided.kind
    case NEW_REQUEST:
      decide_new(decided.request, decided.view, c);
    case FILL:
      decide_fill(decided.tracker, c);
    case LINE_REPLAY:
      decide_line_replay(decided.tracker, decided.request, granted);
    case PARK_REPLAY:
      decide_park_replay(decided.tracker, decided.request, decided.view, c);
    endswitch;
  endif;

  -- bypass into the lookups that read the set before this write
  after := current_view();
  for st : stage_t do
    if st != DECIDE_STAGE then
      bypass(pipe[st], before, after, DECIDE_STAGE - st);
    endif;
  endfor;
  bypass(granted, before, after, STAGE_COUNT);

  -- shift
  for i : stage_t do
    if DECIDE_STAGE - i > 0 then
      pipe[DECIDE_STAGE - i] := pipe[DECIDE_STAGE - i - 1];
    endif;
  endfor;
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
  error_used := false;
end;

-- ============================================================================
-- Rules
-- ============================================================================

startstate "reset"
  reset_model();
endstartstate;

ruleset s : source_t; operation : operation_t; target : target_t; c : choice_t do
  rule "cycle with a new request"
    !priority_ready() & new_ready(s, target) & choice_allowed(c)
  ==>
  begin
    cycle(true, s, operation, target, c);
  endrule;
endruleset;

ruleset c : choice_t do
  rule "cycle"
    (priority_ready() | pipe_busy()) & choice_allowed(c)
  ==>
  begin
    cycle(false, 0, READ, 0, c);
  endrule;
endruleset;

ruleset t : tracker_t do
  rule "memory answers a read"
    trackers[t].state = READING & trackers[t].wbb_wait = 0
  ==>
  begin
    if trackers[t].kind = UNCACHED then
      trackers[t].data[0] := memory[UNCACHED_LINE];
    else
      for w : way_t do
        if trackers[t].ways[w] then
          trackers[t].data[w] := memory[tracker_line(t, w)];
        endif;
      endfor;
    endif;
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
      if trackers[t].state = READING & trackers[t].wbb_wait > 0 then
        if (trackers[t].kind = UNCACHED & line = UNCACHED_LINE)
           | (trackers[t].kind != UNCACHED
              & exists w : way_t do trackers[t].ways[w] & tracker_line(t, w) = line endexists) then
          trackers[t].wbb_wait := trackers[t].wbb_wait - 1;
        endif;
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

invariant "a managed line sits in its own way of the pair"
  forall w : way_t do
    (tags[w].present & tags[w].line != PLAIN_LINE) -> tags[w].line = w
  endforall;

invariant "a managed block holds both ways of the pair or neither"
  (tags[0].present & tags[0].line = 0) = (tags[1].present & tags[1].line = 1);

invariant "a pending way names a live tracker that fetches it"
  forall w : way_t do
    (tags[w].present & tags[w].pending) ->
      (trackers[tags[w].tracker].state != FREE
       & trackers[tags[w].tracker].state != PARKING
       & trackers[tags[w].tracker].kind != UNCACHED
       & trackers[tags[w].tracker].ways[w]
       & tracker_line(tags[w].tracker, w) = tags[w].line)
  endforall;

invariant "a cached tracker owns exactly its pending ways"
  forall t : tracker_t do
    (trackers[t].state != FREE & trackers[t].state != PARKING
     & trackers[t].kind != UNCACHED) ->
      ((exists w : way_t do trackers[t].ways[w] endexists)
       & forall w : way_t do
           trackers[t].ways[w] ->
             (tags[w].present & tags[w].pending & tags[w].tracker = t)
         endforall)
  endforall;

invariant "an unfilled way is pending"
  forall w : way_t do
    (tags[w].present & !tags[w].filled) -> tags[w].pending
  endforall;

invariant "trackers are conserved"
  free_trackers = idle_trackers();

invariant "wait entries are conserved"
  free_waits + line_replays_in_pipe() + listed_waits() + owned_waits() = WAIT_COUNT;

invariant "parked requests sit on the park holder only"
  forall t : tracker_t do
    trackers[t].parked.count > 0 -> (park_holder.valid & park_holder.tracker = t)
  endforall;

invariant "the uncached owner is a live uncached tracker"
  uncached_owner.valid ->
    (trackers[uncached_owner.tracker].state != FREE
     & trackers[uncached_owner.tracker].kind = UNCACHED);

invariant "an idle slice has answered every request"
  (!pipe_busy() & forall t : tracker_t do trackers[t].state = FREE endforall) ->
    forall r : request_t do is_issued(r) -> responded[r] endforall;
