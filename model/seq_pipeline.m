-- Cycle model of the group sequencer next-state logic with its port and member views

const
  NUM_CORES : 3;
  NUM_GROUPS : 2;
  RESET_LAST : 1;
  -- make model checks one APB join size per run
  OPEN_SIZE_FIRST : 2;
  OPEN_SIZE_LAST : 3;
  -- and one kind of judged error per run: 1 safe state, 2 outvote
  VERDICT_FIRST : 1;
  VERDICT_LAST : 2;
  -- a judged error's reaction lands at the edge of the judgment cycle or up to this many
  -- cycles later
  REACT_LAST : 3;
  -- comparator self-test starts, platform warm resets and stray window accesses per run,
  -- also chosen per run by make model
  CST_STARTS : 1;
  PLATFORM_RESETS : 1;
  STRAY_ACCESSES : 1;

type
  core_t : 0..NUM_CORES-1;
  group_t : 0..NUM_GROUPS-1;
  slot_t : 0..2;
  step_t : 0..2;
  since_t : 0..3;
  count_t : 0..NUM_CORES;
  entry_t : 0..2;
  rank_t : 1..NUM_CORES;
  size_t : 2..3;

  op_t : enum { OP_NONE, OP_JOIN, OP_EXIT, OP_REQ2, OP_REQ3 };
  join_state_t : enum { J_IDLE, J_BARRIER, J_DRAIN };
  group_state_t : enum { G_NONE, G_LOCKED, G_EXIT, G_QUIESCE, G_RESET, G_RELEASE, G_SAFE };
  mode_t : enum { M_FREE, M_PAIR, M_VOTED, M_QUIET };
  beat_t : enum { R_NONE, R_STALE, R_ANSWER };
  answer_t : enum { A_NONE, A_REJECT, A_SUCCESS, A_BUSY, A_OKAY, A_SLVERR };
  output_t : enum { O_NONE, O_OWED, O_FREE };
  verdict_t : enum { V_NONE, V_SAFE, V_OUTVOTE };
  age_t : 0..REACT_LAST;

  core_mask_t : array[core_t] of boolean;
  entry_mask_t : array[entry_t] of boolean;

  group_r : record
    state : group_state_t;
    members : core_mask_t;
    size : size_t;
    port : core_t;
    formed : core_mask_t;
    exit_success : boolean;
    exit_given : boolean;
    exit_waiting : boolean;
    exit_lead : boolean;
    exit_since : since_t;
    rewarm : boolean;
    step : step_t;
  end;

  control_r : record
    mode : mode_t;
    hold : boolean;
    flush : boolean;
    clear_read : boolean;
    warm_reset : boolean;
    locked : boolean;
    drain : boolean;
  end;

var
  -- sequencer state
  member : core_mask_t;
  isolated : core_mask_t;
  group_id : array[core_t] of group_t;
  slot : array[core_t] of slot_t;
  groups : array[group_t] of group_r;
  join_state : join_state_t;
  join_size : size_t;
  snapshot : core_mask_t;
  call : core_mask_t;
  arrived : core_mask_t;
  accepted : core_mask_t;
  pointer : core_t;
  drained : boolean;
  untested : core_mask_t;
  held : core_mask_t;
  exit_arrived : core_mask_t;
  released : core_mask_t;
  tail_compare : entry_mask_t;
  tail_group : group_t;

  -- registered decodes
  control : array[core_t] of control_r;

  -- inputs of the cycle in progress
  window : array[core_t] of op_t;
  window_group : array[core_t] of boolean;
  busy : core_mask_t;
  exit_view : core_mask_t;
  exit_view_q : core_mask_t;
  platform_reset : core_mask_t;
  apb : op_t;
  join_expire : boolean;
  safe : array[group_t] of boolean;
  safe_release : array[group_t] of boolean;
  isolate : core_mask_t;
  iso_release : core_mask_t;

  -- port side
  accepts : core_mask_t;
  reads_ok : core_mask_t;
  reads : core_mask_t;
  finishing : core_mask_t;
  local_r : core_mask_t;
  local_read : core_mask_t;
  local_success : core_mask_t;
  beat_now : array[core_t] of beat_t;
  beats : array[core_t] of array[0..1] of beat_t;

  -- a judged group error waiting for its reaction
  verdict : verdict_t;
  verdict_group : group_t;
  verdict_core : core_t;
  verdict_age : age_t;

  -- comparator self-test, one start per run
  cst_request : entry_mask_t;
  cst_on : boolean;
  cst_entry : entry_t;
  cst_left : 0..CST_STARTS;

  -- one event besides window accesses per cycle
  event_used : boolean;

  -- environment budget
  faults_left : 0..1;
  resets_left : 0..PLATFORM_RESETS;
  joins_left : 0..1;
  accesses_left : 0..STRAY_ACCESSES;

  -- ghosts
  rank : array[core_t] of rank_t;
  next_rank : rank_t;
  lock_ghost : core_mask_t;
  driven : array[core_t] of array[0..1] of output_t;
  safe_seen : boolean;

-- helpers

function count_of(m : core_mask_t) : count_t;
var n : count_t;
begin
  n := 0;
  for c : core_t do if m[c] then n := n + 1; endif; endfor;
  return n;
end;

function lowest(m : core_mask_t) : core_t;
begin
  for c : core_t do if m[c] then return c; endif; endfor;
  return 0;
end;

function none(m : core_mask_t) : boolean;
begin
  return forall c : core_t do !m[c] endforall;
end;

function none_entry(m : entry_mask_t) : boolean;
begin
  return forall e : entry_t do !m[e] endforall;
end;

function slot_in(formed : core_mask_t; size : size_t; core : core_t) : slot_t;
var rank_of : count_t;
begin
  rank_of := 0;
  for c : core_t do
    if c < core & formed[c] then rank_of := rank_of + 1; endif;
  endfor;
  if size = 2 then
    if rank_of = 0 then return 0; else return 2; endif;
  endif;
  return rank_of;
end;

-- the group whose port is p and whose owner has not left, if any
function carrier(p : core_t) : 0..NUM_GROUPS;
begin
  for g : group_t do
    if groups[g].state != G_NONE & groups[g].port = p & !released[p] then return g; endif;
  endfor;
  return NUM_GROUPS;
end;

-- an outvoted member whose isolation has not landed yet
function outvote_pending(c : core_t) : boolean;
begin
  return verdict = V_OUTVOTE & verdict_core = c;
end;

-- a SUCCESS beat leaves only from a group in EXIT with no safe-state error judged
function success_may_leave(p : core_t) : boolean;
var g : 0..NUM_GROUPS;
begin
  g := carrier(p);
  if g = NUM_GROUPS then return false; endif;
  return groups[g].state = G_EXIT & groups[g].exit_success & !control[p].flush &
         !(verdict = V_SAFE & verdict_group = g);
end;

function op_size(o : op_t) : size_t;
begin
  if o = OP_REQ3 then return 3; else return 2; endif;
end;

procedure clear_group(var e : group_r);
begin
  e.state := G_NONE;
  for c : core_t do e.members[c] := false; e.formed[c] := false; endfor;
  undefine e.size;
  undefine e.port;
  e.exit_success := false;
  e.exit_given := false;
  e.exit_waiting := false;
  e.exit_lead := false;
  e.exit_since := 0;
  e.rewarm := false;
  e.step := 0;
end;

-- registered decode of the next state, as the sequencer copies do it
procedure decode();
var c_group : 0..NUM_GROUPS;
var p_group : 0..NUM_GROUPS;
begin
  for c : core_t do
    control[c].warm_reset := isolated[c] | held[c];
    if member[c] then
      switch groups[group_id[c]].state
      case G_RESET, G_QUIESCE, G_SAFE:
        control[c].warm_reset := true;
      case G_RELEASE:
        control[c].warm_reset := groups[group_id[c]].step < slot[c];
      else
        control[c].warm_reset := false;
      endswitch;
    endif;
  endfor;
  for p : core_t do
    p_group := carrier(p);
    control[p].hold := false;
    control[p].flush := false;
    control[p].clear_read := false;
    control[p].mode := M_FREE;
    if p_group != NUM_GROUPS then
      if groups[p_group].size = 3 then control[p].mode := M_VOTED; else control[p].mode := M_PAIR; endif;
      control[p].hold := groups[p_group].exit_success | groups[p_group].state = G_RESET;
      control[p].flush := groups[p_group].state = G_QUIESCE | groups[p_group].state = G_SAFE;
      control[p].clear_read := groups[p_group].state = G_RESET;
    elsif member[p] then
      control[p].mode := M_QUIET;
      control[p].hold := true;
      control[p].flush := true;
      control[p].clear_read := groups[group_id[p]].state = G_RESET;
    else
      control[p].flush := held[p] | isolated[p];
    endif;
    control[p].locked := p_group != NUM_GROUPS | member[p];
    control[p].drain := join_state = J_DRAIN & accepted[p];
    if control[p].drain & drained then control[p].hold := true; endif;
  endfor;
end;

-- the R handshake a member in slot s sees now, the port's of s cycles ago
function view(p : core_t; s : slot_t) : beat_t;
begin
  if s = 0 then return beat_now[p]; endif;
  return beats[p][s - 1];
end;

-- ports whose traffic the sequencer looks at: joining cores and group ports
function relevant(p : core_t) : boolean;
begin
  return call[p] | arrived[p] | accepted[p] |
         exists g : group_t do groups[g].state != G_NONE & groups[g].port = p endexists;
end;

-- a port presents a new window access only when it accepted a read in the cycle before
function source_running(p : core_t) : boolean;
var g : 0..NUM_GROUPS;
begin
  g := carrier(p);
  if g != NUM_GROUPS then
    return (groups[g].state = G_LOCKED | groups[g].state = G_EXIT) &
           !control[lowest(groups[g].members)].warm_reset;
  endif;
  return control[p].mode = M_FREE & !control[p].warm_reset;
end;

-- compare entries of three cores: (0, 1), (0, 2) and (1, 2)
function entry_first(e : entry_t) : core_t;
begin
  if e = 2 then return 1; else return 0; endif;
end;

function entry_second(e : entry_t) : core_t;
begin
  if e = 0 then return 1; else return 2; endif;
end;

function in_entry(e : entry_t; c : core_t) : boolean;
begin
  return entry_first(e) = c | entry_second(e) = c;
end;

-- a released slot-0 member keeps its tap until its last answer-cycle output is compared
function aligned(g : group_t; c : core_t) : boolean;
begin
  return groups[g].members[c] &
         (!released[c] |
          (slot_in(groups[g].formed, groups[g].size, c) = 0 & groups[g].exit_since != 3));
end;

function group_enable(g : group_t; e : entry_t) : boolean;
begin
  return (groups[g].state = G_LOCKED | groups[g].state = G_EXIT |
          (groups[g].state = G_RELEASE & groups[g].step = 2)) &
         aligned(g, entry_first(e)) & aligned(g, entry_second(e));
end;

function compare_enable(e : entry_t) : boolean;
begin
  return tail_compare[e] | exists g : group_t do group_enable(g, e) endexists;
end;

-- what a core drives in this cycle, as the exit rules see it
function output_now(c : core_t) : output_t;
var g : group_t;
begin
  if member[c] then
    g := group_id[c];
    -- an outvoted member's outputs after its judgment are not voted any more
    if outvote_pending(c) then return O_NONE; endif;
    if groups[g].state = G_LOCKED | groups[g].state = G_EXIT then return O_OWED; endif;
    return O_NONE;
  endif;
  if isolated[c] | control[c].warm_reset then return O_NONE; endif;
  return O_FREE;
end;

-- the output of a core that meets the others at the compare in this cycle
function output_compared(c : core_t) : output_t;
begin
  switch slot[c]
  case 2:
    return output_now(c);
  case 1:
    return driven[c][0];
  else
    return driven[c][1];
  endswitch;
end;

-- one join per run, so the pointer starts at its reset value
startstate "after the frame reset"
begin
  for c : core_t do
    member[c] := false;
    isolated[c] := false;
    group_id[c] := 0;
    slot[c] := 0;
    snapshot[c] := false;
    call[c] := false;
    arrived[c] := false;
    accepted[c] := false;
    untested[c] := false;
    held[c] := false;
    exit_arrived[c] := false;
    released[c] := false;
    window[c] := OP_NONE;
    window_group[c] := false;
    busy[c] := false;
    exit_view[c] := false;
    exit_view_q[c] := false;
    local_success[c] := false;
    platform_reset[c] := false;
    isolate[c] := false;
    iso_release[c] := false;
    accepts[c] := true;
    reads_ok[c] := true;
    reads[c] := false;
    finishing[c] := false;
    local_r[c] := false;
    local_read[c] := false;
    beat_now[c] := R_NONE;
    beats[c][0] := R_NONE;
    beats[c][1] := R_NONE;
    undefine rank[c];
    lock_ghost[c] := false;
    driven[c][0] := O_FREE;
    driven[c][1] := O_FREE;
  endfor;
  for e : entry_t do tail_compare[e] := false; cst_request[e] := false; endfor;
  undefine tail_group;
  safe_seen := false;
  verdict := V_NONE;
  undefine verdict_group;
  undefine verdict_core;
  verdict_age := 0;
  cst_on := false;
  undefine cst_entry;
  cst_left := CST_STARTS;
  for g : group_t do
    undefine groups[g];
    clear_group(groups[g]);
    safe[g] := false;
    safe_release[g] := false;
  endfor;
  join_state := J_IDLE;
  undefine join_size;
  pointer := 0;
  drained := false;
  apb := OP_NONE;
  join_expire := false;
  event_used := false;
  faults_left := 1;
  resets_left := PLATFORM_RESETS;
  joins_left := 1;
  accesses_left := STRAY_ACCESSES;
  undefine next_rank;
  decode();
end;

-- inputs of the cycle

-- a triple is opened over APB only, which keeps REQUEST writes at N = 2
-- JOIN reads of called cores and EXIT reads of groups are free, any other access is a stray
ruleset p : core_t; o : op_t do
  rule "port decodes a window access"
    o != OP_NONE & o != OP_REQ3 &
    (accesses_left > 0 | (o = OP_JOIN & call[p]) | (o = OP_EXIT & carrier(p) != NUM_GROUPS)) &
    window[p] = OP_NONE & !local_r[p] & accepts[p] & source_running(p)
  ==>
  begin
    if !((o = OP_JOIN & call[p]) | (o = OP_EXIT & carrier(p) != NUM_GROUPS)) then
      accesses_left := accesses_left - 1;
    endif;
    window[p] := o;
    window_group[p] := carrier(p) != NUM_GROUPS;
  end;
end;

ruleset p : core_t do
  -- only ports the sequencer waits on carry traffic in this model
  rule "port takes a request and becomes busy"
    !event_used & !busy[p] & accepts[p] & source_running(p) & relevant(p)
  ==>
  begin
    event_used := true;
    busy[p] := true;
    reads[p] := reads_ok[p];
  end;

  -- the count drops at the edge after the last handshake
  rule "port completes its last transaction"
    !event_used & busy[p] & !finishing[p] & beat_now[p] = R_NONE
  ==>
  begin
    event_used := true;
    finishing[p] := true;
    if reads[p] then beat_now[p] := R_STALE; endif;
  end;

  -- a local read answer leaves only once the port has no read at the interconnect, a
  -- local write answer once it has no write there
  -- a judged safe-state error holds a SUCCESS beat back from the judgment cycle on
  rule "source takes the local answer"
    !event_used & local_r[p] & beat_now[p] = R_NONE & !(busy[p] & reads[p] = local_read[p]) &
    (local_success[p] -> success_may_leave(p))
  ==>
  begin
    event_used := true;
    local_r[p] := false;
    local_read[p] := false;
    local_success[p] := false;
    beat_now[p] := R_ANSWER;
  end;

  rule "member hands over EXIT in its own view"
    !event_used & member[p] & !exit_view[p] & !control[p].warm_reset
  ==>
  begin
    event_used := true;
    exit_view[p] := true;
  end;

  rule "platform raises warm reset"
    !event_used & !platform_reset[p] & resets_left > 0
  ==>
  begin
    event_used := true;
    resets_left := resets_left - 1;
    platform_reset[p] := true;
  end;

  rule "platform drops warm reset"
    !event_used & platform_reset[p]
  ==>
  begin
    event_used := true;
    platform_reset[p] := false;
  end;

  rule "voter judges an outvote"
    !event_used & member[p] & faults_left > 0 & groups[group_id[p]].size = 3 &
    VERDICT_FIRST <= 2 & VERDICT_LAST >= 2 &
    (groups[group_id[p]].state = G_LOCKED | groups[group_id[p]].state = G_EXIT)
  ==>
  begin
    event_used := true;
    faults_left := faults_left - 1;
    verdict := V_OUTVOTE;
    verdict_group := group_id[p];
    verdict_core := p;
    verdict_age := 0;
  end;

  rule "APB ISO_RELEASE"
    !event_used & isolated[p] & !iso_release[p]
  ==>
  begin
    event_used := true;
    iso_release[p] := true;
  end;
end;

ruleset n : OPEN_SIZE_FIRST..OPEN_SIZE_LAST do
  rule "APB writes JOIN_CMD"
    !event_used & apb = OP_NONE & joins_left > 0
  ==>
  begin
    event_used := true;
    apb := (n = 3 ? OP_REQ3 : OP_REQ2);
  end;
end;

-- a refused start leaves no trace in the model, and a started test outlasts the run
ruleset e : entry_t do
  rule "APB starts a comparator self-test"
    !event_used & cst_left > 0 & !cst_on
  ==>
  begin
    event_used := true;
    cst_left := cst_left - 1;
    cst_request[e] := true;
  end;
end;

rule "observer: join timer expires"
  !event_used & join_state != J_IDLE & !join_expire
==>
begin
    event_used := true;
  join_expire := true;
end;

ruleset g : group_t do
  -- a mismatch, no majority, timer or any other error whose reaction is the safe state
  rule "error judged: safe state"
    !event_used & groups[g].state != G_NONE & groups[g].state != G_SAFE & faults_left > 0 &
    VERDICT_FIRST <= 1
  ==>
  begin
    event_used := true;
    faults_left := faults_left - 1;
    verdict := V_SAFE;
    verdict_group := g;
    undefine verdict_core;
    verdict_age := 0;
    safe_seen := true;
  end;

  rule "APB SAFE_RELEASE"
    !event_used & groups[g].state = G_SAFE & !safe_release[g]
  ==>
  begin
    event_used := true;
    safe_release[g] := true;
  end;
end;

-- the clock edge

-- the reaction to a judged error lands at one of the edges its bound allows
ruleset land : boolean do
rule "clock"
  (land -> verdict != V_NONE) & (verdict != V_NONE & verdict_age = REACT_LAST -> land)
==>
var q_member : core_mask_t;
var q_isolated : core_mask_t;
var free_core : core_mask_t;
var resetting : core_mask_t;
var ignored : core_mask_t;
var shown_join : core_mask_t;
var shown_exit : core_mask_t;
var shown_request : core_mask_t;
var eligible : core_mask_t;
var group_count : count_t;
var triple_exists : boolean;
var running : boolean;
var open_join : boolean;
var open_size : size_t;
var answer : array[core_t] of answer_t;
var join_held : core_mask_t;
var kept : core_mask_t;
var fresh : core_mask_t;
var picked : core_mask_t;
var need : count_t;
var taken : count_t;
var last_taken : core_t;
var form : boolean;
var all_idle : boolean;
var abandon : boolean;
var q_accepted : core_mask_t;
var q_groups : array[group_t] of group_r;
var q_released : core_mask_t;
var q_join_size : size_t;
var entry : group_r;
var members : core_mask_t;
var arrivals : core_mask_t;
var owner : core_t;
var lead : core_t;
var lead_slot : slot_t;
var lead_now : boolean;
var since_now : since_t;
var group_busy : boolean;
var group_safe : boolean;
var form_group : group_t;
var rfire : core_mask_t;
var old_pointer : core_t;
var drain_hold : core_mask_t;
var accepts_now : core_mask_t;
var reads_now : core_mask_t;
var g_of : 0..NUM_GROUPS;
var old_lock : core_mask_t;
var lock_event : core_mask_t;
var distance : 0..2;
var outputs : array[core_t] of output_t;
var read_hold : boolean;
var since_next : since_t;
var lead_next : slot_t;
var leaving : core_mask_t;
var slot_one_held : core_mask_t;
var kept_tap : core_mask_t;
var staying : core_mask_t;
var new_tail : entry_mask_t;
var a : core_t;
var b : core_t;
var owner_reset : boolean;
var given_now : boolean;
var decided : boolean;
var lead_mask : core_mask_t;
var fresh_exit : core_mask_t;
var cst_refused : entry_mask_t;
begin
  -- reaction to the judged error, if it lands at this edge
  if land then
    if verdict = V_SAFE then safe[verdict_group] := true; endif;
    if verdict = V_OUTVOTE then isolate[verdict_core] := true; endif;
  endif;

  -- an entry under comparator self-test compares no group
  if cst_on then
    assert !compare_enable(cst_entry) "a compare entry under self-test is enabled";
  endif;
  for e : entry_t do
    cst_refused[e] := compare_enable(e) | member[entry_first(e)] | member[entry_second(e)] |
                      call[entry_first(e)] | call[entry_second(e)] |
                      accepted[entry_first(e)] | accepted[entry_second(e)];
  endfor;
  -- compare of this cycle: every locked output of a member, never a free core's
  for e : entry_t do
    if compare_enable(e) then
      assert output_compared(entry_first(e)) != O_FREE & output_compared(entry_second(e)) != O_FREE
        "a free core's output is compared";
    endif;
    if tail_compare[e] then
      for c : core_t do
        if in_entry(e, c) & member[c] then
          assert group_id[c] = tail_group "held compare entry taken by a new group";
        endif;
      endfor;
      for g : group_t do
        if g != tail_group then
          assert !group_enable(g, e) "held compare entry enabled by another group";
        endif;
      endfor;
    endif;
  endfor;
  for c : core_t do
    outputs[c] := output_now(c);
    -- the outputs before a group warm reset or a reaction are not owed, nor those of a member
    -- already judged outvoted
    if !safe_seen & !isolated[c] & !outvote_pending(c) & output_compared(c) = O_OWED &
       !(member[c] & groups[group_id[c]].state != G_LOCKED & groups[group_id[c]].state != G_EXIT) then
      assert exists e : entry_t do in_entry(e, c) & compare_enable(e) endexists
        "a member's output up to its answer cycle is not compared";
    endif;
  endfor;
  for e : entry_t do new_tail[e] := false; endfor;

  -- what each port could take in this cycle, with the drain and pair-exit holds
  for p : core_t do
    drain_hold[p] := control[p].drain & (forall c : core_t do control[c].drain -> !busy[c] endforall);
    accepts_now[p] := !control[p].hold & !control[p].flush & !drain_hold[p] &
                      control[p].mode != M_QUIET &
                      !(window[p] = OP_EXIT & control[p].mode = M_PAIR);
    reads_now[p] := window[p] != OP_JOIN & window[p] != OP_EXIT & !local_r[p];
  endfor;

  -- member views of R: slot s sees the port's handshake s cycles late
  -- an outvoted member is shown no R beat from the cycle after its judgment, member 0
  -- none from the judgment cycle itself
  for c : core_t do
    rfire[c] := false;
    if member[c] then
      rfire[c] := view(groups[group_id[c]].port, slot[c]) != R_NONE &
                  !(outvote_pending(c) & (verdict_age >= 1 | slot[c] = 0));
    endif;
  endfor;

  for c : core_t do
    q_member[c] := member[c];
    q_isolated[c] := isolated[c];
    free_core[c] := !member[c] & !isolated[c];
    resetting[c] := free_core[c] & (platform_reset[c] | held[c]);
    answer[c] := A_NONE;
    old_lock[c] := control[c].locked;
    lock_event[c] := false;
  endfor;
  q_accepted := accepted;
  q_groups := groups;
  q_released := released;
  if join_state != J_IDLE then q_join_size := join_size; else undefine q_join_size; endif;

  -- ports whose pending access is being flushed or cleared
  for p : core_t do
    ignored[p] := resetting[p] | (isolated[p] & carrier(p) = NUM_GROUPS);
    g_of := carrier(p);
    if g_of != NUM_GROUPS then
      if groups[g_of].state = G_QUIESCE | groups[g_of].state = G_SAFE | groups[g_of].state = G_RESET then
        ignored[p] := true;
      endif;
    endif;
    if member[p] then
      if groups[group_id[p]].state = G_RESET then ignored[p] := true; endif;
    endif;
    shown_join[p] := window[p] = OP_JOIN & !ignored[p];
    shown_exit[p] := window[p] = OP_EXIT & !ignored[p];
    shown_request[p] := (window[p] = OP_REQ2 | window[p] = OP_REQ3) & !ignored[p];
  endfor;

  for c : core_t do
    eligible[c] := free_core[c] & !untested[c] & !released[c] & !platform_reset[c] & !held[c] &
                   !(cst_on & in_entry(cst_entry, c));
  endfor;
  group_count := 0;
  triple_exists := false;
  for g : group_t do
    if groups[g].state != G_NONE then
      group_count := group_count + 1;
      if groups[g].size = 3 then triple_exists := true; endif;
    endif;
  endfor;

  held := platform_reset;

  -- opening requests: APB, then REQUEST writes by port
  running := join_state != J_IDLE;
  open_join := false;
  if apb != OP_NONE then
    if !(running | joins_left = 0 | op_size(apb) > count_of(eligible) | (op_size(apb) = 3 & group_count > 0) |
         (op_size(apb) = 2 & (group_count = 2 | triple_exists))) then
      open_join := true;
      open_size := op_size(apb);
    endif;
  endif;
  for p : core_t do
    if shown_request[p] then
      if !open_join & !(running | joins_left = 0 | op_size(window[p]) > count_of(eligible) |
         (op_size(window[p]) = 3 & group_count > 0) |
         (op_size(window[p]) = 2 & (group_count = 2 | triple_exists))) then
        open_join := true;
        open_size := op_size(window[p]);
        answer[p] := A_OKAY;
      else
        answer[p] := A_SLVERR;
      endif;
    endif;
  endfor;
  if open_join then
    joins_left := joins_left - 1;
    join_state := J_BARRIER;
    join_size := open_size;
    snapshot := eligible;
    call := eligible;
    for c : core_t do arrived[c] := false; accepted[c] := false; undefine rank[c]; endfor;
    next_rank := 1;
  endif;

  -- JOIN reads are rejected unless the barrier or the drain holds them
  for c : core_t do
    join_held[c] := false;
    kept[c] := arrived[c] & !resetting[c];
    fresh[c] := shown_join[c] & call[c] & !arrived[c];
    picked[c] := false;
  endfor;
  form := false;
  abandon := false;
  all_idle := false;
  if open_join then
    -- the masks above were read before the open; a new barrier has no arrival yet
    for c : core_t do kept[c] := false; fresh[c] := false; endfor;
  endif;

  switch (open_join ? J_IDLE : join_state)
  case J_BARRIER:
    if join_expire then
      join_state := J_IDLE;
    else
      need := q_join_size - count_of(kept);
      if count_of(fresh) >= need then
        old_pointer := pointer;
        taken := 0;
        last_taken := pointer;
        for i : core_t do
          if fresh[(old_pointer + i) % NUM_CORES] & taken < need then
            picked[(old_pointer + i) % NUM_CORES] := true;
            taken := taken + 1;
            last_taken := (old_pointer + i) % NUM_CORES;
          endif;
        endfor;
        -- earlier arrivals all taken, later ones of this cycle only behind a taken one
        for c : core_t do
          assert !(kept[c] & !picked[c] & fresh[c]) "arrival counted twice";
          for d : core_t do
            if fresh[c] & !picked[c] & picked[d] then
              assert (d + NUM_CORES - old_pointer) % NUM_CORES < (c + NUM_CORES - old_pointer) % NUM_CORES
                "a later core in rotating order was taken first";
            endif;
          endfor;
        endfor;
        for c : core_t do
          accepted[c] := kept[c] | picked[c];
          call[c] := false;
          arrived[c] := false;
          join_held[c] := kept[c] | picked[c];
          undefine rank[c];
        endfor;
        undefine next_rank;
        pointer := (last_taken + 1) % NUM_CORES;
        join_state := J_DRAIN;
        assert count_of(accepted) = q_join_size "acceptance count differs from N";
      else
        for c : core_t do
          if fresh[c] then rank[c] := next_rank; endif;
          arrived[c] := kept[c] | fresh[c];
          join_held[c] := kept[c] | fresh[c];
        endfor;
        if count_of(fresh) > 0 & next_rank < NUM_CORES then next_rank := next_rank + 1; endif;
      endif;
    endif;
  case J_DRAIN:
    all_idle := true;
    for c : core_t do
      if q_accepted[c] & (platform_reset[c] | held[c]) then abandon := true; endif;
      if q_accepted[c] & busy[c] then all_idle := false; endif;
    endfor;
    if join_expire then
      join_state := J_IDLE;
    elsif abandon then
      join_state := J_IDLE;
    else
      for c : core_t do join_held[c] := q_accepted[c]; endfor;
      form := drained;
      if all_idle then drained := true; endif;
    endif;
  else
  endswitch;

  if running & join_state = J_IDLE then
    drained := false;
    for c : core_t do
      call[c] := false; arrived[c] := false; accepted[c] := false; snapshot[c] := false;
      undefine rank[c];
    endfor;
    undefine next_rank;
    undefine join_size;
  endif;

  for p : core_t do
    if shown_join[p] & !join_held[p] then answer[p] := A_REJECT; endif;
    if shown_exit[p] & carrier(p) = NUM_GROUPS then answer[p] := A_REJECT; endif;
  endfor;

  -- ISO_RELEASE
  for c : core_t do
    if iso_release[c] & q_isolated[c] & carrier(c) = NUM_GROUPS then
      isolated[c] := false;
      untested[c] := true;
      lock_event[c] := true;
    endif;
  endfor;

  -- group machines
  for g : group_t do
    entry := q_groups[g];
    members := entry.members;
    if entry.state != G_NONE then owner := entry.port; else owner := 0; endif;
    group_busy := entry.state != G_NONE & busy[owner];
    group_safe := safe[g] & entry.state != G_NONE & entry.state != G_SAFE;

    decided := false;
    for c : core_t do
      arrivals[c] := exit_arrived[c] & members[c];
      fresh_exit[c] := false;
      if !entry.exit_success & (entry.state = G_RELEASE | entry.state = G_LOCKED | entry.state = G_EXIT) then
        arrivals[c] := arrivals[c] | (exit_view_q[c] & members[c]);
        fresh_exit[c] := exit_view_q[c] & members[c] & !exit_arrived[c] & !group_safe;
      endif;
      if isolate[c] & members[c] & !q_released[c] then
        members[c] := false;
        arrivals[c] := false;
        member[c] := false;
        isolated[c] := true;
        lock_event[c] := true;
        lock_event[entry.port] := true;
      endif;
    endfor;
    entry.members := members;

    switch entry.state
    case G_RESET:
      if q_groups[g].step = RESET_LAST then
        entry.state := G_RELEASE;
        entry.step := 0;
      else
        entry.step := entry.step + 1;
      endif;
    case G_RELEASE:
      if q_groups[g].step = 2 then
        if none(arrivals) then entry.state := G_LOCKED; else entry.state := G_EXIT; endif;
        entry.step := 0;
        entry.rewarm := false;
      else
        entry.step := entry.step + 1;
      endif;
    case G_LOCKED, G_EXIT:
      -- the owner's request resets the group also after the owner was isolated, and it wins
      -- over a SUCCESS answer until the answer's beat has been handed over
      owner_reset := platform_reset[owner] & !q_released[owner] & (members[owner] | isolated[owner]);
      given_now := q_groups[g].exit_given | (q_groups[g].exit_success & beat_now[owner] = R_ANSWER);
      if q_groups[g].exit_success & (given_now | !owner_reset) then
        entry.exit_given := given_now;
        -- members 1 and 2 take the answer as usual when another member is outvoted
        for c : core_t do
          lead_mask[c] := members[c] & !(outvote_pending(c) & !q_released[c]);
        endfor;
        lead := lowest(lead_mask);
        lead_slot := slot_in(q_groups[g].formed, entry.size, lead);
        lead_now := q_groups[g].exit_lead | rfire[lead];
        if q_groups[g].exit_lead then since_now := q_groups[g].exit_since; else since_now := 0; endif;
        for c : core_t do
          if members[c] & !q_released[c] & rfire[c] & lead_now then
            if slot_in(q_groups[g].formed, entry.size, c) >= lead_slot then
              distance := slot_in(q_groups[g].formed, entry.size, c) - lead_slot;
              if since_now >= distance then
                assert view(owner, slot[c]) = R_ANSWER "member released on a stale response";
                released[c] := true;
                member[c] := false;
                lock_event[c] := true;
                lock_event[owner] := true;
              endif;
            endif;
          endif;
        endfor;
        entry.exit_lead := lead_now;
        if lead_now & since_now != 3 then entry.exit_since := since_now + 1; endif;

        -- a slot-1 member's answer-cycle output meets the others in the cycle after its
        -- release, so its entries stay enabled for that cycle
        if lead_now then since_next := entry.exit_since; else since_next := 1; endif;
        lead_next := lead_slot;
        for c : core_t do
          leaving[c] := members[c] & !q_released[c] & released[c];
          staying[c] := members[c] & !q_released[c];
          slot_one_held[c] := staying[c] & slot_in(q_groups[g].formed, entry.size, c) = 1 &
                     since_next + lead_next = 2;
          kept_tap[c] := members[c] & slot_in(q_groups[g].formed, entry.size, c) = 0 &
                         since_next != 3;
        endfor;
        if !group_safe then
          for e : entry_t do
            a := entry_first(e);
            b := entry_second(e);
            if (leaving[a] & slot_one_held[a] & (kept_tap[b] | (staying[b] & !leaving[b]))) |
               (leaving[b] & slot_one_held[b] & (kept_tap[a] | (staying[a] & !leaving[a]))) then
              new_tail[e] := true;
              tail_group := g;
            endif;
          endfor;
        endif;
        -- the group dissolves at its last release, or when its last unreleased member is
        -- isolated, and leaves no member behind
        if (forall c : core_t do members[c] -> released[c] endforall) & !group_safe then
          for c : core_t do
            assert !(members[c] & !released[c]) "a member is left behind by the dissolve";
            arrivals[c] := false;
            if q_groups[g].formed[c] then released[c] := false; endif;
          endfor;
          clear_group(entry);
        endif;
      elsif owner_reset then
        entry.state := G_QUIESCE;
        entry.exit_waiting := false;
        entry.exit_success := false;
        entry.exit_given := false;
        entry.exit_lead := false;
        entry.exit_since := 0;
        for c : core_t do arrivals[c] := false; endfor;
      elsif q_groups[g].exit_waiting then
        -- BUSY waits at the port behind its reads, the group stays in EXIT until the
        -- cycle after the answer's handshake and is then shown LOCKED for one cycle, so a
        -- retry that has already arrived starts the exit timer afresh
        read_hold := local_r[owner] | beat_now[owner] = R_ANSWER;
        if !read_hold then
          entry.exit_waiting := false;
          entry.state := G_LOCKED;
        else
          entry.state := G_EXIT;
        endif;
      elsif (forall c : core_t do arrivals[c] = members[c] endforall) & shown_exit[owner] & !group_safe then
        assert window_group[owner] "group answer to a core's own access";
        decided := true;
        if !group_busy then
          if entry.size = 2 then
            assert !accepts_now[owner] "pair port open in the cycle its exit is granted";
          endif;
          answer[owner] := A_SUCCESS;
          entry.state := G_EXIT;
          entry.exit_success := true;
          entry.exit_lead := false;
          entry.exit_since := 0;
        else
          answer[owner] := A_BUSY;
          entry.state := G_EXIT;
          entry.exit_waiting := true;
          for c : core_t do arrivals[c] := false; endfor;
        endif;
      else
        if none(arrivals) then entry.state := G_LOCKED; else entry.state := G_EXIT; endif;
      endif;
    case G_QUIESCE:
      for c : core_t do arrivals[c] := false; endfor;
      if !platform_reset[owner] & !group_busy then
        entry.state := G_RESET;
        entry.step := 0;
        entry.rewarm := true;
      endif;
    case G_SAFE:
      for c : core_t do arrivals[c] := false; endfor;
      if safe_release[g] then
        for c : core_t do
          if members[c] & !q_released[c] then
            member[c] := false;
            isolated[c] := true;
            lock_event[c] := true;
          endif;
          if q_groups[g].formed[c] then released[c] := false; endif;
        endfor;
        lock_event[owner] := true;
        clear_group(entry);
      endif;
    else
    endswitch;

    if group_safe then
      entry.state := G_SAFE;
      entry.members := members;
      for c : core_t do arrivals[c] := false; endfor;
      entry.exit_success := false;
      entry.exit_given := false;
      entry.exit_waiting := false;
      entry.exit_lead := false;
      entry.exit_since := 0;
      entry.step := 0;
      answer[owner] := A_NONE;
      for c : core_t do
        if q_groups[g].formed[c] & !q_released[c] & released[c] then
          released[c] := false;
          member[c] := q_member[c];
        endif;
      endfor;
    endif;

    for c : core_t do
      if q_groups[g].members[c] then exit_arrived[c] := arrivals[c]; endif;
      if members[c] then exit_arrived[c] := arrivals[c]; endif;
    endfor;

    -- every EXIT read a member hands over outside the tail is counted, also a retry in the
    -- cycle after a BUSY answer's handshake
    for c : core_t do
      if fresh_exit[c] & !decided & members[c] & (entry.state = G_LOCKED | entry.state = G_EXIT) then
        assert exit_arrived[c] "an EXIT read handed over is not counted";
      endif;
    endfor;
    groups[g] := entry;
  endfor;

  -- new group from a completed drain, in the lower free group number
  if form then
    if q_groups[0].state != G_NONE then form_group := 1; else form_group := 0; endif;
    assert q_groups[form_group].state = G_NONE "group entry in use at the reset step";
    for c : core_t do
      if q_accepted[c] then
        assert window[c] = OP_JOIN & !window_group[c] "accepted core without its JOIN read";
        assert !busy[c] "member port busy at the reset step";
        assert control[c].hold "member port open at the reset step";
      endif;
    endfor;
    groups[form_group].state := G_RESET;
    groups[form_group].members := q_accepted;
    groups[form_group].size := q_join_size;
    groups[form_group].port := lowest(q_accepted);
    groups[form_group].formed := q_accepted;
    groups[form_group].step := 0;
    groups[form_group].rewarm := false;
    groups[form_group].exit_success := false;
    groups[form_group].exit_waiting := false;
    groups[form_group].exit_lead := false;
    groups[form_group].exit_since := 0;
    for c : core_t do
      if q_accepted[c] then
        member[c] := true;
        group_id[c] := form_group;
        slot[c] := slot_in(q_accepted, q_join_size, c);
        isolated[c] := false;
        lock_event[c] := true;
      endif;
    endfor;
    join_state := J_IDLE;
    drained := false;
    for c : core_t do
      call[c] := false; arrived[c] := false; accepted[c] := false; snapshot[c] := false;
    endfor;
    undefine join_size;
  endif;

  -- table invariants after the edge
  for c : core_t do
    assert !(member[c] & isolated[c]) "member and isolated";
    if member[c] then
      assert groups[group_id[c]].state != G_NONE & groups[group_id[c]].members[c] "member bit without its group";
    endif;
  endfor;
  assert !(groups[0].state != G_NONE & groups[1].state != G_NONE &
           exists c : core_t do groups[0].members[c] & groups[1].members[c] endexists)
    "core in two groups";

  -- port side of the edge: answers, drops and the R handshakes
  for p : core_t do
    if answer[p] != A_NONE then
      assert window[p] != OP_NONE "answer without a pending access";
      assert !control[p].flush & !control[p].clear_read "answer to a port that is dropping its access";
      if window[p] = OP_JOIN then assert answer[p] = A_REJECT "JOIN answered other than reject"; endif;
      local_read[p] := window[p] = OP_JOIN | window[p] = OP_EXIT;
      local_success[p] := answer[p] = A_SUCCESS;
      window[p] := OP_NONE;
      window_group[p] := false;
      local_r[p] := true;
    elsif window[p] != OP_NONE & (control[p].flush | control[p].clear_read) then
      window[p] := OP_NONE;
      window_group[p] := false;
    endif;
    if control[p].flush then local_r[p] := false; local_read[p] := false; local_success[p] := false; endif;
  endfor;

  for p : core_t do
    accepts[p] := accepts_now[p];
    reads_ok[p] := reads_now[p];
    if finishing[p] then busy[p] := false; reads[p] := false; finishing[p] := false; endif;
  endfor;

  for p : core_t do
    if !relevant(p) then
      busy[p] := false; reads[p] := false; finishing[p] := false; beat_now[p] := R_NONE;
    endif;
    beats[p][1] := beats[p][0];
    beats[p][0] := beat_now[p];
    beat_now[p] := R_NONE;
  endfor;

  -- pulses end with the edge, and the EXIT handshakes reach the sequencer through a register
  for c : core_t do
    exit_view_q[c] := exit_view[c] & member[c];
    exit_view[c] := false;
    isolate[c] := false;
    iso_release[c] := false;
  endfor;
  for g : group_t do
    safe[g] := false;
    safe_release[g] := false;
  endfor;
  apb := OP_NONE;
  join_expire := false;
  event_used := false;

  tail_compare := new_tail;
  if none_entry(new_tail) then undefine tail_group; endif;

  -- the judged error waits for its reaction, which finds nothing once its group or member
  -- is gone
  if land then
    verdict := V_NONE;
  elsif verdict != V_NONE then
    verdict_age := verdict_age + 1;
    if verdict = V_SAFE & groups[verdict_group].state = G_NONE then verdict := V_NONE; endif;
    if verdict = V_OUTVOTE & !member[verdict_core] then verdict := V_NONE; endif;
  endif;
  if verdict = V_NONE then
    undefine verdict_group;
    undefine verdict_core;
    verdict_age := 0;
  endif;
  for c : core_t do
    driven[c][1] := driven[c][0];
    driven[c][0] := outputs[c];
  endfor;

  decode();

  -- a self-test start is refused while its entry compares a group in the write's cycle or
  -- the next, and while a core of it is a member or in the running join
  for e : entry_t do
    if cst_request[e] then
      if !(cst_refused[e] | compare_enable(e) |
           call[entry_first(e)] | call[entry_second(e)] | accepted[entry_first(e)] |
           accepted[entry_second(e)] | snapshot[entry_first(e)] | snapshot[entry_second(e)]) then
        cst_on := true;
        cst_entry := e;
      endif;
    endif;
    cst_request[e] := false;
  endfor;

  -- a BUSY answer that waits keeps its group in EXIT and its cores out of any join
  for g : group_t do
    if groups[g].exit_waiting then
      assert groups[g].state = G_EXIT & !groups[g].exit_success "waiting group not shown in EXIT";
      assert local_r[groups[g].port] | beats[groups[g].port][0] = R_ANSWER
        "group waits with no answer at its port";
      for c : core_t do
        if groups[g].members[c] then
          assert member[c] & !call[c] & !snapshot[c] & !accepted[c] "join takes a waiting group's core";
        endif;
      endfor;
    endif;
  endfor;

  -- locks change only at a reset step, a release or a reaction
  for p : core_t do
    if control[p].locked != old_lock[p] then
      assert lock_event[p] "lock changed without a reset step, release or reaction";
    endif;
  endfor;
  for p : core_t do
    assert !(exists g : group_t do exists h : group_t do
      g != h & groups[g].state != G_NONE & groups[h].state != G_NONE &
      groups[g].port = p & groups[h].port = p & !released[p] endexists endexists)
      "two groups on one port";
  endfor;
end;
end;

-- situations the run must reach
cover "barrier open with a held arrival"
  join_state = J_BARRIER & exists c : core_t do arrived[c] endexists;
cover "drain completed under hold"
  drained;
cover "pair in its exit tail with the leader released"
  exists g : group_t do
    groups[g].state != G_NONE & groups[g].exit_success & released[groups[g].port]
  endexists;
cover "triple locked"
  exists g : group_t do groups[g].state = G_LOCKED & groups[g].size = 3 endexists;
cover "group warm reset"
  exists g : group_t do groups[g].state = G_QUIESCE endexists;
cover "safe state"
  exists g : group_t do groups[g].state = G_SAFE endexists;
cover "isolated core"
  exists c : core_t do isolated[c] endexists;
cover "BUSY answer waiting at the port"
  exists g : group_t do groups[g].exit_waiting endexists;
cover "held slot-1 compare in a full triple's exit tail"
  (exists e : entry_t do tail_compare[e] endexists) & groups[tail_group].state != G_NONE;
cover "held compare after a degraded triple dissolved"
  (exists e : entry_t do tail_compare[e] endexists) & groups[tail_group].state = G_NONE;
cover "safe-state error judged while a SUCCESS beat waits"
  verdict = V_SAFE & exists p : core_t do local_success[p] & carrier(p) = verdict_group endexists;
cover "outvote judged while a SUCCESS beat waits"
  verdict = V_OUTVOTE & exists p : core_t do local_success[p] & carrier(p) = verdict_group endexists;
cover "outvoted member left with the others released"
  verdict = V_OUTVOTE & groups[verdict_group].state != G_NONE & groups[verdict_group].exit_given &
  forall c : core_t do (groups[verdict_group].members[c] & c != verdict_core) -> released[c] endforall;
cover "group warm reset by an isolated owner"
  exists g : group_t do groups[g].state = G_QUIESCE & isolated[groups[g].port] endexists;
cover "EXIT retry in the cycle after a BUSY handshake reaches the sequencer"
  exists c : core_t do
    exit_view_q[c] & member[c] & slot[c] = 0 & !groups[group_id[c]].exit_success &
    beats[groups[group_id[c]].port][1] = R_ANSWER
  endexists;
cover "comparator self-test running"
  cst_on;
