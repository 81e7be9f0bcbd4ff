-- Far-atomic pipeline cycle by cycle: tracker chains, home agent slots and the two-stage ALU

const
  ENTRY_COUNT : 3;
  SLOT_COUNT : 1;
  LINE_COUNT : 2;
  WORD_COUNT : 2;
  RESPONSE_DEPTH : 2;

  -- Timing decisions. Each one is switched off only to reproduce its fault.
  READY_FROM_NEXT_STATE : 1;
  ALLOCATE_BEHIND_SELECTED_TAIL : 1;
  REFUSE_LOOKUP_ON_GIVE_UP : 1;
  STALE_RECALL_ON_GIVE_UP : 1;
  BUSY_THROUGH_WRITE_BACK : 1;
  SWITCH_WHEN_QUIET : 1;
  MARK_ISSUED_TAIL : 1;
  SUCCESSOR_SPACING : 1;

  -- Requests go to words 0 and 1 of line 0 and to word 0 of line 1
  ARRIVAL_LAST : 3;

  -- Home responses, one per cycle
  EVENT_NONE : 0;
  EVENT_GRANT : 1;
  EVENT_RECALL : 2;
  EVENT_LAST : EVENT_RECALL + LINE_COUNT - 1;

type
  EntryIndex : 0..ENTRY_COUNT - 1;
  SlotIndex : 0..SLOT_COUNT - 1;
  Line : 0..LINE_COUNT - 1;
  Word : 0..WORD_COUNT - 1;
  Arrival : 0..ARRIVAL_LAST;
  Event : 0..EVENT_LAST;

  -- Tracker
  Entry : record
    valid : boolean;
    line : Line;
    word : Word;
    head : boolean;
    issued : boolean;
    spacing : boolean;
    credit : boolean;
    has_slot : boolean;
    slot : SlotIndex;
    has_next : boolean;
    next : EntryIndex;
  end;

  Lookup : record
    valid : boolean;
    entry : EntryIndex;
  end;

  -- ALU stages
  Stage : record
    valid : boolean;
    entry : EntryIndex;
    slot : SlotIndex;
    current : boolean;
  end;

  -- Home agent
  SlotState : enum { SLOT_FREE, SLOT_ACQUIRING, SLOT_OWNED };
  OwnSlot : record
    state : SlotState;
    line : Line;
    word : Word;
    current : boolean;
    ready : boolean;
    first_done : boolean;
    recall : boolean;
    forced : boolean;
    switching : boolean;
    switch_word : Word;
    send_acquire : boolean;
  end;

  Request : record
    valid : boolean;
    slot : SlotIndex;
    line : Line;
    word : Word;
  end;

  ReleaseKind : enum { REL_RELEASE, REL_RECALL_ACK };
  Release : record
    valid : boolean;
    kind : ReleaseKind;
    line : Line;
    word : Word;
    has_data : boolean;
    current : boolean;
  end;

  -- Directory home, reduced to what the ASU sees
  Home : record
    owned : array [Line] of boolean;
    recall : array [Line] of boolean;
    release_seen : array [Line] of boolean;
    acquire_count : 0..SLOT_COUNT;
    acquires : array [0..SLOT_COUNT - 1] of Request;
  end;

  Machine : record
    entries : array [EntryIndex] of Entry;
    lookup : Lookup;
    credits : 0..RESPONSE_DEPTH;
    responses : 0..RESPONSE_DEPTH;
    issue : Stage;
    stage1 : Stage;
    stage2 : Stage;
    slots : array [SlotIndex] of OwnSlot;
    release : Release;
    stale : array [Line] of boolean;
    home : Home;
  end;

var
  q : Machine;

-- Reset values

procedure entry_free(var entry : Entry);
begin
  undefine entry;
  entry.valid := false;
end;

procedure slot_free(var slot : OwnSlot);
begin
  undefine slot;
  slot.state := SLOT_FREE;
  slot.ready := false;
  slot.first_done := false;
  slot.recall := false;
  slot.forced := false;
  slot.switching := false;
  slot.send_acquire := false;
end;

procedure stage_empty(var stage : Stage);
begin
  undefine stage;
  stage.valid := false;
end;

procedure release_load(var release : Release; kind : ReleaseKind; line : Line;
                       has_data : boolean; word : Word; current : boolean);
begin
  release.valid := true;
  release.kind := kind;
  release.line := line;
  release.has_data := has_data;
  if has_data then
    release.word := word;
    release.current := current;
  else
    undefine release.word;
    undefine release.current;
  endif;
end;

startstate "reset"
begin
  for e : EntryIndex do
    entry_free(q.entries[e]);
  end;
  undefine q.lookup;
  q.lookup.valid := false;
  q.credits := RESPONSE_DEPTH;
  q.responses := 0;
  stage_empty(q.issue);
  stage_empty(q.stage1);
  stage_empty(q.stage2);
  for s : SlotIndex do
    slot_free(q.slots[s]);
  end;
  undefine q.release;
  q.release.valid := false;
  undefine q.home.acquires;
  q.home.acquire_count := 0;
  for l : Line do
    q.stale[l] := false;
    q.home.owned[l] := false;
    q.home.recall[l] := false;
    q.home.release_seen[l] := false;
  end;
end;

-- Input checks

function entry_available() : boolean;
begin
  return exists e : EntryIndex do !q.entries[e].valid end;
end;

function event_allowed(event : Event) : boolean;
var
  line : Line;
begin
  if event = EVENT_NONE then
    return true;
  elsif event = EVENT_GRANT then
    if q.home.acquire_count = 0 then
      return false;
    endif;
    line := q.home.acquires[0].line;
    return !q.home.owned[line] & !q.home.recall[line];
  else
    line := event - EVENT_RECALL;
    return q.home.owned[line] & !q.home.recall[line];
  endif;
end;

function arrival_line(arrival : Arrival) : Line;
begin
  if arrival = ARRIVAL_LAST then
    return 1;
  endif;
  return 0;
end;

function arrival_word(arrival : Arrival) : Word;
begin
  if arrival = 2 then
    return 1;
  endif;
  return 0;
end;

-- One clock cycle. Everything is computed from q into d, and d becomes q at the end.

procedure clock(arrival : Arrival; event : Event; take_release : boolean; pop : boolean);
var
  d : Machine;
  entry : EntryIndex;
  slot : SlotIndex;
  line : Line;
  word : Word;
  operand_current : boolean;
  held : array [SlotIndex] of boolean;
  quiet : array [SlotIndex] of boolean;
  copy_current : array [SlotIndex] of boolean;
  give_up : array [SlotIndex] of boolean;
  drop : array [SlotIndex] of boolean;
  channel_free : boolean;
  selected : boolean;
  select_entry : EntryIndex;
  ack : boolean;
  ack_slot : SlotIndex;
  found : boolean;
  found_slot : SlotIndex;
  chosen : boolean;
  chosen_entry : EntryIndex;
  new_entry : EntryIndex;
  tail_found : boolean;
  tail : EntryIndex;
begin
  d := q;

  -- ALU stage two: write-back, done and response

  stage_empty(d.stage2);
  if q.stage2.valid then
    entry := q.stage2.entry;
    slot := q.stage2.slot;
    line := q.entries[entry].line;
    word := q.entries[entry].word;
    assert q.slots[slot].state = SLOT_OWNED & q.slots[slot].line = line
      & q.slots[slot].word = word "write-back to a slot that lost its word";
    d.slots[slot].current := q.stage2.current;

    assert !exists e : EntryIndex do
      q.entries[e].valid & q.entries[e].has_next & q.entries[e].next = entry
    end "operation completed ahead of an older one on its line";

    assert q.responses < RESPONSE_DEPTH "response pushed without a place";
    d.responses := d.responses + 1;

    entry_free(d.entries[entry]);
  endif;

  -- ALU stage one with same-slot forwarding from stage two

  d.stage2 := q.stage1;
  stage_empty(d.stage1);
  if q.issue.valid then
    entry := q.issue.entry;
    slot := q.issue.slot;
    line := q.entries[entry].line;
    word := q.entries[entry].word;
    assert q.slots[slot].state = SLOT_OWNED & q.slots[slot].line = line
      & q.slots[slot].word = word & q.home.owned[line] "issue on a slot that does not own the word";
    assert !(q.stage1.valid & q.stage1.slot = slot) "operand not ready";

    if q.stage2.valid & q.stage2.slot = slot then
      cover "same-word forwarding" true;
      operand_current := q.stage2.current;
    else
      operand_current := q.slots[slot].current;
    endif;
    assert operand_current "atomic read a value out of serial order";

    -- The new result is now the only current copy of the word
    d.stage1 := q.issue;
    d.stage1.current := true;
    d.slots[slot].current := false;
    if d.release.valid & d.release.has_data & d.release.line = line & d.release.word = word then
      d.release.current := false;
    endif;
  endif;

  -- Slot use seen by the home agent

  for s : SlotIndex do
    held[s] := exists e : EntryIndex do
      q.entries[e].valid & !q.entries[e].issued & q.entries[e].has_slot & q.entries[e].slot = s
    end;
    quiet[s] := !(q.issue.valid & q.issue.slot = s)
      & !(q.stage1.valid & q.stage1.slot = s)
      & (!(q.stage2.valid & q.stage2.slot = s) | BUSY_THROUGH_WRITE_BACK = 0);
    copy_current[s] := q.slots[s].state = SLOT_OWNED & q.slots[s].current
      & !(q.issue.valid & q.issue.slot = s);
    give_up[s] := false;
    drop[s] := false;
  end;

  -- Release channel: the home takes the register, then one new message loads

  if q.release.valid & take_release then
    line := q.release.line;
    if q.release.kind = REL_RELEASE then
      assert q.home.owned[line] "release of a line the home does not see as owned";
      assert q.release.current "release carries a stale word";
      d.home.owned[line] := false;
      if q.home.recall[line] | event = EVENT_RECALL + line then
        cover "release crosses a recall" true;
        cover "release accepted as the recall leaves" !q.home.recall[line];
        d.home.release_seen[line] := true;
      endif;
    else
      assert q.home.recall[line] "recall ack without a recall";
      if q.release.has_data then
        assert q.home.owned[line] & !q.home.release_seen[line] "recall ack with data for a released line";
        assert q.release.current "recall ack carries a stale word";
        d.home.owned[line] := false;
      else
        assert q.home.release_seen[line] & !q.home.owned[line] "recall ack without data from an owner";
      endif;
      d.home.recall[line] := false;
      d.home.release_seen[line] := false;
    endif;
    undefine d.release;
    d.release.valid := false;
  endif;
  channel_free := !d.release.valid;

  for l : Line do
    if channel_free & q.stale[l] then
      release_load(d.release, REL_RECALL_ACK, l, false, 0, false);
      d.stale[l] := false;
      channel_free := false;
    endif;
  end;

  -- Give-up of a blocked slot once nothing is in flight

  for s : SlotIndex do
    if q.slots[s].state = SLOT_OWNED & q.slots[s].first_done & channel_free
       & (!q.slots[s].ready | READY_FROM_NEXT_STATE = 0) then
      if q.slots[s].recall & quiet[s] then
        cover "recall answered" true;
        release_load(d.release, REL_RECALL_ACK, q.slots[s].line, true, q.slots[s].word, copy_current[s]);
        slot_free(d.slots[s]);
        give_up[s] := true;
        drop[s] := true;
        channel_free := false;
      elsif q.slots[s].forced & quiet[s] then
        cover "forced release" true;
        release_load(d.release, REL_RELEASE, q.slots[s].line, true, q.slots[s].word, copy_current[s]);
        slot_free(d.slots[s]);
        give_up[s] := true;
        drop[s] := true;
        channel_free := false;
      elsif q.slots[s].switching & (quiet[s] | SWITCH_WHEN_QUIET = 0) then
        cover "word switch" true;
        release_load(d.release, REL_RELEASE, q.slots[s].line, true, q.slots[s].word, copy_current[s]);
        d.slots[s].state := SLOT_ACQUIRING;
        d.slots[s].word := q.slots[s].switch_word;
        undefine d.slots[s].current;
        d.slots[s].first_done := false;
        d.slots[s].switching := false;
        undefine d.slots[s].switch_word;
        d.slots[s].send_acquire := true;
        give_up[s] := true;
        channel_free := false;
      endif;
    endif;
  end;

  -- Lookup answer for the registered request of a head

  ack := false;
  if q.lookup.valid then
    entry := q.lookup.entry;
    line := q.entries[entry].line;
    word := q.entries[entry].word;

    found := false;
    for s : SlotIndex do
      if q.slots[s].state != SLOT_FREE & q.slots[s].line = line then
        found := true;
        found_slot := s;
      endif;
    end;

    if found then
      if give_up[found_slot] & REFUSE_LOOKUP_ON_GIVE_UP = 1 then
        cover "lookup refused for a slot given up" true;
      else
        ack := true;
        ack_slot := found_slot;
        if q.slots[found_slot].word != word & !give_up[found_slot] then
          d.slots[found_slot].switching := true;
          d.slots[found_slot].switch_word := word;
        endif;
      endif;
    else
      for s : SlotIndex do
        if !ack & q.slots[s].state = SLOT_FREE then
          ack := true;
          ack_slot := s;
        endif;
      end;
      if !ack then
        for s : SlotIndex do
          if !ack & q.slots[s].state = SLOT_OWNED & !held[s] & quiet[s] & !give_up[s]
             & q.slots[s].first_done & !q.slots[s].recall & !q.slots[s].switching
             & channel_free then
            cover "eviction" true;
            release_load(d.release, REL_RELEASE, q.slots[s].line, true, q.slots[s].word, copy_current[s]);
            channel_free := false;
            give_up[s] := true;
            ack := true;
            ack_slot := s;
          endif;
        end;
      endif;
      if ack then
        slot_free(d.slots[ack_slot]);
        d.slots[ack_slot].state := SLOT_ACQUIRING;
        d.slots[ack_slot].line := line;
        d.slots[ack_slot].word := word;
        d.slots[ack_slot].send_acquire := true;
      else
        cover "lookup refused, slot marked for release" true;
        for s : SlotIndex do
          if q.slots[s].state != SLOT_FREE & !give_up[s] then
            d.slots[s].forced := true;
          endif;
        end;
      endif;
    endif;
  endif;

  -- Home response channel

  if event = EVENT_GRANT then
    slot := q.home.acquires[0].slot;
    line := q.home.acquires[0].line;
    word := q.home.acquires[0].word;
    assert q.slots[slot].state = SLOT_ACQUIRING & q.slots[slot].line = line
      & q.slots[slot].word = word "grant for a slot that is not acquiring";
    d.slots[slot].state := SLOT_OWNED;
    d.slots[slot].current := true;
    d.slots[slot].first_done := false;
    d.home.owned[line] := true;
    for i : 0..SLOT_COUNT - 1 do
      if i + 1 < SLOT_COUNT then
        d.home.acquires[i] := q.home.acquires[i + 1];
      endif;
    end;
    undefine d.home.acquires[SLOT_COUNT - 1];
    d.home.acquire_count := q.home.acquire_count - 1;
  elsif event != EVENT_NONE then
    line := event - EVENT_RECALL;
    d.home.recall[line] := true;
    found := false;
    for s : SlotIndex do
      if q.slots[s].state = SLOT_OWNED & q.slots[s].line = line
         & !(give_up[s] & STALE_RECALL_ON_GIVE_UP = 1) then
        found := true;
        found_slot := s;
      endif;
    end;
    if found then
      cover "recall before the granted operation" !q.slots[found_slot].first_done;
      cover "recall with an operation in the ALU" !quiet[found_slot];
      assert !q.slots[found_slot].recall "second recall of one grant";
      d.slots[found_slot].recall := true;
    else
      cover "stale recall on an acquiring slot" exists s : SlotIndex do
        q.slots[s].state = SLOT_ACQUIRING & q.slots[s].line = line end;
      assert !q.stale[line] "second stale recall for one line";
      d.stale[line] := true;
    endif;
  endif;

  -- Acquire, once no release of the line waits on the channel

  for s : SlotIndex do
    if q.slots[s].state = SLOT_ACQUIRING & q.slots[s].send_acquire
       & !(q.release.valid & q.release.has_data & q.release.line = q.slots[s].line) then
      line := q.slots[s].line;
      assert !q.home.owned[line] "acquire for a line the home sees as owned";
      assert d.home.acquire_count < SLOT_COUNT "home acquire queue overflow";
      d.home.acquires[d.home.acquire_count].valid := true;
      d.home.acquires[d.home.acquire_count].slot := s;
      d.home.acquires[d.home.acquire_count].line := line;
      d.home.acquires[d.home.acquire_count].word := q.slots[s].word;
      d.home.acquire_count := d.home.acquire_count + 1;
      d.slots[s].send_acquire := false;
    endif;
  end;

  -- Tracker select: a ready head whose slot holds its word, lowest index first

  selected := false;
  for e : EntryIndex do
    if q.entries[e].valid & q.entries[e].head & !q.entries[e].issued & q.entries[e].has_slot
       & (!q.entries[e].spacing | SUCCESSOR_SPACING = 0) then
      slot := q.entries[e].slot;
      if q.slots[slot].ready & q.slots[slot].word = q.entries[e].word
         & (q.entries[e].credit | q.credits > 0) then
        if !selected then
          selected := true;
          select_entry := e;
        endif;
      endif;
    endif;
  end;

  for e : EntryIndex do
    if d.entries[e].valid then
      d.entries[e].spacing := false;
    endif;
  end;

  -- Slot clears and the lookup answer

  for e : EntryIndex do
    if q.entries[e].valid & q.entries[e].has_slot then
      if drop[q.entries[e].slot] & d.entries[e].valid then
        d.entries[e].has_slot := false;
        undefine d.entries[e].slot;
      endif;
    endif;
  end;
  if ack then
    d.entries[q.lookup.entry].has_slot := true;
    d.entries[q.lookup.entry].slot := ack_slot;
  endif;

  -- Issue, and the successor becomes head with the slot in the same cycle

  stage_empty(d.issue);
  if selected then
    cover "issue" true;
    d.issue.valid := true;
    d.issue.entry := select_entry;
    d.issue.slot := q.entries[select_entry].slot;
    d.entries[select_entry].issued := true;
    d.entries[select_entry].head := false;
    if q.entries[select_entry].credit then
      d.entries[select_entry].credit := false;
    else
      d.credits := d.credits - 1;
    endif;
    if q.entries[select_entry].has_next then
      entry := q.entries[select_entry].next;
      d.entries[entry].head := true;
      d.entries[entry].spacing := true;
      d.entries[entry].has_slot := true;
      d.entries[entry].slot := q.entries[select_entry].slot;
    endif;
  endif;

  -- Next lookup: a head without its word, with its response place reserved first

  chosen := false;
  for e : EntryIndex do
    if q.entries[e].valid & q.entries[e].head & !q.entries[e].issued
       & !(selected & select_entry = e) & !(q.lookup.valid & q.lookup.entry = e)
       & (q.entries[e].credit | d.credits > 0) then
      if !d.entries[e].has_slot
         | q.slots[d.entries[e].slot].state = SLOT_FREE
         | q.slots[d.entries[e].slot].word != q.entries[e].word then
        if !chosen then
          chosen := true;
          chosen_entry := e;
        endif;
      endif;
    endif;
  end;
  undefine d.lookup;
  d.lookup.valid := chosen;
  if chosen then
    d.lookup.entry := chosen_entry;
    if !q.entries[chosen_entry].credit then
      d.entries[chosen_entry].credit := true;
      d.credits := d.credits - 1;
    endif;
  endif;

  -- Allocation behind the tail of its line

  if arrival != 0 then
    line := arrival_line(arrival);
    word := arrival_word(arrival);
    new_entry := ENTRY_COUNT - 1;
    for e : EntryIndex do
      if !q.entries[ENTRY_COUNT - 1 - e].valid then
        new_entry := ENTRY_COUNT - 1 - e;
      endif;
    end;
    assert !q.entries[new_entry].valid "allocation without a free entry";

    tail_found := false;
    for e : EntryIndex do
      if !tail_found & q.entries[e].valid & !q.entries[e].has_next & q.entries[e].line = line then
        tail_found := true;
        tail := e;
      endif;
    end;

    d.entries[new_entry].valid := true;
    d.entries[new_entry].line := line;
    d.entries[new_entry].word := word;
    d.entries[new_entry].issued := false;
    d.entries[new_entry].spacing := false;
    d.entries[new_entry].credit := false;
    d.entries[new_entry].has_slot := false;
    d.entries[new_entry].has_next := false;

    if !tail_found then
      d.entries[new_entry].head := true;
    elsif q.entries[tail].issued
          | (selected & select_entry = tail & ALLOCATE_BEHIND_SELECTED_TAIL = 1) then
      cover "allocation inherits from an issued tail" q.entries[tail].issued;
      cover "allocation behind a tail selected this cycle" !q.entries[tail].issued;
      d.entries[new_entry].head := true;
      d.entries[new_entry].spacing := !q.entries[tail].issued;
      if q.entries[tail].has_slot then
        d.entries[new_entry].has_slot := true;
        d.entries[new_entry].slot := q.entries[tail].slot;
      endif;
      if d.entries[tail].valid & MARK_ISSUED_TAIL = 1 then
        d.entries[tail].has_next := true;
        d.entries[tail].next := new_entry;
      endif;
    else
      d.entries[new_entry].head := false;
      d.entries[tail].has_next := true;
      d.entries[tail].next := new_entry;
    endif;
  endif;

  -- Response places

  if pop then
    d.responses := d.responses - 1;
    d.credits := d.credits + 1;
  endif;

  -- First operation after a grant and the registered slot ready

  if q.issue.valid then
    d.slots[q.issue.slot].first_done := true;
  endif;
  for s : SlotIndex do
    if READY_FROM_NEXT_STATE = 1 then
      d.slots[s].ready := d.slots[s].state = SLOT_OWNED
        & !((d.slots[s].recall | d.slots[s].forced | d.slots[s].switching) & d.slots[s].first_done);
    else
      d.slots[s].ready := q.slots[s].state = SLOT_OWNED
        & !((q.slots[s].recall | q.slots[s].forced | q.slots[s].switching) & q.slots[s].first_done);
    endif;
  end;

  q := d;
end;

ruleset arrival : Arrival; event : Event; take_release : boolean; pop : boolean do
  rule "cycle"
    (arrival = 0 | entry_available())
    & event_allowed(event)
    & (!take_release | q.release.valid)
    & (!pop | q.responses > 0)
  ==>
  begin
    clock(arrival, event, take_release, pop);
  end;
end;

-- Properties

invariant "one chain per line"
  forall l : Line do
    forall a : EntryIndex do
      forall b : EntryIndex do
        (q.entries[a].valid & q.entries[b].valid & a != b
          & q.entries[a].line = l & q.entries[b].line = l)
          -> (q.entries[a].has_next | q.entries[b].has_next)
      end
    end
  end;

invariant "waiting entry holds a live slot"
  forall e : EntryIndex do
    (q.entries[e].valid & !q.entries[e].issued & q.entries[e].has_slot)
      -> q.slots[q.entries[e].slot].state != SLOT_FREE
  end;

invariant "head waiting for a grant holds its response place"
  forall e : EntryIndex do
    (q.entries[e].valid & q.entries[e].head & !q.entries[e].issued & q.entries[e].has_slot
      & q.slots[q.entries[e].slot].state = SLOT_ACQUIRING
      & q.slots[q.entries[e].slot].word = q.entries[e].word) -> q.entries[e].credit
  end;

invariant "owned slot is owned at the home"
  forall s : SlotIndex do
    q.slots[s].state = SLOT_OWNED -> q.home.owned[q.slots[s].line]
  end;

function places_held() : 0..ENTRY_COUNT;
var
  count : 0..ENTRY_COUNT;
begin
  count := 0;
  for e : EntryIndex do
    if q.entries[e].valid & (q.entries[e].issued | q.entries[e].credit) then
      count := count + 1;
    endif;
  end;
  return count;
end;

invariant "response places add up"
  q.credits + q.responses + places_held() = RESPONSE_DEPTH;

liveness "pipeline drains"
  (forall e : EntryIndex do !q.entries[e].valid end)
  & (forall l : Line do !q.home.recall[l] end);
