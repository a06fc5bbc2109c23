-- Flagler-LSU coherence messages

const
  HARTS: 2;
  LINES: 2;
  SB_SLOTS: 2;
  QUEUE: 4;
  -- Holding the acknowledgement for any waiting store reproduces the two-hart cycle
  HOLD_ANY_WAITER: false;
  -- Let a held acknowledgement go at any time, as the 64-cycle bound does
  HOLD_TIMEOUT: false;
  ERRORS: 1;

type
  -- A hart and the line that it writes first share an id, so that swapping
  -- two harts together with their lines is a symmetry of the model. Every
  -- hart and line index is of this one type, because rumur permutes only
  -- arrays indexed by the scalarset itself.
  id_t: scalarset(HARTS);
  position_t: 0..LINES-1;
  -- Values are named per line: the first store by the line's own hart, then
  -- the second store by the other hart
  value_t: enum { VALUE_ZERO, VALUE_OWN, VALUE_OTHER };
  slot_t: 0..SB_SLOTS-1;
  count_t: 0..QUEUE;
  index_t: 0..QUEUE-1;

  line_state_t: enum { LINE_I, LINE_S, LINE_E, LINE_M };

  kind_t: enum {
    GET_S, GET_M, PUT_M,
    DATA_S, DATA_E, DATA_M, PUT_ACK,
    SNOOP_INV, SNOOP_DOWN,
    SRSP_ACK, SRSP_ACK_DATA, GRANT_ACK
  };

  message_t: record
    kind: kind_t;
    addr: id_t;
    value: value_t;
    failed: boolean;
  end;

  channel_t: record
    count: count_t;
    slots: array [index_t] of message_t;
  end;

  mshr_phase_t: enum { MSHR_IDLE, MSHR_WAIT, MSHR_HELD };

  mshr_t: record
    phase: mshr_phase_t;
    want_m: boolean;
    load_waits: boolean;
    store_waits: boolean;
  end;

  store_t: record
    owned: boolean;
    drained: boolean;
    asked: boolean;
  end;

  load_phase_t: enum { LOAD_IDLE, LOAD_WAIT, LOAD_READY, LOAD_DONE };

  load_t: record
    phase: load_phase_t;
    addr: id_t;
  end;

  l1_t: record
    state: array [id_t] of line_state_t;
    data: array [id_t] of value_t;
    mshr: array [id_t] of mshr_t;
    writeback: array [id_t] of boolean;
    writeback_data: array [id_t] of value_t;
    store: array [slot_t] of store_t;
    load: load_t;
  end;

  dir_phase_t: enum { DIR_IDLE, DIR_SNOOPING, DIR_GRANTED };

  dir_t: record
    owned: boolean;
    owner: id_t;
    sharers: array [id_t] of boolean;
    phase: dir_phase_t;
    requester: id_t;
    grant: kind_t;
    pending: 0..HARTS;
    failed: boolean;
  end;

  snooped_t: record
    count: 0..LINES;
    addrs: array [position_t] of id_t;
    owner: array [position_t] of boolean;
  end;

var
  l1: array [id_t] of l1_t;
  dir: array [id_t] of dir_t;
  memory: array [id_t] of value_t;
  latest: array [id_t] of value_t;
  put_permitted: array [id_t] of array [id_t] of boolean;
  writeback_answers: array [id_t] of array [id_t] of boolean;
  snooped: array [id_t] of snooped_t;
  request: array [id_t] of channel_t;
  response: array [id_t] of channel_t;
  snoop: array [id_t] of channel_t;
  snoop_response: array [id_t] of channel_t;
  errors_left: 0..ERRORS;

function other(h: id_t): id_t;
begin
  for k: id_t do
    if k != h then return k; endif;
  endfor;
  error "one hart only";
  return h;
end;

-- Store program: each hart writes its own line, then a fence, then the other line
function store_addr(h: id_t; s: slot_t): id_t;
begin
  if s = 0 then return h; else return other(h); endif;
end;

function store_value(h: id_t; s: slot_t): value_t;
begin
  if s = 0 then return VALUE_OWN; else return VALUE_OTHER; endif;
end;

procedure push(var c: channel_t; m: message_t);
begin
  if c.count = QUEUE then error "channel overflow"; endif;
  c.slots[c.count] := m;
  c.count := c.count + 1;
end;

procedure remove(var c: channel_t; i: index_t);
begin
  for j: index_t do
    if j >= i & j < c.count - 1 then c.slots[j] := c.slots[j + 1]; endif;
  endfor;
  c.count := c.count - 1;
  undefine c.slots[c.count];
end;

procedure send(var c: channel_t; kind: kind_t; a: id_t; v: value_t; with_value: boolean; err: boolean);
var m: message_t;
begin
  m.kind := kind;
  m.addr := a;
  if with_value then m.value := v; else undefine m.value; endif;
  m.failed := err;
  push(c, m);
end;

-- A store may drain when every older epoch has drained
function may_drain(h: id_t; s: slot_t): boolean;
begin
  if l1[h].store[s].drained then return false; endif;
  for t: slot_t do
    if t < s & !l1[h].store[t].drained then return false; endif;
  endfor;
  return true;
end;

function store_slot(h: id_t; a: id_t): slot_t;
begin
  for s: slot_t do
    if store_addr(h, s) = a then return s; endif;
  endfor;
  error "no store for line";
  return 0;
end;

-- Whether the oldest operation still waits on a granted line
function holds_ack(h: id_t; a: id_t): boolean;
var s: slot_t;
begin
  s := store_slot(h, a);
  if l1[h].load.phase = LOAD_READY & l1[h].load.addr = a then return true; endif;
  if l1[h].mshr[a].store_waits & !l1[h].store[s].drained then
    if HOLD_ANY_WAITER | may_drain(h, s) then return true; endif;
  endif;
  return false;
end;

procedure free_mshr(h: id_t; a: id_t);
begin
  l1[h].mshr[a].phase := MSHR_IDLE;
  undefine l1[h].mshr[a].want_m;
  undefine l1[h].mshr[a].load_waits;
  undefine l1[h].mshr[a].store_waits;
end;

procedure acknowledge(h: id_t; a: id_t);
begin
  send(snoop_response[h], GRANT_ACK, a, VALUE_ZERO, false, false);
  free_mshr(h, a);
end;

procedure lose_ownership(h: id_t; a: id_t);
begin
  for s: slot_t do
    if store_addr(h, s) = a then l1[h].store[s].owned := false; endif;
  endfor;
end;

procedure drop_line(h: id_t; a: id_t);
begin
  l1[h].state[a] := LINE_I;
  undefine l1[h].data[a];
  lose_ownership(h, a);
end;

procedure open_mshr(h: id_t; a: id_t; want_m: boolean; load: boolean; store: boolean);
begin
  l1[h].mshr[a].phase := MSHR_WAIT;
  l1[h].mshr[a].want_m := want_m;
  l1[h].mshr[a].load_waits := load;
  l1[h].mshr[a].store_waits := store;
  if want_m then
    send(request[h], GET_M, a, VALUE_ZERO, false, false);
  else
    send(request[h], GET_S, a, VALUE_ZERO, false, false);
  endif;
end;

procedure snoop_hart(h: id_t; kind: kind_t; a: id_t; owner: boolean);
begin
  send(snoop[h], kind, a, VALUE_ZERO, false, false);
  snooped[h].addrs[snooped[h].count] := a;
  snooped[h].owner[snooped[h].count] := owner;
  snooped[h].count := snooped[h].count + 1;
end;

procedure grant(a: id_t);
var h: id_t;
begin
  h := dir[a].requester;
  if dir[a].failed then
    send(response[h], DATA_S, a, VALUE_ZERO, false, true);
  else
    send(response[h], dir[a].grant, a, memory[a], true, false);
  endif;
  dir[a].phase := DIR_GRANTED;
  undefine dir[a].pending;
end;

-- Clear the permission to answer with data once no writeback entry or data
-- answer for the line is left, so that stale flags do not split states
procedure forget_writeback(h: id_t; a: id_t);
begin
  if !l1[h].writeback[a] &
     !exists i: index_t do
       i < snoop_response[h].count & snoop_response[h].slots[i].kind = SRSP_ACK_DATA &
       snoop_response[h].slots[i].addr = a
     endexists then
    writeback_answers[h][a] := false;
  endif;
end;

function holds_line(h: id_t; a: id_t): boolean;
begin
  return (dir[a].owned & dir[a].owner = h) | dir[a].sharers[h];
end;

startstate
begin
  for h: id_t do
    for a: id_t do
      l1[h].state[a] := LINE_I;
      undefine l1[h].data[a];
      free_mshr(h, a);
      l1[h].writeback[a] := false;
      undefine l1[h].writeback_data[a];
      put_permitted[h][a] := false;
      writeback_answers[h][a] := false;
    endfor;
    for s: slot_t do
      l1[h].store[s].owned := false;
      l1[h].store[s].drained := false;
      l1[h].store[s].asked := false;
    endfor;
    l1[h].load.phase := LOAD_IDLE;
    undefine l1[h].load.addr;
    snooped[h].count := 0;
    undefine snooped[h].addrs;
    undefine snooped[h].owner;
    request[h].count := 0;
    undefine request[h].slots;
    response[h].count := 0;
    undefine response[h].slots;
    snoop[h].count := 0;
    undefine snoop[h].slots;
    snoop_response[h].count := 0;
    undefine snoop_response[h].slots;
  endfor;
  for a: id_t do
    dir[a].owned := false;
    undefine dir[a].owner;
    for h: id_t do dir[a].sharers[h] := false; endfor;
    dir[a].phase := DIR_IDLE;
    undefine dir[a].requester;
    undefine dir[a].grant;
    undefine dir[a].pending;
    undefine dir[a].failed;
    memory[a] := VALUE_ZERO;
    latest[a] := VALUE_ZERO;
  endfor;
  errors_left := ERRORS;
end;

------------------------------------------------------------------------------
-- L1 side

ruleset h: id_t; a: id_t do

  rule "load issues"
    l1[h].load.phase = LOAD_IDLE
  ==>
  begin
    l1[h].load.addr := a;
    if l1[h].state[a] != LINE_I then
      l1[h].load.phase := LOAD_READY;
    elsif l1[h].mshr[a].phase = MSHR_WAIT then
      l1[h].mshr[a].load_waits := true;
      l1[h].load.phase := LOAD_WAIT;
    elsif l1[h].mshr[a].phase = MSHR_IDLE & !l1[h].writeback[a] then
      open_mshr(h, a, false, true, false);
      l1[h].load.phase := LOAD_WAIT;
    else
      undefine l1[h].load.addr;
    endif;
  end;

  rule "store probes or asks for ownership"
    !l1[h].store[store_slot(h, a)].drained & !l1[h].store[store_slot(h, a)].owned &
    l1[h].mshr[a].phase = MSHR_IDLE & !l1[h].writeback[a] &
    (!l1[h].store[store_slot(h, a)].asked | may_drain(h, store_slot(h, a)))
  ==>
  var s: slot_t;
  begin
    s := store_slot(h, a);
    l1[h].store[s].asked := true;
    if l1[h].state[a] = LINE_M | l1[h].state[a] = LINE_E then
      l1[h].store[s].owned := true;
    else
      open_mshr(h, a, true, false, true);
    endif;
  end;

  rule "store drains"
    may_drain(h, store_slot(h, a)) & l1[h].store[store_slot(h, a)].owned
  ==>
  var s: slot_t;
  begin
    s := store_slot(h, a);
    if l1[h].state[a] != LINE_M & l1[h].state[a] != LINE_E then
      error "owned store without ownership";
    endif;
    l1[h].state[a] := LINE_M;
    l1[h].data[a] := store_value(h, s);
    latest[a] := store_value(h, s);
    l1[h].store[s].drained := true;
    l1[h].store[s].owned := false;
    if l1[h].mshr[a].phase = MSHR_HELD & !holds_ack(h, a) then acknowledge(h, a); endif;
  end;

  rule "load reads"
    l1[h].load.phase = LOAD_READY & l1[h].load.addr = a & l1[h].state[a] != LINE_I
  ==>
  begin
    if l1[h].data[a] != latest[a] then error "load reads a stale value"; endif;
    l1[h].load.phase := LOAD_DONE;
    undefine l1[h].load.addr;
    if l1[h].mshr[a].phase = MSHR_HELD & !holds_ack(h, a) then acknowledge(h, a); endif;
  end;

  rule "load misses again after losing the line"
    l1[h].load.phase = LOAD_READY & l1[h].load.addr = a & l1[h].state[a] = LINE_I &
    l1[h].mshr[a].phase != MSHR_HELD & !l1[h].writeback[a]
  ==>
  begin
    if l1[h].mshr[a].phase = MSHR_WAIT then
      l1[h].mshr[a].load_waits := true;
    else
      open_mshr(h, a, false, true, false);
    endif;
    l1[h].load.phase := LOAD_WAIT;
  end;

  rule "load is flushed"
    (l1[h].load.phase = LOAD_WAIT | l1[h].load.phase = LOAD_READY) & l1[h].load.addr = a
  ==>
  begin
    l1[h].load.phase := LOAD_DONE;
    undefine l1[h].load.addr;
    if l1[h].mshr[a].phase = MSHR_WAIT then l1[h].mshr[a].load_waits := false; endif;
    if l1[h].mshr[a].phase = MSHR_HELD & !holds_ack(h, a) then acknowledge(h, a); endif;
  end;

  rule "held acknowledgement times out"
    HOLD_TIMEOUT & l1[h].mshr[a].phase = MSHR_HELD
  ==>
  begin
    acknowledge(h, a);
  end;

  rule "line is evicted"
    l1[h].state[a] != LINE_I & l1[h].mshr[a].phase != MSHR_HELD
  ==>
  begin
    if l1[h].state[a] = LINE_M then
      l1[h].writeback[a] := true;
      l1[h].writeback_data[a] := l1[h].data[a];
      send(request[h], PUT_M, a, l1[h].data[a], true, false);
    endif;
    drop_line(h, a);
  end;

endruleset;

ruleset h: id_t do

  rule "L1 takes a response"
    response[h].count > 0
  ==>
  var m: message_t;
  var a: id_t;
  begin
    m := response[h].slots[0];
    a := m.addr;
    remove(response[h], 0);
    switch m.kind
    case PUT_ACK:
      if !l1[h].writeback[a] then error "Put acknowledgement without a writeback"; endif;
      l1[h].writeback[a] := false;
      undefine l1[h].writeback_data[a];
      forget_writeback(h, a);
    case DATA_S, DATA_E, DATA_M:
      if l1[h].mshr[a].phase != MSHR_WAIT then error "grant without a waiting MSHR"; endif;
      if m.failed then
        if l1[h].load.phase = LOAD_WAIT & l1[h].load.addr = a then
          l1[h].load.phase := LOAD_DONE;
          undefine l1[h].load.addr;
        endif;
        acknowledge(h, a);
      else
        if m.value != latest[a] then error "fill carries a stale value"; endif;
        if l1[h].mshr[a].want_m & m.kind != DATA_M then error "GetM granted without M"; endif;
        l1[h].data[a] := m.value;
        l1[h].state[a] := (m.kind = DATA_S) ? LINE_S : ((m.kind = DATA_E) ? LINE_E : LINE_M);
        if l1[h].mshr[a].store_waits then
          l1[h].store[store_slot(h, a)].owned := true;
        endif;
        if l1[h].load.phase = LOAD_WAIT & l1[h].load.addr = a then
          l1[h].load.phase := LOAD_READY;
        endif;
        l1[h].mshr[a].phase := MSHR_HELD;
        if !holds_ack(h, a) then acknowledge(h, a); endif;
      endif;
    else
      error "unexpected response";
    endswitch;
  end;

  rule "L1 answers a snoop"
    snoop[h].count > 0 & snoop_response[h].count < QUEUE
  ==>
  var m: message_t;
  var a: id_t;
  begin
    m := snoop[h].slots[0];
    a := m.addr;
    remove(snoop[h], 0);
    if m.kind != SNOOP_INV & m.kind != SNOOP_DOWN then error "unexpected snoop"; endif;
    if l1[h].mshr[a].phase = MSHR_HELD then error "snoop between a grant and its acknowledgement"; endif;
    if l1[h].state[a] = LINE_M then
      send(snoop_response[h], SRSP_ACK_DATA, a, l1[h].data[a], true, false);
    elsif l1[h].state[a] = LINE_I & l1[h].writeback[a] then
      send(snoop_response[h], SRSP_ACK_DATA, a, l1[h].writeback_data[a], true, false);
    else
      send(snoop_response[h], SRSP_ACK, a, VALUE_ZERO, false, false);
    endif;
    if l1[h].state[a] != LINE_I then
      if m.kind = SNOOP_INV then
        drop_line(h, a);
      else
        l1[h].state[a] := LINE_S;
        lose_ownership(h, a);
      endif;
    endif;
  end;

endruleset;

------------------------------------------------------------------------------
-- Directory side

ruleset h: id_t; i: index_t do

  rule "L2 serves a request"
    i < request[h].count &
    dir[request[h].slots[i].addr].phase = DIR_IDLE &
    forall j: index_t do j < i -> request[h].slots[j].addr != request[h].slots[i].addr endforall
  ==>
  var m: message_t;
  var a: id_t;
  var err: boolean;
  begin
    m := request[h].slots[i];
    a := m.addr;
    remove(request[h], i);
    switch m.kind
    case PUT_M:
      writeback_answers[h][a] := true;
      if dir[a].owned & dir[a].owner = h then
        memory[a] := m.value;
        dir[a].owned := false;
        undefine dir[a].owner;
      elsif put_permitted[h][a] then
        put_permitted[h][a] := false;
      else
        error "PutM from a hart that is not the owner";
      endif;
      send(response[h], PUT_ACK, a, VALUE_ZERO, false, false);
    case GET_S, GET_M:
      put_permitted[h][a] := false;
      writeback_answers[h][a] := false;
      -- A Get from a recorded holder means it dropped a clean copy
      if dir[a].owned & dir[a].owner = h then
        dir[a].owned := false;
        undefine dir[a].owner;
      endif;
      dir[a].sharers[h] := false;
      dir[a].requester := h;
      dir[a].pending := 0;
      dir[a].failed := false;
      if m.kind = GET_S then
        if dir[a].owned then
          snoop_hart(dir[a].owner, SNOOP_DOWN, a, true);
          dir[a].pending := 1;
          dir[a].sharers[dir[a].owner] := true;
          dir[a].owned := false;
          undefine dir[a].owner;
        endif;
        if exists k: id_t do dir[a].sharers[k] endexists then
          dir[a].sharers[h] := true;
          dir[a].grant := DATA_S;
        else
          dir[a].owned := true;
          dir[a].owner := h;
          dir[a].grant := DATA_E;
        endif;
      else
        for k: id_t do
          if dir[a].sharers[k] then
            snoop_hart(k, SNOOP_INV, a, false);
            dir[a].pending := dir[a].pending + 1;
            dir[a].sharers[k] := false;
          endif;
        endfor;
        if dir[a].owned then
          snoop_hart(dir[a].owner, SNOOP_INV, a, true);
          dir[a].pending := dir[a].pending + 1;
        endif;
        dir[a].owned := true;
        dir[a].owner := h;
        dir[a].grant := DATA_M;
      endif;
      if dir[a].pending = 0 then grant(a); else dir[a].phase := DIR_SNOOPING; endif;
    else
      error "unexpected request";
    endswitch;
  end;

endruleset;

-- A failing Get grants nothing and leaves the directory as it was
ruleset h: id_t do

  rule "L2 fails a read"
    errors_left > 0 & request[h].count > 0 & request[h].slots[0].kind = GET_S &
    dir[request[h].slots[0].addr].phase = DIR_IDLE
  ==>
  var a: id_t;
  begin
    a := request[h].slots[0].addr;
    remove(request[h], 0);
    errors_left := errors_left - 1;
    put_permitted[h][a] := false;
    writeback_answers[h][a] := false;
    if dir[a].owned & dir[a].owner = h then
      dir[a].owned := false;
      undefine dir[a].owner;
    endif;
    dir[a].sharers[h] := false;
    dir[a].requester := h;
    dir[a].failed := true;
    grant(a);
  end;

  rule "L2 takes a snoop response"
    snoop_response[h].count > 0
  ==>
  var m: message_t;
  var a: id_t;
  var owner: boolean;
  begin
    m := snoop_response[h].slots[0];
    a := m.addr;
    remove(snoop_response[h], 0);
    switch m.kind
    case GRANT_ACK:
      if dir[a].phase != DIR_GRANTED | dir[a].requester != h then error "grant acknowledgement with no grant"; endif;
      dir[a].phase := DIR_IDLE;
      undefine dir[a].requester;
      undefine dir[a].grant;
      undefine dir[a].failed;
    case SRSP_ACK, SRSP_ACK_DATA:
      if snooped[h].count = 0 then error "snoop response with no snoop"; endif;
      if snooped[h].addrs[0] != a then error "snoop response out of order"; endif;
      owner := snooped[h].owner[0];
      if snooped[h].count > 1 then
        snooped[h].addrs[0] := snooped[h].addrs[1];
        snooped[h].owner[0] := snooped[h].owner[1];
      endif;
      snooped[h].count := snooped[h].count - 1;
      undefine snooped[h].addrs[snooped[h].count];
      undefine snooped[h].owner[snooped[h].count];
      if m.kind = SRSP_ACK_DATA then
        -- A writeback entry answers with data until its Put acknowledgement arrives
        if !owner & !writeback_answers[h][a] then error "snoop data without ownership"; endif;
        if owner then
          memory[a] := m.value;
          put_permitted[h][a] := l1[h].writeback[a];
          writeback_answers[h][a] := l1[h].writeback[a];
        endif;
      endif;
      forget_writeback(h, a);
      if dir[a].phase != DIR_SNOOPING then error "snoop response for an idle line"; endif;
      dir[a].pending := dir[a].pending - 1;
      if dir[a].pending = 0 then grant(a); endif;
    else
      error "unexpected snoop response";
    endswitch;
  end;

endruleset;

rule "every store has drained"
  forall h: id_t do forall s: slot_t do l1[h].store[s].drained endforall endforall &
  forall h: id_t do l1[h].load.phase = LOAD_DONE | l1[h].load.phase = LOAD_IDLE endforall &
  forall h: id_t do request[h].count = 0 & response[h].count = 0 & snoop[h].count = 0 & snoop_response[h].count = 0 endforall
==>
begin
  -- Quiescent end state
end;

------------------------------------------------------------------------------
-- Properties

invariant "single writer or multiple readers"
  forall a: id_t do
    forall h: id_t do
      forall k: id_t do
        h != k & (l1[h].state[a] = LINE_M | l1[h].state[a] = LINE_E) -> l1[k].state[a] = LINE_I
      endforall
    endforall
  endforall;

invariant "every valid copy holds the latest value"
  forall a: id_t do
    forall h: id_t do
      l1[h].state[a] != LINE_I -> l1[h].data[a] = latest[a]
    endforall
  endforall;

invariant "memory is current when no hart owns the line"
  forall a: id_t do
    (forall h: id_t do l1[h].state[a] != LINE_M & !l1[h].writeback[a] endforall &
     forall h: id_t do snoop_response[h].count = 0 endforall)
    -> memory[a] = latest[a]
  endforall;

-- 2+2W with fence w,w on both harts: each line ending with its own hart's store is forbidden
invariant "stores keep fence order"
  (forall h: id_t do forall s: slot_t do l1[h].store[s].drained endforall endforall)
  -> !forall a: id_t do latest[a] = VALUE_OWN endforall;

liveness "every store drains"
  forall h: id_t do forall s: slot_t do l1[h].store[s].drained endforall endforall;
