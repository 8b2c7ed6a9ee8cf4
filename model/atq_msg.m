-- ============================================================================
-- atq_msg.m : egress ordering protocol, message model
-- ============================================================================
--
-- Size: two flows into one egress over two planes. Flow 0 is a protected
-- flow (class 0) with a quota of 2 credits, so one replicated pair or, after
-- a quarantine, two singles. Flow 1 is an unprotected flow with a quota of
-- 1, which meets flow 0 at the outlets and in the arming of every flow.
-- Sequence numbers wrap at 8 and the held window is 2. The planes are a
-- symmetric type.
--
-- Left out: reordering inside the unprotected flow (the pipeline model has
-- it), the lag drop in the planes (it gives the same state change as the
-- elimination at the outlet), re-admission of a quarantined plane, egress
-- flush, cell contents and reassembly. The gap timer is a nondeterministic
-- expiry allowed only while the flow is armed and only when every number it
-- skips has no copy left in a plane, which stands for a gap age larger than
-- the spread of fabric delay within one flow. Outlet failures are limited to
-- FAIL_MAX per run, and an ingress sends a number only while every number in
-- use lies within half the sequence space of it, which stands for the 2^16
-- space.

const
  SEQ_MOD     : 8;
  SEQ_HALF    : 4;
  WINDOW      : 2;
  QUEUE_LEN   : 2;
  TWINS       : 2;
  LOST_MAX    : 5;
  FAIL_MAX    : 2;
  QUOTA_PROT  : 2;
  QUOTA_OTHER : 1;

  -- Cancel an unsent second copy only when its first copy passed, or when it
  -- is bound for the quarantined plane and its first copy has not failed.
  -- Setting this to false gives the unconditional cancel after a quarantine.
  SECOND_COPY_RULE : true;

type
  seq_t    : 0..SEQ_MOD-1;
  flow_t   : 0..1;
  plane_t  : scalarset(2);
  win_t    : 0..WINDOW-1;
  qidx_t   : 0..QUEUE_LEN-1;
  qcnt_t   : 0..QUEUE_LEN;
  twin_t   : 0..TWINS-1;
  twref_t  : 0..TWINS;
  copyno_t : 0..1;
  credit_t : 0..QUOTA_PROT;
  lost_t   : 0..LOST_MAX;
  fail_t   : 0..FAIL_MAX;

  copy_state_t : enum { C_UNSENT, C_FLIGHT, C_PASSED, C_FAILED, C_GONE };
  timer_t      : enum { T_IDLE, T_RUN, T_WAIT };
  ghost_t      : enum { G_OUT, G_LATE, G_DONE };
  outcome_t    : enum { O_GOOD, O_FAIL, O_FAIL_UNKNOWN };

  copy_t : record
    seq    : seq_t;
    twin   : twref_t;
    copyno : copyno_t;
  end;

  queue_t : record
    count : qcnt_t;
    cell  : array [qidx_t] of copy_t;
  end;

  twin_rec_t : record
    used        : boolean;
    seq         : seq_t;
    first_plane : plane_t;
    state       : array [copyno_t] of copy_state_t;
  end;

  flow_rec_t : record
    credit   : credit_t;
    next_seq : seq_t;
    expected : seq_t;
    held     : array [win_t] of boolean;
    lost     : lost_t;
    timer    : timer_t;
    gap_next : boolean;
    unreturned : credit_t;
    leaked   : credit_t;
    ghost    : array [seq_t] of ghost_t;
  end;

var
  flow  : array [flow_t] of flow_rec_t;
  plane : array [plane_t] of array [flow_t] of queue_t;
  twin  : array [twin_t] of twin_rec_t;
  quar_on    : boolean;
  quar_plane : plane_t;
  fails : fail_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function quota(f : flow_t) : credit_t;
begin
  if f = 0 then return QUOTA_PROT; else return QUOTA_OTHER; endif;
end;

function dist(a : seq_t; b : seq_t) : seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function in_service(p : plane_t) : boolean;
begin
  return !quar_on | quar_plane != p;
end;

function other_plane(p : plane_t) : plane_t;
begin
  for q : plane_t do
    if q != p then return q; endif;
  endfor;
  error "no other plane";
end;

function held_any(f : flow_t) : boolean;
begin
  return exists i : win_t do flow[f].held[i] endexists;
end;

function held_count(f : flow_t) : 0..WINDOW;
var n : 0..WINDOW;
begin
  n := 0;
  for i : win_t do
    if flow[f].held[i] then n := n + 1; endif;
  endfor;
  return n;
end;

function is_held(f : flow_t; s : seq_t) : boolean;
begin
  return dist(s, flow[f].expected) < WINDOW & flow[f].held[s % WINDOW];
end;

-- Offset of the lowest held cell from the expected number, WINDOW if none
function lowest_held(f : flow_t) : 0..WINDOW;
begin
  for k : win_t do
    if flow[f].held[(flow[f].expected + k) % WINDOW] then return k; endif;
  endfor;
  return WINDOW;
end;

function in_plane(f : flow_t; s : seq_t) : boolean;
begin
  return exists p : plane_t do
           exists i : qidx_t do
             i < plane[p][f].count & plane[p][f].cell[i].seq = s
           endexists
         endexists;
end;

-- A copy of (f, s) is still in a plane or waits to be sent
function outstanding(f : flow_t; s : seq_t) : boolean;
begin
  if in_plane(f, s) then return true; endif;
  if f = 0 then
    return exists t : twin_t do
             twin[t].used & twin[t].seq = s & twin[t].state[1] = C_UNSENT
           endexists;
  endif;
  return false;
end;

function copies_in_planes(f : flow_t) : 0..2*QUEUE_LEN;
var n : 0..2*QUEUE_LEN;
begin
  n := 0;
  for p : plane_t do n := n + plane[p][f].count; endfor;
  return n;
end;

function unsent_seconds() : 0..TWINS;
var n : 0..TWINS;
begin
  n := 0;
  for t : twin_t do
    if twin[t].used & twin[t].state[1] = C_UNSENT then n := n + 1; endif;
  endfor;
  return n;
end;

-- Stands for the 2^16 sequence space: no number in use is half the space
-- away from the next number sent.
function seq_room(f : flow_t) : boolean;
var s : seq_t;
begin
  s := flow[f].next_seq;
  if dist(s, flow[f].expected) >= SEQ_HALF - 1 then return false; endif;
  for k : seq_t do
    if k >= SEQ_HALF - 1 & flow[f].ghost[(s + SEQ_MOD - k) % SEQ_MOD] != G_DONE then
      return false;
    endif;
  endfor;
  return true;
end;

-- A number in use is held or has a copy left, and a skipped one has a copy
function every_cell_accounted(f : flow_t) : boolean;
begin
  for s : seq_t do
    if flow[f].ghost[s] = G_OUT then
      if !is_held(f, s) & !outstanding(f, s) then return false; endif;
    elsif flow[f].ghost[s] = G_LATE then
      if !outstanding(f, s) then return false; endif;
    endif;
  endfor;
  return true;
end;

procedure enqueue(p : plane_t; f : flow_t; s : seq_t; t : twref_t; c : copyno_t);
var n : qcnt_t;
begin
  n := plane[p][f].count;
  assert n < QUEUE_LEN "plane queue overflow";
  plane[p][f].cell[n].seq := s;
  plane[p][f].cell[n].twin := t;
  plane[p][f].cell[n].copyno := c;
  plane[p][f].count := n + 1;
end;

procedure remove_copy(p : plane_t; f : flow_t; i : qidx_t);
var n : qcnt_t;
begin
  n := plane[p][f].count;
  for k : qidx_t do
    if k >= i & k + 1 < n then
      plane[p][f].cell[k] := plane[p][f].cell[k + 1];
    endif;
  endfor;
  undefine plane[p][f].cell[n - 1];
  plane[p][f].count := n - 1;
end;

procedure give_credit(f : flow_t);
begin
  assert flow[f].credit < quota(f) "credit above quota";
  flow[f].credit := flow[f].credit + 1;
end;

procedure release_twin_if_done(t : twin_t);
begin
  if (twin[t].state[0] = C_PASSED | twin[t].state[0] = C_FAILED | twin[t].state[0] = C_GONE)
   & (twin[t].state[1] = C_PASSED | twin[t].state[1] = C_FAILED | twin[t].state[1] = C_GONE) then
    undefine twin[t];
    twin[t].used := false;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Resequencer
-- ----------------------------------------------------------------------------

procedure arm(f : flow_t);
begin
  assert flow[f].lost < LOST_MAX "lost count overflow";
  flow[f].lost := flow[f].lost + 1;
  if flow[f].timer != T_RUN then flow[f].timer := T_RUN; endif;
end;

procedure release(f : flow_t; s : seq_t);
begin
  assert s = flow[f].expected "release away from the expected number";
  assert flow[f].ghost[s] = G_OUT "release of a cell that is not outstanding";
  flow[f].ghost[s] := G_DONE;
  flow[f].gap_next := false;
  flow[f].unreturned := flow[f].unreturned + 1;
end;

-- Move the expected number up to e, past numbers that are not held
procedure skip_to(f : flow_t; e : seq_t);
var s : seq_t;
begin
  for k : seq_t do
    s := flow[f].expected;
    if s != e then
      assert !is_held(f, s) "skip over a held cell";
      if flow[f].ghost[s] = G_OUT then flow[f].ghost[s] := G_LATE; endif;
      flow[f].expected := (s + 1) % SEQ_MOD;
      flow[f].gap_next := true;
    endif;
  endfor;
end;

-- Release from the expected number while it is held
procedure drain(f : flow_t);
var moved : boolean;
var s : seq_t;
begin
  moved := false;
  for k : win_t do
    s := flow[f].expected;
    if flow[f].held[s % WINDOW] then
      flow[f].held[s % WINDOW] := false;
      release(f, s);
      flow[f].expected := (s + 1) % SEQ_MOD;
      moved := true;
    endif;
  endfor;
  if moved & flow[f].lost > 0 then flow[f].timer := T_RUN; endif;
end;

-- A cell that passed the outlet check and was not eliminated
procedure accept(f : flow_t; s : seq_t);
var d : seq_t;
begin
  d := dist(s, flow[f].expected);
  if d >= SEQ_HALF then
    -- late
    assert flow[f].ghost[s] = G_LATE | flow[f].ghost[s] = G_DONE "late cell that was not skipped";
    flow[f].ghost[s] := G_DONE;
    give_credit(f);
  elsif d < WINDOW then
    assert flow[f].ghost[s] = G_OUT "held cell that is not outstanding";
    assert !flow[f].held[s % WINDOW] "second cell on one held place";
    flow[f].held[s % WINDOW] := true;
    if d > 0 & flow[f].lost > 0 & flow[f].timer = T_WAIT then
      flow[f].timer := T_RUN;
    endif;
    drain(f);
  elsif held_any(f) then
    -- Beyond the window with cells held: release every held cell, discard
    -- this one and expect the number after it, all as one declared gap. The
    -- lost count stays, because the skipped numbers may still be in a plane.
    assert flow[f].ghost[s] = G_OUT "cell beyond the window that is not outstanding";
    for k : win_t do
      if held_any(f) then
        skip_to(f, (flow[f].expected + lowest_held(f)) % SEQ_MOD);
        drain(f);
      endif;
    endfor;
    skip_to(f, (s + 1) % SEQ_MOD);
    flow[f].ghost[s] := G_DONE;
    give_credit(f);
    if flow[f].lost > 0 then flow[f].timer := T_RUN; endif;
  else
    -- beyond the window with nothing held: move the window up to the cell
    assert flow[f].ghost[s] = G_OUT "cell beyond the window that is not outstanding";
    skip_to(f, (s + SEQ_MOD - WINDOW + 1) % SEQ_MOD);
    flow[f].held[s % WINDOW] := true;
    if flow[f].lost > 0 then flow[f].timer := T_RUN; endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------

startstate
begin
  for f : flow_t do
    flow[f].credit := quota(f);
    flow[f].next_seq := 0;
    flow[f].expected := 0;
    for i : win_t do flow[f].held[i] := false; endfor;
    flow[f].lost := 0;
    flow[f].timer := T_IDLE;
    flow[f].gap_next := false;
    flow[f].unreturned := 0;
    flow[f].leaked := 0;
    for s : seq_t do flow[f].ghost[s] := G_DONE; endfor;
    for p : plane_t do
      plane[p][f].count := 0;
      undefine plane[p][f].cell;
    endfor;
  endfor;
  for t : twin_t do
    undefine twin[t];
    twin[t].used := false;
  endfor;
  quar_on := false;
  undefine quar_plane;
  fails := 0;
end;

-- ----------------------------------------------------------------------------
-- Ingress side
-- ----------------------------------------------------------------------------

-- Unprotected single
ruleset p : plane_t do
  rule "send other"
    in_service(p) & flow[1].credit >= 1 & seq_room(1)
  ==>
  var s : seq_t;
  begin
    s := flow[1].next_seq;
    assert flow[1].ghost[s] = G_DONE "sequence number reused while in use";
    flow[1].ghost[s] := G_OUT;
    flow[1].credit := flow[1].credit - 1;
    enqueue(p, 1, s, TWINS, 0);
    flow[1].next_seq := (s + 1) % SEQ_MOD;
  end;
endruleset;

-- Protected pair while both planes serve, single otherwise
ruleset p : plane_t do
  rule "send protected"
    in_service(p) & seq_room(0)
    & ((!quar_on & flow[0].credit >= 2 & exists t : twin_t do !twin[t].used endexists)
       | (quar_on & flow[0].credit >= 1))
  ==>
  var s : seq_t;
  var done : boolean;
  begin
    s := flow[0].next_seq;
    assert flow[0].ghost[s] = G_DONE "sequence number reused while in use";
    flow[0].ghost[s] := G_OUT;
    if !quar_on then
      done := false;
      for t : twin_t do
        if !done & !twin[t].used then
          twin[t].used := true;
          twin[t].seq := s;
          twin[t].first_plane := p;
          twin[t].state[0] := C_FLIGHT;
          twin[t].state[1] := C_UNSENT;
          enqueue(p, 0, s, t, 0);
          done := true;
        endif;
      endfor;
      flow[0].credit := flow[0].credit - 2;
    else
      enqueue(p, 0, s, TWINS, 0);
      flow[0].credit := flow[0].credit - 1;
    endif;
    flow[0].next_seq := (s + 1) % SEQ_MOD;
  end;
endruleset;

ruleset t : twin_t do
  rule "second copy"
    twin[t].used & twin[t].state[1] = C_UNSENT
  ==>
  var bound : plane_t;
  begin
    bound := other_plane(twin[t].first_plane);
    if twin[t].state[0] = C_PASSED then
      twin[t].state[1] := C_GONE;
      give_credit(0);
    elsif in_service(bound) then
      enqueue(bound, 0, twin[t].seq, t, 1);
      twin[t].state[1] := C_FLIGHT;
    elsif SECOND_COPY_RULE & twin[t].state[0] = C_FAILED then
      enqueue(twin[t].first_plane, 0, twin[t].seq, t, 1);
      twin[t].state[1] := C_FLIGHT;
    else
      twin[t].state[1] := C_GONE;
      give_credit(0);
    endif;
    release_twin_if_done(t);
  end;
endruleset;

ruleset p : plane_t do
  rule "quarantine"
    !quar_on
  ==>
  begin
    quar_on := true;
    quar_plane := p;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Planes and outlets
-- ----------------------------------------------------------------------------

ruleset p : plane_t; f : flow_t; o : outcome_t do
  rule "outlet"
    plane[p][f].count > 0 & (o = O_GOOD | fails < FAIL_MAX)
  ==>
  var c : copy_t;
  var paired : boolean;
  var other : copy_state_t;
  var sole : boolean;
  begin
    c := plane[p][f].cell[0];
    remove_copy(p, f, 0);
    paired := c.twin != TWINS;
    if paired then
      other := twin[c.twin].state[1 - c.copyno];
    endif;

    if o = O_GOOD then
      if paired & other = C_PASSED then
        -- tagged at the outlet, eliminated
        twin[c.twin].state[c.copyno] := C_GONE;
        give_credit(f);
      else
        if paired then twin[c.twin].state[c.copyno] := C_PASSED; endif;
        accept(f, c.seq);
      endif;
    else
      fails := fails + 1;
      sole := !paired | other = C_FAILED | other = C_GONE;
      if paired then twin[c.twin].state[c.copyno] := C_FAILED; endif;
      if sole then flow[f].ghost[c.seq] := G_DONE; endif;
      if o = O_FAIL then
        give_credit(f);
        if sole then arm(f); endif;
      else
        -- identity unknown: every flow is armed, the credit is not returned
        flow[f].leaked := flow[f].leaked + 1;
        for g : flow_t do arm(g); endfor;
      endif;
    endif;

    if paired then release_twin_if_done(c.twin); endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Egress side
-- ----------------------------------------------------------------------------

ruleset f : flow_t do
  rule "gap expiry"
    flow[f].lost > 0 & flow[f].timer = T_RUN
    & forall k : win_t do
        k >= lowest_held(f) | flow[f].ghost[(flow[f].expected + k) % SEQ_MOD] != G_OUT
      endforall
  ==>
  var o : 0..WINDOW;
  begin
    o := lowest_held(f);
    if o = WINDOW then
      flow[f].timer := T_WAIT;
    else
      assert o > 0 "expiry with the expected cell held";
      if flow[f].lost > o then
        flow[f].lost := flow[f].lost - o;
      else
        flow[f].lost := 0;
      endif;
      skip_to(f, (flow[f].expected + o) % SEQ_MOD);
      drain(f);
      if flow[f].lost > 0 then flow[f].timer := T_RUN; else flow[f].timer := T_IDLE; endif;
    endif;
  end;
endruleset;

ruleset f : flow_t do
  rule "credit return"
    flow[f].unreturned > 0
  ==>
  begin
    flow[f].unreturned := flow[f].unreturned - 1;
    give_credit(f);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "credits conserved"
  forall f : flow_t do
    flow[f].credit + copies_in_planes(f) + (f = 0 ? unsent_seconds() : 0)
    + held_count(f) + flow[f].unreturned + flow[f].leaked = quota(f)
  endforall;

invariant "timer idle exactly when not armed"
  forall f : flow_t do
    (flow[f].lost = 0) = (flow[f].timer = T_IDLE)
  endforall;

invariant "armed flow with held cells has its timer running"
  forall f : flow_t do
    flow[f].lost > 0 & held_any(f) -> flow[f].timer = T_RUN
  endforall;

invariant "every cell is delivered or lost by a counted discard"
  forall f : flow_t do every_cell_accounted(f) endforall;

invariant "a held cell can always be released"
  forall f : flow_t do
    held_any(f) -> (flow[f].lost > 0 | outstanding(f, flow[f].expected))
  endforall;

invariant "held cells sit inside the window"
  forall f : flow_t do
    !flow[f].held[flow[f].expected % WINDOW]
  endforall;
