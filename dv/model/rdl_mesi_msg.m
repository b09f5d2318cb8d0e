-- Cluster MESI protocol, message level

const
  CACHE_COUNT : 3;
  LINE_COUNT : 1;
  VALUE_COUNT : 2;

  -- Keep the S copy of a pending upgrade out of victim selection. Setting
  -- this to false gives the protocol without that rule, which loses data.
  PIN_UPGRADE_COPY : true;

  -- Pin a filled line for a while: it is no victim and a snoop to it waits
  PIN_FILLS : true;

  -- Let the caches run LR and SC, with the hold of snoops after an LR
  LR_SC : true;

  -- A waiting snoop is held at most once by a pin and at most once by an
  -- LR hold. Setting this to false lets a spinning LR hold it again.
  HOLD_ONCE : true;

type
  CacheId : scalarset(CACHE_COUNT);
  LineId : scalarset(LINE_COUNT);
  Value : 0 .. VALUE_COUNT - 1;

  CacheState : enum { CACHE_I, CACHE_S, CACHE_E, CACHE_M };
  DirState : enum { DIR_I, DIR_S, DIR_EM };

  RequestKind : enum { REQ_GETS, REQ_GETM, REQ_PUTM };
  ResponseKind : enum { RSP_GRANTS, RSP_GRANTE, RSP_GRANTM, RSP_GRANTM_NODATA, RSP_PUTACK };
  SnoopKind : enum { SNP_INV, SNP_SHARED };
  SnoopResponseKind : enum { SRSP_ACK, SRSP_ACKDATA, SRSP_GRANTACK };

  -- channel slots, one message each
  RequestSlot : record
    valid : boolean;
    kind : RequestKind;
    line : LineId;
    holds_shared : boolean;
    data : Value;
  end;

  ResponseSlot : record
    valid : boolean;
    kind : ResponseKind;
    line : LineId;
    data : Value;
  end;

  SnoopSlot : record
    valid : boolean;
    kind : SnoopKind;
    line : LineId;
    pin_used : boolean;
    lr_used : boolean;
    holds : 0 .. 3;
  end;

  SnoopResponseSlot : record
    valid : boolean;
    kind : SnoopResponseKind;
    line : LineId;
    data : Value;
  end;

  -- cache side
  WayEntry : record
    state : CacheState;
    line : LineId;
    data : Value;
  end;

  MshrEntry : record
    valid : boolean;
    kind : RequestKind;
    line : LineId;
    holds_shared : boolean;
  end;

  VictimEntry : record
    valid : boolean;
    line : LineId;
    data : Value;
    putm_sent : boolean;
  end;

  FillEntry : record
    valid : boolean;
    kind : ResponseKind;
    line : LineId;
    data : Value;
  end;

  Cache : record
    way : WayEntry;
    mshr : MshrEntry;
    victim : VictimEntry;
    fill : FillEntry;
    grant_ack_due : boolean;
    grant_ack_line : LineId;
    pinned : boolean;
    reserved : boolean;
    hold : boolean;
    written_since_lr : boolean;
    request : RequestSlot;
    response : ResponseSlot;
    snoop : SnoopSlot;
    snoop_response : SnoopResponseSlot;
  end;

  -- L2 directory, one entry per line
  DirEntry : record
    state : DirState;
    holder : array [CacheId] of boolean;
    data : Value;
    busy : boolean;
    requester : CacheId;
    kind : RequestKind;
    holds_shared : boolean;
    snoop_due : array [CacheId] of boolean;
    snoop_wait : array [CacheId] of boolean;
    granted : boolean;
  end;

var
  cache : array [CacheId] of Cache;
  dir : array [LineId] of DirEntry;
  last_store : array [LineId] of Value;

-- Helpers

function way_holds(c : CacheId; l : LineId) : boolean;
begin
  return cache[c].way.state != CACHE_I & cache[c].way.line = l;
end;

function way_writable(c : CacheId; l : LineId) : boolean;
begin
  return way_holds(c, l)
    & (cache[c].way.state = CACHE_E | cache[c].way.state = CACHE_M);
end;

function victim_holds(c : CacheId; l : LineId) : boolean;
begin
  return cache[c].victim.valid & cache[c].victim.line = l;
end;

function upgrade_pending(c : CacheId) : boolean;
begin
  return cache[c].mshr.valid & cache[c].mshr.kind = REQ_GETM
    & way_holds(c, cache[c].mshr.line);
end;

-- A pin or an LR hold holds the waiting snoop to its line
function held_by_pin(c : CacheId) : boolean;
begin
  return cache[c].snoop.valid & cache[c].pinned
    & way_holds(c, cache[c].snoop.line)
    & (!HOLD_ONCE | !cache[c].snoop.pin_used);
end;

function held_by_lr(c : CacheId) : boolean;
begin
  return cache[c].snoop.valid & cache[c].hold & cache[c].reserved
    & way_holds(c, cache[c].snoop.line)
    & (!HOLD_ONCE | !cache[c].snoop.lr_used);
end;

-- A store, LR or SC to a line waits while a snoop to it waits unheld
function snoop_blocks(c : CacheId; l : LineId) : boolean;
begin
  return cache[c].snoop.valid & cache[c].snoop.line = l
    & !held_by_pin(c) & !held_by_lr(c);
end;

-- Count a hold of the waiting snoop that ends now
procedure count_hold(c : CacheId);
begin
  assert cache[c].snoop.holds < 2 "snoop held more than once by a pin and once by an LR hold";
  cache[c].snoop.holds := cache[c].snoop.holds + 1;
end;

procedure end_lr_hold(c : CacheId);
begin
  if held_by_lr(c) then
    cache[c].snoop.lr_used := true;
    count_hold(c);
  end;
  cache[c].hold := false;
end;

procedure end_pin(c : CacheId);
begin
  if held_by_pin(c) then
    cache[c].snoop.pin_used := true;
    count_hold(c);
  end;
  cache[c].pinned := false;
end;

-- A store to a line breaks the reservations of the other caches on it
procedure store_line(c : CacheId; l : LineId; v : Value);
begin
  cache[c].way.state := CACHE_M;
  cache[c].way.data := v;
  last_store[l] := v;
  for o : CacheId do
    if o != c & cache[o].reserved & way_holds(o, l) then
      cache[o].written_since_lr := true;
    end;
  end;
end;

procedure clear_reservation(c : CacheId);
begin
  cache[c].reserved := false;
  cache[c].hold := false;
  cache[c].written_since_lr := false;
end;

procedure clear_way(c : CacheId);
begin
  cache[c].way.state := CACHE_I;
  undefine cache[c].way.line;
  undefine cache[c].way.data;
  clear_reservation(c);
end;

procedure clear_request(c : CacheId);
begin
  cache[c].request.valid := false;
  undefine cache[c].request.kind;
  undefine cache[c].request.line;
  undefine cache[c].request.holds_shared;
  undefine cache[c].request.data;
end;

procedure clear_response(c : CacheId);
begin
  cache[c].response.valid := false;
  undefine cache[c].response.kind;
  undefine cache[c].response.line;
  undefine cache[c].response.data;
end;

procedure clear_snoop(c : CacheId);
begin
  cache[c].snoop.valid := false;
  undefine cache[c].snoop.kind;
  undefine cache[c].snoop.line;
  undefine cache[c].snoop.pin_used;
  undefine cache[c].snoop.lr_used;
  undefine cache[c].snoop.holds;
end;

procedure clear_snoop_response(c : CacheId);
begin
  cache[c].snoop_response.valid := false;
  undefine cache[c].snoop_response.kind;
  undefine cache[c].snoop_response.line;
  undefine cache[c].snoop_response.data;
end;

procedure clear_mshr(c : CacheId);
begin
  cache[c].mshr.valid := false;
  undefine cache[c].mshr.kind;
  undefine cache[c].mshr.line;
  undefine cache[c].mshr.holds_shared;
end;

procedure clear_victim(c : CacheId);
begin
  cache[c].victim.valid := false;
  undefine cache[c].victim.line;
  undefine cache[c].victim.data;
  undefine cache[c].victim.putm_sent;
end;

procedure clear_fill(c : CacheId);
begin
  cache[c].fill.valid := false;
  undefine cache[c].fill.kind;
  undefine cache[c].fill.line;
  undefine cache[c].fill.data;
end;

procedure clear_transaction(l : LineId);
begin
  dir[l].busy := false;
  undefine dir[l].requester;
  undefine dir[l].kind;
  undefine dir[l].holds_shared;
  undefine dir[l].granted;
  for o : CacheId do
    dir[l].snoop_due[o] := false;
    dir[l].snoop_wait[o] := false;
  end;
end;

procedure send_response(c : CacheId; k : ResponseKind; l : LineId; d : Value);
begin
  assert !cache[c].response.valid "response slot overrun";
  cache[c].response.valid := true;
  cache[c].response.kind := k;
  cache[c].response.line := l;
  if k = RSP_GRANTM_NODATA | k = RSP_PUTACK then
    undefine cache[c].response.data;
  else
    cache[c].response.data := d;
  end;
end;

procedure send_snoop_response(c : CacheId; k : SnoopResponseKind; l : LineId; d : Value);
begin
  assert !cache[c].snoop_response.valid "snoop response slot overrun";
  cache[c].snoop_response.valid := true;
  cache[c].snoop_response.kind := k;
  cache[c].snoop_response.line := l;
  if k = SRSP_ACKDATA then
    cache[c].snoop_response.data := d;
  else
    undefine cache[c].snoop_response.data;
  end;
end;

-- Move the line in the way out, silently when clean
procedure evict_way(c : CacheId);
begin
  if cache[c].way.state = CACHE_M then
    assert !cache[c].victim.valid "dirty eviction with busy victim entry";
    cache[c].victim.valid := true;
    cache[c].victim.line := cache[c].way.line;
    cache[c].victim.data := cache[c].way.data;
    cache[c].victim.putm_sent := false;
  end;
  clear_way(c);
end;

function way_evictable(c : CacheId) : boolean;
begin
  return cache[c].way.state != CACHE_I
    & (cache[c].way.state != CACHE_M | !cache[c].victim.valid)
    & (!PIN_UPGRADE_COPY | !upgrade_pending(c))
    & !cache[c].pinned;
end;

-- Start state

startstate
begin
  for c : CacheId do
    clear_way(c);
    clear_mshr(c);
    clear_victim(c);
    clear_fill(c);
    cache[c].grant_ack_due := false;
    undefine cache[c].grant_ack_line;
    cache[c].pinned := false;
    clear_reservation(c);
    clear_request(c);
    clear_response(c);
    clear_snoop(c);
    clear_snoop_response(c);
  end;
  for l : LineId do
    dir[l].state := DIR_I;
    for o : CacheId do
      dir[l].holder[o] := false;
    end;
    dir[l].data := 0;
    clear_transaction(l);
    last_store[l] := 0;
  end;
end;

-- Core side of each cache

ruleset c : CacheId; l : LineId do

  ruleset v : Value do
    rule "store hit"
      way_writable(c, l)
      & !snoop_blocks(c, l)
    ==>
    begin
      cover "store performs while a pin holds a snoop" held_by_pin(c) | !PIN_FILLS;
      store_line(c, l, v);
    end;

    -- Without LR and SC the two rules below do nothing, and only mark their
    -- covers as hit
    rule "SC succeeds"
      way_writable(c, l)
      & (cache[c].reserved | !LR_SC)
      & !snoop_blocks(c, l)
    ==>
    begin
      cover "SC succeeds while its LR hold holds a snoop" held_by_lr(c) | !LR_SC;
      cover "SC succeeds under an LR hold after a pin"
        (held_by_lr(c) & cache[c].snoop.pin_used) | !LR_SC | !PIN_FILLS;
      if LR_SC then
        if cache[c].written_since_lr then
          error "SC succeeded after another cache wrote the line";
        end;
        store_line(c, l, v);
        end_lr_hold(c);
        clear_reservation(c);
      end;
    end;
  end;

  -- LR takes the line in E or M, sets the reservation and restarts the hold
  rule "LR"
    way_writable(c, l)
    & !snoop_blocks(c, l)
  ==>
  begin
    cover "LR after an LR hold leaves the snoop unheld"
      (cache[c].snoop.valid & cache[c].snoop.line = l & cache[c].snoop.lr_used) | !LR_SC;
    if LR_SC then
      cache[c].reserved := true;
      cache[c].hold := true;
      cache[c].written_since_lr := false;
    end;
  end;

  rule "load miss sends GetS"
    !way_holds(c, l)
    & !cache[c].mshr.valid
    & !victim_holds(c, l)
    & !cache[c].request.valid
    & (cache[c].way.state = CACHE_I | way_evictable(c))
  ==>
  begin
    evict_way(c);
    cache[c].mshr.valid := true;
    cache[c].mshr.kind := REQ_GETS;
    cache[c].mshr.line := l;
    cache[c].mshr.holds_shared := false;
    cache[c].request.valid := true;
    cache[c].request.kind := REQ_GETS;
    cache[c].request.line := l;
    cache[c].request.holds_shared := false;
    undefine cache[c].request.data;
  end;

  rule "store miss sends GetM"
    !way_writable(c, l)
    & !cache[c].mshr.valid
    & !victim_holds(c, l)
    & !cache[c].request.valid
    & (cache[c].way.state = CACHE_I | way_holds(c, l) | way_evictable(c))
  ==>
  var upgrade : boolean;
  begin
    upgrade := way_holds(c, l);
    if !upgrade then
      evict_way(c);
    end;
    cache[c].mshr.valid := true;
    cache[c].mshr.kind := REQ_GETM;
    cache[c].mshr.line := l;
    cache[c].mshr.holds_shared := upgrade;
    cache[c].request.valid := true;
    cache[c].request.kind := REQ_GETM;
    cache[c].request.line := l;
    cache[c].request.holds_shared := upgrade;
    undefine cache[c].request.data;
  end;

  -- replacement by a line that is not modelled
  rule "evict"
    way_holds(c, l)
    & way_evictable(c)
  ==>
  begin
    evict_way(c);
  end;

end;

ruleset c : CacheId do

  rule "send PutM"
    cache[c].victim.valid
    & !cache[c].victim.putm_sent
    & !cache[c].request.valid
  ==>
  begin
    cache[c].victim.putm_sent := true;
    cache[c].request.valid := true;
    cache[c].request.kind := REQ_PUTM;
    cache[c].request.line := cache[c].victim.line;
    cache[c].request.holds_shared := false;
    cache[c].request.data := cache[c].victim.data;
  end;

  -- Receive a response
  rule "receive response"
    cache[c].response.valid
    & (cache[c].response.kind = RSP_PUTACK | !cache[c].fill.valid)
  ==>
  var l : LineId;
  begin
    l := cache[c].response.line;
    if cache[c].response.kind = RSP_PUTACK then
      if !(victim_holds(c, l) & cache[c].victim.putm_sent) then
        error "PutAck without a PutM in flight";
      end;
      clear_victim(c);
    else
      if !(cache[c].mshr.valid & cache[c].mshr.line = l) then
        error "grant without an MSHR";
      end;
      if cache[c].mshr.kind = REQ_GETS
         & cache[c].response.kind != RSP_GRANTS
         & cache[c].response.kind != RSP_GRANTE then
        error "GetS answered with a GrantM";
      end;
      if cache[c].mshr.kind = REQ_GETM
         & (cache[c].response.kind = RSP_GRANTS | cache[c].response.kind = RSP_GRANTE) then
        error "GetM answered with a GrantS or GrantE";
      end;
      cache[c].fill.valid := true;
      cache[c].fill.kind := cache[c].response.kind;
      cache[c].fill.line := l;
      if cache[c].response.kind = RSP_GRANTM_NODATA then
        undefine cache[c].fill.data;
      else
        cache[c].fill.data := cache[c].response.data;
      end;
    end;
    clear_response(c);
  end;

  -- Write the fill buffer to the way
  rule "write fill"
    cache[c].fill.valid
    & !cache[c].grant_ack_due
  ==>
  var l : LineId;
  begin
    l := cache[c].fill.line;
    switch cache[c].fill.kind
    case RSP_GRANTM_NODATA:
      if !(cache[c].way.state = CACHE_S & cache[c].way.line = l) then
        error "GrantM without data but the S copy is gone";
      end;
      cache[c].way.state := CACHE_M;
    case RSP_GRANTS:
      assert cache[c].way.state = CACHE_I "fill into an occupied way";
      cache[c].way.state := CACHE_S;
      cache[c].way.line := l;
      cache[c].way.data := cache[c].fill.data;
    case RSP_GRANTE:
      assert cache[c].way.state = CACHE_I "fill into an occupied way";
      cache[c].way.state := CACHE_E;
      cache[c].way.line := l;
      cache[c].way.data := cache[c].fill.data;
    case RSP_GRANTM:
      -- an upgrade whose S copy was kept still takes the data
      assert cache[c].way.state = CACHE_I | (cache[c].way.state = CACHE_S & cache[c].way.line = l)
        "fill into an occupied way";
      cache[c].way.state := CACHE_M;
      cache[c].way.line := l;
      cache[c].way.data := cache[c].fill.data;
    else
      error "unexpected fill kind";
    end;
    -- a single-line run cannot fill while its own victim waits
    if LINE_COUNT = 1 | (cache[c].victim.valid & cache[c].victim.line != l) then
      cover "fill written while the victim entry waits for PutAck" true;
    end;
    clear_fill(c);
    clear_mshr(c);
    cache[c].grant_ack_due := true;
    cache[c].grant_ack_line := l;
    cache[c].pinned := PIN_FILLS;
  end;

  -- The pin and the LR hold each end after a bounded time
  rule "pin ends"
    cache[c].pinned
  ==>
  begin
    end_pin(c);
  end;

  rule "LR hold ends"
    cache[c].hold
  ==>
  begin
    end_lr_hold(c);
  end;

  rule "send GrantAck"
    cache[c].grant_ack_due
    & !cache[c].snoop_response.valid
  ==>
  begin
    send_snoop_response(c, SRSP_GRANTACK, cache[c].grant_ack_line, 0);
    cache[c].grant_ack_due := false;
    undefine cache[c].grant_ack_line;
  end;

  -- Answer a snoop from the current state
  rule "answer snoop"
    cache[c].snoop.valid
    & !cache[c].snoop_response.valid
    & !held_by_pin(c)
    & !held_by_lr(c)
  ==>
  var l : LineId;
  begin
    l := cache[c].snoop.line;
    if cache[c].mshr.valid & cache[c].mshr.line = l then
      cover "snoop finds an MSHR on its line" true;
    end;
    if upgrade_pending(c) & cache[c].mshr.line = l then
      cover "snoop invalidates the S copy of an upgrade" true;
    end;
    if way_holds(c, l) then
      switch cache[c].way.state
      case CACHE_M:
        send_snoop_response(c, SRSP_ACKDATA, l, cache[c].way.data);
      case CACHE_E:
        send_snoop_response(c, SRSP_ACK, l, 0);
      case CACHE_S:
        if cache[c].snoop.kind = SNP_SHARED then
          error "SnpShared to a cache that holds S";
        end;
        send_snoop_response(c, SRSP_ACK, l, 0);
      end;
      if cache[c].snoop.kind = SNP_INV then
        clear_way(c);
      else
        cache[c].way.state := CACHE_S;
      end;
    elsif victim_holds(c, l) then
      cover "snoop answered from the victim entry" true;
      send_snoop_response(c, SRSP_ACKDATA, l, cache[c].victim.data);
    else
      send_snoop_response(c, SRSP_ACK, l, 0);
    end;
    clear_snoop(c);
  end;

end;

-- L2 directory

ruleset c : CacheId do

  rule "L2 accepts PutM"
    cache[c].request.valid
    & cache[c].request.kind = REQ_PUTM
    & !dir[cache[c].request.line].busy
    & !cache[c].response.valid
  ==>
  var l : LineId;
  begin
    l := cache[c].request.line;
    -- only the listed owner writes back, any other PutM lost a snoop race
    if dir[l].state = DIR_EM & dir[l].holder[c] then
      dir[l].data := cache[c].request.data;
      dir[l].state := DIR_I;
      dir[l].holder[c] := false;
    else
      cover "stale PutM acknowledged and dropped" true;
    end;
    send_response(c, RSP_PUTACK, l, 0);
    clear_request(c);
  end;

  rule "L2 accepts GetS or GetM"
    cache[c].request.valid
    & cache[c].request.kind != REQ_PUTM
    & !dir[cache[c].request.line].busy
  ==>
  var l : LineId;
  begin
    l := cache[c].request.line;
    dir[l].busy := true;
    dir[l].requester := c;
    dir[l].kind := cache[c].request.kind;
    dir[l].holds_shared := cache[c].request.holds_shared;
    dir[l].granted := false;

    -- a requester listed as owner dropped a clean E copy
    if dir[l].state = DIR_EM & dir[l].holder[c] then
      dir[l].holder[c] := false;
      dir[l].state := DIR_I;
    end;

    -- pick snoop targets
    for o : CacheId do
      if o != c & dir[l].holder[o] then
        if dir[l].kind = REQ_GETM | dir[l].state = DIR_EM then
          dir[l].snoop_due[o] := true;
        end;
      end;
    end;
    clear_request(c);
  end;

  rule "L2 sends snoop"
    exists l : LineId do dir[l].busy & dir[l].snoop_due[c] end
    & !cache[c].snoop.valid
  ==>
  begin
    for l : LineId do
      if dir[l].busy & dir[l].snoop_due[c] & !cache[c].snoop.valid then
        cache[c].snoop.valid := true;
        cache[c].snoop.line := l;
        if dir[l].kind = REQ_GETM then
          cache[c].snoop.kind := SNP_INV;
        else
          cache[c].snoop.kind := SNP_SHARED;
        end;
        cache[c].snoop.pin_used := false;
        cache[c].snoop.lr_used := false;
        cache[c].snoop.holds := 0;
        cover "snoop held by a fill pin" held_by_pin(c) | !PIN_FILLS;
        dir[l].snoop_due[c] := false;
        dir[l].snoop_wait[c] := true;
      end;
    end;
  end;

  rule "L2 receives snoop response"
    cache[c].snoop_response.valid
  ==>
  var l : LineId;
  begin
    l := cache[c].snoop_response.line;
    if cache[c].snoop_response.kind = SRSP_GRANTACK then
      if !(dir[l].busy & dir[l].granted & dir[l].requester = c) then
        error "GrantAck without a grant";
      end;
      clear_transaction(l);
    else
      if !(dir[l].busy & dir[l].snoop_wait[c]) then
        error "snoop response without a snoop";
      end;
      -- take data only from the listed owner
      if cache[c].snoop_response.kind = SRSP_ACKDATA & dir[l].state = DIR_EM then
        dir[l].data := cache[c].snoop_response.data;
      end;
      if dir[l].kind = REQ_GETM then
        dir[l].holder[c] := false;
      else
        dir[l].state := DIR_S;
      end;
      dir[l].snoop_wait[c] := false;
    end;
    clear_snoop_response(c);
  end;

end;

ruleset l : LineId do

  rule "L2 sends grant"
    dir[l].busy
    & !dir[l].granted
    & forall o : CacheId do !dir[l].snoop_due[o] & !dir[l].snoop_wait[o] end
    & !cache[dir[l].requester].response.valid
  ==>
  var c : CacheId;
      others : boolean;
  begin
    c := dir[l].requester;
    others := exists o : CacheId do o != c & dir[l].holder[o] end;
    if dir[l].kind = REQ_GETS then
      if others then
        send_response(c, RSP_GRANTS, l, dir[l].data);
        dir[l].state := DIR_S;
      else
        send_response(c, RSP_GRANTE, l, dir[l].data);
        dir[l].state := DIR_EM;
      end;
      dir[l].holder[c] := true;
    else
      if dir[l].holds_shared & dir[l].holder[c] then
        cover "GrantM without data" true;
        send_response(c, RSP_GRANTM_NODATA, l, 0);
      else
        if dir[l].holds_shared then
          cover "upgrade lost its S copy and receives data" true;
        end;
        if !dir[l].holds_shared & dir[l].holder[c] then
          cover "GetM from a stale sharer receives data" true;
        end;
        send_response(c, RSP_GRANTM, l, dir[l].data);
      end;
      for o : CacheId do
        dir[l].holder[o] := (o = c);
      end;
      dir[l].state := DIR_EM;
    end;
    dir[l].granted := true;
  end;

end;

-- Properties

invariant "one writable copy and no S copy beside it"
  forall l : LineId do
    forall a : CacheId do
      forall b : CacheId do
        (a != b & way_writable(a, l)) -> !way_holds(b, l)
      end
    end
  end;

invariant "every valid copy holds the last store"
  forall c : CacheId do
    cache[c].way.state != CACHE_I -> cache[c].way.data = last_store[cache[c].way.line]
  end;

invariant "L2 data is current when no cache owns the line"
  forall l : LineId do
    dir[l].state != DIR_EM -> dir[l].data = last_store[l]
  end;

invariant "directory lists every valid copy"
  forall c : CacheId do
    cache[c].way.state != CACHE_I -> dir[cache[c].way.line].holder[c]
  end;

invariant "directory owner state matches the copy"
  forall c : CacheId do
    (cache[c].way.state = CACHE_E | cache[c].way.state = CACHE_M)
      -> dir[cache[c].way.line].state = DIR_EM
  end;

cover "a miss to the line in the victim entry is held"
  exists c : CacheId do
    cache[c].victim.valid
    & !cache[c].mshr.valid
    & !cache[c].request.valid
    & !way_holds(c, cache[c].victim.line)
  end;

cover "snoop held by an LR hold after a pin"
  !LR_SC | !PIN_FILLS
  | exists c : CacheId do held_by_lr(c) & cache[c].snoop.pin_used end;

liveness "every cache can drain its MSHR and victim entry and answer its snoop"
  forall c : CacheId do
    !cache[c].mshr.valid & !cache[c].victim.valid & !cache[c].fill.valid
    & !cache[c].snoop.valid
  end;
