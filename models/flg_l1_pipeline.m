-- Flagler-LSU L1 pipeline against line state

const
  LINES: 2;
  MSHRS: 2;
  SB_SLOTS: 2;
  QUEUE: 3;
  -- A snoop or eviction also cancels a tag probe result still in flight
  PROBE_FILTER: true;
  -- The merge read locks the line until the merge write
  MERGE_LOCK: true;
  -- An upgrade marks its own way fill-pending
  UPGRADE_FILL_PENDING: true;
  AGENT_WRITES: 1;

type
  addr_t: 0..LINES-1;
  value_t: 0..3;
  mshr_index_t: 0..MSHRS-1;
  slot_t: 0..SB_SLOTS-1;
  count_t: 0..QUEUE;
  index_t: 0..QUEUE-1;

  line_state_t: enum { LINE_I, LINE_S, LINE_E, LINE_M, LINE_FILL };

  kind_t: enum {
    GET_S, GET_M, PUT_M,
    DATA_S, DATA_E, DATA_M, PUT_ACK,
    SNOOP_INV, SNOOP_DOWN,
    SRSP_ACK, SRSP_ACK_DATA, GRANT_ACK
  };

  message_t: record
    kind: kind_t;
    addr: addr_t;
    value: value_t;
    id: mshr_index_t;
  end;

  channel_t: record
    count: count_t;
    slots: array [index_t] of message_t;
  end;

  -- One set with one way, so every fill of the other line evicts
  way_t: record
    tag: addr_t;
    state: line_state_t;
    data: value_t;
    locked: boolean;
    unacked: boolean;
  end;

  mshr_phase_t: enum { MSHR_IDLE, MSHR_WAIT, MSHR_FILLED, MSHR_HELD };

  mshr_t: record
    phase: mshr_phase_t;
    addr: addr_t;
    want_m: boolean;
    load_waits: boolean;
    store_waits: boolean;
    data: value_t;
    grant: kind_t;
  end;

  store_phase_t: enum { STORE_NEW, STORE_PROBING, STORE_WAIT, STORE_OWNED, STORE_MERGING, STORE_DONE };

  store_t: record
    phase: store_phase_t;
    owned: boolean;
    probe_hit: boolean;
    merge_data: value_t;
    applied: 0..2;
  end;

  load_phase_t: enum { LOAD_IDLE, LOAD_WAIT, LOAD_READY, LOAD_DONE };

  holder_t: enum { HOLD_NONE, HOLD_S, HOLD_EM };
  agent_t: enum { AGENT_NONE, AGENT_S, AGENT_M };
  dir_phase_t: enum { DIR_IDLE, DIR_SNOOPING, DIR_GRANTED };

  dir_t: record
    l1: holder_t;
    agent: agent_t;
    phase: dir_phase_t;
    agent_wants_m: boolean;
    l1_wants_m: boolean;
    l1_id: mshr_index_t;
    for_l1: boolean;
    put_permitted: boolean;
    writeback_answers: boolean;
  end;

var
  way: way_t;
  mshr: array [mshr_index_t] of mshr_t;
  writeback_valid: boolean;
  writeback_addr: addr_t;
  writeback_data: value_t;
  store: array [slot_t] of store_t;
  load_phase: load_phase_t;
  load_addr: addr_t;
  dir: array [addr_t] of dir_t;
  memory: array [addr_t] of value_t;
  latest: array [addr_t] of value_t;
  agent_writes: array [addr_t] of 0..AGENT_WRITES;
  request: channel_t;
  response: channel_t;
  snoop: channel_t;
  snoop_response: channel_t;

-- Store program: a byte store to A (merged), then a fence, then a word store to A
function store_addr(s: slot_t): addr_t;
begin
  return 0;
end;

function store_narrow(s: slot_t): boolean;
begin
  return s = 0;
end;

function merged(old: value_t): value_t;
begin
  if old = 0 then return 1;
  elsif old = 1 then return 0;
  elsif old = 2 then return 3;
  else return 2;
  endif;
end;

procedure push(var c: channel_t; m: message_t);
begin
  if c.count = QUEUE then error "channel overflow"; endif;
  c.slots[c.count] := m;
  c.count := c.count + 1;
end;

procedure pop(var c: channel_t);
begin
  for j: index_t do
    if j < c.count - 1 then c.slots[j] := c.slots[j + 1]; endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slots[c.count];
end;

procedure send(var c: channel_t; kind: kind_t; a: addr_t; v: value_t; with_value: boolean; id: mshr_index_t; with_id: boolean);
var m: message_t;
begin
  m.kind := kind;
  m.addr := a;
  if with_value then m.value := v; else undefine m.value; endif;
  if with_id then m.id := id; else undefine m.id; endif;
  push(c, m);
end;

function holds(a: addr_t): boolean;
begin
  return way.state != LINE_I & way.state != LINE_FILL & way.tag = a;
end;

function may_drain(s: slot_t): boolean;
begin
  return store[s].phase != STORE_DONE & forall t: slot_t do t < s -> store[t].phase = STORE_DONE endforall;
end;

function find_mshr(a: addr_t): mshr_index_t;
begin
  for i: mshr_index_t do
    if mshr[i].phase != MSHR_IDLE & mshr[i].addr = a then return i; endif;
  endfor;
  return MSHRS;
end;

function filling(a: addr_t): boolean;
begin
  return exists i: mshr_index_t do
    (mshr[i].phase = MSHR_WAIT | mshr[i].phase = MSHR_FILLED) & mshr[i].addr = a
  endexists;
end;

function has_mshr(a: addr_t): boolean;
begin
  return exists i: mshr_index_t do mshr[i].phase != MSHR_IDLE & mshr[i].addr = a endexists;
end;

-- Ownership lost: owned flags clear, and probe results in flight when filtered
procedure lose_line(a: addr_t);
begin
  for s: slot_t do
    if store_addr(s) = a then
      store[s].owned := false;
      if PROBE_FILTER & store[s].phase = STORE_PROBING then store[s].probe_hit := false; endif;
      if store[s].phase = STORE_OWNED then store[s].phase := STORE_NEW; endif;
    endif;
  endfor;
end;

procedure free_mshr(i: mshr_index_t);
begin
  mshr[i].phase := MSHR_IDLE;
  undefine mshr[i].addr;
  undefine mshr[i].want_m;
  undefine mshr[i].load_waits;
  undefine mshr[i].store_waits;
  undefine mshr[i].data;
  undefine mshr[i].grant;
end;

function holds_ack(i: mshr_index_t): boolean;
var a: addr_t;
begin
  a := mshr[i].addr;
  if (load_phase = LOAD_WAIT | load_phase = LOAD_READY) & mshr[i].load_waits then
    if load_addr = a then return true; endif;
  endif;
  return exists s: slot_t do store_addr(s) = a & may_drain(s) & store[s].phase != STORE_DONE endexists
         & mshr[i].store_waits;
end;

procedure acknowledge(i: mshr_index_t);
begin
  send(snoop_response, GRANT_ACK, mshr[i].addr, 0, false, i, true);
  if way.state != LINE_I then
    if way.tag = mshr[i].addr then way.unacked := false; endif;
  endif;
  free_mshr(i);
end;

-- Victim choice at allocation: the way turns fill-pending, a dirty line leaves through the writeback entry
function victim_free(a: addr_t): boolean;
begin
  if way.state = LINE_FILL | way.locked | way.unacked then return false; endif;
  if way.state = LINE_M & way.tag != a & writeback_valid then return false; endif;
  return true;
end;

procedure take_victim(a: addr_t);
var upgrade: boolean;
begin
  upgrade := false;
  if way.state != LINE_I then
    if way.tag != a then
      if way.state = LINE_M then
        writeback_valid := true;
        writeback_addr := way.tag;
        writeback_data := way.data;
        send(request, PUT_M, way.tag, way.data, true, 0, false);
      endif;
      lose_line(way.tag);
    else
      upgrade := true;
    endif;
  endif;
  if upgrade & !UPGRADE_FILL_PENDING then
    -- An upgrade keeps its S copy readable
  else
    way.tag := a;
    way.state := LINE_FILL;
    undefine way.data;
  endif;
end;

procedure open_mshr(i: mshr_index_t; a: addr_t; want_m: boolean; for_load: boolean);
begin
  take_victim(a);
  mshr[i].phase := MSHR_WAIT;
  mshr[i].addr := a;
  mshr[i].want_m := want_m;
  mshr[i].load_waits := for_load;
  mshr[i].store_waits := !for_load;
  if want_m then
    send(request, GET_M, a, 0, false, i, true);
  else
    send(request, GET_S, a, 0, false, i, true);
  endif;
end;

startstate
begin
  way.state := LINE_I;
  undefine way.tag;
  undefine way.data;
  way.locked := false;
  way.unacked := false;
  for i: mshr_index_t do free_mshr(i); endfor;
  writeback_valid := false;
  undefine writeback_addr;
  undefine writeback_data;
  for s: slot_t do
    store[s].phase := STORE_NEW;
    store[s].owned := false;
    undefine store[s].probe_hit;
    undefine store[s].merge_data;
    store[s].applied := 0;
  endfor;
  load_phase := LOAD_IDLE;
  undefine load_addr;
  for a: addr_t do
    dir[a].l1 := HOLD_NONE;
    dir[a].agent := AGENT_NONE;
    dir[a].phase := DIR_IDLE;
    undefine dir[a].agent_wants_m;
    undefine dir[a].l1_wants_m;
    undefine dir[a].l1_id;
    undefine dir[a].for_l1;
    dir[a].put_permitted := false;
    dir[a].writeback_answers := false;
    memory[a] := 0;
    latest[a] := 0;
    agent_writes[a] := AGENT_WRITES;
  endfor;
  request.count := 0;
  undefine request.slots;
  response.count := 0;
  undefine response.slots;
  snoop.count := 0;
  undefine snoop.slots;
  snoop_response.count := 0;
  undefine snoop_response.slots;
end;

------------------------------------------------------------------------------
-- Store buffer: tag probe, later write, merge read and write

ruleset s: slot_t do

  rule "store sends its tag probe"
    store[s].phase = STORE_NEW & may_drain(s) & !filling(store_addr(s)) &
    !(writeback_valid & writeback_addr = store_addr(s))
  ==>
  begin
    store[s].phase := STORE_PROBING;
    store[s].probe_hit := holds(store_addr(s)) & (way.state = LINE_M | way.state = LINE_E);
  end;

  rule "store takes its probe result"
    store[s].phase = STORE_PROBING
  ==>
  var i: mshr_index_t;
  begin
    if store[s].probe_hit then
      store[s].owned := true;
      store[s].phase := STORE_OWNED;
    elsif mshr[MSHRS - 1].phase = MSHR_IDLE & !has_mshr(store_addr(s)) & victim_free(store_addr(s)) then
      open_mshr(MSHRS - 1, store_addr(s), true, false);
      store[s].phase := STORE_WAIT;
    else
      store[s].phase := STORE_NEW;
    endif;
    undefine store[s].probe_hit;
  end;

  rule "store writes a whole lane"
    store[s].phase = STORE_OWNED & store[s].owned & !store_narrow(s) & !way.locked
  ==>
  var a: addr_t;
  begin
    a := store_addr(s);
    if !holds(a) | (way.state != LINE_M & way.state != LINE_E) then error "store written to a line not held in M"; endif;
    if dir[a].agent != AGENT_NONE then error "store written while another agent holds the line"; endif;
    way.data := 2;
    way.state := LINE_M;
    latest[a] := 2;
    store[s].applied := store[s].applied + 1;
    store[s].phase := STORE_DONE;
    store[s].owned := false;
    for i: mshr_index_t do
      if mshr[i].phase = MSHR_HELD & mshr[i].addr = a & !holds_ack(i) then acknowledge(i); endif;
    endfor;
  end;

  rule "store reads for a merge"
    store[s].phase = STORE_OWNED & store[s].owned & store_narrow(s) & !way.locked
  ==>
  begin
    if !holds(store_addr(s)) then error "merge read of a line not held"; endif;
    store[s].merge_data := way.data;
    store[s].phase := STORE_MERGING;
    if MERGE_LOCK then way.locked := true; endif;
  end;

  rule "store writes the merged lane"
    store[s].phase = STORE_MERGING
  ==>
  var a: addr_t;
  begin
    a := store_addr(s);
    if !holds(a) | (way.state != LINE_M & way.state != LINE_E) then error "merge written to a line not held in M"; endif;
    if latest[a] != store[s].merge_data then error "line changed between merge read and write"; endif;
    way.data := merged(store[s].merge_data);
    way.state := LINE_M;
    way.locked := false;
    latest[a] := way.data;
    store[s].applied := store[s].applied + 1;
    store[s].phase := STORE_DONE;
    store[s].owned := false;
    undefine store[s].merge_data;
    for i: mshr_index_t do
      if mshr[i].phase = MSHR_HELD & mshr[i].addr = a & !holds_ack(i) then acknowledge(i); endif;
    endfor;
  end;

endruleset;

------------------------------------------------------------------------------
-- Load, miss and fill

ruleset a: addr_t do

  rule "load looks up the line"
    load_phase = LOAD_IDLE | (load_phase = LOAD_READY & load_addr = a)
  ==>
  var i: mshr_index_t;
  begin
    load_addr := a;
    if holds(a) then
      if way.data != latest[a] then error "load reads a stale value"; endif;
      load_phase := LOAD_DONE;
      undefine load_addr;
      for j: mshr_index_t do
        if mshr[j].phase = MSHR_HELD & mshr[j].addr = a & !holds_ack(j) then acknowledge(j); endif;
      endfor;
    elsif has_mshr(a) then
      i := find_mshr(a);
      mshr[i].load_waits := true;
      load_phase := LOAD_WAIT;
    elsif mshr[0].phase = MSHR_IDLE & victim_free(a) & !(writeback_valid & writeback_addr = a) then
      open_mshr(0, a, false, true);
      load_phase := LOAD_WAIT;
    else
      load_phase := LOAD_READY;
    endif;
  end;

endruleset;

rule "load is flushed"
  load_phase = LOAD_WAIT | load_phase = LOAD_READY
==>
begin
  for i: mshr_index_t do
    if mshr[i].phase != MSHR_IDLE & mshr[i].addr = load_addr then
      mshr[i].load_waits := false;
      if mshr[i].phase = MSHR_HELD & !holds_ack(i) then acknowledge(i); endif;
    endif;
  endfor;
  load_phase := LOAD_DONE;
  undefine load_addr;
end;

ruleset i: mshr_index_t do

  rule "fill writes the way"
    mshr[i].phase = MSHR_FILLED
  ==>
  var a: addr_t;
  begin
    a := mshr[i].addr;
    if way.tag != a | (way.state != LINE_FILL & UPGRADE_FILL_PENDING) then error "fill into a way it does not own"; endif;
    if mshr[i].data != latest[a] then error "fill carries a stale value"; endif;
    way.data := mshr[i].data;
    way.state := (mshr[i].grant = DATA_S) ? LINE_S : ((mshr[i].grant = DATA_E) ? LINE_E : LINE_M);
    way.unacked := true;
    if mshr[i].store_waits then
      for s: slot_t do
        if store_addr(s) = a & store[s].phase = STORE_WAIT then
          store[s].owned := true;
          store[s].phase := STORE_OWNED;
        endif;
      endfor;
    endif;
    if load_phase = LOAD_WAIT & load_addr = a then load_phase := LOAD_READY; endif;
    mshr[i].phase := MSHR_HELD;
    undefine mshr[i].data;
    undefine mshr[i].grant;
    if !holds_ack(i) then acknowledge(i); endif;
  end;

endruleset;

-- Stores that waited on a load's MSHR probe again once it frees
ruleset s: slot_t do
  rule "store retries after losing the line"
    store[s].phase = STORE_WAIT & !has_mshr(store_addr(s))
  ==>
  begin
    store[s].phase := STORE_NEW;
  end;
endruleset;

rule "L1 takes a response"
  response.count > 0
==>
var m: message_t;
begin
  m := response.slots[0];
  pop(response);
  switch m.kind
  case PUT_ACK:
    if !writeback_valid | writeback_addr != m.addr then error "Put acknowledgement without a writeback"; endif;
    writeback_valid := false;
    undefine writeback_addr;
    undefine writeback_data;
  case DATA_S, DATA_E, DATA_M:
    if mshr[m.id].phase != MSHR_WAIT | mshr[m.id].addr != m.addr then error "grant without a waiting MSHR"; endif;
    if mshr[m.id].want_m & m.kind != DATA_M then error "GetM granted without M"; endif;
    mshr[m.id].data := m.value;
    mshr[m.id].grant := m.kind;
    mshr[m.id].phase := MSHR_FILLED;
  else
    error "unexpected response";
  endswitch;
end;

rule "L1 answers a snoop"
  snoop.count > 0 & snoop_response.count < QUEUE &
  !(holds(snoop.slots[0].addr) & way.locked)
==>
var m: message_t;
var a: addr_t;
begin
  m := snoop.slots[0];
  a := m.addr;
  pop(snoop);
  if way.unacked then
    if way.tag = a then error "snoop between a grant and its acknowledgement"; endif;
  endif;
  if holds(a) & way.state = LINE_M then
    send(snoop_response, SRSP_ACK_DATA, a, way.data, true, 0, false);
  elsif !holds(a) & writeback_valid & writeback_addr = a then
    send(snoop_response, SRSP_ACK_DATA, a, writeback_data, true, 0, false);
  else
    send(snoop_response, SRSP_ACK, a, 0, false, 0, false);
  endif;
  if holds(a) then
    if m.kind = SNOOP_INV then
      way.state := LINE_I;
      undefine way.tag;
      undefine way.data;
    else
      way.state := LINE_S;
    endif;
  endif;
  lose_line(a);
end;

rule "clean line is dropped"
  (way.state = LINE_S | way.state = LINE_E) & !way.locked & !way.unacked & !has_mshr(way.tag)
==>
begin
  lose_line(way.tag);
  way.state := LINE_I;
  undefine way.tag;
  undefine way.data;
end;

------------------------------------------------------------------------------
-- L2 and the other agent

procedure l2_grant(a: addr_t);
var v: value_t;
begin
  dir[a].phase := DIR_GRANTED;
  if dir[a].l1_wants_m then
    dir[a].l1 := HOLD_EM;
    send(response, DATA_M, a, memory[a], true, dir[a].l1_id, true);
  elsif dir[a].agent = AGENT_NONE then
    dir[a].l1 := HOLD_EM;
    send(response, DATA_E, a, memory[a], true, dir[a].l1_id, true);
  else
    dir[a].l1 := HOLD_S;
    send(response, DATA_S, a, memory[a], true, dir[a].l1_id, true);
  endif;
end;

procedure agent_done(a: addr_t);
begin
  dir[a].phase := DIR_IDLE;
  if dir[a].agent_wants_m then
    dir[a].agent := AGENT_M;
    if agent_writes[a] > 0 then
      agent_writes[a] := agent_writes[a] - 1;
      latest[a] := 3;
    endif;
  else
    dir[a].agent := AGENT_S;
  endif;
  undefine dir[a].agent_wants_m;
  undefine dir[a].for_l1;
end;

ruleset i: index_t do

  rule "L2 serves a request"
    i < request.count & dir[request.slots[i].addr].phase = DIR_IDLE &
    forall j: index_t do j < i -> request.slots[j].addr != request.slots[i].addr endforall
  ==>
  var m: message_t;
  var a: addr_t;
  begin
    m := request.slots[i];
    a := m.addr;
    for j: index_t do
      if j >= i & j < request.count - 1 then request.slots[j] := request.slots[j + 1]; endif;
    endfor;
    request.count := request.count - 1;
    undefine request.slots[request.count];
    switch m.kind
    case PUT_M:
      dir[a].writeback_answers := true;
      if dir[a].l1 = HOLD_EM then
        memory[a] := m.value;
        dir[a].l1 := HOLD_NONE;
      elsif dir[a].put_permitted then
        dir[a].put_permitted := false;
      else
        error "PutM from an L1 that is not the owner";
      endif;
      send(response, PUT_ACK, a, 0, false, 0, false);
    case GET_S, GET_M:
      dir[a].put_permitted := false;
      dir[a].writeback_answers := false;
      dir[a].l1 := HOLD_NONE;
      dir[a].l1_wants_m := m.kind = GET_M;
      dir[a].l1_id := m.id;
      dir[a].for_l1 := true;
      -- The agent writes back or drops its copy without a message
      if dir[a].agent = AGENT_M then memory[a] := latest[a]; endif;
      if m.kind = GET_M then
        dir[a].agent := AGENT_NONE;
      elsif dir[a].agent = AGENT_M then
        dir[a].agent := AGENT_S;
      endif;
      l2_grant(a);
    else
      error "unexpected request";
    endswitch;
  end;

endruleset;

ruleset a: addr_t; wants: 0..1 do

  rule "other agent asks for the line"
    dir[a].phase = DIR_IDLE & (wants = 1 ? dir[a].agent != AGENT_M : dir[a].agent = AGENT_NONE)
  ==>
  var want_m: boolean;
  begin
    want_m := wants = 1;
    dir[a].agent_wants_m := want_m;
    dir[a].for_l1 := false;
    if dir[a].l1 = HOLD_EM | (want_m & dir[a].l1 = HOLD_S) then
      dir[a].phase := DIR_SNOOPING;
      send(snoop, want_m ? SNOOP_INV : SNOOP_DOWN, a, 0, false, 0, false);
    else
      agent_done(a);
    endif;
  end;

endruleset;

ruleset a: addr_t do

  rule "other agent drops the line"
    dir[a].phase = DIR_IDLE & dir[a].agent != AGENT_NONE
  ==>
  begin
    if dir[a].agent = AGENT_M then memory[a] := latest[a]; endif;
    dir[a].agent := AGENT_NONE;
  end;

endruleset;

rule "L2 takes a snoop response"
  snoop_response.count > 0
==>
var m: message_t;
var a: addr_t;
var owner: boolean;
begin
  m := snoop_response.slots[0];
  a := m.addr;
  pop(snoop_response);
  switch m.kind
  case GRANT_ACK:
    if dir[a].phase != DIR_GRANTED | dir[a].l1_id != m.id then error "grant acknowledgement with no grant"; endif;
    dir[a].phase := DIR_IDLE;
    undefine dir[a].l1_wants_m;
    undefine dir[a].l1_id;
    undefine dir[a].for_l1;
  case SRSP_ACK, SRSP_ACK_DATA:
    if dir[a].phase != DIR_SNOOPING then error "snoop response with no snoop"; endif;
    owner := dir[a].l1 = HOLD_EM;
    if m.kind = SRSP_ACK_DATA then
      if !owner & !dir[a].writeback_answers then error "snoop data without ownership"; endif;
      if owner then
        memory[a] := m.value;
        dir[a].put_permitted := true;
        dir[a].writeback_answers := true;
      endif;
    endif;
    if dir[a].agent_wants_m then dir[a].l1 := HOLD_NONE; else dir[a].l1 := HOLD_S; endif;
    agent_done(a);
  else
    error "unexpected snoop response";
  endswitch;
end;

rule "every store has drained"
  forall s: slot_t do store[s].phase = STORE_DONE endforall &
  (load_phase = LOAD_DONE | load_phase = LOAD_IDLE) &
  request.count = 0 & response.count = 0 & snoop.count = 0 & snoop_response.count = 0
==>
begin
end;

------------------------------------------------------------------------------
-- Properties

invariant "single writer or multiple readers"
  forall a: addr_t do
    (holds(a) & (way.state = LINE_M | way.state = LINE_E)) -> dir[a].agent = AGENT_NONE
  endforall;

invariant "a valid copy holds the latest value"
  forall a: addr_t do holds(a) -> way.data = latest[a] endforall;

invariant "every store is applied at most once"
  forall s: slot_t do store[s].applied <= 1 endforall;

invariant "a finished store was applied exactly once"
  forall s: slot_t do store[s].phase = STORE_DONE -> store[s].applied = 1 endforall;

invariant "stores to one line land in program order"
  forall s: slot_t do forall t: slot_t do
    (t < s & store[s].applied > 0) -> store[t].applied > 0
  endforall endforall;

liveness "every store drains"
  forall s: slot_t do store[s].phase = STORE_DONE endforall;
