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

  Opcode: enum {READ_SHARED, READ_UNIQUE, READ_UNCACHED};
  Status: enum {IDLE, QUEUED, IN_PIPE, PARKED, READY};
  WakeEvent: enum {WAKE_ENTRY, WAKE_ANY, WAKE_SET, WAKE_WB};
  EntryKind: enum {ALLOCATING, NONALLOCATING, TRANSACTION};
  EntryPhase: enum {WAITING, DONE, QUEUED_WRITE};
  Action: enum {ACT_NONE, ACT_HIT, ACT_AGE};

  WayState: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
    version: Version;
    rrpv: Rrpv;
  end;

  Row: array[WayIndex] of WayState;

  Lookup: record
    valid: boolean;
    requester: Requester;
    line: LineId;
    row: Row;
    cam_hit: boolean;
    cam_entry: EntryIndex;
    cam_mergeable: boolean;
    reserved: array[WayIndex] of boolean;
    retired_seen: array[EntryIndex] of boolean;
    set_retired_seen: array[SetIndex] of boolean;
    wb_freed_seen: boolean;
    action: Action;
    way: WayIndex;
    allocated: boolean;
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
  free_count: EntryCount;
  queue: array[QueueIndex] of Completion;
  queue_count: QueueCount;
  wb_busy: boolean;
  wb_done: boolean;
  request: array[Requester] of Request;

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

procedure clear_lookup(var x: Lookup);
begin
  undefine x;
  x.valid := false;
end;

procedure bypass(var x: Lookup; s: SetIndex; w: WayIndex; state: WayState);
begin
  if x.valid & !isundefined(x.line) then
    if set_of(x.line) = s then
      x.row[w] := state;
    endif;
  endif;
end;

procedure write_way(s: SetIndex; w: WayIndex; state: WayState; from_t4: boolean);
begin
  array_rows[s][w] := state;
  bypass(t1, s, w, state);
  bypass(t2, s, w, state);
  bypass(t3, s, w, state);
  if !from_t4 then
    bypass(t4, s, w, state);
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

-- a request that parks on an event seen while it was in T2 or T3 is replayed at once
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

function lowest_free(): EntryIndex;
begin
  for e: EntryIndex do
    if !entries[e].valid then
      return e;
    endif;
  endfor;
  error "no free entry";
  return 0;
end;

-- T3 decision

procedure decide(var x: Lookup; retired: array[EntryIndex] of boolean;
                 set_retired: array[SetIndex] of boolean; wb_freed: boolean;
                 t4_allocated: boolean);
var
  r: Requester;
  s: SetIndex;
  hit: boolean;
  hit_way: WayIndex;
  victim_found: boolean;
  victim_way: WayIndex;
  free: EntryCount;
  e: EntryIndex;
  oldest: Rrpv;
begin
  r := x.requester;
  s := set_of(x.line);
  x.action := ACT_NONE;
  x.allocated := false;
  undefine x.way;
  for i: EntryIndex do
    x.retired_seen[i] := x.retired_seen[i] | retired[i];
  endfor;
  for i: SetIndex do
    x.set_retired_seen[i] := x.set_retired_seen[i] | set_retired[i];
  endfor;
  x.wb_freed_seen := x.wb_freed_seen | wb_freed;

  -- line held by an entry
  if x.cam_hit then
    e := x.cam_entry;
    if x.cam_mergeable & entries[e].valid & entries[e].phase = WAITING
       & entries[e].merged < MERGE_MAX then
      entries[e].merged := entries[e].merged + 1;
    endif;
    park(r, WAKE_ENTRY, e, s);
    replay_if_seen(x);
    return;
  endif;

  hit := false;
  for w: WayIndex do
    if x.row[w].valid & x.row[w].line = x.line then
      hit := true;
      hit_way := w;
    endif;
  endfor;

  free := free_count;
  if t4_allocated then
    free := free - 1;
  endif;

  -- hits
  if hit then
    switch request[r].opcode
    case READ_SHARED:
      x.action := ACT_HIT;
      x.way := hit_way;
    case READ_UNCACHED:
      finish(r);
    case READ_UNIQUE:
      if free = 0 then
        park(r, WAKE_ANY, 0, s);
        replay_if_seen(x);
      else
        e := lowest_free();
        undefine entries[e];
        entries[e].valid := true;
        entries[e].kind := TRANSACTION;
        x.allocated := true;
        entries[e].phase := WAITING;
        entries[e].line := x.line;
        entries[e].way := hit_way;
        entries[e].victim := false;
        entries[e].base_version := x.row[hit_way].version;
        entries[e].writeback := false;
        entries[e].merged := 0;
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
    e := lowest_free();
    undefine entries[e];
    entries[e].valid := true;
    entries[e].kind := NONALLOCATING;
    x.allocated := true;
    entries[e].phase := WAITING;
    entries[e].line := x.line;
    entries[e].victim := false;
    entries[e].writeback := false;
    entries[e].merged := 0;
    finish(r);
    return;
  endif;

  -- victim: an invalid way first, then the oldest line
  victim_found := false;
  for w: WayIndex do
    if !x.reserved[w] & !x.row[w].valid & !victim_found then
      victim_found := true;
      victim_way := w;
    endif;
  endfor;
  if !victim_found then
    oldest := 0;
    for w: WayIndex do
      if !x.reserved[w] & (!victim_found | x.row[w].rrpv > oldest) then
        victim_found := true;
        victim_way := w;
        oldest := x.row[w].rrpv;
      endif;
    endfor;
  endif;
  if !victim_found then
    park(r, WAKE_SET, 0, s);
    replay_if_seen(x);
    return;
  endif;

  if x.row[victim_way].valid & x.row[victim_way].dirty & wb_busy then
    park(r, WAKE_WB, 0, s);
    replay_if_seen(x);
    return;
  endif;

  e := lowest_free();
  undefine entries[e];
  entries[e].valid := true;
  entries[e].kind := ALLOCATING;
  x.allocated := true;
  entries[e].phase := WAITING;
  entries[e].line := x.line;
  entries[e].way := victim_way;
  entries[e].victim := x.row[victim_way].valid;
  if x.row[victim_way].valid then
    entries[e].victim_line := x.row[victim_way].line;
  endif;
  entries[e].writeback := false;
  if x.row[victim_way].valid & x.row[victim_way].dirty then
    entries[e].writeback := true;
    wb_busy := true;
    wb_done := false;
  endif;
  entries[e].merged := 0;
  x.action := ACT_AGE;
  x.way := victim_way;
  finish(r);
end;

-- T2 view of the lookup that moves into T3

procedure look_up_t2(var x: Lookup; start: array[EntryIndex] of Entry;
                     older_entry_valid: boolean; older_entry: EntryIndex;
                     retired: array[EntryIndex] of boolean;
                     set_retired: array[SetIndex] of boolean; wb_freed: boolean);
var
  s: SetIndex;
begin
  s := set_of(x.line);
  x.cam_hit := false;
  x.cam_mergeable := false;
  undefine x.cam_entry;
  x.set_retired_seen := set_retired;
  x.wb_freed_seen := wb_freed;
  for e: EntryIndex do
    x.retired_seen[e] := retired[e];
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

  -- compare with the lookup in T3, which allocates this cycle
  if older_entry_valid then
    if reserves_way(entries[older_entry], s, entries[older_entry].way) then
      x.reserved[entries[older_entry].way] := true;
    endif;
    if !x.cam_hit & holds_line(entries[older_entry], x.line) then
      x.cam_hit := true;
      x.cam_entry := older_entry;
      x.cam_mergeable := entries[older_entry].kind = ALLOCATING
                         & entries[older_entry].line = x.line;
    endif;
  endif;
end;

-- one clock cycle

procedure clock(pick_valid: boolean; pick: Requester);
var
  start: array[EntryIndex] of Entry;
  retired: array[EntryIndex] of boolean;
  set_retired: array[SetIndex] of boolean;
  wb_freed: boolean;
  t4_writes: boolean;
  t4_allocated: boolean;
  new_state: WayState;
  s: SetIndex;
  oldest: Rrpv;
  head: Completion;
  enqueue_ready: boolean;
  was_valid: array[EntryIndex] of boolean;
  older_entry_valid: boolean;
  older_entry: EntryIndex;
  parked_before: array[Requester] of boolean;
begin
  start := entries;
  for r: Requester do
    parked_before[r] := request[r].status = PARKED;
  endfor;
  for e: EntryIndex do
    retired[e] := false;
  endfor;
  wb_freed := false;
  enqueue_ready := queue_count < QUEUE_SLOTS;

  -- T4 row write
  t4_writes := false;
  t4_allocated := false;
  if t4.valid then
    t4_allocated := t4.allocated;
    switch t4.action
    case ACT_HIT:
      s := set_of(t4.line);
      assert t4.row[t4.way] = array_rows[s][t4.way] "T4 write based on a stale way";
      new_state := t4.row[t4.way];
      new_state.version := (new_state.version + 1) % VERSION_COUNT;
      new_state.rrpv := 0;
      write_way(s, t4.way, new_state, true);
      t4_writes := true;
      finish(t4.requester);
    case ACT_AGE:
      s := set_of(t4.line);
      oldest := 0;
      for w: WayIndex do
        if t4.row[w].valid & t4.row[w].rrpv > oldest then
          oldest := t4.row[w].rrpv;
        endif;
      endfor;
      if oldest < RRPV_MAX & exists w: WayIndex do t4.row[w].valid endexists then
        for w: WayIndex do
          if t4.row[w].valid then
            assert t4.row[w] = array_rows[s][w] "T4 aging write restores an old state";
            new_state := t4.row[w];
            new_state.rrpv := new_state.rrpv + (RRPV_MAX - oldest);
            write_way(s, w, new_state, true);
          endif;
        endfor;
        t4_writes := true;
      endif;
    case ACT_NONE:
    else
      error "bad T4 action";
    endswitch;
  endif;

  -- completion write queue drains when T4 does not write
  if !t4_writes & queue_count > 0 then
    head := queue[0];
    s := head.set;
    switch entries[head.entry].kind
    case ALLOCATING:
      if entries[head.entry].victim then
        assert array_rows[s][head.way].valid
               & array_rows[s][head.way].line = entries[head.entry].victim_line
               "completion overwrites a line that is not its victim";
      else
        assert !array_rows[s][head.way].valid "completion overwrites a valid line";
      endif;
    case TRANSACTION:
      assert array_rows[s][head.way].valid
             & array_rows[s][head.way].line = entries[head.entry].line
             & array_rows[s][head.way].version = entries[head.entry].base_version
             "directory update lost before the completion";
    else
      error "completion from an entry without a way";
    endswitch;
    write_way(s, head.way, head.state, false);
    for i: QueueIndex do
      if i < QUEUE_SLOTS - 1 then
        queue[i] := queue[i + 1];
      endif;
    endfor;
    undefine queue[QUEUE_SLOTS - 1];
    queue_count := queue_count - 1;
    retired[head.entry] := true;
  endif;

  -- entries
  for e: EntryIndex do
    if entries[e].valid & entries[e].phase = DONE then
      switch entries[e].kind
      case NONALLOCATING:
        retired[e] := true;
      case ALLOCATING, TRANSACTION:
        if enqueue_ready then
          enqueue_ready := false;
          s := set_of(entries[e].line);
          queue[queue_count].entry := e;
          queue[queue_count].set := s;
          queue[queue_count].way := entries[e].way;
          queue[queue_count].state.valid := true;
          queue[queue_count].state.line := entries[e].line;
          if entries[e].kind = ALLOCATING then
            queue[queue_count].state.dirty := false;
            queue[queue_count].state.version := 0;
            queue[queue_count].state.rrpv := RRPV_INSERT;
          else
            queue[queue_count].state := array_rows[s][entries[e].way];
            queue[queue_count].state.dirty := true;
            queue[queue_count].state.version := (entries[e].base_version + 1) % VERSION_COUNT;
          endif;
          queue_count := queue_count + 1;
          entries[e].phase := QUEUED_WRITE;
        endif;
      else
        error "bad entry kind";
      endswitch;
    endif;
  endfor;

  if wb_busy & wb_done then
    wb_busy := false;
    wb_done := false;
    wb_freed := true;
  endif;

  -- retire: the CAM stops showing the entry from the next cycle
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
  for e: EntryIndex do
    was_valid[e] := entries[e].valid;
  endfor;
  older_entry_valid := false;
  undefine older_entry;
  if t3.valid then
    decide(t3, retired, set_retired, wb_freed, t4_allocated);
    for e: EntryIndex do
      if entries[e].valid & !was_valid[e] then
        older_entry_valid := true;
        older_entry := e;
      endif;
    endfor;

    -- clear what T4 does not use
    undefine t3.cam_hit;
    undefine t3.cam_entry;
    undefine t3.cam_mergeable;
    undefine t3.reserved;
    undefine t3.retired_seen;
    undefine t3.set_retired_seen;
    undefine t3.wb_freed_seen;
    if t3.action = ACT_NONE then
      undefine t3.requester;
      undefine t3.line;
      undefine t3.row;
    endif;
  endif;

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

  -- stage advance
  t4 := t3;
  clear_lookup(t3);
  if t2.valid then
    t3 := t2;
    look_up_t2(t3, start, older_entry_valid, older_entry, retired, set_retired, wb_freed);
  endif;
  t2 := t1;
  clear_lookup(t1);
  if pick_valid then
    t1.valid := true;
    t1.requester := pick;
    t1.line := request[pick].line;
    t1.row := array_rows[set_of(request[pick].line)];
    t1.action := ACT_NONE;
    t1.allocated := false;
    request[pick].status := IN_PIPE;
    undefine request[pick].wake;
    undefine request[pick].wake_entry;
    undefine request[pick].wake_set;
  endif;

  -- registered free count
  free_count := 0;
  for e: EntryIndex do
    if !start[e].valid then
      free_count := free_count + 1;
    endif;
  endfor;
end;

-- T0 takes replays before new requests, and nothing while the write queue is full

function can_pick(r: Requester): boolean;
begin
  if queue_count = QUEUE_SLOTS then
    return false;
  endif;
  if request[r].status = READY then
    return true;
  endif;
  return request[r].status = QUEUED
         & !exists q: Requester do request[q].status = READY endexists;
end;

ruleset r: Requester do
  rule "clock, T0 takes a request"
    can_pick(r)
  ==>
  begin
    clock(true, r);
  endrule;
endruleset;

rule "clock, T0 idle"
  !exists r: Requester do can_pick(r) endexists
  & (t1.valid | t2.valid | t3.valid | t4.valid | queue_count > 0
     | exists e: EntryIndex do entries[e].valid & entries[e].phase = DONE endexists
     | wb_done)
==>
var
  none: Requester;
begin
  undefine none;
  clock(false, none);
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
  free_count := ENTRY_COUNT;
  undefine queue;
  queue_count := 0;
  wb_busy := false;
  wb_done := false;
  for r: Requester do
    undefine request[r];
    request[r].status := IDLE;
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
