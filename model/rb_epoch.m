-- Epoch protocol of the rollback unit at message level

const
  ROLLBACK_LIMIT : 1;
  QUEUE_DEPTH : 2;
  STORES : 3;
  READS : 2;
  COMMITS : 2;
  -- make model splits on these
  EVENTS_FIRST : 0;
  EVENTS_LAST : 2;
  IRREVOCABLE_FIRST : 0;
  IRREVOCABLE_LAST : 1;
  LOCK_DROPS_FIRST : 0;
  LOCK_DROPS_LAST : 1;
  BUS_ERRORS_FIRST : 0;
  BUS_ERRORS_LAST : 1;

type
  -- X and Y share one set of one way
  address_t : scalarset(2);
  value_t : 0..STORES + 1;
  generation_t : 0..3;
  count_t : 0..ROLLBACK_LIMIT + 1;
  slot_t : 0..QUEUE_DEPTH - 1;
  fill_t : 0..QUEUE_DEPTH;
  budget_t : 0..3;

  epoch_t : enum { FREE, FIXED, REVOCABLE, COMMIT, FORCE, DISCARD, UNLOCK };
  line_state_t : enum { LINE_INVALID, LINE_DIRTY, LINE_CLEAN };
  write_kind_t : enum { WRITE_BUFFERED, WRITE_IRREVOCABLE, WRITE_COMMIT };
  read_kind_t : enum { READ_MERGED, READ_IRREVOCABLE };
  -- STORE: beat taken, not yet stored; SORT: taken, not yet sorted; DEFERRED: sorted
  -- during a commit or forced drain; HELD: waiting for its drain or confirmation
  phase_t : enum { PHASE_STORE, PHASE_SORT, PHASE_DEFERRED, PHASE_HELD, PHASE_COMMIT,
                   PHASE_MEMORY, PHASE_ANSWER };
  response_t : enum { OKAY, SLVERR };
  pass_kind_t : enum { PASS_COMMIT, PASS_FORCE, PASS_UNLOCK };
  -- RUN: issues requests; TAIL: judged, still presents requests until the frame flushes;
  -- RESET: flushed, held in warm reset; STOP: safe state
  group_t : enum { GROUP_RUN, GROUP_TAIL, GROUP_RESET, GROUP_STOP };

  write_r : record
    kind : write_kind_t;
    address : address_t;
    value : value_t;
    phase : phase_t;
    overflowed : boolean;
    confirmed : boolean;
    response : response_t;
    -- ghosts
    revoked : boolean;
    divergent : boolean;
  end;

  read_r : record
    kind : read_kind_t;
    address : address_t;
    phase : phase_t;
    confirmed : boolean;
    generation : generation_t;
    served : boolean;
    memory_value : value_t;
    value : value_t;
    response : response_t;
    -- ghosts
    allowed : array[value_t] of boolean;
    revoked : boolean;
  end;

  line_r : record
    state : line_state_t;
    address : address_t;
    value : value_t;
    generation : generation_t;
    divergent : boolean;
  end;

  drain_write_r : record
    active : boolean;
    address : address_t;
    value : value_t;
    divergent : boolean;
  end;

var
  -- unit
  state : epoch_t;
  lock : boolean;
  arm : boolean;
  settled : boolean;
  unconfirmed : boolean;
  count : count_t;
  entered_revocable : boolean;
  drain_started : boolean;
  discard_waiting : boolean;
  found_revocable : boolean;
  line : line_r;
  writes : array[slot_t] of write_r;
  write_count : fill_t;
  reads : array[slot_t] of read_r;
  read_count : fill_t;
  pass_running : boolean;
  pass_kind : pass_kind_t;
  pass_bus_error : boolean;
  drain_write : drain_write_r;
  generation : generation_t;
  oldest : generation_t;

  -- interconnect
  memory : array[address_t] of value_t;

  -- environment
  group : group_t;
  rollback : boolean;
  event_flight : boolean;
  event_armed : boolean;
  events_left : budget_t;
  irrevocable_left : budget_t;
  lock_drops_left : budget_t;
  bus_errors_left : budget_t;
  stores_left : budget_t;
  reads_left : budget_t;
  commits_left : budget_t;
  chosen : boolean;

  -- ghosts
  expected : array[address_t] of value_t;
  checkpoint : array[address_t] of value_t;
  lost : array[address_t] of boolean;
  rollbacks : 0..2;
  overflowed : boolean;
  commits_passed : 0..2;

-- helpers

function older_or_same(read_generation : generation_t; copy_generation : generation_t) : boolean;
begin
  -- ages counted back from the current generation
  return (generation + 4 - read_generation) % 4 >= (generation + 4 - copy_generation) % 4;
end;

function store_waiting() : boolean;
begin
  return exists i : slot_t do i < write_count & writes[i].phase = PHASE_STORE endexists;
end;

function beat_waiting_apart_from_overflow() : boolean;
begin
  return exists i : slot_t do
    i < write_count & writes[i].phase = PHASE_STORE & !writes[i].overflowed
  endexists;
end;

function overflow_waiting() : boolean;
begin
  return exists i : slot_t do
    i < write_count & writes[i].phase = PHASE_STORE & writes[i].overflowed
  endexists;
end;

function irrevocable_waiting() : boolean;
begin
  return (exists i : slot_t do
            i < write_count & writes[i].kind = WRITE_IRREVOCABLE &
            (writes[i].phase = PHASE_DEFERRED | writes[i].phase = PHASE_HELD)
          endexists) |
         (exists i : slot_t do
            i < read_count & reads[i].kind = READ_IRREVOCABLE &
            (reads[i].phase = PHASE_DEFERRED | reads[i].phase = PHASE_HELD)
          endexists);
end;

-- a request of this kind is pending and holds later ones of its kind
function write_held() : boolean;
begin
  return exists i : slot_t do i < write_count & writes[i].kind != WRITE_BUFFERED endexists;
end;

function read_held() : boolean;
begin
  return exists i : slot_t do i < read_count & reads[i].kind = READ_IRREVOCABLE endexists;
end;

function write_of(a : address_t) : boolean;
begin
  return exists i : slot_t do
    i < write_count & writes[i].kind != WRITE_COMMIT & writes[i].address = a
  endexists;
end;

function reads_of_generation(g : generation_t) : boolean;
begin
  return exists i : slot_t do
    i < read_count & reads[i].phase = PHASE_MEMORY & reads[i].generation = g
  endexists;
end;

-- dirty in the sense of the irrevocable sort: a dirty line, a beat on its way or waiting
function dirty() : boolean;
begin
  return line.state = LINE_DIRTY | store_waiting();
end;

function arm_condition() : boolean;
begin
  return lock & count < ROLLBACK_LIMIT & !irrevocable_waiting() & !overflow_waiting() &
         (state = REVOCABLE | (state = COMMIT & (drain_started | entered_revocable)));
end;

-- the arm pair, and the arm settle that restarts while it shows armed
procedure update_arm();
begin
  arm := arm_condition();
  if arm then settled := false; endif;
end;

-- a pass whose end would reuse a generation still in use waits
function pass_may_start() : boolean;
begin
  return !pass_running & !drain_write.active & (generation + 4 - oldest) % 4 < 3;
end;

procedure start_pass(kind : pass_kind_t);
begin
  pass_running := true;
  pass_kind := kind;
  pass_bus_error := false;
end;

procedure remove_write(i : slot_t);
begin
  for j : slot_t do
    if j >= i & j + 1 < write_count then writes[j] := writes[j + 1]; endif;
  endfor;
  undefine writes[write_count - 1];
  write_count := write_count - 1;
end;

procedure remove_read(i : slot_t);
begin
  for j : slot_t do
    if j >= i & j + 1 < read_count then reads[j] := reads[j + 1]; endif;
  endfor;
  undefine reads[read_count - 1];
  read_count := read_count - 1;
end;

procedure answer_write(i : slot_t; r : response_t);
begin
  assert writes[i].phase != PHASE_ANSWER "write answered twice";
  writes[i].phase := PHASE_ANSWER;
  writes[i].response := r;
  undefine writes[i].confirmed;
  writes[i].overflowed := false;
end;

procedure answer_read(i : slot_t; r : response_t; v : value_t);
begin
  assert reads[i].phase != PHASE_ANSWER "read answered twice";
  reads[i].phase := PHASE_ANSWER;
  reads[i].response := r;
  reads[i].value := v;
  undefine reads[i].confirmed;
  undefine reads[i].generation;
  undefine reads[i].served;
  undefine reads[i].memory_value;
end;

procedure write_memory(a : address_t; v : value_t; divergent : boolean);
begin
  assert !divergent "a write taken after the judgment reaches memory";
  memory[a] := v;
end;

-- discard the buffer, with the epoch found revocable or not
procedure discard(revocable : boolean; counted : boolean);
begin
  assert !event_armed | (counted & count < ROLLBACK_LIMIT)
    "an error judged while armed finds the epoch not revocable";
  if counted & count <= ROLLBACK_LIMIT then count := count + 1; endif;
  found_revocable := revocable;
  discard_waiting := false;
  drain_started := false;
  undefine entered_revocable;
  undefine line;
  line.state := LINE_INVALID;
  -- stores in flight are dropped, held accesses and the COMMIT answered
  for i : slot_t do
    if i < write_count then
      if writes[i].phase = PHASE_STORE then
        answer_write(i, OKAY);
      elsif writes[i].phase = PHASE_SORT | writes[i].phase = PHASE_DEFERRED |
            writes[i].phase = PHASE_HELD | writes[i].phase = PHASE_COMMIT then
        answer_write(i, SLVERR);
      endif;
    endif;
  endfor;
  for i : slot_t do
    if i < read_count then
      if reads[i].phase = PHASE_SORT | reads[i].phase = PHASE_DEFERRED |
         reads[i].phase = PHASE_HELD then
        -- kept in order behind reads at the interconnect
        reads[i].phase := PHASE_DEFERRED;
        reads[i].response := SLVERR;
      endif;
    endif;
  endfor;
  if lock then state := DISCARD; else state := UNLOCK; endif;
end;

-- the end of a pass as the controller sees it
procedure pass_finished();
var next : epoch_t;
begin
  pass_running := false;
  undefine pass_kind;
  generation := (generation + 1) % 4;
  if state = COMMIT then
    for i : slot_t do
      if i < write_count & writes[i].kind = WRITE_COMMIT then
        if pass_bus_error then answer_write(i, SLVERR); else answer_write(i, OKAY); endif;
      endif;
    endfor;
    if pass_bus_error then next := FIXED; else next := REVOCABLE; endif;
    if !pass_bus_error & commits_passed < 2 then commits_passed := commits_passed + 1; endif;
  elsif state = FORCE then
    next := FIXED;
  else
    next := UNLOCK;
  endif;
  if discard_waiting then
    -- the commit's drain moved the checkpoint, a forced drain left the epoch fixed
    discard(state = COMMIT & !pass_bus_error, state = COMMIT);
  else
    drain_started := false;
    undefine entered_revocable;
    if lock then state := next; else state := UNLOCK; endif;
  endif;
  pass_bus_error := false;
end;

startstate "reset"
begin
  state := FREE;
  lock := false;
  arm := false;
  settled := true;
  unconfirmed := false;
  count := 0;
  undefine entered_revocable;
  drain_started := false;
  discard_waiting := false;
  found_revocable := false;
  undefine line;
  line.state := LINE_INVALID;
  undefine writes;
  write_count := 0;
  undefine reads;
  read_count := 0;
  pass_running := false;
  undefine pass_kind;
  pass_bus_error := false;
  undefine drain_write;
  drain_write.active := false;
  generation := 0;
  oldest := 0;
  for a : address_t do
    memory[a] := 0;
    expected[a] := 0;
    checkpoint[a] := 0;
    lost[a] := false;
  endfor;
  group := GROUP_RUN;
  rollback := false;
  event_flight := false;
  event_armed := false;
  events_left := 0;
  irrevocable_left := 0;
  lock_drops_left := 0;
  bus_errors_left := 0;
  stores_left := STORES;
  reads_left := READS;
  commits_left := COMMITS;
  chosen := false;
  rollbacks := 0;
  overflowed := false;
  commits_passed := 0;
end;

ruleset e : EVENTS_FIRST..EVENTS_LAST; i : IRREVOCABLE_FIRST..IRREVOCABLE_LAST;
        l : LOCK_DROPS_FIRST..LOCK_DROPS_LAST; b : BUS_ERRORS_FIRST..BUS_ERRORS_LAST do
  rule "environment chosen, port locks"
    !chosen
  ==>
  begin
    chosen := true;
    events_left := e;
    irrevocable_left := i;
    lock_drops_left := l;
    bus_errors_left := b;
    -- the pass-through is idle at a lock in the frame
    lock := true;
    state := FIXED;
    settled := true;
  end;
end;

-- group requests

function takes_writes() : boolean;
begin
  return lock & (state = FIXED | state = REVOCABLE | state = DISCARD) &
         write_count < QUEUE_DEPTH & !write_held() & !store_waiting();
end;

function takes_reads() : boolean;
begin
  return lock & state != FREE & state != UNLOCK & read_count < QUEUE_DEPTH & !read_held();
end;

function presents() : boolean;
begin
  return group = GROUP_RUN | group = GROUP_TAIL;
end;

procedure take_write(kind : write_kind_t; a : address_t; v : value_t);
var i : slot_t;
begin
  i := write_count;
  write_count := write_count + 1;
  undefine writes[i];
  writes[i].kind := kind;
  writes[i].overflowed := false;
  writes[i].revoked := false;
  writes[i].divergent := group != GROUP_RUN;
  if kind != WRITE_COMMIT then
    writes[i].address := a;
    writes[i].value := v;
  endif;
  if state = DISCARD then
    writes[i].revoked := true;
    writes[i].phase := PHASE_ANSWER;
    writes[i].response := OKAY;
  else
    unconfirmed := true;
    if kind = WRITE_BUFFERED then
      writes[i].phase := PHASE_STORE;
    else
      writes[i].phase := PHASE_SORT;
      writes[i].confirmed := false;
    endif;
  endif;
  if group = GROUP_RUN & kind != WRITE_COMMIT then
    expected[a] := v;
    for j : slot_t do
      if j < read_count & reads[j].address = a & !reads[j].revoked then
        reads[j].allowed[v] := true;
      endif;
    endfor;
  endif;
end;

procedure take_read(kind : read_kind_t; a : address_t);
var i : slot_t;
begin
  i := read_count;
  read_count := read_count + 1;
  undefine reads[i];
  reads[i].kind := kind;
  reads[i].address := a;
  reads[i].revoked := group != GROUP_RUN;
  for v : value_t do reads[i].allowed[v] := v = expected[a]; endfor;
  if state = DISCARD then
    reads[i].revoked := true;
    reads[i].phase := PHASE_DEFERRED;
    reads[i].response := SLVERR;
  elsif kind = READ_MERGED then
    reads[i].phase := PHASE_MEMORY;
    reads[i].generation := generation;
    reads[i].served := false;
  else
    reads[i].phase := PHASE_SORT;
    reads[i].confirmed := false;
  endif;
end;

-- every write carries a value of its own
ruleset a : address_t do
  rule "group stores"
    presents() & takes_writes() & stores_left > 0
  ==>
  begin
    take_write(WRITE_BUFFERED, a, stores_left);
    stores_left := stores_left - 1;
    update_arm();
  end;

  rule "group writes irrevocably"
    presents() & takes_writes() & irrevocable_left > 0
  ==>
  begin
    irrevocable_left := irrevocable_left - 1;
    take_write(WRITE_IRREVOCABLE, a, STORES + 1);
    update_arm();
  end;
end;

ruleset a : address_t do
  -- a core does not load an address whose store it has not seen answered
  rule "group reads"
    presents() & takes_reads() & reads_left > 0 & !write_of(a)
  ==>
  begin
    reads_left := reads_left - 1;
    take_read(READ_MERGED, a);
    update_arm();
  end;

  rule "group reads irrevocably"
    presents() & takes_reads() & irrevocable_left > 0 & !write_of(a)
  ==>
  begin
    irrevocable_left := irrevocable_left - 1;
    take_read(READ_IRREVOCABLE, a);
    update_arm();
  end;
end;

-- software fences before COMMIT, so no write of the group is outstanding
ruleset a : address_t do
  rule "group writes COMMIT"
    presents() & takes_writes() & write_count = 0 & commits_left > 0
  ==>
  begin
    commits_left := commits_left - 1;
    take_write(WRITE_COMMIT, a, 0);
    update_arm();
  end;
end;

-- answers handed over to the group, in order per channel

rule "B handed over"
  write_count > 0 & writes[0].phase = PHASE_ANSWER
==>
begin
  if writes[0].kind = WRITE_COMMIT & writes[0].response = OKAY & !writes[0].revoked then
    for a : address_t do
      assert lost[a] | memory[a] = checkpoint[a]
        "COMMIT answered OKAY before memory holds the checkpoint";
    endfor;
  endif;
  remove_write(0);
  update_arm();
end;

rule "R handed over"
  read_count > 0 & reads[0].phase = PHASE_ANSWER
==>
begin
  if !reads[0].revoked then
    assert reads[0].response = OKAY "a read of a running group answered SLVERR";
    assert lost[reads[0].address] | reads[0].allowed[reads[0].value] "a read returns a value the specification does not allow";
  endif;
  remove_read(0);
  update_arm();
end;

-- local SLVERR answers wait for every older read at the interconnect
rule "local read answer"
  read_count > 0 & reads[0].phase = PHASE_DEFERRED & !isundefined(reads[0].response)
==>
begin
  answer_read(0, reads[0].response, 0);
end;

-- confirmation: no event shows within the window of a handshake

rule "write confirmed"
  unconfirmed & !event_flight
==>
begin
  unconfirmed := false;
end;

ruleset i : slot_t do
  rule "irrevocable write confirmed"
    i < write_count & writes[i].kind = WRITE_IRREVOCABLE & !isundefined(writes[i].confirmed) &
    !writes[i].confirmed & !event_flight
  ==>
  begin
    writes[i].confirmed := true;
  end;

  rule "irrevocable read confirmed"
    i < read_count & reads[i].kind = READ_IRREVOCABLE & !isundefined(reads[i].confirmed) &
    !reads[i].confirmed & !event_flight
  ==>
  begin
    reads[i].confirmed := true;
  end;
end;

-- arm settle; an error judged while armed reaches the unit before it has passed
rule "arm settle passed"
  !arm & !settled & !(event_flight & event_armed)
==>
begin
  settled := true;
end;

-- sorting of COMMIT and irrevocable accesses

ruleset i : slot_t do
  rule "COMMIT sorted"
    i < write_count & writes[i].kind = WRITE_COMMIT &
    (writes[i].phase = PHASE_SORT | writes[i].phase = PHASE_DEFERRED) &
    (state = FIXED | state = REVOCABLE | state = UNLOCK |
     (state = FORCE & writes[i].phase = PHASE_SORT))
  ==>
  begin
    if state = UNLOCK then
      answer_write(i, SLVERR);
    elsif state = FORCE then
      writes[i].phase := PHASE_DEFERRED;
    else
      writes[i].phase := PHASE_COMMIT;
      entered_revocable := state = REVOCABLE;
      drain_started := false;
      state := COMMIT;
    endif;
    update_arm();
  end;

  rule "irrevocable write sorted"
    i < write_count & writes[i].kind = WRITE_IRREVOCABLE &
    (writes[i].phase = PHASE_SORT | writes[i].phase = PHASE_DEFERRED) &
    (state = FIXED | state = REVOCABLE | state = UNLOCK |
     ((state = COMMIT | state = FORCE) & writes[i].phase = PHASE_SORT))
  ==>
  begin
    if state = COMMIT | state = FORCE then
      writes[i].phase := PHASE_DEFERRED;
    elsif state = REVOCABLE | (state = FIXED & dirty()) then
      writes[i].phase := PHASE_HELD;
      entered_revocable := state = REVOCABLE;
      drain_started := false;
      state := FORCE;
    else
      writes[i].phase := PHASE_HELD;
    endif;
    update_arm();
  end;

  rule "irrevocable read sorted"
    i < read_count & reads[i].kind = READ_IRREVOCABLE &
    (reads[i].phase = PHASE_SORT | reads[i].phase = PHASE_DEFERRED) &
    isundefined(reads[i].response) &
    (state = FIXED | state = REVOCABLE | state = UNLOCK |
     ((state = COMMIT | state = FORCE) & reads[i].phase = PHASE_SORT))
  ==>
  begin
    if state = COMMIT | state = FORCE then
      reads[i].phase := PHASE_DEFERRED;
    elsif state = REVOCABLE | (state = FIXED & dirty()) then
      reads[i].phase := PHASE_HELD;
      entered_revocable := state = REVOCABLE;
      drain_started := false;
      state := FORCE;
    else
      reads[i].phase := PHASE_HELD;
    endif;
    update_arm();
  end;

  -- passed once confirmed, after its forced drain, or after the unlock drain
  rule "irrevocable write presented"
    i < write_count & writes[i].kind = WRITE_IRREVOCABLE & writes[i].phase = PHASE_HELD &
    writes[i].confirmed & !pass_running &
    (state = FIXED | (state = UNLOCK & line.state != LINE_DIRTY & !store_waiting()))
  ==>
  begin
    writes[i].phase := PHASE_MEMORY;
    undefine writes[i].confirmed;
    update_arm();
  end;

  rule "irrevocable read presented"
    i < read_count & reads[i].kind = READ_IRREVOCABLE & reads[i].phase = PHASE_HELD &
    reads[i].confirmed & !pass_running &
    (state = FIXED | (state = UNLOCK & line.state != LINE_DIRTY & !store_waiting()))
  ==>
  begin
    reads[i].phase := PHASE_MEMORY;
    undefine reads[i].confirmed;
    reads[i].generation := generation;
    reads[i].served := false;
    update_arm();
  end;
end;

-- store of the oldest beat taken

rule "beat stored or waits"
  write_count > 0 & state != DISCARD &
  exists i : slot_t do
    i < write_count & writes[i].phase = PHASE_STORE & !writes[i].overflowed
  endexists
==>
var i : slot_t;
begin
  for j : slot_t do
    if j < write_count & writes[j].phase = PHASE_STORE then i := j; endif;
  endfor;
  if line.state = LINE_INVALID |
     (line.state = LINE_DIRTY & line.address = writes[i].address) then
    if line.state = LINE_INVALID then
      line.divergent := false;
      undefine line.generation;
    endif;
    line.state := LINE_DIRTY;
    line.address := writes[i].address;
    line.value := writes[i].value;
    line.divergent := line.divergent | writes[i].divergent;
    answer_write(i, OKAY);
  elsif line.state = LINE_DIRTY then
    -- every way of the set dirty
    writes[i].overflowed := true;
    overflowed := true;
    if state = FIXED | state = REVOCABLE then
      entered_revocable := state = REVOCABLE;
      drain_started := false;
      state := FORCE;
    endif;
  endif;
  update_arm();
end;

-- an overflowed beat tries again once its set has changed
rule "overflowed beat retried"
  write_count > 0 & state != DISCARD & line.state != LINE_DIRTY &
  exists i : slot_t do
    i < write_count & writes[i].phase = PHASE_STORE & writes[i].overflowed
  endexists
==>
begin
  for j : slot_t do
    if j < write_count & writes[j].phase = PHASE_STORE then
      writes[j].overflowed := false;
    endif;
  endfor;
  update_arm();
end;

-- drain passes

rule "commit drain starts"
  state = COMMIT & !drain_started & (!unconfirmed | discard_waiting) &
  !beat_waiting_apart_from_overflow() &
  pass_may_start()
==>
begin
  start_pass(PASS_COMMIT);
  drain_started := true;
  count := 0;
  -- the new checkpoint holds everything the group wrote before COMMIT
  for a : address_t do checkpoint[a] := expected[a]; endfor;
  update_arm();
end;

rule "forced drain starts"
  state = FORCE & !drain_started & settled & !unconfirmed &
  !beat_waiting_apart_from_overflow() & pass_may_start()
==>
begin
  start_pass(PASS_FORCE);
  drain_started := true;
  update_arm();
end;

rule "unlock drain starts"
  state = UNLOCK & line.state = LINE_DIRTY & settled & !unconfirmed &
  !beat_waiting_apart_from_overflow() &
  pass_may_start()
==>
begin
  start_pass(PASS_UNLOCK);
  update_arm();
end;

rule "drain picks the line"
  pass_running & line.state = LINE_DIRTY & !drain_write.active
==>
begin
  drain_write.active := true;
  drain_write.address := line.address;
  drain_write.value := line.value;
  drain_write.divergent := line.divergent;
  line.state := LINE_CLEAN;
  line.generation := generation;
end;

-- the interconnect performs the drain write and answers it
ruleset failed : boolean do
  rule "drain write done, B"
    drain_write.active & (!failed | bus_errors_left > 0)
  ==>
  begin
    if failed then
      -- memory is left unchanged by a write answered SLVERR, and the line is lost
      bus_errors_left := bus_errors_left - 1;
      lost[drain_write.address] := true;
      pass_bus_error := true;
    else
      write_memory(drain_write.address, drain_write.value, drain_write.divergent);
    endif;
    undefine drain_write;
    drain_write.active := false;
  end;
end;

rule "pass finishes"
  pass_running & line.state != LINE_DIRTY & !drain_write.active
==>
begin
  pass_finished();
  update_arm();
end;

rule "generation retires"
  oldest != generation & !reads_of_generation(oldest)
==>
begin
  if line.state = LINE_CLEAN & line.generation = oldest then
    undefine line;
    line.state := LINE_INVALID;
  endif;
  oldest := (oldest + 1) % 4;
end;

-- the interconnect

ruleset i : slot_t do
  -- a read may be served before an older write
  rule "memory serves a read"
    i < read_count & reads[i].phase = PHASE_MEMORY & !reads[i].served
  ==>
  begin
    reads[i].served := true;
    reads[i].memory_value := memory[reads[i].address];
  end;

  rule "irrevocable write done, B"
    i < write_count & writes[i].phase = PHASE_MEMORY
  ==>
  begin
    write_memory(writes[i].address, writes[i].value, writes[i].divergent);
    answer_write(i, OKAY);
  end;
end;

-- R beats return in AR order (one ID) and are merged
ruleset i : slot_t do
  rule "R beat merged"
    i < read_count & reads[i].phase = PHASE_MEMORY & reads[i].served &
    forall j : slot_t do j < i -> reads[j].phase != PHASE_MEMORY endforall
  ==>
  var v : value_t;
  begin
    v := reads[i].memory_value;
    if reads[i].kind = READ_MERGED & line.state != LINE_INVALID &
       line.address = reads[i].address then
      if line.state = LINE_DIRTY |
         older_or_same(reads[i].generation, line.generation) then
        v := line.value;
      endif;
    endif;
    answer_read(i, OKAY, v);
  end;
end;

-- the frame

rule "frame judges an error"
  events_left > 0 & !event_flight & state != FREE
==>
begin
  events_left := events_left - 1;
  event_flight := true;
  event_armed := false;
  if group = GROUP_RUN then
    event_armed := arm;
    rollback := arm;
    group := GROUP_TAIL;
    -- answers to a judged group are not checked
    for i : slot_t do
      if i < write_count then writes[i].revoked := true; endif;
      if i < read_count then reads[i].revoked := true; endif;
    endfor;
  endif;
end;

rule "error event reaches the unit"
  event_flight
==>
var
  confirmed : boolean;
begin
  confirmed := !unconfirmed;
  event_flight := false;
  unconfirmed := true;
  -- everything the group has outstanding is sunk by the frame
  for i : slot_t do
    if i < write_count then writes[i].revoked := true; endif;
    if i < read_count then reads[i].revoked := true; endif;
  endfor;
  switch state
  case FIXED:
    -- a frame that judged the error in the last armed cycles rolls back all the same
    discard(false, !settled);
  case REVOCABLE:
    discard(true, true);
  case COMMIT:
    -- once the COMMIT is confirmed the commit finishes, also when its drain has not started
    if drain_started | confirmed | discard_waiting then
      discard_waiting := true;
    else
      discard(entered_revocable, entered_revocable | !settled);
    endif;
  case FORCE:
    if drain_started then
      assert !event_armed "an error judged while armed meets a started forced drain";
      discard_waiting := true;
    else
      discard(entered_revocable, entered_revocable | !settled);
    endif;
  case DISCARD:
    assert !event_armed "an error judged while armed meets a discard";
  case UNLOCK:
    assert !event_armed "an error judged while armed meets an unlock";
    if !pass_running then
      undefine line;
      line.state := LINE_INVALID;
    endif;
    for i : slot_t do
      if i < write_count then
        if writes[i].phase = PHASE_STORE then
          answer_write(i, OKAY);
        elsif writes[i].phase = PHASE_HELD | writes[i].phase = PHASE_SORT then
          answer_write(i, SLVERR);
        endif;
      endif;
      if i < read_count then
        if reads[i].phase = PHASE_HELD | reads[i].phase = PHASE_SORT then
          reads[i].phase := PHASE_DEFERRED;
          reads[i].response := SLVERR;
        endif;
      endif;
    endfor;
  else
    assert false "error event in an unexpected state";
  endswitch;
  event_armed := false;
  update_arm();
end;

rule "frame flushes the group"
  group = GROUP_TAIL & !event_flight
==>
begin
  group := GROUP_RESET;
end;

-- quiet: nothing presented, outstanding or pending
rule "discard ends"
  state = DISCARD & group != GROUP_TAIL & !event_flight & write_count = 0 & read_count = 0
==>
begin
  if found_revocable then state := REVOCABLE; else state := FIXED; endif;
  found_revocable := false;
  if group = GROUP_RESET then
    if rollback then
      -- the members restart from the checkpoint
      for a : address_t do
        assert lost[a] | memory[a] = checkpoint[a] "memory differs from the checkpoint at a rollback";
        expected[a] := checkpoint[a];
      endfor;
      rollbacks := rollbacks + (rollbacks < 2 ? 1 : 0);
      group := GROUP_RUN;
    else
      group := GROUP_STOP;
    endif;
    rollback := false;
  endif;
  update_arm();
end;

-- a group left in warm reset by a discard that an unlock ended
rule "group released after an unlock"
  group = GROUP_RESET & state != DISCARD & !event_flight
==>
begin
  group := GROUP_STOP;
  rollback := false;
end;

-- the frame drops the lock only while its group runs or after its safe state
rule "lock drops"
  lock & lock_drops_left > 0 & state != FREE & !event_flight &
  (group = GROUP_RUN | group = GROUP_STOP)
==>
begin
  lock_drops_left := lock_drops_left - 1;
  lock := false;
  if state = FIXED | state = REVOCABLE | state = DISCARD then
    state := UNLOCK;
  endif;
  update_arm();
end;

rule "port freed"
  state = UNLOCK & line.state != LINE_DIRTY & !pass_running & !drain_write.active &
  write_count = 0 & read_count = 0 & !event_flight
==>
begin
  state := FREE;
  count := 0;
  update_arm();
end;

rule "port locks again"
  state = FREE & !lock & lock_drops_left = 0 & group = GROUP_RUN & chosen
==>
begin
  lock := true;
  state := FIXED;
end;

-- the end of a run: nothing outstanding and nothing left to do
rule "run at rest"
  chosen & write_count = 0 & read_count = 0 & !pass_running & !drain_write.active &
  !event_flight & group != GROUP_TAIL & state != DISCARD & state != COMMIT & state != FORCE &
  (state != UNLOCK | line.state = LINE_INVALID)
==>
begin
end;

invariant "one pass at a time, and only in a draining state"
  pass_running -> (state = COMMIT | state = FORCE | state = UNLOCK);

invariant "writes are held while a drain runs"
  pass_running -> !exists i : slot_t do
    i < write_count & (writes[i].phase = PHASE_MEMORY)
  endexists;

invariant "armed only while memory equals the checkpoint or the commit's drain moves it"
  arm -> (state = REVOCABLE | state = COMMIT);

invariant "a divergent line is never drained"
  drain_write.active -> !drain_write.divergent;

invariant "the count stays within the limit while armed"
  arm -> count < ROLLBACK_LIMIT;

liveness "every request is answered"
  write_count = 0 & read_count = 0;

cover "read merged with a clean copy after memory served it before the drain write"
  exists i : slot_t do
    i < read_count & reads[i].phase = PHASE_MEMORY & reads[i].served & line.state = LINE_CLEAN &
    line.address = reads[i].address & reads[i].memory_value != line.value &
    !drain_write.active & !pass_running
  endexists;
cover "rollback"
  rollbacks > 0;
cover "second rollback after a commit"
  rollbacks > 1;
cover "overflow"
  overflowed;
cover "error during a commit drain"
  state = COMMIT & discard_waiting & drain_started;
cover "error after a COMMIT is confirmed, before its drain"
  state = COMMIT & discard_waiting & !drain_started;
cover "error during a forced drain"
  state = FORCE & discard_waiting;
cover "COMMIT waits behind a forced drain"
  exists i : slot_t do
    i < write_count & writes[i].kind = WRITE_COMMIT & writes[i].phase = PHASE_DEFERRED
  endexists;
cover "irrevocable write at memory"
  exists i : slot_t do i < write_count & writes[i].phase = PHASE_MEMORY endexists;
cover "discard in FIXED"
  state = DISCARD & !found_revocable;
cover "unlock drain"
  pass_running & pass_kind = PASS_UNLOCK;
cover "rollback limit reached"
  state = REVOCABLE & count = ROLLBACK_LIMIT;
cover "two commits"
  commits_passed > 1;
cover "bus error on a commit drain"
  state = COMMIT & pass_bus_error;
