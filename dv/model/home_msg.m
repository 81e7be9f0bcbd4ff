-- Home port messages: the ASU, the directory home and two caching cores on one line

const
  VALUE_COUNT : 3;
  WORD_COUNT : 2;
  CHAIN_DEPTH : 2;
  RESPONSE_DEPTH : 2;
  RELEASE_DEPTH : 2;

  -- Recall handling of a freshly granted slot
  RECALL_AT_ONCE : 0;
  RECALL_BLOCKS_HEAD : 1;
  RECALL_AFTER_FIRST : 2;

  -- Review fixes. Each one is switched off only to reproduce its fault.
  DOWNGRADE_ON_READ : 1;
  RECALL_POLICY : RECALL_AFTER_FIRST;
  STALE_RECALL_WHEN_ACQUIRING : 1;
  SWITCH_WHEN_IDLE : 1;
  COMPARE_OWN_WORD : 1;

type
  Value : 0..VALUE_COUNT - 1;
  Word : 0..WORD_COUNT - 1;
  Core : scalarset(2);
  LineData : array [Word] of Value;

  -- Caching cores
  CacheState : enum { CACHE_I, CACHE_S, CACHE_M };
  CoreRequest : enum { CORE_NONE, CORE_GETS, CORE_GETM };
  CoreCache : record
    state : CacheState;
    data : LineData;
    request : CoreRequest;
  end;

  -- Home port channels
  RequestKind : enum { REQ_ACQUIRE, REQ_READ };
  Request : record
    kind : RequestKind;
    word : Word;
  end;

  ReleaseKind : enum { REL_RELEASE, REL_RECALL_ACK };
  Release : record
    kind : ReleaseKind;
    word : Word;
    has_data : boolean;
    data : Value;
  end;

  ResponseKind : enum { RSP_GRANT, RSP_READ_DATA, RSP_RECALL };
  Response : record
    kind : ResponseKind;
    data : Value;
  end;

  -- Directory home
  HomeState : enum { HOME_IDLE, HOME_RECALL };
  Home : record
    state : HomeState;
    memory : LineData;
    asu_owner : boolean;
    asu_word : Word;
    requester : Core;
    release_seen : boolean;
  end;

  -- ASU
  SlotState : enum { SLOT_ABSENT, SLOT_ACQUIRING, SLOT_OWNED };
  Slot : record
    state : SlotState;
    word : Word;
    data : Value;
    first_done : boolean;
    recall_pending : boolean;
  end;

  OpKind : enum { OP_INCREMENT, OP_ARM };
  Op : record
    kind : OpKind;
    word : Word;
    expected : Value;
    acquires : 0..1;
  end;

  Alu : record
    busy : boolean;
    word : Word;
    result : Value;
  end;

  MonitorState : enum { MON_IDLE, MON_PENDING, MON_ARMED };
  Monitor : record
    state : MonitorState;
    word : Word;
    expected : Value;
    hit : boolean;
    sampled : boolean;
    written : boolean;
  end;

var
  cores : array [Core] of CoreCache;
  home : Home;

  request_valid : boolean;
  request : Request;
  release_count : 0..RELEASE_DEPTH;
  releases : array [0..RELEASE_DEPTH - 1] of Release;
  response_count : 0..RESPONSE_DEPTH;
  responses : array [0..RESPONSE_DEPTH - 1] of Response;
  notice_pending : boolean;

  slot : Slot;
  chain_count : 0..CHAIN_DEPTH;
  chain : array [0..CHAIN_DEPTH - 1] of Op;
  alu : Alu;
  read_pending : boolean;
  monitor : Monitor;

  -- Ghost value of each word in serial order
  serial : LineData;

-- Channel helpers

procedure send_response(kind : ResponseKind; data : Value);
begin
  assert response_count < RESPONSE_DEPTH "response channel overflow";
  responses[response_count].kind := kind;
  responses[response_count].data := data;
  response_count := response_count + 1;
end;

procedure send_recall();
begin
  assert response_count < RESPONSE_DEPTH "response channel overflow";
  responses[response_count].kind := RSP_RECALL;
  undefine responses[response_count].data;
  response_count := response_count + 1;
end;

procedure pop_response();
begin
  for i : 0..RESPONSE_DEPTH - 2 do
    responses[i] := responses[i + 1];
  end;
  undefine responses[RESPONSE_DEPTH - 1];
  response_count := response_count - 1;
end;

procedure send_release(kind : ReleaseKind; word : Word; has_data : boolean; data : Value);
begin
  assert release_count < RELEASE_DEPTH "release channel overflow";
  releases[release_count].kind := kind;
  releases[release_count].has_data := has_data;
  if has_data then
    releases[release_count].word := word;
    releases[release_count].data := data;
  else
    undefine releases[release_count].word;
    undefine releases[release_count].data;
  endif;
  release_count := release_count + 1;
end;

procedure send_stale_ack();
begin
  assert release_count < RELEASE_DEPTH "release channel overflow";
  releases[release_count].kind := REL_RECALL_ACK;
  releases[release_count].has_data := false;
  undefine releases[release_count].word;
  undefine releases[release_count].data;
  release_count := release_count + 1;
end;

procedure pop_release();
begin
  for i : 0..RELEASE_DEPTH - 2 do
    releases[i] := releases[i + 1];
  end;
  undefine releases[RELEASE_DEPTH - 1];
  release_count := release_count - 1;
end;

function release_in_flight() : boolean;
begin
  return exists i : 0..RELEASE_DEPTH - 1 do
    i < release_count & releases[i].has_data
  end;
end;

-- Ghost bookkeeping

procedure note_write();
begin
  if monitor.state != MON_IDLE & monitor.sampled then
    monitor.written := true;
  endif;
end;

procedure note_sample();
begin
  monitor.sampled := true;
  monitor.written := false;
end;

procedure monitor_free();
begin
  monitor.state := MON_IDLE;
  undefine monitor.word;
  undefine monitor.expected;
  monitor.hit := false;
  monitor.sampled := false;
  monitor.written := false;
end;

procedure monitor_notice();
begin
  if monitor.state = MON_PENDING then
    monitor.hit := true;
  elsif monitor.state = MON_ARMED then
    monitor_free();
  endif;
end;

-- Arm answer once its value is known

procedure monitor_value(value : Value);
begin
  assert monitor.state = MON_PENDING "value for an idle monitor";
  if value != monitor.expected | monitor.hit then
    monitor_free();
  else
    monitor.state := MON_ARMED;
  endif;
end;

procedure pop_chain();
begin
  for i : 0..CHAIN_DEPTH - 2 do
    chain[i] := chain[i + 1];
  end;
  undefine chain[CHAIN_DEPTH - 1];
  chain_count := chain_count - 1;
end;

procedure slot_free();
begin
  slot.state := SLOT_ABSENT;
  undefine slot.word;
  undefine slot.data;
  slot.first_done := false;
  slot.recall_pending := false;
end;

-- Directory actions on the cores

procedure write_back(c : Core);
begin
  if cores[c].state = CACHE_M then
    home.memory := cores[c].data;
  endif;
end;

procedure invalidate_others(c : Core);
begin
  for other : Core do
    if other != c then
      write_back(other);
      cores[other].state := CACHE_I;
      undefine cores[other].data;
    endif;
  end;
end;

procedure downgrade_others(c : Core);
begin
  for other : Core do
    if other != c & cores[other].state = CACHE_M then
      write_back(other);
      cores[other].state := CACHE_S;
    endif;
  end;
end;

procedure complete_core_request(c : Core);
begin
  assert !home.asu_owner "core served while the ASU owns the line";
  if cores[c].request = CORE_GETS then
    downgrade_others(c);
    cores[c].state := CACHE_S;
  else
    invalidate_others(c);
    cores[c].state := CACHE_M;
    notice_pending := true;
  endif;
  cores[c].data := home.memory;
  cores[c].request := CORE_NONE;
end;

startstate "idle"
begin
  for c : Core do
    cores[c].state := CACHE_I;
    undefine cores[c].data;
    cores[c].request := CORE_NONE;
  end;

  home.state := HOME_IDLE;
  for w : Word do
    home.memory[w] := 0;
    serial[w] := 0;
  end;
  home.asu_owner := false;
  undefine home.asu_word;
  undefine home.requester;
  home.release_seen := false;

  request_valid := false;
  undefine request;
  release_count := 0;
  undefine releases;
  response_count := 0;
  undefine responses;
  notice_pending := false;

  slot_free();
  chain_count := 0;
  undefine chain;
  alu.busy := false;
  undefine alu.word;
  undefine alu.result;
  read_pending := false;
  monitor_free();
end;

-- Caching cores

ruleset c : Core do

  ruleset w : Word; v : Value do
    rule "core store"
      cores[c].state = CACHE_M
    ==>
    begin
      cores[c].data[w] := v;
      serial[w] := v;
      note_write();
    end;
  end;

  rule "core load miss"
    cores[c].state = CACHE_I & cores[c].request = CORE_NONE
  ==>
  begin
    cores[c].request := CORE_GETS;
  end;

  rule "core store miss"
    cores[c].state != CACHE_M & cores[c].request = CORE_NONE
  ==>
  begin
    cores[c].request := CORE_GETM;
  end;

  rule "core evict"
    cores[c].state != CACHE_I & cores[c].request = CORE_NONE
  ==>
  begin
    write_back(c);
    cores[c].state := CACHE_I;
    undefine cores[c].data;
  end;

  -- Home serves a core

  rule "home serves core"
    home.state = HOME_IDLE & cores[c].request != CORE_NONE
  ==>
  begin
    if home.asu_owner then
      send_recall();
      home.state := HOME_RECALL;
      home.requester := c;
      home.release_seen := false;
    else
      complete_core_request(c);
    endif;
  end;

end;

-- Home serves the ASU

rule "home serves acquire"
  home.state = HOME_IDLE & request_valid & request.kind = REQ_ACQUIRE
==>
begin
  assert !home.asu_owner "acquire for a line the ASU already owns";
  for c : Core do
    write_back(c);
    cores[c].state := CACHE_I;
    undefine cores[c].data;
  end;
  home.asu_owner := true;
  home.asu_word := request.word;
  send_response(RSP_GRANT, home.memory[request.word]);
  notice_pending := true;
  request_valid := false;
  undefine request;
end;

rule "home serves read"
  home.state = HOME_IDLE & request_valid & request.kind = REQ_READ
==>
var
  value : Value;
begin
  assert !home.asu_owner "read for a line the ASU owns";
  value := home.memory[request.word];
  cover "read downgrades a writable copy"
    exists c : Core do cores[c].state = CACHE_M end;
  for c : Core do
    if cores[c].state = CACHE_M then
      value := cores[c].data[request.word];
      if DOWNGRADE_ON_READ = 1 then
        write_back(c);
        cores[c].state := CACHE_S;
      endif;
    endif;
  end;
  assert value = serial[request.word] "read returned a stale word";
  note_sample();
  send_response(RSP_READ_DATA, value);
  request_valid := false;
  undefine request;
end;

-- Release channel, accepted in every home state

rule "home takes release"
  release_count > 0 & releases[0].kind = REL_RELEASE
==>
begin
  assert home.asu_owner & home.asu_word = releases[0].word "release of a line the ASU does not own";
  home.memory[releases[0].word] := releases[0].data;
  home.asu_owner := false;
  undefine home.asu_word;
  cover "release crosses a recall" home.state = HOME_RECALL;
  if home.state = HOME_RECALL then
    home.release_seen := true;
  endif;
  pop_release();
end;

rule "home takes recall ack"
  release_count > 0 & releases[0].kind = REL_RECALL_ACK
==>
begin
  assert home.state = HOME_RECALL "recall ack without a recall";
  if releases[0].has_data then
    assert home.asu_owner & !home.release_seen "recall ack with data for a released line";
    assert home.asu_word = releases[0].word "recall ack for the wrong word";
    home.memory[releases[0].word] := releases[0].data;
    home.asu_owner := false;
    undefine home.asu_word;
  else
    assert home.release_seen & !home.asu_owner "recall ack without data from an owner";
  endif;
  pop_release();
  complete_core_request(home.requester);
  home.state := HOME_IDLE;
  undefine home.requester;
  home.release_seen := false;
end;

-- ASU request arrival

ruleset w : Word do
  rule "asu increment arrives"
    chain_count < CHAIN_DEPTH
  ==>
  begin
    chain[chain_count].kind := OP_INCREMENT;
    chain[chain_count].word := w;
    undefine chain[chain_count].expected;
    chain[chain_count].acquires := 0;
    chain_count := chain_count + 1;
  end;

  ruleset e : Value do
    rule "asu arm arrives"
      chain_count < CHAIN_DEPTH
    ==>
    begin
      chain[chain_count].kind := OP_ARM;
      chain[chain_count].word := w;
      chain[chain_count].expected := e;
      chain[chain_count].acquires := 0;
      chain_count := chain_count + 1;
    end;
  end;
end;

-- ASU head issue

function slot_may_issue() : boolean;
begin
  if RECALL_POLICY = RECALL_AFTER_FIRST then
    return !(slot.recall_pending & slot.first_done);
  else
    return !slot.recall_pending;
  endif;
end;

function may_request() : boolean;
begin
  return slot.state = SLOT_ABSENT & !request_valid & !read_pending
    & !release_in_flight();
end;

rule "asu increment issues"
  chain_count > 0 & chain[0].kind = OP_INCREMENT & !alu.busy
  & slot.state = SLOT_OWNED & slot.word = chain[0].word & slot_may_issue()
==>
var
  old : Value;
begin
  old := slot.data;
  assert old = serial[slot.word] "atomic read a value out of serial order";
  alu.busy := true;
  alu.word := slot.word;
  alu.result := (old + 1) % VALUE_COUNT;
  serial[slot.word] := alu.result;
  note_write();
  slot.first_done := true;
  pop_chain();
end;

rule "asu acquires"
  chain_count > 0 & chain[0].kind = OP_INCREMENT & may_request()
==>
begin
  assert chain[0].acquires = 0 "operation needs a second grant";
  chain[0].acquires := 1;
  request_valid := true;
  request.kind := REQ_ACQUIRE;
  request.word := chain[0].word;
  slot.state := SLOT_ACQUIRING;
  slot.word := chain[0].word;
  slot.first_done := false;
  slot.recall_pending := false;
end;

rule "asu word switch"
  chain_count > 0 & slot.state = SLOT_OWNED & slot.word != chain[0].word
  & (chain[0].kind = OP_INCREMENT | COMPARE_OWN_WORD = 1)
  & (!alu.busy | SWITCH_WHEN_IDLE = 0) & !slot.recall_pending
==>
begin
  cover "word switch after an operation" slot.first_done;
  send_release(REL_RELEASE, slot.word, true, slot.data);
  slot_free();
end;

rule "asu arm retry"
  chain_count > 0 & chain[0].kind = OP_ARM & monitor.state != MON_IDLE
  & !read_pending
==>
begin
  pop_chain();
end;

rule "asu arm reads home"
  chain_count > 0 & chain[0].kind = OP_ARM & monitor.state = MON_IDLE
  & may_request()
==>
begin
  monitor.state := MON_PENDING;
  monitor.word := chain[0].word;
  monitor.expected := chain[0].expected;
  monitor.hit := false;
  monitor.sampled := false;
  monitor.written := false;
  request_valid := true;
  request.kind := REQ_READ;
  request.word := chain[0].word;
  read_pending := true;
end;

rule "asu arm compares owned word"
  chain_count > 0 & chain[0].kind = OP_ARM & monitor.state = MON_IDLE & !alu.busy
  & slot.state = SLOT_OWNED & slot_may_issue()
  & (slot.word = chain[0].word | COMPARE_OWN_WORD = 0)
==>
begin
  assert slot.data = serial[chain[0].word] "arm compared a value out of serial order";
  monitor.state := MON_PENDING;
  monitor.word := chain[0].word;
  monitor.expected := chain[0].expected;
  monitor.hit := false;
  note_sample();
  monitor_value(slot.data);
  slot.first_done := true;
  pop_chain();
end;

-- ALU write-back and internal notice

rule "asu write-back"
  alu.busy
==>
begin
  if slot.state = SLOT_OWNED & slot.word = alu.word then
    slot.data := alu.result;
  endif;
  monitor_notice();
  alu.busy := false;
  undefine alu.word;
  undefine alu.result;
end;

-- Home response channel

rule "asu takes grant"
  response_count > 0 & responses[0].kind = RSP_GRANT
==>
begin
  assert slot.state = SLOT_ACQUIRING "grant without an acquire";
  slot.state := SLOT_OWNED;
  slot.data := responses[0].data;
  slot.first_done := false;
  pop_response();
end;

rule "asu takes read data"
  response_count > 0 & responses[0].kind = RSP_READ_DATA
==>
begin
  assert read_pending & chain_count > 0 & chain[0].kind = OP_ARM "read data without a read";
  monitor_value(responses[0].data);
  read_pending := false;
  pop_chain();
  pop_response();
end;

rule "asu takes recall"
  response_count > 0 & responses[0].kind = RSP_RECALL
==>
begin
  cover "recall before the granted operation" slot.state = SLOT_OWNED & !slot.first_done;
  cover "recall with an operation in the ALU" slot.state = SLOT_OWNED & alu.busy;
  cover "stale recall on an absent line" slot.state = SLOT_ABSENT;
  cover "stale recall on an acquiring line" slot.state = SLOT_ACQUIRING;
  switch slot.state
  case SLOT_ABSENT:
    send_stale_ack();
  case SLOT_ACQUIRING:
    if STALE_RECALL_WHEN_ACQUIRING = 1 then
      send_stale_ack();
    else
      slot.recall_pending := true;
    endif;
  case SLOT_OWNED:
    assert !slot.recall_pending "second recall of one grant";
    slot.recall_pending := true;
  endswitch;
  pop_response();
end;

rule "asu answers recall"
  slot.state = SLOT_OWNED & slot.recall_pending & !alu.busy
  & (slot.first_done | RECALL_POLICY = RECALL_AT_ONCE)
==>
begin
  send_release(REL_RECALL_ACK, slot.word, true, slot.data);
  slot_free();
end;

-- Eviction, also standing for forced release and flush

rule "asu evicts"
  slot.state = SLOT_OWNED & slot.first_done & !slot.recall_pending & !alu.busy
==>
begin
  send_release(REL_RELEASE, slot.word, true, slot.data);
  slot_free();
end;

-- Notices are taken in every state

rule "asu takes notice"
  notice_pending
==>
begin
  cover "notice wakes a written monitor" monitor.state = MON_ARMED & monitor.written;
  notice_pending := false;
  monitor_notice();
end;

-- Properties

invariant "single writer"
  (slot.state = SLOT_OWNED ->
    home.asu_owner & forall c : Core do cores[c].state = CACHE_I end)
  & forall c : Core do
      cores[c].state = CACHE_M ->
        forall other : Core do other = c | cores[other].state = CACHE_I end
    end;

invariant "copies hold the serial value"
  forall c : Core do
    cores[c].state != CACHE_I -> cores[c].data = serial
  end
  & forall w : Word do
      ((forall c : Core do cores[c].state != CACHE_M end)
        & !(home.asu_owner & home.asu_word = w)) -> home.memory[w] = serial[w]
    end;

invariant "no lost wake"
  !(monitor.state = MON_ARMED & monitor.written & !notice_pending & !alu.busy);

liveness "asu operations complete"
  chain_count = 0 & !alu.busy;

liveness "core requests complete"
  forall c : Core do cores[c].request = CORE_NONE end;
