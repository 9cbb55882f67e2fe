-- =============================================================================
-- lsu_message.m
-- Message model of the global line protocol
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  LINE_COUNT  : 2;
  VALUE_COUNT : 2;
  READ_COUNT  : 2;
  WRITE_COUNT : 1;

type
  Line       : 0..LINE_COUNT - 1;
  Value      : 0..VALUE_COUNT - 1;
  ReadId     : 0..READ_COUNT - 1;
  WriteSlot  : 0..WRITE_COUNT - 1;
  WriteFill  : 0..WRITE_COUNT;

  -- Line at the head of the global path, waiting for the tracker
  HeadLine : record
    valid    : boolean;
    store    : boolean;
    line     : Line;
    data     : Value;
    expected : Value;
  end;

  ReadEntry : record
    valid      : boolean;
    issued     : boolean;
    line       : Line;
    expected   : Value;
    generation : boolean;
  end;

  WriteEntry : record
    line    : Line;
    data    : Value;
    aw_sent : boolean;
    w_sent  : boolean;
  end;

  SubordinateRead : record
    valid      : boolean;
    id         : ReadId;
    line       : Line;
    performed  : boolean;
    data       : Value;
    generation : boolean;
  end;

  SubordinateWrite : record
    has_address : boolean;
    has_data    : boolean;
    line        : Line;
    data        : Value;
    performed   : boolean;
  end;

var
  -- Sequential memory in take order
  reference      : array[Line] of Value;

  -- Line tracker
  head           : HeadLine;
  read_table     : array[ReadId] of ReadEntry;
  write_queue    : array[WriteSlot] of WriteEntry;
  write_fill     : WriteFill;
  aw_outstanding : WriteFill;
  protocol_error : boolean;

  -- Subordinate
  memory         : array[Line] of Value;
  sub_reads      : array[ReadId] of SubordinateRead;
  sub_writes     : array[WriteSlot] of SubordinateWrite;
  sub_aw_fill    : WriteFill;
  sub_w_fill     : WriteFill;

-- -----------------------------------------------------------------------------
-- Hazard checks
-- -----------------------------------------------------------------------------
-- A read line waits while the write queue holds its line
function ReadAfterWrite(line : Line) : boolean;
begin
  for slot : WriteSlot do
    if slot < write_fill & write_queue[slot].line = line then
      return true;
    end;
  end;
  return false;
end;

-- A write line waits while the read table holds its line
function WriteAfterRead(line : Line) : boolean;
begin
  for id : ReadId do
    if read_table[id].valid & read_table[id].line = line then
      return true;
    end;
  end;
  return false;
end;

function ReadTableFull() : boolean;
begin
  for id : ReadId do
    if !read_table[id].valid then
      return false;
    end;
  end;
  return true;
end;

-- -----------------------------------------------------------------------------
-- Response intake
-- -----------------------------------------------------------------------------
function RMatches(id : ReadId) : boolean;
begin
  return read_table[id].valid & read_table[id].issued;
end;

procedure TakeR(id : ReadId; data : Value; var taken : boolean);
begin
  taken := RMatches(id);
  if taken then
    assert data = read_table[id].expected "load returned a value other than the last store taken before it";
    read_table[id].valid := false;
    read_table[id].issued := false;
    undefine read_table[id].line;
    undefine read_table[id].expected;
  else
    protocol_error := true;
  end;
end;

procedure TakeB(var taken : boolean);
begin
  taken := aw_outstanding > 0;
  if taken then
    assert write_fill > 0 & write_queue[0].aw_sent "B popped a write whose AW has not transferred";
    for slot : WriteSlot do
      if slot + 1 < write_fill then
        write_queue[slot] := write_queue[slot + 1];
      end;
    end;
    undefine write_queue[write_fill - 1];
    write_fill := write_fill - 1;
    aw_outstanding := aw_outstanding - 1;
  else
    protocol_error := true;
  end;
end;

-- -----------------------------------------------------------------------------
-- Subordinate helpers
-- -----------------------------------------------------------------------------
function SubordinateHoldsId(id : ReadId) : boolean;
begin
  for slot : ReadId do
    if sub_reads[slot].valid & sub_reads[slot].id = id then
      return true;
    end;
  end;
  return false;
end;

procedure ClearSubordinateRead(slot : ReadId);
begin
  sub_reads[slot].valid := false;
  undefine sub_reads[slot].id;
  undefine sub_reads[slot].line;
  undefine sub_reads[slot].performed;
  undefine sub_reads[slot].data;
  undefine sub_reads[slot].generation;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  for line : Line do
    reference[line] := 0;
    memory[line] := 0;
  end;

  head.valid := false;
  head.store := false;
  undefine head.line;
  undefine head.data;
  undefine head.expected;

  for id : ReadId do
    read_table[id].valid := false;
    read_table[id].issued := false;
    undefine read_table[id].line;
    undefine read_table[id].expected;
    read_table[id].generation := false;
    ClearSubordinateRead(id);
  end;

  undefine write_queue;
  write_fill := 0;
  aw_outstanding := 0;
  protocol_error := false;

  undefine sub_writes;
  sub_aw_fill := 0;
  sub_w_fill := 0;
end;

-- -----------------------------------------------------------------------------
-- Core: requests in take order
-- -----------------------------------------------------------------------------
ruleset line : Line do
  rule "take load"
    !head.valid
  ==>
  begin
    head.valid := true;
    head.store := false;
    head.line := line;
    head.expected := reference[line];
  end;
end;

ruleset line : Line; data : Value do
  rule "take store"
    !head.valid
  ==>
  begin
    head.valid := true;
    head.store := true;
    head.line := line;
    head.data := data;
    reference[line] := data;
  end;
end;

-- -----------------------------------------------------------------------------
-- Line tracker: hazard check and table write
-- -----------------------------------------------------------------------------
rule "read line enters the table"
  head.valid & !head.store & !ReadAfterWrite(head.line) & !ReadTableFull()
==>
var
  entry : ReadId;
  found : boolean;
begin
  found := false;
  for id : ReadId do
    if !found & !read_table[id].valid then
      entry := id;
      found := true;
    end;
  end;

  read_table[entry].valid := true;
  read_table[entry].issued := false;
  read_table[entry].line := head.line;
  read_table[entry].expected := head.expected;
  read_table[entry].generation := !read_table[entry].generation;

  head.valid := false;
  undefine head.line;
  undefine head.expected;
end;

rule "write line enters the queue"
  head.valid & head.store & !WriteAfterRead(head.line) & write_fill < WRITE_COUNT
==>
begin
  write_queue[write_fill].line := head.line;
  write_queue[write_fill].data := head.data;
  write_queue[write_fill].aw_sent := false;
  write_queue[write_fill].w_sent := false;
  write_fill := write_fill + 1;

  head.valid := false;
  head.store := false;
  undefine head.line;
  undefine head.data;
end;

-- -----------------------------------------------------------------------------
-- AXI manager: address and data issue
-- -----------------------------------------------------------------------------
ruleset id : ReadId do
  rule "AR"
    read_table[id].valid & !read_table[id].issued
  ==>
  var
    free_slot : ReadId;
    found     : boolean;
  begin
    assert !SubordinateHoldsId(id) "read ID held by two reads at once";
    found := false;
    for slot : ReadId do
      if !found & !sub_reads[slot].valid then
        free_slot := slot;
        found := true;
      end;
    end;
    assert found "more reads outstanding than read IDs";

    read_table[id].issued := true;
    sub_reads[free_slot].valid := true;
    sub_reads[free_slot].id := id;
    sub_reads[free_slot].line := read_table[id].line;
    sub_reads[free_slot].performed := false;
    sub_reads[free_slot].generation := read_table[id].generation;
  end;
end;

ruleset slot : WriteSlot do
  rule "AW"
    slot < write_fill & !write_queue[slot].aw_sent & (slot = 0 | write_queue[slot - 1].aw_sent)
  ==>
  begin
    assert sub_aw_fill < WRITE_COUNT "more writes outstanding than write queue entries";
    write_queue[slot].aw_sent := true;
    aw_outstanding := aw_outstanding + 1;
    sub_writes[sub_aw_fill].has_address := true;
    sub_writes[sub_aw_fill].line := write_queue[slot].line;
    if sub_aw_fill >= sub_w_fill then
      sub_writes[sub_aw_fill].has_data := false;
      sub_writes[sub_aw_fill].performed := false;
    end;
    sub_aw_fill := sub_aw_fill + 1;
  end;

  rule "W"
    slot < write_fill & !write_queue[slot].w_sent & (slot = 0 | write_queue[slot - 1].w_sent)
  ==>
  begin
    assert sub_w_fill < WRITE_COUNT "more write data outstanding than write queue entries";
    write_queue[slot].w_sent := true;
    sub_writes[sub_w_fill].has_data := true;
    sub_writes[sub_w_fill].data := write_queue[slot].data;
    if sub_w_fill >= sub_aw_fill then
      sub_writes[sub_w_fill].has_address := false;
      sub_writes[sub_w_fill].performed := false;
    end;
    sub_w_fill := sub_w_fill + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Subordinate: access at any point before the response
-- -----------------------------------------------------------------------------
ruleset slot : ReadId do
  rule "subordinate performs read"
    sub_reads[slot].valid & !sub_reads[slot].performed
  ==>
  begin
    sub_reads[slot].performed := true;
    sub_reads[slot].data := memory[sub_reads[slot].line];
  end;

  rule "R"
    sub_reads[slot].valid & sub_reads[slot].performed
  ==>
  var
    id    : ReadId;
    taken : boolean;
  begin
    id := sub_reads[slot].id;
    assert read_table[id].valid
         & read_table[id].line = sub_reads[slot].line
         & read_table[id].generation = sub_reads[slot].generation
      "R matched a read other than the one that owns its ID";
    TakeR(id, sub_reads[slot].data, taken);
    assert taken "R for an issued read was dropped";
    ClearSubordinateRead(slot);
  end;
end;

-- Writes share one ID, so they are performed in order
ruleset slot : WriteSlot do
  rule "subordinate performs write"
    slot < sub_aw_fill & slot < sub_w_fill & !sub_writes[slot].performed
    & (slot = 0 | sub_writes[slot - 1].performed)
  ==>
  begin
    sub_writes[slot].performed := true;
    memory[sub_writes[slot].line] := sub_writes[slot].data;
  end;
end;

rule "B"
  sub_aw_fill > 0 & sub_w_fill > 0 & sub_writes[0].performed
==>
var
  taken : boolean;
begin
  TakeB(taken);
  assert taken "B for an outstanding write was dropped";
  for slot : WriteSlot do
    if slot + 1 < WRITE_COUNT then
      sub_writes[slot] := sub_writes[slot + 1];
    end;
  end;
  undefine sub_writes[WRITE_COUNT - 1];
  sub_aw_fill := sub_aw_fill - 1;
  sub_w_fill := sub_w_fill - 1;
end;

-- -----------------------------------------------------------------------------
-- Environment faults: stray responses
-- -----------------------------------------------------------------------------
ruleset id : ReadId; data : Value do
  rule "stray R"
    !SubordinateHoldsId(id)
  ==>
  var
    taken : boolean;
  begin
    TakeR(id, data, taken);
    assert !taken "stray R was taken as load data";
    assert protocol_error "stray R was not flagged";
  end;
end;

rule "stray B"
  sub_aw_fill = 0
==>
var
  taken : boolean;
begin
  TakeB(taken);
  assert !taken "stray B retired a write";
  assert protocol_error "stray B was not flagged";
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "issued reads are held by the subordinate"
  forall id : ReadId do
    (read_table[id].valid & read_table[id].issued) = SubordinateHoldsId(id)
  end;

invariant "AW count matches the subordinate"
  aw_outstanding = sub_aw_fill;

liveness "outstanding work can always drain"
  !head.valid & write_fill = 0 & sub_aw_fill = 0 & sub_w_fill = 0
  & forall id : ReadId do !read_table[id].valid & !sub_reads[id].valid end;
