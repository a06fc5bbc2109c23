-- Flagler-LSU two-hart memory ordering

const
  -- Litmus shape: 0 MP, 1 CoRR, 2 SB, 3 LR/SC increment, 4 MP with LR.aq,
  -- 5 CoRR on a line the reader wrote, 6 MP with FENCE.TSO
  SHAPE: 0;
  LOCKOUT: 2;
  -- Rules that the variants drop one at a time
  LOAD_ORDER: true;
  FENCE_ORDER: true;
  ACQUIRE_ORDER: true;
  PIPE_MARKS: true;
  EVICTION_MARKS: true;
  ABSENT_SNOOP_MARKS: true;
  FENCE_EPOCHS: true;
  FENCE_DRAIN: true;
  LOCKOUT_WAIT: true;

  HARTS: 2;
  LINES: 2;
  OPS: 4;
  SB_SLOTS: 2;
  LINE_X: 0;
  LINE_Y: 1;

type
  hart_t: 0..HARTS-1;
  addr_t: 0..LINES-1;
  value_t: 0..2;
  op_t: 0..OPS-1;
  pc_t: 0..OPS;
  slot_t: 0..SB_SLOTS-1;
  sb_count_t: 0..SB_SLOTS;
  epoch_t: 0..2;
  window_t: 0..LOCKOUT;

  op_kind_t: enum {
    OP_NONE, OP_LOAD, OP_STORE, OP_FENCE_WW, OP_FENCE_RR, OP_FENCE_WR, OP_FENCE_TSO,
    OP_LR, OP_LR_AQ, OP_SC
  };

  load_phase_t: enum { LOAD_IDLE, LOAD_PIPE, LOAD_DONE };

  load_t: record
    phase: load_phase_t;
    value: value_t;
    marked: boolean;
  end;

  line_state_t: enum { LINE_I, LINE_S, LINE_E, LINE_M };
  mshr_phase_t: enum { MSHR_IDLE, MSHR_WAIT, MSHR_HELD };
  request_t: enum { REQ_NONE, GET_S, GET_M, PUT_M };
  response_t: enum { RESP_NONE, DATA_S, DATA_E, DATA_M, PUT_ACK };
  snoop_t: enum { SNOOP_NONE, SNOOP_INV, SNOOP_DOWN };
  snoop_response_t: enum { SRSP_NONE, SRSP_ACK, SRSP_ACK_DATA, GRANT_ACK };

  -- One line of one L1 with its MSHR, writeback entry and one message slot per
  -- channel. A line never has two messages in one channel at once.
  line_t: record
    state: line_state_t;
    data: value_t;
    mshr: mshr_phase_t;
    want_m: boolean;
    writeback: boolean;
    writeback_data: value_t;
    request: request_t;
    request_data: value_t;
    response: response_t;
    response_data: value_t;
    snoop: snoop_t;
    snoop_owner: boolean;
    snoop_response: snoop_response_t;
    snoop_response_data: value_t;
    snoop_response_owner: boolean;
  end;

  entry_t: record
    addr: addr_t;
    value: value_t;
    epoch: epoch_t;
  end;

  hart_state_t: record
    line: array [addr_t] of line_t;
    head: pc_t;
    load: array [op_t] of load_t;
    sb: array [slot_t] of entry_t;
    sb_count: sb_count_t;
    epoch: epoch_t;
    reserved: boolean;
    window: window_t;
    written_since_lr: boolean;
  end;

  dir_phase_t: enum { DIR_IDLE, DIR_SNOOPING, DIR_GRANTED };

  dir_t: record
    owned: boolean;
    owner: hart_t;
    sharers: array [hart_t] of boolean;
    phase: dir_phase_t;
    requester: hart_t;
    grant: response_t;
    pending: 0..HARTS;
  end;

var
  hart: array [hart_t] of hart_state_t;
  dir: array [addr_t] of dir_t;
  memory: array [addr_t] of value_t;
  latest: array [addr_t] of value_t;
  first_value: array [addr_t] of value_t;

------------------------------------------------------------------------------
-- Programs

function program_length(h: hart_t): pc_t;
begin
  if SHAPE = 3 | (SHAPE = 4 & h = 1) then return 2; endif;
  if SHAPE = 5 then return h = 0 ? 1 : 4; endif;
  return 3;
end;

function op_kind(h: hart_t; i: op_t): op_kind_t;
begin
  if i >= program_length(h) then return OP_NONE; endif;
  if SHAPE = 6 then
    -- sd x; fence.tso; sd y || ld y; fence.tso; ld x
    if i = 1 then return OP_FENCE_TSO;
    elsif h = 0 then return OP_STORE;
    else return OP_LOAD;
    endif;
  elsif SHAPE = 0 | SHAPE = 4 then
    -- sd x; fence w,w; sd y || ld y; fence r,r; ld x (or lr.aq y; ld x)
    if h = 0 then
      if i = 1 then return OP_FENCE_WW; else return OP_STORE; endif;
    elsif SHAPE = 4 then
      if i = 0 then return OP_LR_AQ; else return OP_LOAD; endif;
    else
      if i = 1 then return OP_FENCE_RR; else return OP_LOAD; endif;
    endif;
  elsif SHAPE = 1 then
    -- sd x; fence w,w; sd x || ld y; ld x; ld x
    if h = 0 then
      if i = 1 then return OP_FENCE_WW; else return OP_STORE; endif;
    else
      return OP_LOAD;
    endif;
  elsif SHAPE = 2 then
    -- sd x; fence w,r; ld y || sd y; fence w,r; ld x
    if i = 0 then return OP_STORE;
    elsif i = 1 then return OP_FENCE_WR;
    else return OP_LOAD;
    endif;
  elsif SHAPE = 5 then
    -- sd x || sd x; ld y; ld x; ld x
    if i = 0 then return OP_STORE; else return OP_LOAD; endif;
  else
    -- lr x; sc x, retried until the SC succeeds
    if i = 0 then return OP_LR; else return OP_SC; endif;
  endif;
end;

function op_addr(h: hart_t; i: op_t): addr_t;
begin
  if SHAPE = 0 | SHAPE = 4 | SHAPE = 6 then
    if (h = 0) = (i = 0) then return LINE_X; else return LINE_Y; endif;
  elsif SHAPE = 2 then
    if (h = 0) = (i = 0) then return LINE_X; else return LINE_Y; endif;
  elsif SHAPE = 1 & h = 1 & i = 0 | SHAPE = 5 & h = 1 & i = 1 then
    return LINE_Y;
  else
    return LINE_X;
  endif;
end;

function op_data(h: hart_t; i: op_t): value_t;
begin
  if SHAPE = 1 & i = 2 | SHAPE = 5 & h = 0 then return 2; endif;
  return 1;
end;

function is_load(h: hart_t; i: op_t): boolean;
begin
  return op_kind(h, i) = OP_LOAD;
end;

-- Whether an older store of the load's own hart to its line has not drained
function store_ahead(h: hart_t; i: op_t): boolean;
begin
  for j: op_t do
    if j >= hart[h].head & j < i & op_kind(h, j) = OP_STORE & op_addr(h, j) = op_addr(h, i) then
      return true;
    endif;
  endfor;
  for s: slot_t do
    if s < hart[h].sb_count & hart[h].sb[s].addr = op_addr(h, i) then return true; endif;
  endfor;
  return false;
end;

-- Value of the youngest older store to the load's line, from the store buffer
-- or the store queue
function forwarded(h: hart_t; i: op_t): value_t;
var found: boolean;
var v: value_t;
begin
  found := false;
  for s: slot_t do
    if s < hart[h].sb_count & hart[h].sb[s].addr = op_addr(h, i) then
      v := hart[h].sb[s].value;
      found := true;
    endif;
  endfor;
  for j: op_t do
    if j >= hart[h].head & j < i & op_kind(h, j) = OP_STORE & op_addr(h, j) = op_addr(h, i) then
      v := op_data(h, j);
      found := true;
    endif;
  endfor;
  if !found then error "nothing to forward"; endif;
  return v;
end;

-- Position of a value of a line in its coherence order
function position(a: addr_t; v: value_t): 0..2;
begin
  if v = 0 then return 0; endif;
  if v = first_value[a] then return 1; endif;
  return 2;
end;

------------------------------------------------------------------------------
-- L1 helpers

function readable(h: hart_t; a: addr_t): boolean;
begin
  return hart[h].line[a].state != LINE_I & hart[h].line[a].mshr != MSHR_WAIT;
end;

function owns(h: hart_t; a: addr_t): boolean;
begin
  return hart[h].line[a].state = LINE_M | hart[h].line[a].state = LINE_E;
end;

-- A new Get needs a free MSHR, no writeback and a free request slot
function may_request(h: hart_t; a: addr_t): boolean;
begin
  return hart[h].line[a].mshr = MSHR_IDLE & !hart[h].line[a].writeback &
         hart[h].line[a].request = REQ_NONE;
end;

-- A store-buffer entry may drain when no older entry is in an older epoch or
-- on the same line
function may_drain(h: hart_t; s: slot_t): boolean;
begin
  if s >= hart[h].sb_count then return false; endif;
  for t: slot_t do
    if t < s & (hart[h].sb[t].epoch != hart[h].sb[s].epoch | hart[h].sb[t].addr = hart[h].sb[s].addr) then
      return false;
    endif;
  endfor;
  return true;
end;

function is_lr(k: op_kind_t): boolean;
begin
  return k = OP_LR | k = OP_LR_AQ;
end;

-- The lock-out window holds the line of the hart's LR
function window_holds(h: hart_t; a: addr_t): boolean;
begin
  return hart[h].window > 0 & a = op_addr(h, 0);
end;

-- Whether the oldest operation waits for a line just granted
function holds_ack(h: hart_t; a: addr_t): boolean;
var k: op_kind_t;
begin
  if hart[h].head < program_length(h) then
    k := op_kind(h, hart[h].head);
    if op_addr(h, hart[h].head) = a then
      if k = OP_LOAD & hart[h].load[hart[h].head].phase = LOAD_IDLE &
         hart[h].line[a].state != LINE_I then
        return true;
      endif;
      if is_lr(k) & hart[h].sb_count = 0 & owns(h, a) then return true; endif;
    endif;
  endif;
  for s: slot_t do
    if may_drain(h, s) & hart[h].sb[s].addr = a & owns(h, a) then return true; endif;
  endfor;
  return false;
end;

procedure open_mshr(h: hart_t; a: addr_t; want_m: boolean);
begin
  hart[h].line[a].mshr := MSHR_WAIT;
  hart[h].line[a].want_m := want_m;
  hart[h].line[a].request := want_m ? GET_M : GET_S;
end;

procedure free_mshr(h: hart_t; a: addr_t);
begin
  hart[h].line[a].mshr := MSHR_IDLE;
  undefine hart[h].line[a].want_m;
end;

procedure send_grant_ack(h: hart_t; a: addr_t);
begin
  if hart[h].line[a].snoop_response != SRSP_NONE then error "snoop response slot busy"; endif;
  hart[h].line[a].snoop_response := GRANT_ACK;
  free_mshr(h, a);
end;

-- Mark uncommitted loads of the line that have read it
procedure mark_loads(h: hart_t; a: addr_t);
begin
  for i: op_t do
    if i >= hart[h].head & is_load(h, i) & op_addr(h, i) = a then
      if hart[h].load[i].phase = LOAD_DONE | (PIPE_MARKS & hart[h].load[i].phase = LOAD_PIPE) then
        hart[h].load[i].marked := true;
      endif;
    endif;
  endfor;
end;

procedure clear_load(h: hart_t; i: op_t);
begin
  hart[h].load[i].phase := LOAD_IDLE;
  undefine hart[h].load[i].value;
  undefine hart[h].load[i].marked;
end;

-- Flush from the oldest marked load younger than i, on line a or on any line
procedure flush_marked(h: hart_t; i: op_t; a: addr_t; any_line: boolean);
var found: boolean;
begin
  found := false;
  for j: op_t do
    if j > i & is_load(h, j) & (any_line | op_addr(h, j) = a) then
      if hart[h].load[j].phase != LOAD_IDLE then
        if hart[h].load[j].marked then found := true; endif;
      endif;
    endif;
    if found & is_load(h, j) then clear_load(h, j); endif;
  endfor;
end;

procedure lose_line(h: hart_t; a: addr_t; snooped: boolean);
begin
  if snooped & (ABSENT_SNOOP_MARKS | hart[h].line[a].state != LINE_I) | !snooped & EVICTION_MARKS then
    mark_loads(h, a);
  endif;
  hart[h].line[a].state := LINE_I;
  undefine hart[h].line[a].data;
  if a = op_addr(h, 0) then hart[h].reserved := false; endif;
end;

-- Record a write in coherence order and against every other hart's LR
procedure performed(h: hart_t; a: addr_t; v: value_t);
begin
  latest[a] := v;
  if isundefined(first_value[a]) then first_value[a] := v; endif;
  for k: hart_t do
    if k != h & !isundefined(hart[k].written_since_lr) & op_addr(k, 0) = a then
      hart[k].written_since_lr := true;
    endif;
  endfor;
end;

------------------------------------------------------------------------------
-- Directory helpers

procedure snoop_hart(k: hart_t; kind: snoop_t; a: addr_t; owner: boolean);
begin
  if hart[k].line[a].snoop != SNOOP_NONE then error "snoop slot busy"; endif;
  hart[k].line[a].snoop := kind;
  hart[k].line[a].snoop_owner := owner;
  dir[a].pending := dir[a].pending + 1;
end;

procedure grant(a: addr_t);
var h: hart_t;
begin
  h := dir[a].requester;
  if hart[h].line[a].response != RESP_NONE then error "response slot busy"; endif;
  hart[h].line[a].response := dir[a].grant;
  hart[h].line[a].response_data := memory[a];
  dir[a].phase := DIR_GRANTED;
  undefine dir[a].grant;
  undefine dir[a].pending;
end;

------------------------------------------------------------------------------
-- Start

startstate
begin
  for h: hart_t do
    for a: addr_t do
      hart[h].line[a].state := LINE_I;
      undefine hart[h].line[a].data;
      free_mshr(h, a);
      hart[h].line[a].writeback := false;
      undefine hart[h].line[a].writeback_data;
      hart[h].line[a].request := REQ_NONE;
      undefine hart[h].line[a].request_data;
      hart[h].line[a].response := RESP_NONE;
      undefine hart[h].line[a].response_data;
      hart[h].line[a].snoop := SNOOP_NONE;
      undefine hart[h].line[a].snoop_owner;
      hart[h].line[a].snoop_response := SRSP_NONE;
      undefine hart[h].line[a].snoop_response_data;
      undefine hart[h].line[a].snoop_response_owner;
    endfor;
    hart[h].head := 0;
    for i: op_t do
      if is_load(h, i) | is_lr(op_kind(h, i)) then
        clear_load(h, i);
      else
        undefine hart[h].load[i];
      endif;
    endfor;
    undefine hart[h].sb;
    hart[h].sb_count := 0;
    hart[h].epoch := 0;
    hart[h].reserved := false;
    hart[h].window := 0;
    undefine hart[h].written_since_lr;
  endfor;
  for a: addr_t do
    dir[a].owned := false;
    undefine dir[a].owner;
    for h: hart_t do dir[a].sharers[h] := false; endfor;
    dir[a].phase := DIR_IDLE;
    undefine dir[a].requester;
    undefine dir[a].grant;
    undefine dir[a].pending;
    memory[a] := 0;
    latest[a] := 0;
    undefine first_value[a];
  endfor;
end;

------------------------------------------------------------------------------
-- Load queue

ruleset h: hart_t; i: op_t do

  rule "load reads the L1"
    i >= hart[h].head & is_load(h, i) & hart[h].load[i].phase = LOAD_IDLE &
    readable(h, op_addr(h, i)) & !store_ahead(h, i)
  ==>
  begin
    hart[h].load[i].phase := LOAD_PIPE;
    hart[h].load[i].value := hart[h].line[op_addr(h, i)].data;
    hart[h].load[i].marked := false;
  end;

  rule "load forwards from an older store"
    i >= hart[h].head & is_load(h, i) & hart[h].load[i].phase = LOAD_IDLE &
    store_ahead(h, i)
  ==>
  begin
    hart[h].load[i].phase := LOAD_PIPE;
    hart[h].load[i].value := forwarded(h, i);
    hart[h].load[i].marked := false;
  end;

  rule "load misses"
    i >= hart[h].head & is_load(h, i) & hart[h].load[i].phase = LOAD_IDLE &
    hart[h].line[op_addr(h, i)].state = LINE_I & may_request(h, op_addr(h, i)) &
    !store_ahead(h, i)
  ==>
  begin
    open_mshr(h, op_addr(h, i), false);
  end;

  -- Completion flushes from the oldest marked younger load to the same line
  rule "load completes"
    i >= hart[h].head & is_load(h, i) & hart[h].load[i].phase = LOAD_PIPE
  ==>
  begin
    hart[h].load[i].phase := LOAD_DONE;
    if LOAD_ORDER then flush_marked(h, i, op_addr(h, i), false); endif;
  end;

endruleset;

------------------------------------------------------------------------------
-- Commit, fences and atomics at the head of the ROB

ruleset h: hart_t do

  rule "load commits"
    hart[h].head < program_length(h) & op_kind(h, hart[h].head) = OP_LOAD &
    hart[h].load[hart[h].head].phase = LOAD_DONE
  ==>
  begin
    undefine hart[h].load[hart[h].head].marked;
    hart[h].head := hart[h].head + 1;
  end;

  rule "store commits to the store buffer"
    hart[h].head < program_length(h) & op_kind(h, hart[h].head) = OP_STORE &
    hart[h].sb_count < SB_SLOTS
  ==>
  var i: op_t;
  var n: sb_count_t;
  begin
    i := hart[h].head;
    n := hart[h].sb_count;
    if n > 0 & hart[h].sb[n - 1].addr = op_addr(h, i) & hart[h].sb[n - 1].epoch = hart[h].epoch then
      hart[h].sb[n - 1].value := op_data(h, i);
    else
      hart[h].sb[n].addr := op_addr(h, i);
      hart[h].sb[n].value := op_data(h, i);
      hart[h].sb[n].epoch := hart[h].epoch;
      hart[h].sb_count := n + 1;
    endif;
    hart[h].head := i + 1;
  end;

  rule "fence w,w starts an epoch"
    hart[h].head < program_length(h) & op_kind(h, hart[h].head) = OP_FENCE_WW
  ==>
  begin
    if FENCE_EPOCHS then hart[h].epoch := hart[h].epoch + 1; endif;
    hart[h].head := hart[h].head + 1;
  end;

  -- A fence with R in its successor set flushes from the oldest marked load
  rule "fence r,r or w,r completes"
    hart[h].head < program_length(h) &
    (op_kind(h, hart[h].head) = OP_FENCE_RR |
     op_kind(h, hart[h].head) = OP_FENCE_WR & (hart[h].sb_count = 0 | !FENCE_DRAIN))
  ==>
  begin
    if FENCE_ORDER then flush_marked(h, hart[h].head, 0, true); endif;
    hart[h].head := hart[h].head + 1;
  end;

  -- FENCE.TSO starts an epoch with no drain, and R in its successor set exposes
  -- younger loads as above
  rule "fence.tso completes"
    hart[h].head < program_length(h) & op_kind(h, hart[h].head) = OP_FENCE_TSO
  ==>
  begin
    if FENCE_EPOCHS then hart[h].epoch := hart[h].epoch + 1; endif;
    if FENCE_ORDER then flush_marked(h, hart[h].head, 0, true); endif;
    hart[h].head := hart[h].head + 1;
  end;

  rule "LR asks for the line"
    hart[h].head < program_length(h) & is_lr(op_kind(h, hart[h].head)) &
    hart[h].sb_count = 0 & !owns(h, op_addr(h, hart[h].head)) &
    may_request(h, op_addr(h, hart[h].head))
  ==>
  begin
    open_mshr(h, op_addr(h, hart[h].head), true);
  end;

  -- The LR waits for a snoop to its line, so that a closed window lets it through
  rule "LR reads and opens the window"
    hart[h].head < program_length(h) & is_lr(op_kind(h, hart[h].head)) &
    hart[h].sb_count = 0 & owns(h, op_addr(h, hart[h].head)) &
    hart[h].line[op_addr(h, hart[h].head)].snoop = SNOOP_NONE
  ==>
  var i: op_t;
  var a: addr_t;
  begin
    i := hart[h].head;
    a := op_addr(h, i);
    hart[h].load[i].phase := LOAD_DONE;
    hart[h].load[i].value := hart[h].line[a].data;
    hart[h].reserved := true;
    hart[h].written_since_lr := false;
    if hart[h].window = 0 then hart[h].window := LOCKOUT; endif;
    if op_kind(h, i) = OP_LR_AQ then
      if ACQUIRE_ORDER then flush_marked(h, i, a, true); endif;
    elsif LOAD_ORDER then
      flush_marked(h, i, a, false);
    endif;
    hart[h].head := i + 1;
  end;

  rule "SC executes"
    hart[h].head < program_length(h) & op_kind(h, hart[h].head) = OP_SC &
    hart[h].sb_count = 0
  ==>
  var a: addr_t;
  begin
    a := op_addr(h, hart[h].head);
    if hart[h].reserved & owns(h, a) then
      if hart[h].written_since_lr then error "SC succeeds after another hart wrote the line"; endif;
      hart[h].line[a].state := LINE_M;
      hart[h].line[a].data := hart[h].load[0].value + 1;
      performed(h, a, hart[h].load[0].value + 1);
      hart[h].head := hart[h].head + 1;
    else
      if hart[h].window > 0 then error "SC fails inside its lock-out window"; endif;
      clear_load(h, 0);
      hart[h].head := 0;
    endif;
    hart[h].reserved := false;
    hart[h].window := 0;
    undefine hart[h].written_since_lr;
  end;

  rule "lock-out window counts down"
    hart[h].window > 0
  ==>
  begin
    hart[h].window := hart[h].window - 1;
  end;

endruleset;

------------------------------------------------------------------------------
-- Store buffer

ruleset h: hart_t; s: slot_t do

  -- A store asks again after losing its line, so any entry may ask
  rule "store asks for ownership"
    s < hart[h].sb_count & !owns(h, hart[h].sb[s].addr) & may_request(h, hart[h].sb[s].addr)
  ==>
  begin
    open_mshr(h, hart[h].sb[s].addr, true);
  end;

  rule "store drains in M"
    may_drain(h, s) & owns(h, hart[h].sb[s].addr)
  ==>
  var a: addr_t;
  begin
    a := hart[h].sb[s].addr;
    hart[h].line[a].state := LINE_M;
    hart[h].line[a].data := hart[h].sb[s].value;
    performed(h, a, hart[h].sb[s].value);
    for t: slot_t do
      if t >= s & t < hart[h].sb_count - 1 then hart[h].sb[t] := hart[h].sb[t + 1]; endif;
    endfor;
    hart[h].sb_count := hart[h].sb_count - 1;
    undefine hart[h].sb[hart[h].sb_count];
  end;

endruleset;

------------------------------------------------------------------------------
-- L1 lines

ruleset h: hart_t; a: addr_t do

  rule "L1 takes a response"
    hart[h].line[a].response != RESP_NONE
  ==>
  var kind: response_t;
  begin
    kind := hart[h].line[a].response;
    if kind = PUT_ACK then
      if !hart[h].line[a].writeback then error "Put acknowledgement without a writeback"; endif;
      hart[h].line[a].writeback := false;
      undefine hart[h].line[a].writeback_data;
    else
      if hart[h].line[a].mshr != MSHR_WAIT then error "grant without a waiting MSHR"; endif;
      if hart[h].line[a].want_m & kind != DATA_M then error "GetM granted without M"; endif;
      if hart[h].line[a].response_data != latest[a] then error "fill carries a stale value"; endif;
      hart[h].line[a].data := hart[h].line[a].response_data;
      hart[h].line[a].state := (kind = DATA_S) ? LINE_S : ((kind = DATA_E) ? LINE_E : LINE_M);
      hart[h].line[a].mshr := MSHR_HELD;
      if !holds_ack(h, a) then send_grant_ack(h, a); endif;
    endif;
    hart[h].line[a].response := RESP_NONE;
    undefine hart[h].line[a].response_data;
  end;

  rule "held acknowledgement is released"
    hart[h].line[a].mshr = MSHR_HELD & !holds_ack(h, a)
  ==>
  begin
    send_grant_ack(h, a);
  end;

  -- Snoops to the reserved line wait for the lock-out window
  rule "L1 answers a snoop"
    hart[h].line[a].snoop != SNOOP_NONE & hart[h].line[a].snoop_response = SRSP_NONE &
    !(LOCKOUT_WAIT & window_holds(h, a))
  ==>
  var line: line_t;
  begin
    line := hart[h].line[a];
    if line.mshr = MSHR_HELD then error "snoop between a grant and its acknowledgement"; endif;
    if line.state = LINE_M | line.state = LINE_I & line.writeback then
      hart[h].line[a].snoop_response := SRSP_ACK_DATA;
      hart[h].line[a].snoop_response_data := (line.state = LINE_M) ? line.data : line.writeback_data;
    else
      hart[h].line[a].snoop_response := SRSP_ACK;
    endif;
    hart[h].line[a].snoop_response_owner := line.snoop_owner;
    if line.snoop = SNOOP_INV then
      lose_line(h, a, true);
    elsif line.state != LINE_I then
      hart[h].line[a].state := LINE_S;
      if a = op_addr(h, 0) then hart[h].reserved := false; endif;
    endif;
    hart[h].line[a].snoop := SNOOP_NONE;
    undefine hart[h].line[a].snoop_owner;
  end;

  -- A fill-pending line, a held line and the reserved line are never victims
  rule "line is evicted"
    hart[h].line[a].state != LINE_I & hart[h].line[a].mshr = MSHR_IDLE & !window_holds(h, a)
  ==>
  begin
    if hart[h].line[a].state = LINE_M then
      hart[h].line[a].writeback := true;
      hart[h].line[a].writeback_data := hart[h].line[a].data;
      hart[h].line[a].request := PUT_M;
      hart[h].line[a].request_data := hart[h].line[a].data;
    endif;
    lose_line(h, a, false);
  end;

endruleset;

------------------------------------------------------------------------------
-- Directory

ruleset h: hart_t; a: addr_t do

  rule "L2 serves a request"
    hart[h].line[a].request != REQ_NONE & dir[a].phase = DIR_IDLE
  ==>
  var kind: request_t;
  begin
    kind := hart[h].line[a].request;
    hart[h].line[a].request := REQ_NONE;
    if kind = PUT_M then
      if dir[a].owned & dir[a].owner = h then
        memory[a] := hart[h].line[a].request_data;
        dir[a].owned := false;
        undefine dir[a].owner;
      endif;
      undefine hart[h].line[a].request_data;
      if hart[h].line[a].response != RESP_NONE then error "response slot busy"; endif;
      hart[h].line[a].response := PUT_ACK;
    else
      -- A Get from a recorded holder means it dropped a clean copy
      if dir[a].owned & dir[a].owner = h then
        dir[a].owned := false;
        undefine dir[a].owner;
      endif;
      dir[a].sharers[h] := false;
      dir[a].requester := h;
      dir[a].pending := 0;
      if kind = GET_S then
        if dir[a].owned then
          snoop_hart(dir[a].owner, SNOOP_DOWN, a, true);
          dir[a].sharers[dir[a].owner] := true;
          dir[a].owned := false;
          undefine dir[a].owner;
        endif;
        if exists k: hart_t do dir[a].sharers[k] endexists then
          dir[a].sharers[h] := true;
          dir[a].grant := DATA_S;
        else
          dir[a].owned := true;
          dir[a].owner := h;
          dir[a].grant := DATA_E;
        endif;
      else
        for k: hart_t do
          if dir[a].sharers[k] then
            snoop_hart(k, SNOOP_INV, a, false);
            dir[a].sharers[k] := false;
          endif;
        endfor;
        if dir[a].owned then snoop_hart(dir[a].owner, SNOOP_INV, a, true); endif;
        dir[a].owned := true;
        dir[a].owner := h;
        dir[a].grant := DATA_M;
      endif;
      if dir[a].pending = 0 then grant(a); else dir[a].phase := DIR_SNOOPING; endif;
    endif;
  end;

  rule "L2 takes a snoop response"
    hart[h].line[a].snoop_response != SRSP_NONE
  ==>
  var kind: snoop_response_t;
  begin
    kind := hart[h].line[a].snoop_response;
    if kind = GRANT_ACK then
      if dir[a].phase != DIR_GRANTED | dir[a].requester != h then error "grant acknowledgement with no grant"; endif;
      dir[a].phase := DIR_IDLE;
      undefine dir[a].requester;
    else
      if dir[a].phase != DIR_SNOOPING then error "snoop response for an idle line"; endif;
      -- Only the recorded owner's data is written
      if kind = SRSP_ACK_DATA & hart[h].line[a].snoop_response_owner then
        memory[a] := hart[h].line[a].snoop_response_data;
      endif;
      dir[a].pending := dir[a].pending - 1;
      if dir[a].pending = 0 then grant(a); endif;
    endif;
    hart[h].line[a].snoop_response := SRSP_NONE;
    undefine hart[h].line[a].snoop_response_data;
    undefine hart[h].line[a].snoop_response_owner;
  end;

endruleset;

function finished(h: hart_t): boolean;
begin
  return hart[h].head = program_length(h) & hart[h].sb_count = 0;
end;

function quiet(): boolean;
begin
  return forall h: hart_t do forall a: addr_t do
    hart[h].line[a].request = REQ_NONE & hart[h].line[a].response = RESP_NONE &
    hart[h].line[a].snoop = SNOOP_NONE & hart[h].line[a].snoop_response = SRSP_NONE &
    hart[h].line[a].mshr = MSHR_IDLE
  endforall endforall;
end;

rule "both harts have finished"
  forall h: hart_t do finished(h) endforall & quiet()
==>
begin
  -- Quiescent end state
end;

------------------------------------------------------------------------------
-- Properties

invariant "single writer or multiple readers"
  forall a: addr_t do forall h: hart_t do forall k: hart_t do
    h != k & owns(h, a) -> hart[k].line[a].state = LINE_I
  endforall endforall endforall;

invariant "every valid copy holds the latest value"
  forall a: addr_t do forall h: hart_t do
    hart[h].line[a].state != LINE_I -> hart[h].line[a].data = latest[a]
  endforall endforall;

invariant "MP: a fenced reader that sees y = 1 sees x = 1"
  ((SHAPE = 0 | SHAPE = 6) & hart[1].head = 3 ->
    !(hart[1].load[0].value = 1 & hart[1].load[2].value = 0)) &
  (SHAPE = 4 & hart[1].head = 2 -> !(hart[1].load[0].value = 1 & hart[1].load[1].value = 0));

invariant "CoRR: two loads of x never see its values backwards"
  (SHAPE = 1 & hart[1].head = 3 ->
    position(LINE_X, hart[1].load[1].value) <= position(LINE_X, hart[1].load[2].value)) &
  (SHAPE = 5 & hart[1].head = 4 & hart[1].sb_count = 0 ->
    position(LINE_X, hart[1].load[2].value) <= position(LINE_X, hart[1].load[3].value));

invariant "SB: the two fenced loads never both see 0"
  SHAPE = 2 & hart[0].head = 3 & hart[1].head = 3 ->
    !(hart[0].load[2].value = 0 & hart[1].load[2].value = 0);

invariant "LR/SC: two increments leave 2"
  SHAPE = 3 & hart[0].head = 2 & hart[1].head = 2 -> latest[LINE_X] = 2;

liveness "both harts finish"
  forall h: hart_t do finished(h) endforall;
