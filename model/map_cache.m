-- Mapping cache, miss registers and write-back buffer

const
  NUM_LINES: 3;
  NUM_INDEXES: 2;
  NUM_REGISTERS: 2;
  NUM_BUFFERS: 1;
  MAX_PARKED: 3;
  NUM_VALUES: 1;

  -- Rules, each true in the adopted design
  REPLAY_IN_ARRIVAL_ORDER: true;
  NEW_OPS_PARK_BEHIND_REPLAYS: true;
  MATCH_WRITE_BACK_BUFFER: true;
  INSTALL_AFTER_REPLAYS: true;

type
  line_t: 0..NUM_LINES-1;
  index_t: 0..NUM_INDEXES-1;
  register_t: 0..NUM_REGISTERS-1;
  buffer_t: 0..NUM_BUFFERS-1;
  position_t: 0..MAX_PARKED-1;
  count_t: 0..MAX_PARKED;
  value_t: 0..NUM_VALUES;

  kind_t: enum { LOOKUP, UPDATE };
  op_t: record
    kind: kind_t;
    value: value_t;
  end;

  slot_t: record
    valid: boolean;
    line: line_t;
    dirty: boolean;
    value: value_t;
  end;

  register_state_t: enum { FREE, WAIT_WRITE_BACK, READING, READY, REPLAYING };
  register_entry_t: record
    state: register_state_t;
    line: line_t;
    value: value_t;
    count: count_t;
    queue: array[position_t] of op_t;
  end;

  buffer_state_t: enum { EMPTY, QUEUED, ISSUED };
  buffer_entry_t: record
    state: buffer_state_t;
    line: line_t;
    value: value_t;
  end;

var
  slot: array[index_t] of slot_t;
  registers: array[register_t] of register_entry_t;
  buffers: array[buffer_t] of buffer_entry_t;
  dram: array[line_t] of value_t;
  reference: array[line_t] of value_t;

function index_of(l: line_t): index_t;
begin
  return l % NUM_INDEXES;
end;

function parked_total(): count_t;
var total: 0..NUM_REGISTERS*MAX_PARKED;
begin
  total := 0;
  for r: register_t do
    if registers[r].state != FREE then
      total := total + registers[r].count;
    endif;
  endfor;
  if total > MAX_PARKED then
    return MAX_PARKED;
  endif;
  return total;
end;

function register_of(l: line_t): 0..NUM_REGISTERS;
begin
  for r: register_t do
    if registers[r].state != FREE & registers[r].line = l then
      return r;
    endif;
  endfor;
  return NUM_REGISTERS;
end;

function buffered(l: line_t): boolean;
begin
  return exists b: buffer_t do buffers[b].state != EMPTY & buffers[b].line = l endexists;
end;

function free_register(): 0..NUM_REGISTERS;
begin
  for r: register_t do
    if registers[r].state = FREE then
      return r;
    endif;
  endfor;
  return NUM_REGISTERS;
end;

function free_buffer(): 0..NUM_BUFFERS;
begin
  for b: buffer_t do
    if buffers[b].state = EMPTY then
      return b;
    endif;
  endfor;
  return NUM_BUFFERS;
end;

-- Apply one operation to the cache slot that holds its line
procedure execute(l: line_t; op: op_t);
var i: index_t;
begin
  i := index_of(l);
  assert slot[i].valid & slot[i].line = l "an operation executes on a slot without its line";
  if op.kind = LOOKUP then
    assert slot[i].value = op.value "a lookup returns the latest update before it";
  else
    slot[i].value := op.value;
    slot[i].dirty := true;
  endif;
end;

procedure park(r: register_t; op: op_t);
begin
  registers[r].queue[registers[r].count] := op;
  registers[r].count := registers[r].count + 1;
end;

procedure clear_register(r: register_t);
begin
  registers[r].state := FREE;
  undefine registers[r].line;
  undefine registers[r].value;
  registers[r].count := 0;
  undefine registers[r].queue;
end;

startstate "empty cache, every line zero"
begin
  for i: index_t do
    slot[i].valid := false;
    undefine slot[i].line;
    undefine slot[i].dirty;
    undefine slot[i].value;
  endfor;
  for r: register_t do
    clear_register(r);
  endfor;
  for b: buffer_t do
    buffers[b].state := EMPTY;
    undefine buffers[b].line;
    undefine buffers[b].value;
  endfor;
  for l: line_t do
    dram[l] := 0;
    reference[l] := 0;
  endfor;
end;

-- A client operation enters the pipeline: hit, park behind the line's
-- register, or miss into a new register
ruleset l: line_t; k: kind_t; v: value_t do
  rule "operation arrives"
    parked_total() < MAX_PARKED & (k = UPDATE | v = 0) &
    (register_of(l) != NUM_REGISTERS |
     (slot[index_of(l)].valid & slot[index_of(l)].line = l) |
     free_register() != NUM_REGISTERS)
  ==>
  var op: op_t;
      r: 0..NUM_REGISTERS;
      i: index_t;
  begin
    op.kind := k;
    if k = LOOKUP then
      op.value := reference[l];
    else
      op.value := v;
      reference[l] := v;
    endif;
    i := index_of(l);
    r := register_of(l);
    if r != NUM_REGISTERS &
       (NEW_OPS_PARK_BEHIND_REPLAYS | registers[r].state != REPLAYING) then
      park(r, op);
    elsif slot[i].valid & slot[i].line = l then
      execute(l, op);
    else
      r := free_register();
      registers[r].line := l;
      registers[r].count := 0;
      if MATCH_WRITE_BACK_BUFFER & buffered(l) then
        registers[r].state := WAIT_WRITE_BACK;
      else
        registers[r].state := READING;
      endif;
      park(r, op);
    endif;
  end;
endruleset;

ruleset r: register_t do
  rule "register's write-back finishes"
    registers[r].state = WAIT_WRITE_BACK & !buffered(registers[r].line)
  ==>
  begin
    registers[r].state := READING;
  end;

  -- DRAM serves reads and writes in any order between them
  rule "DRAM read returns"
    registers[r].state = READING
  ==>
  begin
    registers[r].value := dram[registers[r].line];
    registers[r].state := READY;
  end;

  rule "register installs its line"
    registers[r].state = READY &
    (!INSTALL_AFTER_REPLAYS |
     !exists o: register_t do
        o != r & registers[o].state = REPLAYING &
        index_of(registers[o].line) = index_of(registers[r].line)
      endexists) &
    (!slot[index_of(registers[r].line)].valid | !slot[index_of(registers[r].line)].dirty |
     free_buffer() != NUM_BUFFERS)
  ==>
  var i: index_t;
      b: 0..NUM_BUFFERS;
  begin
    i := index_of(registers[r].line);
    assert !(slot[i].valid & slot[i].line = registers[r].line) "a line is installed twice";
    if slot[i].valid & slot[i].dirty then
      b := free_buffer();
      buffers[b].state := QUEUED;
      buffers[b].line := slot[i].line;
      buffers[b].value := slot[i].value;
    endif;
    slot[i].valid := true;
    slot[i].line := registers[r].line;
    slot[i].dirty := false;
    slot[i].value := registers[r].value;
    registers[r].state := REPLAYING;
  end;

  ruleset p: position_t do
    rule "parked operation replays"
      registers[r].state = REPLAYING & p < registers[r].count &
      (p = 0 | !REPLAY_IN_ARRIVAL_ORDER)
    ==>
    var line: line_t;
    begin
      line := registers[r].line;
      execute(line, registers[r].queue[p]);
      for q: position_t do
        if q >= p & q + 1 < registers[r].count then
          registers[r].queue[q] := registers[r].queue[q + 1];
        endif;
      endfor;
      registers[r].count := registers[r].count - 1;
      undefine registers[r].queue[registers[r].count];
      if registers[r].count = 0 then
        clear_register(r);
      endif;
    end;
  endruleset;
endruleset;

ruleset b: buffer_t do
  rule "buffered write is issued"
    buffers[b].state = QUEUED
  ==>
  begin
    buffers[b].state := ISSUED;
  end;

  rule "buffered write completes"
    buffers[b].state = ISSUED
  ==>
  begin
    dram[buffers[b].line] := buffers[b].value;
    buffers[b].state := EMPTY;
    undefine buffers[b].line;
    undefine buffers[b].value;
  end;
endruleset;

-- The newest copy of a line with nothing parked is the reference value
invariant "the newest copy of each line equals the reference"
  forall l: line_t do
    register_of(l) != NUM_REGISTERS |
    (slot[index_of(l)].valid & slot[index_of(l)].line = l &
       slot[index_of(l)].value = reference[l]) |
    (!(slot[index_of(l)].valid & slot[index_of(l)].line = l) &
       (exists b: buffer_t do
          buffers[b].state != EMPTY & buffers[b].line = l & buffers[b].value = reference[l]
        endexists |
        (!buffered(l) & dram[l] = reference[l])))
  endforall;

invariant "a clean line equals DRAM"
  forall i: index_t do
    !slot[i].valid | slot[i].dirty | buffered(slot[i].line) | slot[i].value = dram[slot[i].line]
  endforall;

liveness "every parked operation can complete"
  parked_total() = 0;
