-- =============================================================================
-- lsu_cycle.m
-- Cycle model of the global path and load assembly
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  LANE_COUNT      : 2;
  TAG_COUNT       : 2;
  LINE_COUNT      : 2;
  VALUE_COUNT     : 2;
  READ_COUNT      : 2;
  WRITE_COUNT     : 1;
  PART_DEPTH      : 1;

  -- Lane contents beyond the data values
  SHARED_DATA     : VALUE_COUNT;
  STALE_DATA      : VALUE_COUNT + 1;

  -- Load lane kinds: off, shared, then one per line
  LANE_OFF        : 0;
  LANE_SHARED     : 1;
  LANE_GLOBAL     : 2;
  LANE_KIND_COUNT : 2 + LINE_COUNT;

type
  Lane      : 0..LANE_COUNT - 1;
  Tag       : scalarset(TAG_COUNT);
  Line      : 0..LINE_COUNT - 1;
  Value     : 0..VALUE_COUNT - 1;
  LaneData  : 0..VALUE_COUNT + 1;
  LaneKind  : 0..LANE_KIND_COUNT - 1;
  ReadId    : 0..READ_COUNT - 1;
  WriteSlot : 0..WRITE_COUNT - 1;
  WriteFill : 0..WRITE_COUNT;
  PartSlot  : 0..PART_DEPTH - 1;
  PartFill  : 0..PART_DEPTH;
  QueueSlot : 0..TAG_COUNT - 1;
  QueueFill : 0..TAG_COUNT;
  LineCount : 0..LANE_COUNT;

  TagState    : enum { TAG_FREE, TAG_OPEN, TAG_QUEUED };
  RequestKind : enum { REQUEST_NONE, REQUEST_LOAD, REQUEST_STORE };
  Phase       : enum { PHASE_INPUTS, PHASE_RESPONSES, PHASE_CLOCK };

  LaneMask  : array[Lane] of boolean;

  -- Global part of an instruction in the part queue
  GlobalPart : record
    store   : boolean;
    tag     : Tag;
    pending : LaneMask;
    line    : array[Lane] of Line;
    data    : Value;
  end;

  LineRegister : record
    valid : boolean;
    store : boolean;
    tag   : Tag;
    line  : Line;
    lanes : LaneMask;
    data  : Value;
    last  : boolean;
  end;

  ReadEntry : record
    valid  : boolean;
    issued : boolean;
    line   : Line;
    tag    : Tag;
    lanes  : LaneMask;
  end;

  ReadAddress : record
    valid : boolean;
    id    : ReadId;
    line  : Line;
  end;

  -- AW and W registers, loaded together and taken together
  WriteRequest : record
    valid : boolean;
    line  : Line;
    data  : Value;
  end;

  RIntake : record
    valid      : boolean;
    id         : ReadId;
    data       : Value;
    error_flag : boolean;
    ghost_tag  : Tag;
  end;

  AssemblyEntry : record
    state       : TagState;
    count       : LineCount;
    last_issued : boolean;
    shared_done : boolean;
    error_flag  : boolean;
    lanes       : array[Lane] of LaneData;
  end;

  -- Shared path of one load, reduced to the lanes it still has to write
  SharedPart : record
    pending : boolean;
    lanes   : LaneMask;
  end;

  -- Expected outcome of one load, from the memory in take order
  GhostLoad : record
    active     : LaneMask;
    expected   : array[Lane] of LaneData;
    lines_left : LineCount;
    error_flag : boolean;
  end;

  SubordinateRead : record
    valid : boolean;
    line  : Line;
    tag   : Tag;
  end;

  SubordinateWrite : record
    line : Line;
    data : Value;
  end;

  Inputs : record
    ar_ready    : boolean;
    write_ready : boolean;
    shared      : boolean;
    shared_tag  : Tag;
    load_tag    : Tag;
    rsp_ready   : boolean;
    r_valid     : boolean;
    r_id        : ReadId;
    r_error     : boolean;
    b_valid     : boolean;
  end;

var
  phase           : Phase;
  inputs          : Inputs;

  -- Global path
  parts           : array[PartSlot] of GlobalPart;
  part_fill       : PartFill;
  line_reg        : LineRegister;
  read_table      : array[ReadId] of ReadEntry;
  write_queue     : array[WriteSlot] of Line;
  write_fill      : WriteFill;
  ar_reg          : ReadAddress;
  write_reg       : WriteRequest;
  aw_outstanding  : WriteFill;
  r_intake        : RIntake;
  b_intake        : boolean;

  -- Load assembly
  assembly        : array[Tag] of AssemblyEntry;
  completions     : array[QueueSlot] of Tag;
  completion_fill : QueueFill;

  -- Shared path
  shared_parts    : array[Tag] of SharedPart;

  -- Subordinate
  memory          : array[Line] of Value;
  sub_reads       : array[ReadId] of SubordinateRead;
  sub_writes      : array[WriteSlot] of SubordinateWrite;
  sub_write_fill  : WriteFill;

  -- Reference
  reference       : array[Line] of Value;
  ghost           : array[Tag] of GhostLoad;

-- -----------------------------------------------------------------------------
-- Helpers
-- -----------------------------------------------------------------------------
-- Only line 0 carries changing data. The design never looks at data, so an
-- ordering fault on another line shows on this one with the lines swapped.
function StoreData(line : Line) : Value;
begin
  if line = 0 then
    return (reference[line] + 1) % VALUE_COUNT;
  end;
  return reference[line];
end;

procedure ClearLineRegister();
begin
  line_reg.valid := false;
  undefine line_reg.store;
  undefine line_reg.tag;
  undefine line_reg.line;
  undefine line_reg.lanes;
  undefine line_reg.data;
  undefine line_reg.last;
end;

procedure ClearReadEntry(id : ReadId);
begin
  read_table[id].valid := false;
  read_table[id].issued := false;
  undefine read_table[id].line;
  undefine read_table[id].tag;
  undefine read_table[id].lanes;
end;

procedure ClearSubordinateRead(id : ReadId);
begin
  sub_reads[id].valid := false;
  undefine sub_reads[id].line;
  undefine sub_reads[id].tag;
end;

procedure ClearRIntake();
begin
  r_intake.valid := false;
  undefine r_intake.id;
  undefine r_intake.data;
  undefine r_intake.error_flag;
  undefine r_intake.ghost_tag;
end;

procedure ClearAssembly(tag : Tag);
begin
  assembly[tag].state := TAG_FREE;
  undefine assembly[tag].count;
  undefine assembly[tag].last_issued;
  undefine assembly[tag].shared_done;
  undefine assembly[tag].error_flag;
  undefine assembly[tag].lanes;
  undefine ghost[tag];
  shared_parts[tag].pending := false;
  undefine shared_parts[tag].lanes;
end;

procedure Push(tag : Tag);
begin
  assert assembly[tag].state = TAG_OPEN "tag pushed twice";
  assert ghost[tag].lines_left = 0 "tag pushed before all its lines were done";
  assert !shared_parts[tag].pending "tag pushed before its shared part was done";
  assert completion_fill < TAG_COUNT "completion queue overflow";
  completions[completion_fill] := tag;
  completion_fill := completion_fill + 1;
  assembly[tag].state := TAG_QUEUED;
end;

-- -----------------------------------------------------------------------------
-- Response intake
-- -----------------------------------------------------------------------------
-- An R is taken only for an issued entry, and a B only while an AW is
-- unanswered. The issued bit clears when the R is taken, a cycle before the
-- entry is freed.
function RMatches(id : ReadId) : boolean;
begin
  return read_table[id].valid & read_table[id].issued;
end;

function BMatches() : boolean;
begin
  return aw_outstanding > 0;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  phase := PHASE_INPUTS;
  undefine inputs;

  undefine parts;
  part_fill := 0;
  ClearLineRegister();
  for id : ReadId do
    ClearReadEntry(id);
    ClearSubordinateRead(id);
  end;
  undefine write_queue;
  write_fill := 0;
  ar_reg.valid := false;
  undefine ar_reg.id;
  undefine ar_reg.line;
  write_reg.valid := false;
  undefine write_reg.line;
  undefine write_reg.data;
  aw_outstanding := 0;
  ClearRIntake();
  b_intake := false;

  for t : Tag do
    ClearAssembly(t);
  end;
  undefine completions;
  completion_fill := 0;

  for line : Line do
    memory[line] := 0;
    reference[line] := 0;
  end;
  undefine sub_writes;
  sub_write_fill := 0;
end;

-- -----------------------------------------------------------------------------
-- Cycle inputs other than the core request and the responses
-- -----------------------------------------------------------------------------
procedure SetInputs(ar, write, rsp : boolean);
begin
  inputs.ar_ready := ar;
  inputs.write_ready := write;
  inputs.rsp_ready := rsp;
  phase := PHASE_RESPONSES;
end;

function ReadyAllowed(ar, write, rsp : boolean) : boolean;
begin
  return (!ar | ar_reg.valid) & (!write | write_reg.valid) & (!rsp | completion_fill > 0);
end;

ruleset ar : boolean; write : boolean; rsp : boolean do
  rule "ready"
    phase = PHASE_INPUTS & ReadyAllowed(ar, write, rsp)
  ==>
  begin
    inputs.shared := false;
    SetInputs(ar, write, rsp);
  end;
end;

ruleset ar : boolean; write : boolean; rsp : boolean; tag : Tag do
  rule "ready and shared part done"
    phase = PHASE_INPUTS & ReadyAllowed(ar, write, rsp) & shared_parts[tag].pending
  ==>
  begin
    inputs.shared := true;
    inputs.shared_tag := tag;
    SetInputs(ar, write, rsp);
  end;
end;

-- -----------------------------------------------------------------------------
-- R and B inputs
-- -----------------------------------------------------------------------------
procedure SetResponses(r_valid : boolean; id : ReadId; r_error : boolean; b_valid : boolean);
begin
  inputs.r_valid := r_valid;
  inputs.r_id := id;
  inputs.r_error := r_error;
  inputs.b_valid := b_valid;
  phase := PHASE_CLOCK;
end;

ruleset b_valid : boolean do
  rule "no R"
    phase = PHASE_RESPONSES & (!b_valid | sub_write_fill > 0)
  ==>
  begin
    SetResponses(false, 0, false, b_valid);
  end;
end;

ruleset id : ReadId; r_error : boolean; b_valid : boolean do
  rule "R"
    phase = PHASE_RESPONSES & sub_reads[id].valid & (!b_valid | sub_write_fill > 0)
  ==>
  begin
    SetResponses(true, id, r_error, b_valid);
  end;
end;

-- -----------------------------------------------------------------------------
-- Clock edge
-- -----------------------------------------------------------------------------
procedure Clock(request : RequestKind; kind0, kind1 : LaneKind);
var
  -- Registered state
  now_parts       : array[PartSlot] of GlobalPart;
  now_part_fill   : PartFill;
  now_line_reg    : LineRegister;
  now_read_table  : array[ReadId] of ReadEntry;
  now_write_queue : array[WriteSlot] of Line;
  now_write_fill  : WriteFill;
  now_ar_reg      : ReadAddress;
  now_write_reg   : WriteRequest;
  now_r_intake    : RIntake;
  now_b_intake    : boolean;
  now_assembly    : array[Tag] of AssemblyEntry;
  now_queue       : array[QueueSlot] of Tag;
  now_queue_fill  : QueueFill;

  -- Per-cycle signals
  shared_hit      : array[Tag] of boolean;
  r_hit           : array[Tag] of boolean;
  open_hit        : array[Tag] of boolean;
  complete        : array[Tag] of boolean;
  count_delta     : array[Tag] of -1..1;
  r_written       : LaneMask;
  r_id            : ReadId;
  found           : boolean;
  entry           : ReadId;
  advance         : boolean;
  channel_free    : boolean;
  hazard          : boolean;
  tag             : Tag;
  head            : GlobalPart;
  first           : Lane;
  served          : LaneMask;
  last            : boolean;
  kinds           : array[Lane] of LaneKind;
  new_part        : GlobalPart;
  has_global      : boolean;
  has_shared      : boolean;
  lines_seen      : array[Line] of boolean;
  line_total      : LineCount;
begin
  now_parts := parts;
  now_part_fill := part_fill;
  now_line_reg := line_reg;
  now_read_table := read_table;
  now_write_queue := write_queue;
  now_write_fill := write_fill;
  now_ar_reg := ar_reg;
  now_write_reg := write_reg;
  now_r_intake := r_intake;
  now_b_intake := b_intake;
  now_assembly := assembly;
  now_queue := completions;
  now_queue_fill := completion_fill;

  for t : Tag do
    shared_hit[t] := false;
    r_hit[t] := false;
    open_hit[t] := false;
    count_delta[t] := 0;
  end;

  -- Response port
  if inputs.rsp_ready then
    tag := now_queue[0];
    assert now_assembly[tag].state = TAG_QUEUED "response for a tag that is not complete";
    assert now_assembly[tag].error_flag = ghost[tag].error_flag "response error flag differs from its lines";
    if !ghost[tag].error_flag then
      for lane : Lane do
        if ghost[tag].active[lane] then
          assert now_assembly[tag].lanes[lane] = ghost[tag].expected[lane] "response lane data differs from memory in take order";
        end;
      end;
    end;
    for q : QueueSlot do
      if q + 1 < now_queue_fill then
        completions[q] := now_queue[q + 1];
      end;
    end;
    undefine completions[now_queue_fill - 1];
    completion_fill := now_queue_fill - 1;
    ClearAssembly(tag);
  end;

  -- R channel: the subordinate reads its memory when it answers. Intake
  -- looks at registered state, so this comes before any table update.
  if inputs.r_valid then
    r_id := inputs.r_id;
    assert RMatches(r_id) "R for an issued read was dropped";
    assert now_read_table[r_id].line = sub_reads[r_id].line
         & now_read_table[r_id].tag = sub_reads[r_id].tag
      "R matched a read other than the one that owns its ID";
    read_table[r_id].issued := false;
    r_intake.valid := true;
    r_intake.id := r_id;
    r_intake.data := memory[sub_reads[r_id].line];
    r_intake.error_flag := inputs.r_error;
    r_intake.ghost_tag := sub_reads[r_id].tag;
    if inputs.r_error then
      ghost[sub_reads[r_id].tag].error_flag := true;
    end;
    ClearSubordinateRead(r_id);
  else
    ClearRIntake();
  end;

  -- B channel: the subordinate writes its memory when it answers
  b_intake := inputs.b_valid;
  if inputs.b_valid then
    assert BMatches() "B for an outstanding write was dropped";
    aw_outstanding := aw_outstanding - 1;
    memory[sub_writes[0].line] := sub_writes[0].data;
    for s : WriteSlot do
      if s + 1 < WRITE_COUNT then
        sub_writes[s] := sub_writes[s + 1];
      end;
    end;
    undefine sub_writes[WRITE_COUNT - 1];
    sub_write_fill := sub_write_fill - 1;
  end;

  -- R application
  for lane : Lane do
    r_written[lane] := false;
  end;
  if now_r_intake.valid then
    r_id := now_r_intake.id;
    assert now_read_table[r_id].valid "R applied to a free read entry";
    tag := now_read_table[r_id].tag;
    assert tag = now_r_intake.ghost_tag "R applied to another load";
    assert now_assembly[tag].state = TAG_OPEN & now_assembly[tag].count > 0 "R for a load with no line outstanding";
    for lane : Lane do
      if now_read_table[r_id].lanes[lane] then
        assembly[tag].lanes[lane] := now_r_intake.data;
        r_written[lane] := true;
      end;
    end;
    if now_r_intake.error_flag then
      assembly[tag].error_flag := true;
    end;
    count_delta[tag] := count_delta[tag] - 1;
    r_hit[tag] := true;
    ghost[tag].lines_left := ghost[tag].lines_left - 1;
    ClearReadEntry(r_id);
  end;

  -- B application
  if now_b_intake then
    assert now_write_fill > 0 "B applied to an empty write queue";
    for s : WriteSlot do
      if s + 1 < now_write_fill then
        write_queue[s] := now_write_queue[s + 1];
      end;
    end;
    undefine write_queue[now_write_fill - 1];
    write_fill := write_fill - 1;
  end;

  -- Shared part completion, one instruction per cycle
  if inputs.shared then
    tag := inputs.shared_tag;
    for lane : Lane do
      if shared_parts[tag].lanes[lane] then
        assert !(r_written[lane] & r_hit[tag]) "shared pass and R wrote one lane";
        assembly[tag].lanes[lane] := SHARED_DATA;
      end;
    end;
    assembly[tag].shared_done := true;
    shared_hit[tag] := true;
    shared_parts[tag].pending := false;
    undefine shared_parts[tag].lanes;
  end;

  -- AXI address and data transfers
  if inputs.ar_ready then
    assert !sub_reads[now_ar_reg.id].valid "read ID held by two reads at once";
    sub_reads[now_ar_reg.id].valid := true;
    sub_reads[now_ar_reg.id].line := now_ar_reg.line;
    sub_reads[now_ar_reg.id].tag := now_read_table[now_ar_reg.id].tag;
    read_table[now_ar_reg.id].issued := true;
    ar_reg.valid := false;
    undefine ar_reg.id;
    undefine ar_reg.line;
  end;

  if inputs.write_ready then
    assert sub_write_fill < WRITE_COUNT "more writes outstanding than write queue entries";
    aw_outstanding := aw_outstanding + 1;
    sub_writes[sub_write_fill].line := now_write_reg.line;
    sub_writes[sub_write_fill].data := now_write_reg.data;
    sub_write_fill := sub_write_fill + 1;
    write_reg.valid := false;
    undefine write_reg.line;
    undefine write_reg.data;
  end;

  -- Line tracker: hazard check and table write
  advance := false;
  if now_line_reg.valid then
    hazard := false;
    if now_line_reg.store then
      for id : ReadId do
        if now_read_table[id].valid & now_read_table[id].line = now_line_reg.line then
          hazard := true;
        end;
      end;
      channel_free := !now_write_reg.valid | inputs.write_ready;
      advance := !hazard & now_write_fill < WRITE_COUNT & channel_free;
    else
      for s : WriteSlot do
        if s < now_write_fill & now_write_queue[s] = now_line_reg.line then
          hazard := true;
        end;
      end;
      found := false;
      for id : ReadId do
        if !found & !now_read_table[id].valid then
          entry := id;
          found := true;
        end;
      end;
      channel_free := !now_ar_reg.valid | inputs.ar_ready;
      advance := !hazard & found & channel_free;
    end;
  end;

  if advance then
    if now_line_reg.store then
      write_queue[write_fill] := now_line_reg.line;
      write_fill := write_fill + 1;
      write_reg.valid := true;
      write_reg.line := now_line_reg.line;
      write_reg.data := now_line_reg.data;
    else
      read_table[entry].valid := true;
      read_table[entry].issued := false;
      read_table[entry].line := now_line_reg.line;
      read_table[entry].tag := now_line_reg.tag;
      read_table[entry].lanes := now_line_reg.lanes;
      ar_reg.valid := true;
      ar_reg.id := entry;
      ar_reg.line := now_line_reg.line;
      tag := now_line_reg.tag;
      count_delta[tag] := count_delta[tag] + 1;
      if now_line_reg.last then
        assembly[tag].last_issued := true;
      end;
    end;
  end;

  -- Coalescer: next line of the part queue head
  if !now_line_reg.valid | advance then
    ClearLineRegister();
    if now_part_fill > 0 then
      head := now_parts[0];
      found := false;
      for lane : Lane do
        if !found & head.pending[lane] then
          first := lane;
          found := true;
        end;
      end;
      assert found "part without a pending lane";

      last := true;
      for lane : Lane do
        served[lane] := head.pending[lane] & head.line[lane] = head.line[first];
        if head.pending[lane] & !served[lane] then
          last := false;
        end;
      end;

      line_reg.valid := true;
      line_reg.store := head.store;
      line_reg.line := head.line[first];
      line_reg.last := last;
      if head.store then
        line_reg.data := head.data;
      else
        line_reg.tag := head.tag;
        line_reg.lanes := served;
      end;

      if last then
        for s : PartSlot do
          if s + 1 < now_part_fill then
            parts[s] := now_parts[s + 1];
          end;
        end;
        undefine parts[now_part_fill - 1];
        part_fill := now_part_fill - 1;
      else
        for lane : Lane do
          if served[lane] then
            parts[0].pending[lane] := false;
            undefine parts[0].line[lane];
          end;
        end;
      end;
    end;
  end;

  -- Request leaves the request stage
  kinds[0] := kind0;
  kinds[1] := kind1;
  has_global := false;
  has_shared := false;
  for lane : Lane do
    if kinds[lane] >= LANE_GLOBAL then has_global := true; end;
    if kinds[lane] = LANE_SHARED then has_shared := true; end;
  end;

  if request != REQUEST_NONE & has_global then
    undefine new_part;
    new_part.store := request = REQUEST_STORE;
    for lane : Lane do
      new_part.pending[lane] := kinds[lane] >= LANE_GLOBAL;
      if kinds[lane] >= LANE_GLOBAL then
        new_part.line[lane] := kinds[lane] - LANE_GLOBAL;
      end;
    end;
    if request = REQUEST_STORE then
      new_part.data := StoreData(kinds[0] - LANE_GLOBAL);
      reference[kinds[0] - LANE_GLOBAL] := new_part.data;
    else
      new_part.tag := inputs.load_tag;
    end;
    parts[part_fill] := new_part;
    part_fill := part_fill + 1;
  end;

  if request = REQUEST_LOAD then
    tag := inputs.load_tag;
    assembly[tag].state := TAG_OPEN;
    assembly[tag].count := 0;
    assembly[tag].last_issued := !has_global;
    assembly[tag].shared_done := !has_shared;
    assembly[tag].error_flag := false;
    undefine assembly[tag].lanes;
    for lane : Lane do
      if kinds[lane] != LANE_OFF then
        assembly[tag].lanes[lane] := STALE_DATA;
      end;
    end;
    open_hit[tag] := true;

    shared_parts[tag].pending := has_shared;
    if has_shared then
      for lane : Lane do
        shared_parts[tag].lanes[lane] := kinds[lane] = LANE_SHARED;
      end;
    end;

    for line : Line do
      lines_seen[line] := false;
    end;
    line_total := 0;
    for lane : Lane do
      ghost[tag].active[lane] := kinds[lane] != LANE_OFF;
      if kinds[lane] = LANE_SHARED then
        ghost[tag].expected[lane] := SHARED_DATA;
      elsif kinds[lane] >= LANE_GLOBAL then
        ghost[tag].expected[lane] := reference[kinds[lane] - LANE_GLOBAL];
        if !lines_seen[kinds[lane] - LANE_GLOBAL] then
          lines_seen[kinds[lane] - LANE_GLOBAL] := true;
          line_total := line_total + 1;
        end;
      end;
    end;
    ghost[tag].lines_left := line_total;
    ghost[tag].error_flag := false;
  end;

  -- Line counts
  for t : Tag do
    if count_delta[t] != 0 then
      assembly[t].count := assembly[t].count + count_delta[t];
    end;
  end;

  -- Completion check from the combined next state
  for t : Tag do
    complete[t] := assembly[t].state = TAG_OPEN & assembly[t].count = 0 & assembly[t].last_issued & assembly[t].shared_done;
  end;

  -- Same-cycle completions are queued by cause: R, shared pass, open. Each
  -- cause completes at most one tag per cycle.
  for t : Tag do
    if complete[t] & r_hit[t] then Push(t); complete[t] := false; end;
  end;
  for t : Tag do
    if complete[t] & shared_hit[t] then Push(t); complete[t] := false; end;
  end;
  for t : Tag do
    if complete[t] & open_hit[t] then Push(t); end;
  end;

  undefine inputs;
  phase := PHASE_INPUTS;
end;

rule "clock"
  phase = PHASE_CLOCK
==>
begin
  Clock(REQUEST_NONE, LANE_OFF, LANE_OFF);
end;

-- Stores go to line 0 only: with the lines swapped, a store to line 1 behaves
-- as one to line 0
rule "clock with store"
  phase = PHASE_CLOCK & part_fill < PART_DEPTH
==>
begin
  Clock(REQUEST_STORE, LANE_GLOBAL, LANE_OFF);
end;

-- The assembly treats lanes alike, and the coalescer only adds which line goes
-- first, so lane orders that differ in nothing else are tried once. Two shared
-- lanes and two lanes in line 1 add nothing to one shared lane and one lane in
-- line 0.
function LoadShape(kind0, kind1 : LaneKind) : boolean;
begin
  if kind0 >= LANE_GLOBAL & kind1 >= LANE_GLOBAL then
    return kind0 != kind1 | kind0 = LANE_GLOBAL;
  end;
  return kind0 <= kind1 & !(kind0 = LANE_SHARED & kind1 = LANE_SHARED);
end;

ruleset tag : Tag; kind0 : LaneKind; kind1 : LaneKind do
  rule "clock with load"
    phase = PHASE_CLOCK & LoadShape(kind0, kind1) & assembly[tag].state = TAG_FREE
    & (part_fill < PART_DEPTH | (kind0 < LANE_GLOBAL & kind1 < LANE_GLOBAL))
  ==>
  begin
    inputs.load_tag := tag;
    Clock(REQUEST_LOAD, kind0, kind1);
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
-- A stray R or B is one whose ID or write the subordinate does not hold. The
-- intake decides from registered state alone, so checking every state covers
-- a stray response in any cycle.
invariant "stray R would be taken"
  forall id : ReadId do
    !sub_reads[id].valid -> !RMatches(id)
  end;

invariant "stray B would be taken"
  sub_write_fill = 0 -> !BMatches();

invariant "complete load left out of the completion queue"
  phase != PHASE_INPUTS |
  forall t : Tag do
    !(assembly[t].state = TAG_OPEN & assembly[t].count = 0
      & assembly[t].last_issued & assembly[t].shared_done)
  end;

-- Reads and writes to one line never overlap at the subordinate, so the point
-- at which it performs each access cannot change any load's data
invariant "read and write to one line outstanding together"
  forall id : ReadId do
    forall s : WriteSlot do
      !(sub_reads[id].valid & s < sub_write_fill & sub_writes[s].line = sub_reads[id].line)
    end
  end;

cover "clock cycle boundary" phase = PHASE_INPUTS;

liveness "outstanding work can always drain"
  phase = PHASE_INPUTS & part_fill = 0 & !line_reg.valid & write_fill = 0
  & !ar_reg.valid & !write_reg.valid & !r_intake.valid & !b_intake
  & sub_write_fill = 0 & completion_fill = 0
  & forall id : ReadId do !read_table[id].valid & !sub_reads[id].valid end
  & forall t : Tag do assembly[t].state = TAG_FREE end;
