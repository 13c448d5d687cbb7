-- Directory pipeline, cycle by cycle

const
  NUM_WAYS: 2;
  NUM_SETS: 1;
  NUM_TAGS: 2;

  -- Bypass sources, each true in the adopted pipeline
  BYPASS_WRITE_BACK_INTO_READ: true;
  BYPASS_HELD_INTO_READ: true;
  BYPASS_INTO_COMPARE: true;
  BYPASS_MATCHES_SET: true;

  -- Operation groups issued besides host and cleaning operations
  FILL_OPS: true;
  GC_OPS: true;

type
  way_t: 0..NUM_WAYS-1;
  set_t: 0..NUM_SETS-1;
  tag_t: scalarset(NUM_TAGS);

  line_state_t: enum { INVALID, CLEAN, DIRTY };
  entry_t: record
    valid: boolean;
    tag: tag_t;
    line_state: line_state_t;
    fill_pending: boolean;
    filling: boolean;
    cleaning: boolean;
    redirty: boolean;
    pinned: boolean;
  end;
  set_entries_t: array[way_t] of entry_t;

  op_kind_t: enum { HOST_READ, HOST_WRITE, FILL_COMMIT, FILL_CLOSE,
                    CLEAN_START, CLEAN_DONE, GC_PROBE, GC_UNPIN };
  outcome_t: enum { REFUSED, NO_CHANGE, UPDATED };
  result_t: record
    outcome: outcome_t;
    way: way_t;
    entry: entry_t;
  end;

  update_t: record
    busy: boolean;
    set: set_t;
    way: way_t;
    entry: entry_t;
  end;

  stage_t: record
    busy: boolean;
    kind: op_kind_t;
    set: set_t;
    tag: tag_t;
    snapshot: set_entries_t;
    result: result_t;
  end;

var
  ram: array[set_t] of set_entries_t;
  shadow: array[set_t] of set_entries_t;
  ram_read: stage_t;
  compare: stage_t;
  write_back: stage_t;
  held: update_t;

procedure clear_entry(var e: entry_t);
begin
  e.valid := false;
  undefine e.tag;
  undefine e.line_state;
  undefine e.fill_pending;
  undefine e.filling;
  undefine e.cleaning;
  undefine e.redirty;
  undefine e.pinned;
end;

procedure clear_stage(var s: stage_t);
begin
  s.busy := false;
  undefine s.kind;
  undefine s.set;
  undefine s.tag;
  undefine s.snapshot;
  undefine s.result;
end;

function replaceable(e: entry_t): boolean;
begin
  return !e.valid
         | (e.line_state != DIRTY & !e.fill_pending & !e.filling
            & !e.cleaning & !e.pinned);
end;

-- One operation applied to one set, the rule both tables follow
function decide(kind: op_kind_t; f: tag_t; entries: set_entries_t): result_t;
var
  r: result_t;
  hit: boolean;
  w: way_t;
  e: entry_t;
  found: boolean;
begin
  r.outcome := REFUSED;
  undefine r.way;
  undefine r.entry;

  -- Look up the frame
  hit := false;
  for i: way_t do
    if entries[i].valid then
      if entries[i].tag = f then
        assert !hit "frame held in two ways";
        hit := true;
        w := i;
      end;
    end;
  end;

  -- Pick a way for a miss, invalid first
  if !hit & (kind = HOST_READ | kind = HOST_WRITE) then
    found := false;
    for i: way_t do
      if !found & !entries[i].valid then
        found := true;
        w := i;
      end;
    end;
    for i: way_t do
      if !found & replaceable(entries[i]) then
        found := true;
        w := i;
      end;
    end;
    if !found then
      return r;
    end;
    e.valid := true;
    e.tag := f;
    e.line_state := INVALID;
    e.fill_pending := false;
    e.filling := false;
    e.cleaning := false;
    e.redirty := false;
    e.pinned := false;
    if kind = HOST_READ then
      e.fill_pending := true;
    else
      e.line_state := DIRTY;
    end;
    r.outcome := UPDATED;
    r.way := w;
    r.entry := e;
    return r;
  end;

  if !hit then
    return r;
  end;
  e := entries[w];
  r.way := w;
  r.outcome := UPDATED;

  if kind = HOST_READ then
    if e.line_state != INVALID | e.fill_pending then
      r.outcome := NO_CHANGE;
    else
      e.fill_pending := true;
    end;
  elsif kind = HOST_WRITE then
    if e.filling & e.line_state = INVALID then
      r.outcome := REFUSED;
    else
      e.line_state := DIRTY;
      if e.cleaning then
        e.redirty := true;
      end;
    end;
  elsif kind = FILL_COMMIT then
    if e.fill_pending & !e.filling then
      e.filling := true;
    else
      r.outcome := REFUSED;
    end;
  elsif kind = FILL_CLOSE then
    if e.filling then
      if e.line_state = INVALID then
        e.line_state := CLEAN;
      end;
      e.filling := false;
      e.fill_pending := false;
    else
      r.outcome := REFUSED;
    end;
  elsif kind = CLEAN_START then
    if e.line_state = DIRTY & !e.cleaning & !e.fill_pending then
      e.cleaning := true;
      e.redirty := false;
    else
      r.outcome := REFUSED;
    end;
  elsif kind = CLEAN_DONE then
    if e.cleaning then
      if !e.redirty & e.line_state = DIRTY then
        e.line_state := CLEAN;
      end;
      e.cleaning := false;
      e.redirty := false;
    else
      r.outcome := REFUSED;
    end;
  elsif kind = GC_PROBE then
    if e.line_state = CLEAN & !e.fill_pending & !e.cleaning & !e.pinned then
      e.pinned := true;
    else
      r.outcome := REFUSED;
    end;
  else
    if e.pinned then
      e.pinned := false;
    else
      r.outcome := REFUSED;
    end;
  end;

  if r.outcome = UPDATED then
    r.entry := e;
  else
    undefine r.way;
  end;
  return r;
end;

-- Patch one update into a younger snapshot
procedure forward(var snapshot: set_entries_t; s: set_t; u: update_t);
begin
  if u.busy then
    if !BYPASS_MATCHES_SET | u.set = s then
      snapshot[u.way] := u.entry;
    end;
  end;
end;

function stage_update(st: stage_t): update_t;
var
  u: update_t;
begin
  u.busy := false;
  undefine u.set;
  undefine u.way;
  undefine u.entry;
  if st.busy then
    if st.result.outcome = UPDATED then
      u.busy := true;
      u.set := st.set;
      u.way := st.result.way;
      u.entry := st.result.entry;
    end;
  end;
  return u;
end;

procedure clock(incoming: boolean; kind: op_kind_t; s: set_t; t: tag_t);
var
  view: set_entries_t;
  expected: result_t;
  next_compare: stage_t;
  written: update_t;
begin
  written := stage_update(write_back);

  -- Compare with bypass and check against the shadow
  if compare.busy then
    view := compare.snapshot;
    if BYPASS_INTO_COMPARE then
      forward(view, compare.set, written);
    end;
    compare.result := decide(compare.kind, compare.tag, view);
    expected := decide(compare.kind, compare.tag, shadow[compare.set]);
    if compare.result != expected then
      error "pipelined result differs from the one-at-a-time result";
    end;
    if expected.outcome = UPDATED then
      shadow[compare.set][expected.way] := expected.entry;
    end;
    undefine compare.snapshot;
  end;

  -- Patch the RAM data with the two updates its read missed, older first
  next_compare := ram_read;
  if next_compare.busy then
    if BYPASS_HELD_INTO_READ then
      forward(next_compare.snapshot, next_compare.set, held);
    end;
    if BYPASS_WRITE_BACK_INTO_READ then
      forward(next_compare.snapshot, next_compare.set, written);
    end;
  end;

  -- Arbitrate and read the way RAM, which returns old data on a same-cycle write
  if incoming then
    ram_read.busy := true;
    ram_read.kind := kind;
    ram_read.set := s;
    ram_read.tag := t;
    ram_read.snapshot := ram[s];
    undefine ram_read.result;
  else
    clear_stage(ram_read);
  end;

  -- Write back and hold the update one more cycle
  if written.busy then
    ram[written.set][written.way] := written.entry;
  end;
  held := written;

  -- Advance the later stages
  write_back := compare;
  if write_back.busy then
    if write_back.result.outcome != UPDATED then
      clear_stage(write_back);
    end;
  end;
  compare := next_compare;
end;

startstate "empty directory, empty pipeline"
begin
  for s: set_t do
    for w: way_t do
      clear_entry(ram[s][w]);
      clear_entry(shadow[s][w]);
    end;
  end;
  clear_stage(ram_read);
  clear_stage(compare);
  clear_stage(write_back);
  held.busy := false;
  undefine held.set;
  undefine held.way;
  undefine held.entry;
end;

ruleset k: op_kind_t; s: set_t; t: tag_t do
  rule "cycle with a new operation"
    (FILL_OPS | (k != FILL_COMMIT & k != FILL_CLOSE))
    & (GC_OPS | (k != GC_PROBE & k != GC_UNPIN))
  ==>
  begin
    clock(true, k, s, t);
  end;
end;

-- Pass any tag, a bubble carries no operation
ruleset t: tag_t do
  rule "cycle with a bubble"
    true
  ==>
  begin
    clock(false, HOST_READ, 0, t);
  end;
end;

-- Properties

function tables_agree(): boolean;
var
  view: set_entries_t;
begin
  -- The RAM plus the updates still in flight must equal the shadow
  for s: set_t do
    view := ram[s];
    if write_back.busy then
      if write_back.set = s & write_back.result.outcome = UPDATED then
        view[write_back.result.way] := write_back.result.entry;
      end;
    end;
    if view != shadow[s] then
      return false;
    end;
  end;
  return true;
end;

invariant "the way RAM and its updates in flight equal the one-at-a-time table"
  tables_agree();

invariant "no frame is held in two ways"
  forall s: set_t do forall i: way_t do forall j: way_t do
    (i != j & ram[s][i].valid & ram[s][j].valid) -> ram[s][i].tag != ram[s][j].tag
  endforall endforall endforall;

