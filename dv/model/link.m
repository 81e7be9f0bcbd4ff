-- Combined barrier link: one barrier over three clusters, a reordering fabric, aborts and reconfiguration

const
  CLUSTER_COUNT : 3;
  PARTICIPANT_COUNT : 5;
  LIMIT_MAX : 2;
  EPOCH_COUNT : 2;
  FABRIC_SIZE : 8;
  GENERATION_LAST : 7;

  -- Configurations that may end in an abort or a reconfiguration, abort triggers in one
  DISRUPTIONS : 1;
  TRIGGERS : 2;

  -- Cluster numbers, the root is cluster 0 in every configuration
  ROOT : 0;
  MEMBER_A : 1;
  MEMBER_B : 2;

  -- Rules. Each one is switched off only to reproduce its fault.
  HELD_COUNT_REACHES_LIMIT : 1;
  FLIP_AT_COMPLETION : 1;
  EPOCH_CHECK : 1;
  ABORT_MESSAGES : 1;
  COMBINED_WHILE_OWED : 1;
  STOP_BEFORE_RECONFIGURE : 1;

type
  Cluster : 0..CLUSTER_COUNT - 1;
  Participant : 0..PARTICIPANT_COUNT - 1;
  Epoch : 0..EPOCH_COUNT - 1;
  Bit : 0..1;
  Count : 0..LIMIT_MAX;
  Generation : 0..GENERATION_LAST;
  FabricIndex : 0..FABRIC_SIZE - 1;
  ClusterMask : array [Cluster] of boolean;

  -- Link messages
  MessageKind : enum { LINK_ARRIVE, LINK_RELEASE, LINK_ABORT };
  Message : record
    kind : MessageKind;
    destination : Cluster;
    source : Cluster;
    epoch : Epoch;
    generation : Bit;
  end;

  OutputRegister : record
    valid : boolean;
    message : Message;
  end;

  -- Local object record, off when not a barrier
  ObjectRecord : record
    barrier : boolean;
    count : Count;
    held : boolean;
    generation : Bit;
  end;

  -- Link table entry
  LinkEntry : record
    enable : boolean;
    root : Cluster;
    mask : ClusterMask;
    epoch : Epoch;
    generation : Bit;
    arrived : ClusterMask;
    owed : ClusterMask;
    owed_abort : boolean;
    local_owed : boolean;
    local_abort : boolean;
    local_generation : Bit;
  end;

  -- Cores and doorbell channels. due counts the generations each has arrived for.
  ParticipantState : enum { PART_IDLE, PART_PARKED, PART_KEPT, PART_STOPPED };
  ParticipantRecord : record
    state : ParticipantState;
    due : Generation;
  end;

  DropReason : enum { DROP_DISABLED, DROP_EPOCH, DROP_NOT_ROOT, DROP_SOURCE, DROP_COUNTED,
                      DROP_GENERATION, DROP_OWED, DROP_NO_EFFECT };

  -- Software, and each cluster's progress through a reconfiguration
  Phase : enum { PHASE_RUN, PHASE_RECONFIGURE };
  Step : enum { STEP_START, STEP_DISABLED, STEP_WRITTEN, STEP_CONFIGURED };

var
  records : array [Cluster] of ObjectRecord;
  entries : array [Cluster] of LinkEntry;
  outputs : array [Cluster] of OutputRegister;
  fabric_count : 0..FABRIC_SIZE;
  fabric : array [FabricIndex] of Message;
  participants : array [Participant] of ParticipantRecord;

  -- Software and ghost state
  phase : Phase;
  steps : array [Cluster] of Step;
  epoch_now : Epoch;
  disruptions_left : 0..DISRUPTIONS;
  aborted : boolean;
  triggers_left : 0..TRIGGERS;
  stopped : array [Cluster] of boolean;

  -- Ghost generation of each record, shifted down by 2 together with due
  rounds : array [Cluster] of Generation;

-- Participants: root core and doorbell, one doorbell at A, two cores at B

function cluster_of(p : Participant) : Cluster;
begin
  if p < 2 then
    return ROOT;
  elsif p = 2 then
    return MEMBER_A;
  else
    return MEMBER_B;
  endif;
end;

function is_core(p : Participant) : boolean;
begin
  return p = 0 | p >= 3;
end;

function local_limit(c : Cluster) : Count;
begin
  if c = MEMBER_A then
    return 1;
  else
    return LIMIT_MAX;
  endif;
end;

function clean() : boolean;
begin
  return phase = PHASE_RUN & !aborted;
end;

function mask_empty(m : ClusterMask) : boolean;
begin
  return forall c : Cluster do !m[c] end;
end;

function combined(c : Cluster) : boolean;
begin
  return entries[c].enable | (COMBINED_WHILE_OWED = 1 & entries[c].local_owed);
end;

function waiting(p : Participant) : boolean;
begin
  return participants[p].state = PART_PARKED | participants[p].state = PART_KEPT;
end;

-- Fabric, kept sorted so that equal contents give one state

function kind_code(kind : MessageKind) : 0..2;
begin
  switch kind
  case LINK_ARRIVE:
    return 0;
  case LINK_RELEASE:
    return 1;
  else
    return 2;
  endswitch;
end;

function message_code(m : Message) : 0..1023;
begin
  return (((kind_code(m.kind) * CLUSTER_COUNT + m.destination) * CLUSTER_COUNT + m.source)
          * EPOCH_COUNT + m.epoch) * 2 + m.generation;
end;

procedure fabric_add(m : Message);
var
  i : 0..FABRIC_SIZE;
begin
  assert fabric_count < FABRIC_SIZE "fabric overflow";
  i := fabric_count;
  while i > 0 & message_code(fabric[i - 1]) > message_code(m) do
    fabric[i] := fabric[i - 1];
    i := i - 1;
  end;
  fabric[i] := m;
  fabric_count := fabric_count + 1;
end;

procedure fabric_remove(i : FabricIndex);
var
  j : 0..FABRIC_SIZE;
begin
  j := i;
  while j + 1 < fabric_count do
    fabric[j] := fabric[j + 1];
    j := j + 1;
  end;
  undefine fabric[fabric_count - 1];
  fabric_count := fabric_count - 1;
end;

function in_flight(kind : MessageKind; source : Cluster; destination : Cluster; epoch : Epoch) : 0..FABRIC_SIZE + 1;
var
  n : 0..FABRIC_SIZE + 1;
begin
  n := 0;
  for i : FabricIndex do
    if i < fabric_count & fabric[i].kind = kind & fabric[i].source = source
       & fabric[i].destination = destination & fabric[i].epoch = epoch then
      n := n + 1;
    endif;
  end;
  if outputs[source].valid & outputs[source].message.kind = kind
     & outputs[source].message.destination = destination & outputs[source].message.epoch = epoch then
    n := n + 1;
  endif;
  return n;
end;

function epoch_in_flight(epoch : Epoch) : boolean;
begin
  return (exists i : FabricIndex do i < fabric_count & fabric[i].epoch = epoch end)
    | (exists c : Cluster do outputs[c].valid & outputs[c].message.epoch = epoch end);
end;

-- Logs and answers

procedure log_drop(reason : DropReason; m : Message);
begin
  if clean() then
    assert reason = DROP_EPOCH & m.epoch != epoch_now "message dropped in an error-free run";
  endif;
end;

procedure log_error(reason : DropReason);
begin
  assert !clean() "error logged in an error-free run";
end;

procedure answer_error(p : Participant);
begin
  assert !clean() "participant refused in an error-free run";
  participants[p].state := PART_STOPPED;
end;

procedure check_all_arrived(c : Cluster);
begin
  for p : Participant do
    assert participants[p].due > rounds[c] "cluster released a generation before every participant arrived";
  end;
end;

procedure answer_ok(p : Participant; generation : Bit);
var
  c : Cluster;
begin
  c := cluster_of(p);
  check_all_arrived(c);
  assert participants[p].due = rounds[c] + 1 "arrival released for another generation";
  assert generation = rounds[c] % 2 "wake names another generation";
  participants[p].state := PART_IDLE;
end;

procedure next_round(c : Cluster);
begin
  assert rounds[c] < GENERATION_LAST "generation bound reached";
  rounds[c] := rounds[c] + 1;
end;

procedure normalize();
begin
  if (forall p : Participant do participants[p].due >= 2 end)
     & (forall c : Cluster do rounds[c] >= 2 end) then
    for p : Participant do
      participants[p].due := participants[p].due - 2;
    end;
    for c : Cluster do
      rounds[c] := rounds[c] - 2;
    end;
  endif;
end;

-- Link entry state

procedure clear_mask(var m : ClusterMask);
begin
  for c : Cluster do
    m[c] := false;
  end;
end;

procedure clear_local(c : Cluster);
begin
  entries[c].local_owed := false;
  undefine entries[c].local_abort;
  undefine entries[c].local_generation;
end;

procedure clear_owed(c : Cluster);
begin
  clear_mask(entries[c].owed);
  entries[c].owed_abort := false;
end;

procedure write_entry(c : Cluster; enable : boolean; epoch : Epoch);
begin
  entries[c].enable := enable;
  entries[c].root := ROOT;
  for d : Cluster do
    entries[c].mask[d] := true;
  end;
  entries[c].epoch := epoch;
  entries[c].generation := 0;
  clear_mask(entries[c].arrived);
  clear_owed(c);
  clear_local(c);
end;

procedure owe_local(c : Cluster; abort : boolean; generation : Bit);
begin
  entries[c].local_owed := true;
  entries[c].local_abort := abort;
  if abort then
    undefine entries[c].local_generation;
  else
    entries[c].local_generation := generation;
  endif;
end;

-- Root: count a member or its own completion

procedure root_collect(c : Cluster; member : Cluster);
var
  completed : Bit;
begin
  entries[c].arrived[member] := true;
  if forall d : Cluster do entries[c].arrived[d] = entries[c].mask[d] end then
    completed := entries[c].generation;
    assert mask_empty(entries[c].owed) "root owes messages of an earlier generation";
    assert !entries[c].local_owed "root owes two local operations";
    entries[c].owed := entries[c].mask;
    entries[c].owed[c] := false;
    entries[c].owed_abort := false;
    owe_local(c, false, completed);
    if FLIP_AT_COMPLETION = 1 then
      entries[c].generation := 1 - completed;
      clear_mask(entries[c].arrived);
    endif;
  endif;
end;

-- Local completion reported by the object engine

procedure link_complete(c : Cluster; generation : Bit);
begin
  if entries[c].enable then
    if c = entries[c].root then
      if generation != entries[c].generation then
        log_error(DROP_GENERATION);
      else
        assert !entries[c].arrived[c] "root counts its own completion twice";
        root_collect(c, c);
      endif;
    else
      assert !entries[c].owed[entries[c].root] "member completes while its ARRIVE is owed";
      entries[c].generation := generation;
      entries[c].owed[entries[c].root] := true;
      entries[c].owed_abort := false;
    endif;
  endif;
end;

-- Abort trigger in this cluster: parity error or OBJ_CMD write of an enabled entry

procedure link_trigger(c : Cluster);
begin
  cover "abort trigger cancels an owed RELEASE operation"
    entries[c].local_owed & !entries[c].local_abort;
  cover "abort trigger replaces an owed ARRIVE"
    c != entries[c].root & entries[c].owed[entries[c].root];
  cover "abort trigger while the ARRIVE is in flight"
    c != entries[c].root & in_flight(LINK_ARRIVE, c, entries[c].root, entries[c].epoch) > 0;
  cover "abort trigger at the root while RELEASE messages are owed"
    c = entries[c].root & !mask_empty(entries[c].owed);
  entries[c].enable := false;
  clear_owed(c);
  if ABORT_MESSAGES = 1 then
    if c = entries[c].root then
      entries[c].owed := entries[c].mask;
      entries[c].owed[c] := false;
    else
      entries[c].owed[entries[c].root] := true;
    endif;
    entries[c].owed_abort := true;
  endif;
  clear_local(c);
end;

-- Object engine

procedure flush_object(c : Cluster);
begin
  cover "kept completer answered ERROR"
    exists p : Participant do cluster_of(p) = c & participants[p].state = PART_KEPT end;
  cover "parked arrival answered ERROR at the root"
    c = ROOT & exists p : Participant do cluster_of(p) = c & participants[p].state = PART_PARKED end;
  cover "parked arrival answered ERROR at a member"
    c != ROOT & exists p : Participant do cluster_of(p) = c & participants[p].state = PART_PARKED end;
  for p : Participant do
    if cluster_of(p) = c & waiting(p) then
      answer_error(p);
    endif;
  end;
end;

procedure object_off(c : Cluster);
begin
  records[c].barrier := false;
  records[c].count := 0;
  records[c].held := false;
  records[c].generation := 0;
end;

procedure object_fresh(c : Cluster);
begin
  records[c].barrier := true;
  records[c].count := 0;
  records[c].held := false;
  records[c].generation := 0;
end;

procedure release_operation(c : Cluster; generation : Bit);
begin
  if records[c].barrier & records[c].held & records[c].generation = generation then
    check_all_arrived(c);
    for p : Participant do
      if cluster_of(p) = c & waiting(p) then
        answer_ok(p, generation);
      endif;
    end;
    records[c].generation := 1 - generation;
    next_round(c);
    if records[c].count = local_limit(c) then
      cover "RELEASE operation reports the next generation complete" true;
      records[c].count := 0;
      link_complete(c, records[c].generation);
    else
      records[c].held := false;
    endif;
  else
    log_error(DROP_NO_EFFECT);
  endif;
end;

procedure abort_operation(c : Cluster);
begin
  flush_object(c);
  object_off(c);
end;

procedure arrive(p : Participant);
var
  c : Cluster;
begin
  c := cluster_of(p);
  if combined(c) then
    if !records[c].held then
      records[c].count := records[c].count + 1;
      assert participants[p].due < GENERATION_LAST "generation bound reached";
      participants[p].due := participants[p].due + 1;
      if records[c].count = local_limit(c) then
        cover "local completion while the ABORT operation is owed" !entries[c].enable;
        records[c].count := 0;
        records[c].held := true;
        if is_core(p) then
          assert !exists q : Participant do cluster_of(q) = c & participants[q].state = PART_KEPT end
            "kept completer overwritten";
          participants[p].state := PART_KEPT;
        endif;
        link_complete(c, records[c].generation);
      elsif is_core(p) then
        participants[p].state := PART_PARKED;
      endif;
    elsif is_core(p) then
      answer_error(p);
    elsif records[c].count + 1 < local_limit(c)
          | (records[c].count < local_limit(c) & HELD_COUNT_REACHES_LIMIT = 1) then
      records[c].count := records[c].count + 1;
      cover "held doorbell count reaches the limit" records[c].count = local_limit(c);
      assert participants[p].due < GENERATION_LAST "generation bound reached";
      participants[p].due := participants[p].due + 1;
    else
      answer_error(p);
    endif;
  else
    -- Plain barrier as in release 1.0, reached only with COMBINED_WHILE_OWED or
    -- STOP_BEFORE_RECONFIGURE at 0
    records[c].count := records[c].count + 1;
    assert participants[p].due < GENERATION_LAST "generation bound reached";
    participants[p].due := participants[p].due + 1;
    if records[c].count = local_limit(c) then
      for q : Participant do
        if cluster_of(q) = c & participants[q].state = PART_PARKED then
          answer_ok(q, records[c].generation);
        endif;
      end;
      if is_core(p) then
        answer_ok(p, records[c].generation);
      endif;
      records[c].count := 0;
      records[c].generation := 1 - records[c].generation;
      next_round(c);
    elsif is_core(p) then
      participants[p].state := PART_PARKED;
    endif;
  endif;
end;

-- Link input, one message accepted in every step

procedure receive(m : Message);
var
  c : Cluster;
begin
  c := m.destination;
  if m.kind = LINK_ABORT then
    if EPOCH_CHECK = 1 & m.epoch != entries[c].epoch then
      cover "old-epoch ABORT dropped" true;
      log_drop(DROP_EPOCH, m);
    elsif !entries[c].enable then
      cover "ABORT for an aborted entry ignored" true;
    else
      cover "ABORT reaches a held object" records[c].held;
      cover "ABORT replaces an owed RELEASE operation" entries[c].local_owed;
      cover "ABORT clears an owed ARRIVE" c != entries[c].root & !mask_empty(entries[c].owed);
      cover "ABORT reaches the root while RELEASE messages are owed"
        c = entries[c].root & !mask_empty(entries[c].owed);
      entries[c].enable := false;
      clear_owed(c);
      if c = entries[c].root then
        entries[c].owed := entries[c].mask;
        entries[c].owed[c] := false;
        entries[c].owed[m.source] := false;
        entries[c].owed_abort := !mask_empty(entries[c].owed);
      endif;
      owe_local(c, true, 0);
    endif;
  elsif !entries[c].enable then
    cover "ARRIVE reaches an aborted root" m.kind = LINK_ARRIVE & aborted;
    cover "RELEASE reaches an aborted member" m.kind = LINK_RELEASE & aborted;
    log_drop(DROP_DISABLED, m);
  elsif EPOCH_CHECK = 1 & m.epoch != entries[c].epoch then
    cover "old-epoch ARRIVE dropped" m.kind = LINK_ARRIVE;
    cover "old-epoch RELEASE dropped" m.kind = LINK_RELEASE;
    log_drop(DROP_EPOCH, m);
  elsif m.kind = LINK_ARRIVE then
    if c != entries[c].root then
      log_drop(DROP_NOT_ROOT, m);
    elsif !entries[c].mask[m.source] | m.source = entries[c].root then
      log_drop(DROP_SOURCE, m);
    elsif entries[c].arrived[m.source] then
      log_drop(DROP_COUNTED, m);
    elsif m.generation != entries[c].generation then
      log_drop(DROP_GENERATION, m);
    else
      cover "fast member arrives for the next generation while a RELEASE is owed"
        exists d : Cluster do
          d != c & d != m.source & entries[c].owed[d] & !entries[c].owed_abort
        end;
      cover "fast member arrives for the next generation while a RELEASE is in flight"
        exists d : Cluster do
          d != c & d != m.source & in_flight(LINK_RELEASE, c, d, entries[c].epoch) > 0
        end;
      root_collect(c, m.source);
    endif;
  else
    if m.source != entries[c].root | c = entries[c].root then
      log_drop(DROP_SOURCE, m);
    elsif entries[c].local_owed then
      log_drop(DROP_OWED, m);
    else
      owe_local(c, false, m.generation);
    endif;
  endif;
end;

-- Link output register, lowest owed destination first

procedure load_output(c : Cluster);
var
  d : Cluster;
  m : Message;
begin
  d := CLUSTER_COUNT - 1;
  for e : Cluster do
    if entries[c].owed[CLUSTER_COUNT - 1 - e] then
      d := CLUSTER_COUNT - 1 - e;
    endif;
  end;
  if entries[c].owed_abort then
    m.kind := LINK_ABORT;
    m.generation := 0;
  elsif c = entries[c].root then
    m.kind := LINK_RELEASE;
    if FLIP_AT_COMPLETION = 1 then
      m.generation := 1 - entries[c].generation;
    else
      m.generation := entries[c].generation;
    endif;
  else
    m.kind := LINK_ARRIVE;
    m.generation := entries[c].generation;
  endif;
  m.destination := d;
  m.source := c;
  m.epoch := entries[c].epoch;
  outputs[c].valid := true;
  outputs[c].message := m;
  entries[c].owed[d] := false;
  if mask_empty(entries[c].owed) then
    entries[c].owed_abort := false;
    if FLIP_AT_COMPLETION = 0 & m.kind = LINK_RELEASE then
      entries[c].generation := 1 - entries[c].generation;
      clear_mask(entries[c].arrived);
    endif;
  endif;
end;

-- Software

function abort_settled() : boolean;
begin
  return forall c : Cluster do
    !entries[c].enable & mask_empty(entries[c].owed) & !entries[c].local_owed
  end;
end;

procedure begin_reconfigure();
begin
  phase := PHASE_RECONFIGURE;
  epoch_now := (epoch_now + 1) % EPOCH_COUNT;
  for c : Cluster do
    steps[c] := STEP_START;
    if STOP_BEFORE_RECONFIGURE = 1 then
      stopped[c] := true;
    endif;
  end;
end;

-- From the last configure step on, old-epoch messages meet entries of the new
-- epoch that stay enabled, so their drop no longer depends on the state. We
-- deliver them at once to keep the state count down.

procedure drain_old_messages();
var
  m : Message;
begin
  for c : Cluster do
    if outputs[c].valid then
      fabric_add(outputs[c].message);
      outputs[c].valid := false;
      undefine outputs[c].message;
    endif;
  end;
  while fabric_count > 0 do
    m := fabric[0];
    fabric_remove(0);
    receive(m);
  end;
end;

procedure note_abort();
begin
  if !aborted then
    aborted := true;
    disruptions_left := disruptions_left - 1;
  endif;
  triggers_left := triggers_left - 1;
end;

startstate "configured"
begin
  for c : Cluster do
    object_fresh(c);
    write_entry(c, true, 0);
    undefine outputs[c].message;
    outputs[c].valid := false;
    rounds[c] := 0;
    steps[c] := STEP_START;
    stopped[c] := false;
  end;
  fabric_count := 0;
  undefine fabric;
  for p : Participant do
    participants[p].state := PART_IDLE;
    participants[p].due := 0;
  end;
  phase := PHASE_RUN;
  epoch_now := 0;
  disruptions_left := DISRUPTIONS;
  aborted := false;
  triggers_left := TRIGGERS;
end;

-- Participants. A doorbell rings for the next generation only once its cluster
-- has completed the current one, as for a local barrier. An arrival on an off
-- object gets ERROR and changes nothing, so it is left out.

ruleset p : Participant do
  rule "participant arrives"
    participants[p].state = PART_IDLE & !stopped[cluster_of(p)] & records[cluster_of(p)].barrier
    & (is_core(p)
       | participants[p].due = rounds[cluster_of(p)] + (records[cluster_of(p)].held ? 1 : 0))
  ==>
  begin
    arrive(p);
    normalize();
  end;
end;

ruleset c : Cluster do

  -- Link output and local operations

  rule "link output loads"
    !outputs[c].valid & !mask_empty(entries[c].owed)
  ==>
  begin
    load_output(c);
  end;

  rule "fabric takes the output"
    outputs[c].valid
  ==>
  begin
    fabric_add(outputs[c].message);
    outputs[c].valid := false;
    undefine outputs[c].message;
  end;

  rule "link operation"
    entries[c].local_owed
  ==>
  var
    abort : boolean;
    generation : Bit;
  begin
    abort := entries[c].local_abort;
    if !abort then
      generation := entries[c].local_generation;
    endif;
    clear_local(c);
    if abort then
      abort_operation(c);
    else
      release_operation(c, generation);
    endif;
    normalize();
  end;

  -- Abort triggers

  rule "parity error"
    phase = PHASE_RUN & entries[c].enable & triggers_left > 0
    & (aborted | disruptions_left > 0)
  ==>
  begin
    note_abort();
    flush_object(c);
    object_off(c);
    link_trigger(c);
  end;

  rule "object rewritten while combined"
    phase = PHASE_RUN & entries[c].enable & triggers_left > 0
    & (aborted | disruptions_left > 0)
  ==>
  begin
    cover "rewrite with arrivals parked" exists p : Participant do cluster_of(p) = c & waiting(p) end;
    note_abort();
    flush_object(c);
    object_fresh(c);
    if STOP_BEFORE_RECONFIGURE = 1 then
      stopped[c] := true;
    endif;
    link_trigger(c);
  end;

  -- Reconfiguration steps in each cluster

  rule "software disables the entry"
    phase = PHASE_RECONFIGURE & steps[c] = STEP_START
  ==>
  begin
    write_entry(c, false, entries[c].epoch);
    steps[c] := STEP_DISABLED;
  end;

  rule "software writes the object"
    phase = PHASE_RECONFIGURE & steps[c] = STEP_DISABLED
  ==>
  begin
    flush_object(c);
    object_fresh(c);
    steps[c] := STEP_WRITTEN;
  end;

  rule "software configures the entry"
    phase = PHASE_RECONFIGURE & steps[c] = STEP_WRITTEN
    & forall d : Cluster do steps[d] = STEP_WRITTEN | steps[d] = STEP_CONFIGURED end
  ==>
  begin
    write_entry(c, true, epoch_now);
    steps[c] := STEP_CONFIGURED;
    if forall d : Cluster do steps[d] = STEP_CONFIGURED end then
      phase := PHASE_RUN;
      aborted := false;
      triggers_left := TRIGGERS;
      for d : Cluster do
        steps[d] := STEP_START;
        rounds[d] := 0;
        stopped[d] := false;
      end;
      for q : Participant do
        assert !waiting(q) "arrival parked across a reconfiguration";
        participants[q].state := PART_IDLE;
        participants[q].due := 0;
      end;
      drain_old_messages();
    endif;
  end;

end;

-- Fabric delivers any message after any delay

ruleset i : FabricIndex do
  rule "fabric delivers"
    i < fabric_count
  ==>
  var
    m : Message;
  begin
    m := fabric[i];
    fabric_remove(i);
    receive(m);
    normalize();
  end;
end;

-- Software never reuses an epoch that is still in flight. The hardware has 16
-- epochs for this.

rule "software starts a reconfiguration"
  phase = PHASE_RUN & !aborted & disruptions_left > 0
  & !epoch_in_flight((epoch_now + 1) % EPOCH_COUNT)
==>
begin
  cover "reconfiguration with a message in flight" epoch_in_flight(epoch_now);
  disruptions_left := disruptions_left - 1;
  begin_reconfigure();
end;

-- After an abort software waits until every entry is disabled and owes
-- nothing, because a LINK_CFG write clears an owed ABORT.

rule "software recovers from the abort"
  phase = PHASE_RUN & aborted & abort_settled()
  & !epoch_in_flight((epoch_now + 1) % EPOCH_COUNT)
==>
begin
  for p : Participant do
    assert !waiting(p) "parked arrival not answered by the abort";
  end;
  begin_reconfigure();
end;

-- Properties

invariant "one message in flight per member and direction"
  !clean() | forall m : Cluster do
    m = ROOT
    | (in_flight(LINK_ARRIVE, m, ROOT, epoch_now) <= 1 & in_flight(LINK_RELEASE, ROOT, m, epoch_now) <= 1)
  end;

invariant "record generation follows the ghost generation"
  !clean() | forall c : Cluster do
    records[c].barrier & records[c].generation = rounds[c] % 2
  end;

invariant "an off object holds no arrival"
  forall p : Participant do
    waiting(p) -> records[cluster_of(p)].barrier
  end;

invariant "a kept completer has a held record"
  forall p : Participant do
    participants[p].state = PART_KEPT -> records[cluster_of(p)].held
  end;

liveness "parked arrivals are answered"
  forall p : Participant do !waiting(p) end;
