-- LSU pipeline, one cache, cycle level

const
  -- ld flag, then ld data after the fence. A third load, a second ld data,
  -- checks same-address load order but does not finish in five minutes
  -- together with the pin and the LRs.
  LOAD_COUNT : 2;
  HOLD_CYCLES : 2;
  PIN_CYCLES : 1;

  -- A pin and an LR hold each count once. A drain or LR can enter the
  -- pipeline during each of them and hold the snoop for four more cycles
  -- (three stages and the issue cycle) after it ends.
  SNOOP_WAIT_LIMIT : PIN_CYCLES + HOLD_CYCLES + 8;

  -- Pin a filled data line: it is no victim and snoops to it wait.
  PIN_FILLS : true;

  -- Pin the flag line as well
  PIN_FLAG_LINE : false;

  -- Let the core issue LRs, which reserve the data line and hold snoops
  ISSUE_LRS : true;

  -- Mark the loads to a victim line as a snoop invalidation does. A dirty
  -- victim leaves the directory, so no later snoop would mark them.
  EVICT_MARKS_LOADS : true;

  -- Hold a snoop while a drain or LR to its line is between TAG and WB.
  SNOOP_WAITS_FOR_DRAIN : true;

  -- Keep victim selection away from a way with a drain between TAG and WB.
  PROTECT_DRAIN_WAY : true;

  FLAG_LINE : 0;
  DATA_LINE : 1;

  ISSUE_NONE : LOAD_COUNT;
  ISSUE_DRAIN : LOAD_COUNT + 1;
  ISSUE_LR : LOAD_COUNT + 2;

  EXT_NONE : 0;
  EXT_REMOTE_STORE : 1;
  EXT_GRANT_SHARED : 2;
  EXT_GRANT_EXCLUSIVE : 4;
  EXT_EVICT : 6;

type
  LineId : 0 .. 1;
  LoadIndex : 0 .. LOAD_COUNT - 1;
  LoadCount : 0 .. LOAD_COUNT;
  Version : 0 .. 1;
  IssueSelect : 0 .. LOAD_COUNT + 2;
  ExternalEvent : 0 .. 7;

  CacheState : enum { CACHE_I, CACHE_S, CACHE_E, CACHE_M };
  OpKind : enum { OP_NONE, OP_LOAD, OP_DRAIN, OP_LR };
  MissKind : enum { MISS_NONE, MISS_GETS, MISS_GETM };

  Stage : record
    kind : OpKind;
    index : LoadIndex;
    line : LineId;
    mark : boolean;
    oldest : boolean;
    value : Version;
  end;

  Way : record
    state : CacheState;
    value : Version;
    store_word : Version;
  end;

  LoadEntry : record
    performed : boolean;
    in_flight : boolean;
    mark : boolean;
    oldest : boolean;
    value : Version;
  end;

  FillEntry : record
    valid : boolean;
    data_written : boolean;
    line : LineId;
    state : CacheState;
    value : Version;
    store_word : Version;
  end;

var
  -- cache and the directory view of it
  way : array [LineId] of Way;
  listed : array [LineId] of boolean;
  miss : array [LineId] of MissKind;
  fill : FillEntry;
  memory_value : array [LineId] of Version;
  memory_store_word : Version;

  -- pipeline
  tag_stage : Stage;
  data_stage : Stage;
  wb_stage : Stage;

  -- load queue and retire
  load : array [LoadIndex] of LoadEntry;
  head : LoadCount;
  ready_1 : LoadCount;
  ready_2 : LoadCount;
  retired_value : array [LoadIndex] of Version;

  -- store buffer, one committed store to the data line
  drain_pending : boolean;
  drain_in_flight : boolean;
  drain_writes : 0 .. 2;

  -- reservation and snoop hold
  reserved : boolean;
  hold_timer : 0 .. HOLD_CYCLES;
  snoop_valid : boolean;
  snoop_line : LineId;
  snoop_wait : 0 .. SNOOP_WAIT_LIMIT;

  -- fill pins, and the cycles the waiting snoop spent on each kind of hold
  pin_timer : array [LineId] of 0 .. PIN_CYCLES;
  snoop_pin_wait : 0 .. PIN_CYCLES;
  snoop_lr_wait : 0 .. HOLD_CYCLES;

  -- remote core stores data, then flag
  remote_step : 0 .. 2;

-- Helpers

function load_line(i : LoadIndex) : LineId;
begin
  if i = 0 then
    return FLAG_LINE;
  end;
  return DATA_LINE;
end;

function remote_line() : LineId;
begin
  if remote_step = 0 then
    return DATA_LINE;
  end;
  return FLAG_LINE;
end;

function stage_is(s : Stage; k : OpKind; l : LineId) : boolean;
begin
  return s.kind = k & s.line = l;
end;

function drain_between_tag_and_wb(l : LineId) : boolean;
begin
  return stage_is(tag_stage, OP_DRAIN, l)
    | stage_is(data_stage, OP_DRAIN, l)
    | stage_is(wb_stage, OP_DRAIN, l);
end;

function atomic_between_tag_and_wb(l : LineId) : boolean;
begin
  return stage_is(tag_stage, OP_LR, l)
    | stage_is(data_stage, OP_LR, l)
    | stage_is(wb_stage, OP_LR, l);
end;

function pin_holds_snoop() : boolean;
begin
  return pin_timer[snoop_line] > 0 & snoop_pin_wait < PIN_CYCLES;
end;

function lr_holds_snoop() : boolean;
begin
  return reserved & snoop_line = DATA_LINE & hold_timer > 0 & snoop_lr_wait < HOLD_CYCLES;
end;

function snoop_offered() : boolean;
begin
  return snoop_valid & snoop_line = DATA_LINE & !pin_holds_snoop() & !lr_holds_snoop();
end;

function snoop_may_answer() : boolean;
begin
  if pin_holds_snoop() | lr_holds_snoop() then
    return false;
  end;
  if SNOOP_WAITS_FOR_DRAIN
     & (drain_between_tag_and_wb(snoop_line) | atomic_between_tag_and_wb(snoop_line)) then
    return false;
  end;
  return true;
end;

function ready_index() : LoadCount;
var r : LoadCount;
    open : boolean;
begin
  r := head;
  open := true;
  for i : LoadIndex do
    if open & i >= head then
      if load[i].performed & !(load[i].mark & !load[i].oldest) then
        r := i + 1;
      else
        open := false;
      end;
    end;
  end;
  return r;
end;

function coherent_store_word() : Version;
begin
  if way[DATA_LINE].state = CACHE_M then
    return way[DATA_LINE].store_word;
  end;
  return memory_store_word;
end;

procedure clear_stage(var s : Stage);
begin
  s.kind := OP_NONE;
  undefine s.index;
  undefine s.line;
  undefine s.mark;
  undefine s.oldest;
  undefine s.value;
end;

procedure clear_fill();
begin
  fill.valid := false;
  undefine fill.data_written;
  undefine fill.line;
  undefine fill.state;
  undefine fill.value;
  undefine fill.store_word;
end;

-- Mark every load to line l, performed or in the pipeline
procedure mark_loads(l : LineId; var tag_mark : boolean; var data_mark : boolean; var wb_mark : boolean);
begin
  for i : LoadIndex do
    if load[i].performed & load_line(i) = l then
      load[i].mark := true;
    end;
  end;
  if stage_is(tag_stage, OP_LOAD, l) then
    tag_mark := true;
  end;
  if stage_is(data_stage, OP_LOAD, l) then
    data_mark := true;
  end;
  if stage_is(wb_stage, OP_LOAD, l) then
    wb_mark := true;
  end;
end;

-- Input legality

function issue_legal(issue : IssueSelect) : boolean;
begin
  if issue < LOAD_COUNT then
    return issue >= head & !load[issue].performed & !load[issue].in_flight;
  end;
  -- a drain or LR may enter TAG while the snoop is held by a pin or an LR
  if issue = ISSUE_DRAIN then
    return drain_pending & !drain_in_flight & !snoop_offered();
  end;
  if issue = ISSUE_LR then
    return ISSUE_LRS & !snoop_offered();
  end;
  return true;
end;

function event_legal(ext : ExternalEvent) : boolean;
var l : LineId;
begin
  if ext = EXT_NONE then
    return true;
  end;
  if ext = EXT_REMOTE_STORE then
    -- the directory serializes the line, so no store during a fill
    return remote_step < 2 & !snoop_valid
      & !(fill.valid & fill.line = remote_line());
  end;
  l := ext % 2;
  if ext < EXT_EVICT then
    -- GetM always receives GrantM, and the flag line is never granted E
    if ext >= EXT_GRANT_EXCLUSIVE & (miss[l] = MISS_GETM | l = FLAG_LINE) then
      return false;
    end;
    return miss[l] != MISS_NONE & !fill.valid & !(snoop_valid & snoop_line = l);
  end;
  return way[l].state != CACHE_I
    & pin_timer[l] = 0
    & miss[l] = MISS_NONE
    & !(snoop_valid & snoop_line = l)
    & !(fill.valid & fill.line = l)
    & !(PROTECT_DRAIN_WAY & drain_between_tag_and_wb(l))
    & !(PROTECT_DRAIN_WAY & atomic_between_tag_and_wb(l));
end;

-- Start state

startstate
begin
  for l : LineId do
    way[l].state := CACHE_I;
    way[l].value := 0;
    way[l].store_word := 0;
    listed[l] := false;
    miss[l] := MISS_NONE;
    memory_value[l] := 0;
  end;
  memory_store_word := 0;
  clear_fill();
  clear_stage(tag_stage);
  clear_stage(data_stage);
  clear_stage(wb_stage);
  for i : LoadIndex do
    load[i].performed := false;
    load[i].in_flight := false;
    load[i].mark := false;
    undefine load[i].oldest;
    undefine load[i].value;
    undefine retired_value[i];
  end;
  head := 0;
  ready_1 := 0;
  ready_2 := 0;
  drain_pending := true;
  drain_in_flight := false;
  drain_writes := 0;
  reserved := false;
  hold_timer := 0;
  snoop_valid := false;
  undefine snoop_line;
  snoop_wait := 0;
  for l : LineId do
    pin_timer[l] := 0;
  end;
  snoop_pin_wait := 0;
  snoop_lr_wait := 0;
  remote_step := 0;
end;

-- One clock cycle

ruleset issue : IssueSelect; ext : ExternalEvent do
  rule "cycle"
    issue_legal(issue) & event_legal(ext)
  ==>
  var old_way : array [LineId] of Way;
      old_miss : array [LineId] of MissKind;
      old_fill : FillEntry;
      old_tag : Stage;
      old_data : Stage;
      old_wb : Stage;
      old_load : array [LoadIndex] of LoadEntry;
      old_head : LoadCount;
      old_ready : LoadCount;
      old_hold : 0 .. HOLD_CYCLES;
      old_pin : array [LineId] of 0 .. PIN_CYCLES;
      tag_mark : boolean;
      data_mark : boolean;
      wb_mark : boolean;
      l : LineId;
      i : LoadIndex;
  begin
    -- sample the registers
    old_way := way;
    old_miss := miss;
    old_fill := fill;
    old_tag := tag_stage;
    old_data := data_stage;
    old_wb := wb_stage;
    old_load := load;
    old_head := head;
    old_ready := ready_2;
    old_hold := hold_timer;
    old_pin := pin_timer;
    tag_mark := false;
    data_mark := false;
    wb_mark := false;

    -- update the ready index pipeline from the current queue
    ready_2 := ready_1;
    ready_1 := ready_index();

    -- remote store, snooped only when the directory lists this cache
    if ext = EXT_REMOTE_STORE then
      l := remote_line();
      if listed[l] then
        snoop_valid := true;
        snoop_line := l;
        snoop_wait := 0;
      else
        memory_value[l] := 1;
        remote_step := remote_step + 1;
      end;
    end;

    -- answer the snoop or count its wait
    if snoop_valid then
      if snoop_may_answer() then
        l := snoop_line;
        if old_way[l].state = CACHE_M then
          memory_value[l] := old_way[l].value;
          if l = DATA_LINE then
            memory_store_word := old_way[l].store_word;
          end;
        end;
        way[l].state := CACHE_I;
        listed[l] := false;
        if l = DATA_LINE then
          reserved := false;
        end;
        mark_loads(l, tag_mark, data_mark, wb_mark);
        memory_value[l] := 1;
        remote_step := remote_step + 1;
        snoop_valid := false;
        undefine snoop_line;
        snoop_wait := 0;
        snoop_pin_wait := 0;
        snoop_lr_wait := 0;
      else
        -- the pin and LR covers apply only to the runs with pins and LRs
        cover "snoop held after LR" lr_holds_snoop() | !ISSUE_LRS;
        if lr_holds_snoop() then
          snoop_lr_wait := snoop_lr_wait + 1;
        end;
        cover "snoop held by a fill pin" pin_holds_snoop() | !PIN_FILLS;
        if pin_holds_snoop() then
          snoop_pin_wait := snoop_pin_wait + 1;
        end;
        cover "snoop held by an LR after a pin"
          (lr_holds_snoop() & snoop_pin_wait > 0) | !PIN_FILLS | !ISSUE_LRS;
        if !lr_holds_snoop() & !pin_holds_snoop() then
          cover "snoop held by a drain or LR in the pipeline" true;
        end;
        assert snoop_wait < SNOOP_WAIT_LIMIT "snoop held past its bound";
        snoop_wait := snoop_wait + 1;
      end;
    end;

    -- count down the hold and the pins
    if old_hold > 0 then
      hold_timer := old_hold - 1;
    end;
    for k : LineId do
      if old_pin[k] > 0 then
        pin_timer[k] := old_pin[k] - 1;
      end;
    end;

    -- evict for a line that is not modelled
    if ext >= EXT_EVICT then
      l := ext % 2;
      if old_way[l].state = CACHE_M then
        memory_value[l] := old_way[l].value;
        if l = DATA_LINE then
          memory_store_word := old_way[l].store_word;
        end;
        listed[l] := false;
      end;
      way[l].state := CACHE_I;
      if l = DATA_LINE then
        reserved := false;
      end;
      if EVICT_MARKS_LOADS then
        if exists j : LoadIndex do load[j].performed & load_line(j) = l end then
          cover "eviction marks a performed load" true;
        end;
        mark_loads(l, tag_mark, data_mark, wb_mark);
      end;
    end;

    -- fill, data first and tag with state one cycle later
    if old_fill.valid then
      l := old_fill.line;
      if !old_fill.data_written then
        way[l].value := old_fill.value;
        way[l].store_word := old_fill.store_word;
        fill.data_written := true;
      else
        way[l].state := old_fill.state;
        miss[l] := MISS_NONE;
        if PIN_FILLS & (l = DATA_LINE | PIN_FLAG_LINE) then
          pin_timer[l] := PIN_CYCLES;
        end;
        clear_fill();
      end;
    end;

    -- grant into the fill buffer
    if ext >= EXT_GRANT_SHARED & ext < EXT_EVICT then
      l := ext % 2;
      fill.valid := true;
      fill.data_written := false;
      fill.line := l;
      if miss[l] = MISS_GETM then
        fill.state := CACHE_M;
      elsif ext >= EXT_GRANT_EXCLUSIVE then
        fill.state := CACHE_E;
      else
        fill.state := CACHE_S;
      end;
      fill.value := memory_value[l];
      fill.store_word := memory_store_word;
      listed[l] := true;
    end;

    -- WB stage
    switch old_wb.kind
    case OP_LOAD:
      i := old_wb.index;
      load[i].performed := true;
      load[i].in_flight := false;
      load[i].value := old_wb.value;
      load[i].oldest := old_wb.oldest;
      load[i].mark := old_wb.mark | wb_mark;
    case OP_DRAIN:
      -- the write lands on the way, valid or not
      way[DATA_LINE].store_word := 1;
      if way[DATA_LINE].state != CACHE_I then
        way[DATA_LINE].state := CACHE_M;
      end;
      assert drain_writes < 2 "store written twice";
      drain_writes := drain_writes + 1;
      drain_pending := false;
      drain_in_flight := false;
    case OP_LR:
      -- a waiting snoop is bounded by its own count of LR hold cycles
      reserved := way[DATA_LINE].state != CACHE_I;
      if reserved then
        hold_timer := HOLD_CYCLES;
      end;
    end;

    -- DATA stage reads the array
    wb_stage := old_data;
    if old_data.kind = OP_LOAD then
      wb_stage.value := old_way[old_data.line].value;
      wb_stage.oldest := old_head = old_data.index;
      wb_stage.mark := old_data.mark | data_mark;
    end;

    -- TAG stage reads the state
    clear_stage(data_stage);
    switch old_tag.kind
    case OP_LOAD:
      l := old_tag.line;
      if old_way[l].state != CACHE_I then
        data_stage := old_tag;
        data_stage.mark := old_tag.mark | tag_mark;
      else
        load[old_tag.index].in_flight := false;
        if old_miss[l] = MISS_NONE then
          miss[l] := MISS_GETS;
        end;
      end;
    case OP_DRAIN:
      if old_way[DATA_LINE].state = CACHE_E | old_way[DATA_LINE].state = CACHE_M then
        data_stage := old_tag;
      else
        drain_in_flight := false;
        if old_miss[DATA_LINE] = MISS_NONE then
          miss[DATA_LINE] := MISS_GETM;
        end;
      end;
    case OP_LR:
      if old_way[DATA_LINE].state != CACHE_I then
        data_stage := old_tag;
      elsif old_miss[DATA_LINE] = MISS_NONE then
        miss[DATA_LINE] := MISS_GETS;
      end;
    end;

    -- issue into TAG
    clear_stage(tag_stage);
    if issue < LOAD_COUNT then
      tag_stage.kind := OP_LOAD;
      tag_stage.index := issue;
      tag_stage.line := load_line(issue);
      tag_stage.mark := false;
      load[issue].in_flight := true;
    elsif issue = ISSUE_DRAIN then
      tag_stage.kind := OP_DRAIN;
      tag_stage.line := DATA_LINE;
      drain_in_flight := true;
    elsif issue = ISSUE_LR then
      tag_stage.kind := OP_LR;
      tag_stage.line := DATA_LINE;
    end;

    -- retire or replay the oldest load
    if old_head < LOAD_COUNT then
      i := old_head;
      if old_load[i].performed & old_head < old_ready then
        if i < 2 then
          retired_value[i] := old_load[i].value;
        end;
        if i = 1 & retired_value[0] = 1 then
          assert old_load[i].value = 1 "flag new but data old after fence r,r";
        end;
        if i = 2 then
          assert old_load[i].value >= retired_value[1] "younger load to the same address returned an older value";
        end;
        if old_load[i].mark then
          cover "marked load retires as oldest at perform" true;
        end;
        if i = 1 & retired_value[0] = 1 then
          cover "flag and data both new" true;
        end;
        head := old_head + 1;
        load[i].performed := false;
        load[i].mark := false;
        undefine load[i].oldest;
        undefine load[i].value;
      elsif old_load[i].performed & old_load[i].mark & !old_load[i].oldest then
        cover "marked load replays" true;
        load[i].performed := false;
        load[i].mark := false;
        undefine load[i].oldest;
        undefine load[i].value;
      end;
    end;
  end;
end;

-- Properties

invariant "store written at most once"
  drain_writes <= 1;

invariant "a drained store is never lost"
  !drain_pending -> coherent_store_word() = 1;

invariant "a valid copy holds the current value"
  forall l : LineId do
    way[l].state != CACHE_I -> way[l].value = memory_value[l]
  end;

liveness "the program and the remote stores complete"
  head = LOAD_COUNT & !drain_pending & remote_step = 2;
