-- Join and exit protocol of the group sequencer at message level

const
  NUM_CORES : 4;
  NUM_GROUPS : 2;
  -- make model checks one faulty core per run
  FAULTY_FIRST : 0;
  FAULTY_LAST : NUM_CORES - 1;

type
  core_t : 0..NUM_CORES-1;
  group_t : 0..NUM_GROUPS-1;
  count_t : 0..NUM_CORES;
  rank_t : 1..NUM_CORES;
  size_t : 2..3;

  op_t : enum { OP_NONE, OP_JOIN, OP_EXIT, OP_REQ2, OP_REQ3 };
  answer_t : enum { ANS_NONE, ANS_REJECT, ANS_SUCCESS, ANS_BUSY, ANS_OKAY, ANS_SLVERR };
  software_t : enum { SW_FREE, SW_WAIT, SW_MEMBER, SW_RESET, SW_ISOLATED };
  join_state_t : enum { J_IDLE, J_BARRIER, J_DRAIN };
  group_state_t : enum { G_NONE, G_LOCKED, G_EXIT, G_QUIESCE, G_SAFE };
  group_software_t : enum { GS_RUN, GS_EXITING, GS_DONE };
  source_t : enum { SRC_CORE, SRC_GROUP0, SRC_GROUP1 };

  -- One window access per port, held until answered or flushed
  port_r : record
    op : op_t;
    seen : boolean;
    answer : answer_t;
    source : source_t;
  end;

  group_r : record
    state : group_state_t;
    size : size_t;
    owner : core_t;
    members : array[core_t] of boolean;
    live : array[core_t] of boolean;
    exit_bit : array[core_t] of boolean;
    handed : array[core_t] of boolean;
    tail : boolean;
    waiting : boolean;
    software : group_software_t;
  end;

  -- a divergence owed to the error unit, judged and then reacted to
  divergence_r : record
    active : boolean;
    judged : boolean;
    group : group_t;
    gone : boolean;
    outvote : boolean;
  end;

var
  faulty : core_t;
  software : array[core_t] of software_t;
  port : array[core_t] of port_r;
  platform_reset : array[core_t] of boolean;
  member : array[core_t] of boolean;
  isolated : array[core_t] of boolean;

  join_state : join_state_t;
  join_size : size_t;
  call : array[core_t] of boolean;
  arrived : array[core_t] of boolean;
  accepted : array[core_t] of boolean;

  groups : array[group_t] of group_r;
  divergence : divergence_r;

  -- environment faults left in this run
  faults_left : 0..1;
  joins_left : 0..2;

  -- ghosts
  rank : array[core_t] of rank_t;
  next_rank : rank_t;
  lock_ghost : array[core_t] of boolean;
  unjudged : boolean;

-- helpers

function group_source(g : group_t) : source_t;
begin
  if g = 0 then return SRC_GROUP0; else return SRC_GROUP1; endif;
end;

function carries(p : core_t; g : group_t) : boolean;
begin
  -- the owner may already belong to a newer group while this one finishes its exit
  return groups[g].state != G_NONE & groups[g].owner = p &
         (groups[g].size = 3 | groups[g].members[p] | (isolated[p] & !groups[g].tail));
end;

function carried(p : core_t) : boolean;
begin
  return exists g : group_t do carries(p, g) endexists;
end;

function port_source(p : core_t) : source_t;
begin
  for g : group_t do
    if carries(p, g) then return group_source(g); endif;
  endfor;
  return SRC_CORE;
end;

function lock_of(p : core_t) : boolean;
begin
  return carried(p) | member[p];
end;

function group_count() : count_t;
var n : count_t;
begin
  n := 0;
  for g : group_t do
    if groups[g].state != G_NONE then n := n + 1; endif;
  endfor;
  return n;
end;

function triple_exists() : boolean;
begin
  return exists g : group_t do groups[g].state != G_NONE & groups[g].size = 3 endexists;
end;

-- a member released in an exit tail waits until its old group has dissolved
function leaving(c : core_t) : boolean;
begin
  return exists g : group_t do
    groups[g].state != G_NONE & groups[g].tail & groups[g].live[c] & !groups[g].members[c]
  endexists;
end;

function eligible(c : core_t) : boolean;
begin
  return !member[c] & !isolated[c] & !platform_reset[c] & !leaving(c);
end;

function eligible_count() : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if eligible(c) then n := n + 1; endif;
  endfor;
  return n;
end;

function live_count(g : group_t) : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if groups[g].live[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function arrived_count() : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do
    if arrived[c] then n := n + 1; endif;
  endfor;
  return n;
end;

-- a port takes a new access only when idle and its source runs and is not held
function can_issue(p : core_t) : boolean;
var g : group_t;
begin
  if port[p].op != OP_NONE | port[p].answer != ANS_NONE then return false; endif;
  for h : group_t do
    if carries(p, h) then
      g := h;
      return (groups[g].state = G_LOCKED | groups[g].state = G_EXIT) & !groups[g].tail;
    endif;
  endfor;
  return software[p] = SW_FREE;
end;

procedure clear_port(p : core_t);
begin
  port[p].op := OP_NONE;
  port[p].seen := false;
  port[p].answer := ANS_NONE;
  undefine port[p].source;
end;

procedure answer(p : core_t; a : answer_t);
begin
  assert port[p].op != OP_NONE "answer without a pending access";
  assert port[p].answer = ANS_NONE "access answered twice";
  port[p].answer := a;
end;

procedure clear_divergence();
begin
  divergence.active := false;
  divergence.judged := false;
  undefine divergence.group;
  divergence.gone := false;
  divergence.outvote := false;
end;

procedure clear_group(g : group_t);
begin
  groups[g].state := G_NONE;
  undefine groups[g].size;
  undefine groups[g].owner;
  for c : core_t do
    groups[g].members[c] := false;
    groups[g].live[c] := false;
    groups[g].exit_bit[c] := false;
    groups[g].handed[c] := false;
  endfor;
  groups[g].tail := false;
  groups[g].waiting := false;
  undefine groups[g].software;
  -- an owed divergence outlives its group, and its reaction then finds no member
  if divergence.active & divergence.group = g then
    if divergence.judged then clear_divergence(); else divergence.gone := true; endif;
  endif;
end;

procedure close_join();
begin
  join_state := J_IDLE;
  undefine join_size;
  for c : core_t do
    call[c] := false;
    arrived[c] := false;
    accepted[c] := false;
    undefine rank[c];
  endfor;
  undefine next_rank;
end;

-- refusal rules, then the call
function refused(n : size_t) : boolean;
begin
  return join_state != J_IDLE | joins_left = 0 | n > eligible_count() |
         (n = 3 & group_count() > 0) |
         (n = 2 & (group_count() = NUM_GROUPS | triple_exists()));
end;

procedure open_join(n : size_t);
begin
  joins_left := joins_left - 1;
  join_state := J_BARRIER;
  join_size := n;
  next_rank := 1;
  for c : core_t do
    call[c] := eligible(c);
    arrived[c] := false;
    accepted[c] := false;
  endfor;
end;

function op_size(o : op_t) : size_t;
begin
  if o = OP_REQ3 then return 3; else return 2; endif;
end;

-- group reset or safe state drops what the group port holds
procedure flush_group_port(g : group_t);
var p : core_t;
begin
  p := groups[g].owner;
  if port[p].op != OP_NONE & port[p].source = group_source(g) then
    clear_port(p);
  endif;
  for c : core_t do
    groups[g].exit_bit[c] := false;
    groups[g].handed[c] := false;
  endfor;
  groups[g].waiting := false;
  groups[g].software := GS_RUN;
end;

-- withdrawal of a free core that leaves the join
procedure withdraw(c : core_t);
begin
  if join_state = J_DRAIN & accepted[c] then
    -- abandon: the other accepted reads are rejected, no lock change
    for d : core_t do
      if accepted[d] & d != c then answer(d, ANS_REJECT); endif;
    endfor;
    close_join();
  elsif join_state = J_BARRIER then
    call[c] := false;
    arrived[c] := false;
    undefine rank[c];
  endif;
end;

-- the first N by arrival rank, ties in rotating order from the pointer
function first_n_agrees(old_pointer : core_t) : boolean;
var taken : count_t;
var best_rank : rank_t;
var chosen : array[core_t] of boolean;
var c : core_t;
begin
  taken := 0;
  for c2 : core_t do chosen[c2] := false; endfor;
  for r : rank_t do
    for k : core_t do
      c := (old_pointer + k) % NUM_CORES;
      if arrived[c] & rank[c] = r & taken < join_size then
        chosen[c] := true;
        taken := taken + 1;
      endif;
    endfor;
  endfor;
  return taken = join_size & forall d : core_t do chosen[d] = accepted[d] endforall;
end;

-- one cycle of the sequencer: every access it has not yet decoded, then the decisions
procedure sequencer_step(busy : boolean; pointer : core_t; apb_command : op_t);
var new_arrival : array[core_t] of boolean;
var any_new : boolean;
var need : count_t;
var old_pointer : core_t;
var p : core_t;
var all_bits : boolean;
begin
  any_new := false;
  for c : core_t do new_arrival[c] := false; endfor;

  -- join and exit reads
  for q : core_t do
    if port[q].op != OP_NONE & !port[q].seen & port[q].answer = ANS_NONE then
      switch port[q].op
      case OP_JOIN:
        if join_state = J_BARRIER & call[q] & port[q].source = SRC_CORE then
          assert !arrived[q] "second arrival of one core";
          new_arrival[q] := true;
          any_new := true;
          port[q].seen := true;
        else
          answer(q, ANS_REJECT);
        endif;
      case OP_EXIT:
        if port[q].source = SRC_CORE then
          answer(q, ANS_REJECT);
        else
          for g : group_t do
            if port[q].source = group_source(g) then
              if (groups[g].state = G_LOCKED | groups[g].state = G_EXIT) & !groups[g].tail then
                port[q].seen := true;
                groups[g].state := G_EXIT;
              else
                error "EXIT at a group port in a state that does not expect it";
              endif;
            endif;
          endfor;
        endif;
      case OP_REQ2, OP_REQ3:
        -- handled below in priority order
      else
        error "unexpected window access";
      endswitch;
    endif;
  endfor;

  -- barrier decision
  if any_new then
    assert join_state = J_BARRIER "arrival outside the barrier";
    need := join_size - arrived_count();
    for c : core_t do
      if new_arrival[c] then
        arrived[c] := true;
        rank[c] := next_rank;
      endif;
    endfor;
    if next_rank < NUM_CORES then next_rank := next_rank + 1; endif;
    if arrived_count() >= join_size then
      old_pointer := pointer;
      for c : core_t do
        accepted[c] := arrived[c] & !new_arrival[c];
      endfor;
      for k : core_t do
        p := (old_pointer + k) % NUM_CORES;
        if new_arrival[p] & need > 0 then
          accepted[p] := true;
          need := need - 1;
        endif;
      endfor;
      assert first_n_agrees(old_pointer) "accepted set is not the first N";
      for c : core_t do
        if arrived[c] & !accepted[c] then answer(c, ANS_REJECT); endif;
        call[c] := false;
        arrived[c] := false;
        undefine rank[c];
      endfor;
      undefine next_rank;
      join_state := J_DRAIN;
    endif;
  endif;

  -- opening requests: APB first, then REQUEST writes in port order
  if apb_command != OP_NONE then
    if !refused(op_size(apb_command)) then open_join(op_size(apb_command)); endif;
  endif;
  for q : core_t do
    if (port[q].op = OP_REQ2 | port[q].op = OP_REQ3) & port[q].answer = ANS_NONE then
      if !refused(op_size(port[q].op)) then
        open_join(op_size(port[q].op));
        answer(q, ANS_OKAY);
      else
        answer(q, ANS_SLVERR);
      endif;
    endif;
  endfor;

  -- exit decisions
  for g : group_t do
    if groups[g].state = G_EXIT & !groups[g].tail & !groups[g].waiting then
      p := groups[g].owner;
      all_bits := forall c : core_t do groups[g].live[c] -> groups[g].exit_bit[c] endforall;
      if all_bits & port[p].op = OP_EXIT & port[p].seen & port[p].answer = ANS_NONE &
         port[p].source = group_source(g) then
        if busy then
          -- the arrival bits clear as BUSY is given, and the group stays in EXIT until the
          -- answer has left the port
          answer(p, ANS_BUSY);
          groups[g].waiting := true;
          for c : core_t do groups[g].exit_bit[c] := false; endfor;
        else
          assert groups[g].software = GS_EXITING "exit granted without the members' consent";
          answer(p, ANS_SUCCESS);
          groups[g].tail := true;
        endif;
      endif;
    endif;
  endfor;
end;

-- a member leaves in the cycle after it consumed the answer
procedure release_member(g : group_t; c : core_t);
begin
  assert groups[g].state = G_EXIT & groups[g].tail "member released outside its exit tail";
  groups[g].members[c] := false;
  groups[g].exit_bit[c] := false;
  member[c] := false;
  if platform_reset[c] then software[c] := SW_RESET; else software[c] := SW_FREE; endif;
  if forall d : core_t do !groups[g].members[d] endforall then
    -- isolated members stay isolated, the port returns to its own core
    clear_group(g);
  endif;
  for p : core_t do lock_ghost[p] := lock_of(p); endfor;
end;

procedure isolate_member(g : group_t; c : core_t);
begin
  groups[g].members[c] := false;
  groups[g].live[c] := false;
  groups[g].exit_bit[c] := false;
  member[c] := false;
  isolated[c] := true;
  software[c] := SW_ISOLATED;
  if live_count(g) < 2 then
    flush_group_port(g);
    groups[g].state := G_SAFE;
  elsif groups[g].tail & forall d : core_t do !groups[g].members[d] endforall then
    -- the last member of an exit tail was isolated, not released
    clear_group(g);
  endif;
  for p : core_t do lock_ghost[p] := lock_of(p); endfor;
end;

-- a member drove an output that differs from the others'
procedure diverge(g : group_t);
begin
  if divergence.active then
    assert divergence.group = g & !divergence.gone "second divergence while one of another group is owed";
  else
    unjudged := true;
    divergence.active := true;
    divergence.judged := false;
    divergence.group := g;
    divergence.gone := false;
    -- judged with the live members of the cycle in which the output was driven
    divergence.outvote := groups[g].size = 3 & live_count(g) = 3;
  endif;
end;

startstate "frame reset"
begin
  undefine faulty;
  clear_divergence();
  for c : core_t do
    software[c] := SW_FREE;
    clear_port(c);
    platform_reset[c] := false;
    member[c] := false;
    isolated[c] := false;
    lock_ghost[c] := false;
  endfor;
  for g : group_t do
    undefine groups[g];
    clear_group(g);
  endfor;
  close_join();
  unjudged := false;
  faults_left := 1;
  joins_left := 2;
end;

-- choose the faulty requester once
ruleset f : FAULTY_FIRST..FAULTY_LAST do
  rule "faulty requester chosen"
    isundefined(faulty)
  ==>
  begin
    faulty := f;
  end;
end;

-- the barrier may decide in this cycle
function barrier_decides() : boolean;
var n : count_t;
begin
  if join_state != J_BARRIER then return false; endif;
  n := 0;
  for c : core_t do
    if arrived[c] |
       (call[c] & port[c].op = OP_JOIN & !port[c].seen & port[c].answer = ANS_NONE) then
      n := n + 1;
    endif;
  endfor;
  return n >= join_size;
end;

-- an exit may be answered in this cycle
function exit_decides() : boolean;
begin
  return exists g : group_t do
    groups[g].state = G_EXIT & !groups[g].tail & !groups[g].waiting &
    port[groups[g].owner].op = OP_EXIT &
    (forall c : core_t do groups[g].live[c] -> groups[g].exit_bit[c] endforall)
  endexists;
end;

-- sequencer cycle, with or without an APB write to JOIN_CMD in the same cycle
-- the rotating pointer may stand anywhere when the barrier decides
ruleset busy : boolean; pointer : core_t; apb_command : op_t do
  rule "sequencer cycle"
    (apb_command = OP_NONE | apb_command = OP_REQ2 | apb_command = OP_REQ3) &
    !isundefined(faulty) & (pointer = 0 | barrier_decides()) & (!busy | exit_decides()) &
    ((apb_command != OP_NONE & joins_left > 0) |
     (exists q : core_t do port[q].op != OP_NONE & !port[q].seen & port[q].answer = ANS_NONE endexists) |
     (exists g : group_t do groups[g].state = G_EXIT & !groups[g].tail & !groups[g].waiting endexists))
  ==>
  begin
    sequencer_step(busy, pointer, apb_command);
  end;
end;

-- honest free cores answer the call
ruleset c : core_t do
  rule "called core reads JOIN"
    !isundefined(faulty) & c != faulty & call[c] & can_issue(c) & software[c] = SW_FREE
  ==>
  begin
    port[c].op := OP_JOIN;
    port[c].source := SRC_CORE;
    software[c] := SW_WAIT;
  end;
end;

-- faulty requester: any access whenever its port takes one
ruleset o : op_t do
  rule "faulty core issues an access"
    !isundefined(faulty) & o != OP_NONE & can_issue(faulty) & software[faulty] = SW_FREE
  ==>
  begin
    port[faulty].op := o;
    port[faulty].source := SRC_CORE;
    software[faulty] := SW_WAIT;
  end;

  rule "faulty pair leader issues an access"
    !isundefined(faulty) & o != OP_NONE & member[faulty] &
    (exists g : group_t do carries(faulty, g) & groups[g].size = 2 endexists) &
    can_issue(faulty)
  ==>
  begin
    port[faulty].op := o;
    port[faulty].source := port_source(faulty);
    for g : group_t do
      if carries(faulty, g) then diverge(g); endif;
    endfor;
  end;
end;

ruleset g : group_t do
  rule "faulty member hands over a stray EXIT"
    !isundefined(faulty) & groups[g].state != G_NONE & groups[g].members[faulty] &
    !groups[g].exit_bit[faulty] & !groups[g].tail &
    (groups[g].state = G_LOCKED | groups[g].state = G_EXIT)
  ==>
  begin
    groups[g].exit_bit[faulty] := true;
    groups[g].state := G_EXIT;
    if groups[g].software != GS_EXITING then diverge(g); endif;
  end;
end;

-- answers reach whoever issued the access
-- a SUCCESS answer is decided when it is handed over, so a judged divergence whose reaction
-- is the safe state holds it back
function success_held(p : core_t) : boolean;
begin
  return port[p].answer = ANS_SUCCESS & divergence.active & divergence.judged &
         !divergence.outvote & !divergence.gone & port[p].source = group_source(divergence.group);
end;

ruleset p : core_t do
  rule "answer handed over"
    port[p].answer != ANS_NONE & !success_held(p)
  ==>
  var a : answer_t;
  var o : op_t;
  begin
    a := port[p].answer;
    o := port[p].op;
    assert port[p].source = port_source(p) "answer to a source that did not issue the access";
    switch o
    case OP_JOIN:
      assert a = ANS_REJECT "JOIN read got an answer other than reject";
    case OP_EXIT:
      assert a = ANS_REJECT | a = ANS_SUCCESS | a = ANS_BUSY "EXIT read got a wrong code";
      assert (port[p].source = SRC_CORE) = (a = ANS_REJECT) "EXIT code does not fit the issuer";
    case OP_REQ2, OP_REQ3:
      assert a = ANS_OKAY | a = ANS_SLVERR "REQUEST got a read answer";
    else
      error "answer with no access";
    endswitch;
    if port[p].source = SRC_CORE then
      assert software[p] = SW_WAIT "core got an answer it does not wait for";
      software[p] := SW_FREE;
    else
      for g : group_t do
        if port[p].source = group_source(g) & o = OP_EXIT then
          for c : core_t do groups[g].handed[c] := false; endfor;
          if a = ANS_SUCCESS then
            assert groups[g].tail "success without a tail";
            groups[g].software := GS_DONE;
          elsif a = ANS_BUSY then
            -- the group returns to LOCKED once BUSY has left, unless an EXIT arrived during
            -- the wait (a stray one, as no member can retry before)
            assert groups[g].waiting & groups[g].state = G_EXIT "BUSY left a group that was not waiting";
            groups[g].waiting := false;
            if forall c : core_t do !groups[g].exit_bit[c] endforall then
              groups[g].state := G_LOCKED;
            endif;
            if groups[g].software = GS_EXITING then groups[g].software := GS_RUN; endif;
          endif;
        endif;
      endfor;
    endif;
    clear_port(p);
  end;
end;

-- group software
ruleset g : group_t do
  rule "group decides to exit"
    groups[g].state = G_LOCKED & groups[g].software = GS_RUN & !groups[g].tail
  ==>
  begin
    groups[g].software := GS_EXITING;
  end;

  rule "group EXIT read reaches the port"
    groups[g].state != G_NONE & groups[g].software = GS_EXITING & can_issue(groups[g].owner) &
    port_source(groups[g].owner) = group_source(g)
  ==>
  var p : core_t;
  begin
    p := groups[g].owner;
    port[p].op := OP_EXIT;
    port[p].source := group_source(g);
  end;
end;

ruleset g : group_t; c : core_t do
  rule "member hands over EXIT in its own view"
    groups[g].state != G_NONE & groups[g].software = GS_EXITING & groups[g].members[c] &
    !groups[g].exit_bit[c] & !groups[g].handed[c] &
    (groups[g].state = G_LOCKED | groups[g].state = G_EXIT) & !groups[g].tail
  ==>
  begin
    groups[g].exit_bit[c] := true;
    groups[g].handed[c] := true;
    groups[g].state := G_EXIT;
  end;

  rule "member consumes the exit answer"
    groups[g].state != G_NONE & groups[g].software = GS_DONE & groups[g].tail & groups[g].members[c] &
    groups[g].state = G_EXIT &
    !(divergence.active & divergence.judged & divergence.outvote & divergence.group = g & c = faulty)
  ==>
  begin
    release_member(g, c);
  end;
end;

-- join environment: timers and drain
rule "barrier timer expires"
  join_state = J_BARRIER
==>
begin
  for c : core_t do
    if arrived[c] then answer(c, ANS_REJECT); endif;
  endfor;
  close_join();
end;

rule "drain timer expires"
  join_state = J_DRAIN
==>
begin
  for c : core_t do
    if accepted[c] then answer(c, ANS_REJECT); endif;
  endfor;
  close_join();
end;

-- a divergence is judged within five cycles of its output and a new group's reset step
-- comes later than that after its members' release
rule "drain completes, reset step"
  join_state = J_DRAIN & !(divergence.active & divergence.gone)
==>
var g : group_t;
var found : boolean;
var slot_owner : core_t;
var n : count_t;
begin
  found := false;
  for h : group_t do
    if !found & groups[h].state = G_NONE then g := h; found := true; endif;
  endfor;
  assert found "no free group entry at the reset step";
  n := 0;
  found := false;
  for c : core_t do
    if accepted[c] then
      assert port[c].op = OP_JOIN & port[c].seen & port[c].answer = ANS_NONE &
             port[c].source = SRC_CORE "accepted core has no held JOIN read";
      assert eligible(c) "accepted core is not free";
      n := n + 1;
      if !found then slot_owner := c; found := true; endif;
    endif;
  endfor;
  assert n = join_size "acceptance count differs from N";
  -- reset and staggered release are one step here
  groups[g].state := G_LOCKED;
  groups[g].size := join_size;
  groups[g].owner := slot_owner;
  groups[g].software := GS_RUN;
  groups[g].tail := false;
  groups[g].waiting := false;
  for c : core_t do
    if accepted[c] then
      groups[g].members[c] := true;
      groups[g].live[c] := true;
      member[c] := true;
      software[c] := SW_MEMBER;
      clear_port(c);
    endif;
  endfor;
  close_join();
  for p : core_t do lock_ghost[p] := lock_of(p); endfor;
end;

-- platform warm reset requests
ruleset c : core_t do
  rule "platform raises warm reset"
    !isundefined(faulty) & faults_left > 0 & !platform_reset[c]
  ==>
  begin
    faults_left := faults_left - 1;
    platform_reset[c] := true;
    if !member[c] & !isolated[c] & !carried(c) then
      -- free core: port flushed, held read withdrawn unanswered
      withdraw(c);
      clear_port(c);
      software[c] := SW_RESET;
    endif;
  end;

  rule "platform drops warm reset"
    platform_reset[c]
  ==>
  begin
    platform_reset[c] := false;
    if software[c] = SW_RESET & !member[c] & !isolated[c] then software[c] := SW_FREE; endif;
  end;
end;

-- group warm reset by the port owner's request, other members' requests are ignored
ruleset g : group_t do
  rule "owner requests a group warm reset"
    groups[g].state != G_NONE & platform_reset[groups[g].owner] &
    (groups[g].state = G_LOCKED | groups[g].state = G_EXIT) & !groups[g].tail
  ==>
  begin
    flush_group_port(g);
    groups[g].state := G_QUIESCE;
  end;

  -- reset and staggered release are one step here
  rule "quiesce, reset and release done"
    groups[g].state = G_QUIESCE & !platform_reset[groups[g].owner]
  ==>
  begin
    groups[g].state := G_LOCKED;
  end;

  -- comparator, voter, timers or a copy disagreement
  rule "error reaction: safe state"
    faults_left > 0 & groups[g].state != G_NONE & groups[g].state != G_SAFE
  ==>
  begin
    faults_left := faults_left - 1;
    flush_group_port(g);
    groups[g].state := G_SAFE;
  end;

  -- the faulty core's outputs are compared up to and including its answer cycle
  rule "faulty member drives a divergent output"
    !isundefined(faulty) & faults_left > 0 & !divergence.active & groups[g].members[faulty] &
    (groups[g].state = G_LOCKED | groups[g].state = G_EXIT)
  ==>
  begin
    faults_left := faults_left - 1;
    diverge(g);
  end;

  rule "APB SAFE_RELEASE"
    groups[g].state = G_SAFE
  ==>
  begin
    for c : core_t do
      if groups[g].members[c] then
        member[c] := false;
        isolated[c] := true;
        software[c] := SW_ISOLATED;
      endif;
    endfor;
    clear_group(g);
    for p : core_t do lock_ghost[p] := lock_of(p); endfor;
  end;
end;

-- judgment and reaction are apart, so members may take their answer in between
rule "divergence judged"
  divergence.active & !divergence.judged
==>
begin
  unjudged := false;
  if divergence.gone then clear_divergence(); else divergence.judged := true; endif;
end;

rule "error reaction to a divergence"
  divergence.active & divergence.judged
==>
var g : group_t;
begin
  g := divergence.group;
  assert groups[g].state != G_NONE "reaction to a group that has dissolved";
  if groups[g].state != G_SAFE then
    if divergence.outvote then
      -- a released core runs free and is not isolated
      if groups[g].members[faulty] then isolate_member(g, faulty); endif;
    else
      flush_group_port(g);
      groups[g].state := G_SAFE;
    endif;
  endif;
  clear_divergence();
end;

ruleset c : core_t do
  rule "APB ISO_RELEASE and a matching signature"
    isolated[c] & !carried(c)
  ==>
  begin
    isolated[c] := false;
    if platform_reset[c] then software[c] := SW_RESET; else software[c] := SW_FREE; endif;
  end;
end;

-- table
invariant "a core belongs to at most one group"
  forall c : core_t do
    forall g : group_t do forall h : group_t do
      (g != h & groups[g].state != G_NONE & groups[h].state != G_NONE) ->
      !(groups[g].members[c] & groups[h].members[c])
    endforall endforall
  endforall;

invariant "member bits agree with the group table"
  forall c : core_t do
    member[c] = (exists g : group_t do groups[g].state != G_NONE & groups[g].members[c] endexists)
  endforall;

invariant "a port carries at most one group"
  forall p : core_t do
    forall g : group_t do forall h : group_t do
      (g != h & carries(p, g)) -> !carries(p, h)
    endforall endforall
  endforall;

invariant "groups have two or three formed members"
  forall g : group_t do
    groups[g].state != G_NONE ->
      (live_count(g) >= 2 | groups[g].state = G_SAFE | groups[g].tail)
  endforall;

invariant "join bookkeeping holds free cores only"
  forall c : core_t do
    (call[c] | arrived[c] | accepted[c]) -> (!member[c] & !isolated[c])
  endforall;

-- reads
invariant "held reads are accounted for"
  forall p : core_t do
    (port[p].op != OP_NONE & port[p].seen & port[p].answer = ANS_NONE) ->
      ((port[p].op = OP_JOIN & port[p].source = SRC_CORE &
        ((join_state = J_BARRIER & arrived[p]) | (join_state = J_DRAIN & accepted[p]))) |
       (port[p].op = OP_EXIT & port[p].source != SRC_CORE &
        (exists g : group_t do port[p].source = group_source(g) & groups[g].state = G_EXIT
         endexists)))
  endforall;

invariant "an arrival has its read held"
  forall c : core_t do
    (arrived[c] | accepted[c]) ->
      (port[c].op = OP_JOIN & port[c].seen & port[c].answer = ANS_NONE)
  endforall;

-- locks change only at the reset step, a release, an error reaction or a safe release
invariant "lock indicators change only where allowed"
  forall p : core_t do lock_of(p) = lock_ghost[p] endforall;

-- exit answers
invariant "a BUSY answer waiting at the port keeps its group in EXIT"
  forall g : group_t do
    groups[g].waiting ->
      (groups[g].state = G_EXIT & !groups[g].tail &
       port[groups[g].owner].op = OP_EXIT & port[groups[g].owner].answer = ANS_BUSY &
       port[groups[g].owner].source = group_source(g))
  endforall;

invariant "a BUSY answer at a group port belongs to a waiting group"
  forall p : core_t do
    (port[p].answer = ANS_BUSY & port[p].source != SRC_CORE) ->
      exists g : group_t do port[p].source = group_source(g) & groups[g].waiting endexists
  endforall;

invariant "no join takes the cores of a waiting group"
  forall g : group_t do
    groups[g].waiting ->
      (refused(3) &
       forall c : core_t do
         groups[g].members[c] ->
           (member[c] & lock_of(c) & !eligible(c) & !call[c] & !arrived[c] & !accepted[c])
       endforall)
  endforall;

-- divergences
invariant "a divergence is dropped only once judged"
  unjudged -> (divergence.active & !divergence.judged);

invariant "an owed divergence keeps its group until judged"
  (divergence.active & !divergence.gone) -> groups[divergence.group].state != G_NONE;

invariant "no core is left a member without its group"
  forall c : core_t do software[c] = SW_MEMBER -> member[c] endforall;

invariant "a group in the safe state holds every member it has not released"
  forall g : group_t do
    groups[g].state = G_SAFE ->
      forall c : core_t do groups[g].members[c] -> (member[c] & software[c] = SW_MEMBER) endforall
  endforall;

liveness "every window access ends and the join closes"
  join_state = J_IDLE & forall p : core_t do port[p].op = OP_NONE endforall;

-- situations the run must reach
cover "two groups at once"
  groups[0].state != G_NONE & groups[1].state != G_NONE;
cover "lone JOIN read held in the barrier"
  join_state = J_BARRIER & join_size = 2 & arrived_count() = 1;
cover "exit refused busy"
  exists p : core_t do port[p].answer = ANS_BUSY endexists;
cover "exit tail"
  exists g : group_t do groups[g].state != G_NONE & groups[g].tail endexists;
cover "triple running as a voted pair"
  exists g : group_t do groups[g].state != G_NONE & groups[g].size = 3 & live_count(g) = 2 endexists;
cover "safe state"
  exists g : group_t do groups[g].state = G_SAFE endexists;
cover "BUSY answer waiting with its group in EXIT"
  exists g : group_t do groups[g].waiting endexists;
cover "divergence judged after its group dissolved"
  divergence.active & divergence.gone;
cover "member released between judgment and reaction"
  divergence.judged &
  exists c : core_t do
    groups[divergence.group].live[c] & !groups[divergence.group].members[c]
  endexists;
cover "safe state after a member was released"
  exists g : group_t do
    groups[g].state = G_SAFE & exists c : core_t do groups[g].live[c] & !groups[g].members[c] endexists
  endexists;
