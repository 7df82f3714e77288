const
  REQUESTER_COUNT: 2;
  ENTRY_COUNT: 2;
  LINE_COUNT: 3;
  SET_COUNT: 1;
  SET0_LINES: 3;
  WAY_COUNT: 2;
  QUEUE_SLOTS: 1;
  MERGE_MAX: 1;
  VERSION_COUNT: 2;
  RRPV_INSERT: 1;
  RRPV_MAX: 1;
  ERROR_COUNT: 1;

type
  Requester: scalarset(REQUESTER_COUNT);
  EntryIndex: 0..ENTRY_COUNT-1;
  LineId: 0..LINE_COUNT-1;
  SetIndex: 0..SET_COUNT-1;
  WayIndex: 0..WAY_COUNT-1;
  QueueIndex: 0..QUEUE_SLOTS-1;
  QueueCount: 0..QUEUE_SLOTS;
  MergeCount: 0..MERGE_MAX;
  EntryCount: 0..ENTRY_COUNT;
  Version: 0..VERSION_COUNT-1;
  Rrpv: 0..RRPV_MAX;
  ErrorCount: 0..ERROR_COUNT;

  Opcode: enum {READ_SHARED, READ_UNIQUE, READ_UNCACHED};
  Status: enum {IDLE, QUEUED, IN_PIPE, PARKED, READY};
  WakeEvent: enum {WAKE_ENTRY, WAKE_ANY, WAKE_SET, WAKE_WB};
  EntryKind: enum {ALLOCATING, NONALLOCATING, TRANSACTION};
  EntryPhase: enum {WAITING, DONE, QUEUED_WRITE};
  Action: enum {ACT_NONE, ACT_HIT, ACT_AGE, ACT_REPAIR};
  PortUse: enum {PORT_IDLE, PORT_LOOKUP, PORT_COMPLETION};

  WayState: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
    version: Version;
    rrpv: Rrpv;
    corrupt: boolean;
  end;

  Row: array[WayIndex] of WayState;

  Lookup: record
    valid: boolean;
    requester: Requester;
    was_ready: boolean;
    line: LineId;
    row: Row;
    cam_hit: boolean;
    cam_entry: EntryIndex;
    cam_mergeable: boolean;
    reserved: array[WayIndex] of boolean;
    retired_seen: array[EntryIndex] of boolean;
    set_retired_seen: array[SetIndex] of boolean;
    wb_freed_seen: boolean;
    hit: boolean;
    hit_way: WayIndex;
    victim_found: boolean;
    victim_way: WayIndex;
    action: Action;
    way: WayIndex;
  end;

  Entry: record
    valid: boolean;
    kind: EntryKind;
    phase: EntryPhase;
    line: LineId;
    way: WayIndex;
    victim: boolean;
    victim_line: LineId;
    base_version: Version;
    writeback: boolean;
    merged: MergeCount;
  end;

  Completion: record
    entry: EntryIndex;
    set: SetIndex;
    way: WayIndex;
    state: WayState;
  end;

  Request: record
    status: Status;
    line: LineId;
    opcode: Opcode;
    wake: WakeEvent;
    wake_entry: EntryIndex;
    wake_set: SetIndex;
  end;

var
  array_rows: array[SetIndex] of Row;
  t1: Lookup;
  t2: Lookup;
  t3: Lookup;
  t4: Lookup;
  entries: array[EntryIndex] of Entry;
  queue: array[QueueIndex] of Completion;
  queue_count: QueueCount;
  port_use: PortUse;
  port_completion: Completion;
  wb_busy: boolean;
  wb_done: boolean;
  request: array[Requester] of Request;
  eligible: array[Requester] of boolean;
  errors_left: ErrorCount;

-- helpers

function set_of(l: LineId): SetIndex;
begin
  return (l < SET0_LINES) ? 0 : 1;
end;

function holds_line(e: Entry; l: LineId): boolean;
begin
  if !e.valid then
    return false;
  endif;
  if e.line = l then
    return true;
  endif;
  if e.victim then
    return e.victim_line = l;
  endif;
  return false;
end;

function reserves_way(e: Entry; s: SetIndex; w: WayIndex): boolean;
begin
  return e.valid & e.kind != NONALLOCATING & set_of(e.line) = s & e.way = w;
end;

-- the content of a way, without a correctable error in its check bits
function same_content(a: WayState; b: WayState): boolean;
begin
  if a.valid != b.valid | a.dirty != b.dirty | a.version != b.version | a.rrpv != b.rrpv then
    return false;
  endif;
  if a.valid then
    return a.line = b.line;
  endif;
  return true;
end;

procedure clear_lookup(var x: Lookup);
begin
  undefine x;
  x.valid := false;
end;

-- yl2_dir merges the write of the cycle into the row that T2 receives
procedure write_way(s: SetIndex; w: WayIndex; state: WayState);
begin
  array_rows[s][w] := state;
  if t2.valid then
    if set_of(t2.line) = s then
      t2.row[w] := state;
    endif;
  endif;
end;

procedure park(r: Requester; wake: WakeEvent; e: EntryIndex; s: SetIndex);
begin
  request[r].status := PARKED;
  request[r].wake := wake;
  undefine request[r].wake_entry;
  undefine request[r].wake_set;
  switch wake
  case WAKE_ENTRY:
    request[r].wake_entry := e;
  case WAKE_SET:
    request[r].wake_set := s;
  case WAKE_ANY, WAKE_WB:
  else
    error "bad wake event";
  endswitch;
end;

procedure finish(r: Requester);
begin
  undefine request[r];
  request[r].status := IDLE;
end;

procedure make_ready(r: Requester);
begin
  request[r].status := READY;
  undefine request[r].wake;
  undefine request[r].wake_entry;
  undefine request[r].wake_set;
end;

-- a request that parks on an event seen from T1 to T3 is replayed at once
procedure replay_if_seen(x: Lookup);
var
  r: Requester;
  seen: boolean;
begin
  r := x.requester;
  switch request[r].wake
  case WAKE_ENTRY:
    seen := x.retired_seen[request[r].wake_entry];
  case WAKE_ANY:
    seen := exists e: EntryIndex do x.retired_seen[e] endexists;
  case WAKE_SET:
    seen := x.set_retired_seen[request[r].wake_set];
  case WAKE_WB:
    seen := x.wb_freed_seen;
  else
    error "bad wake event";
  endswitch;
  if seen then
    make_ready(r);
  endif;
end;

procedure note_events(var x: Lookup; retired: array[EntryIndex] of boolean;
                      set_retired: array[SetIndex] of boolean; wb_freed: boolean);
begin
  for i: EntryIndex do
    x.retired_seen[i] := x.retired_seen[i] | retired[i];
  endfor;
  for i: SetIndex do
    x.set_retired_seen[i] := x.set_retired_seen[i] | set_retired[i];
  endfor;
  x.wb_freed_seen := x.wb_freed_seen | wb_freed;
end;

-- registered lowest free entry and free count, from the entries at the start of the cycle
function lowest_free(start: array[EntryIndex] of Entry): EntryIndex;
begin
  for e: EntryIndex do
    if !start[e].valid then
      return e;
    endif;
  endfor;
  error "no free entry";
  return 0;
end;

function free_count(start: array[EntryIndex] of Entry): EntryCount;
var
  n: EntryCount;
begin
  n := 0;
  for e: EntryIndex do
    if !start[e].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- aging of a miss: the valid ways that no entry reserves, other than the victim
function oldest_unreserved(x: Lookup): Rrpv;
var
  oldest: Rrpv;
begin
  oldest := 0;
  for w: WayIndex do
    if x.row[w].valid & !x.reserved[w] & x.row[w].rrpv > oldest then
      oldest := x.row[w].rrpv;
    endif;
  endfor;
  return oldest;
end;

function ages_way(x: Lookup; w: WayIndex): boolean;
begin
  return x.row[x.way].valid & x.row[w].valid & !x.reserved[w] & w != x.way
         & oldest_unreserved(x) < RRPV_MAX;
end;

function writes_row(x: Lookup): boolean;
begin
  if !x.valid then
    return false;
  endif;
  switch x.action
  case ACT_HIT, ACT_REPAIR:
    return true;
  case ACT_AGE:
    return exists w: WayIndex do ages_way(x, w) endexists;
  else
    return false;
  endswitch;
end;

procedure new_entry(e: EntryIndex; kind: EntryKind; l: LineId);
begin
  undefine entries[e];
  entries[e].valid := true;
  entries[e].kind := kind;
  entries[e].phase := WAITING;
  entries[e].line := l;
  entries[e].victim := false;
  entries[e].writeback := false;
  entries[e].merged := 0;
end;

-- T1: entry match and reserved ways from the registered entries

procedure look_up_t1(var x: Lookup; start: array[EntryIndex] of Entry;
                     retired: array[EntryIndex] of boolean;
                     set_retired: array[SetIndex] of boolean; wb_freed: boolean);
var
  s: SetIndex;
begin
  s := set_of(x.line);
  x.cam_hit := false;
  x.cam_mergeable := false;
  undefine x.cam_entry;
  x.retired_seen := retired;
  x.set_retired_seen := set_retired;
  x.wb_freed_seen := wb_freed;
  for e: EntryIndex do
    if holds_line(start[e], x.line) then
      x.cam_hit := true;
      x.cam_entry := e;
      x.cam_mergeable := start[e].kind = ALLOCATING & start[e].line = x.line
                         & start[e].phase = WAITING & start[e].merged < MERGE_MAX;
    endif;
  endfor;
  for w: WayIndex do
    x.reserved[w] := exists e: EntryIndex do reserves_way(start[e], s, w) endexists;
  endfor;
  -- the row leaves the array in T2 with every write up to this cycle
  x.row := array_rows[s];
end;

-- T2: tag compare and victim choice side by side

procedure compare_t2(var x: Lookup);
var
  oldest: Rrpv;
begin
  x.hit := false;
  undefine x.hit_way;
  for w: WayIndex do
    if x.row[w].valid & x.row[w].line = x.line then
      x.hit := true;
      x.hit_way := w;
    endif;
  endfor;

  -- an invalid way first, then the oldest line
  x.victim_found := false;
  undefine x.victim_way;
  for w: WayIndex do
    if !x.reserved[w] & !x.row[w].valid & !x.victim_found then
      x.victim_found := true;
      x.victim_way := w;
    endif;
  endfor;
  if !x.victim_found then
    oldest := 0;
    for w: WayIndex do
      if !x.reserved[w] & (!x.victim_found | x.row[w].rrpv > oldest) then
        x.victim_found := true;
        x.victim_way := w;
        oldest := x.row[w].rrpv;
      endif;
    endfor;
  endif;
end;

-- T3 decision, from the registers of the lookup and registered counts

procedure decide(var x: Lookup; start: array[EntryIndex] of Entry; wb_busy_start: boolean);
var
  r: Requester;
  s: SetIndex;
  free: EntryCount;
  e: EntryIndex;
  vw: WayIndex;
begin
  r := x.requester;
  s := set_of(x.line);
  x.action := ACT_NONE;
  undefine x.way;

  -- the row in T3 holds every write that reached the array, except in ways held by entries
  for w: WayIndex do
    if !x.reserved[w] then
      assert same_content(x.row[w], array_rows[s][w]) "T3 row misses a write";
    endif;
  endfor;

  -- a correctable error in the row: repair at T4 and look up again
  if exists w: WayIndex do x.row[w].corrupt endexists then
    x.action := ACT_REPAIR;
    make_ready(r);
    return;
  endif;

  -- line held by an entry
  if x.cam_hit then
    e := x.cam_entry;
    if x.cam_mergeable & entries[e].valid & entries[e].phase = WAITING then
      entries[e].merged := entries[e].merged + 1;
    endif;
    park(r, WAKE_ENTRY, e, s);
    replay_if_seen(x);
    return;
  endif;

  free := free_count(start);

  -- hits
  if x.hit then
    switch request[r].opcode
    case READ_SHARED:
      x.action := ACT_HIT;
      x.way := x.hit_way;
    case READ_UNCACHED:
      finish(r);
    case READ_UNIQUE:
      if free = 0 then
        park(r, WAKE_ANY, 0, s);
        replay_if_seen(x);
      else
        e := lowest_free(start);
        new_entry(e, TRANSACTION, x.line);
        entries[e].way := x.hit_way;
        entries[e].base_version := x.row[x.hit_way].version;
        finish(r);
      endif;
    else
      error "bad opcode";
    endswitch;
    return;
  endif;

  -- misses
  if free = 0 then
    park(r, WAKE_ANY, 0, s);
    replay_if_seen(x);
    return;
  endif;

  if request[r].opcode = READ_UNCACHED then
    e := lowest_free(start);
    new_entry(e, NONALLOCATING, x.line);
    finish(r);
    return;
  endif;

  if !x.victim_found then
    park(r, WAKE_SET, 0, s);
    replay_if_seen(x);
    return;
  endif;
  vw := x.victim_way;

  if x.row[vw].valid & x.row[vw].dirty & wb_busy_start then
    park(r, WAKE_WB, 0, s);
    replay_if_seen(x);
    return;
  endif;

  e := lowest_free(start);
  new_entry(e, ALLOCATING, x.line);
  entries[e].way := vw;
  entries[e].victim := x.row[vw].valid;
  if x.row[vw].valid then
    entries[e].victim_line := x.row[vw].line;
  endif;
  if x.row[vw].valid & x.row[vw].dirty then
    assert !wb_busy "writeback entry taken twice";
    entries[e].writeback := true;
    wb_busy := true;
    wb_done := false;
  endif;
  x.action := ACT_AGE;
  x.way := vw;
  finish(r);
end;

-- T4 row write of a lookup, from the write port registers

procedure write_lookup_row(x: Lookup);
var
  s: SetIndex;
  new_state: WayState;
  distance: Rrpv;
begin
  s := set_of(x.line);
  switch x.action
  case ACT_HIT:
    assert !x.reserved[x.way] "lookup writes a way held by an entry";
    assert same_content(x.row[x.way], array_rows[s][x.way]) "T4 write based on a stale way";
    new_state := x.row[x.way];
    new_state.corrupt := false;
    new_state.version := (new_state.version + 1) % VERSION_COUNT;
    new_state.rrpv := 0;
    write_way(s, x.way, new_state);
  case ACT_AGE:
    distance := RRPV_MAX - oldest_unreserved(x);
    for w: WayIndex do
      if ages_way(x, w) then
        assert same_content(x.row[w], array_rows[s][w]) "T4 aging write restores an old state";
        new_state := x.row[w];
        new_state.corrupt := false;
        new_state.rrpv := (new_state.rrpv + distance > RRPV_MAX)
                          ? RRPV_MAX : new_state.rrpv + distance;
        write_way(s, w, new_state);
      endif;
    endfor;
  case ACT_REPAIR:
    for w: WayIndex do
      if x.row[w].corrupt then
        assert same_content(x.row[w], array_rows[s][w]) "repair restores an old state";
        new_state := x.row[w];
        new_state.corrupt := false;
        write_way(s, w, new_state);
      endif;
    endfor;
  else
    error "row write without an action";
  endswitch;
end;

procedure write_completion(c: Completion);
var
  s: SetIndex;
begin
  s := c.set;
  switch entries[c.entry].kind
  case ALLOCATING:
    if entries[c.entry].victim then
      assert array_rows[s][c.way].valid
             & array_rows[s][c.way].line = entries[c.entry].victim_line
             "completion overwrites a line that is not its victim";
    else
      assert !array_rows[s][c.way].valid "completion overwrites a valid line";
    endif;
  case TRANSACTION:
    assert array_rows[s][c.way].valid
           & array_rows[s][c.way].line = entries[c.entry].line
           & array_rows[s][c.way].version = entries[c.entry].base_version
           "directory update lost before the completion";
  else
    error "completion from an entry without a way";
  endswitch;
  write_way(s, c.way, c.state);
end;

-- sets that T0 may not issue to in the next cycle: the lookup entering T2 and the queue
function set_free_for_pick(s: SetIndex): boolean;
begin
  if t2.valid then
    if set_of(t2.line) = s then
      return false;
    endif;
  endif;
  return !exists i: QueueIndex do i < queue_count & queue[i].set = s endexists;
end;

procedure register_eligibility();
begin
  for r: Requester do
    eligible[r] := (request[r].status = QUEUED | request[r].status = READY)
                   & set_free_for_pick(set_of(request[r].line));
  endfor;
end;

procedure bubble_t1();
var
  r: Requester;
begin
  r := t1.requester;
  if t1.was_ready then
    request[r].status := READY;
  else
    request[r].status := QUEUED;
  endif;
  clear_lookup(t1);
end;

-- one clock cycle

procedure clock(pick_valid: boolean; pick: Requester; lose_credit: boolean);
var
  start: array[EntryIndex] of Entry;
  retired: array[EntryIndex] of boolean;
  set_retired: array[SetIndex] of boolean;
  wb_freed: boolean;
  wb_busy_start: boolean;
  t3_writes: boolean;
  s: SetIndex;
  head: Completion;
  head_taken: boolean;
  enqueue_ready: boolean;
  parked_before: array[Requester] of boolean;
begin
  start := entries;
  wb_busy_start := wb_busy;
  for r: Requester do
    parked_before[r] := request[r].status = PARKED;
  endfor;
  for e: EntryIndex do
    retired[e] := false;
  endfor;
  wb_freed := false;
  enqueue_ready := queue_count < QUEUE_SLOTS;

  -- the write chosen in the cycle before reaches the array
  switch port_use
  case PORT_LOOKUP:
    assert t4.valid "lookup write without its lookup";
    write_lookup_row(t4);
  case PORT_COMPLETION:
    write_completion(port_completion);
    retired[port_completion.entry] := true;
  case PORT_IDLE:
  else
    error "bad port use";
  endswitch;
  undefine port_completion;
  port_use := PORT_IDLE;

  -- T4 grant
  if t4.valid then
    if t4.action = ACT_HIT then
      finish(t4.requester);
    endif;
  endif;

  -- a non-allocating entry retires at its fill
  for e: EntryIndex do
    if entries[e].valid & entries[e].phase = DONE & entries[e].kind = NONALLOCATING then
      retired[e] := true;
    endif;
  endfor;

  if wb_busy & wb_done then
    wb_busy := false;
    wb_done := false;
    wb_freed := true;
  endif;

  -- retire: the entry match stops showing the entry from the next cycle
  for i: SetIndex do
    set_retired[i] := false;
  endfor;
  for e: EntryIndex do
    if retired[e] & entries[e].kind != NONALLOCATING then
      set_retired[set_of(entries[e].line)] := true;
    endif;
  endfor;
  for e: EntryIndex do
    if retired[e] then
      undefine entries[e];
      entries[e].valid := false;
    endif;
  endfor;

  -- T3 decision
  t3_writes := false;
  if t3.valid then
    note_events(t3, retired, set_retired, wb_freed);
    decide(t3, start, wb_busy_start);
    t3_writes := writes_row(t3);
    undefine t3.cam_hit;
    undefine t3.cam_entry;
    undefine t3.cam_mergeable;
    undefine t3.retired_seen;
    undefine t3.set_retired_seen;
    undefine t3.wb_freed_seen;
    undefine t3.hit;
    undefine t3.hit_way;
    undefine t3.victim_found;
    undefine t3.victim_way;
    undefine t3.was_ready;
    if t3.action = ACT_NONE then
      undefine t3.requester;
      undefine t3.line;
      undefine t3.row;
      undefine t3.reserved;
    endif;
  endif;

  -- T2 compare and victim, then the queue head merged on the way to T3
  head_taken := false;
  undefine head;
  if queue_count > 0 then
    head := queue[0];
  endif;
  if t2.valid then
    note_events(t2, retired, set_retired, wb_freed);
    compare_t2(t2);
    if queue_count > 0 then
      if set_of(t2.line) = head.set then
        t2.row[head.way] := head.state;
      endif;
    endif;
  endif;

  -- write of the next cycle: the lookup in T3, else the queue head
  if t3_writes then
    port_use := PORT_LOOKUP;
  elsif queue_count > 0 then
    port_use := PORT_COMPLETION;
    port_completion := head;
    head_taken := true;
  endif;
  if head_taken then
    for i: QueueIndex do
      if i < QUEUE_SLOTS - 1 then
        queue[i] := queue[i + 1];
      endif;
    endfor;
    undefine queue[QUEUE_SLOTS - 1];
    queue_count := queue_count - 1;
  endif;

  -- completions enter the queue
  for e: EntryIndex do
    if entries[e].valid & entries[e].phase = DONE & entries[e].kind != NONALLOCATING
       & enqueue_ready then
      enqueue_ready := false;
      s := set_of(entries[e].line);
      queue[queue_count].entry := e;
      queue[queue_count].set := s;
      queue[queue_count].way := entries[e].way;
      queue[queue_count].state.valid := true;
      queue[queue_count].state.line := entries[e].line;
      queue[queue_count].state.corrupt := false;
      if entries[e].kind = ALLOCATING then
        queue[queue_count].state.dirty := false;
        queue[queue_count].state.version := 0;
        queue[queue_count].state.rrpv := RRPV_INSERT;
      else
        queue[queue_count].state := array_rows[s][entries[e].way];
        queue[queue_count].state.dirty := true;
        queue[queue_count].state.version := (entries[e].base_version + 1) % VERSION_COUNT;
        queue[queue_count].state.corrupt := false;
      endif;
      queue_count := queue_count + 1;
      entries[e].phase := QUEUED_WRITE;
    endif;
  endfor;

  -- wake events reach requests parked before this cycle
  for r: Requester do
    if parked_before[r] then
      switch request[r].wake
      case WAKE_ENTRY:
        if retired[request[r].wake_entry] then
          make_ready(r);
        endif;
      case WAKE_ANY:
        if exists e: EntryIndex do retired[e] endexists then
          make_ready(r);
        endif;
      case WAKE_SET:
        if set_retired[request[r].wake_set] then
          make_ready(r);
        endif;
      case WAKE_WB:
        if wb_freed then
          make_ready(r);
        endif;
      else
        error "bad wake event";
      endswitch;
    endif;
  endfor;

  -- T1: a pick of the set in T2, or one whose credit went to a miss entry, is a bubble
  if t1.valid then
    if lose_credit then
      bubble_t1();
    elsif t2.valid then
      if set_of(t2.line) = set_of(t1.line) then
        bubble_t1();
      endif;
    endif;
  endif;
  if t1.valid then
    look_up_t1(t1, start, retired, set_retired, wb_freed);
  endif;

  -- stage advance
  t4 := t3;
  t3 := t2;
  t2 := t1;
  clear_lookup(t1);
  if pick_valid then
    t1.valid := true;
    t1.requester := pick;
    t1.was_ready := request[pick].status = READY;
    t1.line := request[pick].line;
    t1.action := ACT_NONE;
    request[pick].status := IN_PIPE;
    undefine request[pick].wake;
    undefine request[pick].wake_entry;
    undefine request[pick].wake_set;
  endif;

  register_eligibility();
end;

-- T0 takes replays before new requests, from the registered eligibility, and
-- nothing while the write queue is full

function can_pick(r: Requester): boolean;
begin
  if queue_count = QUEUE_SLOTS | !eligible[r] then
    return false;
  endif;
  if request[r].status = READY then
    return true;
  endif;
  return request[r].status = QUEUED
         & !exists q: Requester do eligible[q] & request[q].status = READY endexists;
end;

function busy(): boolean;
begin
  return t1.valid | t2.valid | t3.valid | t4.valid | queue_count > 0
         | port_use != PORT_IDLE
         | (exists e: EntryIndex do entries[e].valid & entries[e].phase = DONE endexists)
         | wb_done
         | (exists r: Requester do
              (request[r].status = QUEUED | request[r].status = READY) & !eligible[r]
            endexists);
end;

ruleset r: Requester do
  rule "clock, T0 takes a request"
    can_pick(r)
  ==>
  begin
    clock(true, r, false);
  endrule;

  rule "clock, T0 takes a request, T1 loses its credit"
    can_pick(r) & t1.valid
  ==>
  begin
    clock(true, r, true);
  endrule;
endruleset;

rule "clock, T0 idle"
  !exists r: Requester do can_pick(r) endexists & busy()
==>
var
  none: Requester;
begin
  undefine none;
  clock(false, none, false);
endrule;

rule "clock, T0 idle, T1 loses its credit"
  !exists r: Requester do can_pick(r) endexists & t1.valid
==>
var
  none: Requester;
begin
  undefine none;
  clock(false, none, true);
endrule;

-- environment

ruleset r: Requester; l: LineId; op: Opcode do
  rule "requester sends a request"
    request[r].status = IDLE
  ==>
  begin
    request[r].status := QUEUED;
    request[r].line := l;
    request[r].opcode := op;
    eligible[r] := set_free_for_pick(set_of(l));
  endrule;
endruleset;

ruleset e: EntryIndex do
  rule "memory or snoops answer an entry"
    entries[e].valid & entries[e].phase = WAITING
  ==>
  begin
    entries[e].phase := DONE;
    undefine entries[e].merged;
  endrule;
endruleset;

ruleset s: SetIndex; w: WayIndex do
  rule "a way takes a correctable error"
    errors_left > 0 & !array_rows[s][w].corrupt
  ==>
  begin
    array_rows[s][w].corrupt := true;
    errors_left := errors_left - 1;
  endrule;
endruleset;

rule "writeback entry drains"
  wb_busy & !wb_done
  & !exists e: EntryIndex do entries[e].valid & entries[e].writeback
                             & entries[e].phase = WAITING endexists
==>
begin
  wb_done := true;
endrule;

startstate
begin
  for s: SetIndex do
    for w: WayIndex do
      undefine array_rows[s][w];
      array_rows[s][w].valid := false;
      array_rows[s][w].dirty := false;
      array_rows[s][w].version := 0;
      array_rows[s][w].rrpv := RRPV_MAX;
      array_rows[s][w].corrupt := false;
    endfor;
  endfor;
  clear_lookup(t1);
  clear_lookup(t2);
  clear_lookup(t3);
  clear_lookup(t4);
  for e: EntryIndex do
    undefine entries[e];
    entries[e].valid := false;
  endfor;
  undefine queue;
  queue_count := 0;
  port_use := PORT_IDLE;
  undefine port_completion;
  wb_busy := false;
  wb_done := false;
  errors_left := ERROR_COUNT;
  for r: Requester do
    undefine request[r];
    request[r].status := IDLE;
    eligible[r] := false;
  endfor;
end;

-- properties

invariant "no two entries hold one line"
  forall e: EntryIndex do forall f: EntryIndex do
    (e != f & entries[e].valid & entries[f].valid) ->
      (!holds_line(entries[f], entries[e].line)
       & (entries[e].victim -> !holds_line(entries[f], entries[e].victim_line)))
  endforall endforall;

invariant "no two entries reserve one way"
  forall e: EntryIndex do forall f: EntryIndex do
    (e != f & entries[e].valid & entries[f].valid & entries[e].kind != NONALLOCATING
     & entries[f].kind != NONALLOCATING & set_of(entries[e].line) = set_of(entries[f].line))
    -> entries[e].way != entries[f].way
  endforall endforall;

invariant "lookups of one set are three stages apart"
  (t2.valid & t3.valid -> set_of(t2.line) != set_of(t3.line))
  & (t1.valid & t3.valid -> set_of(t1.line) != set_of(t3.line));

invariant "a parked request waits for an event that can still happen"
  forall r: Requester do
    request[r].status = PARKED ->
      (request[r].wake = WAKE_ENTRY -> entries[request[r].wake_entry].valid)
      & (request[r].wake = WAKE_ANY -> exists e: EntryIndex do entries[e].valid endexists)
      & (request[r].wake = WAKE_SET -> exists e: EntryIndex do
           entries[e].valid & entries[e].kind != NONALLOCATING
           & set_of(entries[e].line) = request[r].wake_set endexists)
      & (request[r].wake = WAKE_WB -> wb_busy)
  endforall;
