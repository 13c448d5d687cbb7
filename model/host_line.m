-- Host line protocol on one frame

const
  NUM_LINES: 2;
  NUM_HALVES: 2;
  NUM_BLOCKS: 3;
  MAX_READERS: 3;

  -- Age of a copy, every host write is a new value
  LATEST: 0;
  RECENT: 1;
  OLD: 2;
  FOREIGN: 3;

  -- Rule switches, set to the adopted protocol
  CLEAN_REFUSES_FILL: true;
  CLOSE_SETS_REDIRTY: true;
  MERGE_KEEPS_DIRTY_ON_FAIL: true;
  MERGE_RECHECKS_MAP: true;
  DROP_WAITS_FOR_CLEAN: true;
  DROP_SKIPS_CLEANING: false;
  FILL_COMMIT_SNAPSHOT: true;
  GC_CLEANS_DIRTY: true;
  PIN_UNTIL_CAS: true;

  -- Flush and reset double the state count
  WITH_RESET: true;

type
  line_t: 0..NUM_LINES-1;
  half_t: 0..NUM_HALVES-1;
  data_t: LATEST..OLD;
  cache_value_t: LATEST..FOREIGN;
  block_t: scalarset(NUM_BLOCKS);
  reader_count_t: 0..MAX_READERS;

  line_state_t: enum { INVALID, CLEAN, DIRTY };
  half_mask_t: array[half_t] of boolean;
  frame_data_t: array[line_t] of array[half_t] of data_t;

  block_state_t: enum { ERASED, PROGRAMMED, CLOSED };
  block_rec_t: record
    state: block_state_t;
    data: frame_data_t;
  end;

  map_rec_t: record
    mapped: boolean;
    home: block_t;
  end;

  way_rec_t: record
    holds: boolean;
    line_state: array[line_t] of line_state_t;
    fill_pending: boolean;
    filling: boolean;
    cleaning: boolean;
    redirty: boolean;
    pinned: boolean;
  end;

  host_op_t: enum { HOST_IDLE, HOST_READ };
  host_rec_t: record
    op: host_op_t;
    line: line_t;
    waiting: boolean;
  end;

  miss_phase_t: enum { MISS_IDLE, MISS_LOOKUP, MISS_READING, MISS_BUFFERED, MISS_WRITING };
  miss_rec_t: record
    phase: miss_phase_t;
    byte_mask: array[line_t] of half_mask_t;
    source: block_t;
    buffer: frame_data_t;
    fill_set: array[line_t] of boolean;
    to_write: array[line_t] of boolean;
  end;

  evict_phase_t: enum { EVICT_IDLE, EVICT_HOLE_LOOKUP, EVICT_HOLE_READ, EVICT_PROGRAM, EVICT_MAP, EVICT_DONE };
  evict_rec_t: record
    phase: evict_phase_t;
    hole: array[line_t] of boolean;
    copied: boolean;
    stage: frame_data_t;
    source: block_t;
    dest: block_t;
  end;

  gc_phase_t: enum { GC_IDLE, GC_CHECK, GC_PROBE, GC_DROP, GC_COPY_READ, GC_MERGE_READ, GC_CLEAN_READ, GC_NAND_READ,
                     GC_PROGRAM, GC_CAS, GC_MERGE_DONE };
  gc_rec_t: record
    phase: gc_phase_t;
    victim: block_t;
    dest: block_t;
    merge_lines: array[line_t] of boolean;
    stage: frame_data_t;
    is_merge: boolean;
    is_copy: boolean;
    reissued: boolean;
    cas_ok: boolean;
  end;

var
  nand: array[block_t] of block_rec_t;
  valid_count: array[block_t] of 0..1;
  reader_count: array[block_t] of reader_count_t;
  map: map_rec_t;
  way: way_rec_t;
  cache: array[line_t] of array[half_t] of cache_value_t;
  host: host_rec_t;
  miss: miss_rec_t;
  evict: evict_rec_t;
  gc: gc_rec_t;
  zero_age: frame_data_t;

-- Durable value of one half
function durable(l: line_t; h: half_t): data_t;
begin
  if map.mapped then
    assert nand[map.home].state != ERASED "mapping points at an erased block";
    return nand[map.home].data[l][h];
  end;
  return zero_age[l][h];
end;

-- Age one copy of a half
procedure age_copy(var value: data_t; from_age: data_t; to_age: data_t);
begin
  if !isundefined(value) then
    if value = from_age then
      value := to_age;
    end;
  end;
end;

-- Age every copy of a half
procedure age_half(l: line_t; h: half_t; from_age: data_t; to_age: data_t);
begin
  for b: block_t do
    age_copy(nand[b].data[l][h], from_age, to_age);
  end;
  age_copy(miss.buffer[l][h], from_age, to_age);
  age_copy(evict.stage[l][h], from_age, to_age);
  age_copy(gc.stage[l][h], from_age, to_age);
  age_copy(zero_age[l][h], from_age, to_age);
  if cache[l][h] = from_age then
    cache[l][h] := to_age;
  end;
end;

function has_mask(l: line_t): boolean;
begin
  return miss.phase != MISS_IDLE & exists h: half_t do miss.byte_mask[l][h] endexists;
end;

function line_valid(l: line_t): boolean;
begin
  return way.line_state[l] != INVALID;
end;

-- Value a host read of one half would see now
function host_view(l: line_t; h: half_t): cache_value_t;
begin
  if way.holds & line_valid(l) then
    return cache[l][h];
  end;
  if way.holds & miss.phase != MISS_IDLE & miss.byte_mask[l][h] then
    return cache[l][h];
  end;
  return durable(l, h);
end;

function frame_dirty(): boolean;
begin
  return exists l: line_t do way.line_state[l] = DIRTY | has_mask(l) endexists;
end;

function frame_fully_dirty(): boolean;
begin
  return forall l: line_t do way.line_state[l] = DIRTY endforall;
end;

function frame_clean_full(): boolean;
begin
  return forall l: line_t do way.line_state[l] = CLEAN endforall;
end;

-- Clear a dirty mask unless redirtied
procedure finish_cleaning(clear_dirty: boolean);
begin
  if !way.cleaning then
    error "cleaning completion for a frame that is not cleaning";
  end;
  if clear_dirty & !way.redirty then
    for l: line_t do
      if way.line_state[l] = DIRTY then
        way.line_state[l] := CLEAN;
      end;
    end;
  end;
  way.cleaning := false;
  way.redirty := false;
end;

procedure install_frame();
begin
  way.holds := true;
  for l: line_t do
    way.line_state[l] := INVALID;
    for h: half_t do
      cache[l][h] := FOREIGN;
    end;
  end;
  way.fill_pending := false;
  way.filling := false;
  way.cleaning := false;
  way.redirty := false;
  way.pinned := false;
end;

procedure open_miss();
begin
  assert miss.phase = MISS_IDLE "second miss entry for one frame";
  miss.phase := MISS_LOOKUP;
  for l: line_t do
    for h: half_t do
      miss.byte_mask[l][h] := false;
    end;
  end;
  way.fill_pending := true;
end;

procedure close_miss();
begin
  miss.phase := MISS_IDLE;
  undefine miss.byte_mask;
  undefine miss.source;
  undefine miss.buffer;
  undefine miss.fill_set;
  undefine miss.to_write;
end;

-- Erase every closed block with no valid frame and no reader
procedure erase_dead_blocks();
begin
  for b: block_t do
    if nand[b].state = CLOSED & valid_count[b] = 0 & reader_count[b] = 0 then
      if map.mapped & map.home = b then
        error "erase of the block that holds the mapped copy";
      end;
      nand[b].state := ERASED;
      undefine nand[b].data;
    end;
  end;
end;

procedure release_reader(b: block_t);
begin
  assert reader_count[b] > 0 "reader count underflow";
  reader_count[b] := reader_count[b] - 1;
  erase_dead_blocks();
end;

procedure take_reader(b: block_t);
begin
  assert reader_count[b] < MAX_READERS "reader count overflow";
  reader_count[b] := reader_count[b] + 1;
end;

-- Map update, counts move in the same step
procedure set_map(mapped: boolean; b: block_t);
begin
  if map.mapped then
    valid_count[map.home] := 0;
  end;
  map.mapped := mapped;
  if mapped then
    map.home := b;
    valid_count[b] := 1;
  else
    undefine map.home;
  end;
  erase_dead_blocks();
end;

procedure idle_evict();
begin
  evict.phase := EVICT_IDLE;
  undefine evict.hole;
  undefine evict.copied;
  undefine evict.stage;
  undefine evict.source;
  undefine evict.dest;
end;

procedure idle_gc();
begin
  gc.phase := GC_IDLE;
  undefine gc.victim;
  undefine gc.dest;
  undefine gc.merge_lines;
  undefine gc.stage;
  undefine gc.is_merge;
  undefine gc.is_copy;
  undefine gc.reissued;
  undefine gc.cas_ok;
end;

procedure idle_host();
begin
  host.op := HOST_IDLE;
  undefine host.line;
  undefine host.waiting;
end;

procedure evict_way();
begin
  way.holds := false;
  undefine way.line_state;
  way.fill_pending := false;
  way.filling := false;
  way.cleaning := false;
  way.redirty := false;
  way.pinned := false;
  for l: line_t do
    for h: half_t do
      cache[l][h] := FOREIGN;
    end;
  end;
end;

startstate "empty cache, unmapped frame"
begin
  for b: block_t do
    nand[b].state := ERASED;
    undefine nand[b].data;
    valid_count[b] := 0;
    reader_count[b] := 0;
  end;
  map.mapped := false;
  undefine map.home;
  evict_way();
  idle_host();
  close_miss();
  idle_evict();
  idle_gc();
  for l: line_t do
    for h: half_t do
      zero_age[l][h] := LATEST;
    end;
  end;
end;

-- Host requests

-- Look up a host read, hit or wait for the fill
procedure host_read(l: line_t);
begin
  if way.holds & line_valid(l) then
    for h: half_t do
      if cache[l][h] != LATEST then
        error "host read returned data other than the latest acknowledged write";
      end;
    end;
    idle_host();
  else
    if !way.holds then
      install_frame();
    end;
    if miss.phase = MISS_IDLE then
      open_miss();
    end;
    host.op := HOST_READ;
    host.line := l;
    host.waiting := true;
  end;
end;

-- Write DRAM, update the directory and acknowledge
procedure host_write(l: line_t; full: boolean; part: half_t);
var
  mask: half_mask_t;
begin
  for h: half_t do
    mask[h] := full | h = part;
  end;
  if !way.holds then
    install_frame();
  end;

  for h: half_t do
    if mask[h] then
      age_half(l, h, LATEST, RECENT);
      cache[l][h] := LATEST;
    end;
  end;

  if line_valid(l) | full then
    way.line_state[l] := DIRTY;
  else
    -- Keep a byte mask for a partial write to an invalid line
    if miss.phase = MISS_IDLE then
      open_miss();
    end;
    for h: half_t do
      if mask[h] then
        miss.byte_mask[l][h] := true;
      end;
    end;
  end;
  if way.cleaning then
    way.redirty := true;
  end;
end;

function write_refused(l: line_t): boolean;
begin
  return FILL_COMMIT_SNAPSHOT & way.holds & way.filling
         & miss.phase = MISS_WRITING & miss.fill_set[l];
end;

ruleset l: line_t do
  rule "host reads a line"
    host.op = HOST_IDLE
  ==>
  begin
    host_read(l);
  end;

  rule "host writes a full line"
    host.op = HOST_IDLE & !write_refused(l)
  ==>
  begin
    host_write(l, true, 0);
  end;

  -- Partial writes cover the first half of line 0 only
  rule "host writes part of a line"
    l = 0 & host.op = HOST_IDLE & !write_refused(l)
  ==>
  begin
    host_write(l, false, 0);
  end;
end;

rule "replayed host read looks up again"
  host.op = HOST_READ & !host.waiting
==>
begin
  host_read(host.line);
end;

-- Competing frame takes the way
rule "competing frame replaces the way"
  way.holds
  & !frame_dirty()
  & !way.fill_pending & !way.filling & !way.cleaning & !way.pinned
  & miss.phase = MISS_IDLE
==>
begin
  evict_way();
end;

-- Miss handler and fill

rule "miss entry looks up the mapping"
  miss.phase = MISS_LOOKUP
==>
begin
  if !FILL_COMMIT_SNAPSHOT then
    for l: line_t do
      miss.fill_set[l] := !line_valid(l);
    end;
  end;
  if map.mapped then
    miss.source := map.home;
    take_reader(map.home);
    miss.phase := MISS_READING;
  else
    miss.buffer := zero_age;
    miss.phase := MISS_BUFFERED;
  end;
end;

rule "fill read returns from NAND"
  miss.phase = MISS_READING
==>
begin
  if nand[miss.source].state = ERASED then
    error "fill read found its page erased";
  end;
  miss.buffer := nand[miss.source].data;
  release_reader(miss.source);
  undefine miss.source;
  miss.phase := MISS_BUFFERED;
end;

rule "fill commits"
  miss.phase = MISS_BUFFERED
==>
begin
  if !way.holds | !way.fill_pending | way.filling then
    error "fill commit for a way that does not expect it";
  end;
  if FILL_COMMIT_SNAPSHOT then
    for l: line_t do
      miss.fill_set[l] := !line_valid(l);
    end;
  end;
  miss.to_write := miss.fill_set;
  way.filling := true;
  miss.phase := MISS_WRITING;
end;

rule "fill writes its lines with inverse strobes"
  miss.phase = MISS_WRITING & exists l: line_t do miss.to_write[l] endexists
==>
begin
  for l: line_t do
    if miss.to_write[l] then
      for h: half_t do
        if !miss.byte_mask[l][h] then
          cache[l][h] := miss.buffer[l][h];
        end;
      end;
      miss.to_write[l] := false;
    end;
  end;
end;

rule "fill closes"
  miss.phase = MISS_WRITING & forall l: line_t do !miss.to_write[l] endforall
==>
begin
  if !way.holds | !way.filling then
    error "fill close for a way that is not filling";
  end;
  for l: line_t do
    if miss.fill_set[l] then
      if has_mask(l) then
        way.line_state[l] := DIRTY;
        if CLOSE_SETS_REDIRTY & way.cleaning then
          way.redirty := true;
        end;
      else
        way.line_state[l] := CLEAN;
      end;
    end;
  end;
  way.filling := false;
  way.fill_pending := false;
  close_miss();

  -- Replay the waiting read
  if host.op = HOST_READ then
    host.waiting := false;
  end;
end;

-- Evictor cleaning

rule "evictor starts cleaning"
  evict.phase = EVICT_IDLE
  & way.holds & frame_dirty() & !way.cleaning
  & !(CLEAN_REFUSES_FILL & way.fill_pending)
==>
begin
  way.cleaning := true;
  way.redirty := false;
  for l: line_t do
    evict.hole[l] := !line_valid(l);
  end;
  evict.copied := false;
  if exists l: line_t do evict.hole[l] endexists then
    evict.phase := EVICT_HOLE_LOOKUP;
  else
    evict.phase := EVICT_PROGRAM;
  end;
end;

-- Valid lines are read at any time before the program, holes in parallel
rule "evictor copies the valid lines"
  evict.phase != EVICT_IDLE & evict.phase != EVICT_MAP & evict.phase != EVICT_DONE
  & !evict.copied
==>
begin
  if !way.holds | !way.cleaning then
    error "cleaning copy from a way that is not cleaning";
  end;
  for l: line_t do
    if !evict.hole[l] then
      for h: half_t do
        if cache[l][h] = FOREIGN then
          error "cleaning copied a line with no data";
        end;
        evict.stage[l][h] := cache[l][h];
      end;
    end;
  end;
  evict.copied := true;
end;

rule "evictor looks up the hole source"
  evict.phase = EVICT_HOLE_LOOKUP
==>
begin
  if map.mapped then
    evict.source := map.home;
    take_reader(map.home);
    evict.phase := EVICT_HOLE_READ;
  else
    for l: line_t do
      if evict.hole[l] then
        evict.stage[l] := zero_age[l];
      end;
    end;
    evict.phase := EVICT_PROGRAM;
  end;
end;

rule "hole read returns from NAND"
  evict.phase = EVICT_HOLE_READ
==>
begin
  if nand[evict.source].state = ERASED then
    error "hole read found its page erased";
  end;
  for l: line_t do
    if evict.hole[l] then
      evict.stage[l] := nand[evict.source].data[l];
    end;
  end;
  release_reader(evict.source);
  undefine evict.source;
  evict.phase := EVICT_PROGRAM;
end;

ruleset b: block_t do
  rule "evictor programs a page"
    evict.phase = EVICT_PROGRAM & evict.copied & nand[b].state = ERASED
  ==>
  begin
    nand[b].state := PROGRAMMED;
    nand[b].data := evict.stage;
    evict.dest := b;
    undefine evict.stage;
    undefine evict.hole;
    undefine evict.copied;
    evict.phase := EVICT_MAP;
  end;
end;

rule "evictor updates the mapping"
  evict.phase = EVICT_MAP
==>
begin
  if nand[evict.dest].state != PROGRAMMED then
    error "mapping update for a page that is not programmed";
  end;
  set_map(true, evict.dest);
  nand[evict.dest].state := CLOSED;
  evict.phase := EVICT_DONE;
end;

rule "evictor completes cleaning"
  evict.phase = EVICT_DONE
==>
begin
  if !way.holds then
    error "cleaning completion for a replaced way";
  end;
  finish_cleaning(true);
  idle_evict();
end;

-- Garbage collection

ruleset b: block_t do
  rule "GC takes a victim"
    gc.phase = GC_IDLE & nand[b].state = CLOSED
  ==>
  begin
    gc.victim := b;
    gc.phase := GC_CHECK;
  end;
end;

rule "GC checks the frame against the mapping"
  gc.phase = GC_CHECK
==>
begin
  if map.mapped & map.home = gc.victim then
    take_reader(gc.victim);
    gc.phase := GC_PROBE;
  else
    idle_gc();
  end;
end;

rule "GC probes the directory"
  gc.phase = GC_PROBE
==>
begin
  gc.is_merge := false;
  gc.is_copy := false;
  gc.reissued := false;
  if GC_CLEANS_DIRTY & way.holds & frame_fully_dirty() & !way.cleaning & !way.fill_pending then
    -- Clean the frame on the GC stream, never reading its old copy
    way.cleaning := true;
    way.redirty := false;
    gc.is_merge := true;
    if !(map.mapped & map.home = gc.victim) then
      finish_cleaning(false);
      release_reader(gc.victim);
      idle_gc();
    else
      gc.phase := GC_CLEAN_READ;
    end;
  elsif !GC_CLEANS_DIRTY & way.holds & frame_fully_dirty() & !(DROP_SKIPS_CLEANING & way.cleaning) then
    if DROP_WAITS_FOR_CLEAN then
      -- Leave the frame for the evictor
      release_reader(gc.victim);
      idle_gc();
    else
      gc.phase := GC_DROP;
    end;
  elsif way.holds & frame_clean_full() & !has_mask(0) & !has_mask(1)
        & !way.fill_pending & !way.cleaning then
    way.pinned := true;
    gc.is_copy := true;
    gc.phase := GC_COPY_READ;
  elsif way.holds & frame_dirty() & !way.cleaning
        & !(CLEAN_REFUSES_FILL & way.fill_pending) then
    way.cleaning := true;
    way.redirty := false;
    gc.is_merge := true;
    for l: line_t do
      gc.merge_lines[l] := way.line_state[l] = DIRTY;
    end;
    if MERGE_RECHECKS_MAP & !(map.mapped & map.home = gc.victim) then
      finish_cleaning(false);
      release_reader(gc.victim);
      idle_gc();
    else
      gc.phase := GC_MERGE_READ;
    end;
  else
    gc.phase := GC_NAND_READ;
  end;
end;

rule "GC drops a fully dirty frame"
  gc.phase = GC_DROP
==>
begin
  if map.mapped & map.home = gc.victim then
    set_map(false, gc.victim);
  end;
  release_reader(gc.victim);
  idle_gc();
end;

rule "GC copies a resident frame"
  gc.phase = GC_COPY_READ
==>
begin
  if PIN_UNTIL_CAS & (!way.holds | !way.pinned) then
    error "GC copy read from a way that is not pinned";
  end;
  for l: line_t do
    for h: half_t do
      if cache[l][h] = FOREIGN then
        error "GC copied a line with no data";
      end;
      gc.stage[l][h] := cache[l][h];
    end;
  end;
  if !PIN_UNTIL_CAS & way.holds then
    way.pinned := false;
  end;
  gc.phase := GC_PROGRAM;
end;

rule "GC reads the dirty frame from the cache"
  gc.phase = GC_CLEAN_READ
==>
begin
  if !way.holds | !way.cleaning then
    error "GC cleaning read from a way that is not cleaning";
  end;
  for l: line_t do
    for h: half_t do
      if cache[l][h] = FOREIGN then
        error "GC cleaning copied a line with no data";
      end;
      gc.stage[l][h] := cache[l][h];
    end;
  end;
  gc.phase := GC_PROGRAM;
end;

rule "GC merge reads NAND and dirty lines"
  gc.phase = GC_MERGE_READ
==>
begin
  if nand[gc.victim].state = ERASED then
    error "merge read found its page erased";
  end;
  if !way.holds | !way.cleaning then
    error "merge read from a way that is not cleaning";
  end;
  gc.stage := nand[gc.victim].data;
  for l: line_t do
    if gc.merge_lines[l] then
      for h: half_t do
        if cache[l][h] = FOREIGN then
          error "merge copied a line with no data";
        end;
        gc.stage[l][h] := cache[l][h];
      end;
    end;
  end;
  undefine gc.merge_lines;
  gc.phase := GC_PROGRAM;
end;

rule "GC reads the frame from NAND"
  gc.phase = GC_NAND_READ
==>
begin
  if nand[gc.victim].state = ERASED then
    error "GC read found its page erased";
  end;
  gc.stage := nand[gc.victim].data;
  gc.phase := GC_PROGRAM;
end;

ruleset b: block_t do
  rule "GC programs a page"
    gc.phase = GC_PROGRAM & nand[b].state = ERASED
  ==>
  begin
    nand[b].state := PROGRAMMED;
    nand[b].data := gc.stage;
    gc.dest := b;
    undefine gc.stage;
    gc.phase := GC_CAS;
  end;
end;

-- A failed program is reissued at a new page and reads its cache lines again
rule "GC program fails"
  gc.phase = GC_CAS & gc.is_copy & !gc.reissued
==>
begin
  nand[gc.dest].state := CLOSED;
  erase_dead_blocks();
  undefine gc.dest;
  gc.reissued := true;
  gc.phase := GC_COPY_READ;
end;

rule "GC swaps the mapping"
  gc.phase = GC_CAS
==>
begin
  if nand[gc.dest].state != PROGRAMMED then
    error "GC swap for a page that is not programmed";
  end;
  gc.cas_ok := map.mapped & map.home = gc.victim;
  if gc.cas_ok then
    set_map(true, gc.dest);
  end;
  nand[gc.dest].state := CLOSED;
  release_reader(gc.victim);
  if gc.is_copy & PIN_UNTIL_CAS then
    if !way.holds | !way.pinned then
      error "GC unpin of a way that is not pinned";
    end;
    way.pinned := false;
  end;
  if gc.is_merge then
    gc.phase := GC_MERGE_DONE;
  else
    idle_gc();
  end;
end;

rule "GC merge completes"
  gc.phase = GC_MERGE_DONE
==>
begin
  if !way.holds then
    error "merge completion for a replaced way";
  end;
  finish_cleaning(gc.cas_ok | !MERGE_KEEPS_DIRTY_ON_FAIL);
  idle_gc();
end;

-- Persistence flush

rule "persistence flush is acknowledged"
  WITH_RESET & host.op = HOST_IDLE
  & (!way.holds | (!frame_dirty() & !way.fill_pending & !way.cleaning))
==>
begin
  for l: line_t do
    for h: half_t do
      if durable(l, h) != LATEST then
        error "flush acknowledged before acknowledged data was durable";
      end;
      age_half(l, h, RECENT, OLD);
    end;
  end;
end;

-- Reset without drain

rule "reset loses the cache"
  WITH_RESET
==>
begin
  -- Make the durable copy the newest value
  for l: line_t do
    for h: half_t do
      if durable(l, h) = OLD then
        error "reset returned data older than the last flush";
      end;
      if map.mapped then
        nand[map.home].data[l][h] := LATEST;
        zero_age[l][h] := OLD;
      else
        zero_age[l][h] := LATEST;
      end;
    end;
  end;
  for b: block_t do
    reader_count[b] := 0;
    if nand[b].state = PROGRAMMED then
      nand[b].state := CLOSED;
    end;
  end;
  evict_way();
  idle_host();
  close_miss();
  idle_evict();
  idle_gc();
  erase_dead_blocks();
end;

-- Properties

invariant "every host read would return the latest acknowledged write"
  forall l: line_t do forall h: half_t do
    host_view(l, h) = LATEST
  endforall endforall;

invariant "a clean line equals its durable copy"
  way.holds -> forall l: line_t do
    way.line_state[l] = CLEAN -> forall h: half_t do durable(l, h) = LATEST endforall
  endforall;

invariant "the durable copy is never older than the last flush"
  forall l: line_t do forall h: half_t do
    durable(l, h) != OLD
  endforall endforall;

invariant "the frame has exactly one valid home"
  (map.mapped -> nand[map.home].state = CLOSED)
  & forall b: block_t do
      valid_count[b] = (map.mapped & map.home = b ? 1 : 0)
    endforall;

invariant "reader counts match the reads in flight"
  forall b: block_t do
    reader_count[b] =
      (miss.phase = MISS_READING & miss.source = b ? 1 : 0)
      + (evict.phase = EVICT_HOLE_READ & evict.source = b ? 1 : 0)
      + (gc.phase != GC_IDLE & gc.phase != GC_CHECK & gc.phase != GC_MERGE_DONE
         & gc.victim = b ? 1 : 0)
  endforall;

liveness "every pending request can complete"
  host.op = HOST_IDLE & miss.phase = MISS_IDLE
  & evict.phase = EVICT_IDLE & gc.phase = GC_IDLE;
